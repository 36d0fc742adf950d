// -----------------------------------------------------------------------------
// iv_mshr_probe_pass_chk.sv : plain Probes past pin waiters
// -----------------------------------------------------------------------------

module iv_mshr_probe_pass_chk
  import iv_bank_pkg::*;
#(
    parameter int SLOT_DEPTH = 32
) (
    input logic clk,
    input logic rst_n,

    // parked-request match at B3
    input logic                  plain_probe,
    input logic                  park_match,
    input list_kind_e            park_kind,
    input logic [SLOT_DEPTH-1:0] youngest,

    // slot flags and their store
    input logic                  store,
    input logic                  store_blocked,
    input logic [SLOT_DEPTH-1:0] slot_blocked,
    input logic [SLOT_DEPTH-1:0] slot_steady
);

  // properties are judged only after a first real reset
  logic active;

  iv_chk_reset u_reset (
      .clk   (clk),
      .rst_n (rst_n),
      .active(active)
  );

  // ===========================================================================
  // Plain Probe
  // ===========================================================================
  a_probe_not_on_waiter :
  assert property (@(posedge clk) disable iff (!active)
      plain_probe && park_match |-> park_kind != LIST_PIN_TURN);

  // A plain Probe can only be blocked behind a flit that may change the data.
  a_probe_blocked_by_change :
  assert property (@(posedge clk) disable iff (!active)
      store && plain_probe && store_blocked |->
      (youngest & slot_blocked & ~slot_steady) != '0);

endmodule
