[gold]
read_slang --allow-toplevel-iface-ports gold/rtl/iv_pkg.sv gold/rtl/bank/iv_bank_pkg.sv gold/rtl/bank/iv_bank_issue.sv -y gold/rtl/common -y gold/rtl/if -G NUM_PORTS=4 -G NUM_BANKS=2 -G NUM_SETS=16 --top iv_bank_issue --unroll-limit 100000
prep -flatten -top iv_bank_issue
memory_map
opt_clean
select -set state t:$*dff* %x:+[Q] w:* %i
rename -hide w:* i:* o:* @state %u %u %d

[gate]
read_slang --allow-toplevel-iface-ports gate/rtl/iv_pkg.sv gate/rtl/bank/iv_bank_pkg.sv gate/rtl/bank/iv_bank_issue.sv -y gate/rtl/common -y gate/rtl/if -G NUM_PORTS=4 -G NUM_BANKS=2 -G NUM_SETS=16 --top iv_bank_issue --unroll-limit 100000
prep -flatten -top iv_bank_issue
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
