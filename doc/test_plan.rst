========================
Ivrea-L2 Test Plan
========================

1 Verification Environment
==========================

The block is verified at the top level by a cocotb testbench written from the interface
specification and the ports of ``iv_l2`` alone. Every engine port is driven by an L1
bus-functional model that keeps MESI state per line, issues requests under credits and
request IDs, stores into lines it holds E or M, and answers snoops after a random delay,
also from its write-back buffer. Both memory masters are answered by an AXI4 memory that
keeps any number of reads outstanding with a fixed latency, adds random backpressure, jitter
and read-data interleaving between IDs, and can hold back chosen reads or write responses and
answer chosen beats with SLVERR. The reference model is a coherent line memory: the value of
every line is its latest store in the global order, and the MESI state of every L1 is checked
against the single-writer rule on each change. Expected values come only from this model and
from the memory contents the test wrote.

The tests are pyuvm tests with one agent per engine port. Each test starts the clock, resets
the block, runs its scenario, drains every port and checks the end state. A runner builds each
configuration once and runs every job with its own seed and results file. Unit benches in
SystemVerilog cover the hardest units alone and run beside the top-level suite.

A job passes only when its results file exists, names at least one test and reports no failure
or skip, the simulator exits with 0, and the log holds no error report. An error report is any
failed assertion (concurrent, immediate or deferred, with or without its own message), any
``$error`` or ``$fatal``, at any simulation time, and also any error line of the simulator that
the runner cannot parse. No report is exempt because of its time. A checker that fires before
or during reset is given a reset qualification (``disable iff`` on the checker's ``active``
flag from ``iv_chk_reset``), and its job fails until it has one. The runners judge jobs as
listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Runner
     - Verdict
   * - Top-level tests (``dv/run_top.py``)
     - fails on any error report, then on a missing, unreadable, failing or empty results
       file, then on a non-zero exit with passing results
   * - cocotb unit benches (``dv/unit/run_cocotb.py``)
     - the same rule as the top-level tests
   * - SystemVerilog unit benches
     - fails on any error report, a non-zero exit or a log without its pass line
   * - Deliberate faults (``dv/mutants/run.py``)
     - runs the row's test through the runners above, so an assertion alone kills a fault
   * - Coverage (``dv/coverage_top.py``)
     - runs the top-level runner under Verilator, whose ``%Error`` and ``%Fatal`` lines are
       read the same way, and fails when any job fails

The report formats of the simulator of the suite are read in the tool bindings (``tools/``),
and those of Verilator in its backend. A job that fails only on a checker assertion, with every
answer correct, stays in the lists as a known issue of that job.

The components are listed below.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Component
     - Function
   * - L1 model
     - MESI state per line, credits, request IDs, stores, silent drops, write-back buffer,
       snoop answers after a random delay, response and snoop backpressure
   * - AXI memory
     - card memory per master, read latency pipeline, random ``ready`` and ``valid`` gaps,
       interleaved read data, held reads and write responses, forced error responses
   * - Coherent model
     - value of every line, MESI state of every L1, single-writer check, data and poison
       check of every data response
   * - Bench loop
     - drives every agent after the rising edge and samples in the read-only phase, watchdogs,
       reset checks, cover-point sampling
   * - Random traffic
     - per-port generator that picks a pool line and a request that suits the state held
   * - Hash port
     - L1 model that also sends hash operations and atomics, checked against the sequential
       hash-table model and the linearizability check
   * - Host agent
     - cocotbext-axi AXI4 master on the host slave, and a monitor that checks response order,
       read data and write visibility against the coherent model
   * - APB master
     - cocotbext-apb master on the register slave, and a monitor of every transfer
   * - Pin checker
     - every request followed through the pin model in acceptance order, and the pinned-line
       invariants at the memory masters and engine ports

2 Builds
========

The builds that the top-level suite runs are listed below. Each is named in the test list and
built once per run.

.. list-table::
   :header-rows: 1
   :widths: 16 10 10 10 10 10 34

   * - Build
     - Ports
     - Banks
     - Ways
     - MSHRs
     - Sets
     - Use
   * - default
     - 16
     - 8
     - 16
     - 16
     - 256
     - full size, 128 outstanding misses
   * - performance
     - 16
     - 8
     - 16
     - 16
     - 32
     - performance targets
   * - layout
     - 4
     - 2
     - 16
     - 16
     - 32
     - random traffic at the sizes that are laid out
   * - small
     - 4
     - 2
     - 8
     - 4
     - 16
     - directed tests at the smallest sizes
   * - mid
     - 8
     - 4
     - 16
     - 8
     - 32
     - directed tests at a middle size
   * - wide
     - 16
     - 8
     - 16
     - 16
     - 16
     - random traffic with every port, reset in mid-traffic
   * - narrow
     - 4
     - 4
     - 12
     - 6
     - 16
     - way count that is not a power of two
   * - waywait
     - 8
     - 2
     - 8
     - 16
     - 16
     - more transaction entries than ways, so fills alone can take every way of a set

3 Checks on Every Test
======================

The checks below run on every cycle or event of every test. The first failing check ends the
test.

.. list-table::
   :header-rows: 1
   :widths: 50 30 20

   * - Check
     - Rule
     - Specification
   * - Data of every data response equals the model's value of the line
     - coherent line memory
     - 5.4, 6.2
   * - Poison bits of a line filled with a read error are all set, and no other response
       carries poison
     - poison propagation
     - 11.3, 13.1
   * - No writer beside another holder, no reader beside a writer
     - single writer
     - 6.1
   * - Granted state is allowed for the opcode, Upgrade without data only from a sharer
     - coherence table
     - 4.4, 6.2
   * - Response beats contiguous, opcode echoed, one or two beats as the opcode requires,
       result OK for coherent requests
     - response format
     - 4.1, 5.4
   * - Every request answered exactly once, no response without a request
     - no lost or duplicated ID
     - 5.2
   * - At most ``REQ_CREDITS`` credits held, first credits within ``NUM_SETS`` + 16 cycles of
       reset release
     - credits
     - 5.1, 15
   * - No credit, response, snoop, snoop-answer ready or memory request while in reset
     - reset quiet
     - 15
   * - Reads and writes are one INCR burst of two 32-byte beats at a line-aligned address on the
       master of the line, with IDs that name the bank and an entry in range
     - memory format
     - 11.1, 11.2
   * - No two writes, and no read beside a write, of one line outstanding
     - memory ordering
     - 7.4
   * - Write-back carries poison only for a line that was filled poisoned
     - WUSER
     - 11.3
   * - ``irq`` stays low unless the test expects an error event or a sweep completion
     - interrupt
     - 14.9
   * - No response for 20,000 cycles while requests are outstanding, or the test past its cycle
       limit
     - watchdog
     - none
   * - At the end no request outstanding and both memory masters idle
     - drain
     - 5.2

4 Top-Level Tests
=================

The directed tests run on the small and mid builds, and the others on the build named. The
"Covers" column names the specification section, the row of the coherence table (section 6.2 of
the specification), the finding of the design review (DR) or the case of the second review.

.. list-table::
   :header-rows: 1
   :widths: 20 12 44 24

   * - Test
     - Builds
     - Checks
     - Covers
   * - ``FirstCredit``
     - small, mid
     - every port sends in the cycle after its first credit, the request is accepted then and
       four credits arrive
     - 5.1, 15
   * - ``ReadSharedNoHolder``
     - small, mid
     - ReadShared of an absent line and of a present line with no holder are granted E
     - ReadShared: line absent, no holder
   * - ``ReadSharedSharers``
     - small, mid
     - later readers are granted S and the first holder is downgraded to S
     - ReadShared: shared by others, exclusive in another L1
   * - ``ReadSharedOwner``
     - small, mid
     - Downgrade of a clean and of a dirty owner, the M data is returned and survives the
       owner's Evict
     - ReadShared: exclusive in another L1
   * - ``ReadUniqueSharers``
     - small, mid
     - ReadUnique invalidates every sharer, then a dirty owner
     - ReadUnique: shared by others, exclusive in another L1
   * - ``UpgradeSharer``
     - small, mid
     - Upgrade from a sharer is granted E without data and invalidates the other sharer
     - Upgrade: shared by others
   * - ``UpgradeNonSharer``
     - small, mid
     - an Upgrade accepted after a ReadUnique of the same line comes back with data
     - Upgrade: exclusive in another L1, 6.3 upgrade race
   * - ``WriteBackOwner``
     - small, mid
     - WriteBack from the unique owner writes the line, later readers see the data
     - WriteBack: requester is a holder
   * - ``WriteBackRace``
     - small, mid
     - stale WriteBack and stale Evict against an Invalidate in both orders, snoop answered
       from the write-back buffer while the acknowledge is held
     - 6.3 write-back race, Evict against a snoop
   * - ``ReviewCase1``
     - small, mid
     - a ReadShared and an Upgrade of one line 0 to 2 cycles apart with the reader's
       response channel stalled in 95% of cycles, the Invalidate never overtakes the grant
     - 7.3, second review case 1
   * - ``BackInvalidation``
     - small, mid
     - twice the ways of one set are read, some dirty, and the victims are taken back from the
       L1s with their data
     - 6.1
   * - ``WriteBackRefetch``
     - small, mid
     - a refetch of a line whose write response memory holds back waits for it, twice
     - 7.4, DR-6 on the main path
   * - ``MergedMisses``
     - small, mid
     - every port reads one missing line in one cycle and memory sees one read
     - 5.4, secondary misses
   * - ``FullTransactionTable``
     - small, mid
     - three times ``NUM_MSHRS`` misses to one bank against a slow memory all complete, and
       exactly ``NUM_MSHRS`` reads of the bank are outstanding at the peak
     - 7.2 transaction entries
   * - ``ReadDataBurst``
     - small, mid
     - ``NUM_MSHRS`` misses to one bank, half behind each memory master, answered by both
       masters at one edge: every request completes in E with one read of its line
     - 11.1, 11.2
   * - ``ParkedOrder``
     - small, mid
     - with every entry busy, a ReadUnique parks and a younger ReadShared of the line does not
       pass it
     - 7.2 one line, DR-2 on the main path
   * - ``ReadErrorPoison``
     - small, mid
     - fills answered SLVERR on beat 0, beat 1 or both return result OK with all eight poison
       bits set to every requester, merged requesters, later hits and an Upgrade served with
       data after its port was invalidated included, a WriteBack
       from the owner clears the poison, the clean line is written back without ``WUSER``, and
       a refetch of an evicted poisoned line is poisoned again
     - 11.3, 13.1
   * - ``WriteErrorNoHang``
     - small, mid
     - every write response is SLVERR while three times the ways of one set are dirtied and
       evicted through the write-back buffer, nothing hangs and every line reads back
     - 11.3, 7.4
   * - ``UpgradeEvicted``, ``UpgradeEvictedShared``
     - small, mid
     - port 0 has a one-way class mask, so its miss to a set evicts the line it fetched there
       first. Another port's Upgrade of that line, sent in the cycle of the miss, waits for
       the eviction and is served as a miss, E with two data beats and one memory read, with
       and without a third sharer, which is invalidated
     - 6.1, 6.2 Upgrade: line absent
   * - ``UpgradeEvictedPoison``
     - small, mid
     - as ``UpgradeEvicted`` with the refetch answered SLVERR on both beats: the grant carries
       all eight poison bits and ``ERR_COUNT(MEM_READ)`` counts each failed fill
     - 11.3, 13.1
   * - ``EvictWriteBackBuffer``
     - small, mid
     - the same eviction meets the owner's WriteBack sent in the cycle of the miss: the
       back-invalidation is answered M from the write-back buffer, the eviction writes that
       data to memory once, the WriteBack is acknowledged and the next read fetches memory
     - 6.1, 6.3 write-back race
   * - ``WriteBackBeats``
     - small, mid
     - beat 1 of a WriteBack carries the ID of another request that memory holds back,
       another line's address and stray fields, with and without idle cycles between the
       beats: the WriteBack is acknowledged on its own ID and writes its own line, the held
       request is answered once, the other line is untouched and nothing is logged
     - 5.1, 5.2
   * - ``OutstandingMisses``
     - default
     - ``NUM_BANKS`` x ``NUM_MSHRS`` distinct misses outstanding at once on the read channels
     - 2.1, DR-13
   * - ``WayWaitRelease``
     - waywait
     - every way of one set is taken by a fill held in memory with a reader merged on each,
       misses to the set from several ports wait and none completes, one fill is released and
       every waiter passes through that way in arrival order while the other fills are still
       held, two requests to one line of which one is a ReadUnique are answered in acceptance
       order, then every line reads back
     - 7.2 victim ways, second review case 4
   * - ``RandomMain``
     - small, mid, wide, narrow, layout
     - random requests, stores and drops on a pool of lines in four sets with backpressure on
       every channel, random snoop delays, interleaved read data, read errors on two lines and
       write errors on 5% of writes
     - 6, 7, 11.3
   * - ``RandomInitialState``
     - small, mid
     - short random run with every variable of the block starting from a random two-state value
     - 15
   * - ``ResetMidTraffic``
     - small, wide
     - reset twice in the middle of random traffic, then one read per port, and memory keeps
       what was written back
     - 15
   * - ``MastersQuietInSweep``
     - small, mid
     - neither memory master raises ``rready`` or ``bready`` from the internal reset until the
       first credit, after the first reset and after a reset in mid-traffic
     - 15
   * - ``ResetMidRead``
     - small, mid
     - from a random initial state, so that the arrays hold random codes, reset at each count
       of cycles from 1 to 24 after a ReadShared hit is sent, from before the answer's first
       beat to after its last: after every reset the first credits return, no error is counted
       or logged and ``IRQ_STATUS`` reads 0
     - 15
   * - ``IdReuseAtLastBeat``
     - small, mid
     - on three ports a request reuses an ID in the cycle in which the last beat of that ID's
       response is taken and is dropped as ``DUP_ID`` with no response, while a reuse one cycle
       later is answered
     - 5.2, 5.6
   * - ``ReadHitLatency``
     - performance
     - unloaded read hits in every bank deliver the first data beat within 14 cycles of
       acceptance
     - 16
   * - ``StreamingMisses``
     - performance
     - every port streams new lines and keeps them, so victims are held in L1s, and both masters
       deliver at least 90% of 64 bytes per cycle
     - 16, DR-10, DR-14

The unit benches are listed below. They are self-checking and run by ``make test`` beside
the top-level suite. Every bench is SystemVerilog except the host port bench, which is cocotb.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Bench
     - Scope
   * - ``tb_iv_port``
     - engine port, hash answers held and released in issue order while line answers pass them
   * - ``tb_iv_xbar``, ``tb_iv_xbar_full``
     - request, response and snoop crossbars, small and default sizes
   * - ``tb_iv_bank`` (base, layout, poison, random, ways)
     - one bank with L1, host port and memory models, host reads and full and partial host
       writes directed and random beside engine traffic
   * - ``tb_iv_bank`` (prefetch, scrub)
     - the base bench with random lines offered as prefetches on one hot set, or with
       single-bit data flips during random traffic, which are corrected and scrubbed
   * - ``tb_iv_bank`` (pin_gap)
     - the base bench plus one directed case: a PIN that misses keeps the pin turn, a flagged
       ReadShared of the chain's second bucket waits for its turn, an atomic on another slot
       of that bucket waits behind it, and port 0 sends a Probe of a key in the bucket and
       then an UpsertAdd of the same key. Every answer must be that of acceptance order, so
       the Probe returns the payload and version before the add
   * - ``tb_iv_bank`` (pf_room)
     - the base bench with six transaction entries, plus 16 directed trials after a reset.
       Each trial holds two entries (a read miss whose memory read is held back, and a
       downgrade of a line that port 3 holds exclusive, with two reads waiting on its lock)
       and offers one prefetch of an untouched line, 0 to 30 cycles after the waiting reads
       are sent. Four entries stay free, so every prefetch must reach memory
   * - ``tb_dir``
     - directory decisions and snoop engine against a reference coherence table
   * - ``tb_mem``
     - memory masters against an AXI memory with random latency and backpressure
   * - ``tb_mem_prefetch``
     - stream prefetcher
   * - ``tb_hash``
     - hash engine bucket datapath against a bucket reference model
   * - ``tb_hash_alloc``
     - overflow allocation over five banks
   * - ``tb_pin``, ``tb_pin_small``
     - pin table against a reference model, default and small sizes
   * - ``tb_csr``
     - register unit over three builds
   * - ``tb_io`` (cocotb)
     - host port with two, four and eight banks
   * - ``tb_age_matrix``, ``tb_crc32``, ``tb_fifo``, ``tb_plru``, ``tb_ram``, ``tb_ram_macros``,
       ``tb_secded``
     - common library modules, the RAM wrappers with flops and with the PDK macro models,
       CRC-32 against zlib vectors, SECDED exhaustively
   * - ``tb_err_queue``
     - error event queue under bursts from five sources: every event counted under its code,
       every dropped event leaves as a count-only event, queued events in source order

4.1 Test Lists
--------------

The top-level jobs are kept in ``dv/tests/test_list.py`` as lists of entries, each naming a
build, a test, a seed and its traffic settings. The main list holds every directed test on each
build it is written for and every random test on its seeds. The long list holds random runs on
more seeds and longer traffic, the count test of 65535 PINs, and six seeds of the random hash
and pin tests that reach the walk-list rules of the transaction table (``PinWalkRandom`` 503,
``PinRandomHashSerial`` 571, ``RandomHash`` 581 and 582, ``RandomHashStrict`` 590 and
``PinOrderStressHash`` 700, all on small). The smoke list holds the first four directed tests,
and the gate list the one test that ``make gate-sim`` runs on the synthesized netlist.

CI runs the CI list, which the runner forms from the main list when it starts. It holds every
test of the main list once, on the smallest build that the main list runs it on, with the first
seed listed there. The builds are ranked by size: small, narrow, waywait, layout, mid, wide,
performance, default. A test added to the main list therefore joins CI on its smallest build,
and every target measurement is in CI because each one is a test of its own. A test is moved to
another build by one line in ``CI_BUILD``, and ``CI_EXTRA`` adds entries beside the one per
test. It holds one random job on each of the layout, narrow and wide builds, which are no
test's smallest build, so that CI starts every build of the build table. The dearest builds
start first, so the longest jobs do not end the run. The cocotb unit
bench runs each of its tests once, with two banks, and every SystemVerilog unit bench runs.

A failing job that stays in the lists is a known issue, listed with its reason in
``dv/tests/test_list.py``: by test in ``KNOWN_ISSUES``, by job name in ``KNOWN_JOBS``, by build,
test and seed in ``STRESS_KNOWN``, by test in ``STRESS_KNOWN_CASE`` for the reduced pin-order
cases, and by bench and test in ``UNIT_KNOWN_ISSUES``. A known issue runs in every list that
holds it, and its failure is reported as ``KNOWN`` and does not fail the run. The known issues
are named with their tests in section 8.

The table below lists what each target runs. A test that leaves CI stays in the full lists.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Target
     - Top-level jobs
     - Unit benches
   * - ``make test``
     - CI list, one job for each test of the main list
     - every SystemVerilog bench, every cocotb unit test once with two banks
   * - ``make test-full``
     - main and long lists
     - every SystemVerilog bench, every cocotb unit job (two, four and eight banks)
   * - ``make mutants``
     - the test named in each row of the fault table (section 11)
     - the bench named in each row

``make ci`` runs lint, elaboration, ``make test``, the proofs of ``make formal-ci`` (section 10),
``make coverage-ci`` (section 6) and the whole fault table of section 11 (``make mutants``),
each row one check. The full lists run outside CI, once before each
release, and their results are recorded in the README. The runners write the wall and processor
time of every job to ``times.tsv`` in their build folder.

5 Cover Points
==============

The cover points are sampled by the bench on every test and merged over the run. They are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Cover point
     - Bins
     - Sampled when
   * - ``top.request.cross``
     - opcode (ReadShared, ReadUnique, Upgrade) x hit or miss x directory state before the
       request (none, shared, owner clean, owner dirty), Upgrade with an owner ignored
     - a coherent request completes
   * - ``top.release.cross``
     - WriteBack or Evict x stale (the port was snooped while it was in flight)
     - a WriteBack or Evict is acknowledged
   * - ``top.snoop.cross``
     - Invalidate or Downgrade x state held (I, S, E, M, M from the write-back buffer)
     - an L1 answers a snoop
   * - ``top.snoop.eviction``
     - cause (request or eviction) x state held
     - an L1 answers a snoop
   * - ``top.backpressure``
     - response, snoop and snoop-answer stalls, credit waits, stalls on every AXI channel
     - the condition is seen in a cycle
   * - ``top.memory.read_error``
     - read error, write error
     - a read of a failing line is sent, a test ends with write errors seen
   * - ``top.poison.cross``
     - opcode x hit or miss for a response that carried poison
     - a poisoned data response completes
   * - ``top.merge.readers``
     - 2, 3, 4 or more requests on one fill
     - a read is sent while several requests to the line are open
   * - ``top.response.result``
     - every result that section 8.5 and section 4.3 of the interface specification allow for
       each opcode, the grants S and E of the coherent requests, Upgrade with and without
       data, and ERROR for an unknown opcode (35 bins)
     - the last beat of any engine response is taken
   * - ``top.refusal``
     - PIN refused for set limit, quota, full pin table or saturated count, a pin flag
       refused for the first three, UNPIN with ``UNPIN_UNPINNED`` or ``QUOTA_UNDERFLOW``,
       and ERROR answered by the port for an unknown opcode, an unknown atomic operation, a
       disabled table or a misaligned atomic
     - the pin model agrees with the response, or an ERROR response is taken
   * - ``top.error.code``
     - error codes 1 to 19
     - an ``ERR_COUNT`` register reads non-zero, or ``ERR_LOG_CODE`` reads a valid entry
   * - ``top.race``
     - the races of the coherence section: write-back race under Invalidate and under
       Downgrade, Upgrade from a non-sharer, silent drop under Invalidate and under
       Downgrade, snoop ahead of a read, Evict against a snoop
     - an L1 answers a snoop from its write-back buffer, answers I with a read open or
       after a silent drop, an Upgrade is answered with data, or a snooped Evict completes
   * - ``top.build``
     - every build of the build table
     - a test starts
   * - ``top.corner``
     - the five corner cases of the requirements: a Probe of a bucket held Modified, a host
       full-line write to a pinned bucket, an Insert into a full bucket with the overflow
       region exhausted, an UNPIN in the cycle of a victim choice in a set with all but two
       ways pinned, a double-bit error in a probed bucket answering POISON
     - the directed test of the case has confirmed its outcome

Two bins need not be reachable in a correct run. A Downgrade is sent only to a port listed as
the unique owner, a port becomes the unique owner only through a grant of E, and the snoop is
held until that grant has been delivered. An engine that follows section 5.7 of the interface
specification leaves E only by a store, a drop or a snoop, so it never holds S when a Downgrade
arrives, and the bin of a Downgrade answered S can be hit only by a faulty engine. The
read-data and write-response stalls of ``top.backpressure`` are sampled when the block holds
``rready`` or ``bready`` low while memory offers a beat, which the specification does not
require the block to do.

6 Coverage
==========

Line and branch coverage are measured under Verilator, because the simulator of the suite
counts none. The cocotb suite runs unchanged on a Verilator build of each configuration with
line coverage on, every job writes its own ``coverage.dat``, and the files are merged. A line is
covered when any instance in any build executes it. A branch is one arm of an ``if``, ``else``,
``case`` item or conditional operator, counted once per source position. Only the top module is
public in the Verilator build, because the testbench reaches the top level's ports alone and a
design that is public throughout runs four to ten times slower.

The two coverage targets are listed below. Each merges the cover points of its Verilator jobs
with those of a run of the simulator.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Target
     - Jobs under Verilator
     - Cover points also merged
   * - ``make coverage-ci``
     - the CI list's jobs on the small and waywait builds (``COVERAGE_CI_BUILDS``)
     - the simulator's run of the whole CI list (``make test-top``), which must have run
   * - ``make coverage``
     - the main list's jobs on every build
     - the top-level folder that ``COVER_POINTS_FROM`` names, such as that of
       ``make test-full``

``make ci`` runs ``make coverage-ci`` in two halves. The Verilator builds and jobs
(``coverage-ci-run``) start beside the other checks, and the report (``coverage-ci-report``)
merges the cover points once the top-level list has ended. The CI list's jobs on the other
builds run in the simulator only, because their Verilator builds do not fit in CI's time
(section 6.1). Each 16-port build (performance, default and wide) writes about 720 MB of C++,
and the mid build needs about 2,600 s of processor time for five CI jobs. The layout and narrow
builds carry one CI job each, there so that CI starts every build.

Both targets call ``dv/coverage_top.py``. It runs the jobs of each build in a run of its own,
all at once, so the jobs of a small build start while a larger one still compiles. It writes
``merged.dat``, an annotated source tree and ``report.txt`` with the figure of every file, the
hits and misses of every cover point, and the time and memory of each Verilator build. It prints
one verdict line each for the jobs, the lines, the branches and the cover points
(``coverage-ci-suite``, ``coverage-ci-lines``, ``coverage-ci-branches`` and
``coverage-ci-points`` for the CI list). A verdict fails when a job fails, when no coverage data
or no cover-point file is found, when the RTL is below 90% of its lines or of its branches, or
when a cover-point bin is missed that section 6.3 does not exclude. ``--report-only`` merges the
jobs already in the build folder. ``COVERAGE_JOBS`` (4) sets the parallel jobs of each build's
run and ``COVERAGE_BUILD_JOBS`` (4) the compile jobs of each Verilator build.

6.1 Builds under Verilator
--------------------------

Each build is compiled once, and its jobs then share the model. CI runs the CI list's jobs of the
small and waywait builds under Verilator, and every other job of the CI list in the simulator
only, because the larger builds cost far more to compile than their few jobs are worth. The
compile cost of each build, taken on a shared 8-core machine, is listed below.

.. list-table::
   :header-rows: 1
   :widths: 14 46 14 26

   * - Build
     - Verilator and C++ compile
     - Largest process
     - CI jobs
   * - small
     - front end 101 s, then the C++ at two compile jobs, 790 s of processor time in all
       (1,299 s of wall time)
     - 908 MB
     - 203 under Verilator, 1,991 s of processor time in all, longest 44 s
   * - waywait
     - 152 C++ files against the small build's 129. Its build was resumed once, so its
       time was not recorded
     - not recorded
     - 2 under Verilator
   * - mid
     - front end 219 s of processor time, C++ 338 MB and about 2,400 s
     - 1,700 MB (a compile job)
     - 5, in the simulator
   * - layout
     - front end 117 s, C++ about 850 s
     - 939 MB
     - 1, in the simulator
   * - performance
     - front end 490 s, then 721 MB of C++ in 519 files, of which 5% compiled in 15 minutes
     - 3,590 MB
     - 14, in the simulator
   * - default
     - front end 522 s, the same C++ as performance, not compiled
     - 3,589 MB
     - 1, in the simulator

A 16-port build (performance, default or wide) needs several hours of compile time, so
``make coverage`` on the main list runs the small, mid and layout builds.

6.2 Coverage Holes
------------------

The code that the coverage jobs of the main list are known to leave unreached is listed below
by file, with the stimulus at the top level that would reach it.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - File
     - Missed points and the stimulus that reaches them
   * - ``iv_bank_decide_outcome``
     - A request with an opcode the bank does not serve, answered ERROR. The ports answer an
       unknown opcode themselves, so no port stimulus is known to reach it. A hit on a line
       with an uncorrectable state entry while no transaction entry is free: ``RAS_INJECT`` of
       a double-bit state error, then ``NUM_MSHRS`` misses to one bank, then a request to the
       injected line. An overflow allocation whose new bucket is already cached, with no free
       entry or no room in the write-image queue: an Insert or UpsertAdd into a full chain
       after the next bump line was read, while the bank holds ``NUM_MSHRS`` misses. A miss
       with no victim way and no entry owning one of the class's ways: a ``PART_MASK`` of few
       ways for the requester's class, all of them pinned. A dirty victim while the eight-line
       write-back buffer is full: many dirty evictions in one bank while the memory holds its
       write responses.
   * - ``iv_bank_issue``, ``iv_csr_err``
     - Arms that end in ``return``, which Verilator does not count (section 6.6). Every
       atomic, hash operation, line request, host write and error event reaches them. The
       saturation of an ``ERR_COUNT`` counter at 2^32 - 1 events of one code, which no test
       reaches.
   * - ``iv_hash_alloc``
     - An allocation of a table in the cycles after a ``BUMP_LO`` or ``BUMP_HI`` write of that
       table, which the specification excludes, because software must quiesce a table before
       it writes one of its pointers.
   * - ``iv_io_rd``, ``iv_io_wr``
     - A bank answer other than OK to a host read or host write. The bank gives one only for
       a request it does not serve, so no port stimulus is known to reach them.
   * - ``iv_mem_prefetch``
     - A confirmed stream that a demand miss moves past its prefetched lines, so it restarts,
       in the cycle one of its prefetches is issued. A scan that runs ahead of a short
       ``PF_CTRL`` distance reaches it.
   * - ``iv_mem_rd_table``
     - A demand request that joins a prefetch while the prefetch's fill is offered to the bank
       and not yet taken.
   * - ``iv_xbar_merge``
     - The skid register of a bank's request merge, which fills when the bank stops taking
       requests in the cycle after one was granted. Several ports that send to one bank while
       its request buffer is full reach it.

6.3 Exclusions
--------------

The code exclusions are listed below. Each exclusion inside the RTL is marked in the source by
Verilator's ``coverage_off`` and ``coverage_on`` pragmas around exactly the excluded code, with a
one-line reason.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Path
     - Reason
   * - ``dv/``
     - testbench
   * - ``rtl/sva/``
     - bound checker modules, assertions only and never synthesized
   * - ``rtl/common/macros/``
     - behavioral models of the PDK SRAM macros, replaced by the macros in layout
   * - ``iv_port_addr``: ``crc_serial``, ``crc_shift_masks``, ``crc_data_masks``
     - constant functions, run at elaboration to build the CRC-32 masks
   * - ``iv_csr``: default of the decode case on address bits 10 to 8
     - all eight values are listed
   * - ``iv_csr``: default of the descriptor write case
     - the case is entered only for its seven listed registers
   * - ``iv_ras_sweep``: default of the state case
     - all 14 states are listed, so only the two unused encodings reach it

Verilator places no coverage point in the functions of ``iv_bank_pkg`` and ``iv_io_pkg`` when
only the top module is public, so their 34 lines and 12 branches (counted in an earlier build
that was public throughout) are not in the figures. They are not excluded on purpose, and they
are reached by every request class and every host burst.

The cover-point bins below are excluded, and are listed with their reasons in
``EXCLUDED_BINS`` of ``dv/coverage_top.py``. The report still counts their hits.

.. list-table::
   :header-rows: 1
   :widths: 24 14 62

   * - Bin
     - Lists
     - Reason
   * - ``top.snoop.cross``: Downgrade answered S
     - all
     - A Downgrade is sent only to a port listed with the unique flag (interface
       specification, section 6.1), and a port is listed unique only through a grant of E,
       which is delivered before any later snoop of the line (section 7.3). An engine leaves E
       only by a store, a drop or a snoop (section 5.7), so it holds E, M or no copy when a
       Downgrade arrives, and the bin can be hit only by an engine that breaks those rules.
   * - ``top.refusal``: PIN refused for a saturated count
     - CI
     - It needs 65,535 PINs of one line, which ``PinCountSaturated`` of the long list sends in
       about 15 minutes. ``make coverage`` with the long list's cover points hits it, and the
       pin table's proofs (section 10) show at 2-bit counts that a full count is refused and
       never overflows.

6.4 Missed Cover-Point Bins
---------------------------

The bins that the coverage jobs alone used to miss are reached as listed below. A bin that the
coverage jobs miss and the simulator's run hits counts as hit.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Bin
     - How it is reached
   * - ``top.build``: every build but small and waywait
     - the CI list's jobs on the other builds, in the simulator (``CI_EXTRA`` holds one job on
       each of the layout, narrow and wide builds)
   * - ``top.backpressure``: write-response stall (``bready`` low while memory offers a
       response)
     - ``SweepWriteResponseBurst``, whose held write responses for one bank are let go on both
       masters at one edge
   * - ``top.backpressure``: read-data stall (``rready`` low while memory offers a beat)
     - the CI list's ``RandomMain``, ``RandomHash``, ``ResetMidTraffic`` and
       ``RandomInitialState`` on small, ``HostBackpressure`` and ``PrefetchRandom`` on mid and
       ``PrefetchPromotion`` on performance, in the simulator
   * - ``top.refusal``: PIN refused for a saturated count
     - ``PinCountSaturated`` of the long list, so only ``make coverage`` with the long list's
       cover points reaches it (section 6.3)
   * - ``top.snoop.cross``: Downgrade answered S
     - excluded for every list (section 6.3)

6.5 Checkers under Verilator
----------------------------

The overflow allocator's checker assertion ``a_pointer_step`` failed under Verilator at the
first restart of any table but table 0 (about 100 ns into most hash tests), while the same
tests passed on the simulator of the suite. The cause is in Verilator 5.052. For a ``|=>``
antecedent or a ``$past`` or ``$stable`` argument that names only nets declared inside a
generate loop, it keeps one sampled copy for all iterations, and every iteration reads the first
iteration's copy. Every table's check therefore used table 0's pointer moves and allocations,
and the generated model shows one sampled register read by all 16 tables. The same happened
to ``a_lock_taken`` and ``a_lock_line_stable`` of the transaction table checker, which read
entry 0's values for every entry and could have missed a fault. In the models generated for
the small, mid, layout and performance builds, no other assertion shares a sampled register
between iterations.

The loop-local nets of both checkers are now vectors indexed by the loop variable, and the
properties are unchanged. A bench of the allocator with its checker, run under Verilator,
passes with restarts, allocations of tables 0 and 4 and a ``BUMP_LO`` write, and fails on
``a_pointer_step`` when a copy of the allocator steps table 4's pointer by two. A copy of the
transaction table that never locks entry 1 fails ``a_lock_taken`` of entry 1 in
``FullTransactionTable`` at 98 ns, both under Verilator and on the simulator of the suite.

6.6 Verilator Differences
-------------------------

The directory's decision checkers are bound in the decide stage, to the plain and the pinned
decision, rather than to the coherence decision itself. The decide stage forms that decision from
the hit way's state entry even when the entry has an uncorrectable error, and then discards it:
it makes no response, commit or pin decision, rewrites the way with the recall state and recalls
the line from every port with an Invalidate. ``a_exclusive_single`` therefore skips a decision
that is discarded for an uncorrectable state entry, and the directory bench instantiates the
checker with no discard. ``StateFindersDouble`` on small and mid exercises the discard in both
simulators.

Verilator 5.052 does not count an ``if`` arm or a ``case`` item that ends in ``return``. The
count stays zero although the function is entered and the arm is taken, so the missed points of
``iv_bank_issue`` (lines 142 to 160, 177 and 178) and ``iv_csr_err`` (lines 59 to 61) are not
misses of the tests. Writing those functions with one result variable and one ``return`` would
let them be counted.

``HostResetMidDma`` on mid failed under Verilator on ``a_w_stable`` of the host port checker
one cycle after the testbench asserted ``rst_n`` with a host write burst stalled (832 ns in the
last run, 2524 ns in an earlier one). The host model is reset by ``rst_n`` and drops ``wvalid``
at once, which AXI allows a master in reset. The I/O unit's reset falls one register stage
later, on the edge that checks the hold, and the checker's ``disable iff`` follows that reset.
The simulator of the suite evaluates the disable condition with the values after that edge's
updates and skipped the check, while Verilator uses the values before the edge and failed it.
Neither the design nor the testbench was at fault.

The hold checks of the host's own channels (``a_aw_stable``, ``a_w_stable`` and
``a_ar_stable``) are therefore written without ``disable iff``. Each hold is judged one edge
later from sampled values, and only while the I/O unit is out of reset at the hold's start, in
the next cycle and on the judging edge, so both simulators check the same rule. A small bench
of the checker alone was run in both simulators with the old and the new checks. With a stalled
beat whose ``wvalid`` drops together with ``rst_n``, the old check failed under Verilator only
and the new one passed in both, also with a stalled AW and AR request dropped at the same time.
With the data changed, or ``wvalid`` dropped, while stalled out of reset, both checks failed in
both simulators, and a changed address on a stalled AW or AR request failed ``a_aw_stable`` or
``a_ar_stable`` in both. The bench is not part of the repository.
With the new checks, ``HostResetMidDma`` on mid passes under Verilator in
``python3 dv/coverage_top.py --build-dir build/coverage --list main --filter
'^mid-HostResetMidDma-s' --jobs 1``, and on the simulator of the suite it passes on the small,
mid and wide builds in ``python3 dv/run_top.py --list full --filter 'HostReset' --jobs 2``.

The engine port checker and the register unit checker follow the same rule. Their hold checks
compare with a registered copy of the previous cycle's value and valid, and a broken hold is
judged one edge later in a single-cycle property without ``$past``, ``|=>`` or ``disable
iff``. ``a_zero_wait``, ``a_log_step`` and ``a_irq_level`` compare with registered copies in
the same cycle. Each check was run against one planted fault at a time, in a copy of the port
or the register unit that changed only the checker's view of one signal, in both simulators.
The table below lists the faults, the test on the small build and the first report.

.. list-table::
   :header-rows: 1

   * - Check
     - Planted fault
     - Test
     - First report
   * - ``a_req_stable``
     - request payload inverted while stalled
     - ``RandomMain``
     - 86 ns
   * - ``a_req_second_beat``
     - second WriteBack beat hidden
     - ``RandomMain``
     - 1246 ns
   * - ``a_rsp_stable``
     - response payload inverted while stalled
     - ``RandomMain``
     - 504 ns
   * - ``a_eng_rsp_stable``
     - engine response data inverted while stalled
     - ``RandomMain``
     - 278 ns
   * - ``a_snp_stable``
     - snoop line inverted while stalled
     - ``RandomMain``
     - 3592 ns
   * - ``a_eng_snp_stable``
     - engine snoop line inverted while stalled
     - ``RandomMain``
     - 1136 ns
   * - ``a_eng_snpr_stable``
     - engine snoop answer line inverted while stalled
     - ``RandomMain``
     - 3298 ns
   * - ``a_snpr_stable``
     - snoop answer data inverted while stalled
     - ``RandomMain``
     - 356 ns
   * - ``a_snpr_second_beat``
     - second snoop answer beat hidden
     - ``RandomMain``
     - 766 ns
   * - ``a_zero_wait``
     - ``pready`` low in an access
     - ``ErrorBurst``
     - 672 ns
   * - ``a_request_stable``
     - ``paddr`` inverted in the setup cycle
     - ``ErrorBurst``
     - 674 ns
   * - ``a_setup_then_access``
     - ``penable`` held low
     - ``ErrorBurst``
     - 674 ns
   * - ``a_log_step``
     - log count off by one in a pop cycle
     - ``ErrorBurst``
     - 760 ns
   * - ``a_irq_level``
     - interrupt inverted while a status bit is set
     - ``ErrorBurst``
     - 98 ns

Every fault failed its own check at the same time in both simulators, and no other check
failed first. The fault in the log count also fails ``a_log_bound`` and ``a_log_pointers`` in
the same cycle. Without a fault, ``RandomMain``, ``ErrorBurst``, ``ResetMidTraffic`` and
``ResetMidHash`` pass on the small build in both simulators. The copy is not part of the
repository.

7 Model-Checking Counterexamples
================================

Every counterexample of the protocol and pipeline models becomes a directed top-level test
with the stimulus of the trace and the outcome that the specification states. The three
counterexamples and their tests are listed in section 17.4 of the interface specification:
``ReviewCase1`` (review case 1, in part), ``WayWaitRelease`` (review case 4, with ways locked
by fills, and ``WayWaitPinned`` with pinned ways) and ``WriteBackRefetch`` (refetch during a
write-back).

8 Tests by Function
===================

The sections below list the tests of each function. They run in the main list on the small and
mid builds unless stated. Each test checks its responses against
the reference model (sequential hash-table semantics with ``zlib.crc32`` for every bucket index,
and pin counts) and the linearizability check of section 7.2 of the specification.

The linearizability check splits a history into parts that share no state: one line, one chain,
or every chain of one table in one bank. A test asks for the last kind where the overflow
region can run out or plain requests reach later buckets. The check first applies a part's
requests in acceptance order. When that order does not fit the responses, the reads and the
final contents, it searches only the orders that section 7.2 allows. Requests to one line, the
hash operations of one chain or of one port, a chain's hash operations and every request to its
head, and the operations that take overflow buckets keep acceptance order. A plain request to a
bucket other than the head and a hash operation of that chain may take effect in either order
while both are in flight, and a plain request accepted after the hash operation's response
takes effect after it. The later buckets of a chain are taken from the table contents, before
the history and after each hash operation applied in acceptance order. Every request also keeps
its request-to-response interval, and an L1 store keeps its own cycle. Among the requests to
its line a store is placed right after the request that granted the line, but against the hash
operations of a chain whose later bucket it writes it counts as a request made in its own
cycle. Host line operations keep their request intervals and the order of their AXI ID. A part
that only an order outside these rules fits is reported as an order mismatch, which fails the
test. The exceptions are ``PinWalkLinear`` and ``PinWalkReplayS166``, judged by port order and
request intervals only, and parts with host line operations in the random host mix. The model's
self-tests check that the search accepts a Probe of a later bucket that sees a younger atomic
of its own port, and rejects a Probe that sees a request accepted at or after its response, two
hash operations of one chain out of acceptance order, a request to a head out of order against
its chain, a Probe that misses a store made before its acceptance, and a Probe that sees a
store made after its port's next hash operation was answered.

The issue order of one port's hash operations is kept only within a part. Operations of one
port in two parts, such as two banks of a table or two chains of a table checked per chain, are
not ordered against each other by the check. ``PinOrderCaseUpdateRead`` and
``HashPortOrderRecall`` check that order across two banks themselves, and the litmus tests of
section 8.1 check it on the heads of two chains in two banks. The port waiter tests of section
8.1 search the serial orders of a whole round at once, across banks, with the lines and bump
pointer read back as part of the outcome. The model's self-tests check that this search rejects
the outcomes of design review cases H-1 and H-2 and accepts the orders that keep issue order.

The port-order stress tests join the parts into one order over every chain. Each part must fit
acceptance order, with each store right after the grant of its line. Every operation is then
placed at the earliest cycle that its acceptance, the operation before it in its part and the
previous hash operation of its port allow, and every store at its own cycle. The test fails
when an operation is placed after its response, or when a port's hash-operation responses come
out of issue order. The model's self-tests check that this rejects a Probe that sees a Delete in
effect before a store that an older Probe of the Delete's port returned, and accepts the same
operations when that port holds its Delete until the store.

8.1 Hash Operations
-------------------

The hash tests are listed below. The directed tests run on the small and mid builds unless
stated, and check every response and the final bucket contents against the model.

.. list-table::
   :header-rows: 1
   :widths: 26 50 24

   * - Test
     - Stimulus and expected outcome
     - Covers
   * - ``RandomHash``
     - random Probe, Insert, UpsertAdd, Delete and Atomics from every port mixed with coherent
       traffic on the small, mid, narrow, wide, default and layout builds, with three tables (8- and
       16-byte keys, limits 2 and 3, one region that runs out), checked by the linearizability
       checker, the single-writer invariant and a coherent read-back of every table
     - 7.2, 8, 9, DR-9
   * - ``ResetMidHash``
     - a reset in the middle of hash traffic, then an Atomic and a Probe in the first cycle
       after the credits return
     - 15
   * - ``HashProbeModified``
     - a probe to a bucket an engine holds Modified must downgrade it and return its data
     - 6.2, requirement corner case
   * - ``HashTableFull``, ``TableFullOrder``, ``HashTableFullOrder``, ``HashTableFullRace``
     - inserts into full chains with the bank's overflow region used up or nearly used up,
       TABLE_FULL and the last lines in acceptance order (``TableFullOrder`` on the small and
       wide builds)
     - 8.6, second review case 5, requirement corner case
   * - ``AllocTurnPinHold``
     - a single chain of table 1 in bank 0 with no free line of the region left, at a memory
       latency of 40 cycles (small and mid builds). An UpsertAdd of a stored key, an Insert of
       a new key and a flagged Probe of a key in the first overflow bucket are sent in one
       cycle, then an UNPIN of a line that is not pinned and an Insert into table 7, whose head
       is in bank 0. Every one must be answered as the model gives in acceptance order (HIT,
       TABLE_FULL, HIT with PINNED, ERROR with UNPIN_UNPINNED, INSERTED), and later operations
       of the three ports must still be answered
     - 5.2, 8.6, 10.1
   * - ``AllocTurnTables`` (small and default builds), ``AllocTurnRandom``
     - the same case built independently from the ports, with the UNPIN error read back from
       the log, and a random mix of Probes (a fifth flagged), Inserts, UpsertAdds, Deletes and
       UNPINs from four ports to three tables of chain limit 3 with short overflow regions,
       quotas 0 to 5, memory latency 5 to 80 cycles and response ready 70% of cycles, judged
       by the model and the pin checker and failing on any request left unanswered
     - 5.2, 8.6, 10.1
   * - ``HashTableFullTop``
     - an overflow region whose end passes the top of the line address space, filled in every
       bank to TABLE_FULL, with no line taken at line 0 and the pointers read back
     - 8.6
   * - ``HashOrderFetchedTail``, ``HashOrderUpsert``, ``HashOrderPorts``, ``HashOrderRecall``,
       ``HashOrderTwoTables``, ``HashOrderTwoBanks``, ``HashOrderSameChain``
     - with lines to spare, an older insert or upsert that must fetch or recall its tail and a
       younger one on a resident chain, from one port or from several ports in one cycle, in
       one or two tables and banks: every new bucket sits at the line that acceptance order
       gives, and the next free lines are read back unwritten (``HashOrderPorts`` also on the
       default build)
     - 8.6, 7.2
   * - ``HashOrderNoGap``, ``HashOrderParked``, ``HashOrderLastLines``,
       ``HashOrderLastLineKept``, ``HashOrderCrowd``, ``HashOrderReset``
     - an older operation that ends without a line (EXISTS, free slot, CHAIN_LIMIT, POISON,
       corrupt ``NEXT``), one parked behind a fill or for an entry, the last free lines, twice
       a bank's entries of younger inserts behind a slow recall, and a reset while inserts wait
       for their turn
     - 8.6, 8.7, 15
   * - ``RandomHashStrict``
     - random hash traffic growing chains into the overflow regions, judged by the
       linearizability checker in its strict mode: every table per bank with the real bump
       pointers, the orders of section 7.2 only, every overflow line read back
     - 7.2, 8.6
   * - ``HashPoisonBucket``, ``HashCorruptNext``
     - a poisoned head or chained bucket returns POISON for every operation, never MISS, and logs
       DATA_UNCORR; each kind of corrupt ``NEXT`` returns POISON and logs CORRUPT_CHAIN
     - 8.4, 13.1, requirement corner case
   * - ``HashDoubleBitProbe``
     - a double-bit flip armed through ``RAS_INJECT`` lands in a resident bucket with an
       Insert, then a Probe of a present key, a Probe of a missing key, an Insert and a Delete
       each answer POISON, change nothing and log DATA_UNCORR
     - 8.5, 13.1, 13.3, requirement corner case
   * - ``HashChainLimit``, ``HashVersionWrap``, ``HashSlotReuse``, ``HashOverflowBucket``
     - CHAIN_LIMIT at each limit for both key widths, version and upsert wrap, slot reuse after
       Delete, a new overflow bucket written whole and linked without a memory read of it
     - 8.3 to 8.6
   * - ``HashParkedProbe``
     - with every entry of a bank busy, an UpsertAdd and then a Probe of the same key from one
       port, and the Probe sees the update
     - DR-2
   * - ``HashWayDeadlock`` (waywait build)
     - two inserts whose chains grow into one set with all but two ways locked by fills
     - DR-4
   * - ``HashParkedDeadlock`` (small build)
     - every entry busy with updates whose walks reach lines with parked misses
     - 8.7, second review case 2
   * - ``HashWalkParkedMiss``
     - every entry holds a walk while misses to the walks' second buckets park for lack of an
       entry, and each walk fills its bucket with its own entry
     - 8.7, second review case 2
   * - ``WalkAtomicUpsert``, ``WalkAtomicDelete``, ``WalkAtomicReadUnique``,
       ``WalkAtomicStream``
     - an UpsertAdd or Delete walks onto the first overflow bucket of a three-bucket chain while
       an atomic holds it. A ReadShared or ReadUnique of the bucket from the walking port and a
       second atomic follow 1 to 6 cycles later, or every other port streams atomics on the
       bucket. Every request is answered, the walk as the model gives, and each plain request
       sees the bucket on one side of the walk, in their own acceptance order
       (``WalkAtomicUpsert`` also on the default build)
     - 7.2, 8.7, 9
   * - ``WalkAtomicLivelock``, ``WalkAtomicLivelockDelete``, ``WalkAtomicLivelockUnique``
       (small and default builds)
     - the same case built independently from the ports, with gaps of 0 to 5 cycles: the update
       answered as the model gives, the first atomic seeing the bucket unchanged and the read
       and second atomic seeing it on either side of the walk, and the final chains as the
       model gives
     - 5.2, 7.2, 8.7
   * - ``HashRewriteLimit``
     - the chain limit is rewritten between inserts and the pointers stay, pointers saved and
       restored over APB
     - 8.6, DR-8
   * - ``HashCrossBank``, ``HashChainRace``
     - opposite probe orders in two banks against two inserting ports, and every operation
       type from every port on one chain whose second bucket an engine holds Modified
     - 7.2, DR-9
   * - ``LitmusStoreBufferingFetch``, ``LitmusStoreBufferingRecall``,
       ``LitmusStoreBufferingLock`` (small build)
     - port 0 updates the head of chain X and then probes the head of chain Y in the other
       bank, and port 1 updates Y and then probes X. Both Probes must not miss both updates.
       Each head is missing, Modified in the L1 of port 2 or 3, or behind a walk of port 2 or 3
       whose second bucket misses, and the head updated first is held longer
     - 7.2
   * - ``LitmusMessagePassingFetch``, ``LitmusMessagePassingRecall``,
       ``LitmusMessagePassingLock`` (small build)
     - port 0 updates the head of chain X and then the head of chain Y in the other bank, and
       port 1 probes Y and then X. Port 1 must not see Y's update and miss X's. X's head is
       missing, Modified in the L1 of port 2, or behind a walk of port 2 whose second bucket
       misses
     - 7.2
   * - ``LitmusReadReadFetch``, ``LitmusReadReadRecall``, ``LitmusReadReadLock`` (small
       build)
     - ports 0 and 1 update the heads of chains X and Y in two banks, port 2 probes X and then
       Y, and port 3 probes Y and then X. Ports 2 and 3 must not see the two updates in
       opposite orders. Both heads are missing, Modified in the L1 of the other chain's
       updater, or behind a walk that their own updater sends ahead of its update, and one
       is held longer than the other
     - 7.2
   * - ``HashPortOrderRecall`` (small and default builds)
     - two tables of chain limit 1, key A in a head of bank 0 and key B in a head of bank 1.
       Port 2 holds A's bucket Modified and answers snoops 300 cycles late. Port 0 probes A and
       deletes B 30 cycles later, port 1 probes B 40 cycles after that, and port 2 stores a new
       payload for A once port 1 is answered, if it still owns the bucket. Port 1 answered MISS
       together with port 0's Probe returning that payload fails the test
     - 7.2
   * - ``PortOrderAcrossBanks`` (small and default builds), ``PortOrderRandom``
     - the same case built independently, with port 2 holding its snoop until port 1 is
       answered or nothing is answered for 300 cycles, and rounds of Probes, Deletes,
       UpsertAdds and Inserts from several ports on heads in two banks (two chains in one
       bank too) with owners that store late. Each is judged by a search over serial orders
       that keep every request-to-response interval and each port's issue order
     - 5.7, 7.2
   * - ``PortOrderWaiterChain`` (small and default builds)
     - design review case H-1. Port 2 holds the head of chain Y in bank 1 Modified and
       answers snoops 300 cycles late. Port 1 probes y and deletes x (a resident head of bank
       0 with no holder) about 10 cycles later, port 0 probes x about 10 cycles after that and
       deletes e in another bank (bank 1 on the small build), and port 3 probes e. Once port 3
       is answered, port 2 stores a new payload for y. Six rounds sweep the gaps, and the
       responses, the store and the lines read back must fit a serial order that keeps every
       request-to-response interval and each port's issue order. At least one round must have
       each operation accepted before the one it meets was answered
     - 7.2, requirements (linearizability)
   * - ``PortOrderWaiterInsert`` (small and default builds)
     - the insert form of H-1. Port 1's second operation and port 0's first are Inserts into
       two full heads of one table in bank 0, each needing an overflow line. The heads'
       ``NEXT`` pointers, both new lines and the bank's pointer are read back and judged with
       the responses
     - 7.2, 8.6, requirements (linearizability)
   * - ``PortOrderWaiterPin`` (small and default builds)
     - H-1 with H-5. Port 1 sends a flagged Probe of x and a Delete of x after its Probe of y,
       and port 0 a flagged Probe of x behind them. Pin statuses are judged with the responses
       (PINNED on every HIT, quotas roomy), every pin is removed at the end of a round and one
       more UNPIN must answer ERROR
     - 7.2, 10.1, requirements (linearizability)
   * - ``PortOrderLaterBucket``, ``PortOrderLaterBucketHost`` (small and default builds)
     - design review case H-2. Chain X of limit 2 in bank 0 has its head missing, with its fill
       held 0 to 300 cycles, and its second bucket resident with x's payload 5. Port 0 probes x
       and deletes e in bank 1 one cycle later, port 3 probes e 5 to 40 cycles after that, and
       once port 3 is answered an atomic adds 100 to x's payload (port 4, port 2 on four-port
       builds), or the host rewrites the bucket whole with payload 0x77. Judged as
       ``PortOrderWaiterChain``
     - 7.2, 9, 12, requirements (linearizability)
   * - ``PortOrderChainRecall`` (small and default builds)
     - H-1 at fixed cycles. Port 3 holds head A of a limit-1 table in bank 1 Modified and takes
       snoops from c+400, storing payload 3 at c+395. Port 1 probes A at c and deletes x (bank
       0) at c+20, port 0 probes x at c+40 and deletes y (bank 2, bank 0 on the small build) at
       c+60, and port 2 probes y at c+90. Judged as ``PortOrderWaiterChain``, with every request
       accepted at its planned cycle and the store made before port 1's answer
     - 7.2, requirements (linearizability)
   * - ``PortOrderLaterBucketFill`` (small and default builds)
     - H-2 at fixed cycles. Key k sits in the first overflow bucket B of a limit-2 table whose
       head a clean-invalidate sweep has taken out, memory latency 300. Port 0 probes k and 10
       cycles later deletes y in bank 1, port 2 probes y at c+20, and once port 2 is answered
       port 3 adds 0x100 to k's payload with an atomic. Judged as ``PortOrderWaiterChain``, with
       the Probe still open when the Delete is accepted and the head, not B, read from memory
     - 7.2, 13.5, requirements (linearizability)
   * - ``PortOrderStressLimit1``, ``PortOrderStressLimit4`` (small and default builds)
     - a resident table of chain limit 1 or 4 whose chains never hold more than three keys, so
       none grows a second bucket. A quarter of the ports (two on the small build) read heads
       with ReadShared and ReadUnique, store into payload words of heads held in E or M at
       random times, write back or drop them, send atomics to payload words and some hash
       operations, and hold one snoop answer in ten for 100 to 300 cycles. The other ports keep
       two hash operations queued (Probes of stored and absent keys, one Insert, UpsertAdd or
       Delete in ten), hold their response ready low now and then, and often reuse an ID in
       the cycle after its response. Judged by the order over every chain described above. At
       least 16 requests in flight at once at every such port, 50 ID reuses, and 10 hash
       operations delayed by a later store and 10 by their port's older operation are required
     - 5.2, 5.7, 7.2, requirements (linearizability)
   * - ``HashTableDisabled``, ``DescriptorEnable``
     - a disabled table is refused by the port, an enabled one answered as the model gives
       (``DescriptorEnable`` on the small build, section 8.6)
     - 5.6, 8.1
   * - ``HashSlotMatrix``, ``HashSlotMatrixWide``
     - a chain of four buckets built in memory for each key width, with a free slot holding a
       stale key, reserved header bytes and high occupancy bits set: every key probed, inserted
       again, upserted (once wrapping) and some deleted in the head and in chained buckets,
       free slots taken in walk order, CHAIN_LIMIT for Insert and UpsertAdd, key bytes past an
       8-byte key ignored, a 16-byte key matching in its low half only missing, and the walk
       stopped by a lowered limit
     - 8.3 to 8.5
   * - ``HashBucketHolders``
     - every bucket a walk reads is shared by two ports, exclusive or Modified with a new
       payload before a Probe, UpsertAdd or Delete of a key in the head, second or third
       bucket, from a holder and from a non-holder: a Probe downgrades only unique holders and
       reads the Modified data, an update invalidates every copy of every bucket it reads
     - 6.2 Probe and update rows
   * - ``RefetchAfterWriteBack``, ``PinRefetchAfterWriteBack``
     - a dirty bucket head and a line written by an atomic are evicted while memory holds back
       their write responses, then a Probe, UpsertAdd, Delete, Insert, atomic or PIN of the
       line is not answered until the response is let go, and answers from the data written
       back. The pinned line stays cached while its set is filled again, until its UNPIN
     - 6.1, 7.4, 10.1
   * - ``HashHeadWrap``
     - head buckets that start four lines below the top of the line address space and wrap
       to line 0, with chains grown into the overflow region on both sides of the top
     - 8.2
   * - ``HashIndexWidths``
     - ``LOG2_BUCKETS`` of 0, 1, 7, 16 and 31 with both key widths, every operation landing
       on the head that zlib's CRC-32 selects
     - 8.1, 8.2
   * - ``BumpPointerWrite``
     - a bump pointer written over APB with other bank bits and above 4 GiB, set to the
       bank's last line (one more bucket, then TABLE_FULL), past the region (TABLE_FULL at
       once) and back to the start
     - 8.6, 14.8
   * - ``OverflowUnalignedBase``
     - overflow regions whose base is not a multiple of the bank count, one giving some banks
       two lines and others one, one giving a single bank one line: every bank grows chains
       to TABLE_FULL and its pointer reads as the model holds it throughout
     - 8.6, 14.8
   * - ``PortRequestChecks``
     - opcodes 12 to 15, atomic operations 10 to 15, atomics at every misaligned offset, and
       every hash operation on a table never enabled and one disabled after use: ERROR with
       zero data, the log entry's code, unit, address and info, and no memory access
     - 5.6, 14.7
   * - ``MissPairs``
     - an Atomic and a Probe that both miss in one bank at gaps of 0 to 12 cycles
     - 4 (data-slot reservation)
   * - ``ProbeHitLatency``, ``ProbeThroughput`` (performance build)
     - unloaded resident probe hit within 18 cycles, and at least 3.0 probes per cycle from
       every port on a resident table of single-bucket chains
     - 16
   * - ``ProbeThroughputOwners``, ``PinnedLatencyOwners`` (performance build)
     - ``ProbeThroughput`` and ``PinnedLatency`` with port 0 holding one line of every bank
       outside the table in E, granted by ReadUnique before the measurement and still held in E
       at the end
     - 16
   * - ``ProbeThroughputDenseOwners`` (performance build)
     - ``ProbeThroughput`` with every port holding 16 lines outside the table in E, granted by
       ReadShared with no other holder, one in every set of every bank, and still held in E at
       the end
     - 16
   * - ``ProbeLoadLimit4``, ``PinnedLoadLimit4`` (default build)
     - the section 16 load on the default build: memory latency 20, table 3 with 8-byte keys
       and 512 heads holding 1,024 keys, at most three per head, every head resident, every port
       sending a Probe of a stored key whenever it has a free ID, and the rate counted over 1,500
       cycles after 300 cycles of warm-up. The table's chain limit is 4, with an overflow region
       of 64 lines that no Probe uses. The pinned variant first pins 32 heads, and then 3% of
       each port's requests are Probes of their keys or ReadShareds of them dropped at once with
       an Evict, each within 160 cycles
     - 16
   * - ``PinnedLoadLimit1`` (default build, seeds 2 and 23)
     - the pinned variant with chain limit 1, eight rounds per seed. Both seeds are known issues
     - 16
   * - ``ProbeLoadHeldSets``, ``PinnedLoadHeldSets`` (default build)
     - the load with chain limit 1 after the ports read 256 lines with ReadUnique, one in each
       of sets 0 to 31 of every bank, line i by port i mod 16, all held in E
     - 16
   * - ``PinnedLoadHeldBanks`` (default build, seeds 7 and 24)
     - the pinned variant while port 0 holds one line of every bank in E, eight rounds per seed.
       Seed 24 is a known issue
     - 16

The litmus tests run six rounds, each on fresh chains, and every update in them is an
UpsertAdd, Insert or Delete of a key in the head. The gaps between the ports and the delays vary
with the seed. Memory holds back the read of a missing line, or the owning L1 its snoop answer,
for 90 to 239 cycles on the chain held longer and for up to 29 cycles on the other. The answers
of a round must equal those of a serial order on the reference model that keeps each port's
issue order and places every request within its request-to-response interval. At least one
round must show a younger operation of a port in effect before the port's older one was
answered: a Probe that missed an update answered before the older operation, or an update that
another port's Probe saw and that Probe answered before the older operation. Each round is then
judged in acceptance order like every other directed hash test. The litmus table's chain limit
is 2, and a port holds its younger hash operations behind an operation on such a chain until it
settles, so no round can meet the reach check. The nine litmus jobs are listed as known issues
for that check alone.

8.2 Pins and Partitions
-----------------------

The pin tests are listed below, on the small and mid builds unless a build is named. In every
one the pin checker follows each request through the reference model in acceptance order and
judges each PIN, UNPIN and pin flag. A line counts as pinned from the first response that pinned
it until the UNPIN of its last reference is accepted. In that time the memory masters must not
read it or write it back, and no L1 copy of it may be invalidated unless an open request
takes the line. At the end every reference is removed one UNPIN at a time: the last
one of each line answers OK, one more answers ERROR, and the error counters equal the model's.

.. list-table::
   :header-rows: 1
   :widths: 26 50 24

   * - Test
     - Stimulus and expected outcome
     - Covers
   * - ``PinHitMiss``
     - PIN of a resident line reads no memory, PIN of a missing line reads it once, and both
       stay while their sets are refilled twice over
     - 6.2, 10.1
   * - ``PinSetLimit``
     - ``NUM_WAYS`` - 2 pinned lines in a set, then PIN and pin flag of another line refused,
       more references on a pinned line accepted, and misses still served by the two free ways
     - 10.1
   * - ``PinQuota``
     - quota exhaustion and release, a quota per bank, a quota lowered below the count, and a
       quota of zero refusing PIN and the pin flags of ReadShared and ReadUnique
     - 10.1, 14.5
   * - ``PinTableFull`` (mid)
     - 256 pinned lines in one bank, then a further line refused, an entry freed and reused
     - 10.1
   * - ``PinCountSaturated`` (small, long list)
     - 65535 PINs of one line from every port at full rate, the next refused below the quota,
       then every reference removed at full rate and one more UNPIN answered ERROR
     - 10.1
   * - ``UnpinErrors``
     - UNPIN of a missing, a resident unpinned and a pinned line from an engine with no count,
       with the error counters, the bank's log entries (line address, sending port) and the
       interrupt status
     - 10.1, 14.7
   * - ``CrossEngineUnpin``
     - UNPIN of another engine's line from an engine with and without a count in the bank,
       repeated 24 times without any count drifting
     - 10.1, DR-5
   * - ``PinnedReadShared``
     - ReadShared with the pin flag of a line no one holds, and every ReadShared of a pinned
       line, granted S, also after a Downgrade; ReadUnique with the pin flag granted E and
       pinned; a refused flag leaves the grant unchanged
     - 6.2 pinned column, 10.1, DR-11
   * - ``PinFlagProbe``
     - Probe with the pin flag that hits in a head, hits in a chained bucket (only that bucket
       is pinned), misses (status NONE) and is refused by a quota (HIT with REFUSED)
     - 8.5, 10.1
   * - ``UnpinAtVictimChoice``
     - a set with all but two ways pinned, a miss to the set and an UNPIN of one of its lines
       accepted at offsets of -6 to +6 cycles, and the pinned lines never leave
     - 10.1, requirement corner case
   * - ``PinningProbeVictim``
     - a Probe with the pin flag and a miss whose only candidate victim is the probed bucket,
       at offsets of -5 to +5 cycles, and the pin never lands on a line being evicted
     - 8.7, second review case 3
   * - ``WayWaitPinned``
     - all but two ways of a set pinned and both others held by fills, an Atomic to the set
       waits for a way and completes when one fill is let go while the other is held
     - 7.2, second review case 4
   * - ``PinFlagIgnored``
     - the pin flag set on Upgrade, WriteBack, Evict, Insert, UpsertAdd, Delete, Atomic and
       UNPIN pins nothing and reports NONE. Random hash traffic also sets it on every
       operation but Probe.
     - 3.2, 5.3
   * - ``PinReset``
     - a reset with PINs, UNPINs and a flagged read in flight, then a PIN in the first cycle
       after reset refused by the reset quota, UNPINs of lines pinned before answered ERROR,
       and pins accepted again once the quotas are written
     - 10.1, 15
   * - ``PinRandomMain``, ``PinRandomHash``
     - PINs, UNPINs and pin flags mixed into random coherent and hash traffic under random
       quotas, with one quota changed in mid-run, and Probes with the pin flag of a table that
       nothing updates
     - 10.1, 7.2
   * - ``PinRandomSerial``, ``PinRandomHashSerial``
     - as above with one PIN, UNPIN or pin flag in flight per bank, so pins are held across
       random traffic without depending on the order of waiting pin requests
     - 10.1
   * - ``PinOrderQuotaFetch``, ``PinOrderFlagFetch``, ``PinOrderFlagRecall``,
       ``PinOrderProbeFetch``, ``PinOrderProbeMiss``
     - an older PIN, flagged read or flagged Probe that must wait for a fill or a late snoop
       answer, and a younger PIN of a resident line from the same engine one below its quota:
       outcomes in acceptance order, with the reverse order as a control
     - 7.2, 10.1
   * - ``PinOrderUnpinFetch``, ``PinOrderUnpinLocked``
     - a fetched PIN and a younger UNPIN of the same engine at its quota, and an UNPIN held
       behind a line lock ahead of a younger PIN
     - 7.2, 10.1
   * - ``PinOrderSetLimit``, ``PinOrderOneCycle``, ``PinOrderVictimWait``,
       ``PinOrderTableFull`` (mid)
     - the set limit decided in acceptance order (one port, or two ports in one cycle), a
       fetched PIN whose victim younger PINs of the set wait on, and the last pin table entry
       taken by a fetched PIN
     - 7.2, 10.1
   * - ``PinWaiterProbeUpdate``, ``PinWaiterProbeDelete``, ``PinWaiterProbeInsert``,
       ``PinWaiterModified``, ``PinWaiterFlagRead``, ``PinWaiterWriteBack``,
       ``PinWaiterParkedUpdate``, ``PinWaiterAtomic``
     - a PIN of a chain's second bucket held back behind a fetched PIN, then a plain Probe of a
       key in that bucket and the same port's update of the key, with the bucket held Modified,
       a flagged ReadShared as the waiter, or a write-back, another port's update or an atomic
       queued between: the Probe answers as in acceptance order
     - 7.2, 10.1, requirements (issue order)
   * - ``PinWalkRandom``, ``PinWalkLinear``
     - flagged and plain Probes, inserts, upserts, deletes, PINs and UNPINs of bucket lines on a
       few full chains, judged by the pin checker and by the linearizability check with the
       orders of section 7.2 (``PinWalkRandom``) or with port order and request intervals
       only (``PinWalkLinear``)
     - 7.2, 10.1
   * - ``PinBlockedAtomic``, ``PinBlockedFlagUnique``, ``PinBlockedWriteBack``,
       ``PinBlockedQueued``
     - a pin request to a chain's second bucket held back behind a fetched PIN, a write to the
       bucket waiting behind it (an atomic behind a ReadShared or ReadUnique with the pin flag,
       a write-back behind a flagged ReadShared, or an atomic behind a plain ReadShared queued
       on a PIN), then a plain Probe of a key in the bucket and the same port's UpsertAdd of
       the key: the responses, the reads and the final chain must fit one order that keeps
       port issue order and the request intervals, so the Probe must not see the UpsertAdd
     - 10.1, requirements (issue order)
   * - ``PinPassAtomic``, ``PinPassUnpinAtomic``, ``PinPassWriteBack``,
       ``PinPassHostWrite``
     - a PIN or UNPIN of a chain's second bucket held back behind a PIN whose read memory
       holds, then an atomic add to a payload word of the bucket, a write-back of it from an
       engine that holds it Modified, or a full-line host write of it: the writer must be
       answered while the read is still held, with the old value, the final bucket and the
       final chain of acceptance order
     - 10.1
   * - ``PinWaitFlagShared``, ``PinWaitFlagUnique``
     - a ReadShared or ReadUnique with the pin flag held back in the same way, then an atomic
       add to the bucket from another engine: the atomic must be answered after the flagged
       read, which returns the bucket from before the add
     - 10.1
   * - ``PinPassProbe``, ``PinPassProbeQueued``
     - a PIN of the bucket held back in the same way, with or without another engine's plain
       ReadShared of it waiting behind the PIN, then a plain Probe of a key in the bucket: the
       Probe must be answered while the read is still held, with the reference model's result
       and payload, and the queued ReadShared returns the unchanged bucket
     - 10.1
   * - ``PinWalkReplayS166`` (mid, seed 166)
     - the chains of ``PinWalkRandom`` with seed 166 and the requests that bank 0 saw in
       that run (a case file of the test inputs): those accepted before the window are sent
       one at a time, those in the window at their original spacing; judged as
       ``PinWalkLinear``
     - 10.1, requirements (issue order)
   * - ``PinOrderStress``
     - three tables with chains built at their limits of two, three and four buckets, two
       heads per bank, so every bucket sits in a few sets. Every port mixes plain and flagged
       Probes, Inserts, UpsertAdds and Deletes of the chains' keys with PINs and UNPINs of the
       later buckets, PINs of missing lines of the same banks (which hold back the bank's pin
       turn), atomics to the later buckets' payload words, and flagged ReadShared and
       ReadUnique of them followed by a store and a WriteBack or an Evict. Quotas of 3 and 6 on
       half of the ports. Every hash response, atomic, bucket read and store and the final
       chains must fit one of the orders of section 7.2, with each table checked per bank.
       A cycle limit bounds the traffic
     - 7.2, 8.7, 9, 10.1, requirements (linearizability, pinned lines)
   * - ``PinOrderStressHash``
     - ``PinOrderStress`` without atomics and bucket reads and writes. Acceptance order must
       also be a valid serial order of every chain
     - 7.2, 10.1
   * - ``PinOrderProbeAtomic``
     - the chains of ``PinOrderStress``, all missing. One port sends a plain Probe of a key in
       the third bucket of a four-bucket chain and one cycle later an atomic add to that key's
       payload word. The atomic must be accepted before the Probe's response, and either order
       of the two is accepted
     - 7.2, 9
   * - ``PinOrderProbeWaitAtomic``
     - as ``PinOrderProbeAtomic``, with the atomic sent after the Probe's response. The Probe
       must answer with the payload from before the add
     - 5.7, 7.2, 9
   * - ``PinOrderCaseS183``
     - ``PinOrderStress`` seed 183 reduced (small build, steps in a case file). A flagged
       ReadShared of a chain's second bucket waits for the pin turn behind a PIN of a missing
       line, a plain Probe of the chain's head from the same port is answered meanwhile, and a
       Delete of a key in the second bucket, accepted after that answer, takes effect before the
       read. The case must reach that order, and the history is judged as in ``PinOrderStress``
     - 7.2, 10.1
   * - ``PinOrderCaseS185``
     - ``PinOrderStress`` seed 185 reduced (small build, steps in a case file). Port 3 probes
       a key in chain X's second bucket, owned by port 1, while X's head is missing, and then a
       key in chain Y's resident head. Port 1 stores to the first key's payload once the second
       Probe is answered. The first Probe must be answered before the second and must not
       return the stored value, and a store, when port 1 still owns the line, must follow the
       first Probe's answer. Judged as in ``PinOrderStress``
     - 5.4, 7.2
   * - ``PinOrderCaseHandBack``
     - the chains of ``PinOrderStress`` (small build, steps in a case file). A plain Probe waits
       at a chain's second bucket behind an atomic, which waits behind a flagged ReadShared held
       back by the pin turn, and the same port's UpsertAdd of the Probe's key follows a cycle
       later. The Probe must answer with the bucket from before the UpsertAdd. Judged as in
       ``PinOrderStress``
     - 7.2, 10.1
   * - ``PinOrderCaseUpdateRead``
     - the chains of ``PinOrderStress`` (small build, steps in a case file). Port 3 probes a
       key in chain X's second bucket, owned by port 1, and then deletes a key in the head of
       chain Y in the other bank, whose two buckets are resident. Port 2 probes the deleted key,
       and port 1 stores to the first key once port 2 is answered, if it still owns the bucket.
       The Delete must answer HIT. Port 2 answered MISS together with a first Probe that returns
       the store would mean that the Delete took effect before its port's older Probe. The test
       checks that order itself, because the linearizability check judges each bank on its own
     - 7.2
   * - ``PinOrderCaseVictimFollower``
     - ``PinOrderStressHash`` seed 183 reduced (small build, steps in a case file). Eight lines
       of no table fill the set of a chain's head, a Probe of the missing head evicts the first
       of them, a ReadShared of that line waits for the eviction, and a Delete of the chain
       waits behind it on the same entry. A second ReadShared of the line follows the Delete,
       and a third one is sent while the Delete walks. No request to a line other than the
       walk's head may join the walk's list, nor the list of an entry that a walker waits to
       take over (``a_walk_list_head``, ``a_walker_list_line``). Judged as in
       ``PinOrderStress``
     - 7.2, 8.7
   * - ``PartitionClasses``
     - class masks restrict victims, widening is counted as ``PART_WIDENED`` when no way
       qualifies
     - 10.2

The pin pass tests judge the rule that a request does not wait from the ports alone. Memory
holds the read of the first PIN's line, so the bank's pin turn and every pin request behind it
are held back, and the bench releases that read as soon as the passing request is answered, or
after 250 cycles. A passing request must be answered no later than the cycle of the release,
and the first PIN and the held-back pin request must both still be open when it is accepted.
The values are judged before the timing, against the serial hash-table model over card memory
applied in acceptance order.

8.3 Atomics
-----------

The atomic tests are listed below, on the small and mid builds.

.. list-table::
   :header-rows: 1
   :widths: 26 50 24

   * - Test
     - Stimulus and expected outcome
     - Covers
   * - ``AtomicOperations``
     - every operation of section 4.2 with edge operands, CAS match and mismatch, old value and
       memory checked against the model
     - 4.2, 9
   * - ``AtomicSameLine``
     - two atomics adding 1 from two ports a cycle apart, and back-to-back atomics and upserts
       from many ports on one line, against the model's sum
     - DR-1
   * - ``AtomicHeldLine``
     - an atomic on a line held by L1s (every copy invalidated, the requester's too) and on a
       missing line (fetched, granted to no L1)
     - 6.2, 9
   * - ``AtomicPoison``
     - a poisoned word returns POISON with old value zero and is not written
     - 9
   * - ``AtomicWordPoison``
     - a double-bit flip injected into a line write poisons word 0, and one injected into an
       atomic's write of word 6 poisons word 4: every operation on a poisoned word answers
       POISON with old value zero and logs ``DATA_UNCORR``, and every operation on the other
       words answers as the model gives
     - 9, 13.3

8.4 Host Port
-------------

The host-port tests are listed below. The host master is the AXI master of cocotbext-axi.

.. list-table::
   :header-rows: 1
   :widths: 26 50 24

   * - Test
     - Stimulus and expected outcome
     - Covers
   * - ``HostReadModified``
     - a host read of a line held Modified returns the owner's data and leaves the owner in S,
       a line held E is downgraded too, and a narrow read of one word of a Modified line
     - 6.2 host rows, 12
   * - ``HostWriteShared``
     - full and partial host writes to a line shared by several engines invalidate every copy
       before the write response, and the engines then read the new data
     - 6.2 host rows, 12
   * - ``HostVisibleAtResponse``
     - an engine read sent in the cycle after a host write response sees the write, for full
       and partial writes to held, resident and missing lines
     - 7.2, 12
   * - ``HostPartialModified``
     - a partial write with sparse strobes merges into a line held Modified
     - 12
   * - ``HostWriteAllocate``
     - a full-line write to a missing line allocates without a fetch, a partial one fetches
       once and merges, and both lines reach memory when evicted
     - 12
   * - ``HostWriteBackHazard``
     - a host read and a partial host write of a line whose write-back response is held see
       the engine's data, and no fetch of the line passes the write
     - 7.4, 12
   * - ``HostFullTable``
     - host writes and reads of one bank while every transaction entry waits on a slow memory
       complete in order per ID with the right data
     - 12
   * - ``HostSameIdOrder``
     - writes with one ID take effect in order, on one line and across two lines while the
       owner of the first holds off its Invalidate
     - 7.2, 12
   * - ``HostPoison``
     - reads of a poisoned line answer SLVERR on every beat that holds a poisoned word, a write
       of a whole word clears it, a partial write does not
     - 12, 13.1
   * - ``HostPartitionClass``
     - the host allocates in its own class, widening counted as ``PART_WIDENED``
     - 10.2, 12
   * - ``HostFixedBurst``
     - FIXED bursts answered SLVERR, their write data dropped, each logged as
       ``IO_FIXED_BURST``
     - 12, 14.7
   * - ``HostPinnedWrite``, ``HostPinnedBucket``
     - full-line and partial host writes to a pinned line or bucket keep the line cached and
       its pin count unchanged, and later reads and Probes see the host's data
     - 10.1, 12, requirement corner case
   * - ``HostRandom`` (small, mid, default)
     - random host bursts from five IDs beside random engine traffic on the same lines, then
       every line the host wrote read back
     - 7.2, 12
   * - ``HostHotLines`` (small), ``HostBackpressure`` (mid)
     - random host and engine traffic on six lines with up to three host writes in flight per
       line, and random traffic with slow host and engine channels
     - 7.2, 12
   * - ``HostResetMidDma``
     - reset twice while host bursts and engine requests are in flight, then a write and a
       read queued during reset start in the first cycle after it
     - 15
   * - ``HostMixReadInserts``, ``HostMixBucketWrite``, ``HostMixPartialUpsert``,
       ``HostMixFullUpsert``, ``HostMixAtomicWord``
     - host reads of heads beside inserts, whole bucket images written over dirty, Modified or
       uncached heads, partial and whole writes beside upserts, inserts and deletes of the
       bucket's keys, and host writes beside atomics on one word; responses and final lines
       must fit one order that the rules of sections 7.2 and 12 allow
     - 7.2, 9, 12
   * - ``HostMixPartialReads``
     - host reads of one byte to a whole line of heads, narrow and full width, half of them in
       the header, beside inserts and upserts of their keys
     - 7.2, 12
   * - ``HostMixChainWrites``
     - host writes of a head's ``NEXT`` bytes (zero, a line of the bank's part of the region,
       or a corrupt pointer), whole bucket images and payload words written into overflow
       lines, and partial reads of both, beside inserts that link overflow buckets, upserts,
       probes and deletes of the chain (14 per port); checked one bank at a time with the real
       bump pointer. At least 3 host line operations must meet an engine operation on their line
     - 8.4, 8.6, 12
   * - ``HostMixPoisonBucket``
     - a head filled with every word poisoned, cleared word by word by host writes and then by
       a whole image while engines probe, insert and upsert its keys; partial host reads answer
       SLVERR on exactly the beats that hold a poisoned word
     - 8.4, 12, 13.1
   * - ``HostMixResetMid``
     - reset while engines update four heads and the host writes and reads them; a host write
       and a Probe queued in reset are sent from the first cycle after it (OKAY, and ERROR for
       the table that reset disabled), and a second round of the traffic must fit one order
       over the lines as memory kept them
     - 12, 15
   * - ``HostMixRandom``
     - host bursts from three IDs beside random hash operations, atomics and coherent traffic
       from every port, with whole and partial reads (header bytes included) and FIXED bursts
       in the mix, judged by the linearizability search with host line operations
     - 7.2, 12
   * - ``HostMixRandomChains`` (small, and mid in the long list)
     - the mix of ``HostMixRandom`` with the host also writing ``NEXT`` bytes of heads (zero,
       a reserved line of the head's chain, or a pointer made corrupt by its low bits, its
       bank or its region), header bytes and whole images into heads, whole images and single
       words into overflow lines, and reading overflow lines in parts, with one reserved line
       per table and bank poisoned at the start; both tables judged one bank at a time with
       the real bump pointer, and every overflow line read back at the end
     - 7.2, 8.4, 8.6, 12, 13.1

In ``HostMixRandomChains`` each bank's part of an overflow region begins with lines reserved
for the host, one for each overflow bucket a chain may hold, and the bump pointer is written
past them over APB before the traffic starts. The rest of the part holds half as many lines, so
some banks answer TABLE_FULL. A valid pointer that the host writes leads only to a later
reserved line of the same head. The host therefore never builds a loop, never makes two
chains share a bucket and never links a line that the bump pointer has not reached, because
the specification states no outcome for those cases. Single words are written only into
overflow lines that were not poisoned, since the testbench memory keeps poison per line and
a partly poisoned line written back would return poisoned whole.

8.5 RAS and Maintenance
-----------------------

The RAS and maintenance tests are listed below.

.. list-table::
   :header-rows: 1
   :widths: 26 50 24

   * - Test
     - Stimulus and expected outcome
     - Covers
   * - ``SweepCleanRange``, ``SweepInvalidateRange``, ``SweepCleanInvalidateRange``,
       ``SweepCleanTable``, ``SweepInvalidateTable``, ``SweepCleanInvalidateTable``
     - one sweep by range or by table over lines in every state, with neighbours just outside
       the scope: memory and L1s as the sweep model gives, no write outside the scope or under
       an invalidate, and every line read back
     - 13.4
   * - ``SweepPinned``
     - sweeps over pinned lines keep them, count them in ``MAINT_PINNED_COUNT`` and
       ``PINNED_IN_SWEEP`` and report the address of one
     - 13.4, 14.6
   * - ``SweepEvictionHeld``, ``SweepFillVictim``
     - a clean racing an eviction whose write is held by address backpressure and then by a
       held response, and an invalidate racing a fill that waits for its victim: DONE only
       after the write or the fill is handled
     - 13.5, second review case 6
   * - ``SweepWriteResponseBurst``
     - a clean of six dirty lines of one bank, three behind each memory master, with every
       write response held and then let go at one edge: DONE only after all six, memory holds
       every line and every line stays cached
     - 13.5
   * - ``CleanDirtyEvict``
     - a clean whose write response is held, the line written again and forced out: never two
       writes of the line outstanding, and memory ends with the second value
     - 7.4, 13.5, DR-6
   * - ``SweepStartBusy``
     - a START while BUSY is ignored, DONE set once, ``irq`` follows ``MAINT_DONE``, and a
       start with no operation touches no line
     - 13.4, 14.6, 14.9
   * - ``SweepResetMid``
     - reset while a sweep is BUSY and an injection armed, then the registers read their reset
       values and a request is served in the cycle after the first credit
     - 15
   * - ``TagErrors``
     - tag errors on lines held E, M and shared, dirty and clean with no holder and pinned,
       logged as ``TAG_UNCORR`` or ``TAG_PARITY`` as the line's use gives
     - 13.2, DR-7
   * - ``StateErrorSingle``, ``StateErrorDouble``
     - state errors corrected, or uncorrectable with every L1 copy recalled before the request
       is served and the line treated as dirty
     - 13.2, DR-7
   * - ``InjectionTargets``
     - every target and kind of ``RAS_INJECT``: the code, unit, status bits, ``irq`` and the
       ARM bit
     - 13.3, 14.6
   * - ``ScrubSingleBit``, ``ScrubQueueFull``
     - a corrected line is scrubbed so later reads log nothing, and more corrected lines than
       the scrub queue holds
     - 13.1
   * - ``RandomSweeps`` (small, mid)
     - sweeps one after another beside random main-path traffic with evictions and
       back-invalidations, each checked against the sweep model at DONE
     - 13.4, 13.5
   * - ``SweepScopes``
     - ranges with ``END`` equal to and below ``START`` touch nothing, byte addresses with low
       bits set are taken as their lines, a range above 4 GiB, a table of one head bucket with
       an overflow region in every bank, a table with no overflow region, and ``OP`` 0 by
       table, each judged by the sweep model
     - 13.4, 14.6
   * - ``SweepCleanWriteBackFull``
     - a clean of a line that a slow port holds Modified while misses fill the bank's
       write-back buffer with dirty victims: memory holds the port's store at DONE, the port
       holds the line Shared, a later ReadShared snoops no port, and the line's eviction keeps
       the store
     - 6.1, 13.4, 13.5
   * - ``SweepCleanWbFull`` (small and default builds), ``SweepCleanRandom``
     - the same case built independently, and random clean sweeps of small ranges under
       engine traffic with owners that answer late and a slow write channel, checking memory
       at each DONE against the model and flagging a second snoop of a port that has already
       answered for the same grant
     - 6.1, 13.4, 13.5
   * - ``ScrubReaders``
     - a single-bit error in word 0 found by an atomic, a Probe, an eviction and a clean
       sweep, each logged once and answered corrected, atomics on other words logging
       nothing, and no further event once the line is scrubbed or written to memory
     - 9, 13.1
   * - ``ScrubPoisonedWord``
     - a line with a corrected word 0 and a poisoned word 4: the first read logs both codes,
       the scrub keeps word 4 poisoned, the next read logs ``DATA_UNCORR`` alone, and the
       eviction writes the line with ``WUSER``
     - 13.1, 11.3
   * - ``ScrubLockedLine``
     - the scrub of a line queued by a ReadShared meets a ReadUnique that holds the line while
       an Invalidate is answered late, and is done after it
     - 13.1
   * - ``InjectionReplace``
     - ``RAS_INJECT`` rewritten while armed replaces the setting, and a bank the build does not
       have corrupts nothing and stays armed until a write of zero
     - 13.3, 14.6
   * - ``StateFindersSingle``, ``StateFindersDouble``
     - a state entry corrupted with one and with two flips is found by an atomic, a Probe, an
       Evict, a WriteBack, an Upgrade, a ReadUnique and a PIN: one event each, and with two
       flips every L1 copy recalled first (the Upgrade answered with data) and the line
       written to memory on eviction
     - 13.2
   * - ``SweepTopClean``, ``SweepTopInvalidate``, ``SweepTopCleanInvalidate``
     - a table sweep whose overflow region starts three lines per bank below the top of the
       line address space and is eight lines per bank long. Lines in every state at the top,
       including line 2\ :sup:`34` - 1, are cleaned or dropped as the operation says, and the
       lines at the bottom of the space that a wrapped end would reach, and the line below the
       region, are left untouched. Runs in the main list on the small and mid builds
     - 8.6, 13.4
   * - ``SweepTopHeads``
     - a clean-invalidate by table whose four head buckets start two lines below the top, so
       two of them are lines 0 and 1. All four heads and the overflow region are written back
       and dropped, and the lines just past both ends of the head array are left untouched
     - 8.2, 13.4
   * - ``SweepTopInserts``
     - inserts build a chain of three buckets in every bank, whose two overflow buckets are the
       bank's last two lines below the top. A clean-invalidate by table writes every head and
       overflow bucket to memory as the hash model holds it and no line outside the scope, and
       every key then probes HIT from buckets read again from memory
     - 8.6, 13.4

8.6 Registers
-------------

The register tests run in the main list on the small build, with ``RegisterMap`` and
``ErrorBurst`` also on the default build and ``ErrorCodes`` and ``PartitionClasses`` also on the
mid build (``dv/tests/test_regs.py``). They drive the APB slave
through cocotbext-apb and check a register model written from the map. The tests are listed
below. The model's self-tests also check the register header against the map of the
specification (``dv/model/test_reg_header.py``).

.. list-table::
   :header-rows: 1
   :widths: 26 50 24

   * - Test
     - Stimulus and expected outcome
     - Covers
   * - ``RegisterMap``
     - reset values, walking patterns on every read-write field, read-only registers, PSLVERR
       on unmapped, misaligned and partial-strobe accesses, STATUS.READY timing and an access
       held across a reset
     - 14.1 to 14.6, 15
   * - ``ErrorCodes``
     - every error code that the engine ports and memory masters raise, with the log fields,
       counters, interrupt status, ``irq`` and write-one-to-clear
     - 5.6, 14.7, 14.9
   * - ``ErrorBurst``
     - the same fault on every port in one cycle: log order, overflow count and refill
     - 14.7
   * - ``MemWriteErrorBurst``
     - sixteen write responses with SLVERR released together on both masters: every
       ``MEM_WRITE`` counted, and each either logged with its line or counted in
       ``ERR_LOG_OVERFLOW`` (small and mid, ``dv/tests/test_error_counts.py``)
     - 11.3, 14.7
   * - ``WidenedWithLookupErrors``
     - a miss of a port whose class mask is empty meets a corrected state entry, then a damaged
       tag, and ``PART_WIDENED`` is counted beside ``STATE_CORRECTED`` and ``TAG_UNCORR``
       (small and mid)
     - 10.2, 13.2, 14.7
   * - ``DescriptorEnable``
     - hash operations to a disabled table refused with ``TABLE_DISABLED``, the same table
       enabled and answered as the model gives, also after a key width change, a PIN refused
       under the reset quota and an aligned Atomic answered with its old value
     - 5.6, 8.1, 10.1
   * - ``PartitionClasses``
     - partition masks and requester classes, widening on an empty mask and eviction within a
       one-way mask
     - 10.2

8.7 Prefetcher
--------------

The prefetch tests are listed below, on the performance build unless stated.

.. list-table::
   :header-rows: 1
   :widths: 26 50 24

   * - Test
     - Stimulus and expected outcome
     - Covers
   * - ``PrefetchScan``, ``PrefetchScanDescending``
     - four engines scan with the prefetcher off, on with distance 0 and on with distance 6;
       nothing is read ahead when off, most later demands hit, every prefetch lies within the
       distance and no line is read twice
     - 11.4
   * - ``PrefetchResetMidScan``
     - a reset while prefetch reads are outstanding
     - 15
   * - ``PrefetchPromotion``
     - a demand read merged into a prefetch held behind steady demand misses completes within
       a bound derived from the memory latency and the queue, while a second stream's prefetch
       that waited longer in the same bank for the same master is still held
     - DR-3
   * - ``PrefetchStreamingOn``, ``PrefetchStreamingOff``
     - the streaming target with the prefetcher on and off
     - 16
   * - ``PrefetchRandom`` (mid and wide)
     - random main traffic while two ports scan with the prefetcher on
     - 7.2
   * - ``PrefetchStreamRules`` (small and mid)
     - ascending and descending scans with strides of one to three lines, ten runs
       interleaved past the eight streams, a stride of four that confirms nothing, and reads
       behind and far ahead of a stream: every prefetch within ``DISTANCE`` of an earlier
       demand read, no line prefetched twice while its stream lives
     - 11.4
   * - ``PrefetchDisableMidScan`` (small and mid)
     - ``ENABLE`` cleared in a confirmed scan stops prefetching, set again it needs two new
       demand reads before the first prefetch, and ``DISTANCE`` 0 prefetches nothing
     - 11.4, 14.5
   * - ``PrefetchReadError`` (small and mid)
     - lines ahead of a scan answer SLVERR: each is installed with every word poisoned,
       whether prefetched or read on demand, and each failed read is one ``MEM_READ``
     - 11.3, 11.4
   * - ``PrefetchWriteBackHeld`` (small and mid)
     - a dirty line ahead of a confirmed scan is evicted while memory holds back its write
       response: it is not read until the response is let go, and then read once on demand
     - 7.4, 11.4
   * - ``PrefetchClassWay`` (small and mid)
     - the prefetcher's class may evict one way and the engines' class every other, every
       engine way of a set is held by one port, and two scans prefetch into that set: the
       port is never snooped and no victim choice widens
     - 10.2, 11.4, 14.4

8.8 Saturation
--------------

The saturation test runs on the performance build with a resident table of single-bucket
chains. Every port probes random keys with all credits in use while some ports also read and
probe pinned buckets with ReadShared. It must sustain at least 3.0 probes per cycle over the
measurement window, and no read or probe of a pinned line may take more than 160 cycles from
acceptance to its first response beat (DR-11, DR-12). ``PinnedLatency`` pins two heads per bank,
sends one probe in eight to them and has four ports read them with ReadShared and drop them.
It reports the worst first and last response beat of those requests and the probe rate.

Three further rates are measured on the performance build with every port sending its whole
list at once, each over the cycles from the first acceptance to the last response. Every
response is still checked against the model. The flagged-Probe and UpsertAdd rates may not fall
below the figures stated for the RTL before the hash turn, 0.333 and 0.305 per cycle, and the
PIN and UNPIN rate has no floor. ``FlagProbeThroughputQueued`` and ``UpsertThroughputQueued``
run the first and third on the default build with 120 requests per port, at most two of each
port waiting to be sent and quotas of 64, and keep the same floors.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Traffic and rate
   * - ``FlagProbeThroughput``
     - Probes with the pin flag of random keys of a resident table of single-bucket chains,
       three in four stored, each hit followed by an UNPIN of its head from the same port;
       flagged Probes per cycle
   * - ``PinUnpinThroughput``
     - PIN then UNPIN of one line, over and over from every port, with one PIN in four of a
       line not yet cached; PINs and UNPINs per cycle
   * - ``UpsertThroughput``
     - UpsertAdd of random deltas to random stored keys of the resident table, judged by the
       linearizability check with an order of section 7.2 required to fit; UpsertAdds per
       cycle

9 Design-Review Coverage
========================

The findings of the architecture review and of the second review, and the tests, proofs and
model runs that cover each of them, are listed in the Ivrea-L2 Design Review, sections 1 and 2.

10 Proofs
=========

The proofs run in SymbiYosys on single units at small sizes. Each drives the unit's ports with
free inputs under the rules of its neighbours, resets it in the first cycle and lets reset
return in any later cycle. A proof is complete when k-induction or PDR shows the property in
every reachable state. A task that fails, ends undecided or passes its time limit fails its
make target. ``make formal-ci`` runs in CI and holds every complete proof at the smallest
size at which it is made: the crossbar's integrity and head-of-line bound, its order and age
bound at one message credit, the transaction table's locks with the check that fails without
the lock rule, and the pin table's counts. ``make formal`` runs every proof below, adding the
crossbar at two beat and two message credits and the covers. The bound checkers assert the
same properties in every simulation (``iv_xbar_chk``, ``iv_mshr_chk`` and ``iv_pin_chk``).

The crossbar is proved with two engine ports and the host port into two banks. Each requester
holds up to two beats (two beat credits), one message of one or two beats (one message
credit) or up to two such messages (two message credits), and the crossbar is sized for that
many messages per requester. The transaction table is proved with four entries, eight ways, twelve
replay slots and four line addresses, so that requests meet on one line. The pin table is
proved with two engine ports, four ways, four table entries and 2-bit counts. The proofs and
the result each one must reach are listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 14 24 22

   * - Property
     - Target
     - Engine
     - Required result
   * - Crossbar: every message reaches its bank once, in its requester's order, beats
       contiguous (``integrity``)
     - ``formal-ci``
     - PDR
     - complete
   * - Crossbar: at most one ready cycle without a beat while a bank has work (``hol``)
     - ``formal-ci``
     - k-induction, depth 4
     - complete
   * - Crossbar: delivery in acceptance order, one message credit (``order_one``)
     - ``formal-ci``
     - k-induction, depth 4
     - complete
   * - Crossbar: first beat within 5 ready cycles of the enqueue, one message credit
       (``age_one``)
     - ``formal-ci``
     - k-induction, depth 4
     - complete
   * - Crossbar: delivery in acceptance order, two beat credits (``order``)
     - ``formal``
     - k-induction, depth 4
     - complete
   * - Crossbar: first beat within 6 ready cycles, two beat credits (``age``)
     - ``formal``
     - k-induction, depth 2
     - complete
   * - Crossbar: acceptance order, two message credits (``order_msg``)
     - ``formal``
     - k-induction, depth 4
     - complete
   * - Crossbar: first beat within 11 ready cycles, two message credits (``age_msg``)
     - ``formal``
     - k-induction, depth 2
     - complete
   * - Crossbar: a watched message waits the full bound, and a second watched message
       arrives after the first (``age_reach``, ``order_reach``, two beat credits)
     - ``formal``
     - cover, depth 16
     - both reached
   * - Transaction table: no two entries lock one line, as line or victim, and no two hold
       a chain lock on one line; a lock is held from its allocation while its entry is busy,
       its wait list is filled or a walk holds its chain, and keeps its line (``locks``)
     - ``formal-ci``
     - k-induction, depth 2
     - complete
   * - Transaction table: the same assertions with the lock rule dropped (``broken``)
     - ``formal-ci``
     - BMC, depth 5
     - a counterexample, as it must
   * - Transaction table: two line locks, a line lock beside a victim lock, two chain locks,
       both conversions, a conversion matching its own lock, and a release while two other
       locks are held are reachable (``reach``)
     - ``formal``
     - cover, depth 8
     - all 7 reached
   * - Pin table: no count underflow or overflow, engine counts equal entry counts, a line's
       count equals its pins minus unpins (``counts``)
     - ``formal-ci``
     - k-induction, depth 8
     - complete
   * - Pin table: each of the six refusal causes, and an UNPIN that writes its entry, are
       reachable (``reach``)
     - ``formal``
     - cover, depth 12
     - all 7 reached
   * - Overflow allocation order (architecture document, section 7.4) (``turns``), with its
       covers (``reach``)
     - ``formal-alloc``
     - k-induction, depth 10, and cover, depth 16
     - complete, every cover reached

The age bound counts the cycles in which the bank is ready, from the cycle after the enqueue
to the delivery of the message's first beat. It equals the beats that the credits allow ahead
of a message, plus one cycle to load the output register.

The transaction table environment is the decide stage, under the rules below. Completions,
snoop outcomes, memory traffic and wait-list commands are free in every cycle.

* Every command names the line of the flit in the decide stage.
* An allocation takes a free entry (``free_valid``, ``free_entry``), converts its token's own
  entry when that entry is locked, no longer busy and serves the flit's line, or converts a
  walk's own entry, which holds the walk's chain lock.
* At an allocation no entry other than the one taken reports a lock or chain lock on the line
  (``lock_match``, ``chain_match``).
* A victim line differs from the allocated line and is held by no other entry, as a line or
  as a victim, because the victim is chosen among unlocked ways and every line lock locks its
  way.

The conversion and victim rules read the table's state, because the bank meets them through
its replay order and its tags, which lie outside the unit.

Bucket pass locks and kept bucket locks are not covered by the proof. Their exclusivity rests
on the order of a walk's passes, which is decided outside the table, and it is asserted in
simulation by ``iv_mshr_chk``.

10.1 Refactor Proofs
--------------------

A refactor that must not change behaviour is proved equivalent to the revision before it by
``make formal-refactor`` (not in CI). Each row of ``formal/refactor/refactors.tsv`` names the
refactor, its base and head revisions and its proofs. Both revisions are extracted, and each
proof matches the nets that keep their names and must prove every match. A failed, unproved or
missing proof fails the target. ``REFACTOR=NAME`` runs one row. The rows are listed below.

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - Row
     - Refactor
     - Proofs
   * - ``secded``
     - every data beat encoded by one shared SECDED beat encoder
     - the bank's atomic, data, hash and host units and the scrub unit, each alone with the
       small build's parameters and the RAM wrappers as black boxes
   * - ``split``
     - the decide stage and the transaction table split into child modules
     - ``split_iv_bank_decide`` and ``split_iv_mshr``, at the small build's parameters
   * - ``bank-split``
     - the bank's merges moved into two children
     - ``split_iv_bank_BUILD`` for every build of the build table, with bank index 0

In the ``split`` table proof the write-back buffer (``iv_mshr_wb``) and the replay RAM wrapper
are black boxes on both sides and are turned into ports. Their inputs must then be proved
equal and their outputs are shared by both sides. This cut is sound only because the split left
these modules alone, so the proof stops unless ``iv_mshr_wb.sv``, ``iv_pkg.sv`` and the common
wrappers are the same files in both revisions, and it checks the RAM's parameters. Arrays are
read as registers on both sides, because the split passes some entry arrays to children through
ports, which would otherwise give the two sides different names and reset models for the same
state.

In the ``bank-split`` row, ``iv_bank_merge`` merges the responses and the directory commits and
steers the snoop data ready, and ``iv_bank_late`` merges the late data-array rewrites and the
ends of atomics and host merges. The target fills every proof of the row from the template
``formal/refactor/split_iv_bank.ys.in``, whose ``@PARAMS@`` becomes the build's parameters from
``builds.txt``, so the proofs differ in nothing else. A harness (``iv_bank_ports``) opens the
bank's crossbar interface into ports, because the bank hands that interface to two children
with different modports.

Each ``bank-split`` proof flattens the bank's own logic and the two new children. The 18 other
units that the bank instantiates are cut out at their ports, because a full flattening of the
bank at the small build does not finish within 40 minutes. The hierarchy is kept through
elaboration, these units are then turned into black boxes on both sides, and their inputs must
be proved equal while their outputs are shared. This cut is sound only while every cut unit is
elaborated the same way in both revisions, so the proof stops unless every file other than
``iv_bank.sv``, ``bank.f`` and the two new children is the same, unless the bank's local
parameters and the parameter lists of all 18 cut instances are the same text, and unless the
same 18 cells are cut on both sides.

11 Deliberate Faults
====================

Each row of ``dv/mutants/mutants.tsv`` is a one-line fault in the RTL, given as the old and the
new text of the line and the test that must catch it. The lines are drawn with ``shuf`` by
``dv/mutants/draw.py``, half in control logic, and the fault of each line is the first operator
of a fixed list that applies, starting at a place set by the line number. A line that a test
must be shown to reach can be named instead of drawn, and its fault still comes from the same
operator list, except for a fault reported from outside the table, which keeps the reported
text. Rows are only ever appended. A row leaves the table only when its fault does not
build or its line is gone, and a row whose line changes keeps its fault on the new text.
``dv/mutants/run.py`` applies each fault to a copy of the tree and runs the row's test there. A
failing test or a tripped cycle watchdog kills the fault, but a build error or a wall-clock
time-out does not. Each test that the table names also runs once on an unmodified copy in the
same run, and a failure counts as a kill only when that run passed. A row whose test is a known
issue counts as survived. A row whose fault has no effect is proved equivalent with eqy
(``formal/mutants``), and at most two survivors are waived, each with its reason in
``dv/mutants/waivers.tsv``.

``make ci`` runs the whole table after its other checks, ``MUTANT_JOBS`` rows at a time (four
unless set), and each row is one check. It fails on every survivor that is not waived, every
build error and every row whose line is gone. The run ends with one line that counts the rows
caught, proved equivalent, waived and survived, the build errors, the lines gone and other
failures (time-outs and proofs that did not finish). The CI summary repeats that line and fails
when it is missing.

The columns of the table are listed below.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Column
     - Content
   * - ``id``
     - ``M`` and a number, never reused
   * - ``unit``
     - the unit whose share holds the row
   * - ``kind``
     - ``control`` or ``data``, as the draw classes the line
   * - ``file``, ``line``
     - the RTL file and the line number of the fault
   * - ``operator``
     - the operator of the fixed list that made the fault
   * - ``old``, ``new``
     - the whole line before and after the fault
   * - ``test``
     - ``top:BUILD-TEST-sSEED`` for a top-level job, ``unit:FILE_LIST`` for a SystemVerilog
       unit bench, ``cocotb:BENCH-PARAMETERS-TEST-sSEED`` for a cocotb unit job, or
       ``eqy:FILE`` for an equivalence proof

The rows per unit are listed below.

.. list-table::
   :header-rows: 1
   :widths: 16 12 12 60

   * - Unit
     - Control
     - Data
     - Lines drawn from
   * - bank
     - 34
     - 28
     - the bank, transaction entries, write-back buffer, pin turns
   * - xbar
     - 2
     - 3
     - snoop path, crossbar top, request order by age (``iv_xbar_req``)
   * - dir
     - 4
     - 2
     - directory update and snoop collection (``iv_dir``)
   * - port
     - 2
     - 4
     - request buffer, acceptance, credits and request IDs (``iv_port_accept``)
   * - pin
     - 2
     - 3
     - pin table and reference counts (``iv_pin``)
   * - mem
     - 5
     - 5
     - memory masters, write path, prefetcher, read table (``iv_mem_rd_table``)
   * - hash
     - 2
     - 2
     - hash decision, update and overflow allocation
   * - ras
     - 5
     - 3
     - scrubbing, injection, sweeps, SECDED encoder
   * - io
     - 2
     - 2
     - host read and write paths
   * - csr
     - 3
     - 2
     - registers, error log and sweep scope
   * - Total
     - 61
     - 54
     - 115 rows

11.1 Named Rows and Their Tests
-------------------------------

Rows M99 to M114 were drawn from single files so that they land on the logic named in the
table above. M113 and M114 were named rather than drawn, because the draw from the read table
missed the promotion. M113 is the line that clears a waiting read's prefetch mark when a demand
joins it, and it is run against ``PrefetchPromotion``. That test queues a second stream's
prefetch in the same bank for the same master ahead of the joined one, because a joined
prefetch that is already offered to the master is raised on its own, so the read is raised only
through the mark that M113 breaks. M114 is the line that turns a descending stream's step into
a forward distance, which no ascending stream uses, and it is run against
``PrefetchScanDescending``. That test reads every AXI read address and requires at least half
of the demands after training to find their line already read, every prefetch to lie at most
``DISTANCE`` lines below an earlier demand, and a line below the end of each run to have been
prefetched.

M150 was named rather than drawn, to show that a checker assertion alone fails a job. It sets
the unused entries of the directory's busy mask, which no logic of the bank reads, so only the
snoop checker's ``a_busy_matches`` can see it. Its test is ``ReadSharedOwner`` on the small
build, whose four transaction entries leave twelve bits unused.

Rows M115 to M118 were drawn from the replay and wait lists (``iv_mshr_lists``). M117 makes an
entry's way-list busy flag read the lock list of another entry. The real flag is set only while
its list is filled, so the fault only adds a spurious busy state: entry e (from 1 up) of an
N-entry table looks taken while a replay from the lock list of entry N-e is in flight. The
entry is then not counted free, and a prefetch decided in that window is dropped although four
entries are free, which the interface specification (section 11.4) does not allow. The
``pf_room`` variant of the bank bench builds this case and is the row's test.

Rows M119 to M121 were named rather than drawn, on the lines that hand a walk's bucket back to
the parked hash operations of its chain. M119 keeps the free slot of a walk that hands its
bucket back, and the transaction table checker's hand-back assertion catches it in the bank
bench's ``pin_gap`` variant. M120 sends a request that meets a walk's later-bucket lock to the
walk's own list and every other locked request to the resource list, which the checker's
walk-list assertion catches in the base bench. M121 restarts a walk that hands back at a wrong
line, and the memory checker's read ID assertion catches it in ``PinBlockedAtomic`` on small.

Rows M122 and M123 were named rather than drawn, on the lines that bound a sweep's scope at the
top of the line address space. M122 turns the bank's compare of a range that runs through the
top of the line space into that of a plain range, so such a range is empty. M123 cuts an
overflow end that passes the top to line 2\ :sup:`34` - 1 instead of the top, so that line
leaves the scope. ``SweepTopClean`` on the small build catches both, M123 through the line at
the top, which an L1 still holds exclusive after the clean.

Row M124 was named rather than drawn, on the walker flag of the lock lists that sends a victim
waiter to the resource list when a walk will take its entry over. Its fault inverts the flag as
it is stored. Its test is ``RandomHashStrict`` seed 625 on small (long list), whose cycle
watchdog ends the run with no response for 20,000 cycles when the fault is applied.

Row M155 was named rather than drawn, to show that the order checks catch two hash operations
of one chain taking effect out of acceptance order. Its fault reduces the match of an older hash
operation parked on a walk's bucket from any slot to every slot, so a walk almost never hands
the bucket back and a younger update of the chain overtakes the parked operation.
``PinOrderCaseHandBack`` on small catches it through the linearizability check alone: the plain
Probe, accepted a cycle before its own port's UpsertAdd of the same key, waits behind the atomic
and answers with the UpsertAdd's version and payload, and no order fits. The random stress
tests are not used for this row, because their traffic rarely parks an older operation of the
same key on a walk's bucket.

Row M156 was named rather than drawn, on the line added for a request that follows a victim
waiter onto the list of an entry that a walker waits to take over. Its fault turns the line
compare of that rule, so such a follower joins the list behind the walker again.
``PinOrderCaseVictimFollower`` on small catches it through the transaction table checker's
``a_walker_list_line``.

Rows M157 to M159 were named rather than drawn, on the error event queue and the memory masters'
ready in reset. M159 counts a dropped event under every code but its own, which ``tb_err_queue``
catches. M157 raises ``bready`` whenever the response queue has room, so also during the
initialization sweep, which ``MastersQuietInSweep`` on small catches. M158 subtracts the
count-only events from the log overflow step, which ``MemWriteErrorBurst`` on small catches.

Row M160 is a fault reported from outside the table, with its reported text rather than one of
the operators. It drops the reset of the data operation in the bank's B5 stage, so that an
operation held there when the reset starts is still held through the reset and passes to B6
in the first cycle after it. In that cycle the bank takes the data array's output, read during
the reset at the array's first row, as that operation's read, and logs an error when the row
holds no valid code. ``ResetMidRead`` on small catches it: from a random initial state, the
reset that meets the ReadShared hit in B5 is followed by two ``DATA_UNCORR`` events. The fault
is not seen from a start in unknown values, where the held operation's read is unknown.

Rows M95, M97 and M98 break the pass rules of the interface specification (section 10.1), and
each is run against a pin pass test on the small build. M97 makes the bank treat a WriteBack
or an atomic as a request that must wait for a held-back PIN or UNPIN to its line.
``PinPassAtomic`` catches it because the atomic is answered only after the held read is
released. M98 marks a held-back PIN as a request that writers wait for and a flagged ReadShared
or ReadUnique as one they may pass. ``PinWaitFlagShared`` catches it because the flagged
ReadShared, accepted ahead of the atomic, returns the bucket with the atomic's add. M95 inverts
the blocked mark of a request parked on a line. ``PinPassProbeQueued`` catches it because the
plain Probe then waits behind the ReadShared queued on the held-back PIN. ``PinPassProbe``,
which has no queued request, does not.

Row M86 inverts the plain Probe's pass mark. The bank bench does not reach it, because the
hand-back does not read that mark, so its test is ``PinWalkRandom`` seed 161 on small, whose
pin-turn progress assertion fires with the fault applied.

11.2 Equivalent Rows and Waivers
--------------------------------

The rows whose fault has no effect are proved equivalent on single units, three of them at
reduced sizes. They are listed below.

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Row
     - Fault
     - Proof
   * - M55
     - a loop bound one past the last entry in the transaction table's release loop
     - ``formal/mutants/M55.eqy``, the transaction table at 8 ways and 4 entries, with the
       write-back buffer and the wait lists cut at their ports because the fault changes only
       ``iv_mshr.sv``. The inputs of a cut child are still compared
   * - M63
     - the sweep step's done code recoded from 0 to 3
     - ``formal/mutants/M63.eqy``, the sweep step and the sweep unit joined, at 2 banks,
       8 ways, 4 entries and 16 sets
   * - M112
     - a loop pass past the last slot of the read table, which selects nothing
     - ``formal/mutants/M112.eqy``, the read table at its shipped size
   * - M118
     - a loop pass one list past the last when a list is appended, which writes nothing
     - ``formal/mutants/M118.eqy``, the list unit at two entries (seven lists) and four replay
       slots, with the replay RAM and the launch arbiter cut at their ports

The two waived rows and their reasons are listed below.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Row
     - Reason
   * - M19
     - The fault sets the reset value of a free entry's set index to all ones. That value only
       decides which lock releases can arm the entry's empty way-wait list. Allocation writes
       the set before any waiter joins, and an early wake only makes a waiter look up its set
       and park again, so every response and the order of requests to one line are kept.
   * - M27
     - The fault starts the request buffer's slot loop at index -1. The out-of-range select of
       that pass reads X, so its condition takes no slot and the offered beat is unchanged in
       simulation. eqy does not prove it on the request buffer alone at its default sizes
       (eight banks and four slots), because its model lets the X select take either value,
       and eight partitions of the offered beat stay unproved.
