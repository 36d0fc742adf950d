# ---------------------------------------------------------------------------
# init_iv_bank_queues.eqy : input queue held in reset through the sweep
# ---------------------------------------------------------------------------

# The input queue is now held in reset until the init sweep has finished,
# where before its ready was ANDed with a register of init_next. Both sides
# refuse requests until the sweep ends, but during the sweep the old FIFO's
# ready register is high and the new one is low, so that register is left
# unmatched. A free init_next could also fall again without a reset and
# empty the new queue, which the bank's sweep never does. The harness
# therefore drives init_next from the bank's own arrays and starts the proof
# in reset, and the queues and the sweep form one partition. Its induction
# runs over four cycles. Within them the old side's register of init_next
# comes to equal init_done, and any cycle of the sweep empties the new
# queue, which rules out the states that no reset reaches.

[gold]
read_slang --allow-toplevel-iface-ports gold/rtl/iv_pkg.sv gold/rtl/hash/iv_hash_pkg.sv gold/rtl/bank/iv_bank_pkg.sv gold/rtl/if/iv_bank_xbar_if.sv iv_bank_queues_init.sv -y gold/rtl/bank -y gold/rtl/common -y gold/rtl/if --top iv_bank_queues_init --unroll-limit 100000
prep -flatten -top iv_bank_queues_init
memory_map
opt_clean
select -set state t:$*dff* %x:+[Q] w:* %i
rename -hide w:* i:* o:* @state %u %u %d

[gate]
read_slang --allow-toplevel-iface-ports gate/rtl/iv_pkg.sv gate/rtl/hash/iv_hash_pkg.sv gate/rtl/bank/iv_bank_pkg.sv gate/rtl/if/iv_bank_xbar_if.sv iv_bank_queues_init.sv -y gate/rtl/bank -y gate/rtl/common -y gate/rtl/if --top iv_bank_queues_init --unroll-limit 100000
prep -flatten -top iv_bank_queues_init
memory_map
opt_clean
select -set state t:$*dff* %x:+[Q] w:* %i
rename -hide w:* i:* o:* @state %u %u %d

[match *]
gold-nomatch u_queues.u_in_fifo.g_ready_reg.ready_q
gate-nomatch u_queues.u_in_fifo.g_ready_reg.ready_q

[collect *]
group *

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
timeout 600
