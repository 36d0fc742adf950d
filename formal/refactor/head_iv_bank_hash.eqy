# ---------------------------------------------------------------------------
# head_iv_bank_hash.eqy : hash unit against its own recirculation queue
# ---------------------------------------------------------------------------

# The recirculation queue's head register and the FIFO behind it moved into
# iv_fifo_head. The FIFO behind the head is renamed to the former FIFO's
# place, so both sides keep the same words and pointers, and the head
# register carries the names rc_valid and rc_flit on both sides. Inside the
# queue only registers and ports are matched, because its nets kept their
# names but not their meaning. Every other net keeps its name and is matched,
# which cuts the unchanged hash engine and encoder into small partitions.
# The bits of each net are joined into one partition, which keeps their
# number near two hundred.
#
# The new queue refuses a push beyond its count where the old one did not,
# which differs only in states that no reset reaches. The queue is therefore
# one partition, proved by induction over three cycles.

[gold]
read_slang --allow-toplevel-iface-ports gold/rtl/iv_pkg.sv gold/rtl/hash/iv_hash_pkg.sv gold/rtl/bank/iv_bank_pkg.sv gold/rtl/bank/iv_bank_hash.sv -y gold/rtl/common -y gold/rtl/hash -y gold/rtl/if -G NUM_BANKS=2 -G NUM_SETS=16 --top iv_bank_hash --unroll-limit 100000
prep -flatten -top iv_bank_hash
memory_map
opt_clean
select -set state t:$*dff* %x:+[Q] w:* %i
rename -hide w:u_recirc.* w:rc_* %u i:* o:* @state %u %u %d

[gate]
read_slang --allow-toplevel-iface-ports gate/rtl/iv_pkg.sv gate/rtl/hash/iv_hash_pkg.sv gate/rtl/bank/iv_bank_pkg.sv gate/rtl/bank/iv_bank_hash.sv -y gate/rtl/common -y gate/rtl/hash -y gate/rtl/if -G NUM_BANKS=2 -G NUM_SETS=16 --top iv_bank_hash --unroll-limit 100000
prep -flatten -top iv_bank_hash
memory_map
opt_clean
select -set state t:$*dff* %x:+[Q] w:* %i
rename -hide w:u_recirc.* w:rc_* %u i:* o:* @state %u %u %d
cd iv_bank_hash
rename u_recirc.u_behind.storage[0] u_recirc.storage[0]
rename u_recirc.u_behind.storage[1] u_recirc.storage[1]
rename u_recirc.u_behind.storage[2] u_recirc.storage[2]
rename u_recirc.u_behind.storage[3] u_recirc.storage[3]
rename u_recirc.u_behind.storage[4] u_recirc.storage[4]
rename u_recirc.u_behind.count u_recirc.count
rename u_recirc.u_behind.read_ptr u_recirc.read_ptr
rename u_recirc.u_behind.write_ptr u_recirc.write_ptr
cd ..

[collect *]
group u_recirc.*,rc_valid,rc_flit
join *

[strategy sat]
use sat
depth 1
timeout 60

[strategy sby]
use sby
depth 3
engine smtbmc bitwuzla
timeout 600
