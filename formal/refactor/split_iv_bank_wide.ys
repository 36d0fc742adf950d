# ---------------------------------------------------------------------------
# split_iv_bank_wide.ys : bank against its pre-split revision, wide build
# ---------------------------------------------------------------------------

# The bank's own logic and the two children that took over its merges are
# flattened and proved. Every other unit below the bank is cut out at its
# ports: it is a black box on both sides, turned into ports of the bank, so
# its inputs must be proved equal and its outputs are shared by both sides.
# The cut holds only while each cut unit is elaborated the same way in both
# revisions, so the proof stops unless every file other than the bank, its
# file list and the two new children is the same, and unless the bank's
# local parameters and the parameters of every cut instance are the same.
!diff -r -x iv_bank.sv -x bank.f -x iv_bank_late.sv -x iv_bank_merge.sv gold/rtl gate/rtl
!test -f gate/rtl/bank/iv_bank_late.sv -a -f gate/rtl/bank/iv_bank_merge.sv -a ! -e gold/rtl/bank/iv_bank_late.sv -a ! -e gold/rtl/bank/iv_bank_merge.sv
!awk '/^  localparam / {print} /^  iv_[a-z_0-9]+ .\($/ {block = 1} block {print} /^  \) u_[a-z_0-9]+ \($/ {block = 0} /^  iv_[a-z_0-9]+ u_[a-z_0-9]+ \($/ {print}' gold/rtl/bank/iv_bank.sv > gold_params.txt
!awk '/^  localparam / {print} /^  iv_[a-z_0-9]+ .\($/ {block = 1} block {print} /^  \) u_[a-z_0-9]+ \($/ {block = 0} /^  iv_[a-z_0-9]+ u_[a-z_0-9]+ \($/ {print}' gate/rtl/bank/iv_bank.sv | grep -v -e '^  iv_bank_late u_late ($' -e '^  iv_bank_merge u_merge ($' > gate_params.txt
!test $(grep -c ' u_[a-z]* ($' gold_params.txt) -eq 18
!diff gold_params.txt gate_params.txt

# The hierarchy is kept through elaboration, so the cut units can be turned
# into black boxes after it. RAM wrappers and the beat encoder sit only
# inside cut units and are black boxes from the start, because the beat
# encoder reads a parameter of its child, which a kept hierarchy refuses.

# gold
read_slang --allow-toplevel-iface-ports gold/rtl/iv_pkg.sv gold/rtl/bank/iv_bank_pkg.sv gold/rtl/pin/iv_pin_pkg.sv gold/rtl/ras/iv_sweep_pkg.sv gold/rtl/hash/iv_hash_pkg.sv iv_bank_ports.sv -y gold/rtl/bank -y gold/rtl/common -y gold/rtl/if -y gold/rtl/dir -y gold/rtl/ras -y gold/rtl/pin -y gold/rtl/hash --blackboxed-module iv_ram_1r1w --blackboxed-module iv_ram_1p --blackboxed-module iv_secded_beat_enc -G BANK_INDEX=0 -G NUM_PORTS=16 -G NUM_BANKS=8 -G NUM_WAYS=16 -G NUM_MSHRS=16 -G NUM_SETS=16 --no-implicit-memories --best-effort-hierarchy --top iv_bank_ports --unroll-limit 100000
hierarchy -top iv_bank_ports
blackbox iv_dir$* iv_bank_queues$* iv_bank_issue$* iv_bank_arrays$* iv_bank_lookup$* iv_pin$* iv_bank_decide$* iv_bank_data$* iv_bank_atomic$* iv_bank_io$* iv_bank_hash$* iv_ras_scrub$* iv_ras_inject$* iv_mshr$* iv_ras_sweep$* iv_hash_alloc$* iv_bank_order$* iv_bank_err$*
hierarchy -top iv_bank_ports
proc
flatten
opt_clean
select -assert-count 18 t:* t:$* %d
tee -q -o gold_cut.il dump t:* t:$* %d
expose -evert t:* t:$* %d
select -assert-none t:* t:$* %d
memory_map
opt_clean
rename -top gold
design -stash gold

# gate
read_slang --allow-toplevel-iface-ports gate/rtl/iv_pkg.sv gate/rtl/bank/iv_bank_pkg.sv gate/rtl/pin/iv_pin_pkg.sv gate/rtl/ras/iv_sweep_pkg.sv gate/rtl/hash/iv_hash_pkg.sv iv_bank_ports.sv -y gate/rtl/bank -y gate/rtl/common -y gate/rtl/if -y gate/rtl/dir -y gate/rtl/ras -y gate/rtl/pin -y gate/rtl/hash --blackboxed-module iv_ram_1r1w --blackboxed-module iv_ram_1p --blackboxed-module iv_secded_beat_enc -G BANK_INDEX=0 -G NUM_PORTS=16 -G NUM_BANKS=8 -G NUM_WAYS=16 -G NUM_MSHRS=16 -G NUM_SETS=16 --no-implicit-memories --best-effort-hierarchy --top iv_bank_ports --unroll-limit 100000
hierarchy -top iv_bank_ports
blackbox iv_dir$* iv_bank_queues$* iv_bank_issue$* iv_bank_arrays$* iv_bank_lookup$* iv_pin$* iv_bank_decide$* iv_bank_data$* iv_bank_atomic$* iv_bank_io$* iv_bank_hash$* iv_ras_scrub$* iv_ras_inject$* iv_mshr$* iv_ras_sweep$* iv_hash_alloc$* iv_bank_order$* iv_bank_err$*
hierarchy -top iv_bank_ports
proc
flatten
opt_clean
select -assert-count 18 t:* t:$* %d
tee -q -o gate_cut.il dump t:* t:$* %d
expose -evert t:* t:$* %d
select -assert-none t:* t:$* %d
memory_map
opt_clean
rename -top gate
design -stash gate

# the same units cut out under the same names
!grep -E '^ *cell ' gold_cut.il | sort > gold_cut.txt
!grep -E '^ *cell ' gate_cut.il | sort > gate_cut.txt
!test $(grep -c '' gold_cut.txt) -eq 18
!diff gold_cut.txt gate_cut.txt

# match and prove
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 5
equiv_induct -seq 5
equiv_status -assert
