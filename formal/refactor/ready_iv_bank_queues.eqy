# ---------------------------------------------------------------------------
# ready_iv_bank_queues.eqy : bank queues against their own request ready
# ---------------------------------------------------------------------------

# The request ready was one register loaded from the input queue's next
# count and init_next. It became the FIFO's registered ready ANDed with a
# register of init_next, which is left unmatched. Only registers and ports
# are matched.

[gold]
read_slang --allow-toplevel-iface-ports gold/rtl/iv_pkg.sv gold/rtl/hash/iv_hash_pkg.sv gold/rtl/bank/iv_bank_pkg.sv gold/rtl/bank/iv_bank_queues.sv -y gold/rtl/bank -y gold/rtl/common -y gold/rtl/if  --top iv_bank_queues --unroll-limit 100000
prep -flatten -top iv_bank_queues
memory_map
opt_clean
select -set state t:$*dff* %x:+[Q] w:* %i
rename -hide w:* i:* o:* @state %u %u %d

[gate]
read_slang --allow-toplevel-iface-ports gate/rtl/iv_pkg.sv gate/rtl/hash/iv_hash_pkg.sv gate/rtl/bank/iv_bank_pkg.sv gate/rtl/bank/iv_bank_queues.sv -y gate/rtl/bank -y gate/rtl/common -y gate/rtl/if  --top iv_bank_queues --unroll-limit 100000
prep -flatten -top iv_bank_queues
memory_map
opt_clean
select -set state t:$*dff* %x:+[Q] w:* %i
rename -hide w:* i:* o:* @state %u %u %d

[strategy sat]
use sat
depth 1
timeout 60

[strategy sby]
use sby
depth 3
engine smtbmc bitwuzla
timeout 600
