# Ivrea-L2

Ivrea-L2 is an inclusive, directory-based coherent L2 cache for up to sixteen query-engine L1
caches, written in SystemVerilog. The default build holds 2 MiB in eight banks of 256 sets by
16 ways, with 16 transaction entries per bank and two 256-bit AXI4 memory masters. The full
design also walks hash-table buckets inside the cache, pins lines with reference counts,
performs 64-bit atomics and serves host DMA. This is release 1.0 (the `VERSION` register
reads 0x00010000), and it builds every unit: the coherent main path, the hash engine with
atomics, the pin table, the host DMA port, scrubbing, error injection and sweeps, the
prefetcher and the registers. What it does not yet meet is listed under Known issues.

```
   engine ports 0..15                          host AXI4 slave     APB
  req  rsp  snp  snpr                            (iv_io)         (iv_csr) --> irq
   |    ^    ^    |                                 |               |
 +-v----+----+----v---------------------------+     |          configuration,
 |        iv_port x16: credits, IDs, CRC      |     |          error log
 +-----+-------------------^--------^---------+     |
       |                   |        |               |
 +-----v-------------------+--------+---------------v-+
 |  iv_xbar: request xbar (acceptance order),         |
 |           response xbar, snoop path                |
 +-----+-------------------^--------^-----------------+
       |                   |        |
 +-----v-------------------+--------+--------------+
 |  iv_bank x8: pipeline, tag/state/data arrays,   |
 |  iv_mshr (locks, write-back buffer), iv_dir,    |
 |  hash engine, iv_pin, iv_ras (scrub, sweeps)    |
 +-----+-------------------^-----------------------+
       |                   |
 +-----v-------------------+-----+
 |  iv_mem: interleave, fills,   |
 |  write-backs                  |
 +-----+---------------------+---+
       |                     |
   AXI4 master 0        AXI4 master 1      (card memory)
```

## Features in this release

- Sixteen engine ports with credits, 32 request IDs each, protocol checks with local ERROR
  answers, descriptor lookup and the two-stage CRC-32 bucket address. Each port returns the
  answers of its hash operations in issue order and every other answer as it arrives, and
  lets a hash operation take effect only once no older one of the port may still take effect
  late (an older one that recalls an L1 owner holds back the younger ones until it settles).
  A Probe that its port has not yet cleared reads a resident, unowned bucket anyway and guards
  the line until it is cleared, so it takes effect at its clear without a second pass, and
  later Probes of the line read it behind the guard.
- Request and response crossbars that deliver to each bank in global acceptance order, and a
  separate snoop path with multicast.
- Banks with tag (parity), state (SECDED) and data (SECDED per 64 bits, poison) arrays,
  pseudo-LRU replacement within the requester's partition class, transaction entries with line
  locks, ordered wait lists and merging of secondary misses, per-set way-wait lists, and an
  eight-line write-back buffer ordered against re-fetches.
- A MESI directory per bank with snoop issue and collection, back-invalidation of victims, the
  write-back race, and snoops held until earlier grants to that port are delivered.
- Two AXI4 memory masters with line interleave, demand-before-prefetch ordering, per-entry fill
  buffers and the WUSER poison bit, accepting no transfer until initialization is done.
- APB registers: descriptors, partition masks, requester classes, quotas, the error log with
  per-code counters and overflow count, and the interrupt. Every error event is counted, also
  when a unit raises them faster than one per cycle, and an event that misses the log counts
  in the overflow count.
- A hash engine in every bank: Probe, Insert, UpsertAdd and Delete on 8- and 16-byte-key
  tables, chain walks up to the table's depth limit recirculated at issue, parallel key compare
  on both bucket beats, POISON on uncorrectable words and corrupt chain pointers, updates under a
  chain lock on the head and a pass lock on each rewritten bucket, L1 copies recalled first,
  version and upsert wrap, and new overflow buckets taken from per-bank bump pointers, written
  whole and then linked. Inserts and upserts are held near the end of a region, behind a held
  one of any table, and a walk that needs a new bucket waits until every older insert and
  upsert of its bank has taken its line or been answered, so TABLE_FULL and the buckets taken
  both follow acceptance order.
  An overflow region whose end passes the top of the line address space ends there.
- 64-bit atomics (ADD, AND, OR, XOR, SWAP, CAS, SMIN, SMAX, UMIN, UMAX) under a transaction
  entry, with every L1 copy invalidated first and POISON on an uncorrectable word.
- An eight-stream scan prefetcher in the memory unit, ascending and descending, with its
  distance from `PF_CTRL`. Prefetches enter the bank at the lowest priority, are dropped when
  the line is present or locked or fewer than four entries are free, and a demand request that
  joins one raises it to demand priority.
- A pin table in every bank (256 entries of 16-bit counts): PIN, UNPIN, and the pin flag on
  ReadShared, ReadUnique and Probe, with per-engine quotas charged to the sending engine, every
  refusal case, two unpinned ways kept in every set, pinned ways skipped by victim choice, and
  a ReadShared that pins granted S. A flagged Probe locks each bucket it reads until it is
  rejected or pinned. Each bank decides its pin requests one at a time in acceptance order,
  and hash operations on one chain keep acceptance order beside that pin turn: a walk hands a
  bucket back to every older hash operation parked there, also one held behind a pin request,
  and then starts its walk again from the chain's head.
- An I/O-coherent host DMA slave (AXI4, 256 bits): INCR and WRAP bursts of any size with
  strobes split into line operations, per-ID write order, responses in acceptance order, FIXED
  answered SLVERR. Host reads snoop a dirty owner and allocate in the host's class, host writes
  invalidate every L1 copy, full-line writes allocate without a fetch, partial writes merge in
  the bank under the line lock, and a whole-word write clears poison. Pinned lines stay pinned.
- RAS: a four-line scrub queue per bank that rewrites corrected lines in place, error injection
  into the data, tag or state array of one bank through `RAS_INJECT`, tag and state error
  handling (an uncorrectable state recalls the line from every port first), and clean,
  invalidate and clean-invalidate sweeps by address range or by table that complete only after
  the write-backs and fills in flight for lines in scope, keep pinned lines and report them.
  A table sweep covers a head array that passes the top of the line address space, continuing
  at line 0, and an overflow region up to the top.

The specification is `doc/interface.rst`, the microarchitecture `doc/architecture.rst`, the
review record `doc/design_review.rst` and the test plan `doc/test_plan.rst`. Software sees the
registers through `include/iv_l2_regs.h`, which the reference model's self-tests check
against the specification's register map.

## Build and test

The test command is `make ci`, which `.ci/run` calls after installing the Python packages of
`dv/requirements.txt`. It runs six checks: lint, elaboration, `make test`, `make formal-ci`,
`make coverage-ci` and the whole fault table (`make mutants`). The top-level list, the other
checks and the coverage jobs under Verilator start together, the fault table follows the
top-level list, and the coverage report comes last. The run ends with one line of passed and
failed checks, and `.ci/run` ends it with a failure after `CI_TIMEOUT` seconds (6,000 unless
set). The targets run from the repository root.

| Target          | What it runs                                                               |
|-----------------|----------------------------------------------------------------------------|
| `make lint`     | the format of every RTL and checker file (`rtl/lint/format.flags`; `make format` rewrites them), Verilator `-Wall` and slang on the default, performance, layout and small builds, and on the pin table alone |
| `make elab`     | elaboration of the whole design, refusing latches, loops and bad nets      |
| `make test`     | the CI lists: every top-level test of the main list once, on the smallest build it runs on, with every target measurement and one seed of each random test; every SystemVerilog unit bench; every cocotb unit test once; the reference model's self-tests; assertions on |
| `make test-full`| the main and long top-level lists, every unit bench job and the model's self-tests (not in CI) |
| `make formal-ci`| every complete proof at its smallest size: crossbar integrity and head-of-line bound, crossbar order and arbitration bound at one message credit, transaction-table line locks, pin-table counts |
| `make formal`   | every SymbiYosys proof: `make formal-ci`, the crossbar at two beat and two message credits, and the covers of the crossbar, transaction table and pin table (not in CI) |
| `make formal-refactor` | proofs that the modules a refactor changed equal their earlier revision (not in CI) |
| `make mutants`  | the deliberate faults of `dv/mutants/mutants.tsv` (deliberate test bugs), each on a copy, caught by its test (which must pass on an unmodified copy) or proved equivalent with eqy; `MUTANT_JOBS` rows at a time, 4 unless set; ends with a line of counts |
| `make coverage-ci` | line and branch coverage of the CI list's jobs under Verilator on the small and waywait builds, failing under 90% of lines or branches, and the test plan's cover points merged with those of `make test-top`'s run, failing on a missed bin that the test plan does not exclude |
| `make coverage` | the same for the main list on every build, or on the builds that `COVERAGE_BUILDS` names with the other builds' jobs in the simulator only, with the cover points of a `make test-full` run merged when `COVER_POINTS_FROM` names its folder (not in CI) |
| `make model`    | the protocol and pipeline models in rumur (not in CI)                      |
| `make synth`, `make pnr` | synthesis of the default build, layout of the layout build (not in CI) |
| `make gate-sim` | the layout build's synthesized netlist in the simulator: one top-level test, and the reset test from unknown values (not in CI) |
| `make synth-ports` | synthesis of the layout build with the banks kept, failing on any bank port with logic on both sides (not in CI, about 10 to 25 minutes) |
| `make synth-worst` | the ten worst registers of a written netlist by ideal clocks and no wire estimate, with the cells and largest fan-out of each path (not in CI) |
| `make pnr-flow` | the layout alone, on the last layout synthesis netlist (not in CI) |
| `make pnr-equiv`, `make synth-equiv` | the routed or synthesized layout netlist proved equal to the RTL in one job (not in CI) |
| `make pnr-equiv-units`, `make synth-equiv-units` | the same, unit by unit: each bank against its RTL and the top with the banks as boxes; `make synth-layout-units` first writes the synthesis stages that guide each unit's proof (not in CI) |

The simulator, synthesis, layout and equivalence tools, their versions and the step each one
runs are described in `tools/README.rst`. Every build is defined once, in `builds.txt`, which the
`Makefile` and the top-level test runners read. The four shipped builds (default, performance,
layout and small) are linted, and the other rows are sizes that only the
top-level tests run.

The top-level testbench models each card-memory port with an AXI4 slave built on the AXI
channel sinks and sources of cocotbext-axi (AR, AW and W sinks, R and B sources). The package's
own RAM model (`AxiRam`) takes one read burst at a time and answers it at once, so it can neither
keep many reads outstanding nor hold them for the 60-cycle latency. The testbench keeps that part
itself: every read is answered 60 cycles after its address with any number outstanding, with
optional latency jitter, backpressure on every channel, interleaved read bursts, read and write
error responses, held transfers and per-master statistics.

## Measured results

The results below were measured by the make target named in each row, on the performance build
(16 ports, 8 banks, 16 ways, 16 entries, 32 sets) unless stated. The RTL of this revision is
that of commit 692a4c6, its synthesis settings those of commit d7bdfde and its layout settings
those of commit 15c8a6b, and later commits change only documents, so the synthesis, layout and
gate-level rows of commit d7bdfde describe this revision. The simulation rows were measured on
the RTL of commit 692a4c6 with `make test`'s list run alone (`dv/run_top.py --list ci`).

| Result                                          | Make target     | Measured                 | Required                 |
|-------------------------------------------------|-----------------|--------------------------|--------------------------|
| Unloaded read hit, first data beat              | `make test`     | 13 cycles                | at most 14 cycles        |
| Unloaded resident probe hit                     | `make test`     | 17 cycles                | at most 18 cycles        |
| Probe throughput, all ports, resident table     | `make test`     | 3.21 probes per cycle    | at least 3.0 per cycle   |
| Streaming misses, 60-cycle memory, victims in L1s | `make test`   | 99.8% of 64 B per cycle  | at least 90%             |
| Streaming, prefetcher on and off                | `make test`     | 95.9% and 99.7%          | at least 90%             |
| Misses outstanding at once (default build)      | `make test`     | 128                      | 128                      |
| Worst read or probe of a pinned line, saturated | `make test`     | 69 cycles at 2.86 probes per cycle | at most 160 cycles |
| The same two with one line of every bank held in E by an L1 | `make test` | 3.21 probes per cycle; worst pinned access 72 cycles at 2.81 probes per cycle | 3.0 per cycle, at most 160 cycles |
| Probe throughput with a line in E in every set of every bank | `make test` | 3.21 probes per cycle | at least 3.0 per cycle |
| Section 16 load on the default build (memory latency 20, 1,024 keys in 512 heads, 1,500 cycles after 300 of warm-up) | `make test` | chain limit 4: 3.75 probes per cycle, and with 32 pinned heads 3.26 with a worst pinned access of 119 cycles; ports holding one line of each of sets 0 to 31 of every bank in E: 3.75, and 3.27 with a worst of 95 cycles; chain limit 1 with pinned heads, eight rounds: seed 2 a pinned ReadShared of 187 cycles in round 6 (3.27 to 3.55 probes per cycle); port 0 holding one line of every bank in E, eight rounds: seed 7 3.10 to 3.48 with a worst of 126 cycles. Seeds 23 and 24 run in `make test-full` only and were not run on this RTL; on commit e8174ca seed 23 gave 2.927 probes per cycle in round 1 (worst access 129 cycles) and seed 24 a pinned ReadShared of 187 cycles in round 6. Seeds 2, 23 and 24 are known issues | at least 3.0 per cycle, at most 160 cycles |
| Flagged-Probe throughput, every hit unpinned    | `make test`     | 0.225 flagged Probes per cycle; default build, two requests waiting per port: 0.253 on seed 231 (known issues; seeds 232 and 233 were not run on this RTL) | at least 0.333, the figure stated before the hash turn |
| PIN and UNPIN throughput, one PIN in four missing | `make test`   | 0.437 PINs and UNPINs per cycle | none set |
| UpsertAdd throughput, single-bucket chains      | `make test`     | 0.206 UpsertAdds per cycle; default build, two requests waiting per port: 0.222 on seed 231 (known issues; seeds 232 and 233 were not run on this RTL) | at least 0.305, the figure stated before the hash turn |
| Line and branch coverage, CI list               | `make coverage-ci` | 99.51% of lines (4480 of 4502) and 98.42% of branches (1748 of 1776), run by `.ci/run` on commit 76e21e8: the CI list's jobs of the small and waywait builds under Verilator (245 jobs), with the cover points of the CI list's simulator jobs merged, 24 cover points and none with a missed bin beyond the two bins that the test plan excludes (section 6.3) | 90% each |
| Line and branch coverage, main list             | `make coverage` | commit 8edf83e: 99.52% of lines (4119 of 4139) and 98.76% of branches (1596 of 1616) from 410 main-list jobs under Verilator on the small, mid and layout builds (`COVERAGE_BUILDS="small mid layout"`; the 29 jobs of the other builds run in the simulator only); with the cover points of that revision's `make test-full` run merged, 24 cover points and none with a missed bin; 3,621 s at three jobs per build | 90% each |
| Deliberate faults caught                        | `make mutants`  | 119 rows, run by `.ci/run` on commit 76e21e8 at 4 jobs: 113 caught, 4 proved equivalent with eqy (3 at reduced sizes), 2 waived with reasons, none survived, no build error and no line gone | at most 2 waived |
| Crossbar order and arbitration bound, unit proof | `make formal-ci`, `make formal` | complete by k-induction: acceptance order, first beat within 5, 6 and 11 ready cycles at one message, two beat and two message credits | complete proof |
| Line-lock exclusivity and lock hold, unit proof | `make formal-ci` | complete by k-induction at 4 entries and 8 ways | complete proof |
| Pin count underflow, unit proof                 | `make formal-ci` | complete by k-induction at depth 8, with 2 ports, 4 ways, 4 entries and 2-bit counts; 196 s on a shared machine | complete proof |
| Every proof of `make formal`                   | `make formal`   | on the RTL of commit 692a4c6: the crossbar, transaction-table and pin-table proofs and their covers all passed, and the planted broken lock variant fails as it must; about 3 min beside the layout run | complete proofs |
| Protocol and pipeline models                   | `make model`    | on commit b3c1799, whose models and their inputs are unchanged since: the one-line protocol model (9,732,698 states, 127 s), the two-line model (4,567,676 states, 70 s) and the pipeline model (293,216 states, 21 s) pass, and the three planted-fault variants each give their counterexample; 7 min 37 s beside `make test-full` | no invariant or liveness failure |
| Overflow allocation order, unit proof           | `make formal-alloc` | proved by induction at 4 entries | complete proof |
| Split of the decide stage and transaction table | `make formal-refactor` | 8,257 and 8,875 matches, all proved, at the small build's sizes | complete proof |
| Split of the bank's result merges | `make formal-refactor` | proved at all eight builds from one script template (36,244 to 42,974 matches each), 9 min 9 s | complete proof |
| Refactors of this release, one row at a time   | `make formal-refactor REFACTOR=NAME` | every proof passed, at the small build's sizes unless its file sets others: `fifo-head` with the hash unit's recirculation queue (3 proofs, 8 min 31 s), `hash-opcode` (4 proofs, 3 min 0 s), `init-reset` (k-induction from a harness that holds reset in the first cycle and sweeps the bank's 256 sets, 2 min 3 s), `bank-literals` (7 proofs, 20 min 50 s), `literals` (13 proofs, 25 min) and `stage-counts`, the hash unit's read stages and the issue stage's pass count written from their named stage counts (2 proofs, 10 min 24 s); a planted change in a scratch copy made the new proofs of `fifo-head`, `hash-opcode` and `init-reset` and two proof forms of `literals` fail. The whole target was not run on this revision | complete proof |
| Bank timing at 2.5 ns, slow corner              | `make synth-unit` | on a revision before the bank port registers, layout estimate met in every bank build (0, +3 and +12 ps for default, layout and small; small +5 ps on the pin-order change before its two later fixes); ideal clocks -386.8, -215.0 and -162.2 ps | 2.5 ns |
| Memory unit, prefetcher stream update           | `make synth-unit` | +5 ps by the layout estimate, +63.7 ps with ideal clocks | 2.5 ns |
| Bank ports with logic on both sides, layout build with the banks kept | `make synth-ports` | on the RTL of commit f254a4a: 0 of 8,290 bank pins (801 in fourteen buses before the port registers); layout estimate -31 ps, on three two-cell paths from a register to a bank port (the prefetch offer into a bank, a bank's response beat and request ready toward the crossbar, -19.8 to -22.4 ps); -308.1 ps with ideal clocks, from a bank's lookup valid to the replay-list RAM write enables (36 cells); 325 s at a 6.6 GB peak | none, 2.5 ns |
| Worst registers by ideal clocks, layout build   | `make synth-worst` | commit 8edf83e, banks kept, no wire estimate: worst +240.3 ps (41 cells, fan-out 51, the same with wide nets buffered), from a write-back buffer valid of bank 1 to its replay-list RAM write enables, no path over the period; 418 s at a 3.2 GB peak on a loaded machine | 2.5 ns |
| Full-size synthesis, default build              | `make synth`    | commit d7bdfde, banks built once alone: 3,180,208 cells, 662,727 registers, 558 macros, 1,417,660 um2; -175 ps by the layout estimate (a bank's state-row bypass select into a replay-list link, the path family of earlier runs), -447.8 ps with ideal clocks (the same select into a replay-list tail flag, 59 cells). Plain `make synth` with eight threads was ended by the out-of-memory killer after 21 min 54 s at a 24.3 GB peak; the run then resumed from its build cache with four threads, 6 min 36 s at a 13.1 GB peak. With the banks built in place the run was ended by the memory limit at 23.9 GB after 20 min 21 s. Commit e8174ca gave -203 ps and -617.5 ps, commit 3e9b04c -173 ps and commit 9487a83 -81 ps | 2.5 ns clock |
| Layout build synthesis                          | `make synth-layout` | commit d7bdfde: 727,119 cells, 171,032 registers, 184 macros, 140,340 um2 with the two banks kept and built in place; the layout estimate met with 8 ps to spare, whose latest path runs in bank 0 from the B2 flit into a state row register of B3; -325.9 ps with ideal clocks (a bank's B4 way select into a write-back buffer dirty flag, 43 cells); about 4.5 min with eight threads inside plain `make pnr`, 7 min 18 s with four threads at an 8.0 GB peak. Commit e8174ca missed the estimate by 163 ps with the banks built once alone, and commit 3e9b04c met it with 26 ps to spare | 2.5 ns clock |
| Layout build, routed and timed                  | `make pnr`      | plain `make pnr` from a clean clone of commit d7bdfde, layout settings of commit 15c8a6b: every one of 918,615 signal nets routed, 0 DRC violations, no net over its slew, capacitance or fanout limit; setup +240.84 ps (WC) and +1,038.70 ps (BC), hold +38.21 ps (WC) and +15.09 ps (BC), no failing endpoint; 948,998 cells and 184 macros at 44.6% of a 355,568 um2 core, 100,907 hold buffers; 22 min 51 s for the whole target (synthesis, then 1,102 s of layout flow with eight cores), 10.3 GB peak, with the gate-level runs beside it | 2.5 ns, both corners |
| Routed layout netlist equal to the RTL          | `make pnr-equiv-units` | not run on the layouts of commits 8a8ea9c, 3e9b04c, e8174ca and d7bdfde; on commit 7b36a8f every job was accepted but ended without an answer (exit 2) within 900 to 1,200 s, see Known issues | proved, exit 0 |
| Full lists                                      | `make test-full` | not run on the RTL of commits e8174ca and 692a4c6. Of the main list, on commit e8174ca, 31 jobs ran on it (the section 16 load on the default build, the pinned-latency and probe-rate tests of the performance build, and the port-order stress, waiter and order-case tests on the small and default builds): 28 passed and the three known pinned seeds failed as listed; the nine rate-floor jobs failed as listed. The CI list is in the CI row | none set |
| Unit synthesis, every run of the unit list      | `make synth-units` | last full run, before the bank timing changes and the prefetcher fix: all 20 runs met 2.5 ns by the layout estimate, and by ideal clocks all but the three bank builds and the memory unit, whose later runs are given above; 1,117 s at two threads, no run above 2.9 GB | 2.5 ns |
| Gate-level reset from unknown values, layout netlist | `make gate-reset` | commit d7bdfde: all 17 control outputs known for 256 cycles after an 8-cycle reset, first credit 37 cycles after release (at most 48); the test fails on a netlist copy whose `irq` register holds through reset (`make gate-reset-fault`) | every control output known after reset |
| Gate-level top-level test, layout netlist       | `make gate-top` | commit d7bdfde: `FirstCredit` passed without the assertion checkers, 231 s beside the layout run | passes |
| CI run time                                     | `.ci/run`       | 16 min 47 s for 679 checks, all passed (lint with the format check, elaboration, 279 top-level jobs with 14 known issues, the unit benches and model self-tests, the CI proofs, coverage of the CI list under Verilator with 99.51% of lines and 98.42% of branches and 24 cover points none missed, and the 119 rows of the fault table: 113 caught, 4 proved equivalent, 2 waived, none survived) on a clean clone of commit 76e21e8 with an empty HOME, package install included, with nothing else running on the 8-core machine. Commit ad7479b took 20 min 17 s for 673 checks, and commit 4cd9c44 26 min 30 s; the causes of the differences were not looked into | about half an hour, at most 45 minutes |

## Known issues

- A plain request to a bucket other than a chain's head (a line request, an atomic or an L1
  store) and a hash operation of that chain, a plain Probe included, are ordered freely while
  both are in flight (specification, section 7.2), so such a pair need not keep its port's
  issue order. An engine that needs the two in order waits for the hash operation's response.
  A plain Probe locks nothing, and the bank learns a chain's later buckets only as the walk
  reads them, so an atomic to a later bucket that misses takes its own entry and can finish
  before the walk arrives (`PinOrderProbeAtomic`).
- Hash order: a port lets a hash operation take effect only while no older hash operation of
  the port may still take effect late (specification, section 7.2). An older operation counts
  as possibly late while its set group in its bank has an L1 owner, another port's open read or
  another port's operation that is not yet clear, while its own port has an open read in its
  bank, while a pin-flag or update operation finds its bank's pin or hold order busy, and on a
  table whose chain limit is above one until its last bucket is read (architecture, the port's
  hash turn). A Probe without the pin flag that is not clear reads a resident, unowned and
  unpinned bucket anyway and guards the line until its port clears it (architecture, section
  5.6), so such Probes no longer wait for each other's answers. Other requests to a guarded
  line wait for the guards, so reads of a hot unpinned head queue behind the guards of the
  Probes that read it first, and a Probe that finds no free guard slot or a line that another
  request holds parks as before. The reach check of the nine litmus tests, whose table has chain
  limit 2, asks for a younger operation in effect before the port's older one is answered,
  which no round gives, so those nine jobs are listed as known issues for that check alone
  (their outcome checks pass). A bank's owner count after an uncorrectable state row is not
  recounted (design review, case H-5). The linearizability check of the random tests judges
  each bank or chain on its own. One port's order across banks is checked by
  `PortOrderAcrossBanks`, `PortOrderRandom`, `HashPortOrderRecall`, `PinOrderCaseUpdateRead`,
  the port waiter tests, `PortOrderChainRecall`, `PortOrderLaterBucketFill`, the litmus
  tests and the two port-order stress tests, which join every chain into one order.
- The section 16 load on the default build with pinned heads still misses the bound or the
  rate in one round of some seeds (eight rounds each; seed 2 runs in `make test`, seeds 23 and
  24 in `make test-full`): `PinnedLoadLimit1`
  seed 2, a pinned ReadShared took 187 cycles in round 6, and seed 23, 2.927 probes per cycle
  in round 1; `PinnedLoadHeldBanks` seed 24, a pinned ReadShared took 187 cycles in round 6.
  Seeds 23 and 24 were measured on commit e8174ca and not run on the current RTL.
  The other seeds and variants of the section 16 load pass (figures in the table above). The
  slow reads wait for an order waiter of a pinned head whose port clears it late; where that
  time goes was not traced further. These are listed after the attempts of this revision
  (design review, case H-7).
- Flagged Probes and UpsertAdds run below the floors stated before the hash turn (0.225 and
  0.206 per cycle on the performance build against 0.333 and 0.305, figures in the table above),
  because with every port sending them each bank nearly always holds another port's pin or
  update operation that is not yet sampled, so most of them are risky and hold their port's
  younger ones until they take their HASH entry. On the RTL before the line guards, a copy
  outside the tree with every risk flag forced quiet (an unsound setting, for measurement only)
  ran 0.333 flagged Probes and 0.305 UpsertAdds per cycle on the performance build, at the
  floors, so the turn's marks are not the only cost; the pin turn's replay gap below is
  another. Not mended.
- By reading, not tested on its own: a plain Probe reads past a ReadShared or ReadUnique that
  waits behind a pin request's turn, so it can return the line as it was before a grant that
  was accepted ahead of it.
- Pins: a PIN that misses, and a flagged Probe while it walks, holds back every later pin
  request of its bank until it is decided, and the next waiter replays about five cycles after
  each decision. A tag error on a pinned way or an uncorrectable state
  entry loses the pin, and the table entry and the engine's count stay allocated until reset
  (sections 10.1 and 13.2). While a pin request of a bank is undecided, a new hash update there
  starts only with two transaction entries free, and a walk that handed its bucket back to a
  Probe held behind the pin turn reads its chain again at every wake of the resource list until
  the turn moves. The resource list re-arms itself while it holds two or more waiters that
  cannot proceed, so they replay about every 13 cycles.
- Error counting: each bank and the memory unit keep an 8-bit pending count per error code for
  events that find their source's queue full, and a count saturates at 255. Events beyond that
  are not counted, which takes a storm of more than one event per cycle from one unit for
  several hundred cycles. The bound checker of the error queue fails a run in which a count
  reaches the limit, and no test drives one there.
- A tag error on a line that L1s hold loses that line's coherence: it is logged as
  uncorrectable with the interrupt, but the damaged address is unknown, so the copies cannot
  be recalled (section 13.2).
- Sweeps: a line whose state is uncorrectable is skipped and left to the recall of its next
  request, so a clean does not write it. A line whose lock passes from one waiter to the next
  without a pause keeps the sweep retrying until that traffic stops.
- Host traffic mixed with hash operations: `HostMixRandomChains` adds random writes of head
  NEXT, VERSION and OCCUPANCY bytes (zero, valid and corrupt pointers), bucket images and single
  words in overflow lines, partial reads of those lines and poisoned overflow lines to the random
  mix, and the `HostMix` directed tests add reset and poisoned heads. The random mix builds no
  chain that loops, shares a bucket or links a line before the bump pointer reaches it (the
  specification, section 8.4, states only that such chains are walked by the same rules), and
  poisons no head, because the testbench memory keeps poison per line. Host same-ID order is
  checked per line by the model and across two lines only in `HostSameIdOrder`.
- Inserts and upserts: at most `NUM_MSHRS` - 1 are counted in a bank at once (three on the
  small build), and a walk that waits for its allocation turn keeps its chain lock. While one
  insert or upsert of a bank is held, every later one of the bank waits behind it, of any
  table, so mixed-table insert traffic waits longer than its own table needs.
- Full-size synthesis (`make synth`, commit d7bdfde) misses 2.5 ns by 175 ps by its layout
  estimate (203 ps on commit e8174ca, 173 ps on commit 3e9b04c, 81 ps on commit 9487a83). The
  estimate's latest path runs in bank 1 from the B3 state-row bypass select into a link of the
  replay list, the decide stage's path family that also leads the ideal-clock list (-447.8 ps,
  59 cells, into a replay-list tail flag). Its other misses are two-cell paths from a register
  to a bank port (up to 41.3 ps), the APB address into the register unit's read data (17.2 ps)
  and two decide paths into the replay-list links (36.3 and 8.1 ps). This work wrote the replay
  RAM without waiting for the park decision, read the clear bit and the flit's class at B2,
  compared every stored line a cycle ahead and took the B3 tag write apart in the lookup. That
  removed the RAM write-enable paths (-617.5 ps before) and shortened the ideal-clock worst by
  170 ps, but the estimate moved by only 28 ps. The layout build met its clock once its banks
  were built in place (above). The full-size build in place was ended by the machine's memory
  limit at 23.9 GB, so its banks are still built once alone, each by its own estimate. The
  requirement that `make synth` meet 2.5 ns by the layout estimate is not met, and `make synth`
  fails on it. Building the banks in place on a machine with more memory, or deciding the list
  command a cycle later, are the next steps; neither was tried.
- The port registers add one cycle to every read and write-back sent to the memory masters,
  and hit latency is unchanged. With the prefetcher on, streaming fell from 99.1% to 95.9% of
  the two ports' bandwidth, because 770 prefetch reads now reach memory in the test's 3,000
  cycles where 346 did before, and they take bandwidth from the demand reads. Why more
  prefetches pass the banks was not found. Streaming without the prefetcher is at 99.7%, and
  the streaming test with victims in the L1s rose from 95.8% to 99.8%.
- Deep paths, by synthesis's own timing: ideal-clock timing of the layout build with the banks
  kept, taken by `make synth-ports` and then `make synth-paths` on its netlist, with no wire estimate. Before the changes below, the
  overflow restart into each bank's free-line count missed 2.5 ns by 513.3 ps (41 cells, 155
  loads on one inverter) and the way lists' arming by 290.7 ps (46 cells), and neither fitted
  with its wide nets buffered. A restart now loads the free-line count a cycle after it
  restarts the pointer, from registered terms, and the table refuses allocation in that cycle.
  The list wakes are formed a cycle after the releases and pass ends that cause them, from
  registered events and set compares, and the lists replay in the same cycles as before. The
  arming registers now meet the period by 414.6 ps (way lists), 531.3 ps (resource list) and
  583.1 ps (turn list). The paths below are still short.
  - The restart into the bump pointer and the registered start sum (-575.3 and -520.9 ps, 26
    and 25 cells) misses only for the restart select's unbuffered fan-out, one inverter with
    212 loads at 1,186 ps.
  - The pointer-write recount into the free-line count (-218.6 ps, 40 cells) was not changed.
  - Registers loaded from the decide stage's command miss because the command itself settles
    late: the list heads (-357.6 ps, 46 cells, the worst register of the run), the list fill
    flags (-238.0 ps), the registered wake events (-284.9, -146.0 and -41.5 ps) and the hold
    list's arming (-77.1 ps), each within six cells of the command.
  - The replay launch into the offered slot (-96.3 ps, 31 cells, and -181.9 ps before the
    changes) misses for the arbiter's ripple grant chain and one unbuffered gate with 12 loads.

  `make synth-worst` times the same netlist with OpenSTA and finds no register short of 2.5 ns
  (the ten worst at +253.4 ps, and +178.4 ps before the changes), because it gives the wide nets
  far smaller delays than synthesis does. The hash recirculation queue's read pointer, the
  full-size run's worst start point (-545.9 ps), no longer reaches the tag address.
- Deep paths, by the open timer: `make synth-worst` times every register and macro input of
  the layout build's netlist (banks kept) with ideal clocks and no wire estimate. On commit
  8edf83e no path misses 2.5 ns, and the worst is +240.3 ps, from a write-back buffer valid of
  bank 1 into the write enables of its replay-list RAM macros (41 cells). Synthesis's own
  ideal-clock timing gives -308.1 ps on a path into the same enables from the lookup valid. The
  cause of the difference between the two timers was not traced (on commit 7b36a8f they
  differed in the same way on the overflow restart, +335.8 ps against -438.5 ps). Routed, every
  path of the layout build of commit d7bdfde meets setup at WC by at least +240.84 ps. The full-size netlist was
  not timed by the open timer.
- The layout synthesis meets 2.5 ns by its layout estimate with only 8 ps to spare, and the
  estimate of the whole design moves by a hundred picoseconds or more between builds of nearly
  the same RTL. With the banks built once alone, the builds of this work's RTL steps gave -25 to
  -235 ps, and commit e8174ca -163 ps, while each bank met the clock by its own estimate. The
  layout build now builds its banks in place, with the times of the whole design. Built that
  way, the RTL of commit 692a4c6 met it by 8 ps, and a trial with only its replay RAM and
  clear-bit steps by 9 ps.
  By ideal clocks the decide stage's paths into the replay lists and the transaction table are
  still the deepest (-325.9 ps, 43 cells). The layout routes every net with no DRC violation and
  meets setup and hold at both corners, with +15.09 ps of hold at BC on an input path into a
  port's key register, so the hold margin at BC is small and depends on placement. From the
  clock tree on, the output delays count from the same leaf of the clock tree as the input
  delays. The reset paths are timed from the clock tree on.
- The routed layout netlist is not proved equal to its RTL. Neither route was run on the layouts
  of commits 8a8ea9c, 3e9b04c and e8174ca, after the three attempts below ended without an
  answer. `make pnr-equiv` checks the whole
  netlist in one job, guided by the stages of the layout synthesis. On the design before the
  bank port registers it ended without an answer (exit 2) twice: after 1,646 s of a 3,600 s
  budget with three threads and 8 GB, and after 1,628 s of 2,400 s with four threads and 12 GB
  (9.3 GB peak). The guide ran short of its share of the budget while it was read, and without
  it no relation was found between the registers of the reference and of the netlist. The unit
  route (`make pnr-equiv-units`) was refused on that routed netlist (exit 3), because the layout
  removed the drivers of bank outputs that the top does not read (such as `xbar.snp_req[9]`) and
  of bank inputs that the bank does not read (such as `mem.wb_done[0]`). The unit route now
  ties every such bit to 0 on both sides of the job that compares it, as found in the netlist.
  This leaves nothing unproved, because the job of the reading side proves its netlist equal to
  its RTL with that pin free, but it holds only when every job passes. On the routed netlist of
  this design it ties 1,796 bank input bits at the top (per bank 688 descriptor, 192 quota, 5
  prefetch configuration, 12 delivery and 1 write-back completion bits) and 18 output bits of
  each bank (12 snoop request, 5 error event and 1 write-back beat bits), the same bits as in
  the synthesized netlist. With the tie the checker accepts every job on this layout, but
  none ended with an answer (exit 2), each run against the RTL of commit 7b36a8f with one
  thread and 3 GB: the top (1,200 s budget) stopped after 1,118 s with no relation found
  between the registers, bank 0 (900 s) after 887 s with 49,100 compare points undecided, and
  bank 1 (900 s) after 893 s with no relation found between the registers. On the
  synthesized netlist of the earlier design the top's unit job (`make synth-equiv-units
  EQUIV_JOBS=top`, 4,000 s, one thread, 5 GB) ended without an answer after 1,435 s with
  251,367 compare points of its guide undecided, and no bank job was completed (one was
  stopped after 1,500 s of an 1,800 s budget). Each job's budget is its own wall budget
  (`EQUIV_WALL` or `EQUIV_UNIT_WALL`), and only an exit 0 of every job passes.
- Coverage in CI (`make coverage-ci`) runs the CI list under Verilator on the small and waywait
  builds only. The mid build needs about 2,600 s of processor time to compile for five CI jobs,
  and the 16-port builds write about 720 MB of C++ each, so the CI list's jobs on the other
  builds run in the simulator only, whose cover points are merged. `make coverage` on the main
  list was last run on an earlier revision, on the small, mid and layout builds. Verilator 5.052
  counts no `if` arm or `case` item that ends in `return`, places no coverage points in the
  functions of `iv_bank_pkg` and `iv_io_pkg`, and samples a `|=>` antecedent or a `$past`
  argument that names only nets declared in a generate loop once for the whole loop, so the
  checkers index such nets by the loop variable instead. Two cover-point bins are excluded with
  their reasons (test plan, section 6.3): a Downgrade answered S, which an engine that follows
  the specification cannot produce, and, in CI only, a PIN refused for a saturated count, which
  needs 65,535 PINs of one line.
- Found by a probe and not looked into: started from a random initial state with seed 3, the
  register unit checker's `a_ready_in_reset` (`apb_pready` low in the cycle after one in which
  the unit's reset is asserted) fails at the second clock edge, on the small, wide and default
  builds alike. The probe read every register's reset value after the first reset, from start
  states 1 to 8 on those builds; the other seven passed. It is the one property of that checker
  that does not wait for a first full reset. Whether the checker or the register unit is at
  fault was not found, and no job of the test lists starts from that state.
- Found by the fault table's runner while a row pointed at a moved line: with the reset of the
  order list's launched flags inverted (`iv_mshr_lists.sv`), the bank bench still passes. A
  probe outside the tree ran four small-build jobs against that fault: `PortOrderStressLimit1`
  (seed 241) and `PinOrderStress` (seed 181) fail on it, the first at the transaction table
  checker's `a_free_count`, while `ParkedOrder` and `PortOrderWaiterChain` pass. No row of the
  fault table covers it, so only the bank bench's miss is listed here.
- A failed CAS left its line to be written to memory with unchanged data on eviction in
  `StateFindersSingle`; the specification does not forbid this, and the test accepts it.
- `make formal` runs outside CI (4 minutes on an idle 8-core machine). CI runs `make formal-ci`,
  which proves the crossbar's order and age bound at one message credit only, the
  transaction-table locks and the pin-table counts. The pin-table count proof has a 15-minute
  limit; on a machine loaded about five times over it once reached that limit with its base case
  not finished, and failed, as a time-out must. The transaction-table proof covers line, victim
  and chain locks under environment rules stated over the table's state; bucket pass locks and
  kept bucket locks are checked in simulation only.
- The full three-L1, two-line protocol model does not finish within five minutes and is checked
  as two cut-down configurations. Review finding DR-2 cannot occur at the pipeline model's size.
- Under streaming the prefetcher drops most of its prefetches, because a bank takes at most one
  every two cycles behind new requests, and it trains on one demand read per bank per cycle.
