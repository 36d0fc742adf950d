// -----------------------------------------------------------------------------
// iv_ram_bind.sv : binds the index checker to every RAM wrapper
// -----------------------------------------------------------------------------

bind iv_ram_1p iv_ram_chk #(
    .DEPTH (DEPTH),
    .ADDR_W($clog2(DEPTH))
) u_ram_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .read       (en && !we),
    .read_index (addr),
    .write      (en && we),
    .write_index(addr)
);

bind iv_ram_1r1w iv_ram_chk #(
    .DEPTH (DEPTH),
    .ADDR_W($clog2(DEPTH))
) u_ram_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .read       (re),
    .read_index (raddr),
    .write      (we),
    .write_index(waddr)
);
