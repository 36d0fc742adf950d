// -----------------------------------------------------------------------------
// iv_ram_chk.sv : RAM wrapper index range assertions
// -----------------------------------------------------------------------------

module iv_ram_chk #(
    parameter int DEPTH  = 64,
    parameter int ADDR_W = 6
) (
    input logic              clk,
    input logic              rst_n,
    input logic              read,
    input logic [ADDR_W-1:0] read_index,
    input logic              write,
    input logic [ADDR_W-1:0] write_index
);

  // ---------------------------------------------------------------------------
  // Index range
  // ---------------------------------------------------------------------------
  // Only a depth below the index range can be passed. Behind the end the model
  // reads x, and the netlist reads whatever synthesis left there.
  if (DEPTH < (1 << ADDR_W)) begin : g_range
    // properties are judged only after a first real reset
    logic active;

    iv_chk_reset u_reset (
        .clk   (clk),
        .rst_n (rst_n),
        .active(active)
    );

    a_read_in_range :
    assert property (@(posedge clk) disable iff (!active) read |-> read_index < ADDR_W'(DEPTH));

    a_write_in_range :
    assert property (@(posedge clk) disable iff (!active) write |-> write_index < ADDR_W'(DEPTH));

    c_read_last :
    cover property (@(posedge clk) disable iff (!active) read && read_index == ADDR_W'(DEPTH - 1));
  end else begin : g_full
    wire unused_ports = ^{clk, rst_n, read, read_index, write, write_index};
  end

endmodule
