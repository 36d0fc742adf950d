[tasks]
counts
reach

[options]
timeout 900
counts: mode prove
counts: depth 8
reach: mode cover
reach: depth 12

[engines]
smtbmc yices

[script]
read_slang iv_pkg.sv iv_pin_pkg.sv iv_pin_if.sv iv_ram_1r1w.sv iv_pin_free.sv iv_pin.sv iv_pin_flat.sv iv_pin_formal.sv --top iv_pin_formal
prep -top iv_pin_formal

[files]
rtl/iv_pkg.sv
rtl/pin/iv_pin_pkg.sv
rtl/if/iv_pin_if.sv
rtl/common/iv_ram_1r1w.sv
rtl/pin/iv_pin_free.sv
rtl/pin/iv_pin.sv
formal/pin/iv_pin_flat.sv
formal/pin/iv_pin_formal.sv
