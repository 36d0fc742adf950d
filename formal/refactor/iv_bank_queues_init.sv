// -----------------------------------------------------------------------------
// iv_bank_queues_init.sv : bank queues driven by the init sweep
// -----------------------------------------------------------------------------

module iv_bank_queues_init
  import iv_pkg::*;
#(
    parameter int IN_DEPTH  = 4,
    parameter int RSP_DEPTH = 8,
    parameter int NUM_SETS  = 256
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    // crossbar
    input  logic         req_valid,
    input  iv_req_beat_t req_beat,
    output logic         req_ready,
    output logic         rsp_valid,
    output iv_rsp_beat_t rsp_beat,
    input  logic         rsp_ready,

    // pipeline
    output logic                                  in_valid,
    output iv_req_beat_t                          in_head,
    output logic         [$clog2(IN_DEPTH+1)-1:0] in_count,
    input  logic                                  in_pop,
    output logic         [$clog2(RSP_DEPTH+1)-1:0] rsp_credits,
    input  logic         [                    1:0] rsp_reserve,
    input  logic         [                    1:0] rsp_return,
    input  logic                                  rsp_push,
    input  iv_rsp_beat_t                          rsp_push_beat
);

  // The proof starts in reset. This register holds the first cycle in reset
  // through its initial value, which is the proof's assumption and no part of
  // the design.
  logic started = 1'b0;
  logic bank_rst_n;

  always_ff @(posedge clk) started <= 1'b1;

  assign bank_rst_n = rst_n && started;

  // Init sweep of the bank's own arrays, with rows of one bit. Nothing reads
  // the rows, so only the sweep counter is left of them.
  logic init_next;
  logic tag_row;
  logic state_row;
  logic plru_row;

  iv_bank_arrays #(
      .NUM_SETS   (NUM_SETS),
      .TAG_ROW_W  (1),
      .STATE_ROW_W(1),
      .PLRU_W     (1)
  ) u_arrays (
      .clk       (clk),
      .rst_n     (bank_rst_n),
      .init_done (init_done),
      .init_next (init_next),
      .rd_en     (1'b0),
      .rd_set    ('0),
      .tag_row   (tag_row),
      .state_row (state_row),
      .plru_row  (plru_row),
      .tag_we    (1'b0),
      .tag_set   ('0),
      .tag_wrow  ('0),
      .state_we  (1'b0),
      .state_set ('0),
      .state_wrow('0),
      .plru_wrow ('0),
      .tag_flip  ('0),
      .state_flip('0)
  );

  // The queues pass their crossbar interface on as a modport, so it is
  // opened into ports here.
  iv_bank_xbar_if xbar ();

  assign xbar.req_valid = req_valid;
  assign xbar.req_beat  = req_beat;
  assign req_ready      = xbar.req_ready;
  assign rsp_valid      = xbar.rsp_valid;
  assign rsp_beat       = xbar.rsp_beat;
  assign xbar.rsp_ready = rsp_ready;

  iv_bank_queues #(
      .IN_DEPTH (IN_DEPTH),
      .RSP_DEPTH(RSP_DEPTH)
  ) u_queues (
      .clk        (clk),
      .rst_n      (bank_rst_n),
      .init_next  (init_next),
      .xbar       (xbar),
      .in_valid   (in_valid),
      .in_head    (in_head),
      .in_count   (in_count),
      .in_pop     (in_pop),
      .rsp_credits(rsp_credits),
      .rsp_reserve(rsp_reserve),
      .rsp_return (rsp_return),
      .rsp_push   (rsp_push),
      .rsp_beat   (rsp_push_beat)
  );

endmodule
