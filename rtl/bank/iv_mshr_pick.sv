// -----------------------------------------------------------------------------
// iv_mshr_pick.sv : snoop job, memory read and promotion picks
// -----------------------------------------------------------------------------

module iv_mshr_pick
  import iv_pkg::*;
  import iv_bank_pkg::*;
#(
    parameter  int NUM_MSHRS  = 16,
    localparam int ENTRY_BITS = $clog2(NUM_MSHRS)
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    iv_bank_mem_if.bank                          mem,
    // only the entry fields of the command and the snoop completion are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  b3_cmd_t                              cmd,
    input  iv_snoop_done_t                       done,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic               [ ENTRY_BITS-1:0] done_index,
    output iv_snoop_job_t                        job,
    input  iv_snoop_e                            job_kind     [NUM_MSHRS],
    input  logic               [  NUM_MSHRS-1:0] job_pending,
    output logic               [ ENTRY_BITS-1:0] job_pick,
    input  logic                                 job_ready,
    input  logic               [  MAX_PORTS-1:0] job_targets  [NUM_MSHRS],
    output logic                                 job_valid,
    input  entry_kind_e                          kind         [NUM_MSHRS],
    input  logic               [LINE_ADDR_W-1:0] line         [NUM_MSHRS],
    input  logic               [  NUM_MSHRS-1:0] prefetch,
    output logic                                 promote,
    output logic               [ ENTRY_BITS-1:0] promote_index,
    input  logic               [  NUM_MSHRS-1:0] rd_pending,
    output logic               [ ENTRY_BITS-1:0] rd_pick,
    // only the entry of a snoop answer with data is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  iv_snoop_data_t                       snoop_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic               [ ENTRY_BITS-1:0] snoop_index,
    output logic                                 snoop_to_wb,
    input  logic               [  NUM_MSHRS-1:0] valid,
    input  logic               [LINE_ADDR_W-1:0] victim_line  [NUM_MSHRS]
);

  // ===========================================================================
  // Snoop jobs
  // ===========================================================================
  // An offer that was not taken is held until it is, as the handshake needs.
  logic                  job_pick_valid;
  logic                  job_hold;
  logic [ENTRY_BITS-1:0] job_hold_entry;

  always_comb begin
    job_pick_valid = 1'b0;
    job_pick       = '0;
    for (int e = NUM_MSHRS - 1; e >= 0; e--) begin
      if (job_pending[e]) begin
        job_pick_valid = 1'b1;
        job_pick       = ENTRY_BITS'(e);
      end
    end
    if (job_hold) begin
      job_pick_valid = 1'b1;
      job_pick       = job_hold_entry;
    end
  end

  assign job_valid   = job_pick_valid;
  assign job.entry   = MSHR_W'(job_pick);
  assign job.line    = (kind[job_pick] == KIND_FILL || kind[job_pick] == KIND_ALLOC) ?
      victim_line[job_pick] : line[job_pick];
  assign job.kind    = job_kind[job_pick];
  assign job.targets = job_targets[job_pick];

  // completions and snoop data
  assign done_index  = done.entry[ENTRY_BITS-1:0];
  assign snoop_index = snoop_data.entry[ENTRY_BITS-1:0];
  assign snoop_to_wb = (kind[snoop_index] == KIND_FILL) || (kind[snoop_index] == KIND_ALLOC);

  // ===========================================================================
  // Memory reads
  // ===========================================================================
  logic                  rd_pick_valid;
  logic                  rd_hold;
  logic [ENTRY_BITS-1:0] rd_hold_entry;
  logic                  rd_hold_prefetch;
  logic [ NUM_MSHRS-1:0] rd_demand;
  logic [ NUM_MSHRS-1:0] rd_choice;

  // demand reads before prefetch reads
  assign rd_demand = rd_pending & ~prefetch;
  assign rd_choice = (rd_demand != '0) ? rd_demand : rd_pending;

  always_comb begin
    rd_pick_valid = 1'b0;
    rd_pick       = '0;
    for (int e = NUM_MSHRS - 1; e >= 0; e--) begin
      if (rd_choice[e]) begin
        rd_pick_valid = 1'b1;
        rd_pick       = ENTRY_BITS'(e);
      end
    end
    if (rd_hold) begin
      rd_pick_valid = 1'b1;
      rd_pick       = rd_hold_entry;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_hold          <= 1'b0;
      rd_hold_entry    <= '0;
      rd_hold_prefetch <= 1'b0;
      job_hold         <= 1'b0;
      job_hold_entry   <= '0;
    end else begin
      rd_hold          <= mem.rd_valid && !mem.rd_ready;
      rd_hold_entry    <= rd_pick;
      rd_hold_prefetch <= mem.rd_req.prefetch;
      job_hold         <= job_valid && !job_ready;
      job_hold_entry   <= job_pick;
    end
  end

  assign mem.rd_valid        = rd_pick_valid;
  assign mem.rd_req.line     = line[rd_pick];
  assign mem.rd_req.entry    = MSHR_W'(rd_pick);
  assign mem.rd_req.prefetch = rd_hold ? rd_hold_prefetch : prefetch[rd_pick];

  // ===========================================================================
  // Promotion
  // ===========================================================================
  // A request that parks on the lock of a prefetch fill raises the fill to
  // demand priority. A read still in the table then leaves as a demand read.
  // A read the memory unit has, or is being offered, as a prefetch is named
  // by promote once it has been taken, so the message never passes the read.
  logic                  promote_owed;
  logic [ NUM_MSHRS-1:0] promote_due;
  logic                  promote_send;
  logic [ENTRY_BITS-1:0] promote_pick;
  logic                  promote_q;
  logic [ENTRY_BITS-1:0] promote_index_q;

  assign promote_index = cmd.to_list.index[ENTRY_BITS-1:0];
  assign promote = cmd.valid && cmd.push && cmd.to_list.kind == LIST_LOCK &&
      valid[promote_index] && prefetch[promote_index];
  assign promote_owed = !rd_pending[promote_index] ||
      (rd_pick_valid && rd_pick == promote_index && mem.rd_req.prefetch);

  always_comb begin
    promote_send = 1'b0;
    promote_pick = '0;
    for (int e = NUM_MSHRS - 1; e >= 0; e--) begin
      if (promote_due[e] && !rd_pending[e]) begin
        promote_send = 1'b1;
        promote_pick = ENTRY_BITS'(e);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      promote_due     <= '0;
      promote_q       <= 1'b0;
      promote_index_q <= '0;
    end else begin
      if (promote_send) promote_due[promote_pick] <= 1'b0;
      if (cmd.valid && cmd.alloc) promote_due[cmd.entry[ENTRY_BITS-1:0]] <= 1'b0;
      if (promote && promote_owed) promote_due[promote_index] <= 1'b1;
      promote_q       <= promote_send;
      promote_index_q <= promote_pick;
    end
  end

  assign mem.promote_valid = promote_q;
  assign mem.promote_entry = MSHR_W'(promote_index_q);

endmodule
