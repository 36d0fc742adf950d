rtl/iv_pkg.sv
rtl/if/iv_cfg_if.sv
rtl/if/iv_bump_if.sv
rtl/hash/iv_hash_alloc.sv
rtl/sva/iv_chk_reset.sv
rtl/sva/iv_hash_alloc_chk.sv
rtl/sva/iv_hash_alloc_bind.sv
dv/unit/hash/tb_hash_alloc_run.sv
dv/unit/hash/tb_hash_alloc.sv
