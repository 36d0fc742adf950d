# -----------------------------------------------------------------------------
# test_state_finders.py : state errors found by requests other than reads
# -----------------------------------------------------------------------------

import pyuvm

from env.raw_port import OP_ATOMIC, OP_PROBE, OP_UNPIN, RawBeat
from model import registers as regs
from model.coherent import E, I, M
from model.hash_table import RES_OK, Descriptor
from model.registers import TARGET_STATE
from tests import hash_expect as hx
from tests.test_ras import InjectionTest

WORD_MASK = (1 << 64) - 1


class StateFinders(InjectionTest):
    """The state entry of a line is corrupted by a request that changes it,
    and the next request to the line finds the error: an atomic, a Probe, an
    Evict, a WriteBack, an Upgrade, a ReadUnique and a PIN. With one flip the
    error is logged once as STATE_CORRECTED and the request is served as
    usual. With two it is logged once as STATE_UNCORR, every L1 copy is
    recalled with Invalidate before the request is served (so the Upgrade
    comes back with data), and the line is treated as dirty, so its eviction
    writes it to memory."""

    double = False

    @property
    def code(self):
        return regs.STATE_UNCORR if self.double else regs.STATE_CORRECTED

    async def corrupt(self, line, request):
        await self.inject_fill(TARGET_STATE, line, request, self.double)

    async def found(self, line, what, holders=()):
        await self.expect_events(what, [self.bank_event(self.code, line)])
        if self.double:
            for port in holders:
                self.expect(self.state(port, line) == I,
                            f"{what}: port {port} still holds {line:#x} after STATE_UNCORR")

    async def release(self, line):
        for bfm in self.bench.bfms:
            if bfm.state(line) == M:
                await self.send(bfm.port, "WB", line)
            elif bfm.state(line) != I:
                await self.send(bfm.port, "EV", line)

    async def evicted(self, line, what, dirty=False):
        """Drops every L1 copy, evicts the set and checks the write count:
        one write when the line was dirty or its state uncorrectable. dirty
        None allows either, for a line that the specification does not
        call dirty but whose write-back would change nothing."""
        bench = self.bench
        await self.release(line)
        start = bench.cycle
        await self.evict_set_of(line, first_tag=20)
        writes = self.writes_of(line, start)
        expected = 1 if dirty or self.double else 0
        either = dirty is None and not self.double and writes <= 1
        self.expect(writes == expected or either,
                    f"{what}: eviction wrote line {line:#x} {writes} times, expected {expected}")
        self.expect(bench.memory.peek(line) == bench.model.value(line) or not expected,
                    f"{what}: memory does not hold line {line:#x} after its eviction")

    def word(self, line, index):
        return self.bench.model.value(line) >> (64 * index) & WORD_MASK

    async def raw_request(self, port, beat):
        beat.id = self.fresh_id(port)
        self.raw(port).send_raw(beat)
        await self.wait_raw([beat])
        return beat

    async def ras_body(self):
        bench, p = self.bench, self.params
        await self.set_quotas()
        bank = 1 % p.banks
        x = [p.line_at(bank, s, 3) for s in range(1, 9)]
        other = 2 % p.ports
        last = p.ports - 1

        # atomic, line shared by three ports
        await self.make_shared(x[0], (0, 1))
        await self.corrupt(x[0], lambda: self.send(other, "RS", x[0]))
        old = self.word(x[0], 3)
        await self.raw_request(last, RawBeat(OP_ATOMIC, 0, addr=(x[0] << 6) + 24,
                                              atomic_op=hx.CAS, data=1 | (old ^ 1) << 64,
                                              expect_result=RES_OK, expect_data=old))
        await self.found(x[0], "atomic", holders=(0, 1, other))
        for port in (0, 1, other):
            self.expect_state(port, x[0], I)
        # a CAS that fails writes no word, and whether it leaves the line dirty is not specified
        await self.evicted(x[0], "atomic", dirty=None)

        # Probe of a bucket held E
        table = 5
        head = x[1]
        key = 0xF1D0_0001
        desc = Descriptor(True, False, 1, 0, head, 0x6_0000, 4 * p.banks)
        await self.maint.write_descriptor(table, desc)
        bench.memory.lines[head] = hx.make_bucket(False, [(1, key, 0x4242)], version=4)
        await self.make_clean(head, 0)
        await self.corrupt(head, lambda: self.send(0, "RS", head, expect=E))
        await self.raw_request(1, RawBeat(OP_PROBE, 0, table=table, data=key,
                                          expect_result=hx.HIT, expect_data=0x4242 | 4 << 64))
        await self.found(head, "Probe", holders=(0,))
        await self.evicted(head, "Probe")

        # Evict from one of three sharers
        await self.make_shared(x[2], (0, 1))
        await self.corrupt(x[2], lambda: self.send(other, "RS", x[2]))
        await self.send(0, "EV", x[2])
        await self.found(x[2], "Evict", holders=(1, other))
        await self.evicted(x[2], "Evict")

        # WriteBack from the owner
        await self.make_clean(x[3], 0)
        await self.corrupt(x[3], lambda: self.send(0, "RU", x[3]))
        await self.store(0, x[3], 5, 0x5151_0000 | x[3])
        await self.send(0, "WB", x[3])
        await self.found(x[3], "WriteBack")
        await self.evicted(x[3], "WriteBack", dirty=True)

        # Upgrade from one of three sharers
        await self.make_shared(x[4], (0, 1))
        await self.corrupt(x[4], lambda: self.send(other, "RS", x[4]))
        upgrade = await self.send(0, "UPG", x[4])
        await self.found(x[4], "Upgrade", holders=(1, other))
        if self.double:
            self.expect(upgrade.op.request.with_data,
                        "Upgrade after STATE_UNCORR answered without data, but its own copy "
                        "was recalled first")
        self.expect_state(0, x[4], E)
        await self.evicted(x[4], "Upgrade")

        # ReadUnique of a line held M elsewhere
        await self.make_clean(x[5], 0)
        await self.corrupt(x[5], lambda: self.send(0, "RU", x[5]))
        await self.store(0, x[5], 2, 0x2222_0000 | x[5])
        await self.send(last, "RU", x[5], expect=E)
        await self.found(x[5], "ReadUnique", holders=(0,))
        self.expect_state(0, x[5], I)
        await self.evicted(x[5], "ReadUnique", dirty=True)

        # PIN of a line held E, then its UNPIN
        await self.make_clean(x[6], 0)
        await self.corrupt(x[6], lambda: self.send(0, "RS", x[6], expect=E))
        await self.pin(other, x[6])
        await self.found(x[6], "PIN", holders=(0,))
        await self.raw_request(other, RawBeat(OP_UNPIN, 0, addr=x[6] << 6,
                                              expect_result=RES_OK))
        await self.evicted(x[6], "PIN")
        await self.clear_irq()


@pyuvm.test()
class StateFindersSingle(StateFinders):
    double = False


@pyuvm.test()
class StateFindersDouble(StateFinders):
    double = True
