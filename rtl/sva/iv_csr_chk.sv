// -----------------------------------------------------------------------------
// iv_csr_chk.sv : register bus and error log assertions
// -----------------------------------------------------------------------------

module iv_csr_chk
  import iv_pkg::*;
  import iv_csr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB
    input logic                  apb_psel,
    input logic                  apb_penable,
    input logic                  apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic [ APB_DATA_W-1:0] apb_pwdata,
    input logic                  apb_pready,
    input logic                  apb_pslverr,
    input logic [ APB_DATA_W-1:0] apb_prdata,

    // error log
    input logic [LOG_COUNT_W-1:0] log_count,
    input logic [  LOG_PTR_W-1:0] wr_ptr,
    input logic [  LOG_PTR_W-1:0] rd_ptr,
    input logic                   pop_fire,
    input logic [  ERR_NUM_W-1:0] num_loggable,
    input logic [  ERR_NUM_W-1:0] num_written,
    input logic [  ERR_NUM_W-1:0] num_overflow,
    input logic [  ERR_NUM_W-1:0] space,

    // interrupt
    input logic [IRQ_BITS-1:0] irq_status,
    input logic [IRQ_BITS-1:0] irq_enable,
    input logic                irq
);

  // properties are judged only after a first real reset
  logic active;

  iv_chk_reset u_reset (
      .clk   (clk),
      .rst_n (rst_n),
      .active(active)
  );

  // ===========================================================================
  // Previous cycle
  // ===========================================================================
  // The checks that look one cycle back compare with registered copies and
  // read sampled values only, so the simulator and Verilator judge them alike.
  // A broken request hold is judged one edge later, only while the checker is
  // active at the hold's start, in the next cycle and on the judging edge,
  // because Verilator reads a disable iff before the edge's updates and the
  // simulator after them.
  logic                   out_of_reset_q;
  logic                   setup_q;
  logic                   open_q;
  logic [ APB_ADDR_W-1:0] paddr_q;
  logic                   pwrite_q;
  logic [ APB_DATA_W-1:0] pwdata_q;
  logic [LOG_COUNT_W-1:0] log_next_q;
  logic                   irq_next_q;

  always_ff @(posedge clk) begin
    out_of_reset_q <= rst_n;
    setup_q        <= active && apb_psel && !apb_penable;
    open_q         <= active && apb_psel && !(apb_penable && apb_pready);
    paddr_q        <= apb_paddr;
    pwrite_q       <= apb_pwrite;
    pwdata_q       <= apb_pwdata;
    log_next_q     <= log_count + num_written[LOG_COUNT_W-1:0] - LOG_COUNT_W'(pop_fire);
    irq_next_q     <= |(irq_status & irq_enable);
  end

  logic setup_kept;
  logic request_kept;
  logic setup_broken_q;
  logic request_broken_q;

  assign setup_kept   = !setup_q || (apb_psel && apb_penable);
  assign request_kept = !open_q || ((apb_paddr === paddr_q) && (apb_pwrite === pwrite_q) &&
                        (!apb_pwrite || (apb_pwdata === pwdata_q)));

  always_ff @(posedge clk) begin
    setup_broken_q   <= active && !setup_kept;
    request_broken_q <= active && !request_kept;
  end

  // ===========================================================================
  // APB handshake
  // ===========================================================================
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |=> !apb_pready);

  a_zero_wait :
  assert property (@(posedge clk) active && out_of_reset_q |-> apb_pready);

  a_setup_then_access :
  assert property (@(posedge clk) active |-> !setup_broken_q);

  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!active) apb_penable |-> apb_psel);

  a_request_stable :
  assert property (@(posedge clk) active |-> !request_broken_q);

  a_error_in_access :
  assert property (@(posedge clk) disable iff (!active)
      apb_pslverr |-> apb_psel && apb_penable && apb_pready);

  a_read_data_in_read :
  assert property (@(posedge clk) disable iff (!active)
      apb_prdata != '0 |-> apb_psel && apb_penable && !apb_pwrite && !apb_pslverr);

  // ===========================================================================
  // Error log
  // ===========================================================================
  a_log_bound :
  assert property (@(posedge clk) disable iff (!active) log_count <= LOG_COUNT_W'(LOG_DEPTH));

  a_log_pointers :
  assert property (@(posedge clk) disable iff (!active)
      log_count[LOG_PTR_W-1:0] == LOG_PTR_W'(wr_ptr - rd_ptr));

  a_log_space :
  assert property (@(posedge clk) disable iff (!active)
      num_written <= space && num_written + num_overflow == num_loggable);

  a_overflow_only_full :
  assert property (@(posedge clk) disable iff (!active) num_overflow != '0 |-> num_written == space);

  a_pop_not_empty :
  assert property (@(posedge clk) disable iff (!active) pop_fire |-> log_count != '0);

  a_log_step :
  assert property (@(posedge clk) active && out_of_reset_q |-> log_count == log_next_q);

  // ===========================================================================
  // Interrupt
  // ===========================================================================
  a_irq_level :
  assert property (@(posedge clk) active && out_of_reset_q |-> irq == irq_next_q);

  // ===========================================================================
  // Coverage
  // ===========================================================================
  c_log_full :
  cover property (@(posedge clk) disable iff (!active) log_count == LOG_COUNT_W'(LOG_DEPTH));
  c_overflow :
  cover property (@(posedge clk) disable iff (!active) num_overflow != '0 && num_written != '0);
  c_many_events :
  cover property (@(posedge clk) disable iff (!active) num_loggable > ERR_NUM_W'(1));
  c_error :
  cover property (@(posedge clk) disable iff (!active) apb_pslverr);

endmodule
