rtl/io/iv_io_pkg.sv
rtl/io/iv_io_burst.sv
rtl/io/iv_io_wr.sv
rtl/io/iv_io_rd.sv
rtl/io/iv_io_req.sv
rtl/io/iv_io.sv
