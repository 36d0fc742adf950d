# The transaction table before and after its split into child modules, at the
# small build's parameters. Both sides are flattened, every net that keeps its
# name is matched, and equiv_simple and equiv_induct must prove every match.
# The registers of the picks child take back their names from before the
# split, and the RAM wrappers are black boxes on both sides.

read_slang --allow-toplevel-iface-ports gold/rtl/iv_pkg.sv gold/rtl/bank/iv_bank_pkg.sv gold/rtl/bank/iv_mshr.sv -y gold/rtl/bank -y gold/rtl/common -y gold/rtl/if --blackboxed-module iv_ram_1r1w --blackboxed-module iv_ram_1p -G NUM_WAYS=8 -G NUM_MSHRS=4 -G RB_SLOTS=12 --top iv_mshr --unroll-limit 100000
prep -flatten -top iv_mshr
memory_map
opt_clean
rename -top gold
design -stash gold
read_slang --allow-toplevel-iface-ports gate/rtl/iv_pkg.sv gate/rtl/bank/iv_bank_pkg.sv gate/rtl/bank/iv_mshr.sv -y gate/rtl/bank -y gate/rtl/common -y gate/rtl/if --blackboxed-module iv_ram_1r1w --blackboxed-module iv_ram_1p -G NUM_WAYS=8 -G NUM_MSHRS=4 -G RB_SLOTS=12 --top iv_mshr --unroll-limit 100000
prep -flatten -top iv_mshr
memory_map
opt_clean
cd iv_mshr
rename u_pick.rd_hold rd_hold
rename u_pick.rd_hold_entry rd_hold_entry
rename u_pick.rd_hold_prefetch rd_hold_prefetch
rename u_pick.job_hold job_hold
rename u_pick.job_hold_entry job_hold_entry
rename u_pick.promote_due promote_due
rename u_pick.promote_q promote_q
rename u_pick.promote_index_q promote_index_q
cd ..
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
