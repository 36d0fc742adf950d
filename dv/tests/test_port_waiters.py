# -----------------------------------------------------------------------------
# test_port_waiters.py : hash operations behind another port's waiting operation
# -----------------------------------------------------------------------------

import random

import pyuvm

from env.hash_port import HashBfm, HashRequest
from env.l1_bfm import BfmConfig
from model import registers as regs
from model.coherent import E, I, M
from model.hash_table import OP_UNPIN, RES_ERROR, RES_HIT, RES_OK, atomic_effect
from model.pin_table import PIN_NONE, PIN_PINNED, PIN_STATUS_NAMES
from tests import hash_expect as hx
from tests.test_hash_directed import HeldReads
from tests.test_hash_order import ReadBack
from tests.test_port_order import Event, OrderJudge, PortOrderTest

TABLE_X = 1
TABLE_Y = 2
TABLE_E = 3
TABLE_T = 4
TABLE_L = 5
BASES = {TABLE_X: 0x1_0000, TABLE_Y: 0x1_1000, TABLE_E: 0x1_2000, TABLE_T: 0x1_3000,
         TABLE_L: 0x1_4000}
OVERFLOW = {TABLE_X: 0x4_0000, TABLE_Y: 0x4_1000, TABLE_E: 0x4_2000, TABLE_T: 0x4_3000,
            TABLE_L: 0x4_4000}
LOG2_HEADS = 7
REGION_PER_BANK = 24
OWNER = 2
OBSERVER = 3
SNOOP_DELAY = 300
STORE_MARGIN = 10
ROUND_LIMIT = 8000
PAYLOAD_MASK = (1 << 64) - 1
LATER_PAYLOAD = 5
ATOMIC_DELTA = 100
HOST_PAYLOAD = 0x77
HOST_ID = 3
QUOTA = 8


# =============================================================================
# Events and the serial-order judge
# =============================================================================
class WaiterEvent(Event):
    """Event with the pin status of a flagged Probe, an atomic to one word or a
    full-line host write."""

    def __init__(self, kind, port, accept, answer, pin=0, atomic_op=0, compare=0, **fields):
        super().__init__(kind, port, accept, answer, **fields)
        self.pin = pin
        self.atomic_op = atomic_op
        self.compare = compare

    @classmethod
    def hash_op(cls, request):
        observed = (request.result, request.rsp_data)
        if request.pin:
            observed += (request.pin_status,)
        return cls("hash", request.port, request.sent_cycle, request.done_cycle,
                   pin=request.pin, opcode=request.opcode, table=request.table,
                   key=request.key, value=request.value, observed=observed)

    @classmethod
    def atomic(cls, request):
        return cls("atomic", request.port, request.sent_cycle, request.done_cycle,
                   atomic_op=request.atomic_op, compare=request.compare,
                   line=request.addr >> 6, word=(request.addr >> 3) & 7,
                   value=request.operand, observed=(request.result, request.rsp_data))

    @classmethod
    def host_write(cls, line, image, start, end):
        return cls("host", -1, start, end, line=line, value=image)

    def __repr__(self):
        if self.kind == "atomic":
            result, data = self.observed
            return (f"port {self.port} atomic op {self.atomic_op} operand {self.value:#x} on "
                    f"word {self.word} of {self.line:#x} accepted {self.accept}, answered "
                    f"{self.answer}: {hx.RESULT_NAMES[result]} old value {data:#x}")
        if self.kind == "host":
            return (f"host write of line {self.line:#x} with address accepted {self.accept}, "
                    f"answered {self.answer}")
        if self.kind == "hash" and self.pin:
            result, data, status = self.observed
            return (f"port {self.port} flagged {hx.OP_NAMES[self.opcode]}(table {self.table}, "
                    f"key {self.key:#x}) accepted {self.accept}, answered {self.answer}: "
                    f"{hx.RESULT_NAMES[result]} payload {data & PAYLOAD_MASK:#x}, "
                    f"{PIN_STATUS_NAMES[status]}")
        return super().__repr__()


class WaiterJudge(OrderJudge):
    """OrderJudge that also applies atomics and host writes, judges the pin
    status of a flagged Probe (PINNED on HIT, with quotas left roomy) and
    asks that the order also leave the lines and bump pointers read back."""

    def apply(self, model, event):
        if event.kind == "atomic":
            effect = atomic_effect(model.lines.read, event.line << 6 | event.word << 3,
                                   event.atomic_op, event.value, event.compare)
            model.commit(effect)
            return (effect.response.result, effect.response.data(atomic=True))
        if event.kind == "host":
            model.lines.write(event.line, event.value, 0)
            return None
        answer = super().apply(model, event)
        if event.kind == "hash" and getattr(event, "pin", 0):
            answer += (PIN_PINNED if answer[0] == RES_HIT else PIN_NONE,)
        return answer

    def replay(self, order):
        model = self.fresh_model()
        for event in order:
            self.apply(model, event)
        return model

    @staticmethod
    def differences(model, final, bump):
        wrong = []
        for line, seen in sorted(final.items()):
            expected = model.lines.read(line)
            if expected != seen:
                wrong.append(f"line {line:#x} model {expected[0]:#x}, read {seen[0]:#x}")
        for (bank, table), seen in sorted(bump.items()):
            expected = model.bump_pointer(bank, table)
            if expected != seen:
                wrong.append(f"bank {bank} table {table} pointer model {expected:#x}, "
                             f"read {seen:#x}")
        return wrong

    def witness(self, events, final, bump, issue_order=True):
        """The first allowed order that gives every response and leaves the
        lines and pointers read back, with its model, or None."""
        for order, _ in self.orders(events, issue_order):
            model = self.replay(order)
            if not self.differences(model, final, bump):
                return order, model
        return None


class HostWrite:
    """A host write already answered, with its address and response cycles."""

    done = True

    def __init__(self, line, image, accept, answer):
        self.line = line
        self.image = image
        self.accept = accept
        self.answer = answer


class FlagBfm(HashBfm):
    """Keeps the pin status of a flagged Probe in request.pin_status; every
    other field is checked as for any hash operation."""

    def _response_beat(self, cycle, sig):
        request = self.raw_outstanding.get(sig["rsp_id"])
        if isinstance(request, HashRequest) and request.pin and self.rsp_current is None:
            request.pin_status = sig["rsp_pin_status"]
            sig = dict(sig, rsp_pin_status=PIN_NONE)
        super()._response_beat(cycle, sig)


# =============================================================================
# Base: rounds on fresh chains over a sweep of gaps
# =============================================================================
class WaiterTest(PortOrderTest):
    """Rounds on fresh heads, one per entry of sweep. Each round is judged
    by a search over serial orders that keep every request-to-response
    interval and each port's issue order, and must also leave the lines read
    back. At least one round must reach the case."""

    sweep = ()

    def configure(self, bench):
        super().configure(bench)
        bench.bfms = [FlagBfm(port, bench.model, BfmConfig(),
                              random.Random(bench.rng.getrandbits(32)), bench.fail,
                              listener=bench) for port in range(self.params.ports)]
        self.reader = ReadBack(bench.fail)

    async def body(self):
        p = self.params
        self.expect(p.ports >= 4, f"the test needs four ports, the build has {p.ports}")
        self.fresh = {}
        await self.tables()
        faults, reached, missed = [], [], []
        for index, gaps in enumerate(self.sweep):
            self.snapshot = {}
            self.start_bump = dict(self.model.bump)
            reach, fault = await self.round(index, gaps)
            if fault:
                faults.append(fault)
                self.logger.error(fault)
            if reach is None:
                reached.append(index)
            else:
                missed.append(f"round {index} (gaps {gaps}): {reach}")
                self.logger.info(f"round {index} did not reach the case: {reach}")
        self.logger.info(f"rounds {reached} of {len(self.sweep)} reached the case")
        self.expect(not faults, f"{len(faults)} of {len(self.sweep)} rounds fail: "
                                + " | ".join(faults))
        self.expect(reached, "no round reached the case: " + " | ".join(missed))

    async def tables(self):
        raise NotImplementedError

    async def round(self, index, gaps):
        raise NotImplementedError

    # -------------------------------------------------------------------------
    # Chains
    # -------------------------------------------------------------------------
    async def add_table(self, table, limit=1):
        await self.table(table, limit=limit, log2=LOG2_HEADS, base=BASES[table],
                         ovf_base=OVERFLOW[table], ovf_lines=REGION_PER_BANK * self.params.banks)

    def fresh_head(self, table, bank):
        heads = self.fresh.get((table, bank))
        if heads is None:
            desc = self.model.descriptors[table]
            heads = [desc.head_of_index(index) for index in range(desc.buckets)
                     if self.params.bank_of(desc.head_of_index(index)) == bank]
            self.fresh[(table, bank)] = heads
        self.expect(heads, f"table {table} has no fresh head left in bank {bank}")
        return heads.pop(0)

    def bucket(self, line, entries, next_line=0, version=0):
        """Writes a bucket into card memory, entries (key, payload) from slot 0."""
        self.put(line, hx.make_bucket(False, [(slot, key, payload) for slot, (key, payload)
                                              in enumerate(entries)],
                                      next_addr=next_line << 6, version=version))

    def keep(self, *lines):
        """Values of the round's lines before its first event."""
        for line in lines:
            self.snapshot[line] = self.bench.model.value(line)

    async def owned_chain(self, index):
        """Chain Y in bank 1 with key y, held Modified by the owner with a
        stored payload; the owner then answers snoops late."""
        head = self.fresh_head(TABLE_Y, 1)
        key = self.keys(TABLE_Y, head, 1)[0]
        self.bucket(head, [(key, 0x7100 + index)], version=0x100 + index)
        word = self.bucket_words(TABLE_Y, False, 0)
        await self.send(OWNER, "RU", head, expect=E)
        await self.store(OWNER, head, word, 0x7200 + index)
        self.bench.bfms[OWNER].config.snoop_delay = (SNOOP_DELAY, SNOOP_DELAY)
        return {"head": head, "key": key, "word": word, "late": 0x7300 + index}

    async def resident_chain(self, table, bank, index, payload):
        """A single-bucket chain with one key, made resident by a Probe so
        that no L1 holds it."""
        head = self.fresh_head(table, bank)
        key, other = self.keys(table, head, 2)
        self.bucket(head, [(other, 0x6000 + index), (key, payload)], version=0x200 + index)
        await self.run(OBSERVER, hx.PROBE, table, key)
        return head, key

    def issue(self, port, opcode, table=0, key=0, value=0, at=None, pin=0):
        request = HashRequest(opcode, self.fresh_id(port), table=table, key=key, value=value,
                              pin=pin, at_cycle=at)
        self.bench.bfms[port].send_hash(request)
        return request

    def issue_line(self, port, opcode, addr, atomic_op=0, operand=0):
        request = HashRequest(opcode, self.fresh_id(port), addr=addr, atomic_op=atomic_op,
                              operand=operand)
        self.bench.bfms[port].send_hash(request)
        return request

    # -------------------------------------------------------------------------
    # End of a round
    # -------------------------------------------------------------------------
    async def late_store(self, owned):
        """The owner's second store, made only while it still holds Y
        Modified and its answer to the Downgrade is not about to be made."""
        bench = self.bench
        owner = bench.bfms[OWNER]
        line = owned["head"]
        due = [snoop[0] for snoop in owner.snoops if snoop[2] == line]
        answering = owner.answer is not None and owner.answer[0] == line
        if owner.state(line) != M or answering or \
                any(cycle <= bench.cycle + STORE_MARGIN for cycle in due):
            return None
        return await self.store_at(OWNER, line, owned["word"], owned["late"])

    async def read_back(self, lines):
        """(value, poison) of each line: the copy of an L1 that holds it, or
        a ReadShared from a port that holds nothing, then an Evict."""
        bench = self.bench
        values = {}
        for line in lines:
            holder = next((b for b in bench.bfms if b.state(line) != I
                           and line not in b.line_busy), None)
            if holder is not None:
                values[line] = (holder.data(line), 0)
            else:
                values[line] = await self.reader.fetch(self, line)
        return values

    async def close_round(self, what, requests, observer, owned, lines, bump=None):
        """Waits for the observer, lets the owner store, waits for every
        request, reads the lines back and judges the round."""
        bench = self.bench
        await self.done([observer], ROUND_LIMIT)
        store = await self.late_store(owned)
        await self.done(requests, ROUND_LIMIT)
        bench.bfms[OWNER].config.snoop_delay = (0, 0)
        await bench.wait_until(lambda: bench.bfms[OWNER].idle(), ROUND_LIMIT,
                               f"port {OWNER} answered its snoops")
        events = [WaiterEvent.hash_op(request) for request in requests]
        if store is not None:
            events.append(store)

        final = await self.read_back(lines)
        pointers = {}
        for bank, table in bump or ():
            pointers[(bank, table)] = await self.bump(bank, table)
        await self.send(OWNER, "EV", owned["head"])
        return final, self.judge_round(what, events, final, pointers)

    def judge_round(self, what, events, final, bump):
        for event in sorted(events, key=lambda e: (e.accept, e.port)):
            self.logger.info(f"{what}: {event}")
        judge = WaiterJudge(self.snapshot, self.model.descriptors, self.start_bump,
                            self.params.banks)
        found = judge.witness(events, final, bump)
        if found is not None:
            self.logger.info(f"{what}: fits the order " + "; ".join(
                f"port {e.port} {hx.OP_NAMES[e.opcode]}" if e.kind == "hash" else
                f"port {e.port} {e.kind}" for e in found[0]))
            return None
        answered = judge.explain(events)
        left = ""
        if answered is not None:
            wrong = judge.differences(judge.replay(answered[0]), final, bump)
            left = (f"; orders that keep issue order give the responses, but leave "
                    f"{'; '.join(wrong)}")
        relaxed = judge.witness(events, final, bump, issue_order=False)
        if relaxed is not None:
            order = "; ".join(repr(event) for event in relaxed[0])
            return (f"{what}: the responses and the lines read back need an order that breaks "
                    f"a port's issue order of hash operations, such as {order}{left}")
        return (f"{what}: no serial order within the intervals gives the responses and the "
                f"lines read back{left}")

    @staticmethod
    def first_unmet(conditions):
        """None when every (holds, text) condition holds, else the first text."""
        return next((text for holds, text in conditions if not holds), None)


# =============================================================================
# H-1: an operation behind another port's waiter on one chain
# =============================================================================
class WaiterShape(WaiterTest):
    """Port 1 probes y, whose head port 2 holds Modified and answers snoops
    300 cycles late, and then sends an operation to bank 0 that waits for
    that Probe. Port 0 sends an operation that meets port 1's waiter in bank
    0, then deletes e in another bank, and port 3 probes e. Once port 3 is
    answered, port 2 stores a new payload for y if it still owns the head,
    and then answers the Downgrade. When port 3 saw the Delete and port 0's
    first operation saw port 1's waiter, the store comes after all of port
    1's operations in every allowed order, so the Probe of y must not return
    it. A round reaches the case when each operation of the chain was
    accepted before the one it meets was answered."""

    sweep = ((10, 10, 10, 15), (10, 10, 5, 15), (10, 10, 3, 10), (10, 10, 1, 15),
             (5, 5, 1, 5), (10, 3, 2, 20))

    def e_bank(self):
        return 2 if self.params.banks > 2 else 1

    async def tables(self):
        await self.add_table(TABLE_X)
        await self.add_table(TABLE_Y)
        await self.add_table(TABLE_E)

    async def shared_chains(self, index):
        owned = await self.owned_chain(index)
        head_e, key_e = await self.resident_chain(TABLE_E, self.e_bank(), index, 0x4E00 + index)
        return owned, head_e, key_e

    def outer(self, owned, head_e, key_e, gaps, waiter, first):
        """Port 1's Probe of y, then waiter(at) for port 1's next operations
        and first(at) for port 0's first one, then port 0's Delete of e and
        port 3's Probe of e. Returns the requests in issue order."""
        to_waiter, to_first, to_delete, to_observer = gaps
        start = self.bench.cycle + 5
        probe_y = self.issue(1, hx.PROBE, TABLE_Y, owned["key"], at=start)
        waiters = waiter(start + to_waiter)
        firsts = first(start + to_waiter + to_first)
        at = start + to_waiter + to_first + to_delete
        delete_e = self.issue(0, hx.DELETE, TABLE_E, key_e, at=at)
        probe_e = self.issue(OBSERVER, hx.PROBE, TABLE_E, key_e, at=at + to_observer)
        return probe_y, waiters, firsts, delete_e, probe_e

    def shape_reach(self, probe_y, waiter, first, delete_e, probe_e):
        return self.first_unmet([
            (waiter.sent_cycle < probe_y.done_cycle,
             f"port 1's waiter was accepted at cycle {waiter.sent_cycle}, after its Probe of "
             f"y was answered at cycle {probe_y.done_cycle}"),
            (first.sent_cycle < waiter.done_cycle,
             f"port 1's waiter was answered at cycle {waiter.done_cycle}, before port 0's "
             f"first operation was accepted at cycle {first.sent_cycle}"),
            (delete_e.sent_cycle < first.done_cycle,
             f"port 0's first operation was answered at cycle {first.done_cycle}, before its "
             f"Delete of e was accepted at cycle {delete_e.sent_cycle}"),
            (probe_e.sent_cycle < probe_y.done_cycle,
             f"port 3's Probe of e was accepted at cycle {probe_e.sent_cycle}, after port 1's "
             f"Probe of y was answered at cycle {probe_y.done_cycle}"),
        ])

    def log_probe(self, what, probe_y, owned):
        payload = probe_y.rsp_data & PAYLOAD_MASK
        self.logger.info(f"{what}: port 1's Probe of y returned {payload:#x} "
                         f"({'the late store' if payload == owned['late'] else 'before it'})")


@pyuvm.test()
class PortOrderWaiterChain(WaiterShape):
    """Chain X (limit 1, key x present, resident, no L1 copy) in bank 0, with
    no owner or open read in bank 0. Port 1 probes y and deletes x about 10
    cycles later, which must wait for its Probe. Port 0 probes x about 10
    cycles after that, deletes e a few cycles later, and port 3 probes e.
    Key e is in a resident head of bank 2, and of bank 1 (Y's bank) on
    two-bank builds, so that the Delete is in a bank other than X's as in
    the review's case. The small build reaches the same outcome with e in
    bank 0. The rounds sweep the gaps."""

    async def round(self, index, gaps):
        owned, head_e, key_e = await self.shared_chains(index)
        head_x, key_x = await self.resident_chain(TABLE_X, 0, index, 0x5800 + index)
        self.keep(owned["head"], head_e, head_x)

        probe_y, (delete_x,), (probe_x,), delete_e, probe_e = self.outer(
            owned, head_e, key_e, gaps,
            lambda at: (self.issue(1, hx.DELETE, TABLE_X, key_x, at=at),),
            lambda at: (self.issue(0, hx.PROBE, TABLE_X, key_x, at=at),))
        requests = [probe_y, delete_x, probe_x, delete_e, probe_e]
        what = f"round {index}, gaps {gaps}"
        _, fault = await self.close_round(what, requests, probe_e, owned,
                                          [owned["head"], head_x, head_e])
        self.log_probe(what, probe_y, owned)
        return self.shape_reach(probe_y, delete_x, probe_x, delete_e, probe_e), fault


@pyuvm.test()
class PortOrderWaiterInsert(WaiterShape):
    """The insert form. Table T (limit 2, overflow region with room) has two
    full heads A and B in bank 0. Port 1 probes y, then inserts a new key
    into A, which needs an overflow line and must wait for its Probe. Port 0
    inserts a new key into B, which also needs one, then deletes e, and port
    3 probes e. Which line each Insert took is read back from the heads'
    NEXT pointers and the region, and the bank's pointer over the register
    bus, and the serial order must give those too. Bank 0's pointer of T is
    written to a fresh line before every round."""

    async def tables(self):
        await super().tables()
        await self.add_table(TABLE_T, limit=2)

    async def round(self, index, gaps):
        p = self.params
        owned, head_e, key_e = await self.shared_chains(index)

        # two full heads of T, resident
        desc = self.model.descriptors[TABLE_T]
        heads = [self.fresh_head(TABLE_T, 0) for _ in range(2)]
        news = []
        for position, head in enumerate(heads):
            keys = self.keys(TABLE_T, head, desc.slots + 1)
            self.bucket(head, [(key, 0x3000 + 16 * index + slot) for slot, key
                               in enumerate(keys[:desc.slots])],
                        version=0x300 + 2 * index + position)
            news.append(keys[-1])
        await self.run(OBSERVER, hx.PROBE, TABLE_T, news[0])
        await self.run(OBSERVER, hx.PROBE, TABLE_T, news[1])

        # bank 0's pointer of T on two fresh lines
        first_line = desc.bump_start(0, p.banks) + 2 * p.banks * index
        lines = [first_line, first_line + p.banks]
        self.expect(lines[-1] < desc.region_end(), "table T's region has no room left")
        addr = first_line << 6
        await self.apb.write(regs.bump_lo(0, TABLE_T), addr & 0xFFFF_FFFF)
        await self.apb.write(regs.bump_hi(0, TABLE_T), addr >> 32)
        await self.bench.cycles(20)
        pointer = await self.bump(0, TABLE_T)
        self.expect(pointer == first_line, f"bank 0 pointer of table {TABLE_T} reads "
                                           f"{pointer:#x} after writing {first_line:#x}")
        self.start_bump[(0, TABLE_T)] = first_line
        self.keep(owned["head"], head_e, *heads, *lines)


        probe_y, (insert_a,), (insert_b,), delete_e, probe_e = self.outer(
            owned, head_e, key_e, gaps,
            lambda at: (self.issue(1, hx.INSERT, TABLE_T, news[0], 0xA000 + index, at=at),),
            lambda at: (self.issue(0, hx.INSERT, TABLE_T, news[1], 0xB000 + index, at=at),))
        requests = [probe_y, insert_a, insert_b, delete_e, probe_e]
        what = f"round {index}, gaps {gaps}"
        final, fault = await self.close_round(what, requests, probe_e, owned,
                                              [owned["head"], head_e, *heads, *lines],
                                              bump=[(0, TABLE_T)])
        links = [hx.field(final[head][0], 0, 5) >> 6 for head in heads]
        self.logger.info(f"{what}: head A links line {links[0]:#x}, head B line "
                         f"{links[1]:#x}, of {lines[0]:#x} and {lines[1]:#x}")
        self.log_probe(what, probe_y, owned)
        return self.shape_reach(probe_y, insert_a, insert_b, delete_e, probe_e), fault


@pyuvm.test()
class PortOrderWaiterPin(WaiterShape):
    """H-5, a flagged Probe that waits for its port. Port 1 probes y, then
    probes x with the pin flag and deletes x, both waiting for its Probe of
    y. Port 0 probes x with the pin flag behind them, so its answer (HIT and
    PINNED, or MISS and NONE) shows whether it took effect after port 1's
    Delete, then deletes e, and port 3 probes e. Quotas are roomy, so a
    flagged Probe pins on every HIT. Every pin is removed at the end of the
    round, and one more UNPIN must answer ERROR."""

    async def tables(self):
        await super().tables()
        for port in range(self.params.ports):
            await self.apb.write(regs.quota(port), QUOTA)

    async def round(self, index, gaps):
        owned, head_e, key_e = await self.shared_chains(index)
        head_x, key_x = await self.resident_chain(TABLE_X, 0, index, 0x5800 + index)
        self.keep(owned["head"], head_e, head_x)

        def waiter(at):
            return (self.issue(1, hx.PROBE, TABLE_X, key_x, at=at, pin=1),
                    self.issue(1, hx.DELETE, TABLE_X, key_x, at=at + 1))

        probe_y, (flag_1, delete_x), (flag_0,), delete_e, probe_e = self.outer(
            owned, head_e, key_e, gaps, waiter,
            lambda at: (self.issue(0, hx.PROBE, TABLE_X, key_x, at=at, pin=1),))
        requests = [probe_y, flag_1, delete_x, flag_0, delete_e, probe_e]
        what = f"round {index}, gaps {gaps}"
        _, fault = await self.close_round(what, requests, probe_e, owned,
                                          [owned["head"], head_x, head_e])
        self.log_probe(what, probe_y, owned)

        # every pin reported, then one UNPIN too many
        await self.unpin_all(what, head_x, [flag_1, flag_0])
        return self.shape_reach(probe_y, delete_x, flag_0, delete_e, probe_e), fault

    async def unpin_all(self, what, line, flagged):
        for request in flagged:
            if request.pin_status != PIN_PINNED:
                continue
            unpin = self.issue_line(request.port, OP_UNPIN, line << 6)
            await self.done([unpin])
            self.expect(unpin.result == RES_OK,
                        f"{what}: UNPIN of {line:#x} from port {request.port}, whose flagged "
                        f"Probe answered PINNED, answered {unpin.result}")
        self.events.append((regs.UNPIN_UNPINNED, line))
        self.allow_errors()
        extra = self.issue_line(0, OP_UNPIN, line << 6)
        await self.done([extra])
        self.expect(extra.result == RES_ERROR,
                    f"{what}: UNPIN of {line:#x} after every pin was removed answered "
                    f"{extra.result}, so the line kept a reference")
        await self.check_log(f"{what}, UNPIN of an unpinned line")


# =============================================================================
# H-2: a walk's later bucket written after the port's younger operation
# =============================================================================
@pyuvm.test()
class PortOrderLaterBucket(WaiterTest):
    """Chain X (limit 2) in bank 0 with its head not cached and its first
    overflow bucket B1 resident, holding x with payload 5. Port 0 probes x,
    and deletes e (a resident head in bank 1) one cycle later. Port 3
    probes e about 20 cycles after that. Once port 3 is answered, port 4
    (port 2 on four-port builds) adds 100 to x's payload word in B1 with an
    atomic. If port 3 saw the Delete, port 0's Probe took effect before the
    atomic was sent, so it must not return 105. The head's fill is held for
    a number of cycles that the rounds sweep with the gap."""

    sweep = ((20, 0), (20, 40), (20, 150), (5, 150), (40, 300))

    async def tables(self):
        await self.add_table(TABLE_L, limit=2)
        await self.add_table(TABLE_E)
        self.held = HeldReads(self.bench)

    def writer_port(self):
        return 4 if self.params.ports > 4 else 2

    async def round(self, index, gaps):
        p, bench = self.params, self.bench
        to_observer, hold = gaps
        desc = self.model.descriptors[TABLE_L]
        # head not cached, B1 resident with no L1 copy
        head_e, key_e = await self.resident_chain(TABLE_E, 1, index, 0x4E00 + index)
        head = self.fresh_head(TABLE_L, 0)
        later = desc.bump_start(0, p.banks) + p.banks * index
        other, key_x = self.keys(TABLE_L, head, 2)
        self.bucket(head, [(other, 0x6100 + index)], next_line=later, version=0x400 + index)
        self.bucket(later, [(key_x, LATER_PAYLOAD)], version=0x500 + index)
        await self.send(1, "RS", later)
        await self.send(1, "EV", later)
        self.keep(head, later, head_e)

        # the head's fill held, then the Probe, the Delete and the observer
        start = bench.cycle + 5
        self.held.hold(head, start + hold)
        probe_x = self.issue(0, hx.PROBE, TABLE_L, key_x, at=start)
        delete_e = self.issue(0, hx.DELETE, TABLE_E, key_e, at=start + 1)
        probe_e = self.issue(OBSERVER, hx.PROBE, TABLE_E, key_e, at=start + 1 + to_observer)
        requests = [probe_x, delete_e, probe_e]
        what = f"round {index}, gaps {gaps}"

        await self.done([probe_e], ROUND_LIMIT)
        write = await self.write_later(later, key_x, index)
        await self.done(requests + [write], ROUND_LIMIT)
        await bench.wait_until(lambda: not self.held.releases, ROUND_LIMIT,
                               "head fill released")
        events = [WaiterEvent.hash_op(request) for request in requests]
        events.append(self.write_event(write))

        final = await self.read_back([head, later, head_e])
        fault = self.judge_round(what, events, final, {})
        seen = probe_x.rsp_data & PAYLOAD_MASK
        self.logger.info(f"{what}: port 0's Probe of x returned {seen:#x}, port 3's Probe of "
                         f"e {hx.RESULT_NAMES[probe_e.result]}")
        reach = self.first_unmet([
            (probe_e.sent_cycle < probe_x.done_cycle,
             f"port 0's Probe of x was answered at cycle {probe_x.done_cycle}, before port 3's "
             f"Probe of e was accepted at cycle {probe_e.sent_cycle}"),
        ])
        return reach, fault

    async def write_later(self, later, key_x, index):
        word = self.bucket_words(TABLE_L, False, 0)
        return self.issue_line(self.writer_port(), hx.ATOMIC, later << 6 | word << 3, hx.ADD,
                               ATOMIC_DELTA)

    def write_event(self, write):
        return WaiterEvent.atomic(write)


@pyuvm.test()
class PortOrderLaterBucketHost(PortOrderLaterBucket):
    """PortOrderLaterBucket with B1 rewritten by a full-line host write once
    port 3 is answered: the same bucket with x's payload 0x77 and a new
    version. If port 3 saw the Delete, port 0's Probe must not return 0x77."""

    host_port = True

    def configure(self, bench):
        super().configure(bench)
        self.host_writes = {}
        bench.host_monitor.watchers.append(self.host_done)

    def host_done(self, kind, burst, cycle):
        if kind == "write":
            for line in burst.lines:
                self.host_writes[line] = (burst.cycle, cycle)

    async def write_later(self, later, key_x, index):
        image = hx.make_bucket(False, [(0, key_x, HOST_PAYLOAD)], version=0x600 + index)
        resp = await self.bench.host.write(later << 6, image.to_bytes(64, "little"), HOST_ID)
        self.expect(resp == 0, f"host write of line {later:#x} answered {resp}")
        self.expect(later in self.host_writes, f"the host monitor saw no write of {later:#x}")
        return HostWrite(later, image, *self.host_writes.pop(later))

    def write_event(self, write):
        return WaiterEvent.host_write(write.line, write.image, write.accept, write.answer)
