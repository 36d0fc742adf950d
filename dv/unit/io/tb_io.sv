// -----------------------------------------------------------------------------
// tb_io.sv : host port wrapper with flat pins for the cocotb bench
// -----------------------------------------------------------------------------

module tb_io
  import iv_pkg::*;
#(
    parameter int NUM_BANKS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic block_ready,

    // host slave
    input  logic                  s_axi_awvalid,
    output logic                  s_axi_awready,
    input  logic [S_AXI_ID_W-1:0] s_axi_awid,
    input  logic [    ADDR_W-1:0] s_axi_awaddr,
    input  logic [           7:0] s_axi_awlen,
    input  logic [           2:0] s_axi_awsize,
    input  logic [           1:0] s_axi_awburst,
    input  logic [           3:0] s_axi_awcache,
    input  logic [           2:0] s_axi_awprot,
    input  logic                  s_axi_wvalid,
    output logic                  s_axi_wready,
    input  logic [    BEAT_W-1:0] s_axi_wdata,
    input  logic [BEAT_BYTES-1:0] s_axi_wstrb,
    input  logic                  s_axi_wlast,
    output logic                  s_axi_bvalid,
    input  logic                  s_axi_bready,
    output logic [S_AXI_ID_W-1:0] s_axi_bid,
    output logic [           1:0] s_axi_bresp,
    input  logic                  s_axi_arvalid,
    output logic                  s_axi_arready,
    input  logic [S_AXI_ID_W-1:0] s_axi_arid,
    input  logic [    ADDR_W-1:0] s_axi_araddr,
    input  logic [           7:0] s_axi_arlen,
    input  logic [           2:0] s_axi_arsize,
    input  logic [           1:0] s_axi_arburst,
    input  logic [           3:0] s_axi_arcache,
    input  logic [           2:0] s_axi_arprot,
    output logic                  s_axi_rvalid,
    input  logic                  s_axi_rready,
    output logic [S_AXI_ID_W-1:0] s_axi_rid,
    output logic [    BEAT_W-1:0] s_axi_rdata,
    output logic [           1:0] s_axi_rresp,
    output logic                  s_axi_rlast,

    // crossbar side, request beats packed per bank
    output logic [                        NUM_BANKS-1:0] req_valid,
    output logic [NUM_BANKS*$bits(iv_req_beat_t)-1:0]    req_beats,
    input  logic [                        NUM_BANKS-1:0] req_ready,
    output logic                                         req_enq,
    output logic [                           BANK_W-1:0] req_enq_bank,
    input  logic                                         rsp_valid,
    output logic                                         rsp_ready,
    input  logic [                           BANK_W-1:0] rsp_bank,
    input  logic [                             ID_W-1:0] rsp_id,
    input  logic [                                  4:0] rsp_opcode,
    input  logic [                                  3:0] rsp_result,
    input  logic                                         rsp_index,
    input  logic                                         rsp_last,
    input  logic [                   WORDS_PER_BEAT-1:0] rsp_poison,
    input  logic [                           BEAT_W-1:0] rsp_data,
    output logic [                        NUM_BANKS-1:0] delivered,

    // error events
    output logic              err_valid,
    output logic [       4:0] err_unit,
    output logic [       4:0] err_code,
    output logic [ADDR_W-1:0] err_addr,
    output logic [      15:0] err_info
);

  iv_cfg_if cfg ();
  iv_err_if err ();
  iv_port_xbar_if #(.NUM_BANKS(NUM_BANKS)) xbar ();
  iv_axi_if #(
      .ID_W  (S_AXI_ID_W),
      .ADDR_W(ADDR_W),
      .DATA_W(BEAT_W),
      .USER_W(1)
  ) axi ();

  iv_io #(
      .NUM_BANKS(NUM_BANKS)
  ) u_io (
      .clk        (clk),
      .rst_n      (rst_n),
      .block_ready(block_ready),
      .cfg        (cfg),
      .axi        (axi),
      .xbar       (xbar),
      .err        (err)
  );

  // ---------------------------------------------------------------------------
  // Configuration and snoops tied off
  // ---------------------------------------------------------------------------
  assign cfg.desc        = '0;
  assign cfg.part_mask   = '0;
  assign cfg.req_class   = '0;
  assign cfg.quota       = '0;
  assign cfg.pf_enable   = 1'b0;
  assign cfg.pf_distance = '0;
  assign cfg.ovf_reset   = '0;
  assign xbar.snp_valid  = 1'b0;
  assign xbar.snp        = '0;
  assign xbar.snpr_ready = 1'b0;

  // ---------------------------------------------------------------------------
  // Crossbar pins
  // ---------------------------------------------------------------------------
  assign req_valid      = xbar.req_valid;
  assign req_beats      = xbar.req_beat;
  assign xbar.req_ready = req_ready;
  assign req_enq        = xbar.req_enq;
  assign req_enq_bank   = xbar.req_enq_bank;
  assign xbar.rsp_valid = rsp_valid;
  assign rsp_ready      = xbar.rsp_ready;
  assign delivered      = xbar.delivered;

  always_comb begin
    xbar.rsp_beat            = '0;
    xbar.rsp_beat.dst        = SRC_IO;
    xbar.rsp_beat.bank       = rsp_bank;
    xbar.rsp_beat.id         = rsp_id;
    xbar.rsp_beat.opcode     = iv_opcode_e'(rsp_opcode);
    xbar.rsp_beat.result     = iv_result_e'(rsp_result);
    xbar.rsp_beat.beat       = rsp_index;
    xbar.rsp_beat.last       = rsp_last;
    xbar.rsp_beat.poison     = rsp_poison;
    xbar.rsp_beat.data       = rsp_data;
  end

  // ---------------------------------------------------------------------------
  // AXI pins
  // ---------------------------------------------------------------------------
  assign axi.awvalid    = s_axi_awvalid;
  assign s_axi_awready  = axi.awready;
  assign axi.awid       = s_axi_awid;
  assign axi.awaddr     = s_axi_awaddr;
  assign axi.awlen      = s_axi_awlen;
  assign axi.awsize     = s_axi_awsize;
  assign axi.awburst    = s_axi_awburst;
  assign axi.awcache    = s_axi_awcache;
  assign axi.awprot     = s_axi_awprot;
  assign axi.wvalid     = s_axi_wvalid;
  assign s_axi_wready   = axi.wready;
  assign axi.wdata      = s_axi_wdata;
  assign axi.wstrb      = s_axi_wstrb;
  assign axi.wlast      = s_axi_wlast;
  assign axi.wuser      = 1'b0;
  assign s_axi_bvalid   = axi.bvalid;
  assign axi.bready     = s_axi_bready;
  assign s_axi_bid      = axi.bid;
  assign s_axi_bresp    = axi.bresp;
  assign axi.arvalid    = s_axi_arvalid;
  assign s_axi_arready  = axi.arready;
  assign axi.arid       = s_axi_arid;
  assign axi.araddr     = s_axi_araddr;
  assign axi.arlen      = s_axi_arlen;
  assign axi.arsize     = s_axi_arsize;
  assign axi.arburst    = s_axi_arburst;
  assign axi.arcache    = s_axi_arcache;
  assign axi.arprot     = s_axi_arprot;
  assign s_axi_rvalid   = axi.rvalid;
  assign axi.rready     = s_axi_rready;
  assign s_axi_rid      = axi.rid;
  assign s_axi_rdata    = axi.rdata;
  assign s_axi_rresp    = axi.rresp;
  assign s_axi_rlast    = axi.rlast;

  assign err_valid = err.valid;
  assign err_unit  = err.event_data.unit;
  assign err_code  = err.event_data.code;
  assign err_addr  = err.event_data.addr;
  assign err_info  = err.event_data.info;

endmodule
