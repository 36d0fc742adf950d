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

    // requests written into the request buffer with their bank
    input logic                commit_valid,
    input logic [    ID_W-1:0] commit_id,
    input iv_opcode_e          commit_opcode,
    input logic [  BANK_W-1:0] commit_bank,

    // settle notices from the banks, and hash answers taken from the crossbar
    input logic [NUM_IDS-1:0] notice,
    input logic               answer,
    input logic [   ID_W-1:0] answer_id,

    // last response beats of ReadShared, ReadUnique and Upgrade
    input logic            read_answer,
    input logic [ID_W-1:0] read_answer_id,

    // banks where no L1 may own a line
    input logic [NUM_BANKS-1:0] quiet,

    // hash operations that may take effect, and banks of reads that may
    // still grant E
    output logic [  NUM_IDS-1:0] clear,
    output logic [NUM_BANKS-1:0] read_banks
);

  localparam int SAMPLE_DELAY = 3;

  // ===========================================================================
  // Hash operations in flight
  // ===========================================================================
  // An operation is open from issue until it is settled by a bank's notice or
  // by its answer.
  logic [  NUM_IDS-1:0] open;
  logic [  NUM_IDS-1:0] settle_now;
  logic [  NUM_IDS-1:0] issue_now;
  logic [   BANK_W-1:0] id_bank   [NUM_IDS];
  logic [  NUM_IDS-1:0] risky;
  logic [  NUM_IDS-1:0] sampled;
  logic [  NUM_IDS-1:0] bank_quiet;

  always_comb begin
    settle_now = notice;
    if (answer) settle_now[answer_id] = 1'b1;
  end

  always_comb begin
    issue_now = '0;
    if (hash_issue) issue_now[hash_issue_id] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (commit_valid) id_bank[commit_id] <= commit_bank;
  end

  // ===========================================================================
  // Risk
  // ===========================================================================
  // An operation may take effect late only if its bank has an owner or an
  // open read when the operation enters the bank's order, because a chain
  // never leaves its bank. That is sampled three cycles after the request
  // buffer write, when the bank flags show every read accepted before it.
  // Until then the operation counts as risky. It becomes safe for good once
  // its bank is seen quiet after that, because every older read has then
  // been granted without leaving an owner. A younger read may still take a
  // later bucket of its chain, which the specification leaves in either
  // order against the walk.
  logic [SAMPLE_DELAY-1:0] sample_valid;
  logic [    ID_W-1:0]     sample_id    [SAMPLE_DELAY];
  logic                    commit_hash;
  logic [    ID_W-1:0]     sample_at;
  logic                    sample_now;

  logic              sample_quiet;
  logic [BANK_W-1:0] sample_bank;

  assign commit_hash = commit_valid && is_hash_op(commit_opcode);
  assign sample_now  = sample_valid[SAMPLE_DELAY-1];
  assign sample_at   = sample_id[SAMPLE_DELAY-1];
  assign sample_bank = id_bank[sample_at];

  always_comb begin
    for (int i = 0; i < NUM_IDS; i++) begin
      bank_quiet[i] = 1'b0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (id_bank[i] == BANK_W'(b)) bank_quiet[i] = quiet[b];
      end
    end
  end

  always_comb begin
    sample_quiet = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (sample_bank == BANK_W'(b)) sample_quiet = quiet[b];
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
      open     <= '0;
      risky    <= '0;
      sampled  <= '0;
    end else begin
      for (int i = 0; i < NUM_IDS; i++) begin
        if (hash_issue && hash_issue_id == ID_W'(i)) begin
          open[i]     <= 1'b1;
          risky[i]    <= 1'b0;
          sampled[i]  <= 1'b0;
        end else begin
          if (settle_now[i]) open[i] <= 1'b0;
          if (sample_now && sample_at == ID_W'(i)) begin
            sampled[i] <= 1'b1;
            if (!sample_quiet) risky[i] <= 1'b1;
          end else if (sampled[i] && bank_quiet[i]) begin
            risky[i] <= 1'b0;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Operations clear to take effect
  // ===========================================================================
  // An operation may take effect once no older open operation of the port is
  // risky or not yet sampled. The age matrix keeps issue order, so the test
  // is one AND-OR term per operation.
  logic [NUM_IDS-1:0] blocking;
  logic [NUM_IDS-1:0] blocked;
  logic [NUM_IDS-1:0] clear_next;

  // The oldest blocker is not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_IDS-1:0] oldest_blocking;
  /* verilator lint_on UNUSEDSIGNAL */

  assign blocking = open & (risky | ~sampled);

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

  always_ff @(posedge clk) begin
    if (!rst_n) clear <= '0;
    else clear <= clear_next;
  end

  // ===========================================================================
  // Open reads
  // ===========================================================================
  // A read counts from the request buffer write until its bank's notice that
  // it was granted, which comes two cycles before the bank's owner flag can
  // show an E it granted. Its answer also ends it.
  logic [  NUM_IDS-1:0] read_open;
  logic [NUM_BANKS-1:0] read_banks_next;
  logic                 commit_read;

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

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      read_banks_next[b] = commit_read && commit_bank == BANK_W'(b);
      for (int i = 0; i < NUM_IDS; i++) begin
        if (read_open[i] && id_bank[i] == BANK_W'(b)) read_banks_next[b] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) read_banks <= '0;
    else read_banks <= read_banks_next;
  end

endmodule
