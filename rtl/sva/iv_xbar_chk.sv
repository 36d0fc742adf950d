// -----------------------------------------------------------------------------
// iv_xbar_chk.sv : crossbar order, integrity and bound checks
// -----------------------------------------------------------------------------

module iv_xbar_chk
  import iv_pkg::*;
#(
    parameter int NUM_PORTS = 16,
    parameter int NUM_BANKS = 8,
    parameter int PORT_MSGS = REQ_CREDITS,
    parameter int IO_MSGS   = 8,
    // cycles a requester may take to offer a message after its enqueue
    parameter int REQ_LAG   = 2
) (
    input logic clk,
    input logic rst_n,

    input logic         [  NUM_PORTS:0][NUM_BANKS-1:0] req_valid,
    input iv_req_beat_t [  NUM_PORTS:0][NUM_BANKS-1:0] req_beat,
    input logic         [  NUM_PORTS:0][NUM_BANKS-1:0] req_ready,
    input logic         [  NUM_PORTS:0]                req_enq,
    input logic         [  NUM_PORTS:0][   BANK_W-1:0] req_enq_bank,
    input logic         [NUM_BANKS-1:0]                out_req_valid,
    input iv_req_beat_t [NUM_BANKS-1:0]                out_req_beat,
    input logic         [NUM_BANKS-1:0]                out_req_ready,
    input logic         [NUM_BANKS-1:0]                order_refused,

    input logic         [NUM_BANKS-1:0] rsp_valid,
    input iv_rsp_beat_t [NUM_BANKS-1:0] rsp_beat,
    input logic         [NUM_BANKS-1:0] rsp_ready,
    input logic         [NUM_BANKS-1:0] rsp_skid_valid,
    input logic         [NUM_BANKS-1:0] rsp_head_valid,
    input iv_rsp_beat_t [NUM_BANKS-1:0] rsp_head_beat,
    input logic         [NUM_BANKS-1:0] rsp_head_taken,
    input logic         [  NUM_PORTS:0] out_rsp_valid,
    input iv_rsp_beat_t [  NUM_PORTS:0] out_rsp_beat,
    input logic         [  NUM_PORTS:0] out_rsp_ready,

    input logic [NUM_PORTS-1:0][NUM_BANKS-1:0] delivered,
    input logic [NUM_BANKS-1:0][MAX_PORTS-1:0] bank_delivered,

    input logic        [NUM_BANKS-1:0]                snp_valid,
    input iv_snp_req_t [NUM_BANKS-1:0]                snp_req,
    input logic        [NUM_BANKS-1:0]                snp_ready,
    input logic        [NUM_PORTS-1:0]                out_snp_valid,
    input iv_snp_msg_t [NUM_PORTS-1:0]                out_snp,
    input logic        [NUM_PORTS-1:0]                out_snp_ready,
    input logic        [NUM_BANKS-1:0]                snp_held_valid,
    input iv_snp_req_t [NUM_BANKS-1:0]                snp_held_req,
    input logic        [NUM_BANKS-1:0]                snp_held_done,
    input logic        [NUM_BANKS-1:0][NUM_PORTS-1:0] snp_take,

    input logic             [NUM_PORTS-1:0] snpr_valid,
    input iv_snp_rsp_beat_t [NUM_PORTS-1:0] snpr_beat,
    input logic             [NUM_PORTS-1:0] snpr_ready,
    input logic             [NUM_BANKS-1:0] out_snpr_valid,
    input iv_snp_rsp_beat_t [NUM_BANKS-1:0] out_snpr_beat,
    input logic             [NUM_BANKS-1:0] out_snpr_ready
);

  // properties are judged only after a first real reset
  logic active;

  iv_chk_reset u_reset (
      .clk   (clk),
      .rst_n (rst_n),
      .active(active)
  );

  localparam int NUM_SRCS = NUM_PORTS + 1;
  localparam int IO_INDEX = NUM_PORTS;
  localparam int BANK_BITS = $clog2(NUM_BANKS);
  localparam int SRC_IDX_W = $clog2(NUM_SRCS + 1);
  // messages held in requesters for one bank, plus one in the output register
  localparam int ORDER_MSGS = NUM_PORTS * PORT_MSGS + IO_MSGS + 1;
  localparam int ORDER_IDX_W = $clog2(ORDER_MSGS);
  // Every older beat takes one ready cycle once the message is enqueued. Two
  // cycles more cover the output register and a requester's lag.
  localparam int WAIT_BOUND = NUM_PORTS * PORT_MSGS + 2 * IO_MSGS + 2 + REQ_LAG;
  localparam int RSP_WAIT_BOUND = 2 * (NUM_BANKS - 1);
  localparam int SNP_WAIT_BOUND = NUM_BANKS - 1;
  localparam int SNPR_WAIT_BOUND = 2 * (NUM_PORTS - 1);

  function automatic logic [SRC_IDX_W-1:0] src_index(logic [SRC_W-1:0] id);
    if (id == SRC_IO) return SRC_IDX_W'(IO_INDEX);
    if (id < SRC_W'(NUM_PORTS)) return SRC_IDX_W'(id);
    return SRC_IDX_W'(NUM_SRCS);
  endfunction

  // ===========================================================================
  // Request crossbar
  // ===========================================================================
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_req
    logic         [   NUM_SRCS-1:0]                in_fire;
    logic                                          out_fire;
    iv_req_beat_t                                  in_beat;
    iv_req_beat_t                                  hold_beat;
    logic                                          hold_valid;
    logic         [ ORDER_MSGS-1:0][SRC_IDX_W-1:0] expect_src;
    logic         [ ORDER_MSGS-1:0][         31:0] expect_stamp;
    logic         [ORDER_IDX_W-1:0]                expect_head;
    logic         [  ORDER_IDX_W:0]                expect_count;
    logic         [           31:0]                ready_cycles;
    logic                                          in_message;
    logic         [      SRC_W-1:0]                message_src;
    logic         [       ID_W-1:0]                message_id;

    for (genvar s = 0; s < NUM_SRCS; s++) begin : g_in
      assign in_fire[s] = req_valid[s][b] && req_ready[s][b];
    end

    assign out_fire = out_req_valid[b] && out_req_ready[b];

    always_comb begin
      in_beat = '0;
      for (int s = 0; s < NUM_SRCS; s++) begin
        if (in_fire[s]) in_beat = req_beat[s][b];
      end
    end

    // scoreboard of enqueue order, lowest requester first within a cycle
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        expect_head  <= '0;
        expect_count <= '0;
        ready_cycles <= '0;
        hold_valid   <= 1'b0;
        in_message   <= 1'b0;
      end else begin
        logic [  ORDER_IDX_W:0] count;
        logic [ORDER_IDX_W-1:0] head;
        logic [ORDER_IDX_W-1:0] slot;
        count = expect_count;
        head  = expect_head;
        if (out_fire && out_req_beat[b].last && count != '0) begin
          head  = (head == ORDER_IDX_W'(ORDER_MSGS - 1)) ? '0 : head + 1'b1;
          count = count - 1'b1;
        end
        for (int s = 0; s < NUM_SRCS; s++) begin
          if (req_enq[s] && req_enq_bank[s] == BANK_W'(b) && 32'(count) < ORDER_MSGS) begin
            slot = ORDER_IDX_W'((32'(head) + 32'(count)) % ORDER_MSGS);
            expect_src[slot]   <= SRC_IDX_W'(s);
            expect_stamp[slot] <= ready_cycles;
            count = count + 1'b1;
          end
        end
        expect_head  <= head;
        expect_count <= count;
        if (out_req_ready[b]) ready_cycles <= ready_cycles + 1;

        if (in_fire != '0) hold_beat <= in_beat;
        if (in_fire != '0) hold_valid <= 1'b1;
        else if (out_fire) hold_valid <= 1'b0;

        if (out_fire) begin
          in_message  <= !out_req_beat[b].last;
          message_src <= out_req_beat[b].src;
          message_id  <= out_req_beat[b].id;
        end
      end
    end

    // order per bank equals enqueue order
    a_req_order :
    assert property (@(posedge clk) disable iff (!active)
        out_fire && !out_req_beat[b].beat |->
        expect_count != '0 && src_index(
        out_req_beat[b].src
    ) == expect_src[expect_head]);

    a_req_order_room :
    assert property (@(posedge clk) disable iff (!active) !order_refused[b]);

    a_req_no_overflow :
    assert property (@(posedge clk) disable iff (!active) 32'(expect_count) <= ORDER_MSGS);

    // no beat lost, duplicated or changed
    a_req_one_in :
    assert property (@(posedge clk) disable iff (!active) $onehot0(in_fire));

    a_req_not_lost :
    assert property (@(posedge clk) disable iff (!active) in_fire != '0 |-> !hold_valid || out_fire);

    a_req_not_made :
    assert property (@(posedge clk) disable iff (!active)
        out_fire |-> hold_valid && out_req_beat[b] == hold_beat);

    a_req_enqueued :
    assert property (@(posedge clk) disable iff (!active) out_fire |-> expect_count != '0);

    // two-beat messages stay contiguous
    a_req_second_beat :
    assert property (@(posedge clk) disable iff (!active)
        out_fire && in_message |->
        out_req_beat[b].beat && out_req_beat[b].last &&
        out_req_beat[b].src == message_src && out_req_beat[b].id == message_id);

    a_req_first_beat :
    assert property (@(posedge clk) disable iff (!active)
        out_fire && !in_message |-> !out_req_beat[b].beat);

    // wait bound, in cycles in which the bank is ready
    a_req_wait_bound :
    assert property (@(posedge clk) disable iff (!active)
        expect_count != '0 |-> (ready_cycles - expect_stamp[expect_head]) <= WAIT_BOUND);

    // While the bank has work, a ready cycle without a beat must be followed
    // by a beat within the requester's lag, so no head of line can block.
    logic [31:0] idle_ready;

    always_ff @(posedge clk) begin
      if (!rst_n || out_fire || (expect_count == '0 && !out_req_valid[b])) idle_ready <= '0;
      else if (out_req_ready[b]) idle_ready <= idle_ready + 1;
    end

    a_req_hol_bound :
    assert property (@(posedge clk) disable iff (!active) idle_ready <= 1 + REQ_LAG);

    a_req_out_stable :
    assert property (@(posedge clk) disable iff (!active)
        out_req_valid[b] && !out_req_ready[b] |=> out_req_valid[b] && $stable(
        out_req_beat[b]
    ));
  end

  // requesters hold an offered beat
  for (genvar s = 0; s < NUM_SRCS; s++) begin : g_req_src
    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
      a_req_in_stable :
      assert property (@(posedge clk) disable iff (!active)
          req_valid[s][b] && !req_ready[s][b] |=> req_valid[s][b] && $stable(
          req_beat[s][b]
      ));
    end
  end

  // ===========================================================================
  // Response crossbar
  // ===========================================================================
  logic [NUM_SRCS-1:0] rsp_load;

  function automatic logic dst_loaded(logic [SRC_IDX_W-1:0] index);
    if (index >= SRC_IDX_W'(NUM_SRCS)) return 1'b0;
    return rsp_load[index];
  endfunction

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_rsp_bank
    logic [31:0] waited;

    a_rsp_dst_legal :
    assert property (@(posedge clk) disable iff (!active) rsp_valid[b] |-> src_index(
        rsp_beat[b].dst
    ) < SRC_IDX_W'(NUM_SRCS));

    a_rsp_in_stable :
    assert property (@(posedge clk) disable iff (!active)
        rsp_valid[b] && !rsp_ready[b] |=> rsp_valid[b] && $stable(
        rsp_beat[b]
    ));

    // beats the destination took from other banks while this bank's head
    // beat waited
    always_ff @(posedge clk) begin
      if (!rst_n || !rsp_head_valid[b] || rsp_head_taken[b]) waited <= '0;
      else if (dst_loaded(src_index(rsp_head_beat[b].dst))) waited <= waited + 1;
    end

    // the skid register keeps a beat that was not taken, ahead of the next
    a_rsp_ready_registered :
    assert property (@(posedge clk) disable iff (!active) rsp_ready[b] == !rsp_skid_valid[b]);

    a_rsp_skid_load :
    assert property (@(posedge clk) disable iff (!active)
        rsp_valid[b] && rsp_ready[b] && !rsp_head_taken[b]
        |=> rsp_skid_valid[b] && rsp_head_beat[b] == $past(
        rsp_beat[b]
    ));

    a_rsp_skid_hold :
    assert property (@(posedge clk) disable iff (!active)
        rsp_skid_valid[b] && !rsp_head_taken[b] |=> rsp_skid_valid[b] && $stable(
        rsp_head_beat[b]
    ));

    c_rsp_skid_wait :
    cover property (@(posedge clk) disable iff (!active)
        rsp_skid_valid[b] && !rsp_head_taken[b] && rsp_valid[b]);

    a_rsp_head_source :
    assert property (@(posedge clk) disable iff (!active)
        rsp_head_taken[b] && !rsp_skid_valid[b] |-> rsp_valid[b] && rsp_ready[b]);

    a_rsp_wait_bound :
    assert property (@(posedge clk) disable iff (!active) waited <= RSP_WAIT_BOUND);
  end

  for (genvar s = 0; s < NUM_SRCS; s++) begin : g_rsp_dst
    logic         [NUM_BANKS-1:0] in_fire;
    logic                         out_fire;
    iv_rsp_beat_t                 in_beat;
    iv_rsp_beat_t                 hold_beat;
    logic                         hold_valid;
    logic                         in_message;
    logic         [   BANK_W-1:0] message_bank;
    logic         [     ID_W-1:0] message_id;

    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_in
      assign in_fire[b] = rsp_head_valid[b] && rsp_head_taken[b] && src_index(
          rsp_head_beat[b].dst
      ) == SRC_IDX_W'(s);
    end

    assign rsp_load[s] = in_fire != '0;
    assign out_fire    = out_rsp_valid[s] && out_rsp_ready[s];

    always_comb begin
      in_beat = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (in_fire[b]) in_beat = rsp_head_beat[b];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        hold_valid <= 1'b0;
        in_message <= 1'b0;
      end else begin
        if (in_fire != '0) hold_beat <= in_beat;
        if (in_fire != '0) hold_valid <= 1'b1;
        else if (out_fire) hold_valid <= 1'b0;
        if (out_fire) begin
          in_message   <= !out_rsp_beat[s].last;
          message_bank <= out_rsp_beat[s].bank;
          message_id   <= out_rsp_beat[s].id;
        end
      end
    end

    a_rsp_routed :
    assert property (@(posedge clk) disable iff (!active) out_rsp_valid[s] |-> src_index(
        out_rsp_beat[s].dst
    ) == SRC_IDX_W'(s));

    a_rsp_one_in :
    assert property (@(posedge clk) disable iff (!active) $onehot0(in_fire));

    a_rsp_not_lost :
    assert property (@(posedge clk) disable iff (!active) in_fire != '0 |-> !hold_valid || out_fire);

    a_rsp_not_made :
    assert property (@(posedge clk) disable iff (!active)
        out_fire |-> hold_valid && out_rsp_beat[s] == hold_beat);

    a_rsp_contiguous :
    assert property (@(posedge clk) disable iff (!active)
        out_fire && in_message |->
        out_rsp_beat[s].bank == message_bank && out_rsp_beat[s].id == message_id);

    a_rsp_out_stable :
    assert property (@(posedge clk) disable iff (!active)
        out_rsp_valid[s] && !out_rsp_ready[s] |=> out_rsp_valid[s] && $stable(
        out_rsp_beat[s]
    ));
  end

  // ===========================================================================
  // Delivery notices
  // ===========================================================================
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_delivered
    for (genvar p = 0; p < MAX_PORTS; p++) begin : g_port
      if (p < NUM_PORTS) begin : g_used
        a_delivered_passed :
        assert property (@(posedge clk) disable iff (!active) bank_delivered[b][p] == delivered[p][b]);
      end else begin : g_unused
        a_delivered_unused :
        assert property (@(posedge clk) disable iff (!active) !bank_delivered[b][p]);
      end
    end
  end

  // ===========================================================================
  // Snoop multicast
  // ===========================================================================
  logic [NUM_BANKS-1:0][NUM_PORTS-1:0] snp_taken;
  logic [NUM_BANKS-1:0][NUM_PORTS-1:0] snpr_load;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_snp_bank
    logic [NUM_PORTS-1:0] taken;
    logic [MAX_PORTS-1:0] port_mask;

    assign snp_taken[b] = taken;

    assign port_mask = MAX_PORTS'((33'd1 << NUM_PORTS) - 1);

    always_ff @(posedge clk) begin
      if (!rst_n || snp_held_done[b]) taken <= '0;
      else taken <= taken | snp_take[b];
    end

    // the bank's snoop is loaded into the hold register behind a registered ready
    a_snp_ready_registered :
    assert property (@(posedge clk) disable iff (!active) snp_ready[b] == !snp_held_valid[b]);

    a_snp_held_load :
    assert property (@(posedge clk) disable iff (!active)
        snp_valid[b] && snp_ready[b] |=> snp_held_valid[b] && snp_held_req[b] == $past(
        snp_req[b]
    ));

    a_snp_held_stable :
    assert property (@(posedge clk) disable iff (!active)
        snp_held_valid[b] && !snp_held_done[b] |=> snp_held_valid[b] && $stable(
        snp_held_req[b]
    ));

    a_snp_targets_legal :
    assert property (@(posedge clk) disable iff (!active)
        snp_held_valid[b] |-> (snp_held_req[b].targets & ~port_mask) == '0);

    // every target takes the snoop exactly once, and nobody else does
    a_snp_take_once :
    assert property (@(posedge clk) disable iff (!active) (snp_take[b] & taken) == '0);

    a_snp_take_target :
    assert property (@(posedge clk) disable iff (!active)
        (snp_take[b] & ~({NUM_PORTS{snp_held_valid[b]}} &
                          snp_held_req[b].targets[NUM_PORTS-1:0])) == '0);

    c_snp_held_wait :
    cover property (@(posedge clk) disable iff (!active)
        snp_held_valid[b] && !snp_held_done[b] && snp_valid[b]);

    a_snp_done_all :
    assert property (@(posedge clk) disable iff (!active)
        snp_held_done[b] |->
        snp_held_valid[b] && (taken | snp_take[b]) == snp_held_req[b].targets[NUM_PORTS-1:0]);

    a_snp_done_early :
    assert property (@(posedge clk) disable iff (!active)
        snp_held_valid[b] && (taken | snp_take[b]) == snp_held_req[b].targets[NUM_PORTS-1:0]
        |-> snp_held_done[b]);

    a_snp_in_stable :
    assert property (@(posedge clk) disable iff (!active)
        snp_valid[b] && !snp_ready[b] |=> snp_valid[b] && $stable(
        snp_req[b]
    ));
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_snp_port
    logic        [NUM_BANKS-1:0] in_fire;
    logic                        out_fire;
    iv_snp_msg_t                 in_msg;
    iv_snp_msg_t                 hold_msg;
    logic                        hold_valid;

    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_in
      assign in_fire[b] = snp_take[b][p];
    end

    assign out_fire = out_snp_valid[p] && out_snp_ready[p];

    always_comb begin
      in_msg = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (in_fire[b]) begin
          in_msg.bank = BANK_W'(b);
          in_msg.line = snp_held_req[b].line;
          in_msg.kind = snp_held_req[b].kind;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) hold_valid <= 1'b0;
      else begin
        if (in_fire != '0) hold_msg <= in_msg;
        if (in_fire != '0) hold_valid <= 1'b1;
        else if (out_fire) hold_valid <= 1'b0;
      end
    end

    // snoops other banks delivered here while this bank's one waited
    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_wait
      logic [31:0] waited;

      always_ff @(posedge clk) begin
        if (!rst_n || !snp_held_valid[b] || !snp_held_req[b].targets[p] || snp_taken[b][p] ||
            snp_take[b][p])
          waited <= '0;
        else if (in_fire != '0) waited <= waited + 1;
      end

      a_snp_wait_bound :
      assert property (@(posedge clk) disable iff (!active) waited <= SNP_WAIT_BOUND);
    end

    a_snp_one_in :
    assert property (@(posedge clk) disable iff (!active) $onehot0(in_fire));

    a_snp_not_lost :
    assert property (@(posedge clk) disable iff (!active) in_fire != '0 |-> !hold_valid || out_fire);

    a_snp_not_made :
    assert property (@(posedge clk) disable iff (!active)
        out_fire |-> hold_valid && out_snp[p] == hold_msg);

    a_snp_out_stable :
    assert property (@(posedge clk) disable iff (!active)
        out_snp_valid[p] && !out_snp_ready[p] |=> out_snp_valid[p] && $stable(
        out_snp[p]
    ));
  end

  // ===========================================================================
  // Snoop answers
  // ===========================================================================
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_snpr_port
    logic [BANK_BITS-1:0] target;
    logic [         31:0] waited;

    assign target = snpr_beat[p].line[BANK_BITS-1:0];

    // answers the bank took from other ports while this one waited
    always_ff @(posedge clk) begin
      if (!rst_n || !snpr_valid[p] || snpr_ready[p]) waited <= '0;
      else if (snpr_load[target] != '0) waited <= waited + 1;
    end

    a_snpr_wait_bound :
    assert property (@(posedge clk) disable iff (!active) waited <= SNPR_WAIT_BOUND);

    a_snpr_in_stable :
    assert property (@(posedge clk) disable iff (!active)
        snpr_valid[p] && !snpr_ready[p] |=> snpr_valid[p] && $stable(
        snpr_beat[p]
    ));
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_snpr_bank
    logic             [  NUM_PORTS-1:0] in_fire;
    logic                               out_fire;
    iv_snp_rsp_beat_t                   in_beat;
    // the merge holds up to two beats, in its output and skid registers
    iv_snp_rsp_beat_t [            1:0] hold_beat;
    logic             [            1:0] hold_count;
    logic                               in_message;
    logic             [     PORT_W-1:0] message_port;
    logic             [LINE_ADDR_W-1:0] message_line;

    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_in
      assign in_fire[p] = snpr_valid[p] && snpr_ready[p] &&
                          snpr_beat[p].line[BANK_BITS-1:0] == BANK_BITS'(b);
    end

    assign out_fire     = out_snpr_valid[b] && out_snpr_ready[b];
    assign snpr_load[b] = in_fire;

    always_comb begin
      in_beat = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (in_fire[p]) in_beat = snpr_beat[p];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        hold_count <= '0;
        in_message <= 1'b0;
      end else begin
        if (out_fire) hold_beat[0] <= hold_beat[1];
        if (in_fire != '0) hold_beat[hold_count-2'(out_fire)] <= in_beat;
        hold_count <= hold_count + 2'(in_fire != '0) - 2'(out_fire);
        if (out_fire) begin
          in_message   <= !out_snpr_beat[b].last;
          message_port <= out_snpr_beat[b].port;
          message_line <= out_snpr_beat[b].line;
        end
      end
    end

    a_snpr_routed :
    assert property (@(posedge clk) disable iff (!active)
        out_snpr_valid[b] |-> out_snpr_beat[b].line[BANK_BITS-1:0] == BANK_BITS'(b));

    a_snpr_one_in :
    assert property (@(posedge clk) disable iff (!active) $onehot0(in_fire));

    a_snpr_not_lost :
    assert property (@(posedge clk) disable iff (!active)
        in_fire != '0 |-> hold_count < 2'd2 || out_fire);

    a_snpr_not_made :
    assert property (@(posedge clk) disable iff (!active)
        out_fire |-> hold_count != '0 && out_snpr_beat[b] == hold_beat[0]);

    a_snpr_held_order :
    assert property (@(posedge clk) disable iff (!active)
        hold_count != '0 |-> out_snpr_valid[b] && out_snpr_beat[b] == hold_beat[0]);

    a_snpr_contiguous :
    assert property (@(posedge clk) disable iff (!active)
        out_fire && in_message |->
        out_snpr_beat[b].port == message_port && out_snpr_beat[b].line == message_line &&
        out_snpr_beat[b].beat && out_snpr_beat[b].last);

    a_snpr_out_stable :
    assert property (@(posedge clk) disable iff (!active)
        out_snpr_valid[b] && !out_snpr_ready[b] |=> out_snpr_valid[b] && $stable(
        out_snpr_beat[b]
    ));
  end

endmodule
