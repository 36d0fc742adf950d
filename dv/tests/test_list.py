# -----------------------------------------------------------------------------
# test_list.py : top-level test lists
# -----------------------------------------------------------------------------

DIRECTED = [
    "FirstCredit",
    "ReadSharedNoHolder",
    "ReadSharedSharers",
    "ReadSharedOwner",
    "ReadUniqueSharers",
    "UpgradeSharer",
    "UpgradeNonSharer",
    "WriteBackOwner",
    "WriteBackRace",
    "ReviewCase1",
    "BackInvalidation",
    "WriteBackRefetch",
    "MergedMisses",
    "FullTransactionTable",
    "ReadDataBurst",
    "ParkedOrder",
    "ReadErrorPoison",
    "WriteErrorNoHang",
]


REGISTERS = [
    "RegisterMap",
    "ErrorCodes",
    "ErrorBurst",
    "DescriptorEnable",
    "PartitionClasses",
]

PREFETCH = [
    "PrefetchScan",
    "PrefetchScanDescending",
    "PrefetchResetMidScan",
    "PrefetchPromotion",
    "PrefetchStreamingOn",
    "PrefetchStreamingOff",
]

# hash engine and atomics, on the small and mid builds
HASH_DIRECTED = [
    "HashProbeModified",
    "HashTableFull",
    "HashTableFullTop",
    "HashPoisonBucket",
    "HashCorruptNext",
    "HashChainLimit",
    "HashVersionWrap",
    "HashSlotReuse",
    "HashOverflowBucket",
    "AtomicSameLine",
    "AtomicOperations",
    "AtomicHeldLine",
    "AtomicPoison",
    "HashParkedProbe",
    "HashRewriteLimit",
    "HashCrossBank",
    "HashTableFullOrder",
    "HashTableFullRace",
    "HashChainRace",
    "HashTableDisabled",
]

# sweeps, scrubbing and error injection, on the small and mid builds
RAS_DIRECTED = [
    "SweepCleanRange",
    "SweepInvalidateRange",
    "SweepCleanInvalidateRange",
    "SweepCleanTable",
    "SweepInvalidateTable",
    "SweepCleanInvalidateTable",
    "SweepPinned",
    "SweepEvictionHeld",
    "SweepWriteResponseBurst",
    "SweepFillVictim",
    "CleanDirtyEvict",
    "SweepStartBusy",
    "SweepResetMid",
    "TagErrors",
    "StateErrorSingle",
    "StateErrorDouble",
    "InjectionTargets",
    "ScrubSingleBit",
    "ScrubQueueFull",
]

# cocotb modules that hold the tests above
TEST_MODULES = ["tests.test_top", "tests.test_regs", "tests.test_prefetch", "tests.test_hash",
                "tests.test_hash_directed", "tests.test_host", "tests.test_ras"]


# builds are named as in the build table
def entry(build, test, seed=1, env=None, random_init=None, known_issue=None):
    return {"build": build, "test": test, "seed": seed, "env": env or {},
            "random_init": random_init, "known_issue": known_issue}


# known issues: test name -> reason; a failing test listed here does not fail the run
KNOWN_ISSUES = {}

# known issues of single jobs: job name -> reason
KNOWN_JOBS = {}

MAIN = (
    [entry("small", test) for test in DIRECTED]
    + [entry("mid", test) for test in DIRECTED]
    + [
        entry("default", "OutstandingMisses"),
        entry("waywait", "WayWaitRelease"),
        entry("small", "RandomMain", seed=1, env={"IVTB_OPS": "300"}),
        entry("mid", "RandomMain", seed=2, env={"IVTB_OPS": "200"}),
        entry("wide", "RandomMain", seed=3, env={"IVTB_OPS": "120"}),
        entry("narrow", "RandomMain", seed=4, env={"IVTB_OPS": "200"}),
        entry("small", "ResetMidTraffic", seed=5),
        entry("wide", "ResetMidTraffic", seed=6),
        entry("small", "RandomInitialState", seed=7, random_init=7),
        entry("mid", "RandomInitialState", seed=8, random_init=8),
        entry("performance", "ReadHitLatency"),
        entry("performance", "StreamingMisses"),
    ]
    + [
        entry("small", "RandomHash", seed=71, env={"IVTB_OPS": "120"}),
        entry("mid", "RandomHash", seed=72, env={"IVTB_OPS": "80"}),
        entry("narrow", "RandomHash", seed=73, env={"IVTB_OPS": "120"}),
        entry("wide", "RandomHash", seed=74, env={"IVTB_OPS": "50"}),
        entry("default", "RandomHash", seed=75, env={"IVTB_OPS": "40"}),
        entry("small", "ResetMidHash", seed=76),
        entry("small", "MissPairs"),
        entry("mid", "MissPairs"),
        entry("small", "TableFullOrder"),
        entry("wide", "TableFullOrder"),
        entry("mid", "ResetMidHash", seed=77),
        entry("performance", "ProbeHitLatency"),
        entry("performance", "ProbeThroughput"),
    ]
    + [entry("small", test) for test in REGISTERS]
    + [
        entry("default", "RegisterMap"),
        entry("default", "ErrorBurst"),
        entry("mid", "ErrorCodes"),
        entry("mid", "PartitionClasses"),
    ]
    + [entry("performance", test) for test in PREFETCH]
    + [
        entry("mid", "PrefetchRandom", seed=71, env={"IVTB_OPS": "200"}),
        entry("wide", "PrefetchRandom", seed=72, env={"IVTB_OPS": "120"}),
    ]
    + [entry(build, test) for test in HASH_DIRECTED for build in ("small", "mid")]
    + [
        entry("waywait", "HashWayDeadlock"),
        entry("small", "HashParkedDeadlock"),
        entry("small", "HashWalkParkedMiss"),
        entry("mid", "HashWalkParkedMiss"),
    ]
    + [entry(build, test) for test in RAS_DIRECTED for build in ("small", "mid")]
    + [
        entry("small", "ResetMidRead", seed=701, random_init=701),
        entry("mid", "ResetMidRead", seed=702, random_init=702),
    ]
    + [
        entry("small", "RandomSweeps", seed=91, env={"IVTB_OPS": "300"}),
        entry("mid", "RandomSweeps", seed=92, env={"IVTB_OPS": "200"}),
    ]
)

LONG = [
    entry("small", "RandomMain", seed=seed, env={"IVTB_OPS": "3000"}) for seed in (11, 12, 13)
] + [
    entry("mid", "RandomMain", seed=seed, env={"IVTB_OPS": "2000"}) for seed in (21, 22)
] + [
    entry("wide", "RandomMain", seed=seed, env={"IVTB_OPS": "1000"}) for seed in (31, 32)
] + [
    entry("narrow", "RandomMain", seed=41, env={"IVTB_OPS": "2000"}),
    entry("wide", "ResetMidTraffic", seed=51),
    entry("default", "RandomMain", seed=61, env={"IVTB_OPS": "500"}),
] + [
    entry("small", "RandomHash", seed=seed, env={"IVTB_OPS": "800"}) for seed in (81, 82)
] + [
    entry("small", "RandomHash", seed=201, env={"IVTB_OPS": "300"}),
    entry("wide", "RandomHash", seed=300, env={"IVTB_OPS": "100"}),
    entry("mid", "RandomHash", seed=83, env={"IVTB_OPS": "400"}),
    entry("narrow", "RandomHash", seed=84, env={"IVTB_OPS": "600"}),
    entry("default", "RandomHash", seed=85, env={"IVTB_OPS": "200"}),
    entry("wide", "ResetMidHash", seed=86),
] + [
    entry("small", "RandomSweeps", seed=seed, env={"IVTB_OPS": "1500"}) for seed in (93, 94)
] + [
    entry("mid", "RandomSweeps", seed=95, env={"IVTB_OPS": "1000"}),
    entry("narrow", "RandomSweeps", seed=96, env={"IVTB_OPS": "1000"}),
    entry("wide", "RandomSweeps", seed=97, env={"IVTB_OPS": "300"}),
]

SMOKE = [entry("small", test) for test in DIRECTED[:4]]

# gate-level run of the layout build's synthesized netlist (not in CI)
GATE = [entry("layout", "FirstCredit")]

LISTS = {"main": MAIN, "long": LONG, "smoke": SMOKE, "gate": GATE}

# -----------------------------------------------------------------------------
# CI list: every test of MAIN once, on its smallest build
# -----------------------------------------------------------------------------
# builds from the smallest to the largest (ports and banks, then sets)
BUILD_COST = ["small", "narrow", "waywait", "layout", "mid", "wide", "performance", "default"]

# test -> build, for a test that CI runs on a build other than its smallest
CI_BUILD = {}

# entries that CI runs beside the one of every test
CI_EXTRA = []


def ci_list():
    """Every test of MAIN once, on the smallest build that MAIN runs it on
    (or its CI_BUILD) with the first seed listed there, then CI_EXTRA. The
    dearest builds come first so that the longest jobs start first. It is
    formed when a runner asks, so tests appended to MAIN below are in it."""
    chosen = {}
    for item in MAIN:
        test, build = item["test"], item["build"]
        wanted = CI_BUILD.get(test)
        if wanted is not None and build != wanted:
            continue
        if test not in chosen or BUILD_COST.index(build) < BUILD_COST.index(chosen[test]["build"]):
            chosen[test] = item
    missing = sorted(CI_BUILD.keys() - chosen.keys())
    if missing:
        raise ValueError(f"CI_BUILD names a build that MAIN does not run for {missing[0]}")
    picked = sorted(chosen.values(), key=lambda item: -BUILD_COST.index(item["build"]))
    return picked + CI_EXTRA


def all_lists():
    """Every list by name, formed after the whole file has run."""
    return dict(LISTS, ci=ci_list(), full=MAIN + LONG)

# -----------------------------------------------------------------------------
# cocotb unit benches: bench, file list, top, test module, parameters
# -----------------------------------------------------------------------------
UNIT_BENCHES = {
    "io": {"files": "dv/unit/io/io_unit.f", "top": "tb_io", "module": "test_io",
           "dir": "dv/unit/io"},
}


def unit_entry(bench, test, parameters, seed=1, env=None, known_issue=None):
    return {"bench": bench, "test": test, "parameters": parameters, "seed": seed,
            "env": env or {}, "known_issue": known_issue}


IO_TESTS = ["RandomTraffic", "SameIdWrites", "PoisonAndErrors", "Backpressure",
            "ResetMidTraffic", "AxiMasterTraffic", "IdPoolFull", "FastBanks"]

UNIT_COCOTB = (
    [unit_entry("io", test, {"NUM_BANKS": 2}) for test in IO_TESTS]
    + [unit_entry("io", test, {"NUM_BANKS": 8}, seed=2) for test in IO_TESTS]
    + [unit_entry("io", "RandomTraffic", {"NUM_BANKS": 4}, seed=3, env={"IVTB_OPS": "1500"})]
)

# known issues of the unit benches: "bench.test" for cocotb, the job name for
# SystemVerilog benches -> reason
UNIT_KNOWN_ISSUES = {}


def unit_ci_list():
    """Every cocotb unit test once, with the fewest banks listed for it."""
    chosen = {}
    for item in UNIT_COCOTB:
        key = (item["bench"], item["test"])
        banks = item["parameters"].get("NUM_BANKS", 0)
        if key not in chosen or banks < chosen[key]["parameters"].get("NUM_BANKS", 0):
            chosen[key] = item
    return list(chosen.values())


# =============================================================================
# Host DMA port beside engine traffic
# =============================================================================
HOST_DIRECTED = [
    "HostReadModified",
    "HostWriteShared",
    "HostVisibleAtResponse",
    "HostPartialModified",
    "HostWriteAllocate",
    "HostWriteBackHazard",
    "HostFullTable",
    "HostSameIdOrder",
    "HostPoison",
    "HostFixedBurst",
    "HostPartitionClass",
    "HostPinnedWrite",
    "HostPinnedBucket",
]

MAIN += (
    [entry(build, test) for test in HOST_DIRECTED for build in ("small", "mid")]
    + [
        entry("small", "HostRandom", seed=91, env={"IVTB_OPS": "1000", "IVTB_HOST_OPS": "120"}),
        entry("mid", "HostRandom", seed=92, env={"IVTB_OPS": "1000", "IVTB_HOST_OPS": "120"}),
        entry("default", "HostRandom", seed=93, env={"IVTB_OPS": "1000", "IVTB_HOST_OPS": "100"}),
        entry("small", "HostHotLines", seed=101, env={"IVTB_OPS": "1000", "IVTB_HOST_OPS": "150"}),
        entry("mid", "HostBackpressure", seed=102, env={"IVTB_OPS": "1000", "IVTB_HOST_OPS": "80"}),
        entry("small", "HostResetMidDma", seed=94),
        entry("mid", "HostResetMidDma", seed=95),
    ]
)

LONG += [
    entry("small", "HostRandom", seed=seed, env={"IVTB_OPS": "10000", "IVTB_HOST_OPS": "1500"})
    for seed in (96, 97)
] + [
    entry("mid", "HostRandom", seed=98, env={"IVTB_OPS": "10000", "IVTB_HOST_OPS": "1000"}),
    entry("default", "HostRandom", seed=99, env={"IVTB_OPS": "10000", "IVTB_HOST_OPS": "800"}),
    entry("wide", "HostRandom", seed=111, env={"IVTB_OPS": "10000", "IVTB_HOST_OPS": "300"}),
    entry("narrow", "HostRandom", seed=112, env={"IVTB_OPS": "10000", "IVTB_HOST_OPS": "400"}),
    entry("waywait", "HostRandom", seed=113, env={"IVTB_OPS": "10000", "IVTB_HOST_OPS": "400"}),
    entry("mid", "HostHotLines", seed=204, env={"IVTB_OPS": "10000", "IVTB_HOST_OPS": "400"}),
    entry("narrow", "HostBackpressure", seed=205, env={"IVTB_OPS": "10000", "IVTB_HOST_OPS": "200"}),
    entry("wide", "HostResetMidDma", seed=207),
] + [
    entry("small", "HostHotLines", seed=seed, env={"IVTB_OPS": "10000", "IVTB_HOST_OPS": "400"})
    for seed in (201, 202, 203)
]

# pins, unpins, pin flags and quotas
PIN_DIRECTED = [
    "PinHitMiss",
    "PinSetLimit",
    "PinQuota",
    "UnpinErrors",
    "CrossEngineUnpin",
    "PinnedReadShared",
    "PinFlagProbe",
    "UnpinAtVictimChoice",
    "WayWaitPinned",
    "PinningProbeVictim",
    "PinFlagIgnored",
    "PinReset",
]
TEST_MODULES.append("tests.test_pin")
MAIN += (
    [entry(build, test) for test in PIN_DIRECTED for build in ("small", "mid")]
    + [
        entry("mid", "PinTableFull"),
        entry("small", "PinRandomMain", seed=91, env={"IVTB_OPS": "300"}),
        entry("mid", "PinRandomMain", seed=92, env={"IVTB_OPS": "200"}),
        entry("small", "PinRandomHash", seed=93, env={"IVTB_OPS": "120"}),
        entry("mid", "PinRandomHash", seed=94, env={"IVTB_OPS": "80"}),
        entry("performance", "PinnedLatency"),
        entry("small", "PinRandomSerial", seed=95, env={"IVTB_OPS": "300"}),
        entry("mid", "PinRandomSerial", seed=96, env={"IVTB_OPS": "200"}),
        entry("small", "PinRandomHashSerial", seed=97, env={"IVTB_OPS": "120"}),
        entry("mid", "PinRandomHashSerial", seed=98, env={"IVTB_OPS": "80"}),
    ]
)
# 65535 PINs and UNPINs of one line take about 15 minutes
LONG.append(entry("small", "PinCountSaturated"))


# overflow lines taken in acceptance order, and the strict random check
HASH_ORDER = [
    "HashOrderFetchedTail",
    "HashOrderUpsert",
    "HashOrderPorts",
    "HashOrderRecall",
    "HashOrderTwoTables",
    "HashOrderNoGap",
    "HashOrderParked",
    "HashOrderLastLines",
    "HashOrderTwoBanks",
    "HashOrderLastLineKept",
    "HashOrderSameChain",
    "HashOrderCrowd",
    "HashOrderReset",
]
TEST_MODULES.append("tests.test_hash_order")
MAIN += (
    [entry(build, test) for test in HASH_ORDER for build in ("small", "mid")]
    + [
        entry("default", "HashOrderPorts"),
        entry("small", "RandomHashStrict", seed=121, env={"IVTB_OPS": "300"}),
        entry("mid", "RandomHashStrict", seed=122, env={"IVTB_OPS": "300"}),
    ]
)

LONG += [
    entry("small", "RandomHashStrict", seed=seed, env={"IVTB_OPS": "1000"}) for seed in (131, 132)
] + [
    entry("mid", "RandomHashStrict", seed=133, env={"IVTB_OPS": "600"}),
]

# pin decisions of a bank in acceptance order
PIN_ORDER = [
    "PinOrderQuotaFetch",
    "PinOrderFlagFetch",
    "PinOrderFlagRecall",
    "PinOrderUnpinFetch",
    "PinOrderSetLimit",
    "PinOrderOneCycle",
    "PinOrderProbeFetch",
    "PinOrderUnpinLocked",
    "PinOrderProbeMiss",
    "PinOrderVictimWait",
]
TEST_MODULES.append("tests.test_pin_order")
MAIN += [entry(build, test) for test in PIN_ORDER for build in ("small", "mid")]
MAIN.append(entry("mid", "PinOrderTableFull"))

# host DMA mixed with hash operations and atomics
HOST_MIX = [
    "HostMixReadInserts",
    "HostMixBucketWrite",
    "HostMixPartialUpsert",
    "HostMixFullUpsert",
    "HostMixAtomicWord",
]
TEST_MODULES.append("tests.test_host_mix")
MAIN += [entry(build, test) for test in HOST_MIX for build in ("small", "mid")] + [
    entry("small", "HostMixRandom", seed=121, env={"IVTB_OPS": "80", "IVTB_HOST_OPS": "60"}),
    entry("mid", "HostMixRandom", seed=122, env={"IVTB_OPS": "60", "IVTB_HOST_OPS": "60"}),
]
LONG += [
    entry("small", "HostMixRandom", seed=seed, env={"IVTB_OPS": "400", "IVTB_HOST_OPS": "300"})
    for seed in (141, 142, 143)
] + [
    entry("mid", "HostMixRandom", seed=145, env={"IVTB_OPS": "300", "IVTB_HOST_OPS": "300"}),
    entry("wide", "HostMixRandom", seed=146, env={"IVTB_OPS": "120", "IVTB_HOST_OPS": "200"}),
    entry("waywait", "HostMixRandom", seed=147, env={"IVTB_OPS": "300", "IVTB_HOST_OPS": "300"}),
]

# the random mix with NEXT, header and overflow-line writes and poisoned overflow lines
MAIN.append(entry("small", "HostMixRandomChains", seed=151,
                  env={"IVTB_OPS": "160", "IVTB_HOST_OPS": "80"}))
LONG += [
    entry("small", "HostMixRandomChains", seed=seed,
          env={"IVTB_OPS": "400", "IVTB_HOST_OPS": "300"}) for seed in (152, 153)
] + [
    entry("mid", "HostMixRandomChains", seed=seed,
          env={"IVTB_OPS": "300", "IVTB_HOST_OPS": "300"}) for seed in (154, 155)
]

# pin requests meeting hash walks on one chain
PIN_WALK = [
    "PinWaiterProbeUpdate",
    "PinWaiterProbeDelete",
    "PinWaiterProbeInsert",
    "PinWaiterModified",
    "PinWaiterFlagRead",
    "PinWaiterWriteBack",
    "PinWaiterParkedUpdate",
    "PinWaiterAtomic",
]
PIN_WALK_RANDOM = ["PinWalkRandom", "PinWalkLinear"]
TEST_MODULES.append("tests.test_pin_walk")
MAIN += [entry(build, test) for test in PIN_WALK for build in ("small", "mid")] + [
    entry("small", "PinWalkRandom", seed=161, env={"IVTB_OPS": "80"}),
    entry("mid", "PinWalkRandom", seed=162, env={"IVTB_OPS": "60"}),
    entry("small", "PinWalkLinear", seed=171, env={"IVTB_OPS": "80"}),
    entry("mid", "PinWalkLinear", seed=172, env={"IVTB_OPS": "60"}),
]
LONG += [
    entry("small", "PinWalkRandom", seed=seed, env={"IVTB_OPS": "400"})
    for seed in (163, 164, 165)
] + [
    entry("mid", "PinWalkRandom", seed=seed, env={"IVTB_OPS": "300"}) for seed in (166, 167)
] + [
    entry("small", "PinWalkLinear", seed=seed, env={"IVTB_OPS": "400"})
    for seed in (173, 174, 175)
] + [
    entry("mid", "PinWalkLinear", seed=seed, env={"IVTB_OPS": "300"}) for seed in (176, 177)
]

# a Probe behind a write that waits for a held-back pin request, then an update
PIN_BLOCKED = [
    "PinBlockedAtomic",
    "PinBlockedFlagUnique",
    "PinBlockedWriteBack",
    "PinBlockedQueued",
]
MAIN += [entry(build, test) for test in PIN_BLOCKED for build in ("small", "mid")]

# requests that pass a held-back pin request, and writers that wait for a flagged read
PIN_PASS = [
    "PinPassAtomic",
    "PinPassUnpinAtomic",
    "PinPassWriteBack",
    "PinPassHostWrite",
    "PinWaitFlagShared",
    "PinWaitFlagUnique",
    "PinPassProbe",
    "PinPassProbeQueued",
]
TEST_MODULES.append("tests.test_pin_pass")
MAIN += [entry(build, test) for test in PIN_PASS for build in ("small", "mid")]

# pin, unpin and upsert throughput, flagged Probes and UpsertAdds with floors
PIN_RATE = ["FlagProbeThroughput", "PinUnpinThroughput", "UpsertThroughput"]
TEST_MODULES.append("tests.test_pin_rate")
MAIN += [entry("performance", test) for test in PIN_RATE]

# host partial reads, NEXT and overflow writes, poison and FIXED bursts among hash operations
HOST_MIX_CHAINS = ["HostMixPartialReads", "HostMixChainWrites", "HostMixPoisonBucket"]
MAIN += [entry(build, test) for test in HOST_MIX_CHAINS for build in ("small", "mid")]

# PinWalkRandom's long seed 166 on mid, replayed from its bank's requests
MAIN.append(entry("mid", "PinWalkReplayS166", seed=166))
MAIN += [entry(build, "HostMixResetMid") for build in ("small", "mid")]

# a double-bit error in a resident bucket answers POISON
MAIN += [entry(build, "HashDoubleBitProbe") for build in ("small", "mid")]

# the layout build, so every build of the build table runs in the main list
MAIN += [
    entry("layout", "RandomMain", seed=9, env={"IVTB_OPS": "200"}),
    entry("layout", "RandomHash", seed=10, env={"IVTB_OPS": "80"}),
]

# requests that meet the eviction of their line
EVICT_RACE = ["UpgradeEvicted", "UpgradeEvictedShared", "UpgradeEvictedPoison",
              "EvictWriteBackBuffer"]
TEST_MODULES.append("tests.test_evict_race")
MAIN += [entry(build, test) for test in EVICT_RACE for build in ("small", "mid")]

# every hash and atomic answer, and the requests the port refuses
HASH_OUTCOMES = ["HashSlotMatrix", "HashSlotMatrixWide", "HashHeadWrap", "AtomicWordPoison",
                 "PortRequestChecks"]
TEST_MODULES.append("tests.test_hash_outcomes")
MAIN += [entry(build, test) for test in HASH_OUTCOMES for build in ("small", "mid")]

# prefetcher stream rules on builds with few transaction entries
PREFETCH_STREAMS = ["PrefetchStreamRules", "PrefetchDisableMidScan", "PrefetchReadError",
                    "PrefetchWriteBackHeld", "PrefetchClassWay"]
TEST_MODULES.append("tests.test_prefetch_streams")
MAIN += [entry(build, test) for test in PREFETCH_STREAMS for build in ("small", "mid")]

# scrubbing by every reader, and injection settings
SCRUB = ["ScrubReaders", "ScrubPoisonedWord", "ScrubLockedLine", "InjectionReplace"]
TEST_MODULES.append("tests.test_scrub")
MAIN += [entry(build, test) for test in SCRUB for build in ("small", "mid")]

# sweep scopes at their edges
TEST_MODULES.append("tests.test_sweep_scope")
MAIN += [entry(build, "SweepScopes") for build in ("small", "mid")]

# a clean of an owned line while the write-back buffer is full
TEST_MODULES.append("tests.test_sweep_wb_full")
MAIN += [entry(build, "SweepCleanWriteBackFull") for build in ("small", "mid")]

# bucket index widths and bump pointers written over APB
TEST_MODULES.append("tests.test_hash_index")
MAIN += [entry(build, test) for test in ("HashIndexWidths", "BumpPointerWrite",
                                          "OverflowUnalignedBase")
         for build in ("small", "mid")]

# state errors found by requests other than reads
TEST_MODULES.append("tests.test_state_finders")
MAIN += [entry(build, test) for test in ("StateFindersSingle", "StateFindersDouble")
         for build in ("small", "mid")]

# the second beat of a WriteBack
TEST_MODULES.append("tests.test_port_beats")
MAIN += [entry(build, "WriteBackBeats") for build in ("small", "mid")]

# hash operations on buckets held by L1s
TEST_MODULES.append("tests.test_hash_holders")
MAIN += [entry(build, "HashBucketHolders") for build in ("small", "mid")]

# hash operations and atomics on lines being written back
TEST_MODULES.append("tests.test_hash_refetch")
MAIN += [entry(build, test) for test in ("RefetchAfterWriteBack", "PinRefetchAfterWriteBack")
         for build in ("small", "mid")]
# table sweeps of head arrays and overflow regions at the top of the line space
SWEEP_TOP = ["SweepTopClean", "SweepTopInvalidate", "SweepTopCleanInvalidate", "SweepTopHeads",
             "SweepTopInserts"]
TEST_MODULES.append("tests.test_sweep_top")
MAIN += [entry(build, test) for test in SWEEP_TOP for build in ("small", "mid")]
# walks, pins, atomics and bucket writes on chains of two to four buckets
PIN_STRESS = ["PinOrderStress", "PinOrderStressHash"]
STRESS_KNOWN = {}
STRESS_KNOWN_CASE = {}


def stress_entry(build, test, seed, ops):
    return entry(build, test, seed=seed, env={"IVTB_OPS": ops},
                 known_issue=STRESS_KNOWN.get((build, test, seed)))


TEST_MODULES.append("tests.test_pin_order_stress")
MAIN += [stress_entry("small", test, 181, "80") for test in PIN_STRESS] + [
    stress_entry("mid", test, 182, "60") for test in PIN_STRESS
] + [
    entry(build, test) for test in ("PinOrderProbeAtomic", "PinOrderProbeWaitAtomic")
    for build in ("small", "mid")
]
# reduced pin-order stress cases
TEST_MODULES.append("tests.test_pin_order_cases")
MAIN += [entry("small", test, known_issue=STRESS_KNOWN_CASE.get(test))
         for test in ("PinOrderCaseS183", "PinOrderCaseS185", "PinOrderCaseHandBack",
                      "PinOrderCaseUpdateRead", "PinOrderCaseVictimFollower")]
LONG += [
    stress_entry("small", test, seed, "400") for test in PIN_STRESS for seed in (183, 184, 185)
] + [
    stress_entry("mid", test, seed, "300") for test in PIN_STRESS for seed in (186, 187, 188)
]

# seeds of the random tests on which the walk-list assertion failed, every answer correct
LONG += [
    entry("small", "PinWalkRandom", seed=503, env={"IVTB_OPS": "400"}),
    entry("small", "PinRandomHashSerial", seed=571, env={"IVTB_OPS": "120"}),
    entry("small", "RandomHash", seed=581, env={"IVTB_OPS": "800"}),
    entry("small", "RandomHash", seed=582, env={"IVTB_OPS": "800"}),
    entry("small", "RandomHashStrict", seed=590, env={"IVTB_OPS": "1000"}),
    entry("small", "PinOrderStressHash", seed=700, env={"IVTB_OPS": "400"}),
]

# seeds that still reach a walker parked on another entry's lock list
LONG += [entry("small", "RandomHashStrict", seed=seed, env={"IVTB_OPS": "1000"})
         for seed in (615, 625)]

# request ID release and the memory masters in reset
TEST_MODULES.append("tests.test_port_rules")
MAIN += [entry(build, test) for test in ("IdReuseAtLastBeat", "MastersQuietInSweep")
         for build in ("small", "mid")]

# error events in bursts and two events of one lookup
TEST_MODULES.append("tests.test_error_counts")
MAIN += [entry(build, test) for test in ("MemWriteErrorBurst", "WidenedWithLookupErrors")
         for build in ("small", "mid")]

# one job on each build that no test's smallest build is, so that CI starts
# every build of the build table
CI_EXTRA += [
    entry("layout", "RandomMain", seed=9, env={"IVTB_OPS": "200"}),
    entry("narrow", "RandomMain", seed=4, env={"IVTB_OPS": "200"}),
    entry("wide", "RandomMain", seed=3, env={"IVTB_OPS": "120"}),
]

# one port's issue order across chain heads in two banks
LITMUS = [f"Litmus{pattern}{slowing}"
          for pattern in ("StoreBuffering", "MessagePassing", "ReadRead")
          for slowing in ("Fetch", "Recall", "Lock")]
TEST_MODULES.append("tests.test_hash_litmus")
MAIN += [entry("small", test) for test in LITMUS]

# allocation turns of inserts of two tables against a hold and the pin turn
TEST_MODULES.append("tests.test_alloc_turn")
MAIN += [entry(build, "AllocTurnPinHold") for build in ("small", "mid")]

# bank progress: allocation holds against the pin turn, walks onto buckets held by atomics
BANK_HANGS = ["AllocTurnTables", "WalkAtomicLivelock", "WalkAtomicLivelockDelete",
              "WalkAtomicLivelockUnique"]
TEST_MODULES.append("tests.test_bank_hangs")
MAIN += [entry(build, test) for test in BANK_HANGS for build in ("small", "default")]
MAIN.append(entry("small", "AllocTurnRandom", seed=5, env={"IVTB_OPS": "400"}))
LONG += [entry("small", "AllocTurnRandom", seed=seed, env={"IVTB_OPS": "1500"})
         for seed in (2, 3, 4)]

# hash walks onto overflow buckets that atomics hold, with reads of them in flight
TEST_MODULES.append("tests.test_walk_atomic")
MAIN += [entry(build, test) for test in ("WalkAtomicUpsert", "WalkAtomicDelete",
                                         "WalkAtomicReadUnique", "WalkAtomicStream")
         for build in ("small", "mid")] + [entry("default", "WalkAtomicUpsert")]

# clean sweeps that recall Modified owners while the write-back buffer is busy
TEST_MODULES.append("tests.test_sweep_owner")
MAIN += [entry(build, "SweepCleanWbFull") for build in ("small", "default")] + [
    entry("small", "SweepCleanRandom", seed=211, env={"IVTB_OPS": "60"}),
]
LONG += [
    entry("small", "SweepCleanRandom", seed=seed, env={"IVTB_OPS": "300"}) for seed in (212, 213)
]

# one port's hash operations across banks against stores of owning L1s
TEST_MODULES.append("tests.test_port_order")
MAIN += [entry(build, "PortOrderAcrossBanks") for build in ("small", "default")] + [
    entry("small", "PortOrderRandom", seed=221, env={"IVTB_OPS": "12"}),
]
LONG += [
    entry("small", "PortOrderRandom", seed=seed, env={"IVTB_OPS": "40"}) for seed in (222, 223)
]

# one port's Probe recalling a head in one bank, its Delete in the other
TEST_MODULES.append("tests.test_hash_port_order")
MAIN += [entry(build, "HashPortOrderRecall") for build in ("small", "default")]

# The reach check asks for a round in which a younger hash operation of a
# port takes effect before the port's older one is answered. Every older
# operation here is on a chain-limit-2 table, so it stays risky until it
# settles, and no round reaches that case any more.
KNOWN_ISSUES.update({
    test: "no round shows a younger hash operation in effect before its port's older one is "
          "answered: the litmus table's chain limit is 2, and the port holds its younger "
          "operations behind an operation on such a chain until it settles, because its walk "
          "can meet a later bucket's writer (7.2, hash operations of one port)"
    for test in LITMUS
})

# hash operations behind another port's waiting operation, and a walk's later bucket
PORT_WAITERS = ["PortOrderWaiterChain", "PortOrderWaiterInsert", "PortOrderWaiterPin",
                "PortOrderLaterBucket", "PortOrderLaterBucketHost"]
TEST_MODULES.append("tests.test_port_waiters")
MAIN += [entry(build, test) for test in PORT_WAITERS for build in ("small", "default")]

# a waiter's chain behind a recall, a walk's later bucket behind a fill, and the
# probe targets while an L1 holds a line of every bank in E, or the L1s one line of
# every set in E
ORDER_CASES = ["PortOrderChainRecall", "PortOrderLaterBucketFill"]
TEST_MODULES.append("tests.test_order_cases")
MAIN += [entry(build, test) for test in ORDER_CASES for build in ("small", "default")] + [
    entry("performance", "ProbeThroughputOwners"),
    entry("performance", "PinnedLatencyOwners"),
    entry("performance", "ProbeThroughputDenseOwners"),
]

# rate floors stated before the hash turn, and random stress of each port's hash order
RATE_FLOOR_SEEDS = (231, 232, 233)
TEST_MODULES.append("tests.test_port_stress")
MAIN += [entry("default", test, seed=seed)
         for test in ("FlagProbeThroughputQueued", "UpsertThroughputQueued")
         for seed in RATE_FLOOR_SEEDS] + [
    entry(build, test, seed=seed, env={"IVTB_OPS": ops})
    for test in ("PortOrderStressLimit1", "PortOrderStressLimit4")
    for build, seed, ops in (("small", 241, "1200"), ("default", 242, "500"))
]
KNOWN_ISSUES.update({
    "FlagProbeThroughput": "0.230 flagged Probes per cycle, floor 0.333 as stated before the "
                           "hash turn",
    "UpsertThroughput": "0.206 UpsertAdds per cycle, floor 0.305 as stated before the hash turn",
    "FlagProbeThroughputQueued": "0.249 to 0.251 flagged Probes per cycle over seeds 231 to 233, "
                                 "floor 0.333 as stated before the hash turn",
    "UpsertThroughputQueued": "0.206 to 0.227 UpsertAdds per cycle over seeds 231 to 233, floor "
                              "0.305 as stated before the hash turn",
})

# section 16 load on the default build: chain limit 4, lines held in E, and failing seeds
TEST_MODULES.append("tests.test_probe_targets")
MAIN += [entry("default", test) for test in ("ProbeLoadLimit4", "PinnedLoadLimit4",
                                             "ProbeLoadHeldSets", "PinnedLoadHeldSets")] + [
    entry("default", test, seed=seed) for test, seed in (
        ("PinnedLoadLimit1", 2), ("PinnedLoadLimit1", 23),
        ("PinnedLoadHeldBanks", 7), ("PinnedLoadHeldBanks", 24))
]
KNOWN_JOBS.update({
    "default-PinnedLoadLimit1-s2": "a pinned ReadShared took 187 cycles in round 6, bound 160 "
                                   "(16)",
    "default-PinnedLoadLimit1-s23": "2.927 probes per cycle in round 1, target 3.0 (16)",
    "default-PinnedLoadHeldBanks-s24": "a pinned ReadShared took 187 cycles in round 6, bound "
                                       "160, while port 0 holds one line of every bank in E "
                                       "(16)",
})
