# -----------------------------------------------------------------------------
# coverage.py : test-plan cover points of the main path
# -----------------------------------------------------------------------------

from builds import BUILDS
from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db

COHERENT_OPS = ["ReadShared", "ReadUnique", "Upgrade"]
OUTCOMES = ["hit", "miss"]
DIRECTORY = ["none", "shared", "owner_clean", "owner_dirty"]
HELD = ["I", "S", "E", "M", "M_wb"]
BACKPRESSURE = ["rsp_stall", "snp_stall", "snpr_stall", "credit_wait",
                "ar_stall", "aw_stall", "w_stall", "r_stall", "b_stall"]


@CoverPoint("top.request.opcode", xf=lambda op, outcome, directory: op, bins=COHERENT_OPS)
@CoverPoint("top.request.outcome", xf=lambda op, outcome, directory: outcome, bins=OUTCOMES)
@CoverPoint("top.request.directory", xf=lambda op, outcome, directory: directory,
            bins=DIRECTORY)
@CoverCross("top.request.cross",
            items=["top.request.opcode", "top.request.outcome", "top.request.directory"],
            ign_bins=[("Upgrade", None, "owner_clean"), ("Upgrade", None, "owner_dirty")])
def sample_request(op, outcome, directory):
    pass


@CoverPoint("top.release.kind", xf=lambda kind, stale: kind, bins=["WriteBack", "Evict"])
@CoverPoint("top.release.stale", xf=lambda kind, stale: stale, bins=[False, True])
@CoverCross("top.release.cross", items=["top.release.kind", "top.release.stale"])
def sample_release(kind, stale):
    pass


@CoverPoint("top.snoop.kind", xf=lambda kind, held, cause: kind,
            bins=["Invalidate", "Downgrade"])
@CoverPoint("top.snoop.held", xf=lambda kind, held, cause: held, bins=HELD)
@CoverPoint("top.snoop.cause", xf=lambda kind, held, cause: cause,
            bins=["request", "eviction"])
@CoverCross("top.snoop.cross", items=["top.snoop.kind", "top.snoop.held"])
@CoverCross("top.snoop.eviction",
            items=["top.snoop.cause", "top.snoop.held"])
def sample_snoop(kind, held, cause):
    pass


@CoverPoint("top.backpressure", xf=lambda kind: kind, bins=BACKPRESSURE)
def sample_backpressure(kind):
    pass


@CoverPoint("top.memory.read_error", xf=lambda kind: kind, bins=["read_error", "write_error"])
def sample_memory_error(kind):
    pass


@CoverPoint("top.poison.opcode", xf=lambda op, outcome: op, bins=COHERENT_OPS)
@CoverPoint("top.poison.outcome", xf=lambda op, outcome: outcome, bins=OUTCOMES)
@CoverCross("top.poison.cross", items=["top.poison.opcode", "top.poison.outcome"])
def sample_poison(op, outcome):
    pass


@CoverPoint("top.merge.readers", xf=lambda count: min(count, 4), bins=[2, 3, 4])
def sample_merge(count):
    pass


# =============================================================================
# Engine responses, refusals and error codes
# =============================================================================
# Every result that the specification allows for each opcode, and the grants
# of the coherent requests; unknown opcodes (12 to 15) are one row.
RESPONSES = (
    ["ReadShared:S", "ReadShared:E", "ReadUnique:E", "Upgrade:E_without_data",
     "Upgrade:E_with_data", "WriteBack:OK", "Evict:OK"]
    + [f"Probe:{r}" for r in ("HIT", "MISS", "POISON", "ERROR")]
    + [f"Insert:{r}" for r in ("INSERTED", "EXISTS", "TABLE_FULL", "CHAIN_LIMIT", "POISON",
                               "ERROR")]
    + [f"UpsertAdd:{r}" for r in ("HIT", "INSERTED", "TABLE_FULL", "CHAIN_LIMIT", "POISON",
                                  "ERROR")]
    + [f"Delete:{r}" for r in ("HIT", "MISS", "POISON", "ERROR")]
    + ["PIN:OK", "PIN:PIN_REFUSED", "UNPIN:OK", "UNPIN:ERROR",
       "Atomic:OK", "Atomic:POISON", "Atomic:ERROR", "unknown:ERROR"]
)

# refusals: the four pin refusal causes for PIN and for a pin flag, the two
# UNPIN errors and the four causes of an ERROR answered by the port
REFUSALS = (
    [f"PIN:{cause}" for cause in ("set limit", "quota", "pin table full", "count saturated")]
    + [f"pin flag:{cause}" for cause in ("set limit", "quota", "pin table full")]
    + ["UNPIN:UNPIN_UNPINNED", "UNPIN:QUOTA_UNDERFLOW"]
    + ["port:BAD_OPCODE", "port:BAD_ATOMIC_OP", "port:TABLE_DISABLED", "port:MISALIGNED"]
)

ERROR_CODES = ["DUP_ID", "NO_CREDIT", "BAD_OPCODE", "TABLE_DISABLED", "MISALIGNED",
               "MEM_READ", "MEM_WRITE", "DATA_CORRECTED", "DATA_UNCORR", "TAG_PARITY",
               "TAG_UNCORR", "STATE_CORRECTED", "STATE_UNCORR", "UNPIN_UNPINNED",
               "QUOTA_UNDERFLOW", "CORRUPT_CHAIN", "IO_FIXED_BURST", "PART_WIDENED",
               "PINNED_IN_SWEEP"]


@CoverPoint("top.response.result", xf=lambda name: name, bins=RESPONSES)
def sample_response(name):
    pass


@CoverPoint("top.refusal", xf=lambda name: name, bins=REFUSALS)
def sample_refusal(name):
    pass


@CoverPoint("top.error.code", xf=lambda code: code, bins=list(range(1, len(ERROR_CODES) + 1)))
def sample_error_code(code):
    pass


# =============================================================================
# Races of the coherence section, builds and corner cases
# =============================================================================
RACES = ["write_back_race_invalidate", "write_back_race_downgrade", "upgrade_non_sharer",
         "silent_drop_invalidate", "silent_drop_downgrade", "snoop_ahead_of_read",
         "evict_against_snoop"]

CORNERS = ["probe_modified_bucket", "host_full_write_pinned_bucket",
           "insert_full_bucket_overflow_exhausted", "unpin_at_victim_choice",
           "double_bit_probe_poison"]


@CoverPoint("top.race", xf=lambda name: name, bins=RACES)
def sample_race(name):
    pass


def build_name(params):
    values = (params.ports, params.banks, params.ways, params.mshrs, params.sets)
    for name, build in BUILDS.items():
        if values == (build["NUM_PORTS"], build["NUM_BANKS"], build["NUM_WAYS"],
                      build["NUM_MSHRS"], build["NUM_SETS"]):
            return name
    return "unlisted"


@CoverPoint("top.build", xf=lambda name: name, bins=list(BUILDS))
def sample_build(name):
    pass


@CoverPoint("top.corner", xf=lambda name: name, bins=CORNERS)
def sample_corner(name):
    pass


def export(filename):
    coverage_db.export_to_yaml(filename)


def report(logger):
    coverage_db.report_coverage(logger.info, bins=False)
