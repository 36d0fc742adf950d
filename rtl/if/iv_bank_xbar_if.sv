// -----------------------------------------------------------------------------
// iv_bank_xbar_if.sv : crossbar to bank channels
// -----------------------------------------------------------------------------

interface iv_bank_xbar_if;
  import iv_pkg::*;

  // requests in acceptance order
  logic                 req_valid;
  iv_req_beat_t         req_beat;
  logic                 req_ready;

  // responses
  logic                 rsp_valid;
  iv_rsp_beat_t         rsp_beat;
  logic                 rsp_ready;

  // delivery notices per engine port
  logic [MAX_PORTS-1:0] delivered;

  // settle notices, every port's hash operations clear to take effect, and
  // the set groups where an L1 may own a line
  logic                 settle_valid;
  logic [   PORT_W-1:0] settle_port;
  logic [     ID_W-1:0] settle_id;
  logic                 done_valid;
  logic [   PORT_W-1:0] done_port;
  logic [     ID_W-1:0] done_id;
  logic [MAX_PORTS-1:0][NUM_IDS-1:0] clear;
  logic [TURN_GROUPS-1:0] owners;

  // snoop multicast and answers
  logic                 snp_valid;
  iv_snp_req_t          snp_req;
  logic                 snp_ready;
  logic                 snpr_valid;
  iv_snp_rsp_beat_t     snpr_beat;
  logic                 snpr_ready;

  modport bank(
      input req_valid,
      input req_beat,
      output req_ready,
      output rsp_valid,
      output rsp_beat,
      input rsp_ready,
      input delivered,
      output settle_valid,
      output settle_port,
      output settle_id,
      output done_valid,
      output done_port,
      output done_id,
      input clear,
      output owners,
      output snp_valid,
      output snp_req,
      input snp_ready,
      input snpr_valid,
      input snpr_beat,
      output snpr_ready
  );

  // the bank pipeline's share
  modport pipe(
      input req_valid,
      input req_beat,
      output req_ready,
      output rsp_valid,
      output rsp_beat,
      input rsp_ready
  );

  // the snoop engine's share
  modport snoop(
      input delivered,
      output snp_valid,
      output snp_req,
      input snp_ready,
      input snpr_valid,
      input snpr_beat,
      output snpr_ready
  );

  modport xbar(
      output req_valid,
      output req_beat,
      input req_ready,
      input rsp_valid,
      input rsp_beat,
      output rsp_ready,
      output delivered,
      input settle_valid,
      input settle_port,
      input settle_id,
      input done_valid,
      input done_port,
      input done_id,
      output clear,
      input owners,
      input snp_valid,
      input snp_req,
      output snp_ready,
      output snpr_valid,
      output snpr_beat,
      input snpr_ready
  );

endinterface
