rtl/iv_pkg.sv
-f rtl/common/common.f
dv/unit/common/tb_crc32.sv
