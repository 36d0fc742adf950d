// -----------------------------------------------------------------------------
// iv_mem_prefetch_chk.sv : prefetcher stream and queue assertions
// -----------------------------------------------------------------------------

module iv_mem_prefetch_chk
  import iv_pkg::*;
#(
    parameter int NUM_BANKS   = 8,
    parameter int QUEUE_DEPTH = 2,
    parameter int QCOUNT_W    = 2,
    parameter int STREAM_W    = 3
) (
    input logic clk,
    input logic rst_n,

    input logic       enable,
    input logic [3:0] distance,

    input logic [PF_STREAMS-1:0]               valid,
    input logic [PF_STREAMS-1:0]               confirmed,
    input logic [PF_STREAMS-1:0][STREAM_W-1:0] age,
    input logic                                out_valid,

    input logic [NUM_BANKS-1:0]                  push_valid,
    input logic [NUM_BANKS-1:0]                  push_ready,
    input logic [NUM_BANKS-1:0][   QCOUNT_W-1:0] queue_count,
    input logic [         31:0]                  drop_count,
    input logic [NUM_BANKS-1:0]                  pf_valid,
    input logic [NUM_BANKS-1:0][LINE_ADDR_W-1:0] pf_line,
    input logic [NUM_BANKS-1:0]                  pf_ready
);

  // properties are judged only after a first real reset
  logic active;

  iv_chk_reset u_reset (
      .clk   (clk),
      .rst_n (rst_n),
      .active(active)
  );

  localparam int BANK_BITS = $clog2(NUM_BANKS);

  // ---------------------------------------------------------------------------
  // Stream table
  // ---------------------------------------------------------------------------
  logic age_clash;

  always_comb begin
    age_clash = 1'b0;
    for (int s = 0; s < PF_STREAMS; s++) begin
      for (int t = s + 1; t < PF_STREAMS; t++) begin
        if (age[s] == age[t]) age_clash = 1'b1;
      end
    end
  end

  // the recency order stays a permutation, so exactly one stream is oldest
  a_age_order :
  assert property (@(posedge clk) disable iff (!active) !age_clash);

  a_confirmed_valid :
  assert property (@(posedge clk) disable iff (!active) (confirmed & ~valid) == '0);

  // DISTANCE 0 and ENABLE 0 issue nothing
  a_distance_zero :
  assert property (@(posedge clk) active && $past(rst_n) && $past(distance == 4'd0) |-> !out_valid);

  a_disabled :
  assert property (@(posedge clk) disable iff (!active) !enable |-> pf_valid == '0);

  // ---------------------------------------------------------------------------
  // Queues and the bank handshake
  // ---------------------------------------------------------------------------
  a_one_push :
  assert property (@(posedge clk) disable iff (!active) $onehot0(push_valid));

  // a prefetch for a full queue is dropped and counted, never written
  a_drop_counted :
  assert property (@(posedge clk)
      active && (push_valid & ~push_ready) != '0 |=> !rst_n || drop_count == $past(
      drop_count
  ) + 32'd1);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    a_queue_bound :
    assert property (@(posedge clk) disable iff (!active) queue_count[b] <= QCOUNT_W'(QUEUE_DEPTH));

    a_full_refuses :
    assert property (@(posedge clk) disable iff (!active)
        queue_count[b] == QCOUNT_W'(QUEUE_DEPTH) |-> !push_ready[b]);

    // an offer is withdrawn only when the prefetcher is switched off
    a_pf_hold :
    assert property (@(posedge clk)
        active && pf_valid[b] && !pf_ready[b] |=> !rst_n || !enable ||
            (pf_valid[b] && $stable(
        pf_line[b]
    )));

    a_pf_owner :
    assert property (@(posedge clk) disable iff (!active)
        pf_valid[b] |-> pf_line[b][BANK_BITS-1:0] == BANK_BITS'(b));

    c_queue_full :
    cover property (@(posedge clk) disable iff (!active) push_valid[b] && !push_ready[b]);
  end

endmodule
