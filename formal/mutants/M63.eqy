# The sweep result changes encoding in the gate, so it is left unmatched and
# the step and the sweep unit fall into one partition. See iv_sweep_pair.sv
# for why the pair stands for the whole path through the bank.

[gold]
read_slang -F gold/formal/mutants/iv_sweep_pair.f --top iv_sweep_pair
prep -top iv_sweep_pair
memory_map
opt_clean

[gate]
read_slang -F gate/formal/mutants/iv_sweep_pair.f --top iv_sweep_pair
prep -top iv_sweep_pair
memory_map
opt_clean

[match *]
gold-nomatch result
gold-nomatch u_step.result
gold-nomatch u_sweep.result

[collect *]
group *

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
timeout 240
