[tasks]
integrity  pdr
hol        induct
order_one  induct
age_one    induct
order      induct
age        induct
order_msg  induct msg
age_msg    induct msg
order_reach reach
age_reach  reach

[options]
~reach: mode prove
reach: mode cover
reach: depth 16
~msg: timeout 900
msg: timeout 1800
hol: depth 4
order: depth 4
age: depth 2
order_one: depth 4
age_one: depth 4
order_msg: depth 4
age_msg: depth 2

[engines]
pdr: abc pdr
induct: smtbmc yices
reach: smtbmc yices

[script]
integrity: read_slang iv_pkg.sv iv_port_xbar_if.sv iv_bank_xbar_if.sv iv_fifo.sv iv_rr_arb.sv iv_xbar_merge.sv iv_xbar_req.sv iv_xbar_snp.sv iv_xbar.sv iv_xbar_flat.sv iv_xbar_formal.sv --top iv_xbar_formal -G CHECK=3
hol: read_slang iv_pkg.sv iv_port_xbar_if.sv iv_bank_xbar_if.sv iv_fifo.sv iv_rr_arb.sv iv_xbar_merge.sv iv_xbar_req.sv iv_xbar_snp.sv iv_xbar.sv iv_xbar_flat.sv iv_xbar_formal.sv --top iv_xbar_formal -G CHECK=1
order_one: read_slang iv_pkg.sv iv_port_xbar_if.sv iv_bank_xbar_if.sv iv_fifo.sv iv_rr_arb.sv iv_xbar_merge.sv iv_xbar_req.sv iv_xbar_snp.sv iv_xbar.sv iv_xbar_flat.sv iv_xbar_formal.sv --top iv_xbar_formal -G CHECK=0 -G CREDITS=1 -G MESSAGE_CREDITS=1
age_one: read_slang iv_pkg.sv iv_port_xbar_if.sv iv_bank_xbar_if.sv iv_fifo.sv iv_rr_arb.sv iv_xbar_merge.sv iv_xbar_req.sv iv_xbar_snp.sv iv_xbar.sv iv_xbar_flat.sv iv_xbar_formal.sv --top iv_xbar_formal -G CHECK=2 -G CREDITS=1 -G MESSAGE_CREDITS=1 -G MSG_BOUND=5
order: read_slang iv_pkg.sv iv_port_xbar_if.sv iv_bank_xbar_if.sv iv_fifo.sv iv_rr_arb.sv iv_xbar_merge.sv iv_xbar_req.sv iv_xbar_snp.sv iv_xbar.sv iv_xbar_flat.sv iv_xbar_formal.sv --top iv_xbar_formal -G CHECK=0
age: read_slang iv_pkg.sv iv_port_xbar_if.sv iv_bank_xbar_if.sv iv_fifo.sv iv_rr_arb.sv iv_xbar_merge.sv iv_xbar_req.sv iv_xbar_snp.sv iv_xbar.sv iv_xbar_flat.sv iv_xbar_formal.sv --top iv_xbar_formal -G CHECK=2 -G MSG_BOUND=6
order_msg: read_slang iv_pkg.sv iv_port_xbar_if.sv iv_bank_xbar_if.sv iv_fifo.sv iv_rr_arb.sv iv_xbar_merge.sv iv_xbar_req.sv iv_xbar_snp.sv iv_xbar.sv iv_xbar_flat.sv iv_xbar_formal.sv --top iv_xbar_formal -G CHECK=0 -G MESSAGE_CREDITS=1
age_msg: read_slang iv_pkg.sv iv_port_xbar_if.sv iv_bank_xbar_if.sv iv_fifo.sv iv_rr_arb.sv iv_xbar_merge.sv iv_xbar_req.sv iv_xbar_snp.sv iv_xbar.sv iv_xbar_flat.sv iv_xbar_formal.sv --top iv_xbar_formal -G CHECK=2 -G MESSAGE_CREDITS=1 -G MSG_BOUND=11
order_reach: read_slang iv_pkg.sv iv_port_xbar_if.sv iv_bank_xbar_if.sv iv_fifo.sv iv_rr_arb.sv iv_xbar_merge.sv iv_xbar_req.sv iv_xbar_snp.sv iv_xbar.sv iv_xbar_flat.sv iv_xbar_formal.sv --top iv_xbar_formal -G CHECK=0
age_reach: read_slang iv_pkg.sv iv_port_xbar_if.sv iv_bank_xbar_if.sv iv_fifo.sv iv_rr_arb.sv iv_xbar_merge.sv iv_xbar_req.sv iv_xbar_snp.sv iv_xbar.sv iv_xbar_flat.sv iv_xbar_formal.sv --top iv_xbar_formal -G CHECK=2 -G MSG_BOUND=6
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
