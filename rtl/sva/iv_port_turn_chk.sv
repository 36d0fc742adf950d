// -----------------------------------------------------------------------------
// iv_port_turn_chk.sv : hash operations of one port cleared in order
// -----------------------------------------------------------------------------

module iv_port_turn_chk
  import iv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic               hash_issue,
    input logic [   ID_W-1:0] hash_issue_id,
    input logic [NUM_IDS-1:0] notice,
    input logic [NUM_IDS-1:0] settle_now,
    input logic [NUM_IDS-1:0] open,
    input logic [NUM_IDS-1:0] read_open,
    input logic [NUM_IDS-1:0] risky,
    input logic [NUM_IDS-1:0] sampled,
    input logic [NUM_IDS-1:0] guard_held,
    input logic [NUM_IDS-1:0] clear,
    input logic [NUM_IDS-1:0] clear_next
);

  // properties are judged only after a first real reset
  logic active;

  iv_chk_reset u_reset (
      .clk   (clk),
      .rst_n (rst_n),
      .active(active)
  );

  // ===========================================================================
  // Issue numbers
  // ===========================================================================
  // The checker numbers the operations itself, so the order it judges by is
  // independent of the age matrix of the design.
  logic [ID_W:0] seq[NUM_IDS];
  logic [ID_W:0] next_seq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_seq <= '0;
    end else if (hash_issue) begin
      seq[hash_issue_id] <= next_seq;
      next_seq <= next_seq + 1'b1;
    end
  end

  // ===========================================================================
  // Open operations
  // ===========================================================================
  // an ID is used again only after its operation has settled
  a_issue_once :
  assert property (@(posedge clk) disable iff (!active) hash_issue |-> !open[hash_issue_id]);

  // A bank reports only an open operation or an open read. An operation
  // settles only once it has shown clear, which is when a bank ends the
  // guards of a Probe that read before it was clear.
  for (genvar i = 0; i < NUM_IDS; i++) begin : g_notice
    a_notice_open :
    assert property (@(posedge clk) disable iff (!active) notice[i] |-> open[i] || read_open[i]);

    a_settle_clear :
    assert property (@(posedge clk) disable iff (!active) open[i] && settle_now[i] |-> clear[i]);
  end

  // ===========================================================================
  // Clear operations
  // ===========================================================================
  // No open operation that may still take effect late is older than one
  // that is cleared, judged pair by pair.
  logic [NUM_IDS-1:0] passed;

  always_comb begin
    passed = '0;
    for (int i = 0; i < NUM_IDS; i++) begin
      for (int j = 0; j < NUM_IDS; j++) begin
        if (open[i] && open[j] && !settle_now[j] && (risky[j] || !sampled[j]) && !guard_held[j] &&
            (ID_W + 1)'(seq[j] - next_seq) < (ID_W + 1)'(seq[i] - next_seq)) begin
          passed[i] = 1'b1;
        end
      end
    end
  end

  for (genvar i = 0; i < NUM_IDS; i++) begin : g_clear
    a_clear_in_order :
    assert property (@(posedge clk) disable iff (!active) clear_next[i] |-> !passed[i]);

    a_clear_open :
    assert property (@(posedge clk) disable iff (!active) clear_next[i] |-> open[i]);

    // other ports judge by the clear bits, so a cleared operation stays clear
    a_clear_kept :
    assert property (@(posedge clk) disable iff (!active)
        clear[i] && open[i] && !settle_now[i] |-> clear_next[i]);
  end

  // the oldest open operation is always clear
  logic [NUM_IDS-1:0] oldest;

  always_comb begin
    oldest = open;
    for (int i = 0; i < NUM_IDS; i++) begin
      for (int j = 0; j < NUM_IDS; j++) begin
        if (open[i] && open[j] &&
            (ID_W + 1)'(seq[j] - next_seq) < (ID_W + 1)'(seq[i] - next_seq)) begin
          oldest[i] = 1'b0;
        end
      end
    end
  end

  a_oldest_clear :
  assert property (@(posedge clk) disable iff (!active)
      ((oldest & ~settle_now) != '0) |-> (clear_next & oldest) != '0);

endmodule
