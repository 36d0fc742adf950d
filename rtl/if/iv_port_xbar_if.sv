// -----------------------------------------------------------------------------
// iv_port_xbar_if.sv : requester port to crossbar channels
// -----------------------------------------------------------------------------

interface iv_port_xbar_if #(
    parameter int NUM_BANKS = 8
);
  import iv_pkg::*;

  // requests: oldest buffered beat for each bank
  logic         [NUM_BANKS-1:0] req_valid;
  iv_req_beat_t [NUM_BANKS-1:0] req_beat;
  logic         [NUM_BANKS-1:0] req_ready;

  // acceptance order: one pulse per message as it enters the request buffer
  logic                         req_enq;
  logic         [   BANK_W-1:0] req_enq_bank;

  // responses
  logic                         rsp_valid;
  iv_rsp_beat_t                 rsp_beat;
  logic                         rsp_ready;

  // delivery notice: the requester accepted the last beat of a bank's response
  logic         [NUM_BANKS-1:0] delivered;

  // hash order: operations clear to take effect and settle notices, where
  // this port's operations may wait or take effect late, and where no other
  // port's may
  logic         [  NUM_IDS-1:0]                  clear;
  logic         [  NUM_IDS-1:0]                  settled;
  logic         [  NUM_IDS-1:0]                  done;
  logic         [NUM_BANKS-1:0]                  read_banks;
  logic         [NUM_BANKS-1:0][TURN_GROUPS-1:0] busy_groups;
  logic         [NUM_BANKS-1:0]                  pin_banks;
  logic         [NUM_BANKS-1:0]                  update_banks;
  logic         [NUM_BANKS-1:0][TURN_GROUPS-1:0] group_quiet;
  logic         [NUM_BANKS-1:0]                  pin_quiet;
  logic         [NUM_BANKS-1:0]                  update_quiet;

  // snoops and their answers
  logic                         snp_valid;
  iv_snp_msg_t                  snp;
  logic                         snp_ready;
  logic                         snpr_valid;
  iv_snp_rsp_beat_t             snpr_beat;
  logic                         snpr_ready;

  modport port(
      output req_valid,
      output req_beat,
      input req_ready,
      output req_enq,
      output req_enq_bank,
      input rsp_valid,
      input rsp_beat,
      output rsp_ready,
      output delivered,
      output clear,
      input settled,
      input done,
      output read_banks,
      output busy_groups,
      output pin_banks,
      output update_banks,
      input group_quiet,
      input pin_quiet,
      input update_quiet,
      input snp_valid,
      input snp,
      output snp_ready,
      output snpr_valid,
      output snpr_beat,
      input snpr_ready
  );

  modport xbar(
      input req_valid,
      input req_beat,
      output req_ready,
      input req_enq,
      input req_enq_bank,
      output rsp_valid,
      output rsp_beat,
      input rsp_ready,
      input delivered,
      input clear,
      output settled,
      output done,
      input read_banks,
      input busy_groups,
      input pin_banks,
      input update_banks,
      output group_quiet,
      output pin_quiet,
      output update_quiet,
      output snp_valid,
      output snp,
      input snp_ready,
      input snpr_valid,
      input snpr_beat,
      output snpr_ready
  );

endinterface
