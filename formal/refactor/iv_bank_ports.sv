// -----------------------------------------------------------------------------
// iv_bank_ports.sv : iv_bank with its crossbar interface opened into ports
// -----------------------------------------------------------------------------

module iv_bank_ports
  import iv_pkg::*;
#(
    parameter int BANK_INDEX = 0,
    parameter int NUM_PORTS  = 16,
    parameter int NUM_BANKS  = 8,
    parameter int NUM_WAYS   = 16,
    parameter int NUM_MSHRS  = 16,
    parameter int NUM_SETS   = 256
) (
    input  logic               clk,
    input  logic               rst_n,
    output logic               init_done,
           iv_cfg_if.user      cfg,
           iv_bank_mem_if.bank mem,
           iv_bump_if.bank     bump,
           iv_maint_if.bank    maint,
           iv_err_if.src       err,

    // crossbar
    input  logic                             req_valid,
    input  iv_req_beat_t                     req_beat,
    output logic                             req_ready,
    output logic                             rsp_valid,
    output iv_rsp_beat_t                     rsp_beat,
    input  logic                             rsp_ready,
    input  logic             [MAX_PORTS-1:0] delivered,
    output logic                             snp_valid,
    output iv_snp_req_t                      snp_req,
    input  logic                             snp_ready,
    input  logic                             snpr_valid,
    input  iv_snp_rsp_beat_t                 snpr_beat,
    output logic                             snpr_ready
);

  // The bank passes its crossbar interface on to two children with different
  // modports, so it cannot take a modport at the top of a proof.
  iv_bank_xbar_if xbar ();

  assign xbar.req_valid  = req_valid;
  assign xbar.req_beat   = req_beat;
  assign req_ready       = xbar.req_ready;
  assign rsp_valid       = xbar.rsp_valid;
  assign rsp_beat        = xbar.rsp_beat;
  assign xbar.rsp_ready  = rsp_ready;
  assign xbar.delivered  = delivered;
  assign snp_valid       = xbar.snp_valid;
  assign snp_req         = xbar.snp_req;
  assign xbar.snp_ready  = snp_ready;
  assign xbar.snpr_valid = snpr_valid;
  assign xbar.snpr_beat  = snpr_beat;
  assign snpr_ready      = xbar.snpr_ready;

  iv_bank #(
      .BANK_INDEX(BANK_INDEX),
      .NUM_PORTS (NUM_PORTS),
      .NUM_BANKS (NUM_BANKS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_MSHRS (NUM_MSHRS),
      .NUM_SETS  (NUM_SETS)
  ) u_bank (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(init_done),
      .cfg      (cfg),
      .xbar     (xbar),
      .mem      (mem),
      .bump     (bump),
      .maint    (maint),
      .err      (err)
  );

endmodule
