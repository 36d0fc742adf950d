=========================
Ivrea-L2 Design Review
=========================

1 Architecture Review
=====================

The architecture plan was reviewed before design work by reviewers who saw only the
requirements and the plan. Each finding below was shown with a failing case, and the plan was
fixed before any RTL was written. The last column names the top-level tests, unit benches,
proofs and model runs that reproduce each case. A top-level test runs in the main list, and so
in CI, on the builds that the test plan gives for it. Proofs are named by task and make target,
and model runs by the name that ``make model`` reports. The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 7 38 9 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Two atomics ADD 1 to one resident line from two ports. The second issues a cycle behind
       the first, finds no lock because a one-pass atomic took no entry, and both write
       old + 1.
     - high
     - Every operation whose data write follows its own read takes a transaction entry from B3
       until the write is done, and the B2 lock check sees a lock taken in the same cycle.
     - ``AtomicSameLine`` (two atomics adding 1 from two ports a cycle apart, and back-to-back
       atomics and upserts from many ports on one line), ``RandomHash``
   * - DR-2
     - With every entry busy, an UpsertAdd parks without a lock. A later Probe of the same key
       from the same port finds no lock and returns the old payload.
     - high
     - The B2 lock check also matches the lines of parked requests, and a match parks behind
       them.
     - ``HashParkedProbe`` (an UpsertAdd parked with every entry busy, then a Probe of the same
       key from the same port), and ``ParkedOrder`` in the main-path form
   * - DR-3
     - A demand read merges into a prefetch fill that waits behind steady demand misses, so the
       demand read waits without bound.
     - medium
     - A demand request that joins a prefetch fill raises it to demand priority in the bank and
       in the memory unit.
     - ``PrefetchPromotion`` (a demand read joins a prefetch held behind steady demand misses
       and completes within its stated bound), and fault M113 run against it
   * - DR-4
     - A set has all but two ways pinned. Two inserts lock their chain heads in those two ways,
       both chains grow into the same set, and each waits for the other's way.
     - high
     - The chain lock holds only the head's line address and not its way. A bucket is locked
       with its way only for the pass that rewrites it, and one entry fills and allocates every
       bucket of its walk.
     - ``HashWayDeadlock`` (waywait build), with all but two ways of the set locked by fills
       whose reads are held, and ``WayWaitPinned``, with all but two ways pinned
   * - DR-5
     - Engine 3 pins a line and engine 7 unpins it. Either engine 7's count underflows or engine
       3 keeps a count it can never release.
     - medium
     - Every PIN and UNPIN is charged to the engine that sends it. An UNPIN from an engine whose
       count is zero returns ERROR and changes nothing.
     - ``CrossEngineUnpin`` (an engine with a count in the bank unpins another engine's line,
       an engine with none gets ``QUOTA_UNDERFLOW``, repeated without drift), ``UnpinErrors``,
       ``PinQuota``, the pin table bench (``tb_pin``, ``tb_pin_small``) and the pin table proof
       ``counts`` (``make formal-pin``)
   * - DR-6
     - A clean copies a dirty line into one write-back entry, the line is written again and
       evicted into another entry with another AXI ID, and memory ends with the older data.
     - high
     - A line enters the write-back buffer only while the buffer does not hold it, and every
       allocation of the line waits while it does.
     - ``CleanDirtyEvict`` (a clean whose write response is held, the line written again and
       forced out, then read back), ``WriteBackRefetch`` with an eviction in place of the
       clean, the base bank bench's clean whose write response is held while the line is
       written again and its set refilled, and the model run
       ``pipeline_refetch_during_write_back``
   * - DR-7
     - A tag parity error on a line that an L1 holds in M is treated as clean, and a later
       ReadUnique fetches stale memory. A flipped pinned bit lets a pinned line be evicted.
     - high
     - Partly fixed. State entries carry SECDED: a single-bit error is corrected, and an
       uncorrectable one recalls the line from every port and treats it as dirty before any
       request is served. A tag error on a held, dirty or pinned line is logged as
       ``TAG_UNCORR`` with the interrupt. The damaged line's address is lost with its tag, so
       its L1 copies cannot be recalled, its dirty data is lost and its pin is dropped. The
       interface specification (section 13.2) states this outcome.
     - ``TagErrors`` (tag errors on lines held E, M and shared, on dirty and clean lines with
       no holder, and on a pinned line), ``StateErrorSingle`` and ``StateErrorDouble`` (state
       errors on lines held E, M, shared and pinned, with the recall and the write-back after
       an uncorrectable one), ``StateFindersSingle``, ``StateFindersDouble``,
       ``InjectionTargets``, and the tag and state injection cases of the base bank bench
   * - DR-8
     - Software changes only a table's chain limit, the write resets the bump pointers, and the
       next allocation reuses a bucket already linked in another chain.
     - medium
     - Only a write of the overflow base or size resets the pointers, and every pointer is
       readable and writable over APB.
     - ``HashRewriteLimit`` (chain limit raised between inserts, pointers saved, reset and
       restored over APB), ``BumpPointerWrite``, ``RegisterMap``
   * - DR-9
     - Two ports probe two keys in opposite order in two banks while two others insert them.
       With unordered banks no serial order respects both ports' issue order.
     - high
     - Requests are stamped with their acceptance order and the request crossbar delivers to
       each bank in exactly that order.
     - ``HashCrossBank`` (two ports, two banks, opposite orders, two inserting ports),
       ``RandomHash`` under the linearizability check, ``RandomMain``, and the crossbar proofs
       ``integrity`` and ``order_one`` (``make formal-ci``) and ``order`` and ``order_msg``
       (``make formal``)
   * - DR-10
     - Streamed lines are granted E, so victims are held in L1s. Sending the read only after the
       recall makes entries live 140 cycles and caps streaming near 80%.
     - high
     - A fill sends its read at allocation, in parallel with the eviction, into a per-entry fill
       buffer.
     - ``StreamingMisses`` (performance build, at least 90% of 64 bytes per cycle with the
       victims held in L1s)
   * - DR-11
     - An engine reads a pinned bucket and is granted E. A probe of it then waits for that
       engine's Downgrade answer, which the cache cannot bound.
     - high
     - A ReadShared to a pinned line is granted S, never E.
     - ``PinnedReadShared`` (with and without the pin flag, also after a Downgrade of the
       owner), ``PinnedLatency``, and the pin checker on every ReadShared of the pin tests
   * - DR-12
     - With eight credits per port the worst wait of a pinned-line read is about 277 cycles,
       beyond the 160-cycle target.
     - medium
     - ``REQ_CREDITS`` is 4, which gives 149 cycles.
     - ``PinnedLatency`` (performance build, every port probing a resident table while reads
       and probes go to pinned heads, worst first response beat against 160 cycles), and the
       crossbar age-bound proofs ``age_one``, ``age`` and ``age_msg``
   * - DR-13
     - Two entries per bank reserved for hash walks left only 112 misses outstanding, short of
       the required 128.
     - medium
     - The reservation was removed with DR-4, so all 16 entries per bank can hold misses.
     - ``OutstandingMisses`` (default build, 128 misses outstanding at once)
   * - DR-14
     - Both masters deliver beats for one bank in one cycle, and fills written straight into the
       data array stall the read channel in about 12.5% of cycles.
     - medium
     - Read data lands in the fill buffers at one beat per cycle per bank. A beat of master 1
       that meets one of master 0 for the same bank waits in that bank's two-beat hold queue in
       the memory unit, and master 1 stalls only while that queue is full.
     - ``StreamingMisses``, ``PrefetchStreamingOn``, ``PrefetchStreamingOff``, and the memory
       unit bench (``tb_mem``)

2 Second Review
===============

A second review of the revised plan worked six further cases, and a seventh was found later in
the pin turn and reviewed in the same way. They are listed below with their resolution.

.. list-table::
   :header-rows: 1
   :widths: 7 38 9 30 16

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A response counted as committed only when it enters the response queue lets an
       Invalidate created in between reach the engine before the grant it takes back.
     - high
     - A response counts as committed to its port at B3, with the directory update that grants
       it.
     - ``ReviewCase1`` (in part, because the gap inside the bank cannot be held from the
       ports), and the model run ``protocol_count_at_queue``
   * - 2
     - A hash update waits for an entry held by a parked miss, while the miss waits behind the
       update's chain lock.
     - high
     - A walk does not wait for requests parked on a bucket line for lack of an entry. Its own
       HASH entry performs the bucket's fill or recall, and the parked request takes effect
       after the walk, which the specification's ordering rule for bucket lines allows. No
       entry is reserved for walks, so any entry can hold one.
     - ``HashParkedDeadlock`` (small build, four entries) and ``HashWalkParkedMiss``, in
       which every entry holds a walk that meets a parked miss
   * - 3
     - A Probe with the pin flag hits a bucket whose way is chosen as a victim before the pin's
       state write, and the pin lands on a line being evicted.
     - high
     - A pinning Probe takes an entry and locks each bucket it reads from B3 until the compare
       rejects it or the pin is written.
     - ``PinningProbeVictim``, and the base bank bench's flagged
       Probes on head and later buckets and its UNPIN race against a victim choice, under the
       bank pin checker's assertion that no pinned way is chosen as a victim
   * - 4
     - Requests waiting for a victim way sat on a lock's wait list and kept the lock from being
       released, so the way they waited for was never freed.
     - high
     - Way-waiters wait on a per-set list that never delays lock release and replay in
       arrival order when a way of the set is unlocked.
     - ``WayWaitRelease`` (waywait build, every way locked by a held fill), ``WayWaitPinned``
       (all but two ways pinned, two held fills, an Atomic waiting for a way), and the model
       run ``pipeline_way_wait_on_lock``
   * - 5
     - When an overflow region ran out, racing inserts on different chains of a bank got the last
       buckets in walk order, so TABLE_FULL broke linearizability in acceptance order.
     - medium
     - The exception is removed. Near exhaustion each new insert or upsert is held until older
       ones finish, so TABLE_FULL follows acceptance order. A walk that needs a new line waits,
       parked on its own entry, until every older insert and upsert of the bank has taken its
       line or been answered, so the lines are taken in acceptance order too.
     - ``TableFullOrder``, ``HashTableFullOrder``, ``HashTableFullRace``, the ``HashOrder``
       tests, ``RandomHashStrict``, the base bank bench's allocation-turn case, and the
       allocation order proof ``turns`` (``make formal-alloc``)
   * - 6
     - A clean or invalidate sweep finishes while a line in range is still in a write-back entry
       or an in-flight fill, so memory does not yet hold the line when software sees DONE.
     - medium
     - Sweeps also check transaction entries and write-back buffers, and finish only after those
       write responses and fills are handled.
     - ``SweepEvictionHeld`` (a clean racing an eviction whose write is held by address
       backpressure, then by a held response), ``SweepFillVictim`` (an invalidate racing a
       fill that waits for its victim), ``RandomSweeps``, the base bank bench's sweep cases,
       and the sweep checker's ``a_done_drained``
   * - 7
     - A plain Probe parks on a bucket other than a chain's head behind a write that waits for a
       pin request held back for its turn. A later update of the chain from the Probe's port
       passes the bucket first, so the Probe returns the update's value and port issue order
       breaks.
     - high
     - A walk hands its bucket back to every parked hash operation of the resource list,
       blocked or not. A walk that hands back releases its bucket and its kept free slot and
       starts again from its head. A request that meets a walk's lock on a bucket other than
       the head waits on the resource list, and while a pin request waits for its turn a new
       hash update leaves one entry free. Plain Probes still read past a held-back pin request,
       and write-backs, atomics and host writes past a held-back PIN or UNPIN, which shortens
       the common waits. The architecture document (section 8.4) gives the argument that no
       wait cycle through the turn holder remains.
     - ``PinBlockedAtomic``, ``PinBlockedFlagUnique``, ``PinBlockedWriteBack``,
       ``PinBlockedQueued``, ``PinOrderCaseHandBack``, ``PinWalkReplayS166`` and the
       ``PinWaiter`` tests, which build the case, the ``PinPass`` and ``PinWaitFlag`` tests for
       the pass rules, the bank bench's ``pin_gap`` variant, and fault M155 run against
       ``PinOrderCaseHandBack``

3 Review of the Hash Order and Allocation Order
===============================================

The per-port hash order (a younger hash operation of a port waits in its bank while an older one
may still take effect late) and the single allocation order of a bank's inserts and upserts were
reviewed in the same way, from the requirements and the plan alone. The cases found are listed
below with their resolution.

.. list-table::
   :header-rows: 1
   :widths: 7 38 9 30 16

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H-1
     - Port 1's Probe recalls a head from an L1 that answers late, so port 1's younger Delete of
       key x waits on bank 0's order list. Port 0's Probe of x finds bank 0 quiet, is not risky,
       but waits behind that Delete on x's chain. Port 0's younger Delete in another bank is
       cleared, takes effect and is read by a third port before the L1 stores. No serial order
       keeps port 0's issue order. An insert held behind another port's held insert gives the
       same case.
     - high
     - Each port flags, per bank and set group, its operations that are not clear, and flags
       its banks for other pin-flag and update operations while such an operation is not clear
       or not yet safe. Another port's operation sampled in a flagged group, or a pin or update
       operation in a flagged bank, is risky until the flags are seen quiet. A flag is raised
       from the request buffer write, so it is never later than the sample of a request
       accepted after it. A port's own flags are left out, because its own younger operations
       wait for the same cause.
     - ``PortOrderWaiterChain``, ``PortOrderWaiterInsert``, ``PortOrderChainRecall``
   * - H-2
     - A walk over a later bucket sees a write (an atomic, a host write, or a store of an L1 that
       a younger request granted the bucket) made after a younger hash operation of its port
       took effect and was read by another port. The bank's quiet flag covers the whole chain.
     - high
     - An operation of a table whose chain limit is above one is risky from its request buffer
       write until it settles, so its port's younger operations take effect after it. The
       interface specification (section 7.2) still leaves the pair itself in either order.
     - ``PinOrderProbeAtomic`` (the pair itself), ``PortOrderLaterBucket``,
       ``PortOrderLaterBucketHost``, ``PortOrderLaterBucketFill``
   * - H-3
     - An UpsertAdd or Delete that finds its key in the last bucket its limit allows sent its
       settle notice at the walking pass. The bucket is unlocked until the rewrite pass, so a
       read can take it in E in between and the rewrite recalls a line whose owner stores after
       younger operations of the port took effect.
     - high
     - An update is settled by its answer. Only a Probe without the pin flag is settled by the
       bank's notice.
     - none at the ports (the window is five to ten cycles and was not reached by a test)
   * - H-4
     - With reads streaming to every bank, or an L1 holding any line of a bank in E, no bank is
       quiet and a port's hash operations are serialized, about 2.3 to 2.7 probes per cycle
       for limit-1 tables against the 3.0 target, and a probe of a pinned head can wait for
       every older probe of its port.
     - medium
     - Owners, open reads and waiting operations are flagged per set group (32 per bank), so
       only operations of a flagged group are risky. A port's own open reads are kept per bank.
     - ``ProbeThroughput``, ``PinnedLatency``, ``ProbeThroughputOwners``,
       ``PinnedLatencyOwners``
   * - H-5
     - A held insert waits for its port's clear on the hold list, whose head replays on a rise of
       its clear bit. A flagged Probe that is not clear takes its pin ticket before it parks, so
       it holds the bank's pin turn meanwhile. An uncorrectable state row can leave the bank's
       owner count low.
     - low
     - The flag is formed from the list's head, so a waiter that is already clear when it
       becomes the head raises it (read in the RTL, not tested on its own). The pin ticket is
       kept at the first decide, so pin decisions stay in acceptance order, and while the
       flagged Probe waits its bank's pin flag makes every other port's pin-flag operation
       there risky (H-1). The owner count after an uncorrectable state row is listed as a known
       issue.
     - ``AllocTurnPinHold``, ``AllocTurnRandom``, ``PortOrderWaiterPin``
   * - H-6
     - The set-group turn misses the section 16 targets on tables with a chain limit above one
       and while L1s hold a line in E in every group, and a plain request behind an order waiter
       on its line replays from the resource list long after the waiter leaves. A replacement
       was tried and not landed. Each bank sends the port a notice when an operation's effect
       is fixed: at its arrival when nothing ahead of it in its set group may delay it and its
       group has no owner, at the decide stage when it reads its last bucket or takes its entry
       clear, or with its answer. A plain Probe that its port has not cleared reads its bucket
       anyway and holds the line against every request but other plain Probes until the port
       clears it, and requests behind a waiter or a held line wait on the order list, launched
       with the operation they follow. On the performance build it met 3.2 probes per cycle
       with lines in E in every set and kept ``PinnedLatency`` at 117 cycles, but the port-order stress tests failed on it.
       Switched on one at a time on the small build's seed, the holds failed it (a Probe was
       answered before a Probe of the chain accepted earlier, which then saw a later store), and
       so did a rule that let a cleared Probe read past a parked ReadShared or ReadUnique of its
       line. With both removed it still failed with the order-list followers and the arrival
       notices together, though each alone passed; that cause was not found. Flagged
       Probes and UpsertAdds reached only 0.228 and 0.199 per cycle. By reading, the cause is
       that a flagged Probe or insert that is not clear still holds its bank's pin turn or hold
       list.
     - high
     - Not resolved; the RTL keeps the set-group turn (H-1 to H-5). A design that meets the
       targets needs a hold that also keeps the chain's Probes in acceptance order, and a pin
       or allocation turn that a waiting operation does not stall.
     - ``PortOrderStressLimit1``, ``PortOrderStressLimit4`` (the faults of the trial),
       ``ProbeLoadLimit4``, ``PinnedLoadLimit4``, ``PinnedLoadLimit1``, ``ProbeLoadHeldSets``,
       ``PinnedLoadHeldSets``, ``PinnedLoadHeldBanks``, ``FlagProbeThroughputQueued``,
       ``UpsertThroughputQueued`` (the targets, known issues)
   * - H-7
     - The set-group turn of H-1 to H-5 holds a port's younger operations behind every operation
       that its flags call risky, and each of them parks on the order list and repeats its pass.
       On a table with chain limit 4, or with an L1 line in E in every set group, every
       operation is risky, and each port's Probes take effect one at a time (0.96 and 1.48 probes
       per cycle against 3.0).
     - high
     - A Probe without the pin flag that is not clear reads a resident bucket that needs no
       recall and guards the line until its port clears it (architecture, section 5.6). A
       later Probe of the line reads it too and takes effect after the older guards: its answer
       is held at the port and its settle notice is owed until they end. Every other request
       to the line waits for the guards on the order list, and its followers wait there too,
       launched oldest first. A pinned line is never guarded. Each hash answer push is also a
       settle notice, and a notice settles an operation only while it is clear; otherwise it
       marks the Probe guarded, which holds no younger operation back. An update or flagged
       Probe of a chain-limit-one table is settled when it takes its HASH entry. The first
       trial let a ReadShared granted S pass a guard; the port-order stress tests showed it
       answered before a guarded Probe accepted ahead of it had taken effect, so it was
       removed. Reads of a hot unpinned head wait for the guards of every Probe that read it
       first.
     - ``ProbeLoadLimit4``, ``ProbeLoadHeldSets``, ``PinnedLoadHeldSets``,
       ``ProbeThroughputDenseOwners``, ``PinnedLatencyOwners``, ``PortOrderStressLimit1``,
       ``PortOrderStressLimit4``, the port waiter and order case tests, and the checkers
       ``a_guard_reads_only``, ``a_guard_respected`` and ``a_settle_clear``
   * - A-1
     - Allocation order across tables: a held insert of one table, a counted insert of another
       table behind a pin request whose turn waits for the held one's chain.
     - high
     - While any insert or upsert of a bank is held, every later one of the bank is held
       behind it, so operations are counted in acceptance order. No fault was found in the
       cases worked (one free line left, every entry taken, waits through two banks' hold lists).
     - ``AllocTurnTables``, ``AllocTurnPinHold``, ``AllocTurnRandom``, the hold checker's
       ``a_counted_in_order``
