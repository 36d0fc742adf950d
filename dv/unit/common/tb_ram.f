rtl/iv_pkg.sv
-f rtl/common/common.f
rtl/sva/iv_chk_reset.sv
rtl/sva/iv_ram_chk.sv
rtl/sva/iv_ram_bind.sv
dv/unit/common/tb_ram.sv
