rtl/io/iv_io.sv
