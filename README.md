# Ivrea-L2

Ivrea-L2 is an inclusive, directory-based coherent L2 cache for up to sixteen query-engine L1
caches, written in SystemVerilog. The default build holds 2 MiB in eight banks of 256 sets by
16 ways, with 16 transaction entries per bank and two 256-bit AXI4 memory masters. The full
design also walks hash-table buckets inside the cache, pins lines with reference counts,
performs 64-bit atomics and serves host DMA.

```
   engine ports 0..15                          host AXI4 slave     APB
  req  rsp  snp  snpr                            (iv_io)         (iv_csr) --> irq
   |    ^    ^    |                                 |               |
 +-v----+----+----v---------------------------+     |          configuration,
 |        iv_port x16: credits, IDs, CRC      |     |          error events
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
 |  iv_hash, iv_pin, iv_ras                        |
 +-----+-------------------^-----------------------+
       |                   |
 +-----v-------------------+-----+
 |  iv_mem: interleave, fills,   |
 |  write-backs, prefetcher      |
 +-----+---------------------+---+
       |                     |
   AXI4 master 0        AXI4 master 1      (card memory)
```

## Features in this release

This release builds the main path, end to end:

- sixteen engine ports with credits, 32 request IDs each and protocol checks
- request and response crossbars that deliver to each bank in global acceptance order, and a
  separate snoop path
- banks with tag, state and data arrays, pseudo-LRU replacement,
  transaction entries with line locks and merging, and an eight-line write-back buffer
- a MESI directory with snoop issue and collection, back-invalidation and the write-back race
- two AXI4 memory masters with line interleave and per-entry fill buffers.

The hash engine, pin table, atomics, host port, scrubbing and maintenance sweeps, prefetcher and
register file are specified but not yet built (see Known issues). The specification of the whole
block is in `doc/interface.rst`, the microarchitecture in `doc/architecture.rst` and the review
record in `doc/design_review.rst`. Software sees the registers through `include/iv_l2_regs.h`.

## Build and test

The targets below run from the repository root.

| Target       | What it runs                                                          |
|--------------|-----------------------------------------------------------------------|
| `make lint`  | lint of every shipped build with two SystemVerilog front ends         |
| `make elab`  | elaboration of the whole design, checked for latches, loops and nets  |
| `make test`  | unit benches and the top-level testbench, with assertions on          |
| `make model` | the protocol and pipeline models (outside CI)                         |

The simulator, synthesis and layout tools, their versions and the step each one runs are
described in `tools/README.rst`. The four builds (default, performance, layout, small) are
defined in the `Makefile`.

## Measured results

The results below are measured by the make target named in each row.

| Result                                          | Make target  | Measured         | Required               |
|-------------------------------------------------|--------------|------------------|------------------------|
| Unloaded read hit, first data beat              | `make test`  | not measured yet | at most 14 cycles      |
| Unloaded resident probe hit                     | `make test`  | not measured yet | at most 18 cycles      |
| Probe throughput, all ports, resident table     | `make test`  | not measured yet | at least 3.0 per cycle |
| Worst read or probe of a pinned line, saturated | `make test`  | not measured yet | at most 160 cycles     |
| Streaming misses, 60-cycle memory               | `make test`  | not measured yet | at least 90% of 64 B per cycle |
| Full-size synthesis, area and timing            | `make synth` | not measured yet | 2.5 ns clock           |
| Layout build, routing and timing                | `make pnr`   | not measured yet | 2.5 ns clock           |

## Known issues

- Hash engine: not yet built. Every table is disabled, so hash operations are answered ERROR.
- Pin table: not yet built. PIN, UNPIN and the pin flag must not be used.
- Atomics: not yet built. Atomic requests must not be sent.
- Host port: not yet built. Its AXI ready signals are held low.
- RAS scrubbing and maintenance sweeps: not yet built.
- Prefetcher: not yet built. No prefetch reads are issued.
- Registers: not yet built. Every APB access completes with an error and reads zero, and the
  interrupt stays low.
- Layout flow: not yet run.
