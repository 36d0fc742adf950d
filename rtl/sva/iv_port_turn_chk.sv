// -----------------------------------------------------------------------------
// iv_port_turn_chk.sv : hash turn of one port
// -----------------------------------------------------------------------------

module iv_port_turn_chk
  import iv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic               hash_issue,
    input logic [   ID_W-1:0] hash_issue_id,
    input logic               order_push_ready,
    input logic               order_pop,
    input logic [   ID_W-1:0] order_id,
    input logic [NUM_IDS-1:0] notice,
    input logic [NUM_IDS-1:0] read_ids,
    input logic               turn_valid,
    input logic [   ID_W-1:0] turn_id
);

  // properties are judged only after a first real reset
  logic active;

  iv_chk_reset u_reset (
      .clk   (clk),
      .rst_n (rst_n),
      .active(active)
  );

  // ===========================================================================
  // IDs in the order queue
  // ===========================================================================
  logic [NUM_IDS-1:0] queued;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued <= '0;
    end else begin
      for (int i = 0; i < NUM_IDS; i++) begin
        if (hash_issue && hash_issue_id == ID_W'(i)) queued[i] <= 1'b1;
        else if (order_pop && order_id == ID_W'(i)) queued[i] <= 1'b0;
      end
    end
  end

  a_order_room :
  assert property (@(posedge clk) disable iff (!active) hash_issue |-> order_push_ready);

  // an ID is used again only after its old entry has left
  a_issue_once :
  assert property (@(posedge clk) disable iff (!active) hash_issue |-> !queued[hash_issue_id]);

  // a bank reports only an operation that the port still orders, or a read
  // still counted
  for (genvar i = 0; i < NUM_IDS; i++) begin : g_notice
    a_notice_queued :
    assert property (@(posedge clk) disable iff (!active) notice[i] |-> queued[i] || read_ids[i]);
  end

  // the turn names an operation still in the queue
  a_turn_queued :
  assert property (@(posedge clk) disable iff (!active) turn_valid |-> queued[turn_id]);

endmodule
