# -----------------------------------------------------------------------------
# test_probe_targets.py : probe rate and pinned bound under full load
# -----------------------------------------------------------------------------

import random

import pyuvm

from env.l1_bfm import HashOp, L1Op
from env.pin_check import PinChecker
from model.coherent import E, I
from model.hash_table import OP_PROBE, RES_HIT, Bucket, CardLines, HashTableModel
from model.pin_table import PIN_PINNED
from tests.test_hash import HashTest
from tests.test_order_cases import HeldExclusive
from tests.test_top import env_int

TABLE = 3
LOG2_BUCKETS = 9
STORED_KEYS = 1024
KEYS_PER_HEAD = 3
OVERFLOW_LINES = 64
READ_LATENCY = 20

WARM_UP = 300
WINDOW = 1500
ROUND_GAP = 50
ROUND_LIMIT = 50_000

PINNED_HEADS = 32
PINNED_SHARE = 0.03
PIN_QUOTA = 16

HELD_SETS = 32
HELD_TAG = 0x200


class ProbeStream:
    """Keeps one request queued at its port, so the port sends whenever it
    holds a credit and a free ID. Most requests are Probes of stored keys
    outside the pinned heads. A share of them goes to the pinned heads, half
    as Probes of their keys and half as ReadShareds whose copy is dropped
    with an Evict as soon as the response is in."""

    def __init__(self, rng, keys, pinned_keys, pinned_heads, share):
        self.rng = rng
        self.keys = keys
        self.pinned_keys = pinned_keys
        self.pinned_heads = pinned_heads
        self.share = share
        self.remaining = 1
        self.probes = []
        self.pinned = []

    def stop(self):
        self.remaining = 0

    def done(self):
        return self.remaining <= 0

    def step(self, bfm, cycle):
        if self.remaining <= 0 or bfm.queue:
            return
        rng = self.rng
        if self.pinned_heads and rng.random() < self.share:
            line = rng.choice(self.pinned_heads)
            if rng.random() < 0.5 and bfm.state(line) == I and line not in bfm.line_busy:
                read = L1Op("RS", line, on_done=lambda op, port=bfm: self.drop(port, op))
                self.pinned.append((read, f"port {bfm.port} ReadShared of {line:#x}"))
                bfm.enqueue(read)
                return
            key = rng.choice(self.pinned_keys[line])
            probe = HashOp(OP_PROBE, table=TABLE, key=key)
            self.pinned.append((probe, f"port {bfm.port} Probe of {key:#x} in {line:#x}"))
        else:
            probe = HashOp(OP_PROBE, table=TABLE, key=rng.choice(self.keys))
        self.probes.append(probe)
        bfm.enqueue(probe)

    @staticmethod
    def drop(bfm, op):
        bfm.queue.appendleft(L1Op("EV", op.line, optional=True))


class ProbeLoad(HashTest):
    """The load of the probe and pinned-line targets of section 16, on any
    build. Table 3 has 8-byte keys and 512 heads, holds 1,024 keys with at
    most three per head, and every head is made resident by one Probe.
    Every port then sends a Probe of a random stored key whenever it has a
    free ID. Probes answered in the 1,500 cycles after 300 cycles of
    warm-up give the rate, and every answer must equal the model's. With
    pinned heads, no Probe or ReadShared of a pinned head may take more than
    160 cycles to its first response beat."""

    chain_limit = 4
    pinned_heads = 0
    target = 3.0
    bound = 160
    rounds = 1
    max_cycles = 400_000

    def configure(self, bench):
        bench.configure_memory(read_latency=READ_LATENCY)
        self.checker = PinChecker(bench)
        self.rounds = env_int("IVTB_ROUNDS", self.rounds)
        self.held = {}

    # -------------------------------------------------------------------------
    # Table and pins
    # -------------------------------------------------------------------------
    async def build_table(self):
        p, bench, rng = self.params, self.bench, self.rng
        await self.first_credits()
        desc = self.layout(TABLE, False, self.chain_limit, LOG2_BUCKETS, OVERFLOW_LINES)
        await self.program(TABLE, desc)
        card = HashTableModel(CardLines(bench.memory), p.banks)
        card.set_descriptor(TABLE, desc)
        for index in range(desc.buckets):
            bucket = Bucket(False, version=rng.getrandbits(32))
            card.write_bucket(desc.head_of_index(index), bucket)

        # 1,024 keys, at most three per head, and a key for every head
        stored, probe_of = [], {}
        while len(stored) < STORED_KEYS or len(probe_of) < desc.buckets:
            key = rng.getrandbits(64)
            head = desc.head(key)
            bucket = card.read_bucket(TABLE, head)
            if bucket.find(key) is not None:
                continue
            probe_of.setdefault(head, key)
            if len(stored) < STORED_KEYS and len(bucket.entries()) < KEYS_PER_HEAD:
                slot = bucket.free_slot()
                bucket.slots[slot] = (key, rng.getrandbits(64))
                bucket.occupancy |= 1 << slot
                card.write_bucket(head, bucket)
                stored.append(key)

        ops = [await self.hash_op(index % p.ports, OP_PROBE, table=TABLE, key=key, wait=False)
               for index, key in enumerate(probe_of.values())]
        for op in ops:
            await self.wait_op(op, 20_000)
            self.expect_response(op, card.hash_effect(OP_PROBE, TABLE, op.key).response,
                                 "warm-up: ")
        await bench.cycles(ROUND_GAP)
        self.desc, self.card, self.stored = desc, card, stored

    async def pin_heads(self):
        """Heads that hold keys, the same number in every bank, pinned by PIN."""
        p, desc, rng = self.params, self.desc, self.rng
        if not self.pinned_heads:
            return []
        for port in range(p.ports):
            await self.checker.write_quota(self.apb, port, PIN_QUOTA)
        by_bank = {}
        for head in sorted({desc.head(key) for key in self.stored}):
            by_bank.setdefault(p.bank_of(head), []).append(head)
        per_bank = self.pinned_heads // p.banks
        heads = sorted(head for bank in sorted(by_bank)
                       for head in rng.sample(by_bank[bank], per_bank))
        for index, head in enumerate(heads):
            op = await self.checker.send(index % p.ports, "PIN", head)
            self.expect(op.request.pin_expect.status == PIN_PINNED, f"PIN of {head:#x} refused")
        return heads

    # -------------------------------------------------------------------------
    # Rounds
    # -------------------------------------------------------------------------
    async def body(self):
        await self.build_table()
        heads = await self.pin_heads()
        await self.before_load()
        pinned = set(heads)
        pinned_keys = {head: [] for head in heads}
        for key in self.stored:
            if self.desc.head(key) in pinned:
                pinned_keys[self.desc.head(key)].append(key)
        others = [key for key in self.stored if self.desc.head(key) not in pinned]

        figures = []
        for index in range(self.rounds):
            figures.append(await self.load_round(index, others, pinned_keys, heads))

        slow = [item for item in figures if item["rate"] < self.target]
        late = [item for item in figures if heads and item["worst"] > self.bound]
        rates = [item["rate"] for item in figures]
        print(f"IVTB_METRIC probe_rate_min={min(rates):.3f} max={max(rates):.3f} "
              f"rounds={len(figures)} slow_rounds={len(slow)} target={self.target}")
        if heads:
            worst = max(item["worst"] for item in figures)
            print(f"IVTB_METRIC pinned_latency_max={worst} late_rounds={len(late)} "
                  f"bound={self.bound}")
        self.expect(not late, "; ".join(f"round {item['round']}: {item['what']} took "
                                        f"{item['worst']} cycles to its first response beat, "
                                        f"bound {self.bound}" for item in late))
        self.expect(not slow, "; ".join(f"round {item['round']}: {item['rate']:.3f} probes per "
                                        f"cycle, target {self.target}" for item in slow))
        await self.bench.drain(self.drain_limit)
        await self.checker.release_all()

    async def before_load(self):
        pass

    async def load_round(self, index, others, pinned_keys, heads):
        bench = self.bench
        streams = []
        for bfm in bench.bfms:
            stream = ProbeStream(random.Random(self.rng.getrandbits(32)), others,
                                 pinned_keys, heads, PINNED_SHARE)
            bfm.traffic = stream
            streams.append(stream)

        start = bench.cycle + 1
        await bench.wait_until(lambda: bench.cycle >= start + WARM_UP + WINDOW,
                               WARM_UP + WINDOW + 10, "end of the window")
        for stream in streams:
            stream.stop()
        for bfm in bench.bfms:
            bfm.traffic = None
        probes = [op for stream in streams for op in stream.probes]
        pinned = [item for stream in streams for item in stream.pinned]
        every = probes + [op for op, _ in pinned]
        await bench.wait_until(lambda: all(op.request is not None and op.request.done_cycle
                                           is not None for op in every),
                               ROUND_LIMIT, f"round {index}: every request answered")

        for op in probes:
            expected = self.card.hash_effect(OP_PROBE, TABLE, op.key).response
            self.expect(expected.result == RES_HIT, f"{op} is not stored in the model")
            self.expect_response(op, expected, f"round {index}: ")

        low, high = start + WARM_UP, start + WARM_UP + WINDOW
        counted = sum(1 for op in probes if low <= op.request.done_cycle < high)
        accepted = sum(1 for op in probes if low <= op.request.accept_cycle < high)
        rate = counted / WINDOW
        worst, what = max(((op.request.first_beat_cycle - op.request.accept_cycle, name)
                           for op, name in pinned), default=(0, "no pinned access"))
        reads = sum(1 for op, _ in pinned if op.kind == "RS")
        print(f"IVTB_METRIC round={index} probe_rate={rate:.3f} answered={counted} "
              f"accepted={accepted} window={WINDOW} pinned_accesses={len(pinned)} "
              f"pinned_reads={reads} pinned_latency_max={worst}")
        if heads:
            self.expect(0 < reads < len(pinned), f"round {index}: {len(pinned)} pinned "
                                                 f"accesses, {reads} of them ReadShareds")
            self.logger.info(f"round {index}: worst pinned access {what}, {worst} cycles")
        await bench.drain(self.drain_limit)
        await bench.cycles(ROUND_GAP)
        return {"round": index, "rate": rate, "worst": worst, "what": what}


class HeldSets(HeldExclusive):
    """Before the load the ports read 256 lines outside the table with
    ReadUnique, all in flight together: one line in each of sets 0 to 31 of
    every bank. In address order, line i is read by port i mod 16. Each must
    be granted E, no request touches the lines afterwards, and every port
    must still hold its lines in E at the end."""

    read_limit = 20_000

    def holdings(self):
        p = self.params
        lines = sorted(p.line_at(bank, set_index, HELD_TAG)
                       for set_index in range(HELD_SETS) for bank in range(p.banks))
        return {port: lines[port::p.ports] for port in range(p.ports)}

    async def take_lines(self):
        desc = self.desc
        lines = [line for port_lines in self.held.values() for line in port_lines]
        self.expect(not any(desc.base <= line < desc.base + desc.buckets
                            or desc.in_overflow(line) for line in lines),
                    "a held line lies inside the table")
        items = []
        for port, port_lines in self.held.items():
            for line in port_lines:
                items.append((port, await self.send(port, "RU", line, wait=False, expect=E)))
        await self.bench.wait_until(lambda: all(item.done.is_set() for _, item in items),
                                    self.read_limit, "ReadUnique of every held line")
        for port, item in items:
            self.expect_state(port, item.line, E)


class HeldBeforeLoad:
    """Takes the held lines after the pins, just before the load."""

    async def before_load(self):
        self.held = self.holdings()
        await self.take_lines()


# =============================================================================
# Chain limit 4
# =============================================================================
@pyuvm.test()
class ProbeLoadLimit4(ProbeLoad):
    """ProbeLoad on a table with chain limit 4 and an overflow region of 64
    lines that no Probe reaches."""


@pyuvm.test()
class PinnedLoadLimit4(ProbeLoad):
    """ProbeLoadLimit4 with 32 heads pinned, four in every bank, and 3% of
    each port's requests sent to them."""

    pinned_heads = PINNED_HEADS


# =============================================================================
# Chain limit 1
# =============================================================================
@pyuvm.test()
class PinnedLoadLimit1(ProbeLoad):
    """PinnedLoadLimit4 on a table with chain limit 1, run for several rounds
    of warm-up and window."""

    chain_limit = 1
    pinned_heads = PINNED_HEADS
    rounds = 8


@pyuvm.test()
class ProbeLoadHeldSets(HeldBeforeLoad, HeldSets, ProbeLoad):
    """ProbeLoad with chain limit 1 while the ports hold one line of each of
    sets 0 to 31 of every bank in E."""

    chain_limit = 1


@pyuvm.test()
class PinnedLoadHeldSets(HeldBeforeLoad, HeldSets, ProbeLoad):
    """PinnedLoadLimit1 while the ports hold one line of each of sets 0 to 31
    of every bank in E."""

    chain_limit = 1
    pinned_heads = PINNED_HEADS


@pyuvm.test()
class PinnedLoadHeldBanks(HeldBeforeLoad, HeldExclusive, ProbeLoad):
    """PinnedLoadLimit1 while port 0 holds one line of every bank in E, for
    several rounds of warm-up and window."""

    chain_limit = 1
    pinned_heads = PINNED_HEADS
    rounds = 8
