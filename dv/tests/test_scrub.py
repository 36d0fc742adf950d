# -----------------------------------------------------------------------------
# test_scrub.py : scrubbing by every reader, and injection settings
# -----------------------------------------------------------------------------

import pyuvm

from env.raw_port import OP_ATOMIC, OP_PROBE, RawBeat
from model import registers as regs
from model.coherent import set_word
from model.hash_table import Descriptor
from model.registers import OP_CLEAN, TARGET_DATA, TARGET_STATE
from model.sweep import SweepScope
from tests import hash_expect as hx
from tests.test_ras import InjectionTest, PoisonWord

WORD_MASK = (1 << 64) - 1
SCRUB_WAIT = 300


class ScrubTest(InjectionTest):
    """Lines written whole by an engine's WriteBack while a data flip is
    armed, so the flip lands in word 0 of the line."""

    async def damaged_line(self, line, words, double=False, port=0):
        await self.send(port, "RU", line)
        for index, word in enumerate(words):
            await self.store(port, line, index, word)
        await self.inject_fill(TARGET_DATA, line, lambda: self.send(port, "WB", line), double)

    def word(self, line, index):
        return self.bench.model.value(line) >> (64 * index) & WORD_MASK

    async def cas_miss(self, port, line, index):
        """CAS whose compare value never matches: it reads one word, answers
        the old value and writes nothing."""
        old = self.word(line, index)
        compare = old ^ 0x8000_0000_0000_0001
        beat = RawBeat(OP_ATOMIC, self.fresh_id(port), addr=(line << 6) + 8 * index,
                       atomic_op=hx.CAS, data=1 | compare << 64, expect_result=hx.OK,
                       expect_data=old)
        self.raw(port).send_raw(beat)
        await self.wait_raw([beat])

    async def expect_event_set(self, what, events):
        """As expect_events, with the entries of one read in any order."""
        self.raise_events([(unit, code, addr, None) for unit, code, addr in events])
        await self.settle()
        await self.check_counters(what)
        await self.check_log_status(what)
        wanted = [(regs.err_log_code(code, unit), addr) for unit, code, addr, _ in
                  self.log_entries]
        seen = []
        for _ in range(len(wanted)):
            code = await self.read(regs.ERR_LOG_CODE)
            low = await self.read(regs.ERR_LOG_ADDR_LO)
            high = await self.read(regs.ERR_LOG_ADDR_HI)
            seen.append((code, ((high & 0xFF) << 32 | low) & ~0x3F))
            await self.pop()
        self.expect(sorted(seen) == sorted(wanted),
                    f"{what}: logged {[(hex(c), hex(a)) for c, a in seen]}, expected "
                    f"{[(hex(c), hex(a)) for c, a in wanted]}")
        await self.check_log_status(f"{what}, log drained")


# =============================================================================
# A corrected error found by each kind of reader
# =============================================================================
@pyuvm.test()
class ScrubReaders(ScrubTest):
    """A single-bit error in word 0 of a line is found by an atomic, a hash
    Probe, an eviction and a clean sweep. Atomics on the other words do not
    read word 0 and log nothing. Each finding logs DATA_CORRECTED once and
    answers the corrected data. A line that stays valid is scrubbed, so its
    next read logs nothing, and a line that is evicted or cleaned reaches
    memory corrected."""

    async def ras_body(self):
        bench, p = self.bench, self.params
        bank = 1 % p.banks

        # atomic
        line = p.line_at(bank, 2, 5)
        await self.damaged_line(line, [0xA0 + w for w in range(8)])
        for index in (5, 1):
            await self.cas_miss(1, line, index)
        await self.expect_no_events("atomics on words other than the damaged one")
        await self.cas_miss(1, line, 0)
        await self.expect_events("atomic on the damaged word",
                                 [self.bank_event(regs.DATA_CORRECTED, line)])
        await bench.cycles(SCRUB_WAIT)
        await self.cas_miss(2 % p.ports, line, 0)
        await self.read_back(line, 3 % p.ports)
        await self.expect_no_events("atomic and read after the scrub")

        # hash Probe of a bucket
        table = 4
        desc = Descriptor(True, False, 1, 4, 0x2_4000, 0x2_8000, 4 * p.banks)
        await self.maint.write_descriptor(table, desc)
        head = desc.head_of_index(2 * p.banks + bank)
        keys = []
        key = 0x7E57_0000
        while len(keys) < 2:
            key += 1
            if desc.head(key) == head:
                keys.append(key)
        bucket = hx.make_bucket(False, [(0, keys[0], 0x1111), (2, keys[1], 0x2222)], version=9)
        await self.damaged_line(head, [bucket >> 64 * w & WORD_MASK for w in range(8)])
        for port in (2 % p.ports, 1):
            beat = RawBeat(OP_PROBE, self.fresh_id(port), table=table, data=keys[1],
                           expect_result=hx.HIT, expect_data=0x2222 | 9 << 64)
            self.raw(port).send_raw(beat)
            await self.wait_raw([beat])
            if port != 1:
                await self.expect_events("Probe of the damaged bucket",
                                         [self.bank_event(regs.DATA_CORRECTED, head)])
                await bench.cycles(SCRUB_WAIT)
        await self.expect_no_events("Probe after the scrub")

        # eviction
        evicted = p.line_at(bank, 6, 5)
        await self.damaged_line(evicted, [0xE0 + w for w in range(8)])
        start = bench.cycle
        await self.evict_set_of(evicted, first_tag=40)
        self.expect(self.writes_of(evicted, start) == 1,
                    f"dirty line {evicted:#x} written {self.writes_of(evicted, start)} times "
                    f"by its eviction")
        self.expect(bench.memory.peek(evicted) == bench.model.value(evicted),
                    f"line {evicted:#x} reached memory uncorrected")
        await self.expect_events("eviction of the damaged line",
                                 [self.bank_event(regs.DATA_CORRECTED, evicted)])
        await self.read_back(evicted, 2 % p.ports)
        await self.expect_no_events("read of the evicted line")

        # clean sweep
        cleaned = p.line_at(bank, 9, 5)
        await self.damaged_line(cleaned, [0xC0 + w for w in range(8)])
        await self.sweep(OP_CLEAN, SweepScope.by_range(cleaned, cleaned + 1))
        self.expect(bench.memory.peek(cleaned) == bench.model.value(cleaned),
                    f"line {cleaned:#x} cleaned to memory uncorrected")
        await self.expect_events("clean of the damaged line",
                                 [self.bank_event(regs.DATA_CORRECTED, cleaned)])
        await bench.cycles(SCRUB_WAIT)
        await self.read_back(cleaned, 1)
        await self.expect_no_events("read of the cleaned line after the scrub")
        await self.clear_irq()


# =============================================================================
# A scrubbed line that also holds a poisoned word
# =============================================================================
@pyuvm.test()
class ScrubPoisonedWord(ScrubTest):
    """Word 0 of a line takes a single-bit error, and an atomic's write into
    the second half takes a double-bit error in word 4. A read logs
    DATA_CORRECTED and DATA_UNCORR and carries poison on word 4 only. The
    scrub writes word 4 back poisoned, so the next read logs DATA_UNCORR
    alone, and the eviction writes the line with WUSER."""

    async def ras_body(self):
        bench, p = self.bench, self.params
        line = p.line_at(0, 5, 6)
        await self.damaged_line(line, [0x50 + w for w in range(8)])

        async def swap():
            beat = RawBeat(OP_ATOMIC, self.fresh_id(1), addr=(line << 6) + 48,
                           atomic_op=hx.SWAP, data=0x6666, expect_result=hx.OK,
                           expect_data=self.word(line, 6))
            self.raw(1).send_raw(beat)
            await self.wait_raw([beat])
            bench.model.values[line] = set_word(bench.model.value(line), 6, 0x6666)

        await self.inject_fill(TARGET_DATA, line, swap, double=True)
        checker = PoisonWord(self, line)
        reader = bench.bfms[2 % p.ports]
        reader.tracked = checker
        await self.read_back(line, reader.port)
        await self.expect_event_set("read of a line with a corrected and a poisoned word",
                                    [self.bank_event(regs.DATA_CORRECTED, line),
                                     self.bank_event(regs.DATA_UNCORR, line)])
        await bench.cycles(SCRUB_WAIT)
        await self.read_back(line, reader.port)
        reader.tracked = None
        self.expect(checker.reads == 2, f"{checker.reads} reads of the line checked, expected 2")
        await self.expect_events("read after the scrub",
                                 [self.bank_event(regs.DATA_UNCORR, line)])

        bench.memory.poison_expected.add(line)
        start = bench.cycle
        await self.evict_set_of(line, first_tag=30)
        self.expect(self.writes_of(line, start) == 1,
                    f"dirty line {line:#x} written {self.writes_of(line, start)} times")
        self.expect(line in bench.memory.poisoned,
                    f"line {line:#x} written back without WUSER on its poisoned word")
        await self.expect_events("eviction of the line",
                                 [self.bank_event(regs.DATA_UNCORR, line)])
        await self.clear_irq()


# =============================================================================
# A scrub that finds its line locked
# =============================================================================
@pyuvm.test()
class ScrubLockedLine(ScrubTest):
    """A ReadShared finds a single-bit error and queues the line, and a
    ReadUnique from another port accepted right after it holds the line
    while the first reader answers its Invalidate late. The scrub waits for
    the line and is then done: the ReadUnique may find the error again
    (one more DATA_CORRECTED), and every read after that logs nothing."""

    def configure(self, bench):
        super().configure(bench)
        bench.bfms[1].config.snoop_delay = (250, 300)

    async def ras_body(self):
        bench, p = self.bench, self.params
        line = p.line_at(1 % p.banks, 11, 7)
        await self.damaged_line(line, [0x70 + w for w in range(8)])
        before = await self.read(regs.err_count(regs.DATA_CORRECTED))
        first = await self.send(1, "RS", line, wait=False)
        second = await self.send(2 % p.ports, "RU", line, wait=False)
        await first.done.wait()
        await second.done.wait()
        await self.settle()
        found = await self.read(regs.err_count(regs.DATA_CORRECTED)) - before
        bench.info(f"{found} DATA_CORRECTED events for the two reads")
        self.expect(found in (1, 2), f"{found} DATA_CORRECTED events for a ReadShared and a "
                                     f"ReadUnique of the damaged line, expected 1 or 2")
        self.raise_events([(regs.UNIT_BANK0 + p.bank_of(line), regs.DATA_CORRECTED,
                            line << 6, None)] * found)
        await self.drain_log("reads of the damaged line")
        await self.send(2 % p.ports, "EV", line)
        await bench.cycles(SCRUB_WAIT)
        await self.read_back(line, 3 % p.ports)
        await self.read_back(line, 0)
        await self.expect_no_events("reads after the scrub")
        await self.clear_irq()


# =============================================================================
# RAS_INJECT rewritten while armed, and banks the build does not have
# =============================================================================
@pyuvm.test()
class InjectionReplace(ScrubTest):
    """A data flip armed for bank 0 is replaced by a state flip for the last
    bank before any write: bank 0's write-back is then stored intact and ARM
    stays set until the last bank changes a state entry, which the next
    request finds as STATE_CORRECTED. A flip armed for a bank number the
    build does not have corrupts nothing and stays armed, and a write of
    zero disarms it."""

    async def ras_body(self):
        bench, p = self.bench, self.params
        last = p.banks - 1
        data_line, state_line = p.line_at(0, 4, 8), p.line_at(last, 4, 9)

        await self.maint.arm(TARGET_DATA, 0)
        await self.maint.arm(TARGET_STATE, last)
        await self.make_dirty(data_line, 1, word=2, value=0xDA7A)
        await self.read_back(data_line, 2 % p.ports)
        await self.maint.expect_armed("data write in bank 0 after the state flip replaced it")
        await self.expect_no_events("write-back with the data flip replaced")

        await self.inject_fill(TARGET_STATE, state_line, lambda: self.send(1, "RS", state_line))
        await self.send(2 % p.ports, "RS", state_line)
        await self.expect_events("state flip in the last bank",
                                 [self.bank_event(regs.STATE_CORRECTED, state_line)])
        for port in (1, 2 % p.ports):
            await self.send(port, "EV", state_line)

        if p.banks < 8:
            await self.maint.arm(TARGET_DATA, p.banks, double=True)
            for bank in range(p.banks):
                line = p.line_at(bank, 8, 10)
                await self.make_dirty(line, 0, word=1, value=0xB0 + bank)
                await self.read_back(line, 3 % p.ports)
            await bench.cycles(50)
            await self.maint.expect_armed(f"flip armed for bank {p.banks}")
            await self.expect_no_events(f"writes with bank {p.banks} armed")
        await self.write(regs.RAS_INJECT, 0)
        self.maint.inject.write(0)
        value = await self.read(regs.RAS_INJECT)
        self.expect(value == 0, f"RAS_INJECT reads {value:#x} after a write of zero")
        await self.clear_irq()
