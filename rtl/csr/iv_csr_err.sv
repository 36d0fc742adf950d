// -----------------------------------------------------------------------------
// iv_csr_err.sv : error collector, counters, log and interrupt status
// -----------------------------------------------------------------------------

module iv_csr_err
  import iv_pkg::*;
  import iv_csr_pkg::*;
#(
    parameter int NUM_PORTS = 16,
    parameter int NUM_BANKS = 8,
    parameter int NUM_SRCS  = NUM_PORTS + 2 + NUM_BANKS
) (
    input logic clk,
    input logic rst_n,

    // events from the units
    input logic          [NUM_SRCS-1:0] src_valid,
    input iv_err_event_t [NUM_SRCS-1:0] src_event,

    // counters
    input  logic [NUM_ERR_CODES:1]                 count_clear,
    output logic [NUM_ERR_CODES:1][APB_DATA_W-1:0] count,
    input  logic                                   overflow_clear,
    output logic [ APB_DATA_W-1:0]                 overflow_count,

    // log head
    input  logic                   log_pop,
    output logic [LOG_COUNT_W-1:0] log_count,
    output logic                   log_valid,
    output logic [ ERR_UNIT_W-1:0] log_unit,
    output logic [ ERR_CODE_W-1:0] log_code,
    output logic [     ADDR_W-1:0] log_addr,
    output logic [ ERR_INFO_W-1:0] log_info,

    // interrupt
    input  logic [IRQ_BITS-1:0] irq_clear,
    input  logic [IRQ_BITS-1:0] irq_enable,
    input  logic                maint_done,
    output logic [IRQ_BITS-1:0] irq_status,
    output logic                irq
);

  localparam int NUM_W = ERR_NUM_W;

  typedef struct packed {
    logic [ERR_UNIT_W-1:0] unit;
    logic [ERR_CODE_W-1:0] code;
    logic [ADDR_W-1:0] addr;
    logic [ERR_INFO_W-1:0] info;
  } log_entry_t;

  if (NUM_SRCS != NUM_PORTS + 2 + NUM_BANKS || NUM_SRCS >= 2 ** NUM_W) begin : g_bad_srcs
    $error("iv_csr_err: NUM_SRCS must be NUM_PORTS + 2 + NUM_BANKS");
  end

  // Sources are ordered by unit number, so the source index orders a cycle's
  // events and names the unit that raised them.
  function automatic logic [ERR_UNIT_W-1:0] unit_of(int source);
    if (source < NUM_PORTS) return ERR_UNIT_W'(source);
    if (source == NUM_PORTS) return ERR_UNIT_IO;
    if (source == NUM_PORTS + 1) return ERR_UNIT_MEM;
    return ERR_UNIT_BANK + ERR_UNIT_W'(source - NUM_PORTS - 2);
  endfunction

  function automatic logic [IRQ_BITS-1:0] status_of(logic [ERR_CODE_W-1:0] code);
    logic [IRQ_BITS-1:0] bits;
    bits = '0;
    unique case (code)
      ERR_DATA_UNCORR, ERR_TAG_UNCORR, ERR_STATE_UNCORR: bits[IRQ_UNCORRECTED] = 1'b1;
      ERR_DATA_CORRECTED, ERR_TAG_PARITY, ERR_STATE_CORRECTED: bits[IRQ_CORRECTED] = 1'b1;
      ERR_DUP_ID, ERR_NO_CREDIT, ERR_BAD_OPCODE, ERR_TABLE_DISABLED, ERR_MISALIGNED,
      ERR_UNPIN_UNPINNED, ERR_QUOTA_UNDERFLOW:
      bits[IRQ_PROTOCOL] = 1'b1;
      ERR_MEM_READ, ERR_MEM_WRITE: bits[IRQ_MEMORY] = 1'b1;
      ERR_CORRUPT_CHAIN: bits[IRQ_TABLE] = 1'b1;
      ERR_IO_FIXED_BURST: bits[IRQ_HOST] = 1'b1;
      default: bits = '0;
    endcase
    return bits;
  endfunction

  function automatic logic [APB_DATA_W-1:0] add_saturate(logic [APB_DATA_W-1:0] value,
                                                         logic [NUM_W-1:0] step);
    logic [APB_DATA_W:0] sum;
    sum = {1'b0, value} + (APB_DATA_W + 1)'(step);
    return sum[APB_DATA_W] ? '1 : sum[APB_DATA_W-1:0];
  endfunction

  // ===========================================================================
  // Collector register
  // ===========================================================================
  // Whether an event goes to the log is decided before the register, to keep
  // the code compare off the placement path.
  logic          [NUM_SRCS-1:0] col_valid;
  logic          [NUM_SRCS-1:0] loggable;
  logic          [NUM_SRCS-1:0] unlogged;
  iv_err_event_t [NUM_SRCS-1:0] col_event;

  // A count-only event of a logged code was dropped on its way here for
  // lack of queue space, so it counts as a log overflow.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      col_valid <= '0;
      loggable  <= '0;
      unlogged  <= '0;
    end else begin
      col_valid <= src_valid;
      for (int s = 0; s < NUM_SRCS; s++) begin
        logic logged_code;
        logged_code = src_event[s].code != ERR_PART_WIDENED &&
            src_event[s].code != ERR_PINNED_IN_SWEEP;
        loggable[s] <= src_valid[s] && logged_code && !src_event[s].count_only;
        unlogged[s] <= src_valid[s] && logged_code && src_event[s].count_only;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SRCS; s++) begin
      if (src_valid[s]) col_event[s] <= src_event[s];
    end
  end

  // ===========================================================================
  // Log placement
  // ===========================================================================
  logic [ NUM_SRCS-1:0][    NUM_W-1:0] position;
  logic [ NUM_SRCS-1:0]                logged;
  logic [ NUM_SRCS-1:0][LOG_PTR_W-1:0] slot;
  logic [    NUM_W-1:0]                num_loggable;
  logic [    NUM_W-1:0]                space;
  logic [    NUM_W-1:0]                num_written;
  logic [    NUM_W-1:0]                num_overflow;

  logic [LOG_PTR_W-1:0]                wr_ptr;
  logic [LOG_PTR_W-1:0]                rd_ptr;
  logic                                pop_fire;

  // One popcount per source keeps the placement shallow, where a running sum
  // would chain NUM_SRCS adders.
  always_comb begin
    for (int s = 0; s < NUM_SRCS; s++) begin
      position[s] = NUM_W'($countones(loggable & ((NUM_SRCS)'(1) << s) - (NUM_SRCS)'(1)));
    end
  end

  assign num_loggable = NUM_W'($countones(loggable));
  assign space        = NUM_W'(LOG_DEPTH) - NUM_W'(log_count);
  assign num_written  = (num_loggable < space) ? num_loggable : space;
  assign num_overflow = num_loggable - num_written;

  always_comb begin
    for (int s = 0; s < NUM_SRCS; s++) begin
      logged[s] = loggable[s] && position[s] < space;
      slot[s]   = wr_ptr + position[s][LOG_PTR_W-1:0];
    end
  end

  // ===========================================================================
  // Log storage
  // ===========================================================================
  log_entry_t [LOG_DEPTH-1:0] entries;
  log_entry_t [LOG_DEPTH-1:0] entry_in;
  logic       [LOG_DEPTH-1:0] entry_write;

  always_comb begin
    for (int e = 0; e < LOG_DEPTH; e++) begin
      entry_in[e]    = '0;
      entry_write[e] = 1'b0;
      for (int s = 0; s < NUM_SRCS; s++) begin
        if (logged[s] && slot[s] == LOG_PTR_W'(e)) begin
          entry_write[e] = 1'b1;
          entry_in[e] = entry_in[e] |
              log_entry_t'({unit_of(s), col_event[s].code, col_event[s].addr, col_event[s].info});
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < LOG_DEPTH; e++) begin
      if (entry_write[e]) entries[e] <= entry_in[e];
    end
  end

  assign pop_fire = log_pop && log_count != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr    <= '0;
      rd_ptr    <= '0;
      log_count <= '0;
    end else begin
      wr_ptr    <= wr_ptr + num_written[LOG_PTR_W-1:0];
      rd_ptr    <= rd_ptr + LOG_PTR_W'(pop_fire);
      log_count <= log_count + num_written[LOG_COUNT_W-1:0] - LOG_COUNT_W'(pop_fire);
    end
  end

  assign log_valid = log_count != '0;
  assign log_unit  = log_valid ? entries[rd_ptr].unit : '0;
  assign log_code  = log_valid ? entries[rd_ptr].code : '0;
  assign log_addr  = log_valid ? entries[rd_ptr].addr : '0;
  assign log_info  = log_valid ? entries[rd_ptr].info : '0;

  // ===========================================================================
  // Counters
  // ===========================================================================
  // The increments are registered first, so the 32-bit adds get a cycle of
  // their own. A clear in the same cycle as an increment keeps the increment.
  logic [NUM_ERR_CODES:1][NUM_W-1:0] code_step;
  logic [      NUM_W-1:0]            overflow_step;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      code_step     <= '0;
      overflow_step <= '0;
    end else begin
      for (int n = 1; n <= NUM_ERR_CODES; n++) begin
        logic [NUM_SRCS-1:0] hit;
        for (int s = 0; s < NUM_SRCS; s++) begin
          hit[s] = col_valid[s] && col_event[s].code == 5'(n);
        end
        code_step[n] <= NUM_W'($countones(hit));
      end
      overflow_step <= num_overflow + NUM_W'($countones(unlogged));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count          <= '0;
      overflow_count <= '0;
    end else begin
      for (int n = 1; n <= NUM_ERR_CODES; n++) begin
        if (count_clear[n]) count[n] <= 32'(code_step[n]);
        else count[n] <= add_saturate(count[n], code_step[n]);
      end
      if (overflow_clear) overflow_count <= 32'(overflow_step);
      else overflow_count <= add_saturate(overflow_count, overflow_step);
    end
  end

  // ===========================================================================
  // Interrupt status
  // ===========================================================================
  // An event that is not logged for lack of space still sets its own bit.
  // Setting wins over a write-one-to-clear in the same cycle.
  logic [IRQ_BITS-1:0] status_set;

  always_comb begin
    status_set = '0;
    for (int s = 0; s < NUM_SRCS; s++) begin
      if (col_valid[s]) status_set = status_set | status_of(col_event[s].code);
    end
    status_set[IRQ_LOG_OVERFLOW] = num_overflow != '0 || unlogged != '0;
    status_set[IRQ_MAINT_DONE]   = maint_done;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq        <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | status_set;
      irq        <= |(irq_status & irq_enable);
    end
  end

endmodule
