# The decide stage before and after its split into child modules, at the
# small build's parameters, with the children flattened into the parent.
# Per-register partitions number in the thousands, so the whole module is
# one partition.

[gold]
read_slang --allow-toplevel-iface-ports gold/rtl/iv_pkg.sv gold/rtl/bank/iv_bank_pkg.sv gold/rtl/pin/iv_pin_pkg.sv gold/rtl/ras/iv_sweep_pkg.sv gold/rtl/bank/iv_bank_decide.sv -y gold/rtl/bank -y gold/rtl/common -y gold/rtl/if -y gold/rtl/dir -y gold/rtl/ras -y gold/rtl/pin --blackboxed-module iv_ram_1r1w --blackboxed-module iv_ram_1p -G BANK_INDEX=0 -G NUM_PORTS=4 -G NUM_BANKS=2 -G NUM_WAYS=8 -G NUM_MSHRS=4 -G NUM_SETS=16 -G TAG_W=29 -G PLRU_W=7 --top iv_bank_decide --unroll-limit 100000
prep -flatten -top iv_bank_decide
memory_map
opt_clean
select -set state t:$*dff* %x:+[Q] w:* %i
rename -hide w:* i:* o:* @state %u %u %d

[gate]
read_slang --allow-toplevel-iface-ports gate/rtl/iv_pkg.sv gate/rtl/bank/iv_bank_pkg.sv gate/rtl/pin/iv_pin_pkg.sv gate/rtl/ras/iv_sweep_pkg.sv gate/rtl/bank/iv_bank_decide.sv -y gate/rtl/bank -y gate/rtl/common -y gate/rtl/if -y gate/rtl/dir -y gate/rtl/ras -y gate/rtl/pin --blackboxed-module iv_ram_1r1w --blackboxed-module iv_ram_1p -G BANK_INDEX=0 -G NUM_PORTS=4 -G NUM_BANKS=2 -G NUM_WAYS=8 -G NUM_MSHRS=4 -G NUM_SETS=16 -G TAG_W=29 -G PLRU_W=7 --top iv_bank_decide --unroll-limit 100000
prep -flatten -top iv_bank_decide
memory_map
opt_clean
select -set state t:$*dff* %x:+[Q] w:* %i
rename -hide w:* i:* o:* @state %u %u %d

[collect *]
group *

[strategy sat]
use sat
depth 1
timeout 600

[strategy sby]
use sby
depth 1
engine smtbmc bitwuzla
timeout 600
