# -----------------------------------------------------------------------------
# test_pin_order_stress.py : hash walks, pins and bucket writes on short chains
# -----------------------------------------------------------------------------

import random
import time

import pyuvm

from env.l1_bfm import HashOp, L1Op, PinOp
from model.coherent import E, I, S
from model.hash_table import (ATOMIC_ADD, ATOMIC_CAS, NUM_ATOMIC_OPS, OP_ATOMIC, OP_DELETE,
                              OP_INSERT, OP_PROBE, OP_UPSERT_ADD, RES_ERROR, RESULT_NAMES,
                              CardLines, HashTableModel)
from model.linearize import History, Linearizer, check_acceptance_order
from tests.test_hash import Tracker
from tests.test_pin import PinHashTest
from tests.test_pin_order import ROOMY_QUOTA
from tests.test_pin_walk import DELTA, AcceptanceOrder, SerialTable
from tests.test_top import env_int

# table: layout index and chain limit; every chain is built at its limit
STRESS_TABLES = {9: (9, 2), 10: (10, 3), 11: (11, 4)}
PAYLOAD_WORDS = (3, 5, 7)
FAR_PER_BANK = 16


# =============================================================================
# Traffic of one port
# =============================================================================
class StressTraffic:
    """Hash operations on a few short chains, pin requests to their later
    buckets and to missing lines of the same banks, atomics to payload words
    of the later buckets, and flagged reads, stores and WriteBacks of them."""

    WEIGHTS = [("probe", 20), ("flag", 10), (OP_INSERT, 8), (OP_UPSERT_ADD, 10),
               (OP_DELETE, 8), ("PIN", 7), ("PIN_FAR", 9), ("UNPIN", 12), ("ATOMIC", 7),
               ("LINE", 9)]

    def __init__(self, rng, keys, buckets, far, model, ops, on_done, rate=0.3, writes=True):
        self.rng = rng
        self.keys = keys
        self.buckets = buckets
        self.far = far
        self.model = model
        self.remaining = ops
        self.on_done = on_done
        self.rate = rate
        self.weights = [(kind, weight) for kind, weight in self.WEIGHTS
                        if writes or kind not in ("ATOMIC", "LINE")]
        self.total = sum(weight for _, weight in self.weights)

    def done(self):
        return self.remaining <= 0

    def pick(self):
        choice = self.rng.randrange(self.total)
        for kind, weight in self.weights:
            if choice < weight:
                return kind
            choice -= weight
        return self.weights[-1][0]

    def value(self):
        rng = self.rng
        return rng.choice((0, 1, DELTA, (1 << 64) - 1)) if rng.random() < 0.4 \
            else rng.getrandbits(64)

    def make(self, bfm, cycle):
        rng, kind = self.rng, self.pick()
        done = (lambda op, port=bfm.port: self.on_done(port, op))
        if kind in ("probe", "flag"):
            table, key = rng.choice(self.keys)
            return HashOp(OP_PROBE, table=table, key=key, pin=int(kind == "flag"),
                          on_done=done)
        if kind in (OP_INSERT, OP_UPSERT_ADD, OP_DELETE):
            table, key = rng.choice(self.keys)
            return HashOp(kind, table=table, key=key, value=self.value(), on_done=done)
        if kind == "PIN":
            return PinOp("PIN", rng.choice(self.buckets))
        if kind == "PIN_FAR":
            return PinOp("PIN", rng.choice(self.far))
        if kind == "UNPIN":
            held = [line for line in self.model.pinned_lines()
                    if self.model.engine_count(self.model.bank_of(line), bfm.port)]
            return PinOp("UNPIN", rng.choice(held if held and rng.random() < 0.85
                                             else self.buckets))
        if kind == "ATOMIC":
            line = rng.choice(self.buckets)
            addr = (line << 6) + 8 * rng.choice(PAYLOAD_WORDS)
            atomic_op = ATOMIC_ADD if rng.random() < 0.4 else rng.randrange(NUM_ATOMIC_OPS)
            compare = self.value() if atomic_op == ATOMIC_CAS else 0
            return HashOp(OP_ATOMIC, addr=addr, atomic_op=atomic_op, value=self.value(),
                          compare=compare, on_done=done)
        return self.line_op(bfm, cycle)

    def line_op(self, bfm, cycle):
        """A flagged read of a bucket this port does not hold, or the next
        step for one it holds: a store and WriteBack, or an Evict."""
        rng = self.rng
        held = [line for line in self.buckets if bfm.state(line) != I]
        line = rng.choice(held if held and rng.random() < 0.6 else self.buckets)
        if line in bfm.line_busy or line in bfm.wb_buffer:
            return None
        state = bfm.state(line)
        if state == I:
            return L1Op("RU" if rng.random() < 0.5 else "RS", line, pin=1, optional=True)
        if state == S:
            return L1Op("EV", line, optional=True)
        if state == E and rng.random() < 0.3:
            return L1Op("EV", line, optional=True)
        # an engine answers a snoop with the line as it was when the snoop arrived
        snooped = any(snoop[2] == line for snoop in bfm.snoops) or \
            (bfm.answer is not None and bfm.answer[0] == line)
        if not bfm.lines[line][2] and not snooped:
            bfm.store(line, rng.choice(PAYLOAD_WORDS), self.value(), cycle)
        return L1Op("WB", line, optional=True)

    def step(self, bfm, cycle):
        if self.remaining > 0 and not bfm.queue and self.rng.random() < self.rate:
            op = self.make(bfm, cycle)
            if op is not None:
                self.remaining -= 1
                bfm.enqueue(op)


# =============================================================================
# Test
# =============================================================================
@pyuvm.test()
class PinOrderStress(PinHashTest):
    """Every port mixes plain and flagged Probes, Inserts, UpsertAdds and
    Deletes of chains of two to four buckets in two sets of each bank with
    PINs and UNPINs of the later buckets, PINs of missing lines of the same
    banks, atomics to the later buckets' payload words and flagged reads,
    stores and WriteBacks of them. The pin checker judges every pin outcome
    and the pinned-line invariants, and every hash response, atomic, read,
    store and the final chains must fit one of the orders that section 7.2
    of the specification allows."""

    max_cycles = 3_000_000
    writes = True
    random_traffic = True

    def configure(self, bench):
        super().configure(bench)
        bench.configure_bfms(rsp_stall=0.1, snp_stall=0.1, snoop_delay=(0, 24), wb_gap=0.1)
        bench.configure_memory(latency_jitter=24, r_gap=0.1)

    async def pin_body(self):
        p, bench = self.params, self.bench
        rng = random.Random(self.seed * 6151 + 11)
        ops_per_port = env_int("IVTB_OPS", 80)
        keys, chain_lines, later, far, serial, history, tracker, done = \
            await self.set_up(rng)

        # traffic, under a cycle limit; IVTB_STRESS_PORTS leaves the higher ports idle
        active = env_int("IVTB_STRESS_PORTS", p.ports)
        traffic = []
        for bfm in bench.bfms:
            generator = StressTraffic(random.Random(rng.getrandbits(32)), keys, later, far,
                                      self.checker.model, ops_per_port, done,
                                      writes=self.writes)
            if bfm.port < active:
                bfm.traffic = generator
                traffic.append(generator)
        await bench.wait_until(lambda: all(t.done() for t in traffic),
                               400 * ops_per_port + 50_000, "stress traffic issued")
        for bfm in bench.bfms:
            bfm.traffic = None
        await bench.drain(self.drain_limit)
        await self.judge(history, tracker, chain_lines, serial)

    async def set_up(self, rng):
        """Chains, missing lines, quotas, the serial model and the history
        with its recorder of responses."""
        p, bench = self.params, self.bench

        # chains at their limit, so no overflow line is taken
        card = HashTableModel(CardLines(bench.memory), p.banks)
        self.card = card
        keys, chain_lines, later = [], [], []
        self.stored_at = {}
        self.head_of = {}
        for table, (index, limit) in STRESS_TABLES.items():
            heads = 2 << p.bank_bits
            desc = self.layout(index, False, limit, p.bank_bits + 1, heads * (limit - 1) + p.banks)
            await self.program(table, desc)
            card.set_descriptor(table, desc)
            by_head = {}
            for key in self.key_pool(desc, 12 * limit * desc.buckets):
                by_head.setdefault(desc.head(key), []).append(key)
            for bucket_index in range(desc.buckets):
                head = desc.head_of_index(bucket_index)
                own = by_head.get(head, [])
                fills = [rng.choice((1, 2, 2, 3)) for _ in range(limit)]
                self.expect(len(own) >= sum(fills) + 3,
                            f"table {table} head {head:#x} has only {len(own)} keys")
                stored = [(key, rng.getrandbits(64)) for key in own[:sum(fills)]]
                entries, start = [], 0
                for count in fills:
                    entries.append(stored[start:start + count])
                    start += count
                lines = card.build_chain(table, head, entries, version=rng.getrandbits(32))
                for depth, bucket in enumerate(entries):
                    for slot, (key, _) in enumerate(bucket):
                        self.stored_at[(table, key)] = (lines[depth], depth, slot)
                for line in lines:
                    self.head_of[line] = head
                chain_lines += lines
                later += lines[1:]
                keys += [(table, key) for key in own[:sum(fills) + 3]]
            for bank in range(p.banks):
                await self.write_bump(bank, table, card.bump_pointer(bank, table))

        # missing lines of every bank, in the sets of the buckets
        sets = sorted({p.set_of(line) for line in chain_lines})
        far = [p.line_at(bank, rng.choice(sets), 4 * p.ways + rng.randrange(64))
               for bank in range(p.banks) for _ in range(FAR_PER_BANK)]

        serial = SerialTable(bench.memory, card, p.banks)
        history = History()
        tracker = Tracker(history, chain_lines)
        for bfm in bench.bfms:
            bfm.tracked = tracker
        self.checker.probe_line = lambda op: op.request.serial_line
        bench.observers.insert(0, AcceptanceOrder(serial))
        quotas = [ROOMY_QUOTA, ROOMY_QUOTA, 3, 6]
        for port in range(p.ports):
            await self.quota(port, quotas[port % len(quotas)])

        self.key_lines = {}

        def done(port, op):
            request = op.request
            if op.kind == "ATOMIC":
                history.add_atomic(port, request.accept_cycle, request.done_cycle, op.addr,
                                   op.atomic_op, op.value, op.compare, request.response)
            else:
                added = history.add_hash(port, request.accept_cycle, request.done_cycle,
                                         op.table, op.opcode, op.key, op.value,
                                         request.response)
                self.key_lines[added.seq] = request.serial_line

        return keys, chain_lines, later, far, serial, history, tracker, done

    async def judge(self, history, tracker, chain_lines, serial):
        p = self.params
        counts = {}
        for op in history.ops:
            if op.kind in ("hash", "atomic"):
                name = RESULT_NAMES[op.observed.result] if op.observed.result < 10 else "?"
                counts[name] = counts.get(name, 0) + 1
            else:
                counts[op.kind] = counts.get(op.kind, 0) + 1

        # final chains, read back coherently
        tracker.collecting = True
        final_read = await self.read_back(chain_lines)

        checker = Linearizer([self.card.descriptors[t] for t in range(16)], p.banks,
                             serial.initial, coupled_tables=tuple(STRESS_TABLES),
                             bump=dict(self.card.bump), max_states=2_000_000)
        started = time.monotonic()
        failures = checker.check(history, final_read)
        model = self.checker.model
        self.logger.info(f"history {counts}; {model.pins} pins, {model.unpins} unpins, "
                         f"refusals {model.refusals}; linearizability: "
                         f"{len(checker.partitions(history))} partitions, "
                         f"{len(checker.reordered)} not in acceptance order, {checker.explored} "
                         f"states searched in {time.monotonic() - started:.1f} s")
        for failure in failures:
            self.logger.error(f"not linearizable, {failure}")
            self.logger.error(f"in acceptance order: "
                              f"{check_acceptance_order(checker, failure.partition, final_read)}")
            for op in sorted(failure.ops, key=lambda o: (o.accept, o.port))[:300]:
                line = self.key_lines.get(op.seq) if op.kind == "hash" else None
                where = f" (key in line {line:#x} in acceptance order)" if line else ""
                self.logger.info(f"  {op.describe()}{where}")
        for mismatch in checker.order_mismatches:
            self.logger.error(f"linearizable only outside the orders of section 7.2, {mismatch}")
        errors = counts.get(RESULT_NAMES[RES_ERROR], 0)
        hash_ops = sum(1 for op in history.ops if op.kind == "hash")
        atomics = sum(1 for op in history.ops if op.kind == "atomic")
        reads = sum(1 for op in history.ops if op.kind == "read")
        self.expect(not self.random_traffic or hash_ops > 0 and model.pins > 0
                    and (not self.writes or atomics and reads),
                    f"traffic carried {hash_ops} hash operations, {atomics} atomics, "
                    f"{reads} bucket reads and {model.pins} pins")
        self.expect(errors == 0, f"{errors} hash operations or atomics answered ERROR")
        self.expect_linearizable(failures, checker)
        return checker


@pyuvm.test()
class PinOrderProbeAtomic(PinOrderStress):
    """One port sends a plain Probe of a key in the third bucket of a
    four-bucket chain whose buckets are all missing, and one cycle later an
    atomic add to that key's payload word. Both are in flight together, so
    the Probe may answer with the payload from before or after the add, and
    the check takes either order."""

    random_traffic = False
    wait_for_probe = False

    async def pin_body(self):
        rng = random.Random(self.seed * 6151 + 11)
        keys, chain_lines, later, far, serial, history, tracker, done = \
            await self.set_up(rng)
        table, key, line, slot = next((t, k, l, s) for (t, k), (l, d, s)
                                      in sorted(self.stored_at.items()) if t == 11 and d == 2)
        probe = HashOp(OP_PROBE, table=table, key=key, on_done=lambda op: done(0, op))
        atomic = HashOp(OP_ATOMIC, addr=(line << 6) + 8 * (3 + 2 * slot), atomic_op=ATOMIC_ADD,
                        value=DELTA, on_done=lambda op: done(0, op))
        if self.wait_for_probe:
            await self.at_offsets([(0, 0, probe)])
            await self.at_offsets([(0, 0, atomic)])
        else:
            await self.at_offsets([(0, 0, probe), (1, 0, atomic)])
        for op in (probe, atomic):
            request = op.request
            self.logger.info(f"{op}: accepted at cycle {request.accept_cycle}, answered at "
                             f"cycle {request.done_cycle}, {request.response}")
        overlap = atomic.request.accept_cycle < probe.request.done_cycle
        self.expect(overlap != self.wait_for_probe,
                    f"the atomic was accepted at cycle {atomic.request.accept_cycle} and the "
                    f"Probe answered at cycle {probe.request.done_cycle}, so the two were "
                    f"{'' if overlap else 'not '}in flight together")
        await self.bench.drain(self.drain_limit)
        await self.judge(history, tracker, chain_lines, serial)


@pyuvm.test()
class PinOrderProbeWaitAtomic(PinOrderProbeAtomic):
    """PinOrderProbeAtomic with the atomic sent only after the Probe has
    answered, as an engine does that needs the two in order. The Probe must
    then answer with the payload from before the add."""

    wait_for_probe = True


@pyuvm.test()
class PinOrderStressHash(PinOrderStress):
    """PinOrderStress without atomics and bucket reads and writes, so only
    hash operations and pin requests meet on the chains. Acceptance order
    must then be a valid serial order of every chain."""

    writes = False
