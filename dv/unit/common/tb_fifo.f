rtl/iv_pkg.sv
-f rtl/common/common.f
rtl/sva/iv_chk_reset.sv
rtl/sva/iv_fifo_chk.sv
rtl/sva/iv_fifo_bind.sv
rtl/sva/iv_fifo_head_chk.sv
rtl/sva/iv_fifo_head_bind.sv
dv/unit/common/tb_fifo.sv
