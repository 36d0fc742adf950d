// -----------------------------------------------------------------------------
// iv_port_rsp_chk.sv : hash answer order and holding slot assertions
// -----------------------------------------------------------------------------

module iv_port_rsp_chk
  import iv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // issue order queue
    input logic            hash_issue,
    input logic [ID_W-1:0] hash_issue_id,
    input logic            order_push_ready,
    input logic            order_valid,
    input logic [ID_W-1:0] order_id,
    input logic            order_pop,

    // holding slots
    input logic [NUM_IDS-1:0] held,
    input logic               hold_write,
    input logic               release_fire,
    input logic               xbar_fire,
    input logic               rsp_valid,
    input logic               rsp_hash,
    input logic [   ID_W-1:0] rsp_id,
    input logic               rsp_last,
    input logic               rsp_ready,

    // engine side
    input logic                    eng_rsp_valid,
    input logic                    eng_rsp_ready,
    input logic [        ID_W-1:0] eng_rsp_id,
    input logic [ENG_OPCODE_W-1:0] eng_rsp_opcode,
    input logic                    eng_rsp_last
);

  // properties are judged only after a first real reset
  logic active;

  iv_chk_reset u_reset (
      .clk   (clk),
      .rst_n (rst_n),
      .active(active)
  );

  // ---------------------------------------------------------------------------
  // Reference issue order
  // ---------------------------------------------------------------------------
  // Kept apart from the design queue: every ID of a hash operation taken into
  // the request path, and the order in which their answers must leave.
  localparam int CNT_W = $clog2(NUM_IDS + 1);

  logic [   ID_W-1:0] expect_id     [NUM_IDS];
  logic [   ID_W-1:0] expect_head;
  logic [   ID_W-1:0] expect_tail;
  logic [  CNT_W-1:0] expect_count;
  logic [NUM_IDS-1:0] ordered;
  logic               eng_hash_done;

  assign eng_hash_done = eng_rsp_valid && eng_rsp_ready && eng_rsp_last && ordered[eng_rsp_id];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_head  <= '0;
      expect_tail  <= '0;
      expect_count <= '0;
      ordered      <= '0;
    end else begin
      if (eng_hash_done) begin
        expect_head         <= expect_head + 1'b1;
        ordered[eng_rsp_id] <= 1'b0;
      end
      if (hash_issue) begin
        expect_id[expect_tail] <= hash_issue_id;
        expect_tail            <= expect_tail + 1'b1;
        ordered[hash_issue_id] <= 1'b1;
      end
      expect_count <= expect_count + CNT_W'(hash_issue) - CNT_W'(eng_hash_done);
    end
  end

  // ---------------------------------------------------------------------------
  // Issue order at the engine pins
  // ---------------------------------------------------------------------------
  a_hash_answer_in_order :
  assert property (@(posedge clk) disable iff (!active)
      eng_hash_done |-> (expect_count != '0) && (eng_rsp_id == expect_id[expect_head]));

  a_hash_answer_opcode :
  assert property (@(posedge clk) disable iff (!active)
      eng_hash_done |-> eng_rsp_opcode inside {4'(OP_PROBE), 4'(OP_INSERT),
                                               4'(OP_UPSERT_ADD), 4'(OP_DELETE)});

  // ---------------------------------------------------------------------------
  // Queue and slots
  // ---------------------------------------------------------------------------
  a_order_queue_room :
  assert property (@(posedge clk) disable iff (!active) hash_issue |-> order_push_ready);

  a_order_id_unique :
  assert property (@(posedge clk) disable iff (!active)
      hash_issue |-> !ordered[hash_issue_id] || (eng_hash_done && eng_rsp_id == hash_issue_id));

  a_slot_not_overwritten :
  assert property (@(posedge clk) disable iff (!active) hold_write |-> !held[rsp_id]);

  a_hold_one_beat :
  assert property (@(posedge clk) disable iff (!active) hold_write |-> rsp_last);

  a_release_from_slot :
  assert property (@(posedge clk) disable iff (!active)
      release_fire |-> order_valid && held[order_id]);

  a_oldest_not_held_twice :
  assert property (@(posedge clk) disable iff (!active)
      rsp_valid && rsp_hash |-> !(order_valid && held[order_id] && rsp_id == order_id));

  a_hash_answer_taken :
  assert property (@(posedge clk) disable iff (!active) rsp_valid && rsp_hash |-> rsp_ready);

  a_direct_is_oldest :
  assert property (@(posedge clk) disable iff (!active)
      xbar_fire && rsp_hash |-> order_valid && rsp_id == order_id && order_pop);

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  c_hash_answer_held :
  cover property (@(posedge clk) disable iff (!active) hold_write);

  c_held_released :
  cover property (@(posedge clk) disable iff (!active) release_fire);

  c_hold_and_release :
  cover property (@(posedge clk) disable iff (!active) hold_write && release_fire);

endmodule
