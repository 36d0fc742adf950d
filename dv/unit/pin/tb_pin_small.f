rtl/iv_pkg.sv
-f rtl/pin/pin.f
rtl/if/iv_pin_if.sv
rtl/common/iv_ram_1r1w.sv
rtl/sva/iv_chk_reset.sv
rtl/sva/iv_pin_chk.sv
rtl/sva/iv_pin_bind.sv
-G NUM_PORTS=4
-G NUM_WAYS=8
-G SEED=2
dv/unit/pin/tb_pin.sv
