# ---------------------------------------------------------------------------
# opcode_iv_bank_decide_rsp.ys : answer stage against its listed hash opcodes
# ---------------------------------------------------------------------------

# gold
read_slang --allow-toplevel-iface-ports gold/rtl/iv_pkg.sv gold/rtl/bank/iv_bank_pkg.sv gold/rtl/ras/iv_sweep_pkg.sv gold/rtl/bank/iv_bank_decide_rsp.sv -y gold/rtl/common -y gold/rtl/if --top iv_bank_decide_rsp --unroll-limit 100000
prep -flatten -top iv_bank_decide_rsp
memory_map
opt_clean
rename -top gold
design -stash gold

# gate
read_slang --allow-toplevel-iface-ports gate/rtl/iv_pkg.sv gate/rtl/bank/iv_bank_pkg.sv gate/rtl/ras/iv_sweep_pkg.sv gate/rtl/bank/iv_bank_decide_rsp.sv -y gate/rtl/common -y gate/rtl/if --top iv_bank_decide_rsp --unroll-limit 100000
prep -flatten -top iv_bank_decide_rsp
memory_map
opt_clean
rename -top gate
design -stash gate

# match and prove
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 5
equiv_induct -seq 5
equiv_status -assert
