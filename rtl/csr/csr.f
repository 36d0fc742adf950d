rtl/csr/iv_csr.sv
