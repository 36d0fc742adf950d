// -----------------------------------------------------------------------------
// iv_port_turn.sv : hash operation turn of one port
// -----------------------------------------------------------------------------

module iv_port_turn
  import iv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // hash operations taken into the request path, in issue order
    input logic            hash_issue,
    input logic [ID_W-1:0] hash_issue_id,

    // a hash operation whose chain limit is more than one bucket
    input logic hash_issue_deep,

    // settle notices from the banks, and hash answers taken from the crossbar
    input logic [NUM_IDS-1:0] notice,
    input logic               answer,
    input logic [   ID_W-1:0] answer_id,

    // ReadShared, ReadUnique and Upgrade accepted, and their last response beats
    input logic read_issue,
    input logic read_answer,

    // oldest unsettled hash operation, to every bank
    output logic            turn_valid,
    output logic [ID_W-1:0] turn_id,

    // a read that may grant E is in flight, or a hash operation with a deep chain
    output logic reading,
    output logic deep
);

  localparam int ORDER_CNT_W = $clog2(NUM_IDS + 1);

  // ---------------------------------------------------------------------------
  // Issue order
  // ---------------------------------------------------------------------------
  // An ID is used again only after its answer has left the port, which is
  // after every older answer, so its old entry has been popped by then and
  // the queue never holds an ID twice.
  logic                   order_valid;
  logic [       ID_W-1:0] order_id;
  logic                   order_pop;
  // Room and occupancy are read only by the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                   order_push_ready;
  logic [ORDER_CNT_W-1:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */

  iv_fifo #(
      .WIDTH(ID_W),
      .DEPTH(NUM_IDS)
  ) u_order_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(hash_issue),
      .push_ready(order_push_ready),
      .push_data (hash_issue_id),
      .pop_valid (order_valid),
      .pop_ready (order_pop),
      .pop_data  (order_id),
      .count     (order_count)
  );

  // ---------------------------------------------------------------------------
  // Settled flags
  // ---------------------------------------------------------------------------
  logic [NUM_IDS-1:0] settled;
  logic [NUM_IDS-1:0] settle_now;

  always_comb begin
    settle_now = notice;
    if (answer) settle_now[answer_id] = 1'b1;
  end

  assign order_pop = order_valid && (settled[order_id] || settle_now[order_id]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled <= '0;
    end else begin
      for (int i = 0; i < NUM_IDS; i++) begin
        if (hash_issue && hash_issue_id == ID_W'(i)) settled[i] <= 1'b0;
        else if (settle_now[i]) settled[i] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reads and deep chains in flight
  // ---------------------------------------------------------------------------
  // Both flags leave from registers. A read is counted until its response
  // reaches the port, which is after its bank has recorded any E it grants.
  logic [   ID_W:0] reads;
  logic [NUM_IDS-1:0] deep_ids;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads    <= '0;
      deep_ids <= '0;
      reading  <= 1'b0;
      deep     <= 1'b0;
    end else begin
      reads <= reads + (ID_W + 1)'(read_issue) - (ID_W + 1)'(read_answer);
      for (int i = 0; i < NUM_IDS; i++) begin
        if (hash_issue && hash_issue_id == ID_W'(i)) deep_ids[i] <= hash_issue_deep;
        else if (answer && answer_id == ID_W'(i)) deep_ids[i] <= 1'b0;
      end
      reading <= (reads != '0) || read_issue;
      deep    <= (deep_ids != '0) || (hash_issue && hash_issue_deep);
    end
  end

  // ---------------------------------------------------------------------------
  // Turn register
  // ---------------------------------------------------------------------------
  // The banks compare against this register with no logic before it. A head
  // that settles this cycle is not shown, so a bank never sees a turn that
  // has already moved on.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn_valid <= 1'b0;
      turn_id    <= '0;
    end else begin
      turn_valid <= order_valid && !order_pop;
      turn_id    <= order_id;
    end
  end

endmodule
