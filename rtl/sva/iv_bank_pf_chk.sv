// -----------------------------------------------------------------------------
// iv_bank_pf_chk.sv : bank prefetch drop, fill and promotion checks
// -----------------------------------------------------------------------------

module iv_bank_pf_chk
  import iv_pkg::*;
  import iv_bank_pkg::*;
#(
    parameter int NUM_MSHRS = 16
) (
    input logic clk,
    input logic rst_n,

    // issue
    input logic                    pick_prefetch,
    input logic [BEAT_COUNT_W-1:0] rsp_reserve,

    // decide stage
    input logic                       b3_valid,
    // only a few fields of the flit and the command are read
    /* verilator lint_off UNUSEDSIGNAL */
    input bank_flit_t                 b3_flit,
    input b3_cmd_t                    cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       b3_hit,
    input logic       [NUM_MSHRS-1:0] lock_match,
    input logic                       park_match,
    input logic                       wb_holds,
    input logic                       pf_room,
    input logic                       b4_rsp_valid,
    input logic                       commit_valid,

    // transaction table
    input logic        [NUM_MSHRS-1:0] entry_valid,
    input logic        [NUM_MSHRS-1:0] entry_prefetch,
    input entry_kind_e                 entry_kind    [NUM_MSHRS],

    // memory unit
    input logic                    rd_valid,
    input logic                    rd_ready,
    // the line of a read is not checked, and small builds use the low entry bits
    /* verilator lint_off UNUSEDSIGNAL */
    input iv_mem_rd_t              rd_req,
    input logic                    promote_valid,
    input logic       [MSHR_W-1:0] promote_entry
    /* verilator lint_on UNUSEDSIGNAL */
);

  // properties are judged only after a first real reset
  logic active;

  iv_chk_reset u_reset (
      .clk   (clk),
      .rst_n (rst_n),
      .active(active)
  );

  localparam int ENTRY_BITS = $clog2(NUM_MSHRS);

  logic is_prefetch;
  logic must_drop;

  assign is_prefetch = b3_valid && b3_flit.op == BOP_REQ && b3_flit.req.opcode == OP_PREFETCH;
  assign must_drop   = b3_hit || (lock_match != '0) || park_match || wb_holds || !pf_room;

  // ---------------------------------------------------------------------------
  // Prefetch at the decide stage
  // ---------------------------------------------------------------------------
  a_pf_no_credits :
  assert property (@(posedge clk) disable iff (!active) pick_prefetch |-> rsp_reserve == '0);

  // a dropped prefetch allocates nothing and waits on no list
  a_pf_drop :
  assert property (@(posedge clk) disable iff (!active)
      is_prefetch && must_drop |-> !cmd.alloc && !cmd.push);

  a_pf_never_waits :
  assert property (@(posedge clk) disable iff (!active)
      is_prefetch |-> !cmd.push && !cmd.pop && !cmd.stay);

  a_pf_silent :
  assert property (@(posedge clk)
      active && is_prefetch |-> !commit_valid ##1 (!rst_n || !b4_rsp_valid));

  a_pf_fill :
  assert property (@(posedge clk) disable iff (!active)
      is_prefetch && cmd.alloc |-> cmd.kind == KIND_FILL && cmd.prefetch);

  a_pf_flag_source :
  assert property (@(posedge clk) disable iff (!active)
      cmd.valid && cmd.alloc && cmd.prefetch |-> is_prefetch);

  // ---------------------------------------------------------------------------
  // Reads and promotion
  // ---------------------------------------------------------------------------
  // entries whose read the memory unit took as a prefetch and that were not
  // promoted since
  logic [NUM_MSHRS-1:0] sent_prefetch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_prefetch <= '0;
    end else begin
      if (promote_valid) sent_prefetch[promote_entry[ENTRY_BITS-1:0]] <= 1'b0;
      if (rd_valid && rd_ready) sent_prefetch[rd_req.entry[ENTRY_BITS-1:0]] <= rd_req.prefetch;
    end
  end

  a_pf_read_entry :
  assert property (@(posedge clk) disable iff (!active)
      rd_valid && rd_req.prefetch |-> entry_valid[rd_req.entry[ENTRY_BITS-1:0]] &&
          entry_kind[rd_req.entry[ENTRY_BITS-1:0]] == KIND_FILL);

  // a promotion names a fill whose read was taken as a prefetch, once
  a_promote_prefetch :
  assert property (@(posedge clk) disable iff (!active)
      promote_valid |-> sent_prefetch[promote_entry[ENTRY_BITS-1:0]] &&
          entry_valid[promote_entry[ENTRY_BITS-1:0]] &&
          entry_kind[promote_entry[ENTRY_BITS-1:0]] == KIND_FILL);

  a_promote_clears :
  assert property (@(posedge clk) disable iff (!active)
      promote_valid |-> !entry_prefetch[promote_entry[ENTRY_BITS-1:0]]);

  c_promote :
  cover property (@(posedge clk) disable iff (!active) promote_valid);

  c_pf_fill :
  cover property (@(posedge clk) disable iff (!active) is_prefetch && cmd.alloc);

endmodule
