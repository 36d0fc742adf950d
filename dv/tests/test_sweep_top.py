# -----------------------------------------------------------------------------
# test_sweep_top.py : table sweeps of regions at the top of the line space
# -----------------------------------------------------------------------------

import pyuvm

from env.maint import MaintDriver
from model import registers as regs
from model.hash_table import Descriptor
from model.registers import OP_CLEAN, OP_CLEAN_INVALIDATE, OP_INVALIDATE
from model.sweep import SweepScope
from tests import hash_expect as hx
from tests.test_hash_directed import HashTest
from tests.test_ras import SweepKinds

LINE_SPACE = 1 << 34
TABLE = 6


class SweepTopKinds(SweepKinds):
    """A table sweep whose overflow region starts three lines per bank below
    the top of the line address space and is sized eight lines per bank, so
    its end passes the top. The region ends at the last line, and the lines
    at the bottom of the space that a wrapped end would reach lie outside the
    scope. Lines in every state inside and outside the scope are checked as
    in the other table sweeps."""

    by_table = True

    def descriptor(self):
        p = self.params
        return Descriptor(enable=True, chain_limit=2, log2_buckets=2, base=0x3_1000,
                          ovf_base=LINE_SPACE - 3 * p.banks, ovf_lines=8 * p.banks)

    def lines(self, desc):
        p = self.params
        wrapped_end = desc.ovf_base + desc.ovf_lines - LINE_SPACE
        inside = [desc.base + 1, desc.ovf_base, desc.ovf_base + p.banks + 1,
                  LINE_SPACE - 2, LINE_SPACE - 1]
        outside = [desc.base + 4, desc.ovf_base - 1, 0, 1, wrapped_end - 1]
        return inside, outside

    async def lay_out(self):
        desc = self.descriptor()
        await self.maint.write_descriptor(TABLE, desc)
        scope = SweepScope.by_table(TABLE, desc)
        inside, outside = self.lines(desc)

        # the model's scope must agree with the layout
        for line in inside:
            self.expect(line in scope, f"line {line:#x} meant to be in {scope} is not")
        for line in outside:
            self.expect(line not in scope, f"line {line:#x} meant to be outside {scope} is not")
        return inside, outside, scope


@pyuvm.test()
class SweepTopClean(SweepTopKinds):
    op = OP_CLEAN


@pyuvm.test()
class SweepTopInvalidate(SweepTopKinds):
    op = OP_INVALIDATE


@pyuvm.test()
class SweepTopCleanInvalidate(SweepTopKinds):
    op = OP_CLEAN_INVALIDATE


# =============================================================================
# Head buckets past the top
# =============================================================================
@pyuvm.test()
class SweepTopHeads(SweepTopKinds):
    """Head bucket addresses are taken modulo 2**34, so a bucket array that
    starts two lines below the top continues at line 0. A clean-invalidate
    by table covers all four heads and the overflow region, and leaves the
    lines just past both ends untouched."""

    op = OP_CLEAN_INVALIDATE

    def descriptor(self):
        p = self.params
        return Descriptor(enable=True, chain_limit=2, log2_buckets=2, base=LINE_SPACE - 2,
                          ovf_base=0x3_2000, ovf_lines=2 * p.banks)

    def lines(self, desc):
        inside = [LINE_SPACE - 2, LINE_SPACE - 1, 0, 1, desc.ovf_base + 1]
        outside = [LINE_SPACE - 3, 2, desc.ovf_base - 1, desc.ovf_base + desc.ovf_lines]
        return inside, outside


# =============================================================================
# Overflow buckets at the top taken by inserts
# =============================================================================
@pyuvm.test()
class SweepTopInserts(HashTest):
    """Inserts build a chain of three buckets in every bank, whose two
    overflow buckets are the bank's last two lines below the top of the line
    address space, written in the cache only. A clean-invalidate by table
    must write every head and overflow bucket to memory as the hash model
    holds it and write no line outside the scope. Every key then probes HIT
    from the buckets read again from memory."""

    async def body(self):
        p, bench = self.params, self.bench
        table = 3
        first = LINE_SPACE - 2 * p.banks
        desc = await self.table(table, limit=4, log2=4, ovf_base=first, ovf_lines=6 * p.banks)
        scope = SweepScope.by_table(table, desc)
        kept = []
        for bank in range(p.banks):
            head = self.head_line(table, bank + p.banks)
            keys = self.keys(table, head, 9)
            for index, key in enumerate(keys):
                await self.run(index % p.ports, hx.INSERT, table, key, 0x5000 + index)
            kept += keys
        top = list(range(first, LINE_SPACE))
        missing = [line for line in top if line not in self.written]
        self.expect(not missing, f"inserts took no bucket at lines {[hex(x) for x in missing]}")

        # clean-invalidate by table
        maint = MaintDriver(bench, self.apb)
        self.allow_errors()
        since = bench.cycle
        written = sorted(line for line in self.written if line in scope)
        await maint.run(OP_CLEAN_INVALIDATE, scope)
        stored = {entry[1] for master in bench.masters for entry in master.log
                  if entry[0] == "write" and entry[2] >= since}
        outside = sorted(line for line in stored if line not in scope)
        self.expect(not outside, f"the sweep wrote lines outside {scope}: "
                                 f"{[hex(line) for line in outside]}")
        for line in written:
            self.expect(line in stored, f"bucket {line:#x} was not written by the sweep")
            self.expect(bench.memory.peek(line) == bench.model.value(line),
                        f"memory does not hold bucket {line:#x} as the model does")
        await self.apb.write(regs.IRQ_STATUS, 0xFF)
        bench.irq_allowed = False

        # every chain read again from memory
        since = bench.cycle
        for index, key in enumerate(kept):
            request = await self.run(index % p.ports, hx.PROBE, table, key)
            self.expect(request.result == hx.RESULT_NAMES.index("HIT"),
                        f"{request} after the clean-invalidate gave "
                        f"{hx.RESULT_NAMES[request.result]}")
        fetched = {entry[1] for master in bench.masters for entry in master.log
                   if entry[0] == "read" and entry[2] >= since}
        dropped = [line for line in written if line not in fetched]
        self.expect(not dropped, f"buckets {[hex(line) for line in dropped]} were still cached "
                                 f"after the clean-invalidate")
