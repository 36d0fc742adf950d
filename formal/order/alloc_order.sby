[tasks]
turns
reach

[options]
turns: mode prove
turns: depth 10
reach: mode cover
reach: depth 16

[engines]
smtbmc yices

[script]
read_slang iv_pkg.sv iv_bank_pkg.sv iv_bank_order.sv iv_bank_order_formal.sv --top iv_bank_order_formal
prep -top iv_bank_order_formal

[files]
rtl/iv_pkg.sv
rtl/bank/iv_bank_pkg.sv
rtl/bank/iv_bank_order.sv
formal/order/iv_bank_order_formal.sv
