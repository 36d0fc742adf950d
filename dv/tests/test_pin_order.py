# -----------------------------------------------------------------------------
# test_pin_order.py : pin decisions of a bank in acceptance order
# -----------------------------------------------------------------------------

import pyuvm

from env.l1_bfm import HashOp, L1Op, PinOp
from model.coherent import S
from model.hash_table import OP_PROBE
from model.pin_table import PIN_PINNED, PIN_REFUSED, QUOTA, SET_LIMIT, TABLE_ENTRIES, TABLE_FULL
from tests.test_pin import PinHashTest
from tests.test_top import hold_reads, set_lines

HOLD_CYCLES = 250
ROOMY_QUOTA = 64


class PinOrderTest(PinHashTest):
    """An older request whose pin must wait for a fill or a snoop, and a
    younger pin request of the same bank that only fits when the older one
    is refused, or the reverse. The pin checker moves its model in
    acceptance order, so it gives the expected outcome of each; the test
    also checks that the case it set up is the one the model sees."""

    # -------------------------------------------------------------------------
    # Set-up helpers
    # -------------------------------------------------------------------------
    async def resident(self, line, port=None):
        """Brings a line into the cache with no L1 copy left."""
        port = self.reader_of(line) if port is None else port
        await self.send(port, "RS", line)
        await self.send(port, "EV", line)

    async def fill_quota(self, port, bank, count, set_index=12, first_tag=40):
        lines = set_lines(self.params, bank, set_index, count, first_tag)
        for line in lines:
            await self.pin(port, line)
        return lines

    async def modified_elsewhere(self, owner, line, delay):
        """The owner takes the line in M, rewriting word 1 with its own
        value, and answers snoops after a long delay."""
        await self.send(owner, "RU", line)
        bfm = self.bench.bfms[owner]
        word = (bfm.data(line) >> 64) & ((1 << 64) - 1)
        await self.store(owner, line, 1, word)
        bfm.config.snoop_delay = (delay, delay)

    # -------------------------------------------------------------------------
    # Running a pair
    # -------------------------------------------------------------------------
    async def in_flight(self, ops, held=(), hold=HOLD_CYCLES):
        """Waits until every op is accepted, keeps the reads of held lines
        back for hold cycles more, then waits for every response."""
        bench = self.bench
        await bench.wait_until(lambda: all(op.request is not None for op in ops), 200,
                               "requests accepted")
        await bench.cycles(hold)
        hold_reads(bench, list(held), False)
        for op in ops:
            await self.wait_op(op, 20_000)

    def expect_overlap(self, older, younger):
        first, second = older.request, younger.request
        self.expect((first.accept_cycle, self.port_of(older)) <
                    (second.accept_cycle, self.port_of(younger)),
                    f"{older} accepted at cycle {first.accept_cycle} is not older than "
                    f"{younger} accepted at cycle {second.accept_cycle}")
        self.expect(first.done_cycle > second.accept_cycle,
                    f"{older} was answered at cycle {first.done_cycle}, before {younger} was "
                    f"accepted at cycle {second.accept_cycle}, so the two never met")

    def port_of(self, op):
        return next(b.port for b in self.bench.bfms
                    if op.request in b.completed or op.request in b.outstanding.values())

    def expect_fetched(self, line, count=1):
        self.expect(self.reads_of(line) == count,
                    f"line {line:#x} read {self.reads_of(line)} times from memory, the case "
                    f"needs {count}")

    def expect_status(self, op, status, cause=None):
        expect = op.request.pin_expect
        self.expect(expect.status == status and expect.cause == cause,
                    f"{op}: model gives {expect}, the test meant status {status}, cause {cause}")


# =============================================================================
# Quota: an older PIN waiting for its fill
# =============================================================================
@pyuvm.test()
class PinOrderQuotaFetch(PinOrderTest):
    """The engine is one reference below its quota in the bank. PIN X, which
    must be fetched, then PIN Y, which is resident, from one port: X is
    PINNED and Y REFUSED. Then the reverse order in fresh lines, where the
    resident PIN is older: it is PINNED and the fetched one REFUSED."""

    async def pin_body(self):
        p = self.params
        port, bank = 1, 0
        await self.quota(port, 2)
        await self.fill_quota(port, bank, 1)
        x, y = p.line_at(bank, 3, 5), p.line_at(bank, 4, 5)
        await self.resident(y)
        hold_reads(self.bench, [x], True)
        older = await self.checker.send(port, "PIN", x, wait=False)
        younger = await self.checker.send(port, "PIN", y, wait=False)
        await self.in_flight([older, younger], held=[x])
        self.expect_status(older, PIN_PINNED)
        self.expect_status(younger, PIN_REFUSED, QUOTA)
        self.expect_overlap(older, younger)
        self.expect_fetched(x)

        # the engine is at its quota again after one UNPIN of X
        await self.unpin(port, x)
        x2, y2 = p.line_at(bank, 5, 5), p.line_at(bank, 6, 5)
        await self.resident(y2)
        hold_reads(self.bench, [x2], True)
        first = await self.checker.send(port, "PIN", y2, wait=False)
        second = await self.checker.send(port, "PIN", x2, wait=False)
        await self.in_flight([first, second], held=[x2])
        self.expect_status(first, PIN_PINNED)
        self.expect_status(second, PIN_REFUSED, QUOTA)


# =============================================================================
# Quota: older pin flags that wait for a fill or a recall
# =============================================================================
@pyuvm.test()
class PinOrderFlagFetch(PinOrderTest):
    """A ReadShared with the pin flag that must fetch its line, then a PIN of
    a resident line from the same port one below its quota: the ReadShared
    pins (granted S) and the PIN is refused. The same with a ReadUnique with
    the pin flag as the older request."""

    async def pin_body(self):
        p = self.params
        port, bank = 2 % p.ports, 1 % p.banks
        await self.quota(port, 2)
        await self.fill_quota(port, bank, 1)
        for round_index, kind in enumerate(("RS", "RU")):
            x = p.line_at(bank, 3 + 2 * round_index, 6)
            y = p.line_at(bank, 4 + 2 * round_index, 6)
            await self.resident(y)
            hold_reads(self.bench, [x], True)
            older = await self.read(port, kind, x, pin=1, wait=False)
            younger = await self.checker.send(port, "PIN", y, wait=False)
            await self.in_flight([older, younger], held=[x])
            self.expect_status(older, PIN_PINNED)
            self.expect_status(younger, PIN_REFUSED, QUOTA)
            self.expect_overlap(older, younger)
            self.expect_fetched(x)
            if kind == "RS":
                self.expect(older.request.state == S, f"{older} granted state "
                                                      f"{older.request.state}, expected S")
            await self.send(port, "EV", x)
            await self.unpin(port, x)


@pyuvm.test()
class PinOrderFlagRecall(PinOrderTest):
    """A ReadShared with the pin flag of a line that another engine holds in
    M and answers late, then a PIN of a resident line from the same port one
    below its quota: the ReadShared pins and the PIN is refused."""

    async def pin_body(self):
        p = self.params
        port, owner, bank = 1, 3 % p.ports, 0
        await self.quota(port, 2)
        await self.fill_quota(port, bank, 1)
        x, y = p.line_at(bank, 7, 7), p.line_at(bank, 8, 7)
        await self.resident(y)
        await self.modified_elsewhere(owner, x, HOLD_CYCLES)
        older = await self.read(port, "RS", x, pin=1, wait=False)
        younger = await self.checker.send(port, "PIN", y, wait=False)
        await self.in_flight([older, younger], hold=0)
        self.bench.bfms[owner].config.snoop_delay = (0, 0)
        self.expect_status(older, PIN_PINNED)
        self.expect_status(younger, PIN_REFUSED, QUOTA)
        self.expect_overlap(older, younger)
        self.expect_state(owner, x, S)
        await self.send(port, "EV", x)
        await self.send(owner, "EV", x)


# =============================================================================
# Quota: an older PIN waiting for its fill, a younger UNPIN
# =============================================================================
@pyuvm.test()
class PinOrderUnpinFetch(PinOrderTest):
    """The engine is at its quota in the bank. PIN X, which must be fetched,
    then UNPIN of a line it pinned before: the PIN is refused and the UNPIN
    answers OK. Then a line order case: port 0 pins a missing line and in the
    next cycle port 1, which holds a reference in the bank, unpins it, so
    the UNPIN finds it pinned and answers OK."""

    async def pin_body(self):
        p = self.params
        port, bank = 1, 0
        await self.quota(port, 2)
        pinned = await self.fill_quota(port, bank, 2)
        x = p.line_at(bank, 9, 8)
        hold_reads(self.bench, [x], True)
        older = await self.checker.send(port, "PIN", x, wait=False)
        younger = await self.checker.send(port, "UNPIN", pinned[0], wait=False)
        await self.in_flight([older, younger], held=[x])
        self.expect_status(older, PIN_REFUSED, QUOTA)
        self.expect(younger.request.pin_expect.error is None,
                    f"{younger}: model gives {younger.request.pin_expect}, the test meant OK")
        self.expect_overlap(older, younger)
        self.expect_fetched(x)

        # one line, two engines
        await self.quota(0, ROOMY_QUOTA)
        z = p.line_at(bank, 10, 8)
        hold_reads(self.bench, [z], True)
        ops = await self.at_offsets([(0, 0, PinOp("PIN", z)), (1, port, PinOp("UNPIN", z))],
                                    wait=False)
        await self.in_flight(ops, held=[z])
        self.expect_status(ops[0], PIN_PINNED)
        self.expect(ops[1].request.pin_expect.error is None,
                    f"{ops[1]}: model gives {ops[1].request.pin_expect}, the test meant OK")
        self.expect(not self.checker.model.pinned(z), "model: line still pinned")


@pyuvm.test()
class PinOrderUnpinLocked(PinOrderTest):
    """The engine is at its quota in the bank. Its UNPIN of a pinned line
    that another engine holds in M, accepted behind a ReadShared of that
    line which must wait for the owner's late snoop answer, then its PIN of
    a resident line: the UNPIN answers OK and frees the reference the PIN
    takes, so the PIN is PINNED."""

    async def pin_body(self):
        p = self.params
        port, owner, reader, bank = 1, 3 % p.ports, 2 % p.ports, 1 % p.banks
        await self.quota(port, 2)
        pinned = await self.fill_quota(port, bank, 2)
        y = p.line_at(bank, 11, 10)
        await self.resident(y)
        await self.modified_elsewhere(owner, pinned[0], HOLD_CYCLES)
        ops = await self.at_offsets([(0, reader, L1Op("RS", pinned[0])),
                                     (1, port, PinOp("UNPIN", pinned[0])),
                                     (2, port, PinOp("PIN", y))], wait=False)
        await self.in_flight(ops, hold=0)
        self.bench.bfms[owner].config.snoop_delay = (0, 0)
        self.expect(ops[1].request.pin_expect.error is None,
                    f"{ops[1]}: model gives {ops[1].request.pin_expect}, the test meant OK")
        self.expect_status(ops[2], PIN_PINNED)
        self.expect_overlap(ops[0], ops[2])
        await self.send(reader, "EV", pinned[0])
        await self.send(owner, "EV", pinned[0])


# =============================================================================
# Set limit
# =============================================================================
class SetLimitOrder(PinOrderTest):
    """Helpers for a set with room for one more pinned line."""

    async def nearly_full_set(self, bank, set_index):
        p = self.params
        await self.quotas(ROOMY_QUOTA)
        pinned = set_lines(p, bank, set_index, p.ways - 3, 1)
        for index, line in enumerate(pinned):
            await self.pin(index % p.ports, line)

    def candidates(self, bank, set_index, round_index):
        tag = self.params.ways + 4 * round_index
        return (self.params.line_at(bank, set_index, tag),
                self.params.line_at(bank, set_index, tag + 1))


@pyuvm.test()
class PinOrderSetLimit(SetLimitOrder):
    """All but three ways of a set are pinned. PIN X of the set, which must
    be fetched, then PIN Y of the set, which is resident, from one port: X
    is PINNED and Y is refused by the set limit. After X is unpinned, the
    same with a ReadShared with the pin flag as the older request, sent from
    one port and the PIN from another a cycle later."""

    async def pin_body(self):
        p = self.params
        bank, set_index = 1 % p.banks, 5
        await self.nearly_full_set(bank, set_index)
        x, y = self.candidates(bank, set_index, 0)
        await self.resident(y)
        hold_reads(self.bench, [x], True)
        older = await self.checker.send(1, "PIN", x, wait=False)
        younger = await self.checker.send(1, "PIN", y, wait=False)
        await self.in_flight([older, younger], held=[x])
        self.expect_status(older, PIN_PINNED)
        self.expect_status(younger, PIN_REFUSED, SET_LIMIT)
        self.expect_overlap(older, younger)
        self.expect_fetched(x)
        await self.unpin(1, x)

        x, y = self.candidates(bank, set_index, 1)
        await self.resident(y)
        hold_reads(self.bench, [x], True)
        reader, pinner = 2 % p.ports, 0
        ops = await self.at_offsets([(0, reader, L1Op("RS", x, pin=1)),
                                     (1, pinner, PinOp("PIN", y))], wait=False)
        await self.in_flight(ops, held=[x])
        self.expect_status(ops[0], PIN_PINNED)
        self.expect_status(ops[1], PIN_REFUSED, SET_LIMIT)
        self.expect_overlap(ops[0], ops[1])
        await self.send(reader, "EV", x)


@pyuvm.test()
class PinOrderOneCycle(SetLimitOrder):
    """Two ports pin into a set with room for one in the same cycle, so port
    index decides. A lower port's PIN that must be fetched wins over a higher
    port's PIN of a resident line; a lower port's resident PIN wins over a
    higher port's fetched one."""

    async def pin_body(self):
        p = self.params
        bank, set_index = 0, 13
        await self.nearly_full_set(bank, set_index)
        for round_index, fetched_first in enumerate((True, False)):
            x, y = self.candidates(bank, set_index, round_index)
            await self.resident(y)
            hold_reads(self.bench, [x], True)
            first, second = (x, y) if fetched_first else (y, x)
            ops = await self.at_offsets([(0, 0, PinOp("PIN", first)),
                                         (0, 1, PinOp("PIN", second))], wait=False)
            await self.in_flight(ops, held=[x])
            self.expect(ops[0].request.accept_cycle == ops[1].request.accept_cycle,
                        f"PINs accepted at cycles {ops[0].request.accept_cycle} and "
                        f"{ops[1].request.accept_cycle}, the case needs one cycle")
            self.expect_status(ops[0], PIN_PINNED)
            self.expect_status(ops[1], PIN_REFUSED, SET_LIMIT)
            await self.unpin(0, first)


# =============================================================================
# Pinning probes
# =============================================================================
@pyuvm.test()
class PinOrderProbeFetch(PinOrderTest):
    """A Probe with the pin flag whose chain is not cached, for a key in the
    chain's second bucket, then a PIN of a resident line of the bank from the
    same port one below its quota: the Probe pins the overflow bucket and the
    PIN is refused. Then a Probe with the pin flag of a head bucket that
    another engine holds in M and answers late, with the same younger PIN."""

    async def pin_body(self):
        p = self.params
        desc = await self.chains()
        port, owner = 1, 3 % p.ports
        chained = self.chained_keys()
        self.expect(chained, "table has no key in a chained bucket")
        key = chained[0]
        head, line = desc.head(key), self.key_line[key]
        bank = p.bank_of(head)
        await self.quota(port, 2)
        await self.fill_quota(port, bank, 1)
        y = p.line_at(bank, 14, 9)
        await self.resident(y)
        hold_reads(self.bench, [head, line], True)
        older = HashOp(OP_PROBE, table=self.table, key=key, pin=1)
        self.bench.bfms[port].enqueue(older)
        younger = await self.checker.send(port, "PIN", y, wait=False)
        await self.in_flight([older, younger], held=[head, line])
        self.expect_response(older, self.card.hash_effect(OP_PROBE, self.table, key).response)
        self.expect_status(older, PIN_PINNED)
        self.expect_status(younger, PIN_REFUSED, QUOTA)
        self.expect_overlap(older, younger)
        self.expect_fetched(head)
        self.expect_fetched(line)
        await self.unpin(port, line)

        # head held Modified by another engine
        heads = [k for k, at in self.key_line.items()
                 if at == desc.head(k) and p.bank_of(at) == bank and at != head]
        self.expect(heads, f"table has no other key in a head of bank {bank}")
        key = heads[0]
        target = self.key_line[key]
        y = p.line_at(bank, 15, 9)
        await self.resident(y)
        await self.modified_elsewhere(owner, target, HOLD_CYCLES)
        older = HashOp(OP_PROBE, table=self.table, key=key, pin=1)
        self.bench.bfms[port].enqueue(older)
        younger = await self.checker.send(port, "PIN", y, wait=False)
        await self.in_flight([older, younger], hold=0)
        self.bench.bfms[owner].config.snoop_delay = (0, 0)
        self.expect_response(older, self.card.hash_effect(OP_PROBE, self.table, key).response)
        self.expect_status(older, PIN_PINNED)
        self.expect_status(younger, PIN_REFUSED, QUOTA)
        self.expect_overlap(older, younger)
        self.expect_state(owner, target, S)
        await self.send(owner, "EV", target)



# =============================================================================
# Pin table full
# =============================================================================
@pyuvm.test()
class PinOrderTableFull(PinOrderTest):
    """The bank's pin table has one free entry. PIN X, which must be
    fetched, then PIN Y, which is resident, from two ports a cycle apart: X
    takes the last entry and Y is refused. Needs a build with more than 256
    pinnable ways per bank."""

    max_cycles = 400_000

    async def pin_body(self):
        p = self.params
        per_set = p.ways - 3
        self.expect(p.sets * per_set >= TABLE_ENTRIES + 2,
                    f"build has only {p.sets * per_set} pinnable ways per bank")
        await self.quotas(TABLE_ENTRIES)
        lines = [p.line_at(0, s, t) for t in range(1, per_set + 1) for s in range(p.sets)]
        ops = [await self.checker.send(i % p.ports, "PIN", line, wait=False)
               for i, line in enumerate(lines[:TABLE_ENTRIES - 1])]
        for op in ops:
            await self.checker.wait(op, 50_000)
            self.expect_cause(op, None)
        x, y = lines[TABLE_ENTRIES], lines[TABLE_ENTRIES + 1]
        await self.resident(y)
        hold_reads(self.bench, [x], True)
        pair = await self.at_offsets([(0, 0, PinOp("PIN", x)), (1, 1, PinOp("PIN", y))],
                                     wait=False)
        await self.in_flight(pair, held=[x])
        self.expect_status(pair[0], PIN_PINNED)
        self.expect_status(pair[1], PIN_REFUSED, TABLE_FULL)
        self.expect_overlap(pair[0], pair[1])
        self.expect_fetched(x)


@pyuvm.test()
class PinOrderProbeMiss(PinOrderTest):
    """A Probe with the pin flag of an absent key whose chain is not cached
    pins nothing, so a younger PIN from the same port one below its quota is
    PINNED, and the next one is refused."""

    async def pin_body(self):
        p = self.params
        desc = await self.chains()
        port = 2 % p.ports
        head = next(h for h, keys in self.absent.items() if keys)
        chain = self.card.chain_lines(self.table, head)
        bank = p.bank_of(head)
        await self.quota(port, 2)
        await self.fill_quota(port, bank, 1)
        y, z = p.line_at(bank, 14, 11), p.line_at(bank, 15, 11)
        await self.resident(y)
        await self.resident(z)
        hold_reads(self.bench, chain, True)
        older = HashOp(OP_PROBE, table=self.table, key=self.absent[head][0], pin=1)
        self.bench.bfms[port].enqueue(older)
        younger = await self.checker.send(port, "PIN", y, wait=False)
        await self.in_flight([older, younger], held=chain)
        self.expect_response(older, self.card.hash_effect(OP_PROBE, self.table,
                                                          older.key).response)
        self.expect(older.request.pin_expect is None, f"{older}: the model pins a line")
        self.expect_status(younger, PIN_PINNED)
        self.expect_overlap(older, younger)
        await self.pin(port, z, cause=QUOTA)
        self.expect(desc.head(older.key) == head, "absent key maps to another head")


@pyuvm.test()
class PinOrderVictimWait(SetLimitOrder):
    """A set holds NUM_WAYS - 3 pinned lines and three resident unpinned
    lines, so it is full. PIN X of the set, which must be fetched and evict
    one of the three, then a PIN of each of the three from other ports, one
    a cycle. X is PINNED and the three are refused by the set limit, and
    every request completes although the younger PINs wait for X's turn and
    one of their lines is X's victim."""

    async def pin_body(self):
        p = self.params
        bank, set_index = 0, 7
        await self.nearly_full_set(bank, set_index)
        resident = [p.line_at(bank, set_index, p.ways + t) for t in range(3)]
        x = p.line_at(bank, set_index, p.ways + 3)
        for line in resident:
            await self.resident(line)
        hold_reads(self.bench, [x], True)
        plan = [(0, 0, PinOp("PIN", x))]
        plan += [(1 + index, (1 + index) % p.ports, PinOp("PIN", line))
                 for index, line in enumerate(resident)]
        ops = await self.at_offsets(plan, wait=False)
        await self.in_flight(ops, held=[x])
        self.expect_status(ops[0], PIN_PINNED)
        for op in ops[1:]:
            self.expect_status(op, PIN_REFUSED, SET_LIMIT)
        self.expect_overlap(ops[0], ops[-1])
        self.expect_fetched(x)
