# Ivrea-L2

Ivrea-L2 is an inclusive, directory-based coherent L2 cache for up to sixteen query-engine L1
caches, written in SystemVerilog. The default build holds 2 MiB in eight banks of 256 sets by
16 ways, with 16 transaction entries per bank and two 256-bit AXI4 memory masters. The full
design also walks hash-table buckets inside the cache, pins lines with reference counts,
performs 64-bit atomics and serves host DMA. This release builds every unit: the coherent
main path, the hash engine with atomics, the pin table, the host DMA port, scrubbing, error
injection and sweeps, the prefetcher and the registers. What it does not yet meet is listed
under Known issues.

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
  answers, descriptor lookup and the two-stage CRC-32 bucket address.
- Request and response crossbars that deliver to each bank in global acceptance order, and a
  separate snoop path with multicast.
- Banks with tag (parity), state (SECDED) and data (SECDED per 64 bits, poison) arrays,
  pseudo-LRU replacement within the requester's partition class, transaction entries with line
  locks, ordered wait lists and merging of secondary misses, per-set way-wait lists, and an
  eight-line write-back buffer ordered against re-fetches.
- A MESI directory per bank with snoop issue and collection, back-invalidation of victims, the
  write-back race, and snoops held until earlier grants to that port are delivered.
- Two AXI4 memory masters with line interleave, demand-before-prefetch ordering, per-entry fill
  buffers and the WUSER poison bit.
- APB registers: descriptors, partition masks, requester classes, quotas, the error log with
  per-code counters and overflow count, and the interrupt.
- A hash engine in every bank: Probe, Insert, UpsertAdd and Delete on 8- and 16-byte-key
  tables, chain walks up to the table's depth limit recirculated at issue, parallel key compare
  on both bucket beats, POISON on uncorrectable words and corrupt chain pointers, updates under a
  chain lock on the head and a pass lock on each rewritten bucket, L1 copies recalled first,
  version and upsert wrap, and new overflow buckets taken from per-bank bump pointers, written
  whole and then linked. Inserts and upserts are held near the end of a region, and a walk
  that needs a new bucket waits until every older insert and upsert of its bank has taken its
  line or been answered, so TABLE_FULL and the buckets taken both follow acceptance order.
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
  rejected or pinned. Each bank decides its pin requests one at a time in acceptance order.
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

The specification is `doc/interface.rst`, the microarchitecture `doc/architecture.rst`, the
review record `doc/design_review.rst` and the test plan `doc/test_plan.rst`. Software sees the
registers through `include/iv_l2_regs.h`.

## Build and test

The test command is `make ci`, which `.ci/run` calls after installing the Python packages of
`dv/requirements.txt`. It runs the targets below and ends with one line of passed and failed
checks. The targets run from the repository root.

| Target          | What it runs                                                               |
|-----------------|----------------------------------------------------------------------------|
| `make lint`     | Verilator `-Wall` and slang on the default, performance, layout and small builds, and on the pin table alone |
| `make elab`     | elaboration of the whole design, refusing latches, loops and bad nets      |
| `make test`     | SystemVerilog and cocotb unit benches, the reference model's self-tests and the cocotb top-level tests, assertions on |
| `make formal`   | the crossbar's SymbiYosys proofs                                           |
| `make formal-refactor` | eqy proofs that the modules a refactor changed equal their earlier revision (not in CI) |
| `make mutants`  | the deliberate faults of `dv/mutants/mutants.tsv` (deliberate test bugs), each on a copy, caught by its test or proved equivalent with eqy |
| `make coverage` | line and branch coverage of the top-level tests under Verilator (not in CI)|
| `make model`    | the protocol and pipeline models in rumur (not in CI)                      |
| `make synth`, `make pnr` | synthesis of the default build, layout of the layout build (not in CI) |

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
(16 ports, 8 banks, 16 ways, 16 entries, 32 sets) unless stated.

| Result                                          | Make target     | Measured                 | Required                 |
|-------------------------------------------------|-----------------|--------------------------|--------------------------|
| Unloaded read hit, first data beat              | `make test`     | 13 cycles                | at most 14 cycles        |
| Unloaded resident probe hit                     | `make test`     | 17 cycles                | at most 18 cycles        |
| Probe throughput, all ports, resident table     | `make test`     | 3.25 probes per cycle    | at least 3.0 per cycle   |
| Streaming misses, 60-cycle memory, victims in L1s | `make test`   | 97.6% of 64 B per cycle  | at least 90%             |
| Streaming, prefetcher on and off                | `make test`     | 99.8% and 99.6%          | at least 90%             |
| Misses outstanding at once (default build)      | `make test`     | 128                      | 128                      |
| Worst read or probe of a pinned line, saturated | `make test`     | 69 cycles at 2.85 probes per cycle | at most 160 cycles |
| Line and branch coverage (small and mid builds) | `make coverage` | 87.5% lines, 92.0% branches, measured before the register tests | 90% each |
| Deliberate faults caught                        | `make mutants`  | 83 of 87 caught, 2 proved equivalent with eqy, 2 waived with reasons | at most 2 waived |
| Overflow allocation order, unit proof           | `make formal-alloc` | proved by induction at 4 entries | complete proof |
| Unit timing at 2.5 ns, slow corner              | `make synth-units` | every unit run meets it by the layout estimate; four miss it with ideal clocks (Known issues) | 2.5 ns |
| Bank, default build, pin decision path          | `make synth-unit` | +8 ps by the layout estimate (the bank's latest path), -565.3 ps with ideal clocks | 2.5 ns clock |
| Full-size synthesis, default build              | `make synth`    | not completed on this design: stopped out of memory after 1,318 s at a 15,979 MB peak, no netlist | 2.5 ns clock |
| Layout build, routed and timed                  | `make pnr`      | not completed            | 2.5 ns, both corners     |

## Known issues

- A plain line request to a bucket other than a chain's head and an update of that chain are
  ordered freely while both are in flight (specification, section 7.2).
- Pins and hash order: a Probe without the pin flag can wait on a bucket other than its
  chain's head behind a request that changes the bucket's data and that itself waits for a
  pin request held back for its bank's turn (a write behind a ReadShared or ReadUnique with
  the pin flag, a write behind another request queued behind a PIN, or a hash update, scrub or
  sweep step queued behind the pin request). An update of its chain accepted after it can then
  pass that bucket, which breaks the port issue order the requirements ask for (specification,
  section 10.1). No test builds this case yet. `PinWalkRandom` with the long list's seed 166
  on mid finds no acceptance order that fits one chain's responses; the run is not reduced, and
  the test is listed as a known issue.
- Pins: a PIN that misses, and a flagged Probe while it walks, holds back every later pin
  request of its bank until it is decided, and the next waiter replays about five cycles after
  each decision. A tag error on a pinned way or an uncorrectable state entry loses the pin, and
  the table entry and the engine's count stay allocated until reset (sections 10.1 and 13.2).
  The bank bench's hand-back case runs only on builds with four transaction entries.
- A tag error on a line that L1s hold loses that line's coherence: it is logged as
  uncorrectable with the interrupt, but the damaged address is unknown, so the copies cannot
  be recalled (section 13.2).
- Sweeps: a line whose state is uncorrectable is skipped and left to the recall of its next
  request, so a clean does not write it. A line whose lock passes from one waiter to the next
  without a pause keeps the sweep retrying until that traffic stops.
- Host traffic is mixed with hash operations and atomics in the `HostMix` tests, but host
  reads of bucket lines are checked only when they cover the whole line, host writes never
  touch a bucket's `NEXT` bytes or an overflow line, and reset, poison and FIXED bursts are
  not mixed in. Host same-ID order is checked per line by the model and across two lines only
  in `HostSameIdOrder`.
- Inserts and upserts: at most `NUM_MSHRS` - 1 are counted in a bank at once (three on the
  small build), and a walk that waits for its allocation turn keeps its chain lock. Insert
  throughput is not measured.
- Timing with ideal clocks at the slow corner fails in four unit runs (`make synth-units`),
  while the layout estimate meets 2.5 ns in each: the bank's pin decision path, from the hit
  way through the pin table's flag select to the state array write data (-565.3 ps in the
  default build's bank, -84.4 ps in the layout build's), the tag array address (-317.5 ps and
  -878.0 ps), the replay lists (-184.7 ps and -217.7 ps), the hit decision (-26.6 ps and
  -26.8 ps), the prefetcher's stream update in the memory unit (-97.9 ps) and a replay list
  link in the small build's bank (-203.8 ps). The allocation-order and pin-turn compares added
  since were not synthesized.
- Full-size synthesis (`make synth`) of this design did not complete: the machine ran out of
  memory after 1,318 s at a peak of 15,979 MB while other work shared it. An earlier run, on
  the design before the pin table, host line operations, scrubbing and sweeps were attached,
  finished with 1,827,524 cells (416,163 registers), 552 macros and 1,226,960 um2, worst slack
  +3 ps by the layout estimate and -592.2 ps with ideal clocks.
- Coverage is below the 90% line target (87.5% on the small and mid builds, measured before
  the register tests were added), and some cover-point bins are missed. It is not re-measured.
- The last `make pnr` run on the layout build, before the hash engine was attached, stopped
  after detailed placement, and it has not been run again. Clock tree, routing, DRC, both-corner timing and the equivalence check of
  the routed netlist were not reached.
- The crossbar's formal ordering and age proofs are bounded (depths 8 and 13). The unbounded
  forms did not converge. The pin table's count proofs (`make formal-pin`) are complete but not
  in CI. Line-lock exclusivity proofs are not written.
- The full three-L1, two-line protocol model does not finish within five minutes and is checked
  as two cut-down configurations. Review finding DR-2 cannot occur at the pipeline model's size.
- An overflow region that wraps past the top of the line address space is counted modulo
  2^34 by the banks, which differs from the specification's literal rule. No test covers it.
- Under streaming the prefetcher drops most of its prefetches, because a bank takes at most one
  every two cycles behind new requests, and it trains on one demand read per bank per cycle.
  `PrefetchScanDescending` reports the same figures as `PrefetchScan` and may not exercise a
  descending stream; `PrefetchPromotion` has not been shown to fail on a design without
  promotion.
