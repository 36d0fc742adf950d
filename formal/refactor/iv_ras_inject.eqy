[gold]
read_slang --allow-toplevel-iface-ports gold/rtl/iv_pkg.sv gold/rtl/bank/iv_bank_pkg.sv gold/rtl/ras/iv_ras_inject.sv -y gold/rtl/common -y gold/rtl/if -G NUM_WAYS=8 -G TAG_W=29 --top iv_ras_inject --unroll-limit 100000
prep -flatten -top iv_ras_inject
memory_map
opt_clean
select -set state t:$*dff* %x:+[Q] w:* %i
rename -hide w:* i:* o:* @state %u %u %d

[gate]
read_slang --allow-toplevel-iface-ports gate/rtl/iv_pkg.sv gate/rtl/bank/iv_bank_pkg.sv gate/rtl/ras/iv_ras_inject.sv -y gate/rtl/common -y gate/rtl/if -G NUM_WAYS=8 -G TAG_W=29 --top iv_ras_inject --unroll-limit 100000
prep -flatten -top iv_ras_inject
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
