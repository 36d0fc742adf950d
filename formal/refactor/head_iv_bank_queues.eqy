# ---------------------------------------------------------------------------
# head_iv_bank_queues.eqy : bank queues against their own response queue
# ---------------------------------------------------------------------------

# The response queue's output register and the FIFO behind it moved into
# iv_fifo_head. Only registers and ports are matched. The FIFO behind the
# head is renamed to the former FIFO's place, and the head register drives
# the same ports on both sides. The new FIFO refuses a push beyond its count
# where the old one did not, which differs only in states that no reset
# reaches, so the response path is one partition proved by induction.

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
cd iv_bank_queues
rename u_rsp_fifo.u_behind.storage[0] u_rsp_fifo.storage[0]
rename u_rsp_fifo.u_behind.storage[1] u_rsp_fifo.storage[1]
rename u_rsp_fifo.u_behind.storage[2] u_rsp_fifo.storage[2]
rename u_rsp_fifo.u_behind.storage[3] u_rsp_fifo.storage[3]
rename u_rsp_fifo.u_behind.storage[4] u_rsp_fifo.storage[4]
rename u_rsp_fifo.u_behind.storage[5] u_rsp_fifo.storage[5]
rename u_rsp_fifo.u_behind.storage[6] u_rsp_fifo.storage[6]
rename u_rsp_fifo.u_behind.storage[7] u_rsp_fifo.storage[7]
rename u_rsp_fifo.u_behind.count u_rsp_fifo.count
rename u_rsp_fifo.u_behind.read_ptr u_rsp_fifo.read_ptr
rename u_rsp_fifo.u_behind.write_ptr u_rsp_fifo.write_ptr
cd ..

[collect *]
group *rsp*

[strategy sat]
use sat
depth 1
timeout 60

[strategy sby]
use sby
depth 3
engine smtbmc bitwuzla
timeout 600
