-f rtl/common/common.f
dv/unit/common/tb_crc32.sv
