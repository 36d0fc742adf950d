// -----------------------------------------------------------------------------
// iv_ras_sweep.sv : clean and invalidate sweep walk of one bank
// -----------------------------------------------------------------------------

module iv_ras_sweep
  import iv_pkg::*;
  import iv_bank_pkg::*;
  import iv_sweep_pkg::*;
#(
    parameter int BANK_INDEX = 0,
    parameter int NUM_BANKS  = 8,
    parameter int NUM_WAYS   = 16,
    parameter int NUM_MSHRS  = 16,
    parameter int NUM_SETS   = 256,
    parameter int RB_SLOTS   = rb_slots(NUM_MSHRS),
    parameter int TAG_W      = 23
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // register unit
    input  logic                   sweep_start,
    input  logic [ MAINT_OP_W-1:0] sweep_op,
    input  logic [LINE_ADDR_W-1:0] range0_lo,
    input  logic [LINE_ADDR_W-1:0] range0_hi,
    input  logic [LINE_ADDR_W-1:0] range1_lo,
    input  logic [LINE_ADDR_W-1:0] range1_hi,
    output logic                   sweep_done,
    output logic                   pinned_valid,
    output logic [LINE_ADDR_W-1:0] pinned_line,

    // issue stage
    output logic       sweep_valid,
    output bank_flit_t sweep_flit,
    input  logic       sweep_take,

    // decide stage
    input logic                                   scan_valid,
    input logic          [tag_row_w(NUM_WAYS, TAG_W)-1:0] scan_tag_row,
    input logic          [          NUM_WAYS-1:0] scan_tag_valid,
    input logic                                   result_valid,
    input sweep_result_e                          result,
    // entry numbers are carried at full width, small builds use fewer bits
    /* verilator lint_off UNUSEDSIGNAL */
    input logic          [            MSHR_W-1:0] result_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                   result_pinned,
    input logic          [       LINE_ADDR_W-1:0] result_line,

    // transaction table and write-back buffer
    input logic [  NUM_MSHRS-1:0] maint_ready,
    input logic [  NUM_MSHRS-1:0] fill_busy,
    input logic [LINE_ADDR_W-1:0] fill_line [NUM_MSHRS],
    input logic [   RB_SLOTS-1:0] parked,
    input logic [LINE_ADDR_W-1:0] parked_line [RB_SLOTS],
    input logic [WB_ENTRIES-1:0] wb_busy
);

  localparam int BANK_BITS = $clog2(NUM_BANKS);
  localparam int SET_BITS = $clog2(NUM_SETS);
  localparam int WAY_BITS = $clog2(NUM_WAYS);
  localparam int ENTRY_BITS = $clog2(NUM_MSHRS);
  localparam int TAG_E_W = tag_entry_w(TAG_W);
  localparam int BACKOFF = 16;
  localparam int BACKOFF_W = $clog2(BACKOFF + 1);
  localparam int SETTLE = 3;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_SCAN,           // scan flit offered
    ST_SCAN_WAIT,      // scan flit in the pipeline
    ST_COMPARE,        // tags against the scope
    ST_PICK,           // next line of the set, or the next set
    ST_STEP,           // step flit offered
    ST_STEP_WAIT,      // step flit in the pipeline
    ST_BACKOFF,        // wait before a retry
    ST_ENTRY_WAIT,     // recall in progress
    ST_REVISIT,        // next line of a fill or parked request from the start
    ST_REVISIT_CHECK,  // that line against the scope
    ST_SETTLE,         // last allocations reach the buffer
    ST_DRAIN,          // snapshot of write-backs and fills drains
    ST_DONE
  } state_e;

  state_e                   state;
  logic   [ MAINT_OP_W-1:0] op;
  logic   [LINE_ADDR_W-1:0] lo0;
  logic   [LINE_ADDR_W-1:0] hi0;
  logic   [LINE_ADDR_W-1:0] lo1;
  logic   [LINE_ADDR_W-1:0] hi1;
  logic                     wrap0;
  logic                     wrap1;
  logic   [   SET_BITS-1:0] set;
  logic   [   NUM_WAYS-1:0] todo;
  logic   [   WAY_BITS-1:0] way;
  logic                     second;
  logic   [ ENTRY_BITS-1:0] entry;
  logic   [  BACKOFF_W-1:0] wait_count;
  logic   [      TAG_W-1:0] row          [NUM_WAYS];
  logic   [   NUM_WAYS-1:0] row_valid;
  logic   [  NUM_MSHRS-1:0] pending_fill;
  logic   [ WB_ENTRIES-1:0] pending_wb;
  logic                     walking;

  // Lines of the fills and parked requests in the bank at the start are
  // visited again once that fill has drained or that request has left, so a
  // request older than the sweep never keeps a line that the sweep was to
  // clean or invalidate.
  localparam int REVISITS = NUM_MSHRS + RB_SLOTS;
  localparam int REVISIT_W = $clog2(REVISITS);

  logic [   REVISITS-1:0] revisit;
  logic [   REVISITS-1:0] revisit_open;
  logic [LINE_ADDR_W-1:0] revisit_line  [REVISITS];
  logic [   REVISITS-1:0] in_bank;
  logic [LINE_ADDR_W-1:0] in_bank_line  [REVISITS];
  logic                   revisiting;
  logic [  REVISIT_W-1:0] revisit_index;
  logic [LINE_ADDR_W-1:0] step_line;
  logic                   revisit_ready;
  logic [  REVISIT_W-1:0] revisit_next;
  logic                   step_in_scope;

  assign in_bank = {parked, fill_busy};

  for (genvar i = 0; i < REVISITS; i++) begin : g_in_bank
    if (i < NUM_MSHRS) begin : g_fill
      assign in_bank_line[i] = fill_line[i];
    end else begin : g_parked
      assign in_bank_line[i] = parked_line[i-NUM_MSHRS];
    end
  end

  always_comb begin
    revisit_ready = 1'b0;
    revisit_next  = '0;
    for (int i = REVISITS - 1; i >= 0; i--) begin
      if (revisit[i] && !revisit_open[i]) begin
        revisit_ready = 1'b1;
        revisit_next  = REVISIT_W'(i);
      end
    end
  end

  // ===========================================================================
  // Scope of each way of the scanned set
  // ===========================================================================
  // A range whose hi is below its lo runs through the top of the line space
  // and on from line 0.
  function automatic logic in_range(logic [LINE_ADDR_W-1:0] line, logic [LINE_ADDR_W-1:0] lo,
                                    logic [LINE_ADDR_W-1:0] hi, logic wrap);
    return wrap ? (line >= lo || line < hi) : (line >= lo && line < hi);
  endfunction

  logic step_hit0;
  logic step_hit1;

  assign step_hit0     = in_range(step_line, lo0, hi0, wrap0);
  assign step_hit1     = in_range(step_line, lo1, hi1, wrap1);
  assign step_in_scope = step_hit0 || step_hit1;

  logic [LINE_ADDR_W-1:0] way_line[NUM_WAYS];
  logic [   NUM_WAYS-1:0] in_scope;

  function automatic logic [LINE_ADDR_W-1:0] line_of(logic [TAG_W-1:0] tag,
                                                     logic [SET_BITS-1:0] set_index);
    return LINE_ADDR_W'({tag, set_index, BANK_BITS'(BANK_INDEX)});
  endfunction

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_scope
    logic hit0;
    logic hit1;

    assign way_line[w] = line_of(row[w], set);
    assign hit0        = in_range(way_line[w], lo0, hi0, wrap0);
    assign hit1        = in_range(way_line[w], lo1, hi1, wrap1);
    assign in_scope[w] = row_valid[w] && (hit0 || hit1);
  end

  logic [WAY_BITS-1:0] first_way;

  always_comb begin
    first_way = '0;
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (todo[w]) first_way = WAY_BITS'(w);
    end
  end

  // ===========================================================================
  // Walk
  // ===========================================================================
  logic last_set;

  assign last_set = (set == SET_BITS'(NUM_SETS - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state         <= ST_IDLE;
      op            <= '0;
      set           <= '0;
      todo          <= '0;
      way           <= '0;
      second        <= 1'b0;
      entry         <= '0;
      wait_count    <= '0;
      revisiting    <= 1'b0;
      revisit       <= '0;
      revisit_open  <= '0;
      revisit_index <= '0;
      step_line     <= '0;
    end else begin
      revisit_open <= revisit_open & in_bank;
      unique case (state)
        ST_IDLE, ST_DONE: begin
          if (sweep_start) begin
            op           <= sweep_op;
            set          <= '0;
            second       <= 1'b0;
            revisiting   <= 1'b0;
            revisit      <= (sweep_op == MAINT_OP_NONE) ? '0 : in_bank;
            revisit_open <= in_bank;
            state        <= (sweep_op == MAINT_OP_NONE) ? ST_SETTLE : ST_SCAN;
            wait_count   <= BACKOFF_W'(SETTLE);
          end
        end
        ST_SCAN:       if (sweep_take) state <= ST_SCAN_WAIT;
        ST_SCAN_WAIT:  if (scan_valid) state <= ST_COMPARE;
        ST_COMPARE: begin
          todo  <= in_scope;
          state <= ST_PICK;
        end
        ST_PICK: begin
          if (todo != '0) begin
            way   <= first_way;
            state <= ST_STEP;
          end else if (last_set) begin
            state <= ST_REVISIT;
          end else begin
            set   <= set + 1'b1;
            state <= ST_SCAN;
          end
        end
        ST_STEP:       if (sweep_take) state <= ST_STEP_WAIT;
        ST_STEP_WAIT: begin
          if (result_valid) begin
            unique case (result)
              SWEEP_RETRY: begin
                wait_count <= BACKOFF_W'(BACKOFF);
                state      <= ST_BACKOFF;
              end
              SWEEP_WAIT: begin
                second <= 1'b1;
                entry  <= result_entry[ENTRY_BITS-1:0];
                state  <= ST_ENTRY_WAIT;
              end
              default: begin
                second <= 1'b0;
                if (revisiting) begin
                  revisit[revisit_index] <= 1'b0;
                  state                  <= ST_REVISIT;
                end else begin
                  todo[way] <= 1'b0;
                  state     <= ST_PICK;
                end
              end
            endcase
          end
        end
        ST_BACKOFF: begin
          wait_count <= wait_count - 1'b1;
          if (wait_count == BACKOFF_W'(1)) state <= ST_STEP;
        end
        ST_ENTRY_WAIT: if (maint_ready[entry]) state <= ST_STEP;
        ST_REVISIT: begin
          if (revisit == '0) begin
            revisiting <= 1'b0;
            wait_count <= BACKOFF_W'(SETTLE);
            state      <= ST_SETTLE;
          end else if (revisit_ready) begin
            revisit_index <= revisit_next;
            step_line     <= revisit_line[revisit_next];
            state         <= ST_REVISIT_CHECK;
          end
        end
        ST_REVISIT_CHECK: begin
          if (step_in_scope) begin
            revisiting <= 1'b1;
            state      <= ST_STEP;
          end else begin
            revisit[revisit_index] <= 1'b0;
            state                  <= ST_REVISIT;
          end
        end
        ST_SETTLE: begin
          wait_count <= wait_count - 1'b1;
          if (wait_count == BACKOFF_W'(1)) state <= ST_DRAIN;
        end
        ST_DRAIN:      if (pending_fill == '0 && pending_wb == '0) state <= ST_DONE;
        // Every state is listed, so only the two unused encodings land here.
        /* verilator coverage_off */
        default:       state <= ST_IDLE;
        /* verilator coverage_on */
      endcase
    end
  end

  // scope and scanned row
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lo0       <= '0;
      hi0       <= '0;
      lo1       <= '0;
      hi1       <= '0;
      wrap0     <= 1'b0;
      wrap1     <= 1'b0;
      row_valid <= '0;
      for (int i = 0; i < REVISITS; i++) revisit_line[i] <= '0;
      for (int w = 0; w < NUM_WAYS; w++) row[w] <= '0;
    end else begin
      if (sweep_start && (state == ST_IDLE || state == ST_DONE)) begin
        for (int i = 0; i < REVISITS; i++) revisit_line[i] <= in_bank_line[i];
        lo0 <= range0_lo;
        hi0 <= range0_hi;
        lo1 <= range1_lo;
        hi1 <= range1_hi;
      end

      // The wrap compares are registered from the latched scope. They settle
      // the cycle after the start, well before the first scanned row is
      // compared.
      wrap0 <= (hi0 < lo0);
      wrap1 <= (hi1 < lo1);
      if (state == ST_SCAN_WAIT && scan_valid) begin
        row_valid <= scan_tag_valid;
        for (int w = 0; w < NUM_WAYS; w++) row[w] <= scan_tag_row[w*TAG_E_W+:TAG_W];
      end
    end
  end

  // ===========================================================================
  // Write-backs and fills that completion waits for
  // ===========================================================================
  // Until the walk has finished, every write-back and fill in flight joins the
  // snapshot, whichever line it serves. After that only the snapshot drains,
  // so new traffic never holds completion back.
  assign walking = !(state == ST_IDLE || state == ST_DRAIN || state == ST_DONE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_fill <= '0;
      pending_wb   <= '0;
    end else if (walking) begin
      pending_fill <= fill_busy;
      pending_wb   <= wb_busy;
    end else begin
      pending_fill <= pending_fill & fill_busy;
      pending_wb   <= pending_wb & wb_busy;
    end
  end

  // The done flag is a register that follows the state's moves into and out
  // of ST_DONE, so the report at the bank port comes straight from a flop.
  always_ff @(posedge clk) begin
    if (!rst_n) sweep_done <= 1'b0;
    else if ((state == ST_IDLE || state == ST_DONE) && sweep_start) sweep_done <= 1'b0;
    else if (state == ST_DRAIN && pending_fill == '0 && pending_wb == '0) sweep_done <= 1'b1;
  end

  // ===========================================================================
  // Pinned lines
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pinned_valid <= 1'b0;
      pinned_line  <= '0;
    end else begin
      pinned_valid <= result_valid && result_pinned;
      pinned_line  <= result_line;
    end
  end

  // ===========================================================================
  // Flits
  // ===========================================================================
  iv_opcode_e step_opcode;

  always_comb begin
    unique case (op)
      MAINT_OP_CLEAN:      step_opcode = OP_CLEAN;
      MAINT_OP_INVALIDATE: step_opcode = OP_INVALIDATE;
      default:             step_opcode = OP_CLEAN_INV;
    endcase
  end

  assign sweep_valid = init_done && (state == ST_SCAN || state == ST_STEP);

  always_comb begin
    sweep_flit            = '0;
    sweep_flit.op         = BOP_SWEEP;
    sweep_flit.last_flit  = 1'b1;
    sweep_flit.set        = SET_W'(set);
    sweep_flit.way        = WAY_W'(way);
    sweep_flit.token      = second;
    sweep_flit.entry      = MSHR_W'(entry);
    sweep_flit.req.src    = SRC_SWEEP;
    sweep_flit.req.opcode = step_opcode;
    sweep_flit.req.last   = (state == ST_STEP);
    sweep_flit.line       = (state != ST_STEP) ?
        line_of('0, set) : (revisiting ? step_line : way_line[way]);
    sweep_flit.req.line   = sweep_flit.line;
  end

endmodule
