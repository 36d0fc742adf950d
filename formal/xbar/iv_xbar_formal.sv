// -----------------------------------------------------------------------------
// iv_xbar_formal.sv : request crossbar order, loss and wait-bound proofs
// -----------------------------------------------------------------------------

module iv_xbar_formal
  import iv_pkg::*;
#(
    parameter int NUM_PORTS       = 2,
    parameter int NUM_BANKS       = 2,
    parameter int CREDITS         = 2,
    // property group: 0 order, 1 head-of-line bound, 2 message age, 3 integrity
    parameter int CHECK           = 0,
    // 1: reset may be asserted in any cycle, 0: only in the first
    parameter bit FREE_RESET      = 1,
    // 1: a credit covers a whole message rather than one beat
    parameter bit MESSAGE_CREDITS = 0,
    // 1: every message goes to bank 0, the others stay idle
    parameter bit ONE_BANK        = 0,
    // ready cycles a head-of-line message may wait for its first beat
    parameter int HOL_BOUND       = 1,
    // ready cycles from enqueue to first beat for any message
    parameter int MSG_BOUND       = 8
) (
    input logic clk,
    input logic rst_n,

    // free choices of the environment
    input logic [  NUM_PORTS:0]             new_msg,
    input logic [  NUM_PORTS:0][BANK_W-1:0] new_bank,
    input logic [  NUM_PORTS:0]             new_two,
    input logic [NUM_BANKS-1:0]             bank_ready,
    input logic [  NUM_PORTS:0]             watch_pick,
    input logic [  NUM_PORTS:0]             pick_first,
    input logic [  NUM_PORTS:0]             pick_second
);

  localparam int NUM_SRCS = NUM_PORTS + 1;
  localparam int SEQ_W = 2;
  localparam int BANK_IDX_W = $clog2(NUM_BANKS);
  localparam int IDX_W = $clog2(NUM_SRCS);
  localparam int AGE_W = $clog2(MSG_BOUND + 2);
  localparam int CREDIT_W = $clog2(CREDITS + 1);

  // ---------------------------------------------------------------------------
  // Reset for the first cycle
  // ---------------------------------------------------------------------------
  // The solver starts from this value; nothing in the design relies on it.
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started)
      assume (!rst_n);
      else if (!FREE_RESET) assume (rst_n);
    if (ONE_BANK) assume (new_bank == '0);
  end

  // ---------------------------------------------------------------------------
  // Crossbar with idle response and snoop channels
  // ---------------------------------------------------------------------------
  logic         [ NUM_SRCS-1:0][NUM_BANKS-1:0] req_valid;
  iv_req_beat_t [ NUM_SRCS-1:0][NUM_BANKS-1:0] req_beat;
  logic         [ NUM_SRCS-1:0][NUM_BANKS-1:0] req_ready;
  logic         [ NUM_SRCS-1:0]                req_enq;
  logic         [ NUM_SRCS-1:0][   BANK_W-1:0] req_enq_bank;
  logic         [NUM_BANKS-1:0]                out_valid;
  iv_req_beat_t [NUM_BANKS-1:0]                out_beat;

  /* verilator lint_off PINCONNECTEMPTY */
  iv_xbar_flat #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_BANKS(NUM_BANKS),
      .PORT_MSGS(CREDITS),
      .IO_MSGS  (CREDITS)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .req_valid      (req_valid),
      .req_beat       (req_beat),
      .req_ready      (req_ready),
      .req_enq        (req_enq),
      .req_enq_bank   (req_enq_bank),
      .rsp_valid      (),
      .rsp_beat       (),
      .rsp_ready      ('1),
      .delivered      ('0),
      .snp_valid      (),
      .snp            (),
      .snp_ready      ('1),
      .snpr_valid     ('0),
      .snpr_beat      ('0),
      .snpr_ready     (),
      .bank_req_valid (out_valid),
      .bank_req_beat  (out_beat),
      .bank_req_ready (bank_ready),
      .bank_rsp_valid ('0),
      .bank_rsp_beat  ('0),
      .bank_rsp_ready (),
      .bank_delivered (),
      .bank_snp_valid ('0),
      .bank_snp_req   ('0),
      .bank_snp_ready (),
      .bank_snpr_valid(),
      .bank_snpr_beat (),
      .bank_snpr_ready('1)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Requesters
  // ---------------------------------------------------------------------------
  // Each requester holds up to CREDITS beats. It offers the oldest message for
  // each bank from the cycle after its enqueue, both beats of a two-beat
  // message being buffered together.
  logic [NUM_SRCS-1:0][CREDIT_W-1:0] credit_used;
  logic [NUM_SRCS-1:0][NUM_BANKS-1:0][CREDIT_W-1:0] queued;
  logic [NUM_SRCS-1:0][NUM_BANKS-1:0][CREDITS-1:0] queued_two;
  logic [NUM_SRCS-1:0][NUM_BANKS-1:0] second_beat;
  logic [NUM_SRCS-1:0][NUM_BANKS-1:0][SEQ_W-1:0] sent_seq;

  for (genvar r = 0; r < NUM_SRCS; r++) begin : g_requester
    localparam logic [SRC_W-1:0] SRC_ID = (r == NUM_PORTS) ? SRC_IO : SRC_W'(r);
    logic [  CREDIT_W:0] need;
    logic [CREDIT_W-1:0] freed;

    assign need = (new_two[r] && !MESSAGE_CREDITS) ? 2 : 1;
    assign req_enq[r]      = rst_n && new_msg[r] && (32'(new_bank[r]) < NUM_BANKS) &&
                             ((32'(credit_used[r]) + 32'(need)) <= CREDITS);
    assign req_enq_bank[r] = new_bank[r];

    always_comb begin
      freed = '0;
      for (int b = 0; b < NUM_BANKS; b++)
      freed = freed + CREDIT_W'(req_valid[r][b] && req_ready[r][b] &&
                              (req_beat[r][b].last || !MESSAGE_CREDITS));
    end

    always_ff @(posedge clk) begin
      if (!rst_n) credit_used[r] <= '0;
      else credit_used[r] <= credit_used[r] + (req_enq[r] ? CREDIT_W'(need) : '0) - freed;
    end

    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
      logic take;
      logic last;
      logic push;

      assign last            = !(queued_two[r][b][0] && !second_beat[r][b]);
      assign take            = req_valid[r][b] && req_ready[r][b];
      assign push            = req_enq[r] && (req_enq_bank[r] == BANK_W'(b));
      assign req_valid[r][b] = queued[r][b] != '0;

      always_comb begin
        req_beat[r][b]      = '0;
        req_beat[r][b].src  = SRC_ID;
        req_beat[r][b].id   = ID_W'(sent_seq[r][b]);
        req_beat[r][b].beat = second_beat[r][b];
        req_beat[r][b].last = last;
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          queued[r][b]      <= '0;
          queued_two[r][b]  <= '0;
          second_beat[r][b] <= 1'b0;
          sent_seq[r][b]    <= '0;
        end else begin
          logic [CREDIT_W-1:0] count;
          logic [ CREDITS-1:0] two;
          count = queued[r][b];
          two   = queued_two[r][b];
          if (take && last) begin
            count = count - 1'b1;
            two   = two >> 1;
            sent_seq[r][b] <= sent_seq[r][b] + 1'b1;
          end
          if (push) begin
            two[count] = new_two[r];
            count      = count + 1'b1;
          end
          queued[r][b]     <= count;
          queued_two[r][b] <= two;
          if (take) second_beat[r][b] <= !last;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Per-bank delivery checks
  // ---------------------------------------------------------------------------
  logic [NUM_BANKS-1:0][NUM_SRCS-1:0][SEQ_W-1:0] expect_seq;
  logic [NUM_BANKS-1:0]                          in_message;
  logic [NUM_BANKS-1:0][   IDX_W-1:0]            message_src;
  logic [NUM_BANKS-1:0][   AGE_W-1:0]            hol_wait;
  logic [NUM_BANKS-1:0]                          deliver;
  logic [NUM_BANKS-1:0]                          deliver_first;
  logic [NUM_BANKS-1:0][   IDX_W-1:0]            deliver_src;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_check
    logic pending;

    assign deliver[b] = out_valid[b] && bank_ready[b];
    assign deliver_first[b] = deliver[b] && !out_beat[b].beat;
    assign deliver_src[b]   = (out_beat[b].src == SRC_IO) ? IDX_W'(NUM_PORTS) :
                              IDX_W'(out_beat[b].src);

    always_comb begin
      pending = out_valid[b];
      for (int r = 0; r < NUM_SRCS; r++) pending = pending || (queued[r][b] != '0);
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        expect_seq[b] <= '0;
        in_message[b] <= 1'b0;
        hol_wait[b]   <= '0;
      end else begin
        if (deliver[b] && out_beat[b].last)
          expect_seq[b][deliver_src[b]] <= expect_seq[b][deliver_src[b]] + 1'b1;
        if (deliver[b]) begin
          in_message[b]  <= !out_beat[b].last;
          message_src[b] <= deliver_src[b];
        end

        if (deliver[b] || !pending) hol_wait[b] <= '0;
        else if (bank_ready[b] && hol_wait[b] != '1) hol_wait[b] <= hol_wait[b] + 1'b1;
      end
    end

    always_comb begin
      if (rst_n && started) begin
        if (CHECK == 3) begin
          // (b) each requester's messages arrive once each, in its own order,
          // with the beats of a message back to back
          if (deliver[b]) assert (out_beat[b].id == ID_W'(expect_seq[b][deliver_src[b]]));
          if (deliver[b]) assert (32'(deliver_src[b]) < NUM_SRCS);
          if (deliver[b]) assert (in_message[b] == out_beat[b].beat);
          if (deliver[b] && in_message[b]) assert (deliver_src[b] == message_src[b]);
        end

        // (c) head of line: no more than HOL_BOUND ready cycles without a beat
        // while the bank has work
        if (CHECK == 1) assert (32'(hol_wait[b]) <= HOL_BOUND);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Two watched messages to one bank
  // ---------------------------------------------------------------------------
  // The solver picks any message as the first and any later-enqueued message
  // to the same bank as the second (same cycle: higher requester index). The
  // second must not reach the bank before the first.
  logic                             first_valid;
  logic                             first_done;
  logic [BANK_IDX_W-1:0]            first_bank;
  logic [     IDX_W-1:0]            first_src;
  logic [     SEQ_W-1:0]            first_seq;
  logic                             second_valid;
  logic [     IDX_W-1:0]            second_src;
  logic [     SEQ_W-1:0]            second_seq;
  logic [  NUM_SRCS-1:0][SEQ_W-1:0] new_seq;

  for (genvar r = 0; r < NUM_SRCS; r++) begin : g_new_seq
    assign new_seq[r] = sent_seq[r][req_enq_bank[r][BANK_IDX_W-1:0]] +
                        SEQ_W'(queued[r][req_enq_bank[r][BANK_IDX_W-1:0]]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_valid  <= 1'b0;
      first_done   <= 1'b0;
      second_valid <= 1'b0;
    end else begin
      logic                  pick_now;
      logic [BANK_IDX_W-1:0] bank_now;
      pick_now = first_valid;
      bank_now = first_bank;
      for (int r = 0; r < NUM_SRCS; r++) begin
        if (req_enq[r]) begin
          if (!pick_now && pick_first[r]) begin
            first_valid <= 1'b1;
            first_bank  <= req_enq_bank[r][BANK_IDX_W-1:0];
            first_src   <= IDX_W'(r);
            first_seq   <= new_seq[r];
            pick_now = 1'b1;
            bank_now = req_enq_bank[r][BANK_IDX_W-1:0];
          end else if (pick_now && !second_valid && pick_second[r] &&
                       req_enq_bank[r][BANK_IDX_W-1:0] == bank_now) begin
            second_valid <= 1'b1;
            second_src   <= IDX_W'(r);
            second_seq   <= new_seq[r];
          end
        end
      end
      if (first_valid && deliver_first[first_bank] && deliver_src[first_bank] == first_src &&
          out_beat[first_bank].id == ID_W'(first_seq))
        first_done <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n && started && CHECK == 0) begin
      // (a) delivery in enqueue order
      if (second_valid && deliver_first[first_bank] && deliver_src[first_bank] == second_src &&
          out_beat[first_bank].id == ID_W'(second_seq))
        assert (first_done);
    end
  end

  // ---------------------------------------------------------------------------
  // One watched message and its age
  // ---------------------------------------------------------------------------
  // The solver picks any one message at its enqueue. Its age counts cycles in
  // which its bank was ready, up to the delivery of its first beat.
  logic                  watch_valid;
  logic [BANK_IDX_W-1:0] watch_bank;
  logic [     IDX_W-1:0] watch_src;
  logic [     SEQ_W-1:0] watch_seq;
  logic [     AGE_W-1:0] watch_age;
  logic [  NUM_SRCS-1:0] watch_start;
  logic                  watch_hit;

  for (genvar r = 0; r < NUM_SRCS; r++) begin : g_watch
    assign watch_start[r] = req_enq[r] && watch_pick[r];
  end

  assign watch_hit = watch_valid && out_valid[watch_bank] && bank_ready[watch_bank] &&
                     !out_beat[watch_bank].beat &&
                     ((out_beat[watch_bank].src == SRC_IO) ? IDX_W'(NUM_PORTS) :
                      IDX_W'(out_beat[watch_bank].src)) == watch_src &&
                     out_beat[watch_bank].id == ID_W'(watch_seq);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_valid <= 1'b0;
      watch_age   <= '0;
    end else if (!watch_valid) begin
      for (int r = NUM_SRCS - 1; r >= 0; r--) begin
        if (watch_start[r]) begin
          watch_valid <= 1'b1;
          watch_bank  <= req_enq_bank[r][BANK_IDX_W-1:0];
          watch_src   <= IDX_W'(r);
          watch_seq   <= new_seq[r];
          watch_age   <= '0;
        end
      end
    end else if (watch_hit) begin
      watch_valid <= 1'b0;
    end else if (bank_ready[watch_bank] && watch_age != '1) begin
      watch_age <= watch_age + 1'b1;
    end
  end

  always_comb begin
    if (rst_n && started && CHECK == 2) assert (!watch_valid || 32'(watch_age) <= MSG_BOUND);
  end

  // the bound is reached, and a second watched message does arrive
  always_comb begin
    if (rst_n && started && CHECK == 2) cover (watch_hit && 32'(watch_age) == MSG_BOUND);
    if (rst_n && started && CHECK == 0)
      cover (second_valid && first_done && deliver_first[first_bank] &&
             deliver_src[first_bank] == second_src && out_beat[first_bank].id == ID_W'(second_seq));
  end

  // ===========================================================================
  // Inductive invariants
  // ===========================================================================
  // These tie the order queue of each bank to the requesters' own queues, so
  // that k-induction need not start from reset. They are proved along with
  // the order, head-of-line and age groups. The integrity group is proved by
  // PDR without them.
  localparam int ORDER_DEPTH = NUM_SRCS * CREDITS;
  localparam int QUEUE_DEPTH = (ORDER_DEPTH > 2) ? ORDER_DEPTH - 1 : 2;
  localparam int QPTR_W = $clog2(QUEUE_DEPTH);
  localparam int QCOUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int NUM_SLOTS = QUEUE_DEPTH + 1;
  localparam int SLOT_W = $clog2(NUM_SLOTS + 1);
  localparam int BEATS_W = 8;

  // ---------------------------------------------------------------------------
  // Order queue as slots, head first
  // ---------------------------------------------------------------------------
  logic [NUM_BANKS-1:0][NUM_SLOTS-1:0][NUM_SRCS-1:0]             slot_mask;
  logic [NUM_BANKS-1:0][ NUM_SRCS-1:0][ CREDITS-1:0][SLOT_W-1:0] msg_slot;
  logic [NUM_BANKS-1:0][ NUM_SRCS-1:0][ CREDITS-1:0][       1:0] msg_beats;
  logic [NUM_BANKS-1:0][ NUM_SRCS-1:0][ CREDIT_W:0]              slot_bits;
  logic [NUM_BANKS-1:0]                                          queue_ok;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_view
    logic [NUM_SRCS-1:0]                   head;
    logic [  QPTR_W-1:0]                   read_ptr;
    logic [  QPTR_W-1:0]                   write_ptr;
    logic [QCOUNT_W-1:0]                   count;
    logic [QUEUE_DEPTH-1:0][NUM_SRCS-1:0]  storage;

    assign head      = u_dut.u_xbar.g_req[b].u_req.head;
    assign read_ptr  = u_dut.u_xbar.g_req[b].u_req.u_order.read_ptr;
    assign write_ptr = u_dut.u_xbar.g_req[b].u_req.u_order.write_ptr;
    assign count     = u_dut.u_xbar.g_req[b].u_req.u_order.count;

    for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_storage
      assign storage[i] = u_dut.u_xbar.g_req[b].u_req.u_order.storage[i];
    end

    always_comb begin
      slot_mask[b][0] = head;
      for (int i = 1; i < NUM_SLOTS; i++) begin
        slot_mask[b][i] = (32'(count) >= i) ?
            storage[(32'(read_ptr) + i - 1) % QUEUE_DEPTH] : '0;
      end

      queue_ok[b] = (32'(count) <= QUEUE_DEPTH) && (32'(read_ptr) < QUEUE_DEPTH) &&
                    (32'(write_ptr) == (32'(read_ptr) + 32'(count)) % QUEUE_DEPTH) &&
                    (head != '0 || count == '0);
      for (int i = 1; i < NUM_SLOTS; i++) begin
        if (32'(count) >= i && slot_mask[b][i] == '0) queue_ok[b] = 1'b0;
      end
    end

    // slot and remaining beats of each requester's j-th queued message
    for (genvar r = 0; r < NUM_SRCS; r++) begin : g_src
      always_comb begin
        logic [CREDIT_W:0] seen;
        seen = '0;
        for (int j = 0; j < CREDITS; j++) msg_slot[b][r][j] = '1;
        for (int i = 0; i < NUM_SLOTS; i++) begin
          if (slot_mask[b][i][r]) begin
            for (int j = 0; j < CREDITS; j++) begin
              if (32'(seen) == j) msg_slot[b][r][j] = SLOT_W'(i);
            end
            seen = seen + 1'b1;
          end
        end
        slot_bits[b][r] = seen;

        for (int j = 0; j < CREDITS; j++) begin
          msg_beats[b][r][j] = 2'd1 + 2'(queued_two[r][b][j]) -
                               2'(j == 0 && second_beat[r][b]);
        end
      end
    end
  end

  // beats still to leave the requesters ahead of a message at a slot
  function automatic logic [BEATS_W-1:0] beats_ahead(input int b, input logic [SLOT_W-1:0] slot,
                                                      input int src);
    logic [BEATS_W-1:0] sum;
    sum = '0;
    for (int r = 0; r < NUM_SRCS; r++) begin
      for (int j = 0; j < CREDITS; j++) begin
        if (32'(queued[r][b]) > j &&
            (msg_slot[b][r][j] < slot || (msg_slot[b][r][j] == slot && r < src)))
          sum = sum + BEATS_W'(msg_beats[b][r][j]);
      end
    end
    return sum;
  endfunction

  function automatic logic [IDX_W-1:0] out_src(input int b);
    return (out_beat[b].src == SRC_IO) ? IDX_W'(NUM_PORTS) : IDX_W'(out_beat[b].src);
  endfunction

  // ---------------------------------------------------------------------------
  // Requesters, queue and output register agree
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n && started && CHECK != 3) begin
      for (int r = 0; r < NUM_SRCS; r++) begin
        logic [CREDIT_W+2:0] used;
        used = '0;
        for (int b = 0; b < NUM_BANKS; b++) begin
          assert (32'(queued[r][b]) <= CREDITS);
          assert (slot_bits[b][r] == (CREDIT_W + 1)'(queued[r][b]));
          assert ((queued_two[r][b] >> queued[r][b]) == '0);
          if (second_beat[r][b]) assert (queued[r][b] != '0 && queued_two[r][b][0]);
          // a second beat to send keeps its requester first in the head
          if (second_beat[r][b])
            assert (slot_mask[b][0][r] && (slot_mask[b][0] & ((NUM_SRCS'(1) << r) - 1'b1)) == '0);
          for (int j = 0; j < CREDITS; j++) begin
            if (32'(queued[r][b]) > j)
              used = used + (MESSAGE_CREDITS ? (CREDIT_W + 3)'(1) :
                             (CREDIT_W + 3)'(msg_beats[b][r][j]));
          end
        end
        assert (32'(used) == 32'(credit_used[r]));
        assert (32'(credit_used[r]) <= CREDITS);
      end

      for (int b = 0; b < NUM_BANKS; b++) begin
        assert (queue_ok[b]);
        if (out_valid[b]) begin
          assert (32'(out_src(b)) < NUM_SRCS);
          assert (out_beat[b].src == SRC_IO || 32'(out_beat[b].src) < NUM_PORTS);
          if (out_beat[b].beat) assert (out_beat[b].last);
          if (!out_beat[b].last) begin
            assert (!out_beat[b].beat && second_beat[out_src(b)][b]);
            assert (out_beat[b].id == ID_W'(sent_seq[out_src(b)][b]));
          end else begin
            assert (out_beat[b].id[SEQ_W-1:0] == sent_seq[out_src(b)][b] - 1'b1);
            assert (out_beat[b].id[ID_W-1:SEQ_W] == '0);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Watched messages are still to be delivered
  // ---------------------------------------------------------------------------
  logic [SEQ_W-1:0] first_pos;
  logic [SEQ_W-1:0] second_pos;
  logic [SEQ_W-1:0] watch_pos;
  logic             first_out;
  logic             second_out;
  logic             watch_out;

  assign first_pos  = first_seq - sent_seq[first_src][first_bank];
  assign second_pos = second_seq - sent_seq[second_src][first_bank];
  assign watch_pos  = watch_seq - sent_seq[watch_src][watch_bank];
  assign first_out  = out_valid[first_bank] && !out_beat[first_bank].beat &&
                      out_src(first_bank) == first_src && out_beat[first_bank].id == ID_W'(first_seq);
  assign second_out = out_valid[first_bank] && !out_beat[first_bank].beat &&
                      out_src(first_bank) == second_src &&
                      out_beat[first_bank].id == ID_W'(second_seq);
  assign watch_out  = out_valid[watch_bank] && !out_beat[watch_bank].beat &&
                      out_src(watch_bank) == watch_src && out_beat[watch_bank].id == ID_W'(watch_seq);

  always_comb begin
    if (rst_n && started && CHECK == 0) begin
      if (second_valid) assert (first_valid);
      if (first_valid) assert (32'(first_src) < NUM_SRCS);
      if (second_valid) assert (32'(second_src) < NUM_SRCS);
      if (first_valid && !first_done) begin
        assert (first_out || 32'(first_pos) < 32'(queued[first_src][first_bank]));
        if (first_pos == '0 && second_beat[first_src][first_bank]) assert (first_out);
      end
      if (second_valid && !first_done) begin
        assert (!second_out && 32'(second_pos) < 32'(queued[second_src][first_bank]));
        assert (!(second_pos == '0 && second_beat[second_src][first_bank]));
        if (!first_out) begin
          assert (msg_slot[first_bank][first_src][first_pos] <
                  msg_slot[first_bank][second_src][second_pos] ||
                  (msg_slot[first_bank][first_src][first_pos] ==
                   msg_slot[first_bank][second_src][second_pos] && first_src < second_src));
        end
      end
    end

    if (rst_n && started && CHECK == 2 && watch_valid) begin
      assert (32'(watch_src) < NUM_SRCS);
      assert (watch_out || 32'(watch_pos) < 32'(queued[watch_src][watch_bank]));
      if (watch_pos == '0 && second_beat[watch_src][watch_bank]) assert (watch_out);
      // one ready cycle per beat ahead, and one to load the output register
      if (!watch_out)
        assert (32'(watch_age) + 1 +
                32'(beats_ahead(watch_bank, msg_slot[watch_bank][watch_src][watch_pos],
                                32'(watch_src))) <= MSG_BOUND);
    end

    if (rst_n && started && CHECK == 1) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (hol_wait[b] != '0) assert (out_valid[b]);
      end
    end
  end

endmodule
