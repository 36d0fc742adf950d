[tasks]
order      proof
integrity  proof
hol        proof
age        proof
order_bmc  bmc
hol_bmc    bmc
age_bmc    bmc

[options]
proof: mode prove
bmc: mode bmc
order_bmc: depth 8
hol_bmc: depth 12
age_bmc: depth 13

[engines]
proof: abc pdr
bmc: abc bmc3

[script]
order: read_slang iv_pkg.sv iv_port_xbar_if.sv iv_bank_xbar_if.sv iv_fifo.sv iv_rr_arb.sv iv_xbar_merge.sv iv_xbar_req.sv iv_xbar_snp.sv iv_xbar.sv iv_xbar_flat.sv iv_xbar_formal.sv --top iv_xbar_formal -G CHECK=0 -G CREDITS=1 -G MESSAGE_CREDITS=1
integrity: read_slang iv_pkg.sv iv_port_xbar_if.sv iv_bank_xbar_if.sv iv_fifo.sv iv_rr_arb.sv iv_xbar_merge.sv iv_xbar_req.sv iv_xbar_snp.sv iv_xbar.sv iv_xbar_flat.sv iv_xbar_formal.sv --top iv_xbar_formal -G CHECK=3
hol: read_slang iv_pkg.sv iv_port_xbar_if.sv iv_bank_xbar_if.sv iv_fifo.sv iv_rr_arb.sv iv_xbar_merge.sv iv_xbar_req.sv iv_xbar_snp.sv iv_xbar.sv iv_xbar_flat.sv iv_xbar_formal.sv --top iv_xbar_formal -G CHECK=1 -G CREDITS=1 -G MESSAGE_CREDITS=1
age: read_slang iv_pkg.sv iv_port_xbar_if.sv iv_bank_xbar_if.sv iv_fifo.sv iv_rr_arb.sv iv_xbar_merge.sv iv_xbar_req.sv iv_xbar_snp.sv iv_xbar.sv iv_xbar_flat.sv iv_xbar_formal.sv --top iv_xbar_formal -G CHECK=2 -G MSG_BOUND=5 -G CREDITS=1 -G MESSAGE_CREDITS=1
order_bmc: read_slang iv_pkg.sv iv_port_xbar_if.sv iv_bank_xbar_if.sv iv_fifo.sv iv_rr_arb.sv iv_xbar_merge.sv iv_xbar_req.sv iv_xbar_snp.sv iv_xbar.sv iv_xbar_flat.sv iv_xbar_formal.sv --top iv_xbar_formal -G CHECK=0
hol_bmc: read_slang iv_pkg.sv iv_port_xbar_if.sv iv_bank_xbar_if.sv iv_fifo.sv iv_rr_arb.sv iv_xbar_merge.sv iv_xbar_req.sv iv_xbar_snp.sv iv_xbar.sv iv_xbar_flat.sv iv_xbar_formal.sv --top iv_xbar_formal -G CHECK=1
age_bmc: read_slang iv_pkg.sv iv_port_xbar_if.sv iv_bank_xbar_if.sv iv_fifo.sv iv_rr_arb.sv iv_xbar_merge.sv iv_xbar_req.sv iv_xbar_snp.sv iv_xbar.sv iv_xbar_flat.sv iv_xbar_formal.sv --top iv_xbar_formal -G CHECK=2 -G MSG_BOUND=6
prep -top iv_xbar_formal

[files]
rtl/iv_pkg.sv
rtl/if/iv_port_xbar_if.sv
rtl/if/iv_bank_xbar_if.sv
rtl/common/iv_fifo.sv
rtl/common/iv_rr_arb.sv
rtl/xbar/iv_xbar_merge.sv
rtl/xbar/iv_xbar_req.sv
rtl/xbar/iv_xbar_snp.sv
rtl/xbar/iv_xbar.sv
formal/xbar/iv_xbar_flat.sv
formal/xbar/iv_xbar_formal.sv
