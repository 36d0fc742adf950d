rtl/xbar/iv_xbar_merge.sv
rtl/xbar/iv_xbar_req.sv
rtl/xbar/iv_xbar_snp.sv
rtl/xbar/iv_xbar.sv
