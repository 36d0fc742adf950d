# -----------------------------------------------------------------------------
# iv_bank_decide.ys : decide stage and its child modules, before and after
# -----------------------------------------------------------------------------
# Both sides are flattened at the small build's parameters, every net that
# keeps its name is matched, and equiv_simple and equiv_induct must prove
# every match.

read_slang --allow-toplevel-iface-ports gold/rtl/iv_pkg.sv gold/rtl/bank/iv_bank_pkg.sv gold/rtl/pin/iv_pin_pkg.sv gold/rtl/ras/iv_sweep_pkg.sv gold/rtl/bank/iv_bank_decide.sv -y gold/rtl/bank -y gold/rtl/common -y gold/rtl/if -y gold/rtl/dir -y gold/rtl/ras -y gold/rtl/pin --blackboxed-module iv_ram_1r1w --blackboxed-module iv_ram_1p -G BANK_INDEX=0 -G NUM_PORTS=4 -G NUM_BANKS=2 -G NUM_WAYS=8 -G NUM_MSHRS=4 -G NUM_SETS=16 -G TAG_W=29 -G PLRU_W=7 --top iv_bank_decide --unroll-limit 100000
prep -flatten -top iv_bank_decide
memory_map
opt_clean
rename -top gold
design -stash gold
read_slang --allow-toplevel-iface-ports gate/rtl/iv_pkg.sv gate/rtl/bank/iv_bank_pkg.sv gate/rtl/pin/iv_pin_pkg.sv gate/rtl/ras/iv_sweep_pkg.sv gate/rtl/bank/iv_bank_decide.sv -y gate/rtl/bank -y gate/rtl/common -y gate/rtl/if -y gate/rtl/dir -y gate/rtl/ras -y gate/rtl/pin --blackboxed-module iv_ram_1r1w --blackboxed-module iv_ram_1p -G BANK_INDEX=0 -G NUM_PORTS=4 -G NUM_BANKS=2 -G NUM_WAYS=8 -G NUM_MSHRS=4 -G NUM_SETS=16 -G TAG_W=29 -G PLRU_W=7 --top iv_bank_decide --unroll-limit 100000
prep -flatten -top iv_bank_decide
memory_map
opt_clean
rename -top gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 5
equiv_induct -seq 5
equiv_status -assert
