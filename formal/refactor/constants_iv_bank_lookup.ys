# ---------------------------------------------------------------------------
# constants_iv_bank_lookup.ys : lookup stage against its revision before
# the named tag row width
# ---------------------------------------------------------------------------

# gold
read_slang --allow-toplevel-iface-ports gold/rtl/iv_pkg.sv gold/rtl/bank/iv_bank_pkg.sv gold/rtl/bank/iv_bank_lookup.sv -y gold/rtl/common -y gold/rtl/if -G NUM_BANKS=2 -G NUM_WAYS=8 -G NUM_SETS=16 -G TAG_W=29 -G PLRU_W=7 --top iv_bank_lookup --unroll-limit 100000
prep -flatten -top iv_bank_lookup
memory_map
opt_clean
rename -top gold
design -stash gold

# gate
read_slang --allow-toplevel-iface-ports gate/rtl/iv_pkg.sv gate/rtl/bank/iv_bank_pkg.sv gate/rtl/bank/iv_bank_lookup.sv -y gate/rtl/common -y gate/rtl/if -G NUM_BANKS=2 -G NUM_WAYS=8 -G NUM_SETS=16 -G TAG_W=29 -G PLRU_W=7 --top iv_bank_lookup --unroll-limit 100000
prep -flatten -top iv_bank_lookup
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
