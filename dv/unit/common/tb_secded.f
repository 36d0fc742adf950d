rtl/iv_pkg.sv
-f rtl/common/common.f
dv/unit/common/tb_secded.sv
