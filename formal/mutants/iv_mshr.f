../../rtl/iv_pkg.sv
../../rtl/bank/iv_bank_pkg.sv
../../rtl/if/iv_bank_mem_if.sv
../../rtl/common/iv_rr_arb.sv
../../rtl/common/iv_ram_1r1w.sv
../../rtl/bank/iv_mshr_lists.sv
../../rtl/bank/iv_mshr_wb.sv
../../rtl/bank/iv_mshr_lookup.sv
../../rtl/bank/iv_mshr_offer.sv
../../rtl/bank/iv_mshr_pick.sv
../../rtl/bank/iv_mshr.sv
