// -----------------------------------------------------------------------------
// iv_err_queue_chk.sv : error queue pending count assertions
// -----------------------------------------------------------------------------

module iv_err_queue_chk #(
    parameter int SOURCES   = 4,
    parameter int CODES     = 19,
    parameter int PENDING_W = 8
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic [SOURCES-1:0]                  dropped,
    input logic [  CODES:1  ][PENDING_W-1:0]   pending
);

  logic active;

  iv_chk_reset u_reset (
      .clk   (clk),
      .rst_n (rst_n),
      .active(active)
  );

  // A full pending count would lose the next drop of its code, so it must
  // never be reached.
  for (genvar n = 1; n <= CODES; n++) begin : g_code
    a_pending_room :
    assert property (@(posedge clk) disable iff (!active) pending[n] != '1);
  end

  c_dropped :
  cover property (@(posedge clk) disable iff (!active) dropped != '0);

endmodule
