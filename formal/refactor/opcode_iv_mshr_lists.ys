# ---------------------------------------------------------------------------
# opcode_iv_mshr_lists.ys : replay lists against their listed hash opcodes
# ---------------------------------------------------------------------------

# The replay RAM is a black box on both sides and is turned into ports, so
# its inputs are proved equal and its outputs are shared. The cut is sound
# only while the RAM wrapper is the same in both revisions.
!cmp gold/rtl/common/iv_ram_1r1w.sv gate/rtl/common/iv_ram_1r1w.sv

# gold
read_slang --allow-toplevel-iface-ports gold/rtl/iv_pkg.sv gold/rtl/bank/iv_bank_pkg.sv gold/rtl/bank/iv_mshr_lists.sv -y gold/rtl/common -y gold/rtl/if --blackboxed-module iv_ram_1r1w -G NUM_MSHRS=4 -G RB_SLOTS=12 --top iv_mshr_lists --unroll-limit 100000
prep -flatten -top iv_mshr_lists
select -assert-count 1 t:iv_ram_1r1w
expose -evert t:iv_ram_1r1w
select -assert-none t:* t:$* %d
memory_map
opt_clean
rename -top gold
design -stash gold

# gate
read_slang --allow-toplevel-iface-ports gate/rtl/iv_pkg.sv gate/rtl/bank/iv_bank_pkg.sv gate/rtl/bank/iv_mshr_lists.sv -y gate/rtl/common -y gate/rtl/if --blackboxed-module iv_ram_1r1w -G NUM_MSHRS=4 -G RB_SLOTS=12 --top iv_mshr_lists --unroll-limit 100000
prep -flatten -top iv_mshr_lists
select -assert-count 1 t:iv_ram_1r1w
expose -evert t:iv_ram_1r1w
select -assert-none t:* t:$* %d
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
