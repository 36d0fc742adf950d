# -----------------------------------------------------------------------------
# test_sweep_scope.py : sweep scopes at their edges
# -----------------------------------------------------------------------------

import pyuvm

from model import registers as regs
from model.hash_table import Descriptor
from model.registers import OP_CLEAN, OP_CLEAN_INVALIDATE, OP_INVALIDATE
from model.sweep import SweepScope
from tests.test_ras import RasTest

HIGH_LINES = 1 << 27


@pyuvm.test()
class SweepScopes(RasTest):
    """Sweeps over scopes at their edges, each judged by the sweep model at
    DONE: an empty range (END equal to START, and END below START) touches
    no line, byte addresses with low bits set are taken as their lines,
    ranges above 4 GiB use the HI registers, a table scope covers a single
    head bucket and an overflow region in every bank, a table with no
    overflow region covers its heads only, and OP 0 by table touches
    nothing. Lines are dirty with no holder, Modified, exclusive or shared
    in L1s, and clean."""

    async def setup_lines(self, lines):
        p = self.params
        for index, line in enumerate(lines):
            kind = index % 5
            if kind == 0:
                await self.make_dirty(line, index % p.ports)
            elif kind == 1:
                await self.make_modified(line, index % p.ports)
            elif kind == 2:
                await self.make_exclusive(line, index % p.ports)
            elif kind == 3:
                await self.make_shared(line, (index % p.ports, (index + 1) % p.ports))
            else:
                await self.make_clean(line, index % p.ports)

    def holders(self, lines):
        return {line: tuple(b.state(line) for b in self.bench.bfms) for line in lines}

    async def empty_sweep(self, op, start_line, end_line, lines, what):
        bench = self.bench
        held = self.holders(lines)
        writes = self.memory_writes()
        await self.maint.write_range(start_line, end_line)
        sweep = await self.maint.start(op, SweepScope([]), write_scope=False)
        await self.maint.wait_done(sweep)
        self.irq_status |= regs.IRQ_MAINT_DONE
        await bench.cycles(100)
        self.expect(self.memory_writes() == writes,
                    f"{what}: {self.memory_writes() - writes} memory writes")
        self.expect(self.holders(lines) == held, f"{what}: an L1 copy changed")
        for line in lines:
            self.expect(await self.cached(line), f"{what}: line {line:#x} was dropped")

    async def ras_body(self):
        p = self.params
        base = 0x5_0000
        lines = [base + offset for offset in range(4 * p.banks)]
        await self.setup_lines(lines)

        # empty ranges
        await self.empty_sweep(OP_CLEAN_INVALIDATE, base + 4, base + 4, lines, "END = START")
        await self.empty_sweep(OP_INVALIDATE, base + 9, base + 2, lines, "END below START")

        # byte addresses with low bits set
        first, end = base + 3, base + 3 + 2 * p.banks
        await self.write(regs.MAINT_START_LO, ((first << 6) | 0x2B) & 0xFFFF_FFFF)
        await self.write(regs.MAINT_END_LO, ((end << 6) | 0x3F) & 0xFFFF_FFFF)
        await self.write(regs.MAINT_START_HI, first >> 26)
        await self.write(regs.MAINT_END_HI, end >> 26)
        for offset, line in ((regs.MAINT_START_LO, first), (regs.MAINT_END_LO, end)):
            await self.expect_reg(offset, (line << 6) & 0xFFFF_FFFF)
        sweep = await self.maint.start(OP_CLEAN, SweepScope.by_range(first, end),
                                       write_scope=False)
        await self.maint.wait_done(sweep)
        self.irq_status |= regs.IRQ_MAINT_DONE

        # above 4 GiB
        high = [HIGH_LINES * 5 + 0x40 + offset for offset in range(3 * p.banks)]
        await self.setup_lines(high)
        await self.sweep(OP_CLEAN_INVALIDATE, SweepScope.by_range(high[1], high[-2]))
        for line in (high[0], high[-1]):
            self.expect(await self.cached(line), f"line {line:#x} outside the range was dropped")

        # a single head bucket and an overflow region in every bank
        table = 6
        desc = Descriptor(True, False, 4, 0, 0x5_2000, 0x5_3000, 5 * p.banks + 1)
        await self.maint.write_descriptor(table, desc)
        in_table = [desc.base, desc.base + 1] + [desc.ovf_base + k for k in
                                                  range(0, 5 * p.banks + 3)]
        await self.setup_lines(in_table)
        await self.sweep(OP_CLEAN, SweepScope.by_table(table, desc))
        await self.sweep(OP_INVALIDATE, SweepScope.by_table(table, desc))

        # no overflow region, and OP 0 by table
        bare = Descriptor(True, True, 1, 3, 0x5_4000, 0x5_5000, 0)
        await self.maint.write_descriptor(table + 1, bare)
        heads = [bare.base + k for k in range(-1, 9)] + [bare.ovf_base, bare.ovf_base + 1]
        await self.setup_lines(heads)
        await self.sweep(OP_CLEAN_INVALIDATE, SweepScope.by_table(table + 1, bare))
        await self.setup_lines([bare.base + k for k in range(3)])
        writes = self.memory_writes()
        await self.sweep(regs.OP_NONE, SweepScope.by_table(table + 1, bare))
        self.expect(self.memory_writes() == writes, "OP 0 by table wrote memory")
        await self.expect_no_events("sweeps at the scope edges")
        await self.clear_irq()
