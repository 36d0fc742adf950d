# ---------------------------------------------------------------------------
# split_iv_mshr.ys : transaction table against its pre-split revision
# ---------------------------------------------------------------------------

# Cut children that the split left alone. The write-back buffer and the
# replay RAM are black boxes on both sides and are then turned into ports of
# the flattened table, so their inputs become outputs that must be proved
# equal and their outputs become inputs shared by both sides. The cut is
# sound only while the children and the package they import are the same
# in both revisions, which the next lines check.
!cmp gold/rtl/bank/iv_mshr_wb.sv gate/rtl/bank/iv_mshr_wb.sv
!cmp gold/rtl/iv_pkg.sv gate/rtl/iv_pkg.sv
!diff -r gold/rtl/common gate/rtl/common

# Arrays are read as registers on both sides. The split passes some entry
# arrays to children through ports, which keeps them out of memory
# inference, so without this the two sides name and reset them differently.

# gold
read_slang --allow-toplevel-iface-ports gold/rtl/iv_pkg.sv gold/rtl/bank/iv_bank_pkg.sv gold/rtl/bank/iv_mshr.sv -y gold/rtl/bank -y gold/rtl/common -y gold/rtl/if --blackboxed-module iv_ram_1r1w --blackboxed-module iv_ram_1p --blackboxed-module iv_mshr_wb -G NUM_WAYS=8 -G NUM_MSHRS=4 -G RB_SLOTS=12 --no-implicit-memories --top iv_mshr --unroll-limit 100000
prep -flatten -top iv_mshr
select -assert-count 1 t:iv_mshr_wb n:u_wb %i
select -assert-count 1 t:iv_ram_1r1w n:u_lists.u_replay_ram %i r:WIDTH=488 %i r:DEPTH=16 %i r:USE_MACRO=1'0 %i
select -assert-none t:* t:$* %d t:iv_mshr_wb t:iv_ram_1r1w %u %d
expose -evert t:iv_mshr_wb t:iv_ram_1r1w
select -assert-count 38 i:u_wb.* o:u_wb.* %u
select -assert-count 8 i:u_lists.u_replay_ram.* o:u_lists.u_replay_ram.* %u
select -assert-none t:* t:$* %d
memory_map
opt_clean
rename -top gold
design -stash gold

# gate
read_slang --allow-toplevel-iface-ports gate/rtl/iv_pkg.sv gate/rtl/bank/iv_bank_pkg.sv gate/rtl/bank/iv_mshr.sv -y gate/rtl/bank -y gate/rtl/common -y gate/rtl/if --blackboxed-module iv_ram_1r1w --blackboxed-module iv_ram_1p --blackboxed-module iv_mshr_wb -G NUM_WAYS=8 -G NUM_MSHRS=4 -G RB_SLOTS=12 --no-implicit-memories --top iv_mshr --unroll-limit 100000
prep -flatten -top iv_mshr
select -assert-count 1 t:iv_mshr_wb n:u_wb %i
select -assert-count 1 t:iv_ram_1r1w n:u_lists.u_replay_ram %i r:WIDTH=488 %i r:DEPTH=16 %i r:USE_MACRO=1'0 %i
select -assert-none t:* t:$* %d t:iv_mshr_wb t:iv_ram_1r1w %u %d
expose -evert t:iv_mshr_wb t:iv_ram_1r1w
select -assert-count 38 i:u_wb.* o:u_wb.* %u
select -assert-count 8 i:u_lists.u_replay_ram.* o:u_lists.u_replay_ram.* %u
select -assert-none t:* t:$* %d
memory_map
opt_clean

# The picks child keeps its registers under their pre-split names.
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

# match and prove
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 5
equiv_induct -seq 5
equiv_status -assert
