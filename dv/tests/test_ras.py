# -----------------------------------------------------------------------------
# test_ras.py : sweep, scrub and error-injection tests at the top level
# -----------------------------------------------------------------------------

import os
import random

import pyuvm

from env.l1_bfm import BfmConfig
from env.maint import MaintDriver, PinBfm
from env.raw_port import OP_PIN, RawBeat
from env.traffic import RandomTraffic
from model import registers as regs
from model.coherent import E, I, M, S, STATE_NAMES
from model.hash_table import RES_OK, Descriptor
from model.registers import (OP_CLEAN, OP_CLEAN_INVALIDATE, OP_INVALIDATE, TARGET_DATA,
                             TARGET_STATE, TARGET_TAG)
from model.sweep import SweepScope
from tests.test_regs import RegisterTest
from tests.test_top import set_lines

PIN_PINNED = 1
QUOTA = 64
WORD_MASK = (1 << 64) - 1


class RasTest(RegisterTest):
    """Register test with ports that can pin, the sweep and injection driver,
    and a log of memory traffic."""

    sweep_slack = 0

    def configure(self, bench):
        super().configure(bench)
        bench.bfms = [PinBfm(p, bench.model, BfmConfig(), random.Random(bench.rng.getrandbits(32)),
                             bench.fail, listener=bench) for p in range(bench.params.ports)]

    async def body(self):
        bench = self.bench
        self.maint = MaintDriver(bench, self.apb, self.sweep_slack)
        self.start_memory_log()
        await bench.wait_credits_home()
        await self.ras_body()

    async def ras_body(self):
        raise NotImplementedError

    # -------------------------------------------------------------------------
    # Memory traffic
    # -------------------------------------------------------------------------
    def writes_of(self, line, since=0):
        return sum(1 for m in self.bench.masters for e in m.log
                   if e[0] == "write" and e[1] == line and e[2] >= since)

    def reads_since(self, line, since):
        return sum(1 for m in self.bench.masters for e in m.log
                   if e[0] == "read" and e[1] == line and e[2] >= since)

    def master_of(self, line):
        return self.bench.masters[self.bench.masters[0].master_of(line)]

    # -------------------------------------------------------------------------
    # Line set-up
    # -------------------------------------------------------------------------
    def port_other_than(self, *ports):
        return next(q for q in range(self.params.ports) if q not in ports)

    async def make_clean(self, line, port=0):
        """Cached in the L2, clean, no L1 copy."""
        await self.send(port, "RS", line)
        await self.send(port, "EV", line)

    async def make_dirty(self, line, port=0, word=0, value=None):
        """Cached in the L2, dirty, no L1 copy."""
        await self.send(port, "RU", line)
        await self.store(port, line, word, value if value is not None else 0xD1 << 56 | line)
        await self.send(port, "WB", line)

    async def make_modified(self, line, port=0, word=1, value=None):
        await self.send(port, "RU", line)
        await self.store(port, line, word, value if value is not None else 0x3D << 56 | line)

    async def make_shared(self, line, ports=(0, 1)):
        for port in ports:
            await self.send(port, "RS", line)

    async def make_exclusive(self, line, port=0):
        await self.send(port, "RS", line, expect=E)

    async def set_quotas(self):
        for port in range(self.params.ports):
            await self.write(regs.quota(port), QUOTA)

    async def pin(self, port, line):
        beat = RawBeat(OP_PIN, self.fresh_id(port), addr=line << 6, expect_result=RES_OK)
        beat.expect_pin_status = PIN_PINNED
        self.raw(port).send_raw(beat)
        await self.wait_raw([beat])
        return beat

    async def evict_set_of(self, line, first_tag=40, count=None, ports=None):
        """Misses that each pass through line's set: enough to evict every
        unpinned way twice over."""
        p = self.params
        bank, set_index = p.bank_of(line), p.set_of(line)
        ports = ports or list(range(p.ports))
        fillers = set_lines(p, bank, set_index, count or 2 * p.ways, first_tag)
        for index, filler in enumerate(fillers):
            port = ports[index % len(ports)]
            await self.send(port, "RS", filler)
            await self.send(port, "EV", filler)

    async def read_back(self, line, port=None):
        """ReadShared from a port that does not hold the line; the L1 model
        checks the data against the coherent model."""
        bench = self.bench
        if port is None:
            port = next(b.port for b in bench.bfms if b.state(line) == I
                        and line not in b.line_busy)
        item = await self.send(port, "RS", line)
        await self.send(port, "EV", line)
        return item

    async def cached(self, line):
        """True when a read of line from a non-holder is a hit."""
        since = self.bench.cycle
        await self.read_back(line)
        return self.reads_since(line, since) == 0

    # -------------------------------------------------------------------------
    # Sweeps
    # -------------------------------------------------------------------------
    async def sweep(self, op, scope, pinned=(), limit=20_000):
        sweep = await self.maint.run(op, scope, pinned, limit)
        self.irq_status |= regs.IRQ_MAINT_DONE
        return sweep

    async def clear_irq(self):
        await self.write(regs.IRQ_STATUS, 0xFF)
        self.irq_status = 0

    # -------------------------------------------------------------------------
    # Bank events
    # -------------------------------------------------------------------------
    def bank_event(self, code, line):
        """A bank event; the address is checked to the line, or not at all
        when line is None (a tag error leaves the line's address unknown)."""
        unit = regs.UNIT_BANK0 + self.params.bank_of(line)
        return unit, code, None if line is None else line << 6

    def tag_event(self, code, *finders):
        """A tag error carries the line of the request whose lookup found it,
        because the damaged line's own address is lost. That may be the later
        pass of the request whose fill made the damaged write, or the next
        request to the set."""
        unit = regs.UNIT_BANK0 + self.params.bank_of(finders[0])
        return unit, code, frozenset(line << 6 for line in finders)

    async def expect_events(self, what, events):
        """Takes events into the error model, then checks counters, log status,
        IRQ_STATUS and every log entry in order, and empties the log."""
        self.raise_events([(unit, code, addr, None) for unit, code, addr in events])
        await self.settle()
        await self.check_counters(what)
        await self.check_log_status(what)
        index = 0
        while self.log_entries:
            unit, code, addr, _ = self.log_entries[0]
            value = await self.read(regs.ERR_LOG_CODE)
            expected = regs.err_log_code(code, unit)
            self.expect(value == expected, f"{what}, entry {index}: ERR_LOG_CODE reads "
                                           f"{value:#010x}, expected {expected:#010x}")
            if addr is not None:
                low = await self.read(regs.ERR_LOG_ADDR_LO)
                high = await self.read(regs.ERR_LOG_ADDR_HI)
                logged = (high & 0xFF) << 32 | low
                allowed = addr if isinstance(addr, frozenset) else {addr}
                self.expect(logged & ~0x3F in allowed,
                            f"{what}, entry {index}: logged address {logged:#x}, expected "
                            f"line {' or '.join(hex(a) for a in sorted(allowed))}")
            await self.pop()
            index += 1
        await self.check_log_status(f"{what}, log drained")

    async def expect_no_events(self, what):
        await self.settle()
        await self.check_counters(what)
        await self.check_log_status(what)


# =============================================================================
# Sweeps over clean, dirty, shared and Modified lines
# =============================================================================
class SweepKinds(RasTest):
    """One sweep over lines in every state, with neighbours just outside the
    scope in the same states. Afterwards: memory and L1s as the sweep model
    gives, no write of a line outside the scope or of any line under an
    invalidate, clean lines stay cached, invalidated lines are read again
    from memory, and every line reads back as the model holds it."""

    op = OP_CLEAN
    by_table = False
    kinds = ("clean", "dirty", "shared", "modified", "exclusive")

    async def ras_body(self):
        bench = self.bench
        inside, outside, scope = await self.lay_out()
        states = {}
        for index, line in enumerate(inside + outside):
            kind = self.kinds[index % len(self.kinds)] if line in inside else \
                self.kinds[(index + 2) % len(self.kinds)]
            states[line] = kind
            await self.prepare(kind, line)
        held_outside = {(b.port, line): b.state(line) for b in bench.bfms for line in outside}
        memory_outside = {line: bench.memory.peek(line) for line in outside}
        dirty_inside = [line for line in inside if states[line] in ("dirty", "modified")]

        sweep = await self.sweep(self.op, scope)
        start, done = sweep.start_cycle, sweep.done_cycle
        await self.expect_no_events(f"{sweep.check.name} without pinned lines")

        for line in outside:
            self.expect(self.writes_of(line, start) == 0,
                        f"line {line:#x} outside the scope was written to memory by the sweep")
            self.expect(bench.memory.peek(line) == memory_outside[line],
                        f"memory of line {line:#x} outside the scope changed")
        for (port, line), state in held_outside.items():
            self.expect(bench.bfms[port].state(line) == state,
                        f"port {port} holds line {line:#x} outside the scope "
                        f"{STATE_NAMES[bench.bfms[port].state(line)]}, held "
                        f"{STATE_NAMES[state]} before the sweep")
        for line in dirty_inside:
            writes = self.writes_of(line, start)
            if self.op == OP_INVALIDATE:
                self.expect(writes == 0, f"invalidate wrote dirty line {line:#x} to memory")
            else:
                self.expect(writes == 1, f"{sweep.check.name} wrote dirty line {line:#x} "
                                         f"{writes} times")
        for line in inside:
            if self.op == OP_CLEAN:
                self.expect(await self.cached(line),
                            f"line {line:#x} left the cache in a clean")
            else:
                self.expect(not await self.cached(line),
                            f"line {line:#x} still cached after a {sweep.check.name}")
        for line in outside:
            self.expect(await self.cached(line),
                        f"line {line:#x} outside the scope left the cache")
        bench.info(f"{sweep.check.name}: {len(inside)} lines in scope, done "
                   f"{done - start} cycles after START")

    async def lay_out(self):
        """Lines inside and just outside the scope, in distinct sets."""
        if not self.by_table:
            first = 0x2_0000 + 1
            inside = list(range(first, first + 5))
            outside = [first - 1, first + 5]
            scope = SweepScope.by_range(first, first + 5)
            await self.maint.write_range(first, first + 5)
            return inside, outside, scope
        table = 5
        desc = Descriptor(enable=True, chain_limit=2, log2_buckets=2, base=0x3_0000,
                          ovf_base=0x3_0400, ovf_lines=3)
        await self.maint.write_descriptor(table, desc)
        inside = [desc.base, desc.base + 2, desc.base + 3, desc.ovf_base, desc.ovf_base + 2]
        outside = [desc.base - 1, desc.base + 4, desc.ovf_base - 1, desc.ovf_base + 3]
        return inside, outside, SweepScope.by_table(table, desc)

    async def prepare(self, kind, line):
        if kind == "clean":
            await self.make_clean(line, 2)
        elif kind == "dirty":
            await self.make_dirty(line, 1)
        elif kind == "shared":
            await self.make_shared(line, (0, 3))
        elif kind == "modified":
            await self.make_modified(line, 2)
        else:
            await self.make_exclusive(line, 1)


@pyuvm.test()
class SweepCleanRange(SweepKinds):
    op = OP_CLEAN


@pyuvm.test()
class SweepInvalidateRange(SweepKinds):
    op = OP_INVALIDATE


@pyuvm.test()
class SweepCleanInvalidateRange(SweepKinds):
    op = OP_CLEAN_INVALIDATE


@pyuvm.test()
class SweepCleanTable(SweepKinds):
    op = OP_CLEAN
    by_table = True


@pyuvm.test()
class SweepInvalidateTable(SweepKinds):
    op = OP_INVALIDATE
    by_table = True


@pyuvm.test()
class SweepCleanInvalidateTable(SweepKinds):
    op = OP_CLEAN_INVALIDATE
    by_table = True


# =============================================================================
# Pinned lines in a sweep
# =============================================================================
@pyuvm.test()
class SweepPinned(RasTest):
    """Two pinned lines in scope (one dirty, one held by an L1) and one just
    outside. Each operation counts the two in MAINT_PINNED_COUNT and in
    ERR_COUNT(PINNED_IN_SWEEP) without a log entry, keeps the address of one
    of them, drops neither, invalidates their L1 copies where it invalidates,
    and cleans the dirty one where it cleans. START clears the count."""

    async def ras_body(self):
        bench = self.bench
        await self.set_quotas()
        first = 0x2_4000
        lines = list(range(first, first + 4))
        scope = SweepScope.by_range(first, first + 4)
        pinned_dirty, pinned_held, plain = lines[0], lines[2], lines[1]
        pinned_outside = first + 4
        await self.maint.write_range(first, first + 4)

        for op in (OP_INVALIDATE, OP_CLEAN_INVALIDATE, OP_CLEAN):
            name = regs.MAINT_OP_NAMES[op]
            await self.make_dirty(pinned_dirty, 1, word=op, value=0xB0 << 56 | op)
            await self.make_shared(pinned_held, (0, 2))
            await self.make_exclusive(plain, 3)
            await self.send(3, "RU", pinned_outside, expect=E)
            for line in (pinned_dirty, pinned_held, pinned_outside):
                await self.pin(op % self.params.ports, line)
            start = bench.cycle
            sweep = await self.sweep(op, scope, pinned={pinned_dirty, pinned_held})
            self.counts[regs.PINNED_IN_SWEEP] += 2
            await self.expect_no_events(f"{name} over two pinned lines")
            await self.maint.check_pinned(f"{name}", 2, {pinned_dirty << 6, pinned_held << 6})
            if op != OP_CLEAN:
                for port in (0, 2):
                    self.expect(self.state(port, pinned_held) == I,
                                f"{name}: port {port} still holds pinned line "
                                f"{pinned_held:#x}")
            self.expect(self.state(3, pinned_outside) == E,
                        f"{name}: pinned line {pinned_outside:#x} outside the scope lost its "
                        f"L1 copy")
            writes = self.writes_of(pinned_dirty, start)
            if op == OP_INVALIDATE:
                self.expect(writes == 0, f"invalidate wrote pinned line {pinned_dirty:#x}")
            else:
                self.expect(writes == 1, f"{name} wrote dirty pinned line {pinned_dirty:#x} "
                                         f"{writes} times")
            for line in (pinned_dirty, pinned_held, pinned_outside):
                self.expect(await self.cached(line),
                            f"{name}: pinned line {line:#x} left the cache")
            if op != OP_CLEAN:
                self.expect(not await self.cached(plain),
                            f"{name}: unpinned line {plain:#x} still cached")
            await self.send(3, "EV", pinned_outside)
            await self.clear_irq()

        # a sweep with no pinned line in scope reads a zero count
        await self.sweep(OP_CLEAN, SweepScope.by_range(first + 8, first + 12))
        await self.maint.check_pinned("clean with no pinned line", 0)
        await self.clear_irq()


# =============================================================================
# Second review, case 6: completion waits for write-backs and fills
# =============================================================================
@pyuvm.test()
class SweepEvictionHeld(RasTest):
    """A dirty line is evicted while its memory master holds the write back,
    first with the write address refused (backpressure), then with the
    write response held. A clean of the line started meanwhile must stay
    BUSY until the write has completed, and memory must then hold the line."""

    max_cycles = 200_000

    async def ras_body(self):
        bench, p = self.bench, self.params
        for round_index, mode in enumerate(("address", "response")):
            x = p.line_at(0, 3 + round_index, 1)
            master = self.master_of(x)
            await self.make_dirty(x, 0, word=5, value=0xE7 << 56 | round_index)
            seen = [False]

            def watch(cycle, index=master.index, line=x):
                out = bench.masters_out[index]
                if out.get("awvalid"):
                    addr = int(getattr(bench.dut, f"m{index}_axi_awaddr").value)
                    if addr >> 6 == line:
                        seen[0] = True

            bench.cycle_hooks.append(watch)
            if mode == "address":
                bench.configure_memory(aw_stall=1.0)
            else:
                master.held_lines.add(x)
            await self.evict_set_of(x, first_tag=10, ports=[1, 2, 3 % p.ports])
            await bench.wait_until(lambda: seen[0], 2000, f"write-back of {x:#x} on the bus")
            sweep = await self.maint.start(OP_CLEAN, SweepScope.by_range(x, x + 1))
            await bench.cycles(400)
            await self.maint.expect_not_done(f"clean with the write of {x:#x} held by {mode}")
            if mode == "address":
                bench.configure_memory(aw_stall=0.0)
            else:
                master.held_lines.discard(x)
            await self.maint.wait_done(sweep)
            self.irq_status |= regs.IRQ_MAINT_DONE
            bench.cycle_hooks.remove(watch)
            self.expect(bench.memory.peek(x) == bench.model.value(x),
                        f"memory does not hold line {x:#x} at DONE")
            await self.read_back(x)
            await self.clear_irq()
        await self.expect_no_events("sweeps over held write-backs")


@pyuvm.test()
class SweepWriteResponseBurst(RasTest):
    """Six dirty lines of bank 0, three behind each memory master, are
    cleaned while both masters hold their write responses. The responses are
    then let go in one cycle, so both masters offer write responses for one
    bank together. DONE must wait for all six, and memory must then hold
    every line, which stays cached."""

    max_cycles = 200_000

    async def ras_body(self):
        bench, p = self.bench, self.params
        lines = [p.line_at(0, set_index, 7) for set_index in range(6)]
        for index, line in enumerate(lines):
            await self.make_dirty(line, index % p.ports, word=index, value=0xB5 << 56 | index)
        masters = {self.master_of(line).index for line in lines}
        self.expect(masters == {0, 1}, f"lines {[hex(x) for x in lines]} use masters {masters}, "
                                       f"expected both")

        for master in bench.masters:
            master.held_lines.update(lines)
        start = bench.cycle
        sweep = await self.maint.start(OP_CLEAN, SweepScope.by_range(lines[0], lines[-1] + 1))
        await bench.wait_until(lambda: all(self.writes_of(x, start) == 1 for x in lines), 4000,
                               "write-backs of the six lines on the bus")
        await bench.cycles(100)
        await self.maint.expect_not_done("clean with six write responses held")

        # both masters let their responses go at the same edge
        for master in bench.masters:
            master.held_lines.difference_update(lines)
        await self.maint.wait_done(sweep)
        self.irq_status |= regs.IRQ_MAINT_DONE
        for line in lines:
            self.expect(self.writes_of(line, start) == 1,
                        f"line {line:#x} written {self.writes_of(line, start)} times by the "
                        f"clean, expected once")
            self.expect(bench.memory.peek(line) == bench.model.value(line),
                        f"memory does not hold line {line:#x} at DONE")
            self.expect(await self.cached(line), f"line {line:#x} left the cache in a clean")
        await self.clear_irq()
        await self.expect_no_events("clean with a burst of write responses")


@pyuvm.test()
class SweepFillVictim(RasTest):
    """An invalidate races a fill that waits for its victim: every way of the
    set is held by an L1 that answers snoops late, and the fill's memory read
    is held. DONE must come only after the fill has been answered, and the
    requester, whose request is older than the sweep, must not hold the line
    at DONE."""

    max_cycles = 200_000

    async def ras_body(self):
        bench, p = self.bench, self.params
        bank, set_index = 1 % p.banks, 6
        holders = set_lines(p, bank, set_index, p.ways, first_tag=1)
        for index, line in enumerate(holders):
            await self.send(1 + index % (p.ports - 1), "RS", line)
        for bfm in bench.bfms[1:]:
            bfm.config.snoop_delay = (300, 300)
        y = p.line_at(bank, set_index, p.ways + 1)
        for master in bench.masters:
            master.held_reads.add(y)
        fill = await self.send(0, "RS", y, wait=False)
        await bench.wait_until(lambda: fill.op is not None and fill.op.request is not None,
                               500, "ReadShared of the new line accepted")
        await bench.cycles(20)
        sweep = await self.maint.start(OP_INVALIDATE, SweepScope.by_range(y, y + 1))
        await bench.cycles(200)
        self.expect(not fill.done.is_set(), "fill answered while memory held its data")
        await self.maint.expect_not_done("invalidate with a fill in flight")
        for master in bench.masters:
            master.held_reads.discard(y)
        await self.maint.wait_done(sweep, limit=40_000)
        self.irq_status |= regs.IRQ_MAINT_DONE
        self.expect(fill.done.is_set() and fill.op.request.done_cycle <= sweep.done_cycle,
                    f"DONE read at cycle {sweep.done_cycle} before the fill of {y:#x} was "
                    f"answered")
        for bfm in bench.bfms:
            bfm.config.snoop_delay = (0, 0)
        await self.read_back(y)
        for line in holders:
            await self.read_back(line)
        await self.expect_no_events("invalidate racing a fill")


# =============================================================================
# DR-6 with a clean in place of the eviction
# =============================================================================
@pyuvm.test()
class CleanDirtyEvict(RasTest):
    """A clean writes dirty line X while memory holds back the write
    response, and X is written again through an L1. Port 2 belongs to a
    class whose mask holds one way, so X, which port 2 first fetched, sits
    in that way, and port 2's next miss to the set must either wait for X's
    way or widen its choice (counted as PART_WIDENED) while the clean's
    write is outstanding. X is never written twice at once (the memory model
    fails two writes of one line outstanding), the clean is DONE only after
    its write, and once X is forced out memory holds the second value."""

    max_cycles = 200_000

    async def ras_body(self):
        bench, p = self.bench, self.params
        narrow, other = 2 % p.ports, 1
        one_way = 1 << (p.ways - 1)
        await self.write(regs.part_mask(1), one_way)
        await self.write(regs.REQ_CLASS0, 1 << (2 * narrow))
        x = p.line_at(0, 7, 1)
        master = self.master_of(x)
        await self.make_dirty(x, narrow, word=2, value=0x1111)

        master.held_lines.add(x)
        start = bench.cycle
        sweep = await self.maint.start(OP_CLEAN, SweepScope.by_range(x, x + 1))
        await bench.wait_until(lambda: self.writes_of(x, start) == 1, 2000,
                               f"clean's write of {x:#x}")
        await self.send(other, "RU", x)
        await self.store(other, x, 3, 0x2222)
        await self.send(other, "WB", x)

        # X's way may wait for the write-back buffer, or count as in use, in
        # which case the choice widens beyond the class mask
        evictor = p.line_at(0, 7, 2)
        miss = await self.send(narrow, "RS", evictor, wait=False)
        await bench.cycles(400)
        self.expect(self.writes_of(x, start) == 1,
                    f"line {x:#x} written again while its first write was outstanding")
        await self.maint.expect_not_done("clean with its write response held")
        widened = miss.done.is_set()
        if widened:
            self.counts[regs.PART_WIDENED] += 1
            await self.check_counters(f"miss to {evictor:#x} done while {x:#x} was held")
        bench.info(f"miss in a one-way class {'widened' if widened else 'waited for'} the "
                   f"way of {x:#x} while the clean's write was outstanding")

        master.held_lines.discard(x)
        await miss.done.wait()
        if widened:
            await self.send(narrow, "EV", evictor)
            evictor = p.line_at(0, 7, 3)
            await self.send(narrow, "RS", evictor)
        await bench.wait_until(lambda: self.writes_of(x, start) == 2, 2000,
                               f"eviction of {x:#x} after the clean's write completed")
        await self.maint.wait_done(sweep)
        self.irq_status |= regs.IRQ_MAINT_DONE
        await bench.cycles(100)
        self.expect(bench.memory.peek(x) == bench.model.value(x),
                    f"memory ends with an older value of line {x:#x}")
        await self.send(narrow, "EV", evictor)
        await self.write(regs.REQ_CLASS0, 0)
        await self.write(regs.part_mask(1), (1 << p.ways) - 1)
        since = bench.cycle
        await self.read_back(x)
        self.expect(self.reads_since(x, since) == 1, f"line {x:#x} still cached after eviction")
        await self.expect_no_events("clean, rewrite and eviction")


# =============================================================================
# START while BUSY, and reset in mid-sweep
# =============================================================================
@pyuvm.test()
class SweepStartBusy(RasTest):
    """A clean is held BUSY by a write response that memory holds back. An
    invalidate START written meanwhile is ignored: the dirty lines in scope
    keep their data and stay cached, and DONE is set once. irq follows
    IRQ_STATUS.MAINT_DONE with its enable set. A start with no operation
    completes and touches no line."""

    async def ras_body(self):
        bench, p = self.bench, self.params
        first = 0x2_8000
        lines = list(range(first, first + 4))
        scope = SweepScope.by_range(first, first + 4)
        for index, line in enumerate(lines):
            await self.make_dirty(line, index % p.ports, word=index, value=0xB5 << 56 | index)
        held = lines[0]
        self.master_of(held).held_lines.add(held)
        bench.irq_allowed = True
        await self.write(regs.IRQ_ENABLE, regs.IRQ_MAINT_DONE)
        sweep = await self.maint.start(OP_CLEAN, scope)
        await bench.wait_until(lambda: all(self.writes_of(line, sweep.start_cycle) == 1
                                           for line in lines), 4000, "clean's writes")
        await self.maint.expect_not_done("clean with a write response held")
        start = bench.cycle
        await self.maint.write_start_while_busy(OP_INVALIDATE, scope)
        for index, line in enumerate(lines[1:]):
            await self.store_again(line, 1 + index % (p.ports - 1), index)
        await bench.cycles(50)
        self.expect(bench.irq == 0, "irq high while the clean is BUSY")
        self.master_of(held).held_lines.discard(held)
        await self.maint.wait_done(sweep)
        self.irq_status |= regs.IRQ_MAINT_DONE
        await bench.cycles(4)
        self.expect(bench.irq == 1, "irq low after DONE with IRQ_ENABLE.MAINT_DONE set")
        await self.maint.clear_done()
        await bench.cycles(4)
        self.expect(bench.irq == 1, "irq fell when MAINT_STATUS.DONE was cleared, with "
                                       "IRQ_STATUS.MAINT_DONE still set")
        await self.clear_irq()
        await bench.cycles(4)
        self.expect(bench.irq == 0, "irq high after IRQ_STATUS was cleared")
        await self.write(regs.IRQ_ENABLE, 0)
        bench.irq_allowed = False
        await bench.cycles(200)
        value = await self.maint.status()
        self.expect(value == 0, f"MAINT_STATUS reads {value:#x} after DONE was cleared: a "
                                f"START written while BUSY was not ignored")
        for line in lines[1:]:
            self.expect(await self.cached(line),
                        f"line {line:#x} dropped: the invalidate written while BUSY ran")
        self.expect(all(self.writes_of(line, start) == 0 for line in lines[1:]),
                    "lines written again after the clean were written to memory")
        await self.expect_no_events("START while BUSY")

        # a start with no operation completes and touches no line
        start = bench.cycle
        await self.sweep(regs.OP_NONE, scope)
        for line in lines[1:]:
            self.expect(self.writes_of(line, start) == 0,
                        f"dirty line {line:#x} written by a start with no operation")
            self.expect(await self.cached(line), f"line {line:#x} dropped by a start with no "
                                                 f"operation")
        await self.expect_no_events("start with no operation")
        await self.clear_irq()

    async def store_again(self, line, port, index):
        await self.send(port, "RU", line)
        await self.store(port, line, 7, 0xA6A1 << 32 | index)
        await self.send(port, "WB", line)


@pyuvm.test()
class SweepResetMid(RasTest):
    """Reset while a clean-invalidate is BUSY and an injection is armed. After reset the
    maintenance and injection registers read their reset values from the
    first APB access, a ReadShared is sent in the cycle after the first
    credit, no error event appears, and a new sweep completes."""

    async def ras_body(self):
        bench, p = self.bench, self.params
        first = 0x2_C000
        lines = list(range(first, first + 4))
        for index, line in enumerate(lines):
            await self.make_dirty(line, index % p.ports)
        await self.make_shared(lines[1], (0, 1))
        held = lines[2]
        self.master_of(held).held_lines.add(held)
        sweep = await self.maint.start(OP_CLEAN_INVALIDATE, SweepScope.by_range(first, first + 4))
        await bench.cycles(60)
        await self.maint.expect_not_done("clean-invalidate with a write response held")
        await self.maint.arm(TARGET_DATA, 0, double=True)
        sweep.check.abandon(bench.cycle)

        bench.assert_reset()
        await bench.cycles(12)
        self.master_of(held).held_lines.discard(held)
        self.maint.regs.reset()
        self.maint.inject.write(0)
        self.counts = [0] * (regs.NUM_CODES + 1)
        self.log_entries, self.overflow, self.irq_status = [], 0, 0
        probe = lines[3] + 0x100
        item = await self.send(0, "RS", probe, wait=False)
        bench.release_reset()
        status = await self.read(regs.MAINT_STATUS)
        rise = self.apb.reset_rise_cycle
        self.expect(self.apb.transfers[-1].cycle - rise <= 4,
                    f"first APB access after reset completed "
                    f"{self.apb.transfers[-1].cycle - rise} cycles after rst_n rose")
        self.expect(status == 0, f"MAINT_STATUS reads {status:#x} right after reset")
        for offset in (regs.MAINT_CTRL, regs.MAINT_PINNED_COUNT, regs.MAINT_PINNED_ADDR_LO,
                       regs.MAINT_PINNED_ADDR_HI, regs.RAS_INJECT, regs.IRQ_STATUS):
            await self.expect_reg(offset, 0, f"{self.map[offset]} after reset in mid-sweep")
        await item.done.wait()
        bfm = bench.bfms[0]
        first_credit = next(c for c in bfm.credit_cycles if c >= bench.release_cycle)
        self.expect(item.op.request.accept_cycle == first_credit + 1,
                    f"ReadShared accepted at cycle {item.op.request.accept_cycle}, first credit "
                    f"at {first_credit}")
        await self.send(0, "EV", probe)

        # the cache lost every line and the armed injection, memory keeps its writes
        for line in lines:
            since = bench.cycle
            await self.read_back(line)
            self.expect(self.reads_since(line, since) == 1,
                        f"line {line:#x} still cached after reset")
        await self.expect_no_events("after reset in mid-sweep")
        await self.sweep(OP_CLEAN_INVALIDATE, SweepScope.by_range(first, first + 4))
        await self.maint.check_pinned("first sweep after reset", 0)
        await self.expect_no_events("first sweep after reset")
        await self.clear_irq()


@pyuvm.test()
class ResetMidRead(RasTest):
    """Run from a random initial state, so that the arrays hold random codes
    as RAMs do at power-up. A line is made resident in the L2 alone, port 1
    sends a ReadShared hit to it, and reset is asserted a number of cycles
    later: one reset for each count from the send to past the answer, so
    that a reset meets the read at each stage of its bank. After each reset
    the first credits return, no error event is counted or logged, and
    IRQ_STATUS reads 0 (specification, reset section: the first access after
    reset sees an empty error log and zero counters)."""

    max_offset = 24

    async def ras_body(self):
        p, bench = self.params, self.bench
        line = p.line_at(0, 3, 5)
        timings = []
        for offset in range(1, self.max_offset + 1):
            await self.make_clean(line, port=0)
            item = await self.send(1, "RS", line, wait=False)
            await bench.cycles(offset)
            timings.append((bench.cycle, item.op.request if item.op is not None else None))

            bench.assert_reset()
            await bench.cycles(12)
            bench.release_reset()
            await bench.wait_credits_home(
                what=f"first credits after the reset {offset} cycles after the read")
            what = f"reset {offset} cycles after a ReadShared hit was sent"
            await self.expect_no_events(what)
            await self.expect_reg(regs.IRQ_STATUS, 0, f"IRQ_STATUS after the {what}")

        # the resets must span the read: the first before any beat of its
        # answer, the last after the whole answer of a hit
        _, first = timings[0]
        last_reset, last = timings[-1]
        first_beat = first and first.first_beat_cycle
        self.expect(first_beat is None,
                    f"the read's first beat came at cycle {first_beat}, before the first reset")
        answered = last is not None and last.done_cycle is not None
        self.expect(answered and last.done_cycle < last_reset and not last.miss,
                    f"the read sent {self.max_offset} cycles before the last reset was not a "
                    f"hit answered before it: "
                    + (f"answered at cycle {last.done_cycle}, miss {last.miss}, reset at "
                       f"cycle {last_reset}" if answered else "not answered"))


# =============================================================================
# DR-7: tag and state errors on held, dirty and pinned lines
# =============================================================================
class InjectionTest(RasTest):
    async def inject_fill(self, target, line, request, double=False):
        """Arms target in line's bank, then makes the request that writes it."""
        await self.maint.arm(target, self.params.bank_of(line), double)
        await request()
        await self.maint.expect_fired(f"{regs.TARGET_NAMES[target]} write for {line:#x}")

    async def trigger_set(self, line, port, tag=60):
        """A miss to another line of line's set, which reads every tag of the
        set, then its Evict. Returns that line."""
        p = self.params
        other = p.line_at(p.bank_of(line), p.set_of(line), tag)
        await self.send(port, "RS", other)
        await self.send(port, "EV", other)
        return other

    async def damage(self, line, what, code, double=False):
        """Arms the tag array, fills another line of the set, which damages
        line's tag, then sends a miss to a third line of the set."""
        p = self.params
        other = p.line_at(p.bank_of(line), p.set_of(line), 50)
        await self.inject_fill(TARGET_TAG, line,
                               lambda: self.send(self.port_other_than(*self.holders(line)),
                                                 "RS", other), double)
        finder = await self.trigger_set(line, 1)
        await self.expect_events(f"tag error on {what}",
                                 [self.tag_event(code, other, finder)])
        for bfm in self.bench.bfms:
            if bfm.state(other) != I:
                await self.send(bfm.port, "EV", other)

    def holders(self, line):
        return [b.port for b in self.bench.bfms if b.state(line) != I]

    async def refetch(self, line, port):
        since = self.bench.cycle
        await self.read_back(line, port)
        self.expect(self.reads_since(line, since) == 1,
                    f"line {line:#x} still cached after a tag error invalidated its way")


@pyuvm.test()
class TagErrors(InjectionTest):
    """A resident line is damaged through the fill of another line of its
    set. Held E, M or shared, dirty with no holder, or pinned, the error is
    TAG_UNCORR with an UNCORRECTED status; clean with no holder it is
    TAG_PARITY with a CORRECTED status. The event carries the line of the
    request that found it. The way is invalidated, so the L1 copy is given
    up, dirty data is lost, and the line then reads as memory holds it.
    When the flip lands in the line being filled, its own request finds it
    with no holder yet: TAG_PARITY, the line is fetched again and granted."""

    async def ras_body(self):
        bench, p = self.bench, self.params
        await self.set_quotas()
        bank = 1 % p.banks
        x = [p.line_at(bank, s, 1) for s in range(1, 8)]

        await self.send(0, "RS", x[0], expect=E)
        await self.damage(x[0], "a line held E", regs.TAG_UNCORR)
        await self.send(0, "DROP", x[0])
        await self.refetch(x[0], 1)

        await self.send(1, "RU", x[1])
        await self.store(1, x[1], 4, 0x4D4D)
        await self.damage(x[1], "a line held M", regs.TAG_UNCORR, double=True)
        await self.send(1, "WB", x[1])
        bench.model.values.pop(x[1], None)
        await self.refetch(x[1], 3 % p.ports)

        await self.make_shared(x[2], (0, 3 % p.ports))
        await self.damage(x[2], "a shared line", regs.TAG_UNCORR)
        for port in (0, 3 % p.ports):
            await self.send(port, "DROP", x[2])
        await self.refetch(x[2], 1)

        await self.make_dirty(x[3], 2)
        await self.damage(x[3], "a dirty line with no holder", regs.TAG_UNCORR)
        bench.model.values.pop(x[3], None)
        await self.refetch(x[3], 1)

        await self.make_clean(x[4], 2)
        await self.damage(x[4], "a clean line with no holder", regs.TAG_PARITY)
        await self.refetch(x[4], 0)

        # the flip lands in the line being filled
        since = bench.cycle
        await self.inject_fill(TARGET_TAG, x[5], lambda: self.send(0, "RS", x[5], expect=E))
        await self.trigger_set(x[5], 2)
        await self.expect_events("tag error in the line being filled",
                                 [self.bank_event(regs.TAG_PARITY, x[5])])
        self.expect(self.reads_since(x[5], since) == 2,
                    f"line {x[5]:#x} read {self.reads_since(x[5], since)} times from memory, "
                    f"expected a second fetch after the tag error")
        await self.read_back(x[5], 1)

        await self.make_clean(x[6], 2)
        await self.pin(2, x[6])
        await self.damage(x[6], "a pinned line", regs.TAG_UNCORR)
        await self.clear_irq()


class StateErrors(InjectionTest):
    """The state write of a request to a resident line is corrupted, and the
    next request to the line reads it. With one flip the error is corrected,
    STATE_CORRECTED is logged once, and the request is served as usual.
    With two
    the error is STATE_UNCORR, every L1 copy is recalled with Invalidate
    before the request is served, and the line is treated as dirty, so it is
    written to memory when it is evicted."""

    double = False

    async def ras_body(self):
        bench, p = self.bench, self.params
        await self.set_quotas()
        bank = 0
        x = [p.line_at(bank, s, 1) for s in range(1, 6)]
        code = regs.STATE_UNCORR if self.double else regs.STATE_CORRECTED
        last = p.ports - 1

        # E
        await self.make_clean(x[0], 0)
        await self.inject_fill(TARGET_STATE, x[0], lambda: self.send(0, "RS", x[0], expect=E),
                               self.double)
        await self.send(1, "RS", x[0])
        await self.expect_events("state error on a line held E", [self.bank_event(code, x[0])])
        await self.check_after(x[0], holders=[0], requester=1, what="held E")

        # M
        await self.make_clean(x[1], 0)
        await self.inject_fill(TARGET_STATE, x[1], lambda: self.send(0, "RU", x[1]), self.double)
        await self.store(0, x[1], 6, 0x6D6D_0000 | x[1])
        await self.send(1, "RS", x[1])
        await self.expect_events("state error on a line held M", [self.bank_event(code, x[1])])
        await self.check_after(x[1], holders=[0], requester=1, what="held M")

        # shared by two ports, a third port joins with the corrupted write
        await self.make_shared(x[2], (0, 1))
        await self.inject_fill(TARGET_STATE, x[2], lambda: self.send(2 % p.ports, "RS", x[2]),
                               self.double)
        await self.send(last, "RS", x[2])
        await self.expect_events("state error on a shared line", [self.bank_event(code, x[2])])
        await self.check_after(x[2], holders=[0, 1, 2 % p.ports], requester=last,
                               what="shared")

        # pinned, read by one port with the corrupted write
        await self.make_clean(x[3], 0)
        await self.pin(1, x[3])
        await self.inject_fill(TARGET_STATE, x[3], lambda: self.send(0, "RS", x[3], expect=S),
                               self.double)
        await self.send(2 % p.ports, "RS", x[3])
        await self.expect_events("state error on a pinned line", [self.bank_event(code, x[3])])
        if self.double:
            self.expect(self.state(0, x[3]) == I,
                        f"port 0 still holds pinned line {x[3]:#x} after STATE_UNCORR")
        else:
            await self.send(2 % p.ports, "EV", x[3])
            await self.send(0, "EV", x[3])
            await self.evict_set_of(x[3], first_tag=20)
            self.expect(await self.cached(x[3]),
                        f"pinned line {x[3]:#x} evicted after a corrected state error")
        await self.clear_irq()

    async def check_after(self, line, holders, requester, what):
        bench = self.bench
        if self.double:
            for port in holders:
                self.expect(self.state(port, line) == I,
                            f"{what}: port {port} still holds {line:#x} after STATE_UNCORR")
            self.expect(self.state(requester, line) == E,
                        f"{what}: requester after the recall holds "
                        f"{STATE_NAMES[self.state(requester, line)]}, expected E")
        else:
            for port in holders:
                self.expect(self.state(port, line) in (S, I),
                            f"{what}: port {port} holds {line:#x} "
                            f"{STATE_NAMES[self.state(port, line)]} beside a new reader")
        for bfm in bench.bfms:
            if bfm.state(line) == M:
                await self.send(bfm.port, "WB", line)
            elif bfm.state(line) != I:
                await self.send(bfm.port, "EV", line)
        start = bench.cycle
        await self.evict_set_of(line, first_tag=20)
        self.expect(not await self.cached(line), f"{what}: line {line:#x} not evicted")
        if self.double:
            self.expect(self.writes_of(line, start) == 1,
                        f"{what}: line {line:#x} with an uncorrectable state error was not "
                        f"written to memory on eviction")


@pyuvm.test()
class StateErrorSingle(StateErrors):
    double = False


@pyuvm.test()
class StateErrorDouble(StateErrors):
    double = True


# =============================================================================
# Data injection, scrubbing and the scrub queue
# =============================================================================
class PoisonWord:
    """Read check for a line with one poisoned word: exactly one poison bit,
    and every other word as the coherent model holds it."""

    def __init__(self, test, line):
        self.test = test
        self.lines = {line}
        self.reads = 0

    def read(self, bfm, request, value, poison):
        line = request.line
        expected = self.test.bench.model.value(line)
        self.reads += 1
        self.test.expect(bin(poison).count("1") == 1,
                         f"line {line:#x} with a double-bit error read with poison bits "
                         f"{poison:#04x}, expected one word")
        for word in range(8):
            if poison >> word & 1:
                continue
            seen, want = value >> 64 * word & WORD_MASK, expected >> 64 * word & WORD_MASK
            self.test.expect(seen == want, f"line {line:#x} word {word} reads {seen:#x}, "
                                           f"expected {want:#x}")

    def store(self, *args):
        raise AssertionError("store to a line with a poisoned word")


@pyuvm.test()
class InjectionTargets(InjectionTest):
    """Every target and kind: the logged code and unit, the interrupt status
    bits and the interrupt output, and ARM, which stays set while only other
    banks are written or the target names no array, and clears with the
    corrupted write."""

    async def ras_body(self):
        bench, p = self.bench, self.params
        bench.irq_allowed = True
        await self.write(regs.IRQ_ENABLE, regs.IRQ_UNCORRECTED | regs.IRQ_CORRECTED)
        bank = p.banks - 1
        other_bank = 0 if bank else 1 % p.banks
        x = [p.line_at(bank, s, 2) for s in range(1, 8)]

        # target 3 names no array: nothing is corrupted and ARM stays
        await self.maint.arm(3, bank)
        await self.make_dirty(p.line_at(bank, 9, 1), 1)
        await self.read_back(p.line_at(bank, 9, 1), 2)
        await bench.cycles(50)
        await self.maint.expect_armed("target 3 armed, writes in its bank")
        await self.expect_no_events("target 3 armed")

        # armed in one bank, writes only in another: ARM stays
        await self.send(0, "RU", x[0])
        await self.store(0, x[0], 1, 0x51)
        await self.maint.arm(TARGET_DATA, bank)
        for tag in range(3):
            await self.make_dirty(p.line_at(other_bank, 9, 1 + tag), 1)
        await bench.cycles(100)
        await self.maint.expect_armed("data armed, writes in another bank only")
        self.expect(bench.irq == 0, "irq high before any error")

        # data, single flip: the write-back of x0 takes it
        await self.send(0, "WB", x[0])
        await self.maint.expect_fired("single data flip")
        await self.read_back(x[0], 1)
        await self.expect_events("single data flip", [self.bank_event(regs.DATA_CORRECTED, x[0])])
        self.expect(bench.irq == 1, "irq low after DATA_CORRECTED with CORRECTED enabled")
        await self.clear_irq()
        await bench.cycles(4)
        self.expect(bench.irq == 0, "irq high after IRQ_STATUS was cleared")

        # data, two flips: one word poisoned, written out with WUSER
        await self.send(0, "RU", x[1])
        await self.store(0, x[1], 2, 0x52)
        await self.maint.arm(TARGET_DATA, bank, double=True)
        await self.send(0, "WB", x[1])
        await self.maint.expect_fired("double data flip")
        checker = PoisonWord(self, x[1])
        bench.bfms[1].tracked = checker
        await self.send(1, "RS", x[1])
        bench.bfms[1].tracked = None
        self.expect(checker.reads == 1, "read of the poisoned line not checked")
        await self.send(1, "EV", x[1])
        await self.expect_events("double data flip", [self.bank_event(regs.DATA_UNCORR, x[1])])
        self.expect(bench.irq == 1, "irq low after DATA_UNCORR with UNCORRECTED enabled")
        await self.clear_irq()

        # its eviction reads the poison again and writes it out with WUSER
        bench.memory.poison_expected.add(x[1])
        start = bench.cycle
        await self.evict_set_of(x[1], first_tag=30)
        self.expect(self.writes_of(x[1], start) == 1,
                    f"dirty line {x[1]:#x} with a poisoned word was not written back")
        self.expect(x[1] in bench.memory.poisoned,
                    f"line {x[1]:#x} written back without WUSER on its poisoned word")
        await self.expect_events("eviction of the poisoned line",
                                 [self.bank_event(regs.DATA_UNCORR, x[1])])
        await self.clear_irq()

        # tag, and the state array, each with one and two flips
        cases = [(TARGET_TAG, False, regs.TAG_UNCORR), (TARGET_TAG, True, regs.TAG_UNCORR),
                 (TARGET_STATE, False, regs.STATE_CORRECTED),
                 (TARGET_STATE, True, regs.STATE_UNCORR)]
        for index, (target, double, code) in enumerate(cases):
            line = x[3 + index]
            what = f"{regs.TARGET_NAMES[target]}{' DOUBLE' if double else ''}"
            if target == TARGET_TAG:
                await self.send(2, "RS", line, expect=E)
                await self.damage(line, what, code, double)
                await self.send(2, "DROP", line)
            else:
                await self.make_clean(line, 0)
                await self.inject_fill(target, line, lambda l=line: self.send(2, "RS", l), double)
                await self.send(3 % p.ports, "RS", line)
                await self.expect_events(what, [self.bank_event(code, line)])
                for port in (2, 3 % p.ports):
                    if self.state(port, line) != I:
                        await self.send(port, "EV", line)
            self.expect(bench.irq == 1, f"{what}: irq low with its status bit enabled")
            await self.clear_irq()
        await self.write(regs.IRQ_ENABLE, 0)
        await bench.cycles(4)
        bench.irq_allowed = False


@pyuvm.test()
class ScrubSingleBit(InjectionTest):
    """A single-bit error in a dirty line is corrected on the first read and
    scrubbed: later reads log no DATA_CORRECTED, and after a clean memory
    holds the correct line."""

    async def ras_body(self):
        bench, p = self.bench, self.params
        x = p.line_at(1 % p.banks, 4, 3)
        await self.send(0, "RU", x)
        for word in range(8):
            await self.store(0, x, word, 0x5C_0000 + word)
        await self.maint.arm(TARGET_DATA, p.bank_of(x))
        await self.send(0, "WB", x)
        await self.maint.expect_fired("write-back of the line")
        await self.read_back(x, 1)
        await self.expect_events("first read", [self.bank_event(regs.DATA_CORRECTED, x)])
        await bench.cycles(200)
        for port in (2 % p.ports, 3 % p.ports, 1):
            await self.read_back(x, port)
        await self.expect_no_events("reads after the scrub")
        await self.sweep(OP_CLEAN, SweepScope.by_range(x, x + 1))
        self.expect(bench.memory.peek(x) == bench.model.value(x),
                    f"memory holds a wrong line {x:#x} after the clean")
        await self.expect_no_events("clean after the scrub")
        await self.clear_irq()


@pyuvm.test()
class ScrubQueueFull(InjectionTest):
    """Six lines of one bank each take a single-bit error and are read
    together, so more scrubs are queued than the four entries hold. Every
    read is corrected and logged; a read again logs at most the lines whose
    scrub was dropped, and the third round logs none."""

    max_cycles = 200_000

    async def ras_body(self):
        bench, p = self.bench, self.params
        bank = 0
        lines = [p.line_at(bank, s, 4) for s in range(1, 7)]
        for index, line in enumerate(lines):
            await self.send(0, "RU", line)
            await self.store(0, line, index % 8, 0xF0_0000 + index)
            await self.maint.arm(TARGET_DATA, bank)
            await self.send(0, "WB", line)
            await self.maint.expect_fired(f"write-back of {line:#x}")
        found = []
        for round_index in range(3):
            before = await self.read(regs.err_count(regs.DATA_CORRECTED))
            items = []
            for index, line in enumerate(lines):
                items.append(await self.send(1 + index % (p.ports - 1), "RS", line, wait=False))
            for item in items:
                await item.done.wait()
            for index, line in enumerate(lines):
                await self.send(1 + index % (p.ports - 1), "EV", line)
            await self.settle(200)
            count = await self.read(regs.err_count(regs.DATA_CORRECTED)) - before
            found.append(count)
            bench.info(f"round {round_index}: {count} DATA_CORRECTED")
            logged = await self.read(regs.ERR_LOG_STATUS)
            self.expect(logged == count, f"round {round_index}: {count} events counted, "
                                         f"{logged} logged")
            for _ in range(logged):
                code = await self.read(regs.ERR_LOG_CODE)
                low = await self.read(regs.ERR_LOG_ADDR_LO)
                high = await self.read(regs.ERR_LOG_ADDR_HI)
                addr = ((high & 0xFF) << 32 | low) >> 6
                self.expect(code == regs.err_log_code(regs.DATA_CORRECTED, regs.UNIT_BANK0 + bank)
                            and addr in lines,
                            f"round {round_index}: log entry {code:#x} at line {addr:#x}")
                await self.write(regs.ERR_LOG_POP, 0)
            self.counts[regs.DATA_CORRECTED] += count
        self.irq_status |= regs.IRQ_CORRECTED
        self.expect(found[0] == len(lines), f"first round logged {found[0]} corrections, "
                                            f"expected {len(lines)}")
        self.expect(found[1] <= len(lines) - 4, f"second round logged {found[1]} corrections: "
                                                f"more scrubs lost than the queue leaves")
        self.expect(found[2] == 0, f"third round logged {found[2]} corrections")
        await self.expect_no_events("after the rounds")
        await self.clear_irq()


# =============================================================================
# Sweeps mixed with engine traffic
# =============================================================================
@pyuvm.test()
class RandomSweeps(RasTest):
    """Random main-path traffic on every port while sweeps run one after
    another. The pool holds a run of consecutive lines, a run that is never
    written, and more lines of one set than it has ways, so evictions and
    back-invalidations race the sweeps. Clean and clean-invalidate cover a
    random part of the consecutive lines, the crowded set's lines, or the
    scope of a table whose head buckets are consecutive lines and whose
    overflow region holds the crowded set; invalidate covers a random part of
    the lines that are never written. Each sweep is checked against the
    sweep model at DONE, and every read against the coherent model."""

    max_cycles = 600_000
    ops_per_port = 150
    sweep_slack = 200

    def configure(self, bench):
        super().configure(bench)
        bench.configure_bfms(rsp_stall=0.2, snp_stall=0.2, snoop_delay=(0, 20), wb_gap=0.2)
        bench.configure_memory(ar_stall=0.2, aw_stall=0.2, w_stall=0.2, r_gap=0.2, b_gap=0.2,
                               latency_jitter=20, interleave=True)
        self.ops_per_port = int(os.environ.get("IVTB_OPS", self.ops_per_port))

    async def ras_body(self):
        bench, p = self.bench, self.params
        rng = random.Random(self.seed * 104729 + 3)
        base = 0x3_8000
        written = list(range(base, base + 24))
        read_only = list(range(base + 24, base + 32))
        crowd = [p.line_at(0, 3, 0x40 + tag) for tag in range(p.ways + 4)]
        pool = written + read_only + crowd
        table = 7
        desc = Descriptor(enable=True, log2_buckets=4, base=base, ovf_base=crowd[0],
                          ovf_lines=crowd[-1] + 1 - crowd[0])
        await self.maint.write_descriptor(table, desc)
        scopes = {"table": SweepScope.by_table(table, desc),
                  "crowd": SweepScope.by_range(crowd[0], crowd[-1] + 1)}

        for bfm in bench.bfms:
            # a low issue rate spreads the traffic over many sweeps
            bfm.traffic = RandomTraffic(random.Random(rng.getrandbits(32)), pool,
                                        self.ops_per_port, issue_rate=0.08,
                                        read_only=set(read_only))
        sweeps = {OP_CLEAN: 0, OP_INVALIDATE: 0, OP_CLEAN_INVALIDATE: 0}
        order = [OP_CLEAN, OP_CLEAN_INVALIDATE, OP_INVALIDATE]
        rng.shuffle(order)
        count = 0
        while count < len(order) or not all(b.traffic.done() for b in bench.bfms):
            op = order[count] if count < len(order) else rng.choice(order)
            count += 1
            kind = "range" if op == OP_INVALIDATE else rng.choice(("range", "range", "table",
                                                                   "crowd"))
            if kind == "range":
                lines = read_only if op == OP_INVALIDATE else written + read_only
                first = rng.randrange(len(lines))
                end = rng.randrange(first + 1, len(lines) + 1)
                scope = SweepScope.by_range(lines[first], lines[end - 1] + 1)
            else:
                scope = scopes[kind]
            await self.sweep(op, scope, limit=40_000)
            sweeps[op] += 1
            await bench.cycles(rng.randrange(0, 100))
        for bfm in bench.bfms:
            bfm.traffic = None
        await bench.drain()

        await self.sweep(OP_CLEAN_INVALIDATE, SweepScope.by_range(base, base + 32))
        await self.sweep(OP_CLEAN_INVALIDATE, scopes["crowd"])
        for line in written + crowd:
            self.expect(bench.memory.peek(line) == bench.model.value(line),
                        f"memory does not hold line {line:#x} after the last clean-invalidate")
        self.bench.info(f"sweeps {sweeps}, stores {bench.model.stores}, snoops "
                        f"{sum(b.snoop_count for b in bench.bfms)}, back-invalidations "
                        f"{bench.back_invalidations}")
        self.expect(min(sweeps.values()) > 0, f"not every operation ran: {sweeps}")
        await self.expect_no_events("random sweeps")
        await self.clear_irq()
