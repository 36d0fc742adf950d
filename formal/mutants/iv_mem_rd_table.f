../../rtl/iv_pkg.sv
../../rtl/common/iv_rr_arb.sv
../../rtl/mem/iv_mem_rd_table.sv
