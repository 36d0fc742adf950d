rtl/iv_pkg.sv
rtl/if/iv_port_xbar_if.sv
rtl/if/iv_bank_xbar_if.sv
-f rtl/common/common.f
-f rtl/xbar/xbar.f
rtl/sva/iv_chk_reset.sv
rtl/sva/iv_fifo_chk.sv
rtl/sva/iv_fifo_bind.sv
rtl/sva/iv_xbar_chk.sv
rtl/sva/iv_xbar_bind.sv
dv/unit/xbar/tb_iv_xbar.sv
dv/unit/xbar/tb_iv_xbar_full.sv
