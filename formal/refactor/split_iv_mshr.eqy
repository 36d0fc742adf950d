# The table before and after its split into child modules, at the small
# build's parameters. The children are flattened into the parent, and the
# RAM wrappers are black boxes on both sides. Per-register partitions number
# in the thousands, so the whole module is one partition. The registers of the
# picks child are renamed to their names before the split, so they match.

[gold]
read_slang --allow-toplevel-iface-ports gold/rtl/iv_pkg.sv gold/rtl/bank/iv_bank_pkg.sv gold/rtl/bank/iv_mshr.sv -y gold/rtl/bank -y gold/rtl/common -y gold/rtl/if --blackboxed-module iv_ram_1r1w --blackboxed-module iv_ram_1p -G NUM_WAYS=8 -G NUM_MSHRS=4 -G RB_SLOTS=12 --top iv_mshr --unroll-limit 100000
prep -flatten -top iv_mshr
memory_map
opt_clean
select -set state t:$*dff* %x:+[Q] w:* %i
rename -hide w:* i:* o:* @state %u %u %d

[gate]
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
