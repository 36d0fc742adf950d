rtl/mem/iv_mem_rd_table.sv
rtl/mem/iv_mem_ar.sv
rtl/mem/iv_mem_rdata.sv
rtl/mem/iv_mem_wr.sv
rtl/mem/iv_mem_bresp.sv
rtl/mem/iv_mem_err.sv
rtl/mem/iv_mem_prefetch.sv
rtl/mem/iv_mem.sv
