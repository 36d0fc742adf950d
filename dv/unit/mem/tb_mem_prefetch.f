rtl/iv_pkg.sv
-f rtl/common/common.f
rtl/mem/iv_mem_prefetch.sv
rtl/sva/iv_chk_reset.sv
rtl/sva/iv_fifo_chk.sv
rtl/sva/iv_fifo_bind.sv
rtl/sva/iv_fifo_head_chk.sv
rtl/sva/iv_fifo_head_bind.sv
rtl/sva/iv_mem_prefetch_chk.sv
rtl/sva/iv_mem_prefetch_bind.sv
dv/unit/mem/tb_mem_prefetch.sv
