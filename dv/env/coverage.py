# -----------------------------------------------------------------------------
# coverage.py : test-plan cover points of the main path
# -----------------------------------------------------------------------------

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


def export(filename):
    coverage_db.export_to_yaml(filename)


def report(logger):
    coverage_db.report_coverage(logger.info, bins=False)
