rtl/iv_pkg.sv
rtl/if/iv_apb_if.sv
rtl/if/iv_cfg_if.sv
rtl/if/iv_err_if.sv
rtl/if/iv_bump_if.sv
rtl/if/iv_maint_if.sv
-f rtl/csr/csr.f
rtl/hash/iv_hash_alloc.sv
rtl/sva/iv_chk_reset.sv
rtl/sva/iv_hash_alloc_chk.sv
rtl/sva/iv_hash_alloc_bind.sv
rtl/sva/iv_csr_chk.sv
rtl/sva/iv_csr_bind.sv
rtl/sva/iv_csr_maint_chk.sv
rtl/sva/iv_csr_maint_bind.sv
dv/unit/csr/tb_csr_run.sv
dv/unit/csr/tb_csr.sv
