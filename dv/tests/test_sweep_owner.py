# -----------------------------------------------------------------------------
# test_sweep_owner.py : clean sweeps that recall Modified owners
# -----------------------------------------------------------------------------

import os
import random

import cocotb
import pyuvm

from env.l1_bfm import L1Op
from env.maint import MaintDriver
from env.raw_port import OP_ATOMIC, RawBeat
from env.traffic import RandomTraffic
from model import registers as regs
from model.coherent import E, I, M, S, STATE_NAMES, set_word
from model.hash_table import ATOMIC_ADD, RES_OK
from model.registers import OP_CLEAN
from model.sweep import SweepScope
from tests import hash_expect as hx
from tests.test_hash_directed import HashTest
from tests.test_ras import RasTest
from tests.test_top import set_lines

SNP_INVALIDATE = 0
SNP_DOWNGRADE = 1
SNP_NAMES = ("Invalidate", "Downgrade")
GRANTING_OPCODES = (0, 1, 2)
WB_SLOTS = 8
FLOOD_SET = 11
OWNER_WORD = 3
OWNER_VALUE = 0x0B0B_0000_0000_0003
OWNER_SNOOP_DELAY = 300
WORD_MASK = (1 << 64) - 1


def word_of(value, index):
    return (value >> (64 * index)) & WORD_MASK


# =============================================================================
# Snoop ledger
# =============================================================================
class SnoopLedger:
    """Follows every port's directory entry for each line as the answers
    leave it. An answer of S, E or M to a Downgrade clears the unique flag,
    so a second Downgrade before the next grant is wrong. An answer to an
    Invalidate, or an answer of I, removes the port, so any snoop before the
    next grant is wrong. A grant delivered to the port starts a new entry."""

    def __init__(self, bench, report):
        self.bench = bench
        self.report = report
        self.entries = {}
        self.snoops = []
        self.faults = []
        self.full_answers = 0
        bench.observers.append(self)
        answered = bench.snoop_answered

        # the L1 models call the bench, so the answer is seen on its way through
        def snoop_answered(bfm, kind, line, held, from_wb, cycle):
            self.answered(bfm.port, kind, line, held, from_wb, cycle)
            answered(bfm, kind, line, held, from_wb, cycle)

        bench.snoop_answered = snoop_answered

    def request_accepted(self, bfm, request, cycle):
        pass

    def request_done(self, bfm, request, cycle):
        if request.opcode in GRANTING_OPCODES and request.state not in (None, I):
            self.entries[(bfm.port, request.line)] = ("granted", cycle)

    def snoop_received(self, bfm, kind, line, cycle):
        port = bfm.port
        self.snoops.append((cycle, port, kind, line))
        status, since = self.entries.get((port, line), (None, None))
        if status == "removed":
            self.fault(cycle, f"{SNP_NAMES[kind]} of line {line:#x} to port {port}, which "
                              f"was removed by its answer at cycle {since} and has had no "
                              f"grant since")
        elif status == "downgraded" and kind == SNP_DOWNGRADE:
            self.fault(cycle, f"second Downgrade of line {line:#x} to port {port}, whose "
                              f"answer at cycle {since} cleared its unique flag, with no "
                              f"grant since")

    def answered(self, port, kind, line, held, from_wb, cycle):
        if kind == SNP_DOWNGRADE and held == M:
            busy = bank_writes_outstanding(self.bench, self.bench.params.bank_of(line))
            self.full_answers += int(busy >= WB_SLOTS)
        if kind == SNP_INVALIDATE or held == I:
            self.entries[(port, line)] = ("removed", cycle)
        else:
            self.entries[(port, line)] = ("downgraded", cycle)

    def fault(self, cycle, message):
        self.faults.append(message)
        self.report(f"cycle {cycle}: {message}")

    def count(self, port, line, kind, since=0):
        return sum(1 for cycle, p, k, x in self.snoops
                   if p == port and x == line and k == kind and cycle >= since)


def bank_writes_outstanding(bench, bank):
    return sum(1 for master in bench.masters for line in master.writes_by_line
               if bench.params.bank_of(line) == bank)


# =============================================================================
# Clean sweep with the write-back buffer full
# =============================================================================
@pyuvm.test()
class SweepCleanWbFull(HashTest):
    """Every way of set S2 of bank 0 is dirty with no L1 copy. Port 0 holds
    line L of another set of bank 0 Modified and answers snoops 300 cycles
    after it takes them. A clean of [L, L+1) starts, and port 2 then reads
    NUM_WAYS new lines of S2, whose dirty victims fill the write-back buffer
    of bank 0 with writes that wait 600 cycles for their responses. At DONE
    memory must hold port 0's word, and port 0 must be a sharer without the
    unique flag: a ReadShared of another port snoops it no more, and an
    eviction of L writes port 0's data to memory."""

    max_cycles = 120_000

    def configure(self, bench):
        super().configure(bench)
        bench.configure_memory(read_latency=20, write_latency=600)
        self.faults = []
        self.ledger = SnoopLedger(bench, self.note_fault)
        self.answer_writes = None
        self.answer_cycle = None

    def note_fault(self, message):
        self.faults.append(message)
        self.logger.error(message)

    def check(self, ok, message):
        if not ok:
            self.note_fault(f"cycle {self.bench.cycle}: {message}")

    async def body(self):
        p, bench = self.params, self.bench
        owner, reader, filler_port = 0, 1, 2
        line = p.line_at(0, 5, 1)
        dirty = [p.line_at(0, 9, 0x10 + tag) for tag in range(p.ways)]
        fresh = [p.line_at(0, 9, 0x40 + tag) for tag in range(p.ways)]

        # every way of S2 dirty, no L1 copy
        requests = [self.atomic(reader, way_line << 6, hx.ADD, 0x100 + index)
                    for index, way_line in enumerate(dirty)]
        await self.done(requests)
        await self.settle()

        # port 0 owns L Modified and answers late
        await self.send(owner, "RU", line, expect=E)
        await self.store(owner, line, OWNER_WORD, OWNER_VALUE)
        bench.bfms[owner].config.snoop_delay = (OWNER_SNOOP_DELAY, OWNER_SNOOP_DELAY)
        expected = bench.model.value(line)
        old_word = word_of(bench.memory.peek(line), OWNER_WORD)
        self.watch_answer(owner, line)

        # clean of [L, L+1), then the misses whose victims fill the buffer
        maint = MaintDriver(bench, self.apb)
        self.allow_errors()
        sweep = await maint.start(OP_CLEAN, SweepScope.by_range(line, line + 1))
        items = [await self.send(filler_port, "RS", new_line, wait=False) for new_line in fresh]
        for item in items:
            await item.done.wait()

        # Replacement may take a fresh line as a victim while a dirty way is
        # left, so further misses are sent one at a time until every slot is busy.
        extra = [p.line_at(0, 9, 0x60 + tag) for tag in range(p.ways)]
        while extra and bank_writes_outstanding(bench, 0) < WB_SLOTS and \
                self.answer_cycle is None:
            await self.send(filler_port, "RS", extra.pop(0))
        sent = len(fresh) + p.ways - len(extra)
        bench.info(f"{sent} misses sent to set "
                   f"{p.set_of(fresh[0])}, {bank_writes_outstanding(bench, 0)} write-backs "
                   f"of bank 0 outstanding at cycle {bench.cycle}")
        done_cycle = await self.wait_done(maint)
        faults = sweep.check.finish(bench.memory, done_cycle)
        for fault in faults:
            self.note_fault(f"cycle {done_cycle}: clean done: {fault}")
        held = word_of(bench.memory.peek(line), OWNER_WORD)
        self.check(held == OWNER_VALUE,
                   f"at DONE memory holds word {OWNER_WORD} of line {line:#x} as {held:#x}, "
                   f"port 0 wrote {OWNER_VALUE:#x} (old word {old_word:#x})")
        self.check(self.answer_cycle is not None,
                   f"port {owner} answered no snoop of line {line:#x} before DONE")
        writes = [(entry[2], entry[0], hex(entry[1])) for master in bench.masters
                  for entry in master.log if entry[0] != "read" and entry[2] >= sweep.start_cycle]
        bench.info(f"memory writes since START: {sorted(writes)}")
        self.check(self.answer_writes == WB_SLOTS,
                   f"{self.answer_writes} write-backs of bank 0 outstanding when port "
                   f"{owner} answered, the case needs all {WB_SLOTS} slots busy")
        downgrades = self.ledger.count(owner, line, SNP_DOWNGRADE)
        self.check(downgrades == 1, f"port {owner} took {downgrades} Downgrades of line "
                                    f"{line:#x} in the clean, expected one")
        # another port's read finds port 0 a sharer
        since = bench.cycle
        await self.send(reader, "RS", line, expect=S)
        snooped = sum(self.ledger.count(owner, line, kind, since) for kind in (0, 1))
        self.check(snooped == 0, f"ReadShared of line {line:#x} by port {reader} snooped port "
                                 f"{owner} {snooped} times after its Downgrade answer")

        # an eviction of L writes port 0's data
        since = bench.cycle
        fillers = set_lines(p, 0, p.set_of(line), 2 * p.ways, 0x80)
        for index, filler in enumerate(fillers):
            port = (reader, filler_port, 3)[index % 3]
            await self.send(port, "RS", filler)
            await self.send(port, "EV", filler)
        for _ in range(3 * OWNER_SNOOP_DELAY):
            if self.state(owner, line) == I and bench.bfms[owner].idle():
                break
            await bench.cycles(1)
        invalidated = self.ledger.count(owner, line, SNP_INVALIDATE, since)
        self.check(invalidated == 1 and self.state(owner, line) == I,
                   f"line {line:#x} was not evicted by {len(fillers)} misses of its set "
                   f"(port {owner} took {invalidated} Invalidates, holds "
                   f"{STATE_NAMES[self.state(owner, line)]})")
        await bench.wait_until(lambda: all(m.idle() for m in bench.masters), 5_000,
                               "memory writes done")
        held = word_of(bench.memory.peek(line), OWNER_WORD)
        self.check(bench.memory.peek(line) == expected,
                   f"after the eviction memory holds word {OWNER_WORD} of line {line:#x} "
                   f"as {held:#x}, expected {OWNER_VALUE:#x}")

        if self.faults:
            bench.fail(f"{len(self.faults)} faults: " + " | ".join(self.faults))
        await self.read_back([line])

    def watch_answer(self, owner, line):
        bench = self.bench
        answered = bench.snoop_answered

        def snoop_answered(bfm, kind, snooped, held, from_wb, cycle):
            if bfm.port == owner and snooped == line and self.answer_cycle is None:
                self.answer_cycle = cycle
                self.answer_writes = bank_writes_outstanding(bench, 0)
                bench.info(f"port {owner} answers {SNP_NAMES[kind]} of {line:#x} with "
                           f"{STATE_NAMES[held]} at cycle {cycle}, {self.answer_writes} "
                           f"write-backs of bank 0 outstanding")
            answered(bfm, kind, snooped, held, from_wb, cycle)

        bench.snoop_answered = snoop_answered

    async def wait_done(self, maint, limit=20_000):
        bench = self.bench
        start = bench.cycle
        while True:
            value = await maint.status()
            if value & regs.MAINT_DONE:
                break
            if bench.cycle - start > limit:
                bench.fail(f"clean not DONE within {limit} cycles")
        maint.regs.complete()
        cycle = maint.apb.transfers[-1].cycle
        bench.info(f"clean DONE at cycle {cycle}")
        return cycle


# =============================================================================
# Random clean sweeps against late owners
# =============================================================================
@pyuvm.test()
class SweepCleanRandom(RasTest):
    """Random main-path traffic on every port, with L1s that answer snoops
    up to 300 cycles late and a write channel whose responses take 300 to
    600 cycles, while clean sweeps of one to four lines run one after
    another. The pool holds a run of consecutive lines and more lines of one
    set than it has ways, so victims keep the write-back buffer busy. Memory
    is checked against the sweep model at each DONE, and no port may take a
    second Downgrade, or any snoop after its removal, for one grant."""

    max_cycles = 800_000
    ops_per_port = 150
    sweep_slack = 200

    def configure(self, bench):
        super().configure(bench)
        bench.configure_bfms(rsp_stall=0.1, snp_stall=0.1, snoop_delay=(0, 300), wb_gap=0.2)
        bench.configure_memory(read_latency=20, write_latency=400, latency_jitter=200,
                               b_gap=0.2, w_stall=0.2)
        self.ops_per_port = int(os.environ.get("IVTB_OPS", self.ops_per_port))
        self.ledger = SnoopLedger(bench, bench.fail)
        self.full_cycles = 0
        bench.cycle_hooks.append(self.count_full)

    def count_full(self, cycle):
        self.full_cycles += int(bank_writes_outstanding(self.bench, 0) >= WB_SLOTS)

    async def ras_body(self):
        bench, p = self.bench, self.params
        rng = random.Random(self.seed * 7349 + 5)
        base = p.line_at(0, 2, 0x30)
        run = list(range(base, base + 12))
        crowd = [p.line_at(0, 6, 0x50 + tag) for tag in range(2 * p.ways)]
        pool = run + crowd
        for bfm in bench.bfms:
            bfm.traffic = RandomTraffic(random.Random(rng.getrandbits(32)), pool,
                                        10 * self.ops_per_port, issue_rate=0.15,
                                        store_rate=0.3)

        floods = 0
        flood_tag = 0x100
        sweeps = max(8, self.ops_per_port // 5)
        for _ in range(sweeps):
            lines = rng.choice((run, run, crowd))
            first = rng.randrange(len(lines))
            held = [index for index, line in enumerate(lines) if p.bank_of(line) == 0
                    and any(b.state(line) == M for b in bench.bfms)]
            if held and rng.random() < 0.7:
                first = rng.choice(held)
            last = min(len(lines), first + rng.randint(1, 4)) - 1
            scope = SweepScope.by_range(lines[first], lines[last] + 1)

            # a set made dirty by atomics, whose misses follow the START
            fresh = None
            if rng.random() < 0.7:
                port = rng.randrange(p.ports)
                await self.dirty_lines(port, [p.line_at(0, FLOOD_SET, tag) for tag in
                                              range(flood_tag, flood_tag + p.ways)], rng)
                fresh = [p.line_at(0, FLOOD_SET, tag)
                         for tag in range(flood_tag + p.ways, flood_tag + 3 * p.ways)]
                flood_tag += 3 * p.ways
                floods += 1

            sweep = await self.maint.start(OP_CLEAN, scope)
            flood = None
            if fresh is not None:
                flood = cocotb.start_soon(self.flood(port, fresh[:p.ways], fresh[p.ways:]))
            await self.maint.wait_done(sweep, 40_000)
            self.irq_status |= regs.IRQ_MAINT_DONE
            if flood is not None:
                await flood
            await bench.cycles(rng.randrange(0, 60))
        for bfm in bench.bfms:
            bfm.traffic = None
        await bench.drain(60_000)

        # everything written reaches memory
        await self.sweep(OP_CLEAN, SweepScope.by_range(base, base + len(run)))
        await self.sweep(OP_CLEAN, SweepScope.by_range(crowd[0], crowd[-1] + 1))
        await self.sweep(OP_CLEAN, SweepScope.by_range(p.line_at(0, FLOOD_SET, 0x100),
                                                       p.line_at(0, FLOOD_SET, flood_tag)))
        downgrades = sum(1 for snoop in self.ledger.snoops if snoop[2] == SNP_DOWNGRADE)
        bench.info(f"{sweeps} clean sweeps, {floods} with a flood of dirty victims, "
                   f"write-back buffer of bank 0 full for {self.full_cycles} cycles, stores "
                   f"{bench.model.stores}, snoops {len(self.ledger.snoops)} "
                   f"({downgrades} Downgrades, "
                   f"{self.ledger.full_answers} answered M with the write-back buffer of the "
                   f"line's bank full), back-invalidations {bench.back_invalidations}")
        self.expect(downgrades > 0 and floods > 0,
                    f"{downgrades} Downgrades and {floods} floods of the write-back buffer")
        await self.expect_no_events("random clean sweeps")
        await self.clear_irq()

    async def dirty_lines(self, port, lines, rng):
        """Atomic adds to word 0, one per line."""
        model = self.bench.model

        # the port's own traffic would keep the raw beats waiting
        bfm = self.raw(port)
        traffic, bfm.traffic = bfm.traffic, None
        for line in lines:
            operand = rng.getrandbits(64)
            value = model.value(line)
            old = word_of(value, 0)
            model.values[line] = set_word(value, 0, old + operand)
            beat = RawBeat(OP_ATOMIC, self.fresh_id(port), addr=line << 6,
                           atomic_op=ATOMIC_ADD, data=operand, expect_result=RES_OK,
                           expect_data=old)
            # one at a time, so that replacement takes every way in turn
            bfm.send_raw(beat)
            await self.wait_raw([beat])
        bfm.traffic = traffic

    async def flood(self, port, lines, extra):
        bench = self.bench
        items = [await self.send(port, "RS", line, wait=False) for line in lines]
        for item in items:
            await item.done.wait()
        while extra and bank_writes_outstanding(bench, 0) < WB_SLOTS:
            line = extra.pop(0)
            lines.append(line)
            await self.send(port, "RS", line)
        # later misses of the set may have taken some of them back already
        for line in lines:
            self.bench.bfms[port].enqueue(L1Op("EV", line, optional=True))
