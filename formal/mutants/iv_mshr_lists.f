../../rtl/iv_pkg.sv
../../rtl/bank/iv_bank_pkg.sv
../../rtl/common/iv_rr_arb.sv
../../rtl/common/iv_ram_1r1w.sv
../../rtl/bank/iv_mshr_lists.sv
