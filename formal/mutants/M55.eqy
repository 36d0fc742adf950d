# The RAM wrappers, the write-back buffer and the wait lists are black boxes
# in both designs, so their ports are cut points: equal inputs every cycle
# give equal state and equal outputs. The cut is sound because the fault
# changes only iv_mshr.sv. Without it the wait lists' write muxes and the
# write-back buffer fall into the partitions, and one of them ran past its
# time limit on a loaded machine.
# Only port and register nets keep their names, which keeps the number of
# partitions small.

[gold]
read_slang --allow-toplevel-iface-ports -F gold/formal/mutants/iv_mshr.f --blackboxed-module iv_ram_1r1w --blackboxed-module iv_mshr_wb --blackboxed-module iv_mshr_lists --top iv_mshr -G NUM_WAYS=8 -G NUM_MSHRS=4 -G RB_SLOTS=12
prep -top iv_mshr
memory_map
opt_clean
select -set state t:$*dff* %x:+[Q] w:* %i
rename -hide w:* i:* o:* @state %u %u %d

[gate]
read_slang --allow-toplevel-iface-ports -F gate/formal/mutants/iv_mshr.f --blackboxed-module iv_ram_1r1w --blackboxed-module iv_mshr_wb --blackboxed-module iv_mshr_lists --top iv_mshr -G NUM_WAYS=8 -G NUM_MSHRS=4 -G RB_SLOTS=12
prep -top iv_mshr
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
timeout 240
