# -----------------------------------------------------------------------------
# test_pin_walk.py : pin requests meeting hash walks on one chain
# -----------------------------------------------------------------------------

import itertools
import os
import random
from pathlib import Path

import pyuvm

from env.l1_bfm import HashOp, L1Op, PinOp
from model.coherent import I, M, initial_value
from model.hash_table import (ATOMIC_ADD, OP_ATOMIC, OP_DELETE, OP_INSERT, OP_PROBE,
                              OP_UPSERT_ADD, Bucket, CardLines, DictLines, HashTableModel)
from model.linearize import History, Linearizer
from model.pin_table import PIN_PINNED
from tests.test_pin import PinHashTest
from tests.test_pin_order import HOLD_CYCLES, ROOMY_QUOTA, PinOrderTest
from tests.test_top import env_int, hold_reads

DELTA = 0x1_0000_0003
CASES = Path(__file__).resolve().parent / "cases"
READS = ("RS", "RU")


class SerialTable:
    """The hash tables as a serial model over a copy of card memory taken
    before the first access. Hash operations are applied in the order the
    test gives, which is acceptance order."""

    def __init__(self, memory, card, num_banks):
        self.snapshot = dict(memory.lines)
        self.lines = DictLines(self.initial_value)
        self.model = HashTableModel(self.lines, num_banks)
        for table, desc in enumerate(card.descriptors):
            if desc.enable:
                self.model.set_descriptor(table, desc)
        self.model.bump = dict(card.bump)

    def copy(self):
        twin = SerialTable.__new__(SerialTable)
        twin.snapshot = self.snapshot
        twin.lines = DictLines(self.initial_value)
        twin.lines.values = dict(self.lines.values)
        twin.lines.poison = dict(self.lines.poison)
        twin.model = HashTableModel(twin.lines, self.model.num_banks)
        twin.model.descriptors = [desc.copy() for desc in self.model.descriptors]
        twin.model.bump = dict(self.model.bump)
        return twin

    def initial_value(self, line):
        return self.snapshot.get(line, initial_value(line))

    def initial(self, line):
        return self.initial_value(line), 0

    def apply(self, op):
        if op.kind == "ATOMIC":
            return self.model.atomic(op.addr, op.atomic_op, op.value, op.compare)
        return self.model.hash_op(op.opcode, op.table, op.key, op.value)

    def write_line(self, line, value):
        self.lines.write(line, value, 0)

    def value(self, line):
        return self.lines.read(line)[0]

    def key_line(self, table, key):
        """Line of the bucket that holds key, or None."""
        desc = self.model.descriptors[table]
        key &= desc.key_mask()
        for line in self.model.chain_lines(table, desc.head(key)):
            bucket = self.model.read_bucket(table, line)
            if bucket is not None and bucket.find(key) is not None:
                return line
        return None


class BucketReads:
    """Takes the coherent reads of bucket lines away from the line model,
    which does not follow hash updates, and keeps them for the test."""

    def __init__(self, bfms, lines):
        self.lines = set(lines)
        self.reads = []
        for bfm in bfms:
            bfm.tracked = self

    def read(self, bfm, request, value, poison):
        self.reads.append((bfm.port, request, value, poison))

    def store(self, bfm, line, word, value, cycle, grant_accept):
        pass

    def value_of(self, request):
        return next(value for _, seen, value, _ in self.reads if seen is request)


# =============================================================================
# Directed: a Probe held on a bucket behind a pin request, then an update
# =============================================================================
class PinWaiterTest(PinOrderTest):
    """Port A pins a line that must be fetched, so the pin requests of the
    bank wait for their turn, and then sends a pin request to the second
    bucket of a two-bucket chain. Port B sends a Probe of a key of that
    chain, which reaches the second bucket while the pin request waits, and
    right after it an update of the same key. In acceptance order the Probe comes first, so it
    must see the bucket as it was before the update."""

    pinner = 1
    prober = 2
    third = 3
    update = OP_UPSERT_ADD
    waiter = "PIN"
    modified = False
    write_back = False
    parked_update = False
    atomic = False

    async def set_up_chain(self):
        """Chains, roomy quotas and the serial reference; returns the chain's
        description, keys, head, second bucket, bank and bucket readers."""
        p = self.params
        desc = await self.chains()
        await self.quotas(ROOMY_QUOTA)
        self.serial = SerialTable(self.bench.memory, self.card, p.banks)
        key, probe_key, head, line = self.pick_chain(desc)
        reads = BucketReads(self.bench.bfms, [head, line])
        return desc, key, probe_key, head, line, p.bank_of(head), reads

    async def pin_body(self):
        p = self.params
        desc, key, probe_key, head, line, bank, reads = await self.set_up_chain()
        pinner, prober, third = (port % p.ports for port in (self.pinner, self.prober,
                                                             self.third))

        # head resident, second bucket resident or held M elsewhere
        await self.resident(head)
        if self.modified or self.write_back:
            await self.owner_stores(third, line, key)
        else:
            await self.resident(line)
        if self.modified:
            self.bench.bfms[third].config.snoop_delay = (HOLD_CYCLES, HOLD_CYCLES)

        fetched = p.line_at(bank, (p.set_of(head) + 3) % p.sets, 2 * p.ways + 1)
        if p.set_of(fetched) == p.set_of(line):
            fetched = p.line_at(bank, (p.set_of(head) + 5) % p.sets, 2 * p.ways + 1)
        hold_reads(self.bench, [fetched], True)

        pin_fetched = PinOp("PIN", fetched)
        waiter = PinOp("PIN", line) if self.waiter == "PIN" else L1Op("RS", line, pin=1)
        probe = HashOp(OP_PROBE, table=self.table, key=probe_key)
        value = DELTA if self.update == OP_UPSERT_ADD else self.rng.getrandbits(64)
        update = HashOp(self.update, table=self.table, key=probe_key, value=value)
        plan = [(0, pinner, pin_fetched), (1, pinner, waiter)]
        if self.write_back:
            plan.append((2, third, L1Op("WB", line)))
        if self.parked_update:
            earlier = HashOp(OP_UPSERT_ADD, table=self.table, key=probe_key, value=DELTA << 8)
            plan.append((2, third, earlier))
        if self.atomic:
            # payload word of the key's slot, after the 16-byte header
            slot = self.card.read_bucket(self.table, line).find(key)
            earlier = HashOp(OP_ATOMIC, addr=(line << 6) + 8 * (3 + 2 * slot),
                             atomic_op=ATOMIC_ADD, value=DELTA << 16)
            plan.append((2, third, earlier))
        plan += [(3, prober, probe), (4, prober, update)]
        ops = await self.at_offsets(plan, wait=False)
        await self.in_flight(ops, held=[fetched])
        self.bench.bfms[third].config.snoop_delay = (0, 0)

        # the case as set up
        self.expect_status(pin_fetched, PIN_PINNED)
        self.expect_status(waiter, PIN_PINNED)
        self.expect_overlap(pin_fetched, waiter)
        self.expect_overlap(waiter, probe)
        self.expect_overlap(probe, update)
        self.expect_fetched(fetched)
        if self.update == OP_INSERT:
            twin = self.serial.copy()
            twin.apply(update)
            self.expect(twin.key_line(self.table, probe_key) == line,
                        f"the serial model does not hold key {probe_key:#x} in line "
                        f"{line:#x} after {update}")

        # responses and the final chain against the serial model
        if self.write_back:
            self.expect_state(third, line, I)
        final = {}
        for target in (head, line):
            final[target] = await self.read_line(target)
        before = [earlier] if self.parked_update or self.atomic else []
        hash_ops = sorted([op for op in before + [probe, update] if op.kind == "HASH"],
                          key=lambda o: (o.request.accept_cycle, self.port_of(o)))
        orders = [hash_ops]
        if self.atomic:
            # acceptance order first, then the atomic anywhere among the hash operations
            orders = [hash_ops[:index] + [earlier] + hash_ops[index:]
                      for index in range(len(hash_ops) + 1)]
        outcomes = [self.order_fits(order, final, line) for order in orders]
        fitting = [images for miss, images in outcomes if miss is None]
        self.expect(fitting, "; ".join(miss for miss, _ in outcomes if miss is not None))
        images = fitting[0]

        # the flagged read and the update may take effect in either order
        if self.waiter == "RS":
            seen = reads.value_of(waiter.request)
            self.expect(seen in images,
                        f"{waiter} read {Bucket.parse(seen, False)}, the serial model has "
                        f"{Bucket.parse(images[0], False)} before the update and "
                        f"{Bucket.parse(images[-1], False)} after it")

        for port in (pinner, third):
            if self.state(port, line) != I:
                await self.send(port, "EV", line)
        await self.unpin(pinner, line)
        await self.unpin(pinner, fetched)

    def order_fits(self, order, final, line):
        """The first difference between the responses and final lines seen
        and those of applying order to a copy of the serial model, or None,
        with the images of the bucket on the way."""
        serial = self.serial.copy()
        images = [serial.value(line)]
        for op in order:
            expected = serial.apply(op)
            images.append(serial.value(line))
            if op.request.response != expected:
                return (f"{op} accepted at cycle {op.request.accept_cycle}: answered "
                        f"{op.request.response}, expected {expected} in the order "
                        f"{order}"), images
        for target, (seen, poison) in final.items():
            expected = serial.value(target)
            if seen != expected or poison:
                return (f"line {target:#x} reads {Bucket.parse(seen, False)}, the serial "
                        f"model has {Bucket.parse(expected, False)} after {order}"), images
        return None, images

    def pick_chain(self, desc):
        """A key stored in a second bucket that has a free slot, and the key
        the Probe and the update use: that key, or an absent key of the same
        chain for an Insert."""
        for key in self.chained_keys():
            head, line = desc.head(key), self.key_line[key]
            bucket = self.card.read_bucket(self.table, line)
            if bucket.free_slot() is None or not self.absent.get(head):
                continue
            probe_key = self.absent[head][0] if self.update == OP_INSERT else key
            return key, probe_key, head, line
        self.expect(False, "table has no second bucket with a free slot")
        return None

    async def owner_stores(self, owner, line, key):
        """The owner takes the bucket in M and writes a new payload for key,
        so the Probe and the update must see the owner's data."""
        await self.send(owner, "RU", line)
        bucket = Bucket.parse(self.bench.bfms[owner].data(line), False)
        slot = bucket.find(key)
        self.expect(slot is not None, f"key {key:#x} not found in line {line:#x}")
        payload = self.rng.getrandbits(64)
        await self.store(owner, line, 3 + 2 * slot, payload)
        self.expect_state(owner, line, M)
        self.serial.write_line(line, self.bench.bfms[owner].data(line))


@pyuvm.test()
class PinWaiterProbeUpdate(PinWaiterTest):
    """The update is an UpsertAdd of the Probe's key."""


@pyuvm.test()
class PinWaiterProbeDelete(PinWaiterTest):
    """The update is a Delete of the Probe's key."""

    update = OP_DELETE


@pyuvm.test()
class PinWaiterProbeInsert(PinWaiterTest):
    """The Probe is of a key the chain does not hold and the update an
    Insert of it into the second bucket's free slot, so the Probe must
    answer MISS."""

    update = OP_INSERT


@pyuvm.test()
class PinWaiterModified(PinWaiterTest):
    """The second bucket is held Modified by a third engine, with a new
    payload for the key, and that engine answers snoops late."""

    modified = True


@pyuvm.test()
class PinWaiterParkedUpdate(PinWaiterTest):
    """A third engine upserts the same key between the pin request and the
    Probe, so its walk waits at the second bucket ahead of the Probe. The
    Probe must see the third engine's sum and not the later update."""

    parked_update = True


@pyuvm.test()
class PinWaiterAtomic(PinWaiterTest):
    """A third engine adds to the key's payload word with an atomic between
    the pin request and the Probe. The Probe must see the atomic's sum and
    not the later update."""

    atomic = True


@pyuvm.test()
class PinWaiterFlagRead(PinWaiterTest):
    """The pin request to the second bucket is a ReadShared with the pin
    flag, so the update must also take back the pinner's S copy."""

    waiter = "RS"


@pyuvm.test()
class PinWaiterWriteBack(PinWaiterTest):
    """A third engine holds the second bucket in M with a new payload for the
    key and writes it back between the pin request and the Probe. The write
    back and the update may take effect in either order, and in both the
    Probe sees the written-back payload and the update adds to it."""

    write_back = True


# =============================================================================
# Random: pins, flagged Probes and updates of a few chains
# =============================================================================
class AcceptanceOrder:
    """Applies every hash operation to the serial model when it is
    accepted, so a Probe with the pin flag is given the line of the bucket
    that holds its key in acceptance order."""

    def __init__(self, serial):
        self.serial = serial

    def request_accepted(self, bfm, request, cycle):
        op = request.op
        if op.kind == "HASH":
            request.serial_line = self.serial.key_line(op.table, op.key)
            self.serial.apply(op)

    def request_done(self, bfm, request, cycle):
        pass

    def snoop_received(self, bfm, kind, line, cycle):
        pass


class ChainTraffic:
    """Hash operations, pins and unpins of a few chains from one port. Half
    of the PINs go to lines beside the chains that are seldom cached, so
    their fills hold back the pin requests of the chain's bank."""

    WEIGHTS = [("probe", 30), ("flag", 15), (OP_INSERT, 10), (OP_UPSERT_ADD, 12),
               (OP_DELETE, 10), ("PIN", 13), ("UNPIN", 10)]

    def __init__(self, rng, table, keys, lines, far, model, ops, on_done, rate=0.25):
        self.rng = rng
        self.table = table
        self.keys = keys
        self.lines = lines
        self.far = far
        self.model = model
        self.remaining = ops
        self.on_done = on_done
        self.rate = rate

    def done(self):
        return self.remaining <= 0

    def pick(self):
        total = sum(w for _, w in self.WEIGHTS)
        choice = self.rng.randrange(total)
        for kind, weight in self.WEIGHTS:
            if choice < weight:
                return kind
            choice -= weight
        return self.WEIGHTS[-1][0]

    def make(self, bfm):
        rng, kind = self.rng, self.pick()
        done = (lambda op, port=bfm.port: self.on_done(port, op))
        key = rng.choice(self.keys)
        if kind in ("probe", "flag"):
            return HashOp(OP_PROBE, table=self.table, key=key, pin=int(kind == "flag"),
                          on_done=done)
        if kind == "PIN":
            return PinOp("PIN", rng.choice(self.far if rng.random() < 0.5 else self.lines))
        if kind == "UNPIN":
            held = [line for line in self.model.pinned_lines()
                    if self.model.engine_count(self.model.bank_of(line), bfm.port)]
            return PinOp("UNPIN", rng.choice(held if held and rng.random() < 0.85
                                             else self.lines))
        value = DELTA if rng.random() < 0.5 else rng.getrandbits(64)
        return HashOp(kind, table=self.table, key=key, value=value, on_done=done)

    def step(self, bfm, cycle):
        if self.remaining > 0 and not bfm.queue and self.rng.random() < self.rate:
            self.remaining -= 1
            bfm.enqueue(self.make(bfm))


@pyuvm.test()
class PinWalkRandom(PinHashTest):
    """Random traffic on a few two-bucket chains: Probes with and without
    the pin flag, inserts, upserts and deletes of the chains' keys, and PINs
    and UNPINs of their bucket lines and of lines beside them, from every
    port. The chains are at their limit of two buckets, so no overflow line
    is taken. The pin checker judges every pin outcome against the model in
    acceptance order, and every hash response and the final chains must fit
    one of the orders that section 7.2 of the specification allows."""

    table = 6
    acceptance_order = True
    max_cycles = 600_000

    async def pin_body(self):
        bench = self.bench
        rng, keys, chain_lines, far, serial = await self.chains_at_limit()
        ops_per_port = env_int("IVTB_OPS", 60)
        history = History()

        def done(port, op):
            request = op.request
            history.add_hash(port, request.accept_cycle, request.done_cycle, op.table,
                             op.opcode, op.key, op.value, request.response)

        traffic = []
        for bfm in bench.bfms:
            generator = ChainTraffic(random.Random(rng.getrandbits(32)), self.table, keys,
                                     chain_lines, far, self.checker.model, ops_per_port,
                                     done)
            bfm.traffic = generator
            traffic.append(generator)
        await bench.wait_until(lambda: all(t.done() for t in traffic), None)
        for bfm in bench.bfms:
            bfm.traffic = None
        await self.judge_chains(history, chain_lines, serial)

    async def judge_chains(self, history, chain_lines, serial):
        p, bench = self.params, self.bench
        await bench.drain(self.drain_limit)
        final_read = await self.read_back(chain_lines)

        desc = self.card.descriptors[self.table]
        checker = Linearizer([self.card.descriptors[t] for t in range(16)], p.banks,
                             serial.initial)
        failures = checker.check(history, final_read)
        hash_ops = len(history.ops)
        pins = self.checker.model.pins
        self.logger.info(f"{hash_ops} hash operations, {pins} pins, "
                         f"{self.checker.model.unpins} unpins, refusals "
                         f"{self.checker.model.refusals}; linearizability: "
                         f"{len(checker.partitions(history))} partitions, "
                         f"{checker.explored} states searched")
        for failure in failures:
            self.logger.error(f"not linearizable, {failure}")
        for failure in failures[:2]:
            self.dump_bank(failure, desc)
        report = self.logger.error if self.acceptance_order else self.logger.warning
        for mismatch in checker.order_mismatches:
            report(f"linearizable only outside the orders of section 7.2, {mismatch}")
        self.expect(hash_ops > 0 and pins > 0, "traffic carried no hash operation or no pin")
        self.expect(not failures, f"{len(failures)} chains not linearizable; first: "
                                  f"{failures[0] if failures else ''}")
        self.expect(not self.acceptance_order or not checker.order_mismatches,
                    f"{len(checker.order_mismatches)} chains that no order of section 7.2 "
                    f"fits; first: "
                    f"{checker.order_mismatches[0] if checker.order_mismatches else ''}")

    async def chains_at_limit(self):
        """Two-bucket chains of every head in card memory, the lines beside
        them, the serial model and quotas; the same for a given seed."""
        p, bench = self.params, self.bench
        rng = random.Random(self.seed * 7717 + 5)
        desc = self.layout(6, False, 2, 2, 16 * p.banks)
        await self.program(self.table, desc)
        card = HashTableModel(CardLines(bench.memory), p.banks)
        card.set_descriptor(self.table, desc)
        self.card = card
        by_head = {}
        for key in self.key_pool(desc, 24 * desc.buckets):
            by_head.setdefault(desc.head(key), []).append(key)
        keys, chain_lines = [], []
        for index in range(desc.buckets):
            head = desc.head_of_index(index)
            own = by_head.get(head, [])
            self.expect(len(own) >= 8, f"head {head:#x} has only {len(own)} keys in the pool")
            stored = [(k, rng.getrandbits(64)) for k in own[:5]]
            chain_lines += card.build_chain(self.table, head, [stored[:3], stored[3:5]],
                                            version=rng.getrandbits(32))
            keys += own[:8]
        far = [p.line_at(p.bank_of(head), (p.set_of(head) + 1 + index) % p.sets,
                         3 * p.ways + index)
               for head in chain_lines[0::2] for index in range(6)]
        serial = SerialTable(bench.memory, card, p.banks)
        BucketReads(bench.bfms, chain_lines)
        self.checker.probe_line = lambda op: op.request.serial_line
        # ahead of the pin checker, which asks for the line when it sees the Probe
        bench.observers.insert(0, AcceptanceOrder(serial))
        quotas = [ROOMY_QUOTA, ROOMY_QUOTA, 2, 4]
        for port in range(p.ports):
            await self.quota(port, quotas[port % len(quotas)])
        return rng, keys, chain_lines, far, serial

    def dump_bank(self, failure, desc):
        """Every request of the failing chain's bank, from every port, accepted
        while one of the chain's operations was in flight or up to 300 cycles
        before, so the case can be replayed."""
        p = self.params
        head = failure.partition.head
        bank = p.bank_of(head)
        start = min(op.accept for op in failure.ops) - 300
        end = max(op.done for op in failure.ops)
        self.logger.info(f"chain at head {head:#x}: {len(failure.ops)} operations; requests "
                         f"of bank {bank} accepted in cycles {start} to {end}:")
        rows = []
        for bfm in self.bench.bfms:
            for request in bfm.completed:
                op = request.op
                if op.kind == "HASH":
                    line = desc.head(op.key & desc.key_mask()) if op.table == self.table \
                        else None
                else:
                    line = request.line
                if line is None or p.bank_of(line) != bank or \
                        not start <= request.accept_cycle <= end:
                    continue
                what = (f"{op.kind} opcode {op.opcode} key {op.key:#x} value {op.value:#x} "
                        f"pin {op.pin}" if op.kind == "HASH" else f"{op.kind} line {line:#x}")
                rows.append((request.accept_cycle, bfm.port, what, request.done_cycle,
                             request.response, request.pin_status))
        for accept, port, what, done, response, status in sorted(rows):
            self.logger.info(f"  accept {accept} done {done} port {port} {what} -> "
                             f"{response} pin status {status}")


@pyuvm.test()
class PinWalkLinear(PinWalkRandom):
    """PinWalkRandom judged as the requirements ask: linearizable in an order
    that keeps each port's issue order and every request interval, whether
    or not section 7.2 allows that order."""

    acceptance_order = False


# =============================================================================
# Directed: a Probe held behind a write that waits for a pin request
# =============================================================================
def interval_orders(ops, port_of):
    """Every order of ops that keeps each port's issue order and puts an op
    answered before another was accepted ahead of it."""
    ops = sorted(ops, key=lambda o: (o.request.accept_cycle, port_of(o)))
    for order in itertools.permutations(ops):
        fits = True
        for later_index, later in enumerate(order):
            for earlier in order[later_index + 1:]:
                same_port = port_of(earlier) == port_of(later)
                if (same_port and ops.index(earlier) < ops.index(later)) or \
                        earlier.request.done_cycle < later.request.accept_cycle:
                    fits = False
                    break
            if not fits:
                break
        if fits:
            yield list(order)


class PinBlockedProbeTest(PinWaiterTest):
    """Port A pins a line that must be fetched, so the pin requests of the
    bank wait for their turn, and then sends a pin request to the second
    bucket of a two-bucket chain. A write to that bucket waits behind the
    pin request, directly or behind a request queued on it, and a Probe from
    port B of a key in the bucket waits behind the write. Port B then
    upserts the same key. Port B issued the Probe first, so in every order
    the requirements allow the Probe sees the write and not the upsert."""

    pinner = 1
    prober = 2
    third = 3
    fourth = 0
    waiter = "RS"
    blocker = "ATOMIC"
    queued = False

    async def pin_body(self):
        p = self.params
        desc, key, probe_key, head, line, bank, reads = await self.set_up_chain()
        pinner, prober, third, fourth = (port % p.ports for port in
                                         (self.pinner, self.prober, self.third, self.fourth))

        # head resident, bucket resident or held M by the writer
        await self.resident(head)
        if self.blocker == "WB":
            await self.owner_stores(third, line, key)
        else:
            await self.resident(line)

        fetched = p.line_at(bank, (p.set_of(head) + 3) % p.sets, 2 * p.ways + 1)
        if p.set_of(fetched) == p.set_of(line):
            fetched = p.line_at(bank, (p.set_of(head) + 5) % p.sets, 2 * p.ways + 1)
        hold_reads(self.bench, [fetched], True)

        # requests, one cycle apart
        pin_fetched = PinOp("PIN", fetched)
        waiter = PinOp("PIN", line) if self.waiter == "PIN" else \
            L1Op(self.waiter, line, pin=1)
        plan = [(0, pinner, pin_fetched), (1, pinner, waiter)]
        queued = None
        if self.queued:
            queued = L1Op("RS", line)
            plan.append((2, fourth, queued))
        if self.blocker == "WB":
            blocker = L1Op("WB", line)
        else:
            slot = self.card.read_bucket(self.table, line).find(key)
            blocker = HashOp(OP_ATOMIC, addr=(line << 6) + 8 * (3 + 2 * slot),
                             atomic_op=ATOMIC_ADD, value=DELTA << 16)
        probe = HashOp(OP_PROBE, table=self.table, key=probe_key)
        update = HashOp(OP_UPSERT_ADD, table=self.table, key=probe_key, value=DELTA)
        plan += [(3, third, blocker), (5, prober, probe), (6, prober, update)]
        ops = await self.at_offsets(plan, wait=False)
        await self.in_flight(ops, held=[fetched])

        # the case as set up
        for op in ops:
            request = op.request
            self.logger.info(f"{op} from port {self.port_of(op)}: accepted at cycle "
                             f"{request.accept_cycle}, answered at cycle {request.done_cycle}")
        self.expect_status(pin_fetched, PIN_PINNED)
        self.expect_status(waiter, PIN_PINNED)
        self.expect_overlap(pin_fetched, waiter)
        self.expect_overlap(waiter, queued or blocker)
        if queued:
            self.expect_overlap(queued, blocker)
        self.expect_overlap(blocker, probe)
        self.expect_overlap(probe, update)
        self.expect_fetched(fetched)
        if probe.request.done_cycle > update.request.done_cycle:
            self.logger.info(f"the Probe was answered at cycle {probe.request.done_cycle}, "
                             f"after the upsert accepted at cycle "
                             f"{update.request.accept_cycle} was answered at cycle "
                             f"{update.request.done_cycle}")

        # every allowed order against the serial model
        if self.blocker == "WB":
            self.expect_state(third, line, I)
        final = {}
        for target in (head, line):
            final[target] = await self.read_line(target)
        judged = [blocker, probe, update] if self.blocker != "WB" else [probe, update]
        watched = [op for op in (waiter, queued) if op is not None and op.kind in READS]
        self.judge_orders(judged + watched, final, line, reads)

        for port in (pinner, third, fourth):
            if self.state(port, line) != I:
                await self.send(port, "EV", line)
        await self.unpin(pinner, line)
        await self.unpin(pinner, fetched)

    def judge_orders(self, ops, final, line, reads):
        misses = []
        orders = list(interval_orders(ops, self.port_of))
        for order in orders:
            miss = self.order_fits_reads(order, final, line, reads)
            if miss is None:
                self.logger.info(f"fits the order {order}")
                return
            misses.append(miss)
        distinct = list(dict.fromkeys(miss.split(" in the order ")[0] for miss in misses))
        for miss in misses:
            self.logger.error(miss)
        self.expect(False, f"none of the {len(orders)} orders that keep port order and the "
                           f"request intervals fits; " + "; ".join(distinct))

    def order_fits_reads(self, order, final, line, reads):
        serial = self.serial.copy()
        for op in order:
            if op.kind in READS:
                seen, expected = reads.value_of(op.request), serial.value(line)
                if seen != expected:
                    return (f"{op} read {Bucket.parse(seen, False)}, expected "
                            f"{Bucket.parse(expected, False)} in the order {order}")
                continue
            expected = serial.apply(op)
            if op.request.response != expected:
                return (f"{op} answered {op.request.response}, expected {expected} in the "
                        f"order {order}")
        for target, (seen, poison) in final.items():
            expected = serial.value(target)
            if seen != expected or poison:
                return (f"line {target:#x} reads {Bucket.parse(seen, False)}, expected "
                        f"{Bucket.parse(expected, False)} after {order}")
        return None


@pyuvm.test()
class PinBlockedAtomic(PinBlockedProbeTest):
    """The write is an atomic add to the key's payload word, behind a
    ReadShared with the pin flag."""


@pyuvm.test()
class PinBlockedFlagUnique(PinBlockedProbeTest):
    """The write is an atomic add to the key's payload word, behind a
    ReadUnique with the pin flag."""

    waiter = "RU"


@pyuvm.test()
class PinBlockedWriteBack(PinBlockedProbeTest):
    """A third engine holds the bucket in M with a new payload for the key
    and writes it back behind a ReadShared with the pin flag."""

    blocker = "WB"


@pyuvm.test()
class PinBlockedQueued(PinBlockedProbeTest):
    """The pin request is a PIN, a fourth engine's ReadShared of the bucket
    waits behind it, and the atomic add waits behind the ReadShared."""

    waiter = "PIN"
    queued = True


# =============================================================================
# Replay: one bank of PinWalkRandom, mid build, seed 166
# =============================================================================
REPLAY_OPCODES = {"PROBE": OP_PROBE, "INSERT": OP_INSERT, "UPSERT": OP_UPSERT_ADD,
                  "DELETE": OP_DELETE}


def read_case(name):
    rows = []
    for raw in (CASES / name).read_text().splitlines():
        if not raw.strip() or raw.startswith("#"):
            continue
        accept, port, kind, target, value, pin = raw.split()
        rows.append((int(accept), int(port), kind, int(target, 16), int(value, 16), int(pin)))
    return rows


class PinWalkReplay(PinWalkRandom):
    """The chains of PinWalkRandom with the same seed, and the requests that
    one bank saw in that run, from the same ports. Those accepted before the
    window are sent one at a time, to bring the chain and the pin counts to
    where they were, and those in the window are sent at their original
    distance from each other, less the dropped ones (acceptance cycle, port).
    Judged as PinWalkLinear judges. IVTB_REPLAY_START, IVTB_REPLAY_END and
    IVTB_REPLAY_DROP override the window and add drops, to reduce a case."""

    acceptance_order = False
    case = None
    window = (0, 0)
    dropped = ()

    async def pin_body(self):
        rng, keys, chain_lines, far, serial = await self.chains_at_limit()
        dropped = set(self.dropped)
        dropped |= {tuple(int(x) for x in item.split(":"))
                    for item in os.environ.get("IVTB_REPLAY_DROP", "").split(",") if item}
        rows = [row for row in read_case(self.case) if (row[0], row[1]) not in dropped]
        lines = set(chain_lines) | set(far)
        unknown = [row for row in rows if (row[2] in REPLAY_OPCODES and row[3] not in keys)
                   or (row[2] in ("PIN", "UNPIN") and row[3] not in lines)]
        self.expect(not unknown, f"{len(unknown)} requests of the case use keys or lines "
                                 f"that this seed's chains lack; first {unknown[:1]}")
        history = History()

        def done(port, op):
            request = op.request
            history.add_hash(port, request.accept_cycle, request.done_cycle, op.table,
                             op.opcode, op.key, op.value, request.response)

        def make(port, kind, target, value, pin):
            if kind in ("PIN", "UNPIN"):
                return PinOp(kind, target)
            return HashOp(REPLAY_OPCODES[kind], table=self.table, key=target, value=value,
                          pin=pin, on_done=lambda op, port=port: done(port, op))

        # one at a time up to the window
        start = env_int("IVTB_REPLAY_START", self.window[0])
        end = env_int("IVTB_REPLAY_END", self.window[1])
        for accept, port, kind, target, value, pin in rows:
            if accept < start:
                op = make(port, kind, target, value, pin)
                self.bench.bfms[port].enqueue(op)
                await self.wait_op(op, 20_000)

        # the window at its original spacing
        plan = [(accept - start, port, make(port, kind, target, value, pin))
                for accept, port, kind, target, value, pin in rows if start <= accept <= end]
        await self.at_spacing(plan)
        for _, _, op in plan:
            await self.wait_op(op, 20_000)
        for (offset, port, op) in plan:
            request = op.request
            line = getattr(request, "serial_line", None)
            where = f" in line {line:#x}" if line is not None else ""
            self.logger.info(f"window {start + offset}: port {port} {op}{where} accepted at "
                             f"cycle {request.accept_cycle}, answered at cycle "
                             f"{request.done_cycle}, {request.response}")
        await self.judge_chains(history, chain_lines, serial)


    async def at_spacing(self, plan):
        """Queues each (offset, port, op) in cycle start + offset."""
        bench = self.bench
        first = bench.cycle + 3
        pending = list(plan)

        def release(cycle):
            for item in [i for i in pending if first + i[0] <= cycle + 1]:
                bench.bfms[item[1]].enqueue(item[2])
                pending.remove(item)

        bench.cycle_hooks.append(release)
        await bench.wait_until(lambda: not pending, max(o for o, _, _ in plan) + 100,
                               "scheduled requests queued")
        bench.cycle_hooks.remove(release)


@pyuvm.test()
class PinWalkReplayS166(PinWalkReplay):
    """The Probe of port 1 accepted at cycle 6086 of the run, which answered
    with the version that its own Insert, accepted six cycles later, wrote.
    Key 0x93d5c606cbb66fd2 sits in the second bucket, a flagged Probe of it
    from port 3 and a PIN of that bucket from port 6 wait for the bank's pin
    turn, and port 1's Insert of 0x3ee0762b7db15c7e fills the bucket's free
    slot. Each request left in the window was needed: dropping any one of
    those tried made the failure go away."""

    case = "pin_walk_mid_s166.txt"
    window = (5880, 6092)
    dropped = ((5882, 6), (5940, 7), (5963, 7), (6018, 3), (6024, 3))
