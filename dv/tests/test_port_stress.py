# -----------------------------------------------------------------------------
# test_port_stress.py : random stress of each port's hash order
# -----------------------------------------------------------------------------

import random
import time

import pyuvm

from env.l1_bfm import NUM_IDS, BfmConfig, HashOp, L1Bfm, L1Op
from model.coherent import E, I, M, S, initial_value
from model.hash_table import (NUM_ATOMIC_OPS, OP_ATOMIC, OP_DELETE, OP_INSERT, OP_PROBE,
                              OP_UPSERT_ADD, RES_ERROR, RESULT_NAMES, Bucket, CardLines,
                              Descriptor, HashTableModel)
from model.linearize import HASH, STORE, History, Linearizer
from model.port_order import PortOrderWitness
from tests.test_hash import WORD_BYTES, HashTest, Tracker, history_recorder
from tests.test_top import env_int

TABLE = 6
HEADS_PER_BANK = 16
POOL_KEYS = 3
ABSENT_KEYS = 2
STORED_KEYS = 2
PAYLOAD_WORDS = (3, 5, 7)

QUEUE_DEPTH = 2
UPDATE_SHARE = 0.1
ABSENT_SHARE = 0.2
REUSE_SHARE = 0.5
RSP_STALL = 0.1
SNOOP_DELAY = (0, 24)
SLOW_SNOOP = (100, 300)
SLOW_SNOOP_SHARE = 0.1
STALL_RATE = 1 / 400
STALL_CYCLES = (20, 80)
OWNER_ISSUE_RATE = 0.25
OWNER_STORE_RATE = 0.1
MIN_ID_REUSES = 50
MIN_IN_FLIGHT = NUM_IDS // 2
MIN_DELAYS = 10

# owner requests by the state of the chosen head
OWNER_WEIGHTS = {
    I: [("RU", 35), ("RS", 25), ("ATOMIC", 25), ("HASH", 15)],
    S: [("EV", 40), ("DROP", 30), ("ATOMIC", 15), ("HASH", 15)],
    E: [("STORE", 30), ("EV", 25), ("DROP", 15), ("ATOMIC", 15), ("HASH", 15)],
    M: [("STORE", 25), ("WB", 45), ("ATOMIC", 15), ("HASH", 15)],
}


class ReuseBfm(L1Bfm):
    """An L1 that, in about half the cases it can, sends its next request
    with the ID whose response ended in the previous cycle."""

    def reset(self):
        super().reset()
        self.now = 0
        self.freed = (None, None)

    def drive(self, cycle, in_reset):
        self.now = cycle
        return super().drive(cycle, in_reset)

    def free_ids(self):
        free = super().free_ids()
        req_id, cycle = self.freed
        if cycle == self.now - 1 and req_id in free and self.rng.random() < REUSE_SHARE:
            return [req_id]
        return free

    def _complete(self, request, cycle):
        self.freed = (request.id, cycle)
        super()._complete(request, cycle)


class KeyChooser:
    """Pool keys of every head (at most three, so no chain ever needs a
    second bucket) and keys that are never stored."""

    def __init__(self, rng, table, pools, absent):
        self.rng = rng
        self.table = table
        self.pool = [key for keys in pools.values() for key in keys]
        self.absent = absent

    def hash_op(self, on_done, update_share):
        rng = self.rng
        value = rng.getrandbits(64)
        extra = {"data": rng.getrandbits(64), "addr": rng.getrandbits(40),
                 "atomic_op": rng.getrandbits(4)}
        if rng.random() < update_share:
            opcode = rng.choice((OP_INSERT, OP_UPSERT_ADD, OP_DELETE))
            extra["pin"] = rng.getrandbits(1)
            return HashOp(opcode, table=self.table, key=rng.choice(self.pool), value=value,
                          on_done=on_done, extra=extra)
        keys = self.absent if rng.random() < ABSENT_SHARE else self.pool
        return HashOp(OP_PROBE, table=self.table, key=rng.choice(keys), value=value,
                      on_done=on_done, extra=extra)


class ProbeStream:
    """Keeps two hash operations queued at the port, so that it sends one
    whenever it holds a credit and an ID. Now and then it holds its
    response ready low for a while, so that requests pile up in flight."""

    def __init__(self, rng, chooser, ops, on_done):
        self.rng = rng
        self.chooser = chooser
        self.remaining = ops
        self.on_done = on_done
        self.stall_left = 0

    def done(self):
        return self.remaining <= 0

    def step(self, bfm, cycle):
        if self.stall_left:
            self.stall_left -= 1
        elif self.rng.random() < STALL_RATE:
            self.stall_left = self.rng.randint(*STALL_CYCLES)
        bfm.config.rsp_stall = 1.0 if self.stall_left else RSP_STALL
        while self.remaining > 0 and len(bfm.queue) < QUEUE_DEPTH:
            done = (lambda op, port=bfm.port: self.on_done(port, op))
            bfm.enqueue(self.chooser.hash_op(done, UPDATE_SHARE))
            self.remaining -= 1


class OwnerStream:
    """Reads heads with ReadShared and ReadUnique, stores into payload words
    of heads it holds in E or M at random times, writes them back or drops
    them, and sends atomics to payload words and a few hash operations."""

    def __init__(self, rng, chooser, heads, on_done):
        self.rng = rng
        self.chooser = chooser
        self.heads = heads
        self.on_done = on_done
        self.remaining = 1 << 30

    def step(self, bfm, cycle):
        rng = self.rng
        bfm.config.snoop_delay = SLOW_SNOOP if rng.random() < SLOW_SNOOP_SHARE else SNOOP_DELAY
        if rng.random() < OWNER_STORE_RATE:
            held = [line for line, entry in bfm.lines.items()
                    if entry[0] in (E, M) and line not in bfm.line_busy]
            if held:
                bfm.store(rng.choice(held), rng.choice(PAYLOAD_WORDS), rng.getrandbits(64), cycle)
        if self.remaining <= 0 or bfm.queue or rng.random() >= OWNER_ISSUE_RATE:
            return
        line = rng.choice(self.heads)
        if line in bfm.line_busy or line in bfm.wb_buffer:
            return
        kind = self.choose(bfm.state(line))
        done = (lambda op, port=bfm.port: self.on_done(port, op))
        if kind == "STORE":
            bfm.store(line, rng.choice(PAYLOAD_WORDS), rng.getrandbits(64), cycle)
        elif kind == "ATOMIC":
            head = rng.choice(self.heads)
            addr = (head << 6) + WORD_BYTES * rng.choice(PAYLOAD_WORDS)
            bfm.enqueue(HashOp(OP_ATOMIC, addr=addr, atomic_op=rng.randrange(NUM_ATOMIC_OPS),
                               value=rng.getrandbits(64), compare=rng.getrandbits(64),
                               on_done=done))
        elif kind == "HASH":
            bfm.enqueue(self.chooser.hash_op(done, 0.5))
        else:
            bfm.enqueue(L1Op(kind, line, optional=True))

    def choose(self, state):
        table = OWNER_WEIGHTS[state]
        pick = self.rng.randrange(sum(weight for _, weight in table))
        for kind, weight in table:
            if pick < weight:
                return kind
            pick -= weight
        return table[-1][0]


# =============================================================================
# Probes at the ID limit beside owners, readers and atomics on the heads
# =============================================================================
class PortStress(HashTest):
    """Prober ports keep two hash operations queued, so each sends whenever
    it holds a credit and a free ID, up to all of its IDs: Probes of stored
    and absent keys and one Insert, UpsertAdd or Delete in ten, on a
    resident table of single-bucket chains. The other ports take heads with
    ReadShared and ReadUnique, store into their payload words at random
    times, write them back or drop them, send atomics to payload words and
    some hash operations, and hold about one snoop answer in ten for 100 to
    300 cycles. Every L1 answers snoops after a random delay whatever its
    responses, and often sends a request with the ID whose response ended
    in the cycle before. Each chain keeps at most three keys, so none grows
    a second bucket whatever its limit.

    The responses, reads, stores and read-back heads must fit one serial
    order that keeps each chain in acceptance order, each port's hash
    operations in issue order and every request within its interval, with
    every store at the cycle it was made."""

    chain_limit = 1
    ops_per_port = 300
    max_cycles = 600_000

    def configure(self, bench):
        bench.bfms = [ReuseBfm(port, bench.model, BfmConfig(),
                               random.Random(bench.rng.getrandbits(32)), bench.fail,
                               listener=bench)
                      for port in range(bench.params.ports)]
        bench.configure_bfms(rsp_stall=RSP_STALL, snp_stall=0.1, snoop_delay=SNOOP_DELAY)
        bench.configure_memory(latency_jitter=8)
        self.ops_per_port = env_int("IVTB_OPS", self.ops_per_port)

    async def body(self):
        p, bench, rng = self.params, self.bench, self.rng
        await self.first_credits()
        owners = list(range(p.ports - max(2, p.ports // 4), p.ports))
        probers = [port for port in range(p.ports) if port not in owners]

        # table and key pools
        log2 = p.bank_bits + HEADS_PER_BANK.bit_length() - 1
        ovf_lines = (1 << log2) * (self.chain_limit - 1) + p.banks
        desc = self.layout(0, False, self.chain_limit, log2, ovf_lines)
        await self.program(TABLE, desc)
        heads = self.head_lines(TABLE)
        pools, absent = self.key_pools(desc, heads)
        card = HashTableModel(CardLines(bench.memory), p.banks)
        card.set_descriptor(TABLE, desc)
        for head in heads:
            card.write_bucket(head, self.head_bucket(desc, pools[head]))
        await self.make_resident(card, desc, pools)

        snapshot = dict(bench.memory.lines)
        history = History()
        tracker = Tracker(history, heads)

        done = history_recorder(history)

        # traffic
        chooser = KeyChooser(random.Random(rng.getrandbits(32)), TABLE, pools, absent)
        streams = {}
        for port in probers:
            streams[port] = ProbeStream(random.Random(rng.getrandbits(32)), chooser,
                                        self.ops_per_port, done)
        for port in owners:
            streams[port] = OwnerStream(random.Random(rng.getrandbits(32)), chooser, heads, done)
        most = {port: 0 for port in range(p.ports)}

        def watch(cycle):
            for port in probers:
                most[port] = max(most[port], len(bench.bfms[port].outstanding))

        bench.cycle_hooks.append(watch)
        start = bench.cycle
        for port, stream in streams.items():
            bench.bfms[port].tracked = tracker
            bench.bfms[port].traffic = stream
        await bench.wait_until(lambda: all(streams[port].done() for port in probers), None)
        for bfm in bench.bfms:
            bfm.traffic = None
            bfm.config.rsp_stall = RSP_STALL
        await bench.drain(self.drain_limit)
        cycles = bench.cycle - start
        bench.cycle_hooks.remove(watch)

        # heads read back
        tracker.collecting = True
        final_read = await self.read_back(heads)

        self.judge(history, final_read, snapshot, desc, probers, most, cycles)

    # -------------------------------------------------------------------------
    # Table
    # -------------------------------------------------------------------------
    def key_pools(self, desc, heads):
        rng = self.rng
        wanted = POOL_KEYS + ABSENT_KEYS
        found = {head: [] for head in heads}
        short = len(heads)
        while short:
            key = rng.getrandbits(64)
            keys = found[desc.head(key)]
            if len(keys) < wanted and key not in keys:
                keys.append(key)
                short -= len(keys) == wanted
        pools = {head: keys[:POOL_KEYS] for head, keys in found.items()}
        absent = [key for keys in found.values() for key in keys[POOL_KEYS:]]
        return pools, absent

    def head_bucket(self, desc, pool):
        """Two pool keys in random slots, random bytes in the free slot and
        the header, and a version near the wrap in some heads."""
        rng = self.rng
        slots = [(rng.getrandbits(64), rng.getrandbits(64)) for _ in range(desc.slots)]
        occupancy = rng.getrandbits(32 - desc.slots) << desc.slots
        for slot, key in zip(rng.sample(range(desc.slots), STORED_KEYS), pool):
            slots[slot] = (key, rng.getrandbits(64))
            occupancy |= 1 << slot
        version = rng.choice([0xFFFF_FFFE, 0xFFFF_FFFF, rng.getrandbits(32)])
        return Bucket(False, version=version, occupancy=occupancy,
                      reserved=rng.getrandbits(24), slots=slots)

    async def make_resident(self, card, desc, pools):
        p = self.params
        ops = []
        for index, (head, keys) in enumerate(pools.items()):
            ops.append(await self.hash_op(index % p.ports, OP_PROBE, table=TABLE, key=keys[0],
                                          wait=False))
        for op in ops:
            await self.wait_op(op, 20_000)
            self.expect_response(op, card.hash_effect(OP_PROBE, TABLE, op.key).response,
                                 "warm-up: ")
        await self.bench.cycles(50)

    # -------------------------------------------------------------------------
    # Judge
    # -------------------------------------------------------------------------
    def id_reuses(self):
        """Requests sent with the ID whose response ended in the cycle
        before, counted from the requests every port completed."""
        count = 0
        for bfm in self.bench.bfms:
            by_id = {}
            for request in bfm.completed:
                by_id.setdefault(request.id, []).append(request)
            for requests in by_id.values():
                requests.sort(key=lambda r: r.accept_cycle)
                count += sum(1 for older, younger in zip(requests, requests[1:])
                             if younger.accept_cycle == older.done_cycle + 1)
        return count

    def judge(self, history, final_read, snapshot, desc, probers, most, cycles):
        p = self.params
        counts, results = {}, {}
        for op in history.ops:
            counts[op.kind] = counts.get(op.kind, 0) + 1
            if op.kind == HASH:
                result = op.observed.result
                name = RESULT_NAMES[result] if result < len(RESULT_NAMES) else str(result)
                results[name] = results.get(name, 0) + 1
        self.logger.info(f"{len(history)} operations {counts}, hash results {results}")
        errors = sum(1 for op in history.ops
                     if op.kind in ("hash", "atomic") and op.observed.result == RES_ERROR)

        descriptors = [desc if table == TABLE else Descriptor() for table in range(16)]
        checker = Linearizer(descriptors, p.banks,
                             lambda line: (snapshot.get(line, initial_value(line)), 0),
                             max_states=300_000)
        started = time.monotonic()
        failures = checker.check(history, final_read)
        witness = PortOrderWitness(checker)
        faults = witness.faults(history, final_read)
        self.logger.info(f"linearizability: {len(checker.partitions(history))} partitions, "
                         f"{checker.explored} states searched, "
                         f"{time.monotonic() - started:.1f} s")
        for failure in failures:
            self.logger.error(f"not linearizable, {failure}")
        for mismatch in checker.order_mismatches:
            self.logger.error(f"linearizable only outside the orders of section 7.2, {mismatch}")
        for fault in faults:
            self.logger.error(f"no order over all chains: {fault}")

        recalled = sum(1 for place in witness.placed.values()
                       if place.op.kind == HASH and place.cause is not None
                       and place.cause.kind == STORE)
        delayed = witness.delayed()
        reuses = self.id_reuses()
        fewest = min(most[port] for port in probers)
        self.logger.info(f"most requests in flight at once, by prober port: "
                         f"{[most[port] for port in probers]}")
        print(f"IVTB_METRIC port_stress_ops={len(history)} hash={counts.get('hash', 0)} "
              f"recalled_stores={recalled} line_order_delays={delayed.get('line order', 0)} "
              f"issue_order_delays={delayed.get('issue order', 0)} id_reuses={reuses} "
              f"in_flight={fewest}..{max(most.values())} cycles={cycles}")

        self.expect(errors == 0, f"{errors} hash operations or atomics answered ERROR")
        self.expect_linearizable(failures, checker)
        self.expect(not faults, f"{len(faults)} faults of one order over all chains; first: "
                                f"{faults[0] if faults else ''}")
        self.expect(fewest >= MIN_IN_FLIGHT, f"a prober port had at most {fewest} requests in "
                                             f"flight at once, at least {MIN_IN_FLIGHT} wanted")
        self.expect(reuses >= MIN_ID_REUSES, f"{reuses} requests reused the ID of a response "
                                             f"in the cycle after it, at least "
                                             f"{MIN_ID_REUSES} wanted")
        self.expect(recalled >= MIN_DELAYS and delayed.get("issue order", 0) >= MIN_DELAYS,
                    f"{recalled} hash operations took effect after a store made after their "
                    f"acceptance and {delayed.get('issue order', 0)} waited for an older one "
                    f"of their port, at least {MIN_DELAYS} of each wanted")


@pyuvm.test()
class PortOrderStressLimit1(PortStress):
    """PortStress on a table of chain limit 1."""


@pyuvm.test()
class PortOrderStressLimit4(PortStress):
    """PortStress on a table of chain limit 4 whose chains all keep one
    bucket."""

    chain_limit = 4
