// -----------------------------------------------------------------------------
// iv_sweep_pkg.sv : sweep step outcomes
// -----------------------------------------------------------------------------

package iv_sweep_pkg;
  import iv_pkg::*;

  // source field of sweep flits, which no requester uses
  localparam logic [SRC_W-1:0] SRC_SWEEP = 5'd31;

  typedef enum logic [1:0] {
    SWEEP_DONE  = 2'd0,  // the line is finished or gone
    SWEEP_RETRY = 2'd1,  // locked, or no entry or write-back slot: try again later
    SWEEP_WAIT  = 2'd2   // an entry recalls the line, a second step finishes it
  } sweep_result_e;

endpackage
