=============================
Ivrea-L2 Microarchitecture
=============================

1 Design
========

Ivrea-L2 is built as a set of banks behind two crossbars. Each bank owns the lines whose low
line-address bits equal its number and holds everything that acts on them: the lookup
pipeline, the transaction table with its line locks, the directory, the hash engine, the pin
table and the RAS logic. Engine ports and the host port reach the banks through the request
crossbar, banks answer through the response crossbar, and snoops travel on a separate path so
they never wait behind requests. Two AXI4 masters fetch and write back lines, the host slave
enters as one more requester, and the register unit distributes the configuration.

The whole block runs on ``clk``. ``rst_n`` is synchronized once by a two-flop wrapper with
asynchronous assertion and then fanned out through one register per unit group. Every bank
sweeps its tag and state arrays invalid after reset, and the registered AND of the banks'
``init_done`` (``block_ready``) gates credit return at the engine ports and acceptance at the
host port.

2 Units
=======

The units are listed below. Per-bank units are instantiated inside ``iv_bank``.

.. list-table::
   :header-rows: 1
   :widths: 16 14 70

   * - Unit
     - Count
     - Function
   * - ``iv_port``
     - one per engine
     - credits, request IDs, opcode checks, descriptor lookup, two-stage CRC-32, bucket
       address, bank select, response and snoop delivery
   * - ``iv_xbar``
     - one
     - request crossbar in exact acceptance order per bank, response crossbar, snoop path
   * - ``iv_bank``
     - one per bank
     - issue arbitration, lookup pipeline, tag, state, data and fill-buffer arrays,
       pseudo-LRU, victim choice, replay buffer
   * - ``iv_mshr``
     - one per bank
     - transaction table, line locks and wait lists, write-back buffer, memory hazards
   * - ``iv_dir``
     - one per bank
     - coherence decisions, snoop issue and collection, back-invalidation, write-back race
   * - ``iv_mem``
     - one
     - two AXI4 masters, interleave, read and write scheduling, fill routing, stream
       prefetcher
   * - ``iv_hash``
     - one per bank
     - bucket parse and compare, chain walk, updates, and the bump pointers in
       ``iv_hash_alloc``. Atomics run in ``iv_bank_atomic`` beside it
   * - ``iv_pin``
     - one per bank
     - pin table, reference counts, two-unpinned-way rule, quotas
   * - ``iv_ras_scrub``, ``iv_ras_inject``, ``iv_ras_sweep``
     - one each per bank
     - scrub queue, error injection, clean and invalidate sweeps
   * - ``iv_io``
     - one
     - host AXI4 slave, burst splitting, per-ID write ordering
   * - ``iv_csr``
     - one
     - APB registers, error log, interrupt

Shared modules (FIFOs, arbiters, age matrix, RAM wrappers, SECDED encoder and decoder, CRC-32,
pseudo-LRU and the reset synchronizer) sit in ``rtl/common``. The RAM wrappers map arrays over
4,096 bits onto the PDK's SRAM and register-file macros and keep smaller arrays in flops. The
wrappers carry their own behavioural models for simulation.

The units are built from the sub-modules listed below.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Unit
     - Sub-modules
   * - ``iv_port``
     - ``iv_port_accept`` (acceptance, credits, request IDs, local ERROR answers),
       ``iv_port_addr`` (CRC-32, bucket address, bank select), ``iv_port_req_buf`` (request
       beats, per-bank oldest offer), ``iv_port_rsp`` (response merge, hash answer order,
       output register), ``iv_port_turn`` (hash order, with ``iv_age_matrix``),
       ``iv_port_snoop`` (snoop and snoop-answer buffers)
   * - ``iv_xbar``
     - ``iv_xbar_req`` (acceptance-ordered select per bank), ``iv_xbar_snp`` (snoop
       multicast), ``iv_xbar_merge`` (response and snoop-answer merges)
   * - ``iv_bank``
     - ``iv_bank_queues`` (input and response queues), ``iv_bank_issue`` (B0),
       ``iv_bank_arrays`` (tag and state arrays, initialization sweep), ``iv_bank_lookup``
       (B1, B2), ``iv_bank_decide`` (B3, with ``iv_bank_decide_cmd``,
       ``iv_bank_decide_err``, ``iv_bank_decide_outcome``, ``iv_bank_decide_rsp``,
       ``iv_bank_victim``, ``iv_bank_write``, ``iv_bank_pin``, ``iv_bank_pin_turn``,
       ``iv_dir_decide``, ``iv_dir_apply`` and ``iv_ras_sweep_step``), ``iv_bank_data`` (B4 to
       B6, fill buffer), ``iv_bank_hash`` (bucket passes, recirculation buffer and ``iv_hash``),
       ``iv_bank_atomic``, ``iv_bank_io`` (host write strobes and merge), ``iv_bank_late``
       (late rewrites), ``iv_bank_merge`` (response, commit and snoop data merge),
       ``iv_bank_order`` (allocation order), ``iv_bank_owners`` (exclusive ways per set group),
       ``iv_bank_err`` (error event merge)
   * - ``iv_mshr``
     - ``iv_mshr_lookup`` (lookups for decide), ``iv_mshr_lists`` (replay buffer and wait
       lists), ``iv_mshr_offer`` (drain, snoop data and sweep offers), ``iv_mshr_pick`` (snoop
       job, memory read and promotion picks), ``iv_mshr_wb`` (write-back buffer)
   * - ``iv_hash``
     - ``iv_hash_decide`` (H1), ``iv_hash_update`` (H2), and ``iv_hash_alloc`` beside it
   * - ``iv_pin``
     - ``iv_pin_free`` (free bitmap and held entry)
   * - ``iv_mem``
     - ``iv_mem_rd_table`` (read queue per bank), ``iv_mem_ar``, ``iv_mem_wr``,
       ``iv_mem_rdata`` (read data into the fill buffers), ``iv_mem_bresp``, ``iv_mem_err``,
       ``iv_mem_prefetch``
   * - ``iv_io``
     - ``iv_io_rd`` (read bursts), ``iv_io_wr`` (write bursts, line merge, write responses),
       ``iv_io_req`` (line operation buffer, request IDs), ``iv_io_burst`` (burst decode)
   * - ``iv_csr``
     - ``iv_csr_maint`` (sweep control and status), ``iv_csr_err`` (error counters, log and
       interrupt status)

3 Engine Port and Crossbars
===========================

A port decodes each request in three cycles. The first holds the opcode and ID checks, the
descriptor read and a plain register of the key bytes, so the data pins see no logic. The
second runs both CRC stages and the bucket mask, each output bit as one XOR tree. The third
holds the bucket-address add and bank select. Every port
has the same fixed latency from acceptance to its request buffer. The buffer offers, to every
bank, its oldest entry for that bank, so a request waiting for a busy bank never blocks one for
another bank.

The request crossbar keeps the global acceptance order. When a message's last beat enters a
requester's buffer the requester pulses ``req_enq`` with the target bank, so a WriteBack whose
second beat is late never holds up a bank for other ports. The crossbar records, per bank and
per cycle, which requesters enqueued, and serves each bank's oldest cycle first and within it
the lowest requester index first. Each bank therefore receives its requests in exactly the
order they were accepted. A two-beat message is offered only when both beats are buffered and
crosses as two consecutive transfers.

Responses are single beats on the crossbar, and the beats of one response stay contiguous to
one requester. When the engine accepts the last beat of a response other than a hash answer,
the port sends a one-cycle delivery notice back to the bank that sent it. Snoops are multicast
from a bank with a target mask. The crossbar takes each snoop into a hold register of its bank
and keeps it there until every target port has taken it. Snoop answers return per port, and an
M answer's two beats stay contiguous.

A port returns its hash answers in issue order. It queues the request ID of every hash
operation that it sends to a bank, one entry per ID, and keeps one holding slot per ID for the
fields of a one-beat hash answer (opcode, result, pin status, poison and the 96 bits of payload
and version). A hash answer whose ID is at the head of the queue goes straight to the output
register, with no added cycle. Any other hash answer is taken from the crossbar in the cycle it
arrives and waits in its slot until its ID reaches the head, and the held answers then leave one
per cycle. Line, atomic and pin answers pass the held ones. The queue, the slots and the release
are checked by ``iv_port_rsp_chk``.

The effects of a port's hash operations are ordered by ``iv_port_turn``. A hash operation
that waits for nothing outside acceptance order takes effect as if at its acceptance. It can
take effect later only when it recalls an L1 owner, waits behind a request that does, waits
on its chain behind another port's operation that is not yet clear, waits for the pin turn or
the hold list behind an operation that may be late, or walks past its head. The port
therefore holds a younger operation only behind an older one that may still take effect late.

Every open hash operation of the port (from issue until it is settled) has a place in an age
matrix and two risky flags, and the port sends a clear bit per request ID, from a register, to
every bank. An operation is clear when no open operation older than it is risky or not yet
sampled, unless that one is guarded. The oldest open operation is always clear, and a cleared
operation stays clear until it settles. The flags and events are listed below.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Item
     - Rule
   * - Settled
     - by a bank's notice (port, ID): at decide when a Probe without the pin flag reads the last
       bucket its chain limit allows with nothing to wait for, or when an update or flagged
       Probe of a table with chain limit one takes its HASH entry; and as the bank pushes the
       operation's hash answer, which it does only once the effect is fixed. The answer reaching
       the port also settles it. A notice or answer settles an operation only while it is
       clear, so it is kept open until then
   * - Guarded
     - a Probe that a bank let read before its port cleared it (section 5.6), from the notice
       that it has read its last bucket until it settles. It takes effect at its own clear, so
       it holds no younger operation back
   * - Set group
     - the low five set bits of the head line, or of a read's line. A bank with fewer sets
       repeats its flags over the groups
   * - Risky by its group
     - three cycles after the request buffer write, when the operation's set group is not
       quiet or its bank has an open read of the port itself. Until the sample the operation
       counts as risky
   * - Risky by its turn
     - at the same sample, for a pin-flag operation or an Insert or UpsertAdd, when its bank's
       pin or update flag is raised
   * - Safe again
     - for each of the two, once its flags are seen quiet after the sample
   * - Risky by its chain
     - from the request buffer write until it settles or is guarded, when its table's chain
       limit is above one
   * - Open read
     - a ReadShared, ReadUnique or Upgrade, from the request buffer write until its bank's
       notice that it was granted, or its answer
   * - Busy group (per port)
     - a set group with an open read, with an operation that is not clear, or with a pin-flag
       operation, Insert or UpsertAdd that is not yet sampled or is risky by its group or turn,
       marked from the request buffer write
   * - Pin and update banks (per port)
     - a bank with a pin-flag operation, or an Insert or UpsertAdd, that is not clear, not yet
       sampled, risky by its group or risky by its chain
   * - ``group_quiet``
     - per bank and set group, no exclusive way and no other port's busy group
   * - ``pin_quiet``, ``update_quiet``
     - per bank, no other port's pin (update) bank, and for pin operations no exclusive way and
       no open read anywhere in the bank

Each bank counts the ways whose state has the exclusive flag per set group, from the row that
every state write replaces (``iv_bank_owners``). A request accepted before an operation is
visible in the flags by the sample, because the port's request buffer write, the port's flag
register and the crossbar register take three cycles. A grant of E raises the group's owner
flag a cycle before the read's notice takes the read out of it. A group seen quiet after the
sample has granted every older read of it without leaving an owner, and every other port's
operation that the sampled one can wait behind on its chain is clear. A port's own busy
groups are left out of its flags, because an operation that waits behind an older one of its
own port waits for the same cause. A pin or update bank mark leaves out a risk by turn, which
another mark already stands for, or two operations accepted together would hold each other
risky until they settle. Each mark runs without a gap from the write to the end of the risk it
stands for, so an operation that saw it stays risky as long as the cause lasts. A chain never leaves its bank, but a walk learns its later
buckets only as it reads them, and a request accepted after the operation may write such a
bucket first (section 7.2 of the interface specification), so an operation on a deeper chain
holds its port's younger operations until its last bucket is read. The clear mask is one
AND-OR term per request ID over the age matrix's row of older operations, so it fits one cycle.

At decide, a hash operation that has not yet taken a HASH entry and is not clear parks on the
bank's order list before it takes any lock, entry, fill or recall. The bank reads the clear bit
at B2, a cycle before decide. A clear bit stays set until its operation settles, and an
operation settles only after decide, so a bit read a cycle early is never stale. A flit whose
operation is cleared in that very cycle counts as not clear on that pass. The list is a set: every
waiter records its port and ID and is launched once its clear bit is set, whatever the other
waiters wait for. An operation stays clear until it is settled, so a waiter never parks there
twice, and its later bucket passes are not checked. Every wait is for an older operation of
the same port, and nothing that holds an entry or a lock waits on the order list, so the list
adds no deadlock. A request that meets an order waiter on its line waits on the order list
too and is launched once that waiter has been launched, and a walk does not wait for order
waiters parked on its later buckets. A two-beat message waits on the resource list instead,
which every departure from the order list wakes. An insert or upsert that is not clear is held uncounted
on the hold list instead (section 5.3), which also replays its head when the port clears it.
Counted, it would hold back the allocation of younger walks that keep their entries, while the
older operation it waits for might need one of them. A Probe without the pin flag that is not
clear reads a resident bucket anyway and guards its line (section 5.6), so resident probe
traffic parks only where a line is held by another request or the guards run out.

A guarded Probe's answer can reach the port before the Probe is clear. The port keeps it until
the Probe is clear, so the engine cannot use the ID again while a bank still guards the line.
The answer of a Probe that read behind an older guard carries a held flag. The port then keeps
it until the bank's notice settles the Probe, which the bank sends once the older guards have
ended.

A held answer holds no crossbar, queue or credit resource, and hash answers are left out of the
snoop-after-response count (section 6), so a held answer never delays the snoop that an older
hash operation's walk may need.

A bank is placed as its own region, with long wires to the crossbars, the memory unit and the
register unit. No path therefore carries logic on both sides of a bank port: each port has a
register on one side and only wire between that register and the port. The bank's request
ready and snoop-answer ready are registers loaded from the next count of the queue behind
them (the registered-ready option of ``iv_fifo``). Its response queue is an ``iv_fifo_head``,
whose head register at the port is loaded directly by a push into an empty queue, so a hit
loses no cycle. The hash recirculation buffer and the prefetcher's offer queues are built the
same way. The memory unit registers read requests and promotions in one stage and takes
write-back beats into a two-entry queue with a registered ready, which adds one cycle to each
read and write-back. The prefetcher's offer, the
injection arm, the sweep's done flag and the bump pointer writes leave their units from
registers, and the register unit registers the banks' bump pointers at the end of a read's
setup cycle. ``make synth-ports`` checks the rule on the layout build.

4 Bank Pipeline
===============

4.1 Arrays
----------

Each bank performs one tag lookup and one 32-byte data access per cycle. Its arrays are listed
below in the default build.

.. list-table::
   :header-rows: 1
   :widths: 16 26 18 40

   * - Array
     - Organization
     - Port type
     - Contents
   * - Tag
     - 256 x (16 x 25 bits)
     - one-port SRAM
     - tag, valid and parity per way
   * - State
     - 256 x (16 x 34 + 15 bits)
     - 1R1W register file
     - dirty, unique, sharers, pinned, pin index and SECDED per way, and the set's tree
       pseudo-LRU bits
   * - Fill buffer
     - ``NUM_MSHRS`` lines
     - 1R1W register file
     - read data for each transaction entry
   * - Data
     - 8192 x 288 bits
     - one-port SRAM
     - one 32-byte beat and its SECDED check bytes, addressed by set, way and beat

The pseudo-LRU bits of a set share the state row, so they use spare macro columns and the
state bypass, at the cost of a state write on every read hit. Tags are written only on fill and
invalidate, and each write takes a lookup slot. The tag array's port is registered, so its
reads and writes reach the macros a cycle after they are chosen and the tag row is used at B2
as it leaves the array. The state is read at B1. Its new row is decided at B3, merged with its
check bits at B4 and written from there. A younger lookup of the same set takes the newest
state write still in flight through a bypass, so pinned bits, sharers and dirty bits are never
read stale. The register file returns the old entry when it is read in the cycle it is written,
so the B2 bypass takes the rows of the operations in B4, B5 and B6, and an operation at B3
takes the row of the one in B4.

4.2 Issue and Stages
--------------------

The issue stage selects one operation per cycle. Its fixed priority, highest first, is: the
second flit of a two-beat message, fill and snoop-data drains, transaction replays and
completions, hash recirculations, tag repairs, scrub and sweep steps, new requests, prefetches.
The second flit of a two-beat message always issues in the cycle after the first, so its data
reaches the array in the slot that the first reserved. A parked request whose wait condition
clears replays in that same cycle, ahead of new requests and oldest first, because per-line
order relies on a woken replay never being passed by a new request to its line. The drain offer
of the transaction table is registered, so an entry is offered a cycle after it becomes ready to
drain. A prefetch from the memory unit waits in a one-line holding register until a lookup slot
is left over. It reserves no response beat and no replay slot, because it never answers and
never parks. A line read or write uses two consecutive data-array cycles at a fixed offset from
issue. The issue stage keeps a reservation table of future data slots, so operations never
collide on the data array. A probe reserves two read slots, an update two read and two write
slots, and an atomic two read slots and one write slot (section 7.1). A later bucket pass of an
update that only walks reserves the read slots of a probe (section 7.2).

The stages are listed below.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Stage
     - Work
   * - B0
     - source select, data-slot reservation, replay and response-queue reservation
   * - B1
     - tag and state read, PLRU and pin state read
   * - B2
     - tag compare, parity check, state bypass and SECDED check, lock check against the
       transaction table,
       parked requests and older stages, set and line compares of the transaction table,
       replay buffer, guards and write-back buffer for B3, the flit's class and its port's
       clear bit for B3
   * - B3
     - per-opcode decision, directory decision, transaction allocation, victim choice, new
       state row, commit of responses to ports, data read issue
   * - B4, B5
     - data array beats (beat 0 at B4, beat 1 at B5), state row merge and write at B4
   * - B5, B6
     - SECDED decode and correction of each beat in the cycle after its read, then the
       response queue, the hash engine or the write-back buffer. A response without data is
       pushed at B5

4.3 Replay Buffer
-----------------

A request that cannot finish in one pass parks in the replay buffer (24 flits by default),
linked to the lock or resource it waits for. New requests are admitted from the crossbar only
while a replay slot is free for every flit in B0 to B3, so a parked request never lacks space.
Write-backs and host writes park as two flits. The B2 lock check matches the lines of parked
requests too, whatever they wait for, and a match parks behind them. A younger request to a line
therefore never passes an older one. The list that a flit parks on is known late in B3, so its
slot is linked behind the list's tail a cycle later from registers. The pop of a list's head
and the fetch of a pair's second flit read a link still pending through a bypass. For the same
reason the flit is written into the buffer's RAM whether or not it parks: a new flit into the
free slot and a replayed flit into its own, which a flit that leaves frees.

The line compares of B3 are made a cycle early. Each stored line (the parked requests' lines,
the transaction entries' lines, victim, chain, pass and kept lines, the guards' lines and the
write-back buffer's lines) is compared at B2 with the line of the flit that decides next, and
the result is registered. A line written at the end of that cycle is compared as it is
written, so the registered flag always equals the compare of the stored line with the B3
flit's line.

5 Transactions and Locks
========================

5.1 Transaction Table
---------------------

Each bank has ``NUM_MSHRS`` transaction entries, and every one of them can hold a miss. An entry
is taken at B3 by every operation that spans more than one pass and by every operation whose
data write follows its own read (atomics, hash updates, partial host writes, scrubs). It is held
until the last write is done. The entry locks its line and, for a fill that evicts, the victim
way and the victim's line. A line lock also locks the way that holds the line, so a line under
read-modify-write is never chosen as a victim. Requests to a victim line that arrive during its
back-invalidation wait on the victim line's lock like requests behind any other lock. The entry
kinds are listed below. One entry serves a line at a time and may change kind while it keeps the
lock.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Kind
     - Use
   * - FILL
     - demand, prefetch or pin miss
   * - COHERENT
     - snoop collection for an engine request, a hash update or an atomic
   * - HASH
     - hash update, and Probe with the pin flag
   * - ALLOC
     - full-line allocation without fetch
   * - IO
     - host line operation
   * - MAINT
     - scrub and sweep steps
   * - ATOMIC
     - atomic, from decide until its beat is rewritten

5.2 Wait Lists
--------------

A request that finds its line locked joins the end of that lock's wait list. A lock is released
only when its wait list is empty, and waiters replay in arrival order, so requests to one line
are served in the order they entered the bank. Secondary misses merge in this way.

The request that allocates a FILL parks at the head of its own entry's wait list and replays
first once the fill has drained. If that request is a read-modify-write, the entry changes kind
and keeps the lock. When an entry's own work is done and its wait list is not empty, the entry
stays allocated and hands the lock to the oldest waiter. Only one waiter of a lock replays at a
time, and the lock is released when the list is empty and no replay of it is in flight.

A prefetch that misses opens a FILL with no request at the head of its list, so its lock is
released as soon as the fill has drained, unless a request has joined it. A request that parks on
the lock of a prefetch fill raises the fill to demand priority. The entry's prefetch flag is
cleared, so a read not yet sent leaves the bank as a demand read. A read that the memory unit
has already taken, or is being offered, as a prefetch is named by ``promote`` once it has been
taken, so the promotion never reaches the memory unit ahead of its read.

The resource list is served from its head. A head that must wait again goes to the tail, so
one waiter cannot keep a freed entry or write-back slot from the requests behind it. Requests
to one line keep their order on it, because each still waits behind the older parked request to
its line.

A request that needs a victim way when every way of its set is pinned or locked waits on a
separate list per set. This list never delays the release of a lock. When a way of the set is
unlocked, the set's waiters replay in arrival order. A fill whose victim is dirty while the
write-back buffer is full parks until a write-back completes. It must not join the way-wait
list, because only a way unlock wakes that list.

Lock releases and pass ends settle late in the decide stage. The transaction table registers
them and forms the way-list and resource-list wakes from those registers in the next cycle, with
the sets as they stood at the event. The lists count such a wake as armed in the cycle it
arrives, which is the cycle a registered armed flag would have shown, so replays keep their
cycles.

A hash operation that its port has not cleared waits on the order list (section 3). It holds
nothing, and it is launched when its port clears it, not in list order. A request that meets a
guarded line (section 5.6) waits on the order list too, and is launched when the guard it met
has ended. A guard slot that a waiter names is not given out again until the waiter has left.
A two-beat message waits on the resource list instead, because the order list keeps no links,
and every end of a guard wakes that list.

A pin request whose turn has not come waits on the bank's turn list (section 8.4). The list is
in ticket order and replays its head once per turn advance. Only pin requests join it, so a
request to the same line follows a waiter on the resource list instead, and every departure
from the turn list wakes the resource list.

5.3 Hash Locks
--------------

Insert, UpsertAdd and Delete take a HASH entry at decide, at the first bucket pass that finds
the head resident with no L1 copy. The entry holds two locks. The chain lock is the entry's
line, the head bucket's line address, and it is held for the whole operation. Every request to
that line matches it at B2 and waits behind it, but it locks no way, so the head can be chosen
as a victim while the walk is elsewhere. The bucket pass lock holds one bucket's line, set and
way from the decide stage of the pass that reads it until the pass is decided without a write,
or until its rewrite ends. Only one pass lock is held at a time, because the passes of one walk
follow each other through the recirculation buffer. A walk passes its own chain and pass locks.

The head is made ready like the line of any other request. When it misses, a FILL entry fetches
it, and when an L1 holds a copy, a COHERENT entry recalls every copy with Invalidate, the
requester included. The request parks at the head of that entry's list and converts the entry to
HASH when it replays. From then on the walk's own entry serves every later bucket. It changes
kind to FILL for a bucket that misses, to COHERENT for a bucket held by an L1, and to ALLOC for a
new overflow bucket, and back to HASH for the pass, while a separate chain register keeps the
chain lock on the head. The walk parks at the front of its own entry's list, ahead of the
requests waiting on the chain, and those replay only after the walk has ended. Every request
parked on the head line arrived after the walk took the chain lock, so the walk does not wait
for them.

The bucket that holds the first free slot, and a tail that a new bucket will be linked to, stay
locked by line address from the pass that finds them until the walk writes them or hands a
bucket back, so no later request to them takes effect before the update. Like the chain lock,
this lock holds no way.

A walk that reaches a bucket other than its head does not wait for requests parked on that line
on the resource list, which wait for an entry or a write-back slot. The B2 match of parked
requests leaves them out for a walk's flit, and the walk's own entry performs the bucket's fill
or recall as for any bucket. A walk therefore never waits for an entry other than its own, and
every entry can hold a walk.

A Probe of the chain parked on such a bucket must still read it before the walk, so replay slots
record whether they hold a hash operation. When the walk's entry has filled or recalled the
bucket and the walk finds such a Probe on the resource list, whatever the Probe waits for, the
walk hands the bucket back (``yield``). The entry serves the head again, without a pass lock,
the kept bucket of the walk is released, and the walk parks on the resource list behind the
Probe with the walk state of its head. It reads the chain again from the head when it replays.
Only walking passes hand back, so the walk has written nothing yet, and walking again only
repeats reads. Its parking wakes the resource list.

A request that meets another walk's lock on a bucket other than that walk's head parks on the
resource list, because the walk's own list replays only at the end of the walk. These locks are
the walk entry's fill, recall or install of the bucket, the victim line of that fill, the
walk's pass lock and its kept bucket. Each of them ends without waiting for the walk to finish,
and the end of each wakes the resource list: the walk's next pass takes the pass lock or hands
the bucket back, a pass lock ends with its decision, a victim lock with the drain, and a kept
bucket with the end of the walk or its next hand-back.

The victim lock of a fill that a walk will take over is treated in the same way. When an
insert, upsert, delete or flagged Probe waits on the list of an entry that holds a victim lock,
a request that meets that victim lock parks on the resource list, which the drain wakes. The
operation converts the entry to HASH when it replays, and a victim waiter behind it on the
entry's list would otherwise wait there until the walk ends.

A victim waiter that parked before the operation arrived stays ahead of it on the list and
leaves before the walk starts. A later request to the victim line would still follow that
waiter onto the list (section 4.3) and land behind the operation. The parked-request match
therefore sends a request to the resource list instead when the youngest older request to its
line waits on the list of an entry that is walking, or that a hash update or flagged Probe
waits on, under a line other than the walk's head or the entry's line. Such a waiter wakes the
resource list when it leaves its list, so the request behind it replays once the waiter has
gone. A follower left behind the operation would wait for the whole walk, and it could
deadlock: an insert or upsert counted ahead of the walk that follows such a waiter would wait
for the walk while the walk waits for its allocation turn.

A coherent request, atomic or host operation parked on the bucket takes effect after the walk
has passed it. Keeping it ahead of the walk would need the entry to serve that request while it
still holds the chain lock, whose waiters share the entry's list. The interface specification,
section 7.2, leaves the order of a plain request to a bucket line and a hash operation of its
chain free while both are in flight, because the bank learns which lines a chain holds only as
the walk reads them. A plain Probe locks nothing, so an atomic or a line request to a later
bucket that misses takes its own entry and can finish before the walk arrives.

A walk that replays at the head of another entry's lock list may pass that lock for its bucket
pass, but its own entry takes the line for a fill or recall only once the other entry has
released it, so meanwhile the walk waits on the resource list. A walk replayed from the resource
list that meets another entry's lock on a bucket other than its head parks on the resource list
again, not on that entry's list. Requests to the line that arrive after the walk follow it there,
so the entry's list drains and its release wakes the walk. If the walk joined the list instead, a
younger atomic or line request on it would follow the walk back onto the list each time the walk
left, and the lock would never be released.

A new overflow bucket is asked of the bank's allocation unit one cycle before the pass that
needs it is decided. When the unit has no line left the operation answers TABLE_FULL. Otherwise
the walk recirculates to the new line, takes an ALLOC entry with a victim way and writes the
whole bucket image into the entry's fill buffer. No memory read is sent. The walk parks on that
entry as the pass that links the tail. The drain writes the bucket into the array, dirty, and
the walk then rewrites the tail's ``NEXT`` under a new pass lock. While a table's free overflow
lines in a bank do not exceed its unfinished inserts and upserts there, a new insert or upsert
is held. An insert or upsert counts as unfinished from its first decide stage, whatever it then
waits for, until it answers. A held one is not counted, waits on the hold list, and every later
one of the bank, of any table, is held behind it, so the bank counts them in acceptance order.
A counted operation therefore never waits for the allocation turn of a younger one, which could
wait behind a pin request whose turn holder waits for the counted one's chain. The hold list
replays its head, in arrival order, when a walk ends or its previous head leaves. Only held
operations wait on it. A head that is still held keeps its place. A request that follows a held
operation on its line waits on the resource list, which every departure from the hold list also
wakes, so no counted operation ever queues behind a held one that waits for it to finish.

The hold decides which operations receive the last lines of a bank's region. The lines
themselves are taken in counting order (section 7.4), so an older insert whose head must first
be fetched receives the lower line even when a younger one on a resident chain reaches its
allocation first. The hold also keeps fewer than ``NUM_MSHRS`` inserts and upserts of a bank
counted, which is what lets a walk wait for its turn while it keeps its entry.

A Probe takes no entry. It waits behind any chain lock, pass lock, line lock or parked request
on its bucket, is recalled from an L1 owner with Downgrade through a COHERENT entry, and takes a
FILL entry for a bucket that misses. A Probe with the pin flag first waits for its bank's pin
turn (section 8.4). It then walks under a HASH entry instead, like an update, and holds the
pass lock of each bucket until the compare rejects it. On HIT the lock is kept and the walk
recirculates once more to the same bucket, for the pass that pins it (section 8.4).

An atomic takes an ATOMIC entry at decide, after every L1 copy has been recalled, and holds the
line and its way until its beat is rewritten. Two atomics to one line a cycle apart therefore
meet at B2, and the second waits on the first one's lock.

5.4 Write-Back Buffer and Fills
-------------------------------

The write-back buffer holds eight lines per bank. A dirty victim or a cleaned line moves into it
in two data cycles and stays until its AXI write response returns. A dirty victim reserves its
buffer entry at B3, in the same cycle its tag is invalidated, so from that cycle the buffer
holds the line and a lookup of the victim line misses and waits on the buffer. A lookup between
the tag invalidation and a later buffer write would otherwise fetch stale memory. A line is
written into the buffer only while the buffer does not already hold it, and every allocation of
a line, with or without a fetch, waits while the buffer holds that line. A re-fetch is therefore
ordered behind the write-back, and two writes of one line are never outstanding together.

A clean leaves its line valid, so the line could be written again and evicted while its first
write is still open. The buffer entry of a clean therefore records the line's set and way, and
victim choice treats that way as locked until the write response returns. A clean of a line the
buffer already holds waits and is tried again.

A FILL sends its memory read when it is allocated, in parallel with the eviction of its victim.
The read data lands in the entry's fill buffer, so AXI read data is always accepted. The line
moves from the fill buffer into the data array, at the top issue priority, once the victim way is
free.

5.5 Ordering and Deadlock Freedom
---------------------------------

The request crossbar delivers to each bank in acceptance order, and within a bank requests to one
line and operations on one chain take effect in arrival order. Lines and chains of different
banks are disjoint. Acceptance order is therefore a valid serial order, with two departures. A
hash operation that recalls an L1 owner takes effect after the owner's last store, and its
port (section 3) holds every younger hash operation of the port until then. A plain
request to a bucket other than a chain's head can take effect before a hash operation of that
chain, a plain Probe included, that was accepted earlier and is still walking, because the bank
learns which lines a chain holds only as the walk reads them. The interface specification
(section 7.2) allows the second.

Deadlock freedom rests on four rules. Snoop answers, AXI read data, AXI write responses and
delivery notices are always consumed without waiting on new requests. Every transaction completes
with only these, data-array slots, victim ways freed by other transactions, its own write-back
buffer entry and its recirculation slot. New requests are admitted only with their parking space
reserved. The engines follow the rules of the interface specification. A walk that waits for its
allocation turn also needs every older insert and upsert of its bank to take its line or be
answered, and section 7.4 shows that the oldest one always can. An operation on the order list
holds nothing and waits only for older operations of its port. A guard waits only for older
operations, and only requests that arrived after it wait for it (section 5.6).

5.6 Guarded Lines
-----------------

A Probe without the pin flag that is not clear at decide would otherwise park on the order
list and repeat its pass once its port clears it. When its bucket is resident, no L1 must be
recalled, no lock covers the line and no older request is parked on it, the Probe reads the
bucket at once and takes a guard on the line instead, unless the line is pinned. The Probe
takes effect when its port
clears it, with the data it read, and the guard keeps the line unchanged until then. Each bank
has 32 guard slots (``iv_bank_guard``), each holding the line and the Probe's port and ID, and
a Probe that finds no free slot parks on the order list as before.

A later Probe without the pin flag that meets a guarded line reads it too and takes a guard of
its own, which records the older guards of the line. It takes effect after them, so its guard
ends only once it is clear and every older guard of the line has ended. Such a Probe may be
clear already, and its guard then stands only for that wait. Its answer is flagged as held and
its settle notice is owed until the older guards end, and the owed notices leave in cycles in
which no answer is pushed. Every other request to a guarded line, the host port's included,
waits for the guard on the order list (section 5.2), and so does a request that follows such a
waiter on its line. Ready waiters are launched oldest first, one cycle after they become ready. Even a read that leaves the line as it is
waits, because a request to a head takes effect in acceptance order against the chain's hash
operations (interface specification, section 7.2). The later passes of walks already under way
are exempt, because their chains entered through their heads before the guard. A pinned line is
never guarded, so the reads and Probes of a pinned head wait for the port order as before and
not for the guards of other ports. A later pass of
a guarded walk that is not clear and cannot take a guard waits on the resource list, where an
update walking the chain behind it hands the bucket back to it.

A guard ends when the bank sees its Probe's clear bit, which the port shows for at least a cycle
before the Probe settles. Only requests that arrived after the guard wait for it, and a guard
waits only for the older operations of its Probe's port and for older guards of its line, so
guards add no deadlock. The guard match is a compare of the decide flit's line with every
slot, beside the parked-request match.

6 Coherence
===========

The directory keeps, per L2 line in the state array, a sharer vector with one bit per port and a
unique flag. ``iv_dir_decide`` is a combinational table evaluated at B3 on the state after bypass.
It returns either a response that can be committed now, with the grant and the next state, or the
snoop kind and targets that must be served first. In the second case the bank opens a COHERENT
entry, hands a snoop job to the per-bank snoop engine, applies the job's outcome to the line
state, and runs the request again.

A snoop must never reach an engine ahead of an earlier response that it takes back. The bank
counts a response as committed to its port at B3, in the same cycle as the directory update that
grants it. Hash answers grant no line and are not counted, because the port may hold them for
issue order. For each job the snoop engine snapshots, per target port, the number of responses
committed to that port by the bank, whatever their line, and sends the snoop only once that
port's delivery count has reached the snapshot. Counting at B3 rather than at entry to the
response queue closes the window in which an Invalidate created between the decision and the
queue could overtake its grant.

At most one snoop job per line is in flight, because the line is locked by the entry, so answers
are matched by line. An answer of M supplies the data, which the bank drains into the line at the
top issue priority. Ports that answered a Downgrade with S, E or M stay sharers.

7 Hash Engine
=============

7.1 Bucket Passes
-----------------

The port computes the bucket address, so the bank receives the head bucket's line. A bucket pass
is an ordinary lookup through B0 to B3. At decide it reads the two beats of the bucket at issue
plus 4 and 5 and sends them, corrected and with their poison flags, to ``iv_hash`` at issue
plus 6. ``iv_hash`` registers the pass, compares every slot's key in parallel and chooses the
outcome in H1, and adds the UpsertAdd delta, increments ``VERSION`` and checks the ``NEXT``
pointer in H2. Its decision arrives at issue plus 9, when the answer is pushed. An
update that rewrites its bucket encodes both beats at issue plus 9 and writes them at issue plus
10 and 11. The request, its walk state and the bucket's set and way are kept by a tag in a
context table of eight entries from decide to the decision.

The issue stage keeps a reservation table of data slots, answer slots and commit slots, shown
below as offsets from issue, so no two operations meet on the data array, the response queue
or the directory's commit count. An atomic hit reads one beat, but an atomic holds both read
slots because one that misses moves its dirty victim in two beats.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Request class
     - Data slots
     - Answer slots
     - Commit slot
   * - Coherent request, ERROR answer
     - 4, 5
     - 5, 6
     - 3
   * - Probe
     - 4, 5
     - 9
     - 9
   * - Insert, UpsertAdd, Delete, first pass, revisit and link
     - 4, 5, 10, 11
     - 9
     - 9
   * - Insert, UpsertAdd, Delete, later walking pass
     - 4, 5
     - 9
     - 9
   * - Atomic
     - 4, 5 (read), 8 (write)
     - 7
     - 3

7.2 Chain Walk
--------------

A pass that must go on to the next bucket, or back to the first free slot, becomes a flit in the
recirculation buffer. The buffer offers its oldest flit to the issue stage after replays and
ahead of new requests. The walk state travels in the flit and parks with it in the replay buffer:
the HASH entry, the head line, the depth reached, the first free slot in walk order and the step
(walk, revisit, install a new bucket, link the tail). Every pass from its issue until it is
decided or its next pass issues holds one of the buffer's six places, and a new or replayed pass
issues only while one is free, so the buffer never overflows. These passes also hold a replay
slot each, so a recirculated pass always has room to park.

``iv_hash`` follows ``NEXT`` while the key is not found, up to the chain depth limit. It answers
POISON and reports ``CORRUPT_CHAIN`` for a corrupt pointer it would follow, and POISON for a
bucket with an uncorrectable word, which the data stage logs as one ``DATA_UNCORR`` event per
bucket read. Insert and UpsertAdd record the first free slot and walk the whole chain before
they write. A resident probe hit answers 4 cycles after a read hit's first data beat, which puts
it at 17 cycles against the 18-cycle target. A bank starts at most one pass every two cycles,
because each pass uses two data slots.

The first pass of an update, and its revisit and link passes, reserve the two rewrite slots at
issue. A later pass that walks the chain reserves only the read slots, so a walk reads one
bucket every two cycles like a probe. When such a pass finds that it must write its bucket (the
key is found by UpsertAdd or Delete, or Insert and UpsertAdd find the chain's first free slot at
its end), it neither writes nor answers. It recirculates to the same bucket once with a rewrite
flag, and that pass reserves the rewrite slots and decides again. On the head the chain lock
keeps the bucket unchanged in between. A bucket further down can change in between only
through requests whose order against the update is free (interface specification, section 7.2),
and the free slot such an insert found stays locked from the first pass.

7.3 Atomics
-----------

An atomic reads the beat that holds its word at issue plus 4. The word, its poison flag and the
other three words of the beat are registered at issue plus 5, the ALU has the cycle at issue plus
6 to itself, and the answer leaves at issue plus 7. The 64-bit compares are split into 32-bit
halves like the add. The beat is encoded and written back whole at
issue plus 8, because the data array has no write mask. Words of the beat that were poisoned are
written with the poison pattern again. A poisoned target word answers POISON with old value zero
and is not written, and a failed CAS writes nothing. The 64-bit add is split into two 32-bit
halves with a carry select.

7.4 Allocation Order
--------------------

Every insert and upsert receives an order ticket from a per-bank counter (``iv_bank_order``)
in the decide stage that counts it, and the ticket travels in the walk state. The unit keeps a
done bit per ticket and the oldest unresolved ticket. A ticket resolves once, when its pass
takes a line or TABLE_FULL, or otherwise when the operation is answered. The oldest pointer
steps over resolved tickets one per cycle, and a ticket that resolves while it is the oldest
is stepped over at once.

The allocation request leaves ``iv_hash`` one cycle before the pass is decided, and the turn
check sits beside it. It compares the pass's ticket with the oldest register, so the key
compare in H1 is not lengthened. A pass whose ticket is not the oldest asks for no line. It is
decided as a wait: its pass lock ends, nothing is kept locked and the walk state is restored to
the one it had before the tail pass. The flit recirculates once to its tail line and, at
decide, parks at the front of its own entry's lock list, holding only the chain lock. The unit
records the entry and its ticket, and the entry's list becomes ready when that ticket is the
oldest, so the walk replays once per wait and never spins. The replayed walk reads its tail
again and now takes the line. A walk that is already the oldest when its recirculated flit
reaches decide goes on without parking.

The lock list of a waiting entry replays nothing else, because requests that wait on the chain
lock replay only at the end of the walk.

The order is kept per bank rather than per table. Lines of different tables never meet, so a
per-table order would only shorten some waits, at the cost of a ticket window per table.

Deadlock freedom rests on the count of tickets. An arrival is held while ``NUM_MSHRS`` - 1
tickets of the bank are live (from the oldest unresolved ticket to the next one) or while
``NUM_MSHRS`` - 1 inserts and upserts are unfinished. A waiting walk holds its entry and its
chain lock, and nothing else: no pass lock, no kept line, no way (a HASH entry never locks a
way), no recirculation place and one replay slot, which was reserved when its pass issued. At
most ``NUM_MSHRS`` - 2 walks wait, because the oldest live ticket never waits, so at least two
entries stay outside the waiters. Every other holder of an entry (fills, recalls, atomics,
host operations, sweeps and walks past their allocation) finishes without waiting for a
waiter, so the oldest operation, which may still need an entry, its head's fill or a victim
way, always gets them. Its chain lock never blocks an older operation, because the ticket
order of the bank is its acceptance order, and chain locks of one head are taken in that
order. The hand-back of section 5.3 (``yield``) happens only on walking passes, before the
allocation step, so a yielding walk is never a waiter. When the oldest resolves, the next
ticket becomes the oldest within a cycle, and a walk held by the live-ticket bound is replayed
from the hold list by the end of that walk.

The allocation unit (``iv_hash_alloc``) keeps a pointer and a count of free lines per table, and
each allocation is decided on the count alone. A write of a table's overflow base or size
restarts the pointer in the cycle after the write completes, so a pointer read in the next APB
transfer returns the starting line. The count is zeroed in that cycle and loaded one cycle later
from the registered region, because the region arithmetic behind the wide restart select does
not fit one cycle. The table therefore answers TABLE_FULL to an allocation in that one cycle.
Only an operation already in flight when the descriptor was rewritten can meet it, and the
interface specification requires the table to be quiesced first (section 8.1). A pointer written
over APB rebuilds its table's count in three stages instead.

A bound checker follows the tickets in simulation: tickets are handed out in order and resolved
once, no ticket is live when no operation is counted, the window and the counted operations
stay within their bounds, and a line is asked for only when no older ticket is live. The last
property and the window bound are also proved by induction on the unit alone with
``NUM_MSHRS`` = 4 (``make formal-alloc``), with the environment free to count, resolve, answer
and park in any order the bank allows.

8 Pinning and Replacement
=========================

8.1 Pin Table
-------------

Each bank has one pin table (``iv_pin``) of 256 entries with 16-bit reference counts, a free
bitmap, and a count per engine of the references that engine holds in the bank. A pinned line's
state entry holds the pinned bit and the index of its table entry, so the table keeps no line
addresses and is never searched. The decide stage is the only user, once per cycle, so PIN, UNPIN
and pin-flag operations change the counts in the order in which their deciding passes reach B3.
Turns (section 8.4) make that order the acceptance order.

The table's storage is listed below.

.. list-table::
   :header-rows: 1
   :widths: 24 22 54

   * - Storage
     - Size
     - Implementation
   * - Reference counts
     - 256 x 16 bits
     - 1R1W RAM wrapper, read at B3 and written at B4. At 4,096 bits the wrapper keeps the
       array in flops.
   * - Count flags
     - 2 x 256 bits
     - flops, set when an entry's count is 65535 and when it is 1
   * - Free bitmap
     - 256 bits
     - flops, the free entries other than the held one
   * - Held entry
     - valid and index
     - flops, the entry that the next allocation takes
   * - Engine counts
     - ``NUM_PORTS`` x 16 bits
     - flops, written at B4
   * - Update in flight
     - kind, entry and engine
     - flops, the B4 stage of both count writes

A free entry's word is never read. An allocation writes a count of 1 without a read and the last
unpin writes 0, so the array needs no clearing after reset and the initialization sweep is not
lengthened. Reset clears the bitmap, the flags and the engine counts.

8.2 Decisions
-------------

The unit answers every operation from the request fields and its registers. The conditions are
tested in the order below, and the first that holds refuses the operation and changes nothing.

.. list-table::
   :header-rows: 1
   :widths: 18 44 18 20

   * - Operation
     - Condition
     - Cause
     - Result
   * - PIN, pinned line
     - count is 65535
     - ``SATURATED``
     - PIN_REFUSED
   * -
     - engine count is at least its quota
     - ``QUOTA``
     - PIN_REFUSED
   * -
     - otherwise one reference is added
     -
     - OK, PINNED
   * - PIN, unpinned line
     - the set holds ``NUM_WAYS`` - 2 pinned ways
     - ``SET_LIMIT``
     - PIN_REFUSED
   * -
     - no entry is held, so all 256 are in use
     - ``TABLE_FULL``
     - PIN_REFUSED
   * -
     - engine count is at least its quota
     - ``QUOTA``
     - PIN_REFUSED
   * -
     - otherwise the held entry is allocated with count 1
     -
     - OK, PINNED
   * - UNPIN
     - the line is not pinned or not present
     - ``UNPINNED``
     - ERROR, ``UNPIN_UNPINNED``
   * -
     - engine count is zero
     - ``UNDERFLOW``
     - ERROR, ``QUOTA_UNDERFLOW``
   * -
     - otherwise one reference is removed, and at count 1 the entry is freed and the line
       unpinned
     -
     - OK

The quota is compared as "at least" rather than "equal", so a quota that software lowers below
an engine's count refuses that engine's pins until its count falls below the new quota. A pin
flag uses the PIN row and reports only the pin status.

8.3 Interface and Timing
------------------------

The decide stage reaches the table through ``iv_pin_if``. The request is presented at B3 and the
answer returns in the same cycle. Its signals are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Signal
     - Direction
     - Meaning
   * - ``valid``
     - to table
     - the operation takes effect, and may be the last signal of B3 to settle
   * - ``op``, ``engine``, ``line``
     - to table
     - PIN (also for a pin flag) or UNPIN, the sending engine, the line address
   * - ``pinned``, ``pin_index``
     - to table
     - the hit way's fields from the bypassed state row, ``pinned`` low for a missing line
   * - ``set_pinned``
     - to table
     - pinned ways of the set in the bypassed state row
   * - ``granted``, ``cause``
     - to bank
     - the operation is taken, or why not
   * - ``result``, ``status``
     - to bank
     - response result and pin status (section 8.2)
   * - ``state_write``, ``new_pinned``, ``new_pin_index``
     - to bank
     - the way's pinned bit and pin index must be written with the state row
   * - ``err_valid``, ``err``
     - to bank
     - an error event to log when ``valid`` is set

No answer signal depends on ``valid``. The bank can use the answer while its lock and parking
checks settle, and ``valid`` only enables the updates at the end of the cycle.

The work of one operation is listed below by stage.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - B3
     - read both flags of the entry by pin index, compare the engine count with its quota,
       decide and answer. At the end of the cycle, when ``valid`` is set and the operation is
       taken, take or return an entry, read the count word and register the update.
   * - B4
     - add or subtract one from the engine count and from the count word (or write 1 for a
       new entry), write both and the flags of the new count

The held entry changes at the end of B3, so the next operation sees it directly. Both counts of
an operation are still in B4 when the next operation decides. B4 forms the flags of the new
entry count, and B3 takes them when the entry indexes match. For the engine count, B3 compares
the count with the quota, with the quota minus one and with the quota plus one side by side, and
the update in flight picks the comparison when the engines match. The array returns the old
word when it is read in the cycle it is written, so B4 forwards its own previous write.
Operations on one entry or one engine in consecutive cycles therefore see each other.

The B3 path starts at the engine field and the pin index. The pin index comes from the row
bypass and the hit-way select and runs through a 256-to-1 select of two flag bits, and the
engine field selects its count and quota for the comparisons. A few levels of decision logic
follow. ``valid`` reaches only the update register, the array's read register and the held
entry, under thirty flops, so it may settle late in the cycle. The free-entry pick is a two-level
priority encoder (16 groups of 16) from the bitmap to the held-entry register. An entry taken or
returned is applied to the bitmap a cycle later from registers, and the pick masks it until
then, so no late signal reaches the 256 bitmap flops. The worst path of the unit runs from the
engine field to the answer.

8.4 Attachment to the Bank
--------------------------

Each bank instantiates ``iv_pin`` and reaches it through ``iv_pin_if`` from the decide stage.
The request side sits in ``iv_bank_pin``, a sub-module of ``iv_bank_decide``, which forms the
request from the B3 flit and the bypassed state row. The work of each stage is listed below.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Bank work
   * - B1, B2
     - none beyond the state read and bypass
   * - B3
     - count the pinned valid ways of the bypassed row for ``set_pinned``, present the hit
       way's ``pinned`` and ``pin_index``, and set ``valid`` on the pass that commits the
       response. ``new_pinned`` and ``new_pin_index`` replace the pin fields of the
       directory's next state, and ``result`` and ``status`` go into the response.
   * - B4
     - none, the count write is inside the unit

The pinned-way count is a popcount of the row at B3, beside the 256-to-1 flag select of the
table, so it does not lengthen the unit's worst path.

The operations meet the rest of the pipeline as follows.

* A PIN or UNPIN is a line request with no data. A PIN that hits is pinned without a snoop. A
  PIN that misses opens a FILL like a read and is decided when it replays, so a refused PIN of
  a missing line leaves the line cached. An UNPIN of a missing line takes no entry and is
  presented with ``pinned`` low, so it answers ERROR with ``UNPIN_UNPINNED``.
* A ReadShared or ReadUnique with the pin flag presents PIN on the pass that commits its
  response. A pass that must first snoop or fill leaves ``valid`` low, and the replay presents
  it again. The directory decision takes the line as pinned when it is pinned or when the
  table would grant the flag's pin, so a ReadShared that pins the line is granted S and never
  E. A refused flag leaves the grant that the read would have had. The pin flag of any other
  request is ignored.
* A Probe with the pin flag takes a HASH entry at its first bucket, like an update, and each
  pass takes the bucket's pass lock (line, set and way) at B3. A pass that the compare rejects
  releases it as it moves on. A HIT keeps the lock and recirculates the walk once more to the
  same bucket, marked as the pin pass. That pass presents PIN with the probe's engine at B3,
  writes the pin with the directory's next state, and carries the pin status through the pass
  context to the HIT answer at its decision, which ends the walk and frees the entry. The
  chain lock and the pass lock keep the bucket unchanged and in place between the two
  compares. A probe that misses or is poisoned pins nothing and answers NONE.
* The victim choice excludes ways whose bypassed state is pinned, the same row that gives
  ``set_pinned``. Line requests issue at most every second cycle, so the closest meeting of a
  pin change and a victim choice of one set has the victim's set read at B1 in the cycle the
  pin change decides the row at B3. The bypass covers that case, and the set limit keeps two
  unpinned ways in every set. A victim's line is locked, so no pin reaches B3 for a line being
  evicted.
* The error merge has a fourth queue for the unit's UNPIN errors, so an UNPIN error and a tag
  or state event of the same flit are both logged.
* The decide stage carries ``hit_pinned``, the plain pinned bit of the hit way after the
  bypass. Sweeps and host writes use it to keep a pinned line in place.

Every other state write keeps the pin fields of the row. Only the last UNPIN clears them, and a
tag error on a pinned way or an uncorrectable state entry loses them. In the second case the
table entry and the engine counts charged to it stay allocated until reset. The checker
``iv_bank_pin_chk`` asserts that no pinned way is chosen as a victim, that no state write
clears a pinned bit except these three, that every set keeps two unpinned ways, that the table
is used only by a pass that responds, and that the engine counts change only two cycles after
a granted operation.

A PIN or flagged read that waits for a fill or a snoop is decided on its replay, and a flagged
Probe is decided at the end of its walk. Pin turns keep these decisions in acceptance order
across the whole bank, as the interface specification requires in section 7.2. Each bank holds
two counters in ``iv_bank_pin_turn``, a sub-module of the decide stage. A pin request (PIN,
UNPIN, or a ReadShared, ReadUnique or Probe from an engine with the pin flag) takes a ticket
from the ticket counter at its first decide. The ticket travels in the flit's walk state, which
the replay buffer and the hash engine's pass context keep. The serve counter names the ticket
whose turn it is. It advances at B3 when the holder's pin decision reaches the table, and it
advances from the hash engine when a flagged Probe's walk ends without a pin pass (a miss,
POISON, CHAIN_LIMIT or any other answer). A flagged Probe that hits advances it on its pin
pass. Both counters change only at the end of B3, so pin hits in consecutive cycles are
decided back to back.

A pin request whose ticket is not being served parks on the turn list, one list per bank, at
its decide stage. The turn check comes after the hold check and before the parked-request
match, the lock check and every allocation, so a waiter holds only its replay slot. Tickets are
taken and waiters parked in the same cycle, so the turn list is in ticket order, and each
advance replays its head, which is then the holder. A head that is not yet served keeps its
place. The holder never waits for a waiter, because no waiter holds an entry, a lock or a pass
lock, so the turn always moves. The cost is that a PIN that misses, and a flagged Probe while it
walks, holds back every later pin request of its bank until it is decided.

The rules around the turn list are listed below.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Case
     - Rule
   * - Request behind a waiter
     - A request to the line of a waiter follows it on the resource list, as behind a held
       insert. Every departure from the turn list wakes the resource list.
   * - Plain Probe at a waiter's line
     - A Probe without the pin flag leaves out of its parked-request match every waiter, and
       every flit parked behind one whose request changes no data. It matches any other
       parked flit of the line as before.
   * - Write at a waiter's line
     - A WriteBack, atomic or host write leaves out of its parked-request match every waiter
       that is a PIN or an UNPIN. It matches flagged reads and every other parked flit.
   * - Walk at a waiter's line
     - A walk's flit does not wait for a waiter parked on its bucket, as for requests on the
       resource list (section 5.3). The walk may be the holder's own Probe, or an update that
       the holder waits for.
   * - Hand-back
     - A hash operation on the resource list takes a walk's hand-back (section 5.3) also when
       it is parked behind a waiter, directly or through other parked flits. The walk then
       starts again from its head each time it replays, until that flit has read the bucket.
       The walk of a flagged Probe never hands back to such a blocked flit.
   * - Entry for the holder
     - While tickets are outstanding, a hash update takes a new entry only when a second one
       is free. The holder and every other request may take the last free entry.
   * - Sweeps, host and prefetch
     - They are never pin requests and take no ticket.
   * - Reset
     - Both counters reset to zero with the lists.

Tickets are ``RB_W`` + 1 bits wide, because every waiter holds a replay slot and only the
holder can be in flight besides. The turn compare is an equality of the flit's ticket, or of the
ticket counter for a new request, with the serve counter, all of them flops. It joins the hold
check at the start of the decision and does not touch the set count or the table's answer.

The checker ``iv_bank_pin_turn_chk`` asserts that outstanding tickets stay within that window, that
every pin decision and every walk end that advances the turn is made by the holder, that the
serve counter never passes the ticket counter, that a waiter parks on the turn list and takes
no entry, lock, pass or response, that only waiters join the turn list, and that the turn moves
within 8,192 cycles while tickets are outstanding.

A waiter is a PIN, an UNPIN, a flagged read or a flagged Probe, and none of them changes the
line's data when it is decided. A plain Probe therefore reads past waiters on its bucket, and
past the flits parked behind them whose requests change no data (ReadShared, ReadUnique,
Upgrade, Evict, Probe, pin requests and host reads). Its answer is the one of acceptance
order. A bucket held Modified by an L1 is still recalled first, by the Probe's own COHERENT
entry or by the walk's entry before the hand-back. Two flags per replay slot carry this, both
written with the slot. The blocked flag records that the flit parked behind a waiter, directly
or through other blocked flits, and the steady flag that its request changes no data. The
parked-request match leaves out, for a plain Probe, every slot on the turn list and every slot
that is both blocked and steady. Both terms come from flops and add one gate level to the B2
match. The blocked flag is refreshed only when its flit replays, so it can still be set after
the last waiter of the line has left. A Probe then passes a steady flit that waits for nothing
but its replay, which does not change the Probe's answer either.

Writes that reach a waiter's line are the usual reason for a Probe to wait there. A WriteBack,
an atomic or a host write therefore also leaves waiting PINs and UNPINs out of its match,
through a third slot flag that marks them. Their outcome does not depend on the line's data,
and a write's outcome does not depend on pins. A flagged ReadShared or ReadUnique returns the
line, so writes keep waiting behind it, and a write never passes a flit parked behind a waiter.

These passes are not needed for order or for deadlock freedom. They are kept because without
them a Probe of a bucket on which a pin request waits would wait for the whole pin turn, and a
walk of its chain would repeat its walk for as long.

A plain Probe still parks behind a blocked flit that can change the data, and it is then
blocked too. This happens behind a write that waits for a flagged read, behind a write that
waits for another blocked flit, and behind a blocked hash update, scrub or sweep step. A walk
of its chain that reaches the bucket hands the bucket back to it as to any other parked hash
operation, so the Probe reads the bucket before every update of its chain accepted after it.
The bank testbench builds this case in its ``pin_gap`` variant.

The order of one line follows from three facts. Requests reach decide in acceptance order, so
every request to a waiter's line that was accepted before the waiter has been decided before
it, and the waiter's replay matches every older slot of the line and follows it. A request
accepted after the waiter matches the waiter's slot and parks behind it, unless the two
commute: a plain Probe and a pin request change no data, and a write does not change the
outcome of a PIN or an UNPIN. A flagged read does not commute with a write, because it returns
the line. The order of one chain follows from the chain lock at the head and the hand-back at
the other buckets.

The hand-back to a blocked flit makes a walk wait for the pin turn. In the case below, T is the
turn holder, X a flagged read waiting for its turn, W a write parked behind X, P a Probe parked
behind W on a bucket other than the head, and U an update of P's chain accepted after P. U
waits for P by the hand-back, P for W and W for X by line order, and X for T by the turn.
Acceptance order is T, X, W, P, U, so each of these waits is for an older request, and a cycle
needs T, or a request that T waits for, to wait for a younger walk such as U. Without the
rules of section 5.3 and of the table above, T could wait for U in three ways: on U's entry
list for a bucket that U's entry filled or recalled, for the free slot that U kept, and for an
entry while every entry held a walk that waited like U. The rules remove all three, as
follows.

* While a walk waits after a hand-back it holds its entry, its chain lock and its replay slot,
  and nothing else. Its fill or recall of the bucket ended with the hand-back, its kept bucket
  was released, and it holds no pass lock, recirculation place or way.
* The chain lock holds back only requests to the head that were accepted after the walk.
  Older pin requests of the head parked there before the walk's first pass, and that pass,
  which does not yet leave parked flits out of its match, waited behind them.
* A request that meets any other lock of a walk waits on the resource list, and that lock ends
  without the walk finishing and wakes the list. The holder therefore never waits for a walk
  on its line. This includes a request that finds the walk itself parked in front of its own
  list, for the fill or recall of a later bucket. Its parked-request match would otherwise put
  it behind the walk on that list, where it waits for the walk's end. The replay slot keeps a
  flag, written when the walk parks there, that sends such a request to the resource list,
  and the walk wakes that list as it leaves the front of its own list.
* A walk can wait for the turn only through a flit blocked behind an undecided waiter X. X is
  older than that flit and the flit older than the walk (a Probe on a later bucket passed the
  head before the walk took the chain lock), so X held a ticket when the walk took its entry,
  and tickets have been outstanding since. A walk that waits for such a walk's allocation turn
  is younger still. Every such walk therefore took its entry while a second one was free. Every
  other entry belongs to a request that finishes without the turn: a fill, recall, atomic,
  host operation or sweep step, or a walk that took its entry before the tickets were
  outstanding. The holder finds a free entry once one of those is released.
* When the holder is a flagged Probe, its walk never hands back to a blocked flit. Every such
  flit waits for a waiter with a later ticket, so it was accepted after the Probe and must
  read the bucket after it anyway. A pass that comes from the hash engine is not a replay and
  has no slot age to compare, so without this rule the walk would hand back to the blocked
  flit and wait for its own turn.

The holder is then decided, the turn advances, and every later waiter becomes the holder in
its turn. Once X has been decided, W and P go ahead, and U reads the bucket after P. A walk
that hands back to a blocked flit repeats its walk while it waits, which costs bucket passes
but holds no resource that the turn needs.

A simpler rule, under which no request ever parks behind a waiter, removes the passes and the
flags, and no Probe is then blocked. It breaks the order of one line instead, because every
request accepted after a waiter can take effect before it. A host write of a whole line,
accepted after a flagged ReadUnique that waits for its turn, would then take effect first, and
the read would return the write's data before the write is acknowledged.

8.5 Replacement
---------------

The victim is the pseudo-LRU choice among ways that are unpinned, unlocked and in the
requester's class mask, widening to every unpinned, unlocked way when that set is empty. Pin
changes and victim choices of one set are ordered by the pipeline and the state bypass, and the
victim's line is locked, so a pin never lands on a line being evicted.

9 Memory Masters
================

A line maps to master ``line[BANK_BITS]``. Reads are two-beat INCR bursts with
``ARID = {1'b0, bank[2:0], entry[3:0]}``, so read data returns to its bank's fill buffer in any
order. Write-backs use ``AWID = {2'b00, bank[2:0], wb[2:0]}`` and carry the poison bit of each
beat in ``WUSER``. Demand reads go out before prefetch reads, and a promoted prefetch becomes a
demand read. When both masters deliver to one bank in the same cycle, one beat waits in the
memory unit for a cycle.

9.1 Prefetcher
--------------

The prefetcher trains on the demand reads that the banks send, and issues at most one prefetch
per cycle. It is built as the pipeline below.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Stage
     - Work
   * - Sample
     - one register per bank keeps the bank's newest demand read, and a round-robin pick sends
       one of them on per cycle
   * - Match
     - the difference from the line to the last read of all eight streams is formed in
       parallel and checked against the stream's window (3 lines either way while training,
       8 behind to 24 ahead once confirmed). The first match, or else the first free or least
       recently used stream, is registered with the difference and the line plus and minus one
   * - Update
     - the stream is opened, confirmed or moved, and becomes the most recently used
   * - Issue
     - a round robin over confirmed streams fewer than ``DISTANCE`` lines ahead of their last
       read takes the stream's next line, which every stream has already stepped by one, then
       the line is registered
   * - Queue
     - the line enters the two-line queue of its bank, or is dropped when the queue is full

Each stream holds its last read, its next line to prefetch and the number of lines it is ahead.
A read that moves a confirmed stream forward by ``d`` lines subtracts ``d`` from that number, or,
when the stream was fewer than ``d`` lines ahead, restarts it at the line after the read, so a
stream never prefetches a line twice. The match window keeps the difference within 6 bits, so
only its 6 low bits are subtracted. Whether the whole difference fits in 6 signed bits is told
by equality compares on the line's upper 29 bits, with no subtraction over the full address.
The upper part of the line, and that part plus and minus one, are registered beside the line
in the sample stage. The difference fits when the stream's upper part equals the line's, or
equals the line's part plus one (no borrow out of the 5 low bits) or minus one (a borrow). The
update stage works on small numbers, and the two 34-bit steps of the update are formed a stage
early. The first match and the victim are selected one-hot.

The match stage sees each stream as the update in flight will leave it. The update moves a
stream's last read to its own line whenever it opens, confirms or advances the stream, and that
choice is registered with it, so the distance to the updated line is formed once beside the
others and selected after the subtraction. Back-to-back reads of one stream therefore train at
one per cycle. A stream can issue in the cycle it is updated, and the update counts the issued
line. A stream that the update restarts issues the line after the read in that same cycle. A
sample overwritten before its turn is lost, which only delays training. ``PF_CTRL`` is
registered in the prefetcher. Clearing ``PF_CTRL.ENABLE`` clears every stream and drains the
queues.

In the bank a prefetch becomes a lookup at the lowest issue priority (section 4.2). At B3 it
opens a FILL only on a clean miss, with no lock, parked request or write-back buffer entry for
the line, a victim way, a write-back slot if the victim is dirty, and at least four free
entries. The free count is taken a cycle early, less any allocation made in that cycle, so it can
only understate the room. In every other case the prefetch is dropped. The victim is chosen in
the prefetcher's class, the read goes out flagged as a prefetch, and the drain installs the line
with no sharers.

10 Host Port, RAS and Registers
===============================

The host port splits INCR and WRAP bursts into line operations and enters the request crossbar
as requester ``NUM_PORTS``. Writes with one AXI ID are issued only after every earlier write
burst with that ID has completed, and responses return in acceptance order.

Every 64 data bits carry eight SECDED check bits, and poison is a reserved check pattern (the
encoder's check bits with the two low bits inverted) that always decodes as uncorrectable. Tags
carry parity and state entries carry SECDED.

Each bank has a scrub queue of four lines (``iv_ras_scrub``). Every data-array read that
corrects a single-bit error pushes its line and way, unless the line is already queued or being
scrubbed. A full queue drops the line. The queue offers one step at a time to the issue stage at
the priority of scrub and sweep steps, above sweeps. The step looks up its line like a request.
At decide it goes ahead only when the line still hits in the same way, its state decodes, no
lock or parked request covers it and an entry is free. It then takes a MAINT entry, which locks
the line and its way, and reads both beats with no destination, so the read is neither answered
nor logged. The decoded beats are re-encoded, poisoned words with the poison pattern, and
written back through the late-write port in the two slots that a bucket rewrite uses (issue plus
10 and 11), which the issue stage reserves with the read slots. The entry is released with the
second write. A step whose line has left its way is dropped. A step that meets a lock, a parked
request or no free entry stays queued, and the queue waits 32 cycles before its next step, so a
busy line cannot take the issue slots of new requests.

Error injection (``iv_ras_inject``) sits beside the arrays. While the register unit arms the
bank, the bank XORs a flip pattern into the write data of the target array at its RAM input,
after the bypass paths, so only a later read of the array sees the error. A data flip is applied
at the data RAM port to the next beat written by any source. A tag flip is placed in the row
written by a fill drain, a tag repair or a sweep's invalidation, in the lowest other valid way
of the set read with it, so lines already resident can be reached. A state flip lands in the
entry of the way that the decide stage rewrites. The bank raises ``inject_done`` for one cycle
after the corrupted write and ignores ARM until the register unit has cleared it, which the
register unit does on ``inject_done``.

A tag error is found at B2, where a way with bad parity counts as invalid, so a request to that
line misses. The decide stage logs the lowest such way, as ``TAG_UNCORR`` when its decoded state
shows a holder, dirty data or a pin or does not decode, and asks the issue stage for a tag
repair, which clears the tag and state of the way unless a transaction has locked it meanwhile.
The holders of the lost line are not recalled, since its address is unknown. State entries are
decoded at B2, and a corrected entry is re-encoded there, so every row written at B3 carries it
clean. The request, drain or tag repair whose lookup finds a single-bit state error logs it and
rewrites the row in the same pass, so the error is logged once. A request that hits
a way whose state does not decode takes a COHERENT entry, recalls the line from every port with
Invalidate and writes the state clean with the dirty bit set before it is served. A victim whose
state does not decode is recalled from every port and written back. Sweeps run per bank at the
issue priority of scrub and sweep steps and open a MAINT entry for every valid line in scope.
They also check transaction entries and the write-back buffer for lines in scope and finish only
after those write responses and fills are handled (section 10.2).

Error events from ports, banks, the memory unit and the host port reach the register unit through
a registered collector. ``irq`` is a register holding the OR of the enabled interrupt status
bits.

A bank raises events from five sources (the lookup's tag and state errors, its counted-only
events, data, hash and pin), and the memory unit from four (a read and a write source per
master). Each source has a two-entry queue, and the queues drain one event per cycle to the
register unit. A lookup can raise a tag or state error and ``PART_WIDENED`` or
``PINNED_IN_SWEEP`` in the same pass, one into each of its two sources. An event that finds its
queue full keeps only its code, in a per-code pending count of 8 bits. The drop is registered
before it reaches the count. Pending counts take a turn in the round robin with the queues and
leave as count-only events, which the register unit counts under their code and, for a logged
code, adds to ``ERR_LOG_OVERFLOW``. A checker asserts that no pending count reaches its maximum.

10.1 Host Line Operations in the Bank
-------------------------------------

A host line operation enters the bank like an engine request, from requester ``NUM_PORTS``,
and meets the same lock check, parked requests, wait lists and transaction entries. A host
read is one flit and a host write two, each beat with its data and a 32-bit strobe (beat 0
holds bytes 0 to 31). The directory decision treats the host port as a requester that is never
a sharer, so no host operation adds a sharer bit, and responses to the host are never counted
as commits to an engine port. Every answer to the host carries grant I.

The outcomes at decide are listed below. "Copies" are L1 sharers of the line, an exclusive
owner included.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Case
     - Action
   * - Read, hit, no exclusive owner
     - two data beats with the poison bit of every word, as for an engine read
   * - Read, hit, exclusive owner
     - COHERENT entry, Downgrade to the owner, M data written into the line, then replayed
   * - Read, miss
     - FILL entry with a victim chosen in the host port's class, then replayed
   * - Write, hit, copies
     - COHERENT entry, Invalidate to every holder, M data written into the line, then replayed
   * - Write covering the line, hit, no copies
     - both beats written at issue plus 4 and 5 as for a WriteBack, the line dirty, one
       acknowledge beat
   * - Write covering the line, miss
     - ALLOC entry with a victim and no memory read, the two beats written into the entry's
       fill buffer, the line installed dirty by the drain, then replayed as a hit, which
       writes the line again and answers
   * - Partial write, hit, no copies
     - IO entry, strobe merge, one acknowledge beat at commit
   * - Partial write, miss
     - FILL entry, then replayed as a hit

The full-line test needs both strobes at decide. The second flit of a write always issues in
the cycle after the first, so ``iv_bank_io`` keeps the strobe of the flit in B2 and the first
flit at B3 sees both.

A partial write takes an IO entry at decide, or converts the FILL or COHERENT entry it replays
from, which locks the line and its way until the merge is written. The acknowledge leaves at
commit like any line response, because every later request to the line waits on the lock. The
line is read at issue plus 4 and 5 into the merge unit, which registers each old beat, selects
each byte by its strobe in the next cycle, encodes the SECDED check bytes in the one after and
writes the beats back at issue plus 8 and 9 through the late write port that atomics and
bucket rewrites also use. A 64-bit word whose eight strobe bits are all set is written with
fresh check bits and loses its poison. A poisoned word written in part keeps the poison
pattern. The entry ends with the second write. Because the merge is chosen only at decide,
every host write reserves the read slots at 4 and 5, the write slots at 8 and 9 and the
response slots of a line request. A full-line write leaves the late slots unused.

The line state written by a host write keeps the pinned bit and pin index, sets dirty and
leaves no sharer, whatever path the write took.

10.2 Sweeps
-----------

The register unit resolves the scope when software starts a sweep: the address range, or a
table's head buckets and its overflow region, as two line ranges. Each range is sent as a low
and a high line taken modulo 2\ :sup:`34`. Equal lines give an empty range, and a high line
below the low one gives a range that runs through the top and on from line 0. The descriptor
fields are selected in the cycle after the START write and registered, and both ends are added
from those registers in the next cycle. The head range takes the modulo sum as it is. An
overflow sum that carries, which a compare of the size with the inverted base finds beside the
add, gives an end of 0, so the region stops at the top. An address range whose end is not above
its start is sent as an empty range. Both ranges are sent to every bank with the operation in
one start pulse, three cycles after the START write. ``MAINT_STATUS.BUSY`` stays set until every
bank reports its part done, and pinned lines reported by the banks are counted in the cycle they
arrive, the lowest bank first.

Each bank walks its sets in order with one flit in the pipeline at a time, at the issue priority
of scrub and sweep steps (section 4.2). A scan flit reads one set's tags. The tags of valid ways
are compared with the two ranges in the next cycle, using a wrap flag per range that the bank
registers from the latched range the cycle after the start, and the lines in scope are then
visited one at a time by step flits, which look the line up again and are decided at B3 like any
lookup. The outcomes of a step are listed below.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Line at B3
     - Step
   * - absent
     - finished, it left the cache since the scan
   * - under another entry's lock, chain lock or pass lock
     - tried again 16 cycles later
   * - held by an L1 (clean with an owner, invalidate with any copy)
     - a MAINT entry is opened with the snoop job and keeps its lock. M data is written into the
       line as for a COHERENT entry. The entry stays busy after the job, so no waiter passes the
       lock, and a second step flit applies the job's outcome and finishes the line. The
       outcome stays with the entry until a step writes it into the state row, so a second step
       that is tried again applies it again
   * - no L1 copy left to recall
     - the state row is rewritten at B3. A clean of a dirty line takes a MAINT entry and a
       write-back buffer entry and moves the line in the two data cycles, as for a dirty
       victim, and clears the dirty bit. An invalidate clears the tag and state unless the line
       is pinned
   * - no free entry or write-back slot, or the buffer holds the line
     - tried again 16 cycles later

A pinned line is read from the bypassed state row. It is never dropped, its L1 copies are
invalidated where the operation invalidates and it is cleaned where the operation cleans, and it
is reported to the register unit and as a ``PINNED_IN_SWEEP`` event. A line whose state is
uncorrectable is skipped, and the recall of its next request repairs it.

A fill that is in flight when the sweep starts, or a request parked in the replay buffer then,
belongs to a request older than the sweep, and it can install or take its line after the walk
has passed the set. The sweep therefore keeps the line of every busy fill entry and every
parked request at the start, and once the walk has ended it visits each of those lines again,
when it is in scope, after the fill has drained or the request has left the buffer. A step waits
behind the fill's lock like any other, and its snoops wait for the requester's response, so the
requester has its grant before the line is cleaned or invalidated. Requests still in the
crossbar or the bank's input queue at the start are not followed.

Completion waits for a snapshot. While the walk and these visits run, every busy fill entry and
every valid write-back buffer entry joins the snapshot, whatever its line, so write-backs and
fills that were in flight when the walk passed their set are included. After the last step has
settled, the snapshot only drains, and new traffic never delays the bank's done. A reset in
mid-sweep clears the walk, the snapshot and the register unit's status with every other control
register.

A line whose lock is handed from waiter to waiter without a pause keeps its step retrying. The
sweep finishes once traffic to that line pauses.


11 Boundary Rules
=================

11.1 Requester to Crossbar
--------------------------

Each requester (every engine port, and the host port as index ``NUM_PORTS``) meets the crossbar
under the rules below.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Signal
     - Rule
   * - ``req_valid[b]``, ``req_beat[b]``
     - the requester's oldest buffered beat for bank ``b``, taken by ``req_ready[b]``
   * - two-beat messages
     - offered only when both beats are buffered and taken on consecutive transfers to the bank
   * - ``req_enq``, ``req_enq_bank``
     - one pulse per message, in the cycle its last beat is written into the buffer
   * - ``rsp``
     - one beat per transfer, the beats of one response contiguous
   * - ``delivered[b]``
     - one-cycle pulse when the engine accepts the last beat of a response from bank ``b``,
       except a hash answer
   * - ``clear``, ``read_banks``, ``busy_groups``, ``pin_banks``, ``update_banks``
     - from registers: the hash operations clear to take effect, one bit per request ID, the
       banks of the port's open reads, and its busy set groups and pin and update banks
   * - ``settled``, ``group_quiet``, ``pin_quiet``, ``update_quiet``
     - one bit per request ID, decoded by the crossbar from the banks' registered settle
       notices, and the other ports' flags with the banks' owner groups from crossbar
       registers
   * - ``snp``, ``snpr``
     - snoop to the port (bank, line, kind), and answers (port, line, state, two contiguous
       data beats for M)

11.2 Crossbar to Bank
---------------------

The bank receives beats in exact acceptance order and a ``delivered`` bit per engine port. It
receives every port's clear mask as wires from the ports' registers, and sends its settle
notice and exclusive-way flags per set group from registers. A snoop
request is a multicast with a target mask, held stable until ``snp_ready``, which means that
the crossbar has taken it into its own hold register. The beats of one snoop answer are
contiguous.

11.3 Bank to Memory
-------------------

The bank-to-memory rules are listed below.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Channel
     - Rule
   * - ``rd_req``
     - sent when a FILL is allocated
   * - ``fill``
     - two beats tagged with the entry, never back-pressured, ``error`` set on a read error
   * - ``wb``
     - beat 0 then beat 1, with the poison bit of each beat
   * - ``wb_done``
     - one per write-back entry, never back-pressured
   * - ``promote``
     - raises a queued prefetch read of the entry to demand priority, sent only after the read
       itself was taken
   * - ``pf``
     - one line offered by the memory unit, held until ``pf_ready``, which the bank drives from
       a register

11.4 Bank to Snoop Engine
-------------------------

The pipeline and the snoop engine inside a bank meet under the rules below.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Signal
     - Rule
   * - ``commit``
     - one pulse per response other than a hash answer committed to an engine port, at B3,
       with the directory update
   * - ``job``
     - entry, line, kind and targets, sent to each target once its delivery count reaches the
       snapshot of its committed count
   * - ``data``
     - the two beats of an M answer, back-pressure allowed
   * - ``done``
     - after the job's data, with the ports still holding the line, whether data was supplied
       and by which port

12 Budgets
==========

Cycle numbers below count from the cycle in which a request beat is accepted at the port
(cycle 0). The path of the two latency targets through an idle block is listed below.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Step
     - Read hit
     - Resident probe hit
   * - Descriptor and key registered (port stage 0)
     - 0
     - 0
   * - CRC-32 and bucket mask (port stage 1)
     - 1
     - 1
   * - Bucket-address add, bank select, request buffer write (port stage 2)
     - 2
     - 2
   * - Request crossbar select, then its output register
     - 3, 4
     - 3, 4
   * - Bank input queue, issue (B0)
     - 5
     - 5
   * - Decide (B3)
     - 8
     - 8
   * - Data array beats (B4, B5)
     - 9, 10
     - 9, 10
   * - Hash engine H1, H2 and decision
     -
     - 12, 13, 14
   * - Answer pushed into the response queue
     - 10
     - 14
   * - Response register at the bank port
     - 11
     - 15
   * - Response crossbar output register
     - 12
     - 16
   * - First beat at the engine port
     - 13
     - 17
   * - Target
     - 14
     - 18

One probe every two cycles per bank gives a peak of 4.0 probes per cycle in eight banks against
the 3.0 target. The 160-cycle bound for pinned lines holds because pinned lines never miss, a
ReadShared never leaves a pinned line unique in an L1, and a request waits only for older requests
to its bank: (3 + 60 + 4) x 2 + 15 = 149 cycles with four credits per port. Streaming at 90% of
64 bytes per cycle needs about 0.11 fills per cycle per bank. With the read sent at allocation an
entry lives about 75 cycles, so about 9 of 16 entries per bank are busy. The clock is 2.5 ns, and
the bucket-address add, the 64-bit upsert add and the atomic ALU each take a stage of their own.

13 Proofs
=========

The properties that simulation misses most easily are also proved on single units at small
sizes, each with the unit's ports driven by free inputs under the rules of its neighbours. The
bound checkers carry the same properties as concurrent assertions, so every simulation checks
them at full size. The proofs are listed in the test plan, section 10.

The crossbar proofs are complete because the proof harness states how each bank's order queue
mirrors the requesters. The invariants below are proved along with the properties.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - State
     - Invariant
   * - Order queue
     - for every requester, the head register and the order FIFO hold exactly as many entries
       naming it as it has messages queued for the bank, and its j-th such entry is its j-th
       message
   * - Order FIFO
     - no entry is empty, the pointers and count agree, and the head register is empty only
       while the FIFO is empty
   * - Two-beat messages
     - a requester whose first beat has left is the lowest requester in the head register
   * - Credits
     - the credits in use equal the beats (or messages) still queued
   * - Output register
     - holds the first beat of the requester's current message or the last beat of its
       previous one, by sequence number
   * - Watched message
     - its age, plus one, plus the beats queued ahead of it never exceeds the bound

Each ready cycle of the bank either delivers a beat ahead of a waiting message or loads one
into the empty output register, so the last invariant holds in every step. The bound is the
number of beats that the credits allow ahead of a message, plus one cycle to load the output
register.

The transaction table proof drives ``iv_mshr`` whole. Its environment is the decide stage,
which allocates an entry only when no other entry reports a line lock, victim lock or chain
lock on the line (``lock_match``, ``chain_match``), and chooses victims only among unlocked
ways. The second rule is stated over the table's state, because the way-to-line map is held in
the tag array outside the unit. Bucket pass locks and kept bucket locks are left to the
simulation checks, because their exclusivity rests on the order of a walk's passes, which is
decided outside the table.

