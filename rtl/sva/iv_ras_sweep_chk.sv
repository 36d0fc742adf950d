// -----------------------------------------------------------------------------
// iv_ras_sweep_chk.sv : sweep walk, completion and pinned-line checks
// -----------------------------------------------------------------------------

module iv_ras_sweep_chk
  import iv_pkg::*;
  import iv_bank_pkg::*;
#(
    parameter int NUM_MSHRS = 16,
    parameter int NUM_SETS  = 256
) (
    input logic clk,
    input logic rst_n,

    // register unit side
    input logic                   sweep_start,
    input logic [ MAINT_OP_W-1:0] sweep_op,
    input logic [LINE_ADDR_W-1:0] range0_lo,
    input logic [LINE_ADDR_W-1:0] range0_hi,
    input logic [LINE_ADDR_W-1:0] range1_lo,
    input logic [LINE_ADDR_W-1:0] range1_hi,
    input logic                   sweep_done,

    // flits to the issue stage and their outcome at decide
    input logic       sweep_valid,
    input bank_flit_t sweep_flit,
    input logic       sweep_take,
    input logic       scan_back,
    input logic       result_back,
    input logic       drop,
    input logic       drop_pinned,

    // transaction table and write-back buffer
    input logic        [  NUM_MSHRS-1:0] entry_valid,
    input logic        [  NUM_MSHRS-1:0] entry_busy,
    input entry_kind_e                   entry_kind    [ NUM_MSHRS],
    input logic        [LINE_ADDR_W-1:0] entry_line    [ NUM_MSHRS],
    input logic        [ WB_ENTRIES-1:0] wb_valid,
    input logic        [LINE_ADDR_W-1:0] wb_line       [WB_ENTRIES],
    input logic                          wb_alloc,
    input logic        [       WB_W-1:0] wb_alloc_index,
    input entry_kind_e                   wb_alloc_kind
);

  // properties are judged only after a first real reset
  logic active;

  iv_chk_reset u_reset (
      .clk   (clk),
      .rst_n (rst_n),
      .active(active)
  );

  localparam int ENTRY_BITS = $clog2(NUM_MSHRS);

  // ---------------------------------------------------------------------------
  // Scope and what must drain before done
  // ---------------------------------------------------------------------------
  // Write-backs and fills of lines in scope that were in flight at the start,
  // and every write-back that the sweep itself opened, must be gone when the
  // bank reports done.
  logic [MAINT_OP_W-1:0] op;
  logic                  running;
  logic [WB_ENTRIES-1:0] owed_wb;
  logic [ NUM_MSHRS-1:0] owed_fill;
  int                    scans;
  logic                  in_flight;

  function automatic logic in_scope(logic [LINE_ADDR_W-1:0] line, logic [LINE_ADDR_W-1:0] l0,
                                    logic [LINE_ADDR_W-1:0] h0, logic [LINE_ADDR_W-1:0] l1,
                                    logic [LINE_ADDR_W-1:0] h1);
    return ((h0 < l0) ? (line >= l0 || line < h0) : (line >= l0 && line < h0)) ||
        ((h1 < l1) ? (line >= l1 || line < h1) : (line >= l1 && line < h1));
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running   <= 1'b0;
      owed_wb   <= '0;
      owed_fill <= '0;
      scans     <= 0;
      in_flight <= 1'b0;
      op        <= '0;
    end else begin
      if (sweep_start) begin
        running <= 1'b1;
        scans   <= 0;
        op      <= sweep_op;
        for (int i = 0; i < WB_ENTRIES; i++) begin
          owed_wb[i] <= wb_valid[i] &&
              in_scope(wb_line[i], range0_lo, range0_hi, range1_lo, range1_hi);
        end
        for (int e = 0; e < NUM_MSHRS; e++) begin
          owed_fill[e] <= entry_valid[e] && entry_busy[e] &&
              (entry_kind[e] == KIND_FILL || entry_kind[e] == KIND_ALLOC) &&
              in_scope(entry_line[e], range0_lo, range0_hi, range1_lo, range1_hi);
        end
      end else begin
        for (int i = 0; i < WB_ENTRIES; i++) begin
          if (!wb_valid[i]) owed_wb[i] <= 1'b0;
        end
        if (running && wb_alloc && wb_alloc_kind == KIND_MAINT) owed_wb[wb_alloc_index] <= 1'b1;
        for (int e = 0; e < NUM_MSHRS; e++) begin
          if (!(entry_valid[e] && entry_busy[e] &&
                (entry_kind[e] == KIND_FILL || entry_kind[e] == KIND_ALLOC))) begin
            owed_fill[e] <= 1'b0;
          end
        end
        if (sweep_done) running <= 1'b0;
      end
      if (sweep_take && !sweep_flit.req.last) scans <= scans + 1;
      if (sweep_take) in_flight <= 1'b1;
      else if (scan_back || result_back) in_flight <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Walk
  // ---------------------------------------------------------------------------
  a_flit_stable :
  assert property (@(posedge clk) disable iff (!active)
      sweep_valid && !sweep_take |=> sweep_valid && $stable(
      sweep_flit
  ));

  a_one_flit :
  assert property (@(posedge clk) disable iff (!active) sweep_take |-> !in_flight);

  a_sets_in_order :
  assert property (@(posedge clk) disable iff (!active)
      sweep_take && !sweep_flit.req.last |-> sweep_flit.set == SET_W'(scans));

  a_every_set :
  assert property (@(posedge clk) disable iff (!active) running && $rose(
      sweep_done
  ) && op != 2'd0 |-> scans == NUM_SETS);

  a_second_step_owns_entry :
  assert property (@(posedge clk) disable iff (!active)
      sweep_take && sweep_flit.req.last && sweep_flit.token |->
      entry_kind[sweep_flit.entry[ENTRY_BITS-1:0]] == KIND_MAINT &&
      entry_busy[sweep_flit.entry[ENTRY_BITS-1:0]]);

  // ---------------------------------------------------------------------------
  // Completion and pinned lines
  // ---------------------------------------------------------------------------
  a_done_drained :
  assert property (@(posedge clk) disable iff (!active)
      running && sweep_done |-> owed_wb == '0 && owed_fill == '0);

  a_pinned_never_dropped :
  assert property (@(posedge clk) disable iff (!active) drop |-> !drop_pinned);

endmodule
