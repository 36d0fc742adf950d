[tasks]
locks
reach
broken

[options]
timeout 900
locks: mode prove
locks: depth 2
reach: mode cover
reach: depth 8
broken: mode bmc
broken: depth 5
broken: expect fail

[engines]
smtbmc yices

[script]
locks: read_slang iv_pkg.sv iv_bank_pkg.sv iv_bank_mem_if.sv iv_rr_arb.sv iv_ram_1r1w.sv iv_mshr_lists.sv iv_mshr_wb.sv iv_mshr_lookup.sv iv_mshr_offer.sv iv_mshr_pick.sv iv_mshr.sv iv_mshr_formal.sv --top iv_mshr_formal
reach: read_slang iv_pkg.sv iv_bank_pkg.sv iv_bank_mem_if.sv iv_rr_arb.sv iv_ram_1r1w.sv iv_mshr_lists.sv iv_mshr_wb.sv iv_mshr_lookup.sv iv_mshr_offer.sv iv_mshr_pick.sv iv_mshr.sv iv_mshr_formal.sv --top iv_mshr_formal
broken: read_slang iv_pkg.sv iv_bank_pkg.sv iv_bank_mem_if.sv iv_rr_arb.sv iv_ram_1r1w.sv iv_mshr_lists.sv iv_mshr_wb.sv iv_mshr_lookup.sv iv_mshr_offer.sv iv_mshr_pick.sv iv_mshr.sv iv_mshr_formal.sv --top iv_mshr_formal -G FREE_ALLOC=1
prep -top iv_mshr_formal

[files]
rtl/iv_pkg.sv
rtl/bank/iv_bank_pkg.sv
rtl/if/iv_bank_mem_if.sv
rtl/common/iv_rr_arb.sv
rtl/common/iv_ram_1r1w.sv
rtl/bank/iv_mshr_lists.sv
rtl/bank/iv_mshr_wb.sv
rtl/bank/iv_mshr_lookup.sv
rtl/bank/iv_mshr_offer.sv
rtl/bank/iv_mshr_pick.sv
rtl/bank/iv_mshr.sv
formal/mshr/iv_mshr_formal.sv
