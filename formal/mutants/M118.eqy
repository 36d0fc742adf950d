# The fault changes only iv_mshr_lists.sv, so the list unit is proved alone
# at small sizes. The replay RAM and the launch arbiter are black boxes in
# both designs, so their ports are cut points.

[gold]
read_slang -F gold/formal/mutants/iv_mshr_lists.f --blackboxed-module iv_ram_1r1w --blackboxed-module iv_rr_arb --top iv_mshr_lists -G NUM_MSHRS=2 -G RB_SLOTS=4
prep -top iv_mshr_lists
memory_map
opt_clean

[gate]
read_slang -F gate/formal/mutants/iv_mshr_lists.f --blackboxed-module iv_ram_1r1w --blackboxed-module iv_rr_arb --top iv_mshr_lists -G NUM_MSHRS=2 -G RB_SLOTS=4
prep -top iv_mshr_lists
memory_map
opt_clean

[collect *]
group *

[strategy sby]
use sby
depth 1
engine smtbmc bitwuzla
timeout 240
