rtl/iv_pkg.sv
rtl/if/iv_axi_if.sv
rtl/if/iv_cfg_if.sv
rtl/if/iv_err_if.sv
rtl/if/iv_port_xbar_if.sv
rtl/common/iv_fifo.sv
rtl/common/iv_ram_1r1w.sv
-f rtl/io/io.f
rtl/sva/iv_chk_reset.sv
rtl/sva/iv_fifo_chk.sv
rtl/sva/iv_fifo_bind.sv
rtl/sva/iv_io_chk.sv
rtl/sva/iv_io_bind.sv
dv/unit/io/tb_io.sv
