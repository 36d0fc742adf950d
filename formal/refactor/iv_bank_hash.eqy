# The hash engine talks through an interface port, which a black box cannot
# take, so it is read whole on both sides. One partition of the whole module
# did not finish its induction step in 600 s, so each register gets its own
# partition. SAT takes most of them. The encoder's parity trees in front of
# code_q, and a few of the hash engine's partitions, time out there and are
# proved by the SMT solver.

[gold]
read_slang --allow-toplevel-iface-ports gold/rtl/iv_pkg.sv gold/rtl/hash/iv_hash_pkg.sv gold/rtl/bank/iv_bank_pkg.sv gold/rtl/bank/iv_bank_hash.sv -y gold/rtl/common -y gold/rtl/hash -y gold/rtl/if -G NUM_BANKS=2 -G NUM_SETS=16 --top iv_bank_hash --unroll-limit 100000
prep -flatten -top iv_bank_hash
memory_map
opt_clean
select -set state t:$*dff* %x:+[Q] w:* %i
rename -hide w:* i:* o:* @state %u %u %d

[gate]
read_slang --allow-toplevel-iface-ports gate/rtl/iv_pkg.sv gate/rtl/hash/iv_hash_pkg.sv gate/rtl/bank/iv_bank_pkg.sv gate/rtl/bank/iv_bank_hash.sv -y gate/rtl/common -y gate/rtl/hash -y gate/rtl/if -G NUM_BANKS=2 -G NUM_SETS=16 --top iv_bank_hash --unroll-limit 100000
prep -flatten -top iv_bank_hash
memory_map
opt_clean
select -set state t:$*dff* %x:+[Q] w:* %i
rename -hide w:* i:* o:* @state %u %u %d

[strategy sat]
use sat
depth 1
timeout 60

[strategy sby]
use sby
depth 1
engine smtbmc bitwuzla
timeout 600
