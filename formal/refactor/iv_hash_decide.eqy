[gold]
read_slang --allow-toplevel-iface-ports gold/rtl/iv_pkg.sv gold/rtl/hash/iv_hash_pkg.sv gold/rtl/hash/iv_hash_decide.sv -y gold/rtl/common -y gold/rtl/if -G NUM_BANKS=2 --top iv_hash_decide --unroll-limit 100000
prep -flatten -top iv_hash_decide
memory_map
opt_clean
select -set state t:$*dff* %x:+[Q] w:* %i
rename -hide w:* i:* o:* @state %u %u %d

[gate]
read_slang --allow-toplevel-iface-ports gate/rtl/iv_pkg.sv gate/rtl/hash/iv_hash_pkg.sv gate/rtl/hash/iv_hash_decide.sv -y gate/rtl/common -y gate/rtl/if -G NUM_BANKS=2 --top iv_hash_decide --unroll-limit 100000
prep -flatten -top iv_hash_decide
memory_map
opt_clean
select -set state t:$*dff* %x:+[Q] w:* %i
rename -hide w:* i:* o:* @state %u %u %d

[collect *]
group *

[strategy sby]
use sby
depth 1
engine smtbmc bitwuzla
timeout 600
