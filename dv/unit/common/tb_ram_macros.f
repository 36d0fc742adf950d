+define+IV_ASAP7_MACROS
-f rtl/common/common.f
-f rtl/common/macros/macros.f
dv/unit/common/tb_ram.sv
