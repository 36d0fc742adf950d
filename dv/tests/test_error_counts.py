# -----------------------------------------------------------------------------
# test_error_counts.py : every error event counted, in bursts and pairs
# -----------------------------------------------------------------------------

import cocotb
import pyuvm

from model import registers as regs
from model.registers import OP_CLEAN, TARGET_STATE, TARGET_TAG
from model.sweep import SweepScope
from tests.test_ras import InjectionTest, RasTest


# =============================================================================
# Write errors returned on both masters at once
# =============================================================================
@pyuvm.test()
class MemWriteErrorBurst(RasTest):
    """A clean sweep writes back sixteen dirty lines, half on each master.
    Every write response is held, then all are released together with
    SLVERR, so both masters raise MEM_WRITE in back-to-back cycles. Every
    event is counted, and every event is either logged or counted in
    ERR_LOG_OVERFLOW."""

    lines_in_burst = 16

    async def ras_body(self):
        p, bench = self.params, self.bench
        first = p.line_at(0, 0, 5)
        lines = list(range(first, first + self.lines_in_burst))
        masters = {bench.masters[0].master_of(line) for line in lines}
        self.expect(masters == {0, 1}, f"burst lines use masters {sorted(masters)}, not both")

        for index, line in enumerate(lines):
            await self.make_dirty(line, index % p.ports)
        for master in bench.masters:
            master.held_lines.update(lines)
        bench.configure_memory(write_error_rate=1.0)

        sweep = cocotb.start_soon(self.sweep(OP_CLEAN, SweepScope.by_range(first, lines[-1] + 1)))
        await bench.wait_until(lambda: sum(len(m.b_queue) for m in bench.masters) == len(lines),
                               5000, "every write-back waiting for its response")
        for master in bench.masters:
            master.held_lines.difference_update(lines)
        await sweep
        bench.configure_memory(write_error_rate=0.0)

        await self.settle()
        self.counts[regs.MEM_WRITE] += len(lines)
        self.irq_status |= regs.IRQ_MEMORY
        await self.check_counters("write error burst")

        logged = await self.read(regs.ERR_LOG_STATUS)
        overflow = await self.read(regs.ERR_LOG_OVERFLOW)
        self.expect(logged + overflow == len(lines),
                    f"write error burst: {logged} events logged and {overflow} counted in "
                    f"ERR_LOG_OVERFLOW, expected {len(lines)} in all")
        if overflow:
            self.irq_status |= regs.IRQ_LOG_OVERFLOW
        await self.expect_reg(regs.IRQ_STATUS, self.irq_status, "IRQ_STATUS after the burst")
        bench.info(f"write error burst: {logged} logged, {overflow} overflowed")

        expected = {regs.err_log_code(regs.MEM_WRITE, regs.UNIT_MEMORY)}
        seen = []
        for index in range(logged):
            code = await self.read(regs.ERR_LOG_CODE)
            low = await self.read(regs.ERR_LOG_ADDR_LO)
            high = await self.read(regs.ERR_LOG_ADDR_HI)
            self.expect(code in expected, f"write error burst, entry {index}: ERR_LOG_CODE reads "
                                          f"{code:#010x}, expected MEM_WRITE from unit 17")
            seen.append((high & 0xFF) << 32 | low)
            await self.write(regs.ERR_LOG_POP, 0)
        wanted = {line << 6 for line in lines}
        self.expect(set(seen) <= wanted and len(set(seen)) == len(seen),
                    f"write error burst: logged addresses {[hex(a) for a in seen]} are not "
                    f"distinct lines of the burst")
        await self.write(regs.ERR_LOG_OVERFLOW, 0)
        await self.clear_irq()
        self.overflow = 0
        await self.check_log_status("after the write error burst")


# =============================================================================
# A widened victim choice beside a state or tag error of the same lookup
# =============================================================================
@pyuvm.test()
class WidenedWithLookupErrors(InjectionTest):
    """One port is put in a class with an empty way mask, so each of its
    misses widens the victim choice and counts PART_WIDENED. Its miss to a
    set with a corrupted state entry, and then to a set with a damaged tag,
    counts PART_WIDENED beside STATE_CORRECTED and TAG_UNCORR."""

    async def ras_body(self):
        p, bench = self.params, self.bench
        wide = 1 % p.ports
        other = 2 % p.ports
        await self.write(regs.REQ_CLASS0, 1 << (2 * wide))
        await self.write(regs.part_mask(1), 0)
        bank = p.banks - 1

        # corrected state entry
        x = p.line_at(bank, 3, 1)
        y = p.line_at(bank, 3, 2)
        await self.make_clean(x, 0)
        await self.inject_fill(TARGET_STATE, x, lambda: self.send(0, "RS", x))
        await self.send(wide, "RS", y)
        self.counts[regs.PART_WIDENED] += 1
        await self.expect_events("miss widened beside a corrected state entry",
                                 [self.tag_event(regs.STATE_CORRECTED, x, y)])
        await self.send(0, "EV", x)
        await self.send(wide, "EV", y)

        # damaged tag of a line held E
        x = p.line_at(bank, 5, 1)
        filler = p.line_at(bank, 5, 50)
        y = p.line_at(bank, 5, 2)
        await self.send(0, "RS", x)
        await self.inject_fill(TARGET_TAG, x, lambda: self.send(other, "RS", filler))
        await self.send(wide, "RS", y)
        self.counts[regs.PART_WIDENED] += 1
        await self.expect_events("miss widened beside a tag error",
                                 [self.tag_event(regs.TAG_UNCORR, filler, y)])
        await self.send(0, "DROP", x)
        await self.send(other, "EV", filler)
        await self.send(wide, "EV", y)
        await self.clear_irq()
