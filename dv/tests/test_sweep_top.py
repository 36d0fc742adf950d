# -----------------------------------------------------------------------------
# test_sweep_top.py : table sweeps of regions at the top of the line space
# -----------------------------------------------------------------------------

import pyuvm

from model.hash_table import Descriptor
from model.registers import OP_CLEAN, OP_CLEAN_INVALIDATE, OP_INVALIDATE
from model.sweep import SweepScope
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
