rtl/csr/iv_csr_pkg.sv
rtl/csr/iv_csr_err.sv
rtl/csr/iv_csr.sv
rtl/csr/iv_csr_maint.sv
