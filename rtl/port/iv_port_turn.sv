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

    // requests written into the request buffer with their bank and set group
    input logic                    commit_valid,
    input logic [        ID_W-1:0] commit_id,
    input iv_opcode_e              commit_opcode,
    input logic [      BANK_W-1:0] commit_bank,
    input logic [TURN_GROUP_W-1:0] commit_group,
    input logic                    commit_deep,
    input logic                    commit_pin,

    // settle notices from the banks' decide stages and with their hash
    // answers, and hash answers taken from the crossbar
    input logic [NUM_IDS-1:0] notice,
    input logic [NUM_IDS-1:0] done,
    input logic               answer,
    input logic [   ID_W-1:0] answer_id,

    // last response beats of ReadShared, ReadUnique and Upgrade
    input logic            read_answer,
    input logic [ID_W-1:0] read_answer_id,

    // where no other port's operation may wait or take effect late
    input logic [NUM_BANKS-1:0][TURN_GROUPS-1:0] group_quiet,
    input logic [NUM_BANKS-1:0]                  pin_quiet,
    input logic [NUM_BANKS-1:0]                  update_quiet,

    // hash operations that may take effect, answers that may leave, and
    // where this port's operations may wait or take effect late
    output logic [  NUM_IDS-1:0]                  clear,
    output logic [  NUM_IDS-1:0]                  answer_ok,
    output logic [  NUM_IDS-1:0]                  answer_settled,
    output logic [NUM_BANKS-1:0]                  read_banks,
    output logic [NUM_BANKS-1:0][TURN_GROUPS-1:0] busy_groups,
    output logic [NUM_BANKS-1:0]                  pin_banks,
    output logic [NUM_BANKS-1:0]                  update_banks
);

  localparam int SAMPLE_DELAY = 3;

  // ===========================================================================
  // Hash operations in flight
  // ===========================================================================
  // An operation is open from issue until it is settled by a bank's notice or
  // by its answer. Its bank, set group and kind are known from its request
  // buffer write. A Probe that a bank let read before it was clear guards its
  // buckets until the bank sees it clear. A notice or answer for it therefore
  // settles it only once it has shown clear for a cycle, and until then it
  // holds no younger operation back.
  logic [     NUM_IDS-1:0] open;
  logic [     NUM_IDS-1:0] placed;
  logic [     NUM_IDS-1:0] answered;
  logic [     NUM_IDS-1:0] answer_now;
  logic [     NUM_IDS-1:0] settle_now;
  logic [     NUM_IDS-1:0] issue_now;
  logic [     NUM_IDS-1:0] commit_now;
  logic [      BANK_W-1:0] id_bank    [NUM_IDS];
  logic [TURN_GROUP_W-1:0] id_group   [NUM_IDS];
  logic [     NUM_IDS-1:0] id_pin;
  logic [     NUM_IDS-1:0] id_update;
  logic                    commit_hash;
  logic                    commit_update;

  assign commit_hash   = commit_valid && is_hash_op(commit_opcode);
  assign commit_update = (commit_opcode == OP_INSERT) || (commit_opcode == OP_UPSERT_ADD);

  always_comb begin
    answer_now = '0;
    if (answer) answer_now[answer_id] = 1'b1;
    settle_now = (notice | done | answer_now | answered) & clear;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) answered <= '0;
    else answered <= (answered | ((answer_now | notice | done) & open)) & ~settle_now & ~issue_now;
  end

  always_comb begin
    issue_now = '0;
    if (hash_issue) issue_now[hash_issue_id] = 1'b1;
    commit_now = '0;
    if (commit_hash) commit_now[commit_id] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (commit_valid) begin
      id_bank[commit_id]   <= commit_bank;
      id_group[commit_id]  <= commit_group;
      id_pin[commit_id]    <= commit_pin;
      id_update[commit_id] <= commit_update;
    end
  end

  // ===========================================================================
  // Risk
  // ===========================================================================
  // An operation may take effect late when it recalls its head from an L1,
  // waits on its chain behind another port's operation that is not clear, or
  // waits for the pin turn or the hold list behind an operation that may be
  // late. Three cycles after the request buffer write the crossbar's flags
  // show every request accepted before it, and the operation is risky if its
  // set group, or for a pin or update operation its bank, is not quiet then.
  // It becomes safe for good once they are seen quiet after that. A walk can
  // reach a later bucket only after requests accepted behind it have written
  // that bucket, so an operation on a chain that may pass its head is risky
  // until it settles.
  logic [SAMPLE_DELAY-1:0] sample_valid;
  logic [    ID_W-1:0]     sample_id    [SAMPLE_DELAY];
  logic [    ID_W-1:0]     sample_at;
  logic                    sample_now;
  logic [ NUM_IDS-1:0]     group_ok;
  logic [ NUM_IDS-1:0]     turn_ok;
  logic [ NUM_IDS-1:0]     risky_group;
  logic [ NUM_IDS-1:0]     risky_turn;
  logic [ NUM_IDS-1:0]     risky_deep;
  logic [ NUM_IDS-1:0]     risky;
  logic [ NUM_IDS-1:0]     sampled;
  logic [ NUM_IDS-1:0]     guard_held;

  assign sample_now = sample_valid[SAMPLE_DELAY-1];
  assign sample_at  = sample_id[SAMPLE_DELAY-1];

  always_comb begin
    for (int i = 0; i < NUM_IDS; i++) begin
      group_ok[i] = 1'b0;
      turn_ok[i]  = 1'b0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (id_bank[i] == BANK_W'(b)) begin
          group_ok[i] = group_quiet[b][id_group[i]] && !read_banks[b];
          turn_ok[i]  = (!id_pin[i] || pin_quiet[b]) && (!id_update[i] || update_quiet[b]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sample_valid <= '0;
    end else begin
      sample_valid <= {sample_valid[SAMPLE_DELAY-2:0], commit_hash};
    end
  end

  always_ff @(posedge clk) begin
    sample_id[0] <= commit_id;
    for (int d = 1; d < SAMPLE_DELAY; d++) sample_id[d] <= sample_id[d-1];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open        <= '0;
      placed      <= '0;
      risky_group <= '0;
      risky_turn  <= '0;
      risky_deep  <= '0;
      sampled     <= '0;
      guard_held  <= '0;
    end else begin
      for (int i = 0; i < NUM_IDS; i++) begin
        if (issue_now[i]) begin
          open[i]        <= 1'b1;
          placed[i]      <= 1'b0;
          risky_group[i] <= 1'b0;
          risky_turn[i]  <= 1'b0;
          risky_deep[i]  <= 1'b0;
          sampled[i]     <= 1'b0;
          guard_held[i]  <= 1'b0;
        end else begin
          if (settle_now[i]) open[i] <= 1'b0;
          if ((notice[i] || done[i]) && open[i] && !clear[i]) guard_held[i] <= 1'b1;
          if (commit_now[i]) begin
            placed[i]     <= 1'b1;
            risky_deep[i] <= commit_deep;
          end
          if (sample_now && sample_at == ID_W'(i)) begin
            sampled[i]     <= 1'b1;
            risky_group[i] <= !group_ok[i];
            risky_turn[i]  <= !turn_ok[i];
          end else if (sampled[i]) begin
            if (group_ok[i]) risky_group[i] <= 1'b0;
            if (turn_ok[i]) risky_turn[i] <= 1'b0;
          end
        end
      end
    end
  end

  assign risky = risky_group | risky_turn | risky_deep;

  // ===========================================================================
  // Operations clear to take effect
  // ===========================================================================
  // An operation may take effect once no older open operation of the port is
  // risky or not yet sampled. A Probe that guards the last bucket it may read
  // holds no younger operation back, because it takes effect at its own
  // clear. The age matrix keeps issue order, so the test is one AND-OR term
  // per operation. A cleared operation stays clear until it settles, because
  // only a sample makes an operation risky.
  logic [NUM_IDS-1:0] blocking;
  logic [NUM_IDS-1:0] blocked;
  logic [NUM_IDS-1:0] clear_next;

  // The oldest blocker is not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_IDS-1:0] oldest_blocking;
  /* verilator lint_on UNUSEDSIGNAL */

  assign blocking = open & ~settle_now & ~guard_held & (risky | ~sampled);

  iv_age_matrix #(
      .N(NUM_IDS)
  ) u_order (
      .clk    (clk),
      .rst_n  (rst_n),
      .alloc  (issue_now),
      .free   (settle_now),
      .req    (blocking),
      .oldest (oldest_blocking),
      .blocked(blocked)
  );

  assign clear_next = open & ~settle_now & ~blocked;

  // A guarded Probe's answer leaves once it is clear, so its ID is not taken
  // again while the bank still guards its buckets.
  assign answer_ok      = ~open | clear;
  assign answer_settled = ~open;

  always_ff @(posedge clk) begin
    if (!rst_n) clear <= '0;
    else clear <= clear_next;
  end

  // ===========================================================================
  // Open reads
  // ===========================================================================
  // A read counts from the request buffer write until its bank's notice that
  // it was granted, which comes two cycles before the bank's owner flags can
  // show an E it granted. Its answer also ends it.
  logic [NUM_IDS-1:0] read_open;
  logic               commit_read;

  assign commit_read = commit_valid && ((commit_opcode == OP_READ_SHARED) ||
      (commit_opcode == OP_READ_UNIQUE) || (commit_opcode == OP_UPGRADE));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_open <= '0;
    end else begin
      for (int i = 0; i < NUM_IDS; i++) begin
        if (commit_read && commit_id == ID_W'(i)) read_open[i] <= 1'b1;
        else if (notice[i] || (read_answer && read_answer_id == ID_W'(i))) read_open[i] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Flags for the other ports
  // ===========================================================================
  // A set group is busy while an open read of it may grant E, or while an
  // operation on one of its chains is not clear. A pin or update operation
  // also marks its group until it is sampled safe, because another port's
  // operation can wait behind it on its chain while it waits for the pin turn
  // or the hold list. Its bank is marked for other pin or update operations
  // while it is not clear, not yet sampled, or risky for a cause of its own.
  // A risk that only another port's bank mark gave is left out there, or
  // operations accepted together would hold each other risky until they
  // settle. An operation that saw a mark stays risky until the mark drops,
  // and a mark runs without a gap from the write to the end of the risk that
  // it stands for. The write cycle itself marks the group and bank from the
  // request, so the flags are never later than the sample of a request
  // accepted after it.
  logic [NUM_IDS-1:0] waiting;
  logic [NUM_IDS-1:0] group_busy;
  logic [NUM_IDS-1:0] turn_busy;
  logic               commit_wait;

  assign waiting    = placed & open & ~settle_now & blocked;
  assign group_busy = read_open | waiting | (placed & open & (id_pin | id_update) &
      (~sampled | risky_group | risky_turn));
  assign turn_busy  = placed & open & ~settle_now & (blocked | risky_group | risky_deep | ~sampled);

  always_comb begin
    commit_wait = 1'b0;
    for (int i = 0; i < NUM_IDS; i++) begin
      if (commit_id == ID_W'(i)) commit_wait = blocked[i];
    end
    commit_wait = commit_hash && (commit_wait || commit_pin || commit_update);
  end

  logic [NUM_BANKS-1:0]                  read_banks_next;
  logic [NUM_BANKS-1:0][TURN_GROUPS-1:0] busy_groups_next;
  logic [NUM_BANKS-1:0]                  pin_banks_next;
  logic [NUM_BANKS-1:0]                  update_banks_next;

  always_comb begin
    read_banks_next   = '0;
    busy_groups_next  = '0;
    pin_banks_next    = '0;
    update_banks_next = '0;
    for (int i = 0; i < NUM_IDS; i++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (id_bank[i] == BANK_W'(b)) begin
          if (read_open[i]) read_banks_next[b] = 1'b1;
          if (group_busy[i]) busy_groups_next[b][id_group[i]] = 1'b1;
          if (turn_busy[i] && id_pin[i]) pin_banks_next[b] = 1'b1;
          if (turn_busy[i] && id_update[i]) update_banks_next[b] = 1'b1;
        end
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (commit_bank == BANK_W'(b)) begin
        if (commit_read) read_banks_next[b] = 1'b1;
        if (commit_read || commit_wait) busy_groups_next[b][commit_group] = 1'b1;
        if (commit_hash && commit_pin) pin_banks_next[b] = 1'b1;
        if (commit_hash && commit_update) update_banks_next[b] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_banks   <= '0;
      busy_groups  <= '0;
      pin_banks    <= '0;
      update_banks <= '0;
    end else begin
      read_banks   <= read_banks_next;
      busy_groups  <= busy_groups_next;
      pin_banks    <= pin_banks_next;
      update_banks <= update_banks_next;
    end
  end

endmodule
