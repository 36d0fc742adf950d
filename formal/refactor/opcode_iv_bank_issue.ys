# ---------------------------------------------------------------------------
# opcode_iv_bank_issue.ys : issue stage against its former req_class
# ---------------------------------------------------------------------------

# req_class in the bank package now sorts hash updates through is_hash_op.
# The issue stage is its only caller.

# gold
read_slang --allow-toplevel-iface-ports gold/rtl/iv_pkg.sv gold/rtl/bank/iv_bank_pkg.sv gold/rtl/bank/iv_bank_issue.sv -y gold/rtl/bank -y gold/rtl/common -y gold/rtl/if -G NUM_PORTS=4 -G NUM_BANKS=2 -G NUM_SETS=16 --top iv_bank_issue --unroll-limit 100000
prep -flatten -top iv_bank_issue
memory_map
opt_clean
rename -top gold
design -stash gold

# gate
read_slang --allow-toplevel-iface-ports gate/rtl/iv_pkg.sv gate/rtl/bank/iv_bank_pkg.sv gate/rtl/bank/iv_bank_issue.sv -y gate/rtl/bank -y gate/rtl/common -y gate/rtl/if -G NUM_PORTS=4 -G NUM_BANKS=2 -G NUM_SETS=16 --top iv_bank_issue --unroll-limit 100000
prep -flatten -top iv_bank_issue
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
