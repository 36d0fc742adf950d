# ---------------------------------------------------------------------------
# head_iv_mem_prefetch.eqy : prefetcher against its own offer queues
# ---------------------------------------------------------------------------

# Each bank's offer register and the FIFO behind it moved into
# iv_fifo_head, and the FIFO is no longer popped on the registered enable
# alone. The offer is never valid while that enable is low, which the
# induction sees after one step, so the prefetcher is one partition. Only
# registers and ports are matched. Two banks, two entries per queue.

[gold]
read_slang --allow-toplevel-iface-ports gold/rtl/iv_pkg.sv gold/rtl/mem/iv_mem_prefetch.sv -y gold/rtl/mem -y gold/rtl/common -y gold/rtl/if -G NUM_BANKS=2 --top iv_mem_prefetch --unroll-limit 100000
prep -flatten -top iv_mem_prefetch
memory_map
opt_clean
select -set state t:$*dff* %x:+[Q] w:* %i
rename -hide w:* i:* o:* @state %u %u %d

[gate]
read_slang --allow-toplevel-iface-ports gate/rtl/iv_pkg.sv gate/rtl/mem/iv_mem_prefetch.sv -y gate/rtl/mem -y gate/rtl/common -y gate/rtl/if -G NUM_BANKS=2 --top iv_mem_prefetch --unroll-limit 100000
prep -flatten -top iv_mem_prefetch
memory_map
opt_clean
select -set state t:$*dff* %x:+[Q] w:* %i
rename -hide w:* i:* o:* @state %u %u %d
cd iv_mem_prefetch
rename g_queue[0].u_queue.u_behind.storage[0] g_queue[0].u_queue.storage[0]
rename g_queue[0].u_queue.u_behind.count g_queue[0].u_queue.count
rename g_queue[1].u_queue.u_behind.storage[0] g_queue[1].u_queue.storage[0]
rename g_queue[1].u_queue.u_behind.count g_queue[1].u_queue.count
cd ..

[collect *]
group *

[strategy sat]
use sat
depth 1
timeout 60

[strategy sby]
use sby
depth 3
engine smtbmc bitwuzla
timeout 600
