# -----------------------------------------------------------------------------
# test_hash_refetch.py : hash operations and atomics on lines being written back
# -----------------------------------------------------------------------------

import pyuvm

from env.raw_port import OP_PIN, OP_UNPIN, RawBeat
from model import registers as regs
from tests import hash_expect as hx
from tests.test_hash_directed import HashTest
from tests.test_top import set_lines

HOLD_CYCLES = 400
PIN_PINNED = 1


@pyuvm.test()
class RefetchAfterWriteBack(HashTest):
    """A dirty bucket head, or a line written by an atomic, is evicted while
    memory holds back its write response. A Probe, UpsertAdd, Delete, Insert
    or atomic of the line then needs it fetched again, and the fill must not
    be read before the write response, so the request is not answered while
    the response is held. Once it is let go, the answer and the line are
    those of the data written back."""

    max_cycles = 200_000

    async def evict_held(self, line, first_tag):
        """Fills the line's set until the line's write-back is seen, with its
        write response held back."""
        p, bench = self.params, self.bench
        master = bench.masters[bench.masters[0].master_of(line)]
        master.held_lines.add(line)
        writes = sum(1 for e in master.log if e[0] == "write" and e[1] == line)
        fillers = set_lines(p, p.bank_of(line), p.set_of(line), 2 * p.ways, first_tag)
        for index, filler in enumerate(fillers):
            port = 1 + index % (p.ports - 1)
            await self.send(port, "RS", filler)
            await self.send(port, "EV", filler)
            if sum(1 for e in master.log if e[0] == "write" and e[1] == line) > writes:
                break
        self.expect(sum(1 for e in master.log if e[0] == "write" and e[1] == line) > writes,
                    f"line {line:#x} was never written back")
        return master

    async def body(self):
        p = self.params
        table = 9
        for trial, opcode in enumerate((hx.PROBE, hx.UPSERT_ADD, hx.DELETE, hx.INSERT)):
            head = p.line_at(trial % p.banks, 3 + trial, 1)
            await self.table(table, limit=1, log2=0, base=head)
            keys = [0xC0DE_0000 + 16 * trial + k for k in range(3)]
            for number, key in enumerate(keys[:2]):
                await self.run(number % p.ports, hx.INSERT, table, key, 0x600 + number)
            master = await self.evict_held(head, 0x20 + 0x20 * trial)
            key = keys[2] if opcode == hx.INSERT else keys[1]
            request = self.hash(0, opcode, table, key, 9)
            await self.bench.cycles(HOLD_CYCLES)
            self.expect(not request.done,
                        f"{hx.OP_NAMES[opcode]} of bucket {head:#x} answered while its "
                        f"write response was held back")
            master.held_lines.discard(head)
            await self.settle()

        line = p.line_at(1 % p.banks, 9, 1)
        await self.run_atomic(0, (line << 6) + 16, hx.SWAP, 0x1234_5678)
        master = await self.evict_held(line, 0x90)
        request = self.atomic(2 % p.ports, (line << 6) + 16, hx.ADD, 5)
        await self.bench.cycles(HOLD_CYCLES)
        self.expect(not request.done, f"atomic on {line:#x} answered while its write response "
                                      f"was held back")
        master.held_lines.discard(line)
        await self.settle()
        await self.check_log("refetches after write-backs")


@pyuvm.test()
class PinRefetchAfterWriteBack(RefetchAfterWriteBack):
    """A PIN of a dirty line evicted while memory holds back its write
    response fetches the line again only after the response, so it is not
    answered before. It then pins the line, and the line stays cached while
    its set is filled again, until its UNPIN."""

    async def body(self):
        p, bench = self.params, self.bench
        port = 1 % p.ports
        await self.apb.write(regs.quota(port), 4)
        line = p.line_at(0, 10, 1)
        await self.run_atomic(0, (line << 6) + 8, hx.SWAP, 0xBEEF)
        master = await self.evict_held(line, 0x40)
        pin = RawBeat(OP_PIN, self.fresh_id(port), addr=line << 6, expect_result=hx.OK,
                      expect_pin_status=PIN_PINNED)
        bench.bfms[port].send_raw(pin)
        await bench.cycles(HOLD_CYCLES)
        self.expect(not pin.done, f"PIN of {line:#x} answered while its write response was "
                                  f"held back")
        master.held_lines.discard(line)
        await bench.wait_until(lambda: pin.done, 5000, "PIN answered")

        reads = self.reads_of(line)
        await self.evict_held_none(line, 0x80)
        self.expect(self.reads_of(line) == reads, f"pinned line {line:#x} left the cache")
        unpin = RawBeat(OP_UNPIN, self.fresh_id(port), addr=line << 6, expect_result=hx.OK)
        bench.bfms[port].send_raw(unpin)
        await bench.wait_until(lambda: unpin.done, 5000, "UNPIN answered")
        await self.run_atomic(2 % p.ports, (line << 6) + 8, hx.ADD, 1)
        await self.apb.write(regs.quota(port), 0)

    async def evict_held_none(self, line, first_tag):
        p = self.params
        fillers = set_lines(p, p.bank_of(line), p.set_of(line), 2 * p.ways, first_tag)
        for index, filler in enumerate(fillers):
            port = 2 + index % (p.ports - 2)
            await self.send(port, "RS", filler)
            await self.send(port, "EV", filler)
