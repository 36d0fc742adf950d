-f rtl/common/common.f
dv/unit/common/tb_secded.sv
