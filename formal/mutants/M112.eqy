# The read table has no RAM, so both designs are read whole. Only port and
# register nets keep their names, which keeps the number of partitions small.

[gold]
read_slang -F gold/formal/mutants/iv_mem_rd_table.f --top iv_mem_rd_table
prep -top iv_mem_rd_table
memory_map
opt_clean
select -set state t:$*dff* %x:+[Q] w:* %i
rename -hide w:* i:* o:* @state %u %u %d

[gate]
read_slang -F gate/formal/mutants/iv_mem_rd_table.f --top iv_mem_rd_table
prep -top iv_mem_rd_table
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
