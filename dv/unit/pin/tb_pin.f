rtl/iv_pkg.sv
-f rtl/pin/pin.f
rtl/if/iv_pin_if.sv
rtl/common/iv_ram_1r1w.sv
rtl/sva/iv_chk_reset.sv
rtl/sva/iv_pin_chk.sv
rtl/sva/iv_pin_bind.sv
dv/unit/pin/tb_pin.sv
