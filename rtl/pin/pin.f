rtl/pin/iv_pin_pkg.sv
rtl/pin/iv_pin_free.sv
rtl/pin/iv_pin.sv
