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

endmodule
