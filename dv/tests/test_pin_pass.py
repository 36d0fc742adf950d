# -----------------------------------------------------------------------------
# test_pin_pass.py : requests that pass a held-back pin request
# -----------------------------------------------------------------------------

import cocotb
import pyuvm

from env.l1_bfm import HashOp, L1Op, PinOp
from model.coherent import I
from model.hash_table import ATOMIC_ADD, OP_ATOMIC, OP_PROBE, Bucket
from tests.test_pin_order import HOLD_CYCLES
from tests.test_pin_walk import DELTA, PinWaiterTest
from tests.test_top import hold_reads

HOST_ID = 5


class HostWrite:
    """A full-line host write with the cycles it was started and answered."""

    kind = "HOST"

    def __init__(self, line, value):
        self.line = line
        self.value = value
        self.sent_cycle = None
        self.done_cycle = None
        self.resp = None

    def __repr__(self):
        return f"host write of line {self.line:#x}"


class PinPassTest(PinWaiterTest):
    """Port A pins a line that must be fetched while memory holds its read,
    so the later pin requests of the bank are held back. Port A then sends
    a pin request to the second bucket of a two-bucket chain (X). A request
    to X from another port that the pin rules let pass must be answered
    while the fetched line's read is still held, with the value of
    acceptance order. A writer that must wait for a held-back flagged read
    must be answered after it, and the read must not see the write."""

    waiter = "PIN"
    passer = "ATOMIC"
    queued = False
    must_pass = True
    fourth = 0

    async def pin_body(self):
        p, bench = self.params, self.bench
        desc, key, probe_key, head, line, bank, reads = await self.set_up_chain()
        pinner, sender, fourth = (port % p.ports for port in (self.pinner, self.third,
                                                              self.fourth))
        slot = self.card.read_bucket(self.table, line).find(key)

        # head resident, X resident or held M by the writer
        await self.resident(head)
        if self.passer == "WB":
            await self.owner_stores(sender, line, key)
        else:
            await self.resident(line)
        if self.waiter == "UNPIN":
            await self.pin(pinner, line)

        fetched = p.line_at(bank, (p.set_of(head) + 3) % p.sets, 2 * p.ways + 1)
        if p.set_of(fetched) == p.set_of(line):
            fetched = p.line_at(bank, (p.set_of(head) + 5) % p.sets, 2 * p.ways + 1)
        hold_reads(bench, [fetched], True)

        # requests, one cycle apart
        pin_fetched = PinOp("PIN", fetched)
        if self.waiter in ("PIN", "UNPIN"):
            waiter = PinOp(self.waiter, line)
        else:
            waiter = L1Op(self.waiter, line, pin=1)
        plan = [(0, pinner, pin_fetched), (1, pinner, waiter)]
        queued = None
        if self.queued:
            queued = L1Op("RS", line)
            plan.append((2, fourth, queued))
        if self.passer == "ATOMIC":
            passer = HashOp(OP_ATOMIC, addr=(line << 6) + 8 * (3 + 2 * slot),
                            atomic_op=ATOMIC_ADD, value=DELTA << 16)
            plan.append((3, sender, passer))
        elif self.passer == "WB":
            passer = L1Op("WB", line)
            plan.append((3, sender, passer))
        elif self.passer == "PROBE":
            passer = HashOp(OP_PROBE, table=self.table, key=probe_key)
            plan.append((3, sender, passer))
        else:
            bucket = Bucket.parse(self.serial.value(line), False)
            bucket.slots[slot] = (key, self.rng.getrandbits(64))
            passer = HostWrite(line, bucket.value())
        ops = await self.at_offsets(plan, wait=False)
        await bench.wait_until(lambda: all(op.request is not None for op in ops), 200,
                               "requests accepted")
        if self.passer == "HOST":
            cocotb.start_soon(self.host_write(passer))

        # hold the fetch until the passer is answered or the hold runs out
        answered = False
        for _ in range(HOLD_CYCLES):
            answered = self.done_cycle(passer) is not None
            if answered:
                break
            await bench.cycles(1)
        released = bench.cycle
        hold_reads(bench, [fetched], False)
        for op in ops:
            await self.wait_op(op, 20_000)
        await bench.wait_until(lambda: self.done_cycle(passer) is not None, 20_000,
                               f"response to {passer}")

        # the case as set up
        for op in ops + ([passer] if self.passer == "HOST" else []):
            start = "started" if isinstance(op, HostWrite) else "accepted"
            self.logger.info(f"{op}: {start} at cycle {self.accept_cycle(op)}, answered at "
                             f"cycle {self.done_cycle(op)}")
        self.logger.info(f"read of {fetched:#x} released at cycle {released}")
        self.expect_overlap(pin_fetched, waiter)
        if queued:
            self.expect_overlap(waiter, queued)
        self.expect_fetched(fetched)
        first = self.accept_cycle(passer)
        self.expect(first > waiter.request.accept_cycle and
                    min(pin_fetched.request.done_cycle, waiter.request.done_cycle) > first,
                    f"{passer} accepted or started at cycle {first}, not while {waiter} "
                    f"(answered at cycle {waiter.request.done_cycle}) was held back behind "
                    f"the fetch answered at cycle {pin_fetched.request.done_cycle}")

        # data in acceptance order against the serial model
        serial = self.serial
        for op in [waiter, queued, passer]:
            if op is None:
                continue
            if op.kind in ("RS", "RU"):
                seen, expected = reads.value_of(op.request), serial.value(line)
                self.expect(seen == expected,
                            f"{op} read {Bucket.parse(seen, False)}, the serial model has "
                            f"{Bucket.parse(expected, False)}")
            elif op.kind in ("ATOMIC", "HASH"):
                self.expect_response(op, serial.apply(op))
            elif op.kind == "HOST":
                self.expect(op.resp == 0, f"{op} answered {op.resp}")
                serial.write_line(line, op.value)
        if self.passer == "WB":
            self.expect_state(sender, line, I)
        for target in (head, line):
            value, poison = await self.read_line(target)
            expected = serial.value(target)
            self.expect(value == expected and not poison,
                        f"line {target:#x} reads {Bucket.parse(value, False)}, the serial "
                        f"model has {Bucket.parse(expected, False)}")

        # timing: a passer is answered while the fetch is held
        seen = self.done_cycle(passer)
        if self.must_pass:
            self.expect(answered and seen <= released,
                        f"{passer} answered at cycle {seen}, not while the read of "
                        f"{fetched:#x} was held up to cycle {released}, so it waited for "
                        f"the held-back {waiter}")
        else:
            self.expect(seen > waiter.request.done_cycle,
                        f"{passer} answered at cycle {seen}, before the held-back "
                        f"{waiter} accepted earlier was answered at cycle "
                        f"{waiter.request.done_cycle}")

        for port in (pinner, sender, fourth):
            if self.state(port, line) != I:
                await self.send(port, "EV", line)
        if self.waiter != "UNPIN":
            await self.unpin(pinner, line)
        await self.unpin(pinner, fetched)

    async def host_write(self, write):
        write.sent_cycle = self.bench.cycle
        resp = await self.bench.host.write(write.line << 6, write.value.to_bytes(64, "little"),
                                           HOST_ID)
        write.resp = None if resp is None else int(resp)
        write.done_cycle = self.bench.cycle

    @staticmethod
    def done_cycle(op):
        if isinstance(op, HostWrite):
            return op.done_cycle
        return op.request.done_cycle if op.request is not None else None

    @staticmethod
    def accept_cycle(op):
        return op.sent_cycle if isinstance(op, HostWrite) else op.request.accept_cycle


# =============================================================================
# Writers that pass a held-back PIN or UNPIN
# =============================================================================
@pyuvm.test()
class PinPassAtomic(PinPassTest):
    """An atomic add to a payload word of X passes a held-back PIN of X."""


@pyuvm.test()
class PinPassUnpinAtomic(PinPassTest):
    """An atomic add to a payload word of X passes a held-back UNPIN of X."""

    waiter = "UNPIN"


@pyuvm.test()
class PinPassWriteBack(PinPassTest):
    """A third engine holds X in M with a new payload and writes it back
    past a held-back PIN of X."""

    passer = "WB"


@pyuvm.test()
class PinPassHostWrite(PinPassTest):
    """A full-line host write of X with a new payload passes a held-back PIN
    of X."""

    passer = "HOST"
    host_port = True


# =============================================================================
# Writers that wait for a held-back flagged read
# =============================================================================
@pyuvm.test()
class PinWaitFlagShared(PinPassTest):
    """An atomic add to X waits for a held-back ReadShared of X with the pin
    flag, which reads X as it was before the atomic."""

    waiter = "RS"
    must_pass = False


@pyuvm.test()
class PinWaitFlagUnique(PinPassTest):
    """An atomic add to X waits for a held-back ReadUnique of X with the pin
    flag, which reads X as it was before the atomic."""

    waiter = "RU"
    must_pass = False


# =============================================================================
# A plain Probe that passes a held-back pin request
# =============================================================================
@pyuvm.test()
class PinPassProbe(PinPassTest):
    """A Probe without the pin flag of a key in X passes a held-back PIN of
    X."""

    passer = "PROBE"


@pyuvm.test()
class PinPassProbeQueued(PinPassTest):
    """A Probe without the pin flag of a key in X passes a held-back PIN of
    X and a ReadShared of X from a fourth engine that waits behind it."""

    passer = "PROBE"
    queued = True
