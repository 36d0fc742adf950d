+define+IV_ASAP7_MACROS
rtl/iv_pkg.sv
-f rtl/common/common.f
-f rtl/common/macros/macros.f
rtl/sva/iv_chk_reset.sv
rtl/sva/iv_ram_chk.sv
rtl/sva/iv_ram_bind.sv
dv/unit/common/tb_ram.sv
