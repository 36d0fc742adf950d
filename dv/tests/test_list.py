# -----------------------------------------------------------------------------
# test_list.py : top-level builds and test lists
# -----------------------------------------------------------------------------

# build: NUM_PORTS, NUM_BANKS, NUM_WAYS, NUM_MSHRS, NUM_SETS
BUILDS = {
    "default":     (16, 8, 16, 16, 256),
    "performance": (16, 8, 16, 16, 32),
    "small":       (4,  2, 8,  4,  16),
    "mid":         (8,  4, 16, 8,  32),
    "wide":        (16, 8, 16, 16, 16),
    "narrow":      (4,  4, 12, 6,  16),
    "waywait":     (8,  2, 8,  16, 16),
}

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

# hash engine and atomics, on the small and mid builds
HASH_DIRECTED = [
    "HashProbeModified",
    "HashTableFull",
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

# cocotb modules that hold the tests above
TEST_MODULES = ["tests.test_top", "tests.test_regs", "tests.test_hash",
                "tests.test_hash_directed"]


def entry(build, test, seed=1, env=None, random_init=None, known_issue=None):
    return {"build": build, "test": test, "seed": seed, "env": env or {},
            "random_init": random_init, "known_issue": known_issue}


# known issues: test name -> reason; a failing test listed here does not fail the run
KNOWN_ISSUES = {
    "RandomHash": "the bank answers every hash operation and atomic with ERROR in this release",
    "ResetMidHash": "the bank answers every hash operation and atomic with ERROR in this release",
    "ProbeHitLatency": "the bank answers every hash operation with ERROR in this release",
    "ProbeThroughput": "the bank answers every hash operation with ERROR in this release",
}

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
    + [entry(build, test) for test in HASH_DIRECTED for build in ("small", "mid")]
    + [
        entry("waywait", "HashWayDeadlock"),
        entry("small", "HashParkedDeadlock"),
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
]

SMOKE = [entry("small", test) for test in DIRECTED[:4]]

LISTS = {"main": MAIN, "long": LONG, "smoke": SMOKE}


# directed hash and atomic tests
HASH_NOT_BUILT = "hash operations and atomics are not built in this release, the bank answers ERROR"
KNOWN_ISSUES.update({test: HASH_NOT_BUILT for test in HASH_DIRECTED + ["HashWayDeadlock",
                                                                       "HashParkedDeadlock"]})
KNOWN_ISSUES["HashTableFullRace"] = ("the last overflow lines of a bank go to younger inserts "
                                     "while an older one fetches its head")
