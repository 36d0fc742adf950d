rtl/iv_pkg.sv
rtl/hash/iv_hash_pkg.sv
rtl/if/iv_hash_if.sv
rtl/common/iv_add_split.sv
-f rtl/hash/hash.f
rtl/sva/iv_chk_reset.sv
rtl/sva/iv_hash_chk.sv
rtl/sva/iv_hash_bind.sv
dv/unit/hash/tb_hash_ref_pkg.sv
dv/unit/hash/tb_hash.sv
