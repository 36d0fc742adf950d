rtl/iv_pkg.sv
rtl/if/iv_axi_if.sv
rtl/if/iv_bank_mem_if.sv
rtl/if/iv_cfg_if.sv
rtl/if/iv_err_if.sv
-f rtl/common/common.f
-f rtl/mem/mem.f
rtl/sva/iv_chk_reset.sv
rtl/sva/iv_fifo_chk.sv
rtl/sva/iv_fifo_bind.sv
rtl/sva/iv_fifo_head_chk.sv
rtl/sva/iv_fifo_head_bind.sv
rtl/sva/iv_mem_chk.sv
rtl/sva/iv_mem_bind.sv
rtl/sva/iv_mem_prefetch_chk.sv
rtl/sva/iv_mem_prefetch_bind.sv
dv/unit/mem/tb_mem_pkg.sv
dv/unit/mem/tb_mem_bank.sv
dv/unit/mem/tb_axi_mem.sv
dv/unit/mem/tb_mem.sv
