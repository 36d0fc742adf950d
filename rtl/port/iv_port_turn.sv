// -----------------------------------------------------------------------------
// iv_port_turn.sv : hash operation turn of one port
// -----------------------------------------------------------------------------

module iv_port_turn
  import iv_pkg::*;
#(
    parameter int NUM_BANKS = 8
) (
    input logic clk,
    input logic rst_n,

    // hash operations taken into the request path, in issue order
    input logic            hash_issue,
    input logic [ID_W-1:0] hash_issue_id,
    // a hash operation whose chain limit is more than one bucket
    input logic            hash_issue_deep,

    // requests written into the request buffer with their bank
    input logic                     commit_valid,
    input logic [         ID_W-1:0] commit_id,
    input iv_opcode_e               commit_opcode,
    input logic [       BANK_W-1:0] commit_bank,

    // settle notices from the banks, and hash answers taken from the crossbar
    input logic [NUM_IDS-1:0] notice,
    input logic               answer,
    input logic [   ID_W-1:0] answer_id,

    // last response beats of ReadShared, ReadUnique and Upgrade
    input logic            read_answer,
    input logic [ID_W-1:0] read_answer_id,

    // oldest unsettled hash operation, to every bank
    output logic            turn_valid,
    output logic [ID_W-1:0] turn_id,

    // banks of unsettled hash operations and of reads that may still grant E,
    // and a hash operation with a deep chain in flight
    output logic [NUM_BANKS-1:0] hash_banks,
    output logic [NUM_BANKS-1:0] read_banks,
    output logic                 deep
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
  // Banks of unsettled operations and open reads
  // ---------------------------------------------------------------------------
  // An operation's bank is known two cycles after acceptance, well before a
  // younger operation of the port can reach decide. A read counts until its
  // bank's notice that it was granted, which comes two cycles before the
  // bank's owner flag can show an E it granted. Its answer also ends it.
  logic [NUM_IDS-1:0] hash_open;
  logic [NUM_IDS-1:0] read_open;
  logic [NUM_IDS-1:0] deep_ids;
  logic [   BANK_W-1:0] id_bank  [NUM_IDS];
  logic [NUM_BANKS-1:0] hash_banks_next;
  logic [NUM_BANKS-1:0] read_banks_next;
  logic                 commit_hash;
  logic                 commit_read;

  assign commit_hash = commit_valid && is_hash_op(commit_opcode);
  assign commit_read = commit_valid && ((commit_opcode == OP_READ_SHARED) ||
      (commit_opcode == OP_READ_UNIQUE) || (commit_opcode == OP_UPGRADE));

  always_ff @(posedge clk) begin
    if (commit_valid) id_bank[commit_id] <= commit_bank;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hash_open <= '0;
      read_open <= '0;
      deep_ids  <= '0;
    end else begin
      for (int i = 0; i < NUM_IDS; i++) begin
        if (commit_hash && commit_id == ID_W'(i)) hash_open[i] <= 1'b1;
        else if (settle_now[i]) hash_open[i] <= 1'b0;
        if (commit_read && commit_id == ID_W'(i)) read_open[i] <= 1'b1;
        else if (notice[i] || (read_answer && read_answer_id == ID_W'(i))) read_open[i] <= 1'b0;
        if (hash_issue && hash_issue_id == ID_W'(i)) deep_ids[i] <= hash_issue_deep;
        else if (answer && answer_id == ID_W'(i)) deep_ids[i] <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      hash_banks_next[b] = commit_hash && commit_bank == BANK_W'(b);
      read_banks_next[b] = commit_read && commit_bank == BANK_W'(b);
      for (int i = 0; i < NUM_IDS; i++) begin
        if (hash_open[i] && id_bank[i] == BANK_W'(b)) hash_banks_next[b] = 1'b1;
        if (read_open[i] && id_bank[i] == BANK_W'(b)) read_banks_next[b] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hash_banks <= '0;
      read_banks <= '0;
      deep       <= 1'b0;
    end else begin
      hash_banks <= hash_banks_next;
      read_banks <= read_banks_next;
      deep       <= (deep_ids != '0) || (hash_issue && hash_issue_deep);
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
