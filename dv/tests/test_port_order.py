# -----------------------------------------------------------------------------
# test_port_order.py : one port's hash operations in issue order across banks
# -----------------------------------------------------------------------------

import os
import random

import pyuvm

from env.hash_port import HashRequest
from model.coherent import E, M, set_word
from model.hash_table import DictLines, HashTableModel
from tests import hash_expect as hx
from tests.test_hash_directed import HashTest

TABLE_A = 1
TABLE_B = 2
KEY_A = 0x0A0A_0000_0000_00A1
KEY_B = 0x0B0B_0000_0000_00B1
OWNER = 2
PROBE_TO_DELETE = 30
DELETE_TO_PROBE = 40
RANDOM_TABLE = 3
RANDOM_LOG2 = 6
ROUND_LIMIT = 8000
PAYLOAD_MASK = (1 << 64) - 1


# =============================================================================
# Serial orders within the intervals
# =============================================================================
class Event:
    """A hash operation (accepted and answered at the port) or an L1 store
    to a head it owns, which takes effect in the cycle it is made."""

    def __init__(self, kind, port, accept, answer, opcode=None, table=None, key=0, value=0,
                 line=None, word=0, observed=None):
        self.kind = kind
        self.port = port
        self.accept = accept
        self.answer = answer
        self.opcode = opcode
        self.table = table
        self.key = key
        self.value = value
        self.line = line
        self.word = word
        self.observed = observed

    @classmethod
    def hash_op(cls, request):
        return cls("hash", request.port, request.sent_cycle, request.done_cycle,
                   opcode=request.opcode, table=request.table, key=request.key,
                   value=request.value, observed=(request.result, request.rsp_data))

    @classmethod
    def store(cls, port, line, word, value, cycle):
        return cls("store", port, cycle, cycle, line=line, word=word, value=value)

    def __repr__(self):
        if self.kind == "store":
            return (f"port {self.port} store {self.value:#x} to word {self.word} of "
                    f"{self.line:#x} at cycle {self.accept}")
        name = hx.OP_NAMES[self.opcode]
        result, data = self.observed
        return (f"port {self.port} {name}(table {self.table}, key {self.key:#x}) accepted "
                f"{self.accept}, answered {self.answer}: {hx.RESULT_NAMES[result]} "
                f"payload {data & PAYLOAD_MASK:#x}")


class OrderJudge:
    """Searches the serial orders that place every event within its
    request-to-response interval and, when issue_order is set, keep each
    port's hash operations in issue order, for one that gives every
    response seen. The reference model starts from the lines as they were
    before the first event."""

    def __init__(self, lines, descriptors, bump, banks):
        self.lines = dict(lines)
        self.descriptors = descriptors
        self.bump = dict(bump)
        self.banks = banks

    def fresh_model(self):
        model = HashTableModel(DictLines(default=lambda line: self.lines.get(line, 0)),
                               self.banks)
        for table, desc in enumerate(self.descriptors):
            model.set_descriptor(table, desc, reset_bump=False)
        model.bump = dict(self.bump)
        return model

    @staticmethod
    def must_precede(first, second, issue_order):
        if first.answer < second.accept:
            return True
        return (issue_order and first.kind == second.kind == "hash"
                and first.port == second.port and first.accept < second.accept)

    def apply(self, model, event):
        if event.kind == "store":
            value, poison = model.lines.read(event.line)
            model.lines.write(event.line, set_word(value, event.word, event.value), poison)
            return None
        response = model.hash_op(event.opcode, event.table, event.key, event.value)
        return (response.result, response.data())

    def orders(self, events, issue_order=True, ignore=None):
        """Yields (order, responses) for every order allowed, pruned on the
        first response that differs from the one seen, except for ignore."""
        def extend(placed, model_steps):
            if len(placed) == len(events):
                yield list(placed), dict(model_steps)
                return
            for event in events:
                if event in placed:
                    continue
                if any(other not in placed and other is not event
                       and self.must_precede(other, event, issue_order) for other in events):
                    continue
                model = self.fresh_model()
                for done in placed:
                    self.apply(model, done)
                answer = self.apply(model, event)
                if answer is not None and event is not ignore and answer != event.observed:
                    continue
                placed.append(event)
                model_steps[event] = answer
                yield from extend(placed, model_steps)
                placed.pop()
                del model_steps[event]

        yield from extend([], {})

    def explain(self, events, issue_order=True):
        return next(self.orders(events, issue_order), None)


# =============================================================================
# Base: requests sent outside the acceptance-order judge
# =============================================================================
class PortOrderTest(HashTest):
    """Hash requests here are judged only by OrderJudge, because a store
    made after a request was accepted can be in effect for it."""

    def send_op(self, port, opcode, table, key, value=0, at_cycle=None):
        request = HashRequest(opcode, self.fresh_id(port), table=table, key=key, value=value,
                              at_cycle=at_cycle)
        self.bench.bfms[port].send_hash(request)
        return request

    async def sent(self, request, limit=2000):
        await self.bench.wait_until(lambda: request.sent_cycle is not None, limit,
                                    f"{request} sent")
        return request.sent_cycle

    async def store_at(self, port, line, word, value):
        await self.store(port, line, word, value)
        return Event.store(port, line, word, value, self.bench.cycle)

    async def until_answered(self, trigger, requests, quiet=300):
        """Waits for trigger, or until no request has been answered for a
        while, as when every one left waits for a held-back snoop."""
        bench = self.bench
        count, since = -1, bench.cycle
        while not trigger.done:
            answered = sum(r.done for r in requests)
            if answered != count:
                count, since = answered, bench.cycle
            elif bench.cycle - since > quiet:
                return
            await bench.cycles(1)

    def judge_events(self, what, events):
        for event in sorted(events, key=lambda e: (e.accept, e.port)):
            self.logger.info(f"{what}: {event}")
        judge = OrderJudge(self.snapshot, self.model.descriptors, self.model.bump,
                           self.params.banks)
        if judge.explain(events) is not None:
            return judge, None
        relaxed = judge.explain(events, issue_order=False)
        if relaxed is not None:
            order = "; ".join(repr(event) for event in relaxed[0])
            return judge, (f"{what}: the responses need an order that breaks a port's issue "
                           f"order of hash operations, such as {order}")
        return judge, f"{what}: no serial order within the intervals gives the responses seen"


# =============================================================================
# Directed case
# =============================================================================
@pyuvm.test()
class PortOrderAcrossBanks(PortOrderTest):
    """Table 1 has one head HA in bank 0 holding key A, table 2 one head HB
    in bank 1 holding key B, both with limit 1. Port 2 holds HA Modified
    with payload 2 for A and takes no snoop. Port 0 probes A, and deletes B
    30 cycles later. Port 1 probes B 40 cycles after that. Once port 1 is
    answered, or nothing has been answered for a while, port 2 stores
    payload 3 for A and then takes the Downgrade.
    Port 0's Probe was issued before its Delete, which precedes port 1's
    answer if that is MISS, which precedes the store, so no order that keeps
    port 0's issue order lets the Probe see payload 3."""

    async def body(self):
        p, bench = self.params, self.bench
        head_a = 0x1_0000
        head_b = 0x1_1000 + 1
        self.expect(p.bank_of(head_a) == 0 and p.bank_of(head_b) == 1,
                    "heads not in banks 0 and 1")
        await self.table(TABLE_A, limit=1, log2=0, base=head_a, ovf_base=0x4_0000)
        await self.table(TABLE_B, limit=1, log2=0, base=head_b, ovf_base=0x4_1000)
        self.put(head_a, hx.make_bucket(False, [(0, KEY_A, 1)], version=0x10))
        self.put(head_b, hx.make_bucket(False, [(0, KEY_B, 0xB)], version=0x20))
        word = self.bucket_words(TABLE_A, False, 0)

        # port 2 owns HA with payload 2 and holds back its snoops
        await self.send(OWNER, "RU", head_a, expect=E)
        await self.store(OWNER, head_a, word, 2)
        owner = bench.bfms[OWNER]
        owner.config.snp_stall = 1.0
        self.snapshot = {line: bench.model.value(line) for line in (head_a, head_b)}

        # port 0 Probe then Delete, port 1 Probe
        probe = self.send_op(0, hx.PROBE, TABLE_A, KEY_A)
        delete = self.send_op(0, hx.DELETE, TABLE_B, KEY_B,
                              at_cycle=await self.sent(probe) + PROBE_TO_DELETE)
        reader = self.send_op(1, hx.PROBE, TABLE_B, KEY_B,
                              at_cycle=await self.sent(delete) + DELETE_TO_PROBE)
        # An engine answers snoops without waiting for the block's responses
        # (section 5.7), so port 2 holds its snoop back only until port 1 is
        # answered or nothing has been answered for a while.
        await self.until_answered(reader, [probe, delete, reader])

        # port 2 writes payload 3, then takes the Downgrade
        self.expect(owner.state(head_a) == M and not probe.done,
                    f"port {OWNER} lost HA before port 1 was answered, the case is not reached")
        store = await self.store_at(OWNER, head_a, word, 3)
        owner.config.snp_stall = 0.0
        await self.done([probe, delete, reader], ROUND_LIMIT)

        events = [Event.hash_op(r) for r in (probe, delete, reader)] + [store]
        judge, fault = self.judge_events("port order across banks", events)
        allowed = sorted({answers[events[0]][1] & PAYLOAD_MASK
                          for _, answers in judge.orders(events, ignore=events[0])})
        seen = probe.rsp_data & PAYLOAD_MASK
        self.logger.info(f"port 0's Probe of A saw payload {seen:#x}, the orders allow "
                         f"{[hex(value) for value in allowed]}")
        self.expect(fault is None, f"{fault}; port 0's Probe of A saw payload {seen:#x}, "
                                   f"orders that keep issue order allow "
                                   f"{[hex(value) for value in allowed]}")


# =============================================================================
# Random rounds
# =============================================================================
@pyuvm.test()
class PortOrderRandom(PortOrderTest):
    """Rounds on fresh heads of one table with limit 1: two in one bank and
    one in another. L1s of ports 2 and 3 own some heads, write payloads into
    them and hold back their snoops, then write again once a chosen
    operation has been answered and take their snoops. Ports 0 and 1 send
    Probes, Deletes, UpsertAdds and Inserts to the three chains a few cycles
    apart, in some rounds in the shape of PortOrderAcrossBanks. Each round
    must be explained by a serial order that keeps every port's issue order
    and every request-to-response interval."""

    rounds = 12

    async def body(self):
        p, bench = self.params, self.bench
        rng = random.Random(self.seed * 6007 + 29)
        self.expect(p.ports >= 4, f"the test needs four ports, the build has {p.ports}")
        rounds = int(os.environ.get("IVTB_OPS", self.rounds))
        await self.table(RANDOM_TABLE, limit=1, log2=RANDOM_LOG2, base=0x2_0000,
                         ovf_base=0x5_0000)
        heads = [self.head_line(RANDOM_TABLE, index) for index in range(1 << RANDOM_LOG2)]
        self.fresh = {bank: [h for h in heads if p.bank_of(h) == bank] for bank in range(p.banks)}
        faults = []
        for index in range(rounds):
            fault = await self.round(index, rng)
            if fault:
                faults.append(fault)
                self.logger.error(fault)
        self.expect(not faults, f"{len(faults)} of {rounds} rounds fail: " + " | ".join(faults))

    async def round(self, index, rng):
        p, bench = self.params, self.bench
        near, far = index % 2, (index + 1) % 2
        if not self.fresh[near] or len(self.fresh[near]) < 2 or not self.fresh[far]:
            return None
        lines = [self.fresh[near].pop(0), self.fresh[near].pop(0), self.fresh[far].pop(0)]

        # chains of two keys and a key that is absent
        chains = []
        for line in lines:
            present_a, present_b, absent = self.keys(RANDOM_TABLE, line, 3)
            self.put(line, hx.make_bucket(False, [(0, present_a, rng.getrandbits(16)),
                                                  (1, present_b, rng.getrandbits(16))],
                                          version=rng.getrandbits(32)))
            chains.append((line, [present_a, present_b, absent]))

        # owners write their heads and hold back snoops
        owned = []
        for owner in (2, 3):
            if rng.random() < 0.7:
                line, keys = chains[rng.randrange(len(chains))]
                if any(line == taken for _, taken, _, _ in owned):
                    continue
                slot = rng.randrange(2)
                word = self.bucket_words(RANDOM_TABLE, False, slot)
                await self.send(owner, "RU", line, expect=E)
                await self.store(owner, line, word, rng.getrandbits(16))
                owned.append((owner, line, word, slot))
        for owner, _, _, _ in owned:
            bench.bfms[owner].config.snp_stall = 1.0
        self.snapshot = {line: bench.model.value(line) for line, _ in chains}

        # Half the rounds with an owner take the shape of the failure: port 0
        # probes the owned key, then updates a chain in the other bank, which
        # port 1 then probes, and the owner's second store waits for port 1.
        start = bench.cycle + 5
        requests = []
        triggers = {}
        if owned and rng.random() < 0.5:
            owner, line, word, slot = owned[0]
            keys = next(keys for head, keys in chains if head == line)
            other, other_keys = next((head, keys) for head, keys in chains
                                     if p.bank_of(head) != p.bank_of(line))
            key = rng.choice(other_keys)
            at = start + rng.randrange(1, 40)
            requests.append(self.send_op(0, hx.PROBE, RANDOM_TABLE, keys[slot], at_cycle=start))
            requests.append(self.send_op(0, rng.choice((hx.DELETE, hx.UPSERT_ADD)),
                                         RANDOM_TABLE, key, rng.getrandbits(8) + 1,
                                         at_cycle=at))
            requests.append(self.send_op(1, hx.PROBE, RANDOM_TABLE, key,
                                         at_cycle=at + rng.randrange(10, 60)))
            triggers[owner] = requests[-1]
        for port in (0, 1) if not requests else ():
            at = start + rng.randrange(20)
            for _ in range(rng.randint(2, 3)):
                line, keys = rng.choice(chains)
                opcode = rng.choice((hx.PROBE, hx.PROBE, hx.DELETE, hx.UPSERT_ADD, hx.INSERT))
                requests.append(self.send_op(port, opcode, RANDOM_TABLE, rng.choice(keys),
                                             rng.getrandbits(8) + 1, at_cycle=at))
                at += rng.randrange(1, 50)

        # second stores once a chosen operation is answered, then the snoops
        events = []
        for owner, line, word, _ in owned:
            trigger = triggers.get(owner) or rng.choice(requests)
            await self.until_answered(trigger, requests)
            if bench.bfms[owner].state(line) in (E, M):
                events.append(await self.store_at(owner, line, word, rng.getrandbits(16)))
            await bench.cycles(rng.randrange(40))
            bench.bfms[owner].config.snp_stall = 0.0
        await self.done(requests, ROUND_LIMIT)

        events += [Event.hash_op(r) for r in requests]
        _, fault = self.judge_events(f"round {index}", events)
        await bench.cycles(20)
        return fault
