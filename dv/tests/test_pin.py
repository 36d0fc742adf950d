# -----------------------------------------------------------------------------
# test_pin.py : PIN, UNPIN, pin flags and quotas at the top level
# -----------------------------------------------------------------------------

import random

import pyuvm

from env.apb import ApbRegisters
from env import coverage
from env.l1_bfm import HashOp, L1Op, PinOp
from env.pin_check import PinChecker
from env.traffic import HashTraffic, RandomTraffic
from model import registers as regs
from model.coherent import E, I, S
from model.hash_table import (ATOMIC_ADD, OP_ATOMIC, OP_DELETE, OP_INSERT, OP_PROBE,
                              OP_UPSERT_ADD, RES_HIT, RES_MISS, Bucket, CardLines, DictLines,
                              HashTableModel)
from model.pin_table import (PIN_NONE, PIN_PINNED, PIN_REFUSED, QUOTA, SATURATED, SET_LIMIT,
                             TABLE_ENTRIES, TABLE_FULL)
from tests import test_hash
from tests.test_hash import HashTest, RandomHash
from tests.test_top import RandomBase, env_int, hold_reads, set_lines

QUOTA_MAX = 0xFFFF


class PinTest(HashTest):
    """Directed pin test: registers over APB, the pin checker on every
    request, and at the end every reference removed one UNPIN at a time and
    the UNPIN error counters compared with the model."""

    max_cycles = 200_000

    def configure(self, bench):
        self.checker = PinChecker(bench)
        self.start_memory_log()

    async def body(self):
        await self.first_credits()
        await self.pin_body()
        await self.finish()

    async def pin_body(self):
        raise NotImplementedError

    async def finish(self):
        await self.bench.drain(self.drain_limit)
        released = await self.checker.release_all()
        await self.checker.check_error_counts(self.apb)
        self.logger.info(f"{self.checker.model.pins} pins, {self.checker.model.unpins} unpins, "
                         f"{released} lines released, refusals {self.checker.model.refusals}")

    # -------------------------------------------------------------------------
    # Helpers
    # -------------------------------------------------------------------------
    async def quota(self, port, value):
        await self.checker.write_quota(self.apb, port, value)

    async def quotas(self, value):
        for port in range(self.params.ports):
            await self.quota(port, value)

    async def pin(self, port, line, cause=None, wait=True):
        op = await self.checker.send(port, "PIN", line, wait=wait)
        if wait:
            self.expect_cause(op, cause)
        return op

    async def unpin(self, port, line, error=None, wait=True):
        op = await self.checker.send(port, "UNPIN", line, wait=wait)
        if wait:
            seen = op.request.pin_expect.error
            self.expect(seen == error, f"{op} from port {port}: model gives error code "
                                       f"{seen}, the test meant {error}")
        return op

    def expect_cause(self, op, cause):
        seen = op.request.pin_expect.cause
        self.expect(seen == cause, f"{op.kind} of {op.line:#x}: model gives refusal "
                                   f"{seen}, the test meant {cause}")

    async def read(self, port, kind, line, pin=0, expect=None, wait=True):
        op = L1Op(kind, line, pin=pin, expect_state=expect)
        self.bench.bfms[port].enqueue(op)
        if wait:
            await self.wait_op(op, 20_000)
        return op

    async def churn_set(self, bank, set_index, first_tag, count=None):
        """Reads and drops lines of one set until every unpinned way has been
        a victim at least twice."""
        p = self.params
        count = 2 * p.ways if count is None else count
        for index, line in enumerate(set_lines(p, bank, set_index, count, first_tag)):
            port = index % p.ports
            await self.send(port, "RS", line)
            await self.send(port, "EV", line)

    async def at_offsets(self, plan, wait=True):
        """Enqueues (offset, port, op) items so that each is driven in cycle
        start + offset, start being a few cycles ahead, and returns the ops in
        plan order, answered when wait is set."""
        bench = self.bench
        start = bench.cycle + 3 - min(offset for offset, _, _ in plan)
        pending = list(plan)

        def release(cycle):
            for item in [i for i in pending if start + i[0] == cycle + 1]:
                bench.bfms[item[1]].enqueue(item[2])
                pending.remove(item)

        bench.cycle_hooks.append(release)
        await bench.wait_until(lambda: not pending, 100, "scheduled requests queued")
        bench.cycle_hooks.remove(release)
        for _, _, op in plan if wait else ():
            await self.wait_op(op, 20_000)
        return [op for _, _, op in plan]

    def reader_of(self, line):
        return next(b.port for b in self.bench.bfms
                    if b.state(line) == I and line not in b.line_busy)


# =============================================================================
# PIN of a resident and of a missing line
# =============================================================================
@pyuvm.test()
class PinHitMiss(PinTest):
    """PIN of a resident line reads no memory, PIN of a missing line reads it
    once. Both stay through two rounds of misses to their sets, and a
    ReadShared of each from a port that holds nothing is granted S."""

    async def pin_body(self):
        p = self.params
        await self.quotas(8)
        resident, missing = p.line_at(0, 3, 1), p.line_at(1 % p.banks, 3, 1)
        await self.send(1, "RS", resident)
        await self.send(1, "EV", resident)
        reads = self.reads_of(resident)
        await self.pin(0, resident)
        self.expect(self.reads_of(resident) == reads, "PIN of a resident line read memory")
        await self.pin(2 % p.ports, missing)
        self.expect(self.reads_of(missing) == 1,
                    f"PIN of a missing line read it {self.reads_of(missing)} times")
        await self.pin(0, resident)
        self.expect(self.checker.model.count(resident) == 2, "model count of the resident line")

        await self.churn_set(0, 3, 10)
        await self.churn_set(1 % p.banks, 3, 10)
        await self.read(3 % p.ports, "RS", resident, expect=S)
        await self.read(1, "RS", missing, expect=S)
        await self.send(3 % p.ports, "EV", resident)
        await self.send(1, "EV", missing)


# =============================================================================
# Refusals
# =============================================================================
@pyuvm.test()
class PinSetLimit(PinTest):
    """A set takes NUM_WAYS - 2 pinned lines; a PIN and a pin flag of a
    further line are refused, while a pinned line of the set takes more
    references. Misses to the set still find the two free ways."""

    async def pin_body(self):
        p = self.params
        await self.quotas(64)
        lines = set_lines(p, 0, 7, p.ways)
        for index, line in enumerate(lines[:p.ways - 2]):
            await self.pin(index % p.ports, line)
        await self.pin(1, lines[p.ways - 2], cause=SET_LIMIT)
        read = await self.read(2 % p.ports, "RS", lines[p.ways - 1], pin=1)
        self.expect_cause(read, SET_LIMIT)
        await self.send(2 % p.ports, "EV", lines[p.ways - 1])
        await self.pin(3 % p.ports, lines[0])
        await self.churn_set(0, 7, 20, 3 * p.ways)

        # one line let go: the refused line can be pinned
        for port, line in self.checker.model.release_plan(lines[1]):
            await self.unpin(port, line)
        await self.pin(1, lines[p.ways - 2])
        await self.pin(1, lines[1], cause=SET_LIMIT)
        await self.churn_set(0, 7, 20, 2 * p.ways)


@pyuvm.test()
class PinQuota(PinTest):
    """A quota is per engine and per bank. An engine at its quota is refused
    until it unpins; a lowered quota refuses every pin while the count is at
    or above it; a quota of zero refuses every pin and every pin flag."""

    async def pin_body(self):
        p = self.params
        port, other_bank = 1, 1 % p.banks
        lines = [p.line_at(0, s, 2) for s in range(6)]
        await self.quota(port, 2)
        await self.pin(port, lines[0])
        await self.pin(port, lines[1])
        await self.pin(port, lines[2], cause=QUOTA)
        await self.pin(port, lines[0], cause=QUOTA)
        if other_bank != 0:
            await self.pin(port, p.line_at(other_bank, 0, 2))
        await self.pin(0, lines[2], cause=QUOTA)
        await self.unpin(port, lines[1])
        await self.pin(port, lines[2])

        # lowered below the count
        await self.quota(port, 4)
        await self.pin(port, lines[3])
        await self.pin(port, lines[3])
        self.expect(self.checker.model.engine_count(0, port) == 4,
                    "engine count before lowering")
        await self.quota(port, 1)
        await self.pin(port, lines[4], cause=QUOTA)
        await self.unpin(port, lines[3])
        await self.unpin(port, lines[3])
        await self.unpin(port, lines[2])
        await self.pin(port, lines[4], cause=QUOTA)
        await self.unpin(port, lines[0])
        await self.pin(port, lines[4])
        await self.pin(port, lines[5], cause=QUOTA)

        # quota zero: PIN and pin flags refused
        await self.quota(2 % p.ports, 0)
        await self.pin(2 % p.ports, lines[5], cause=QUOTA)
        read = await self.read(2 % p.ports, "RS", lines[5], pin=1)
        self.expect_cause(read, QUOTA)
        self.expect(read.request.state == E, "ReadShared of an unpinned line with no holder "
                                             "and a refused pin flag was not granted E")
        await self.send(2 % p.ports, "EV", lines[5])
        unique = await self.read(2 % p.ports, "RU", lines[5], pin=1, expect=E)
        self.expect_cause(unique, QUOTA)
        await self.send(2 % p.ports, "EV", lines[5])


@pyuvm.test()
class PinTableFull(PinTest):
    """A bank holds 256 pinned lines; a further line is refused, a pinned
    line still takes references, and a freed entry is reused. Needs a build
    with more than 256 pinnable ways per bank."""

    max_cycles = 400_000

    async def pin_body(self):
        p = self.params
        per_set = p.ways - 2
        self.expect(p.sets * per_set > TABLE_ENTRIES,
                    f"build has only {p.sets * per_set} pinnable ways per bank")
        await self.quotas(TABLE_ENTRIES)
        lines = [p.line_at(0, s, t) for t in range(1, per_set + 1) for s in range(p.sets)]
        ops = [await self.pin(i % p.ports, line, wait=False)
               for i, line in enumerate(lines[:TABLE_ENTRIES])]
        for op in ops:
            await self.checker.wait(op, 50_000)
            self.expect_cause(op, None)
        self.expect(self.checker.model.entries(0) == TABLE_ENTRIES, "model entries")
        spare = lines[TABLE_ENTRIES]
        await self.pin(0, spare, cause=TABLE_FULL)
        read = await self.read(1, "RS", spare, pin=1)
        self.expect_cause(read, TABLE_FULL)
        await self.send(1, "EV", spare)
        await self.pin(2 % p.ports, lines[3])
        for port, line in self.checker.model.release_plan(lines[7]):
            await self.unpin(port, line)
        await self.pin(0, spare)
        await self.pin(0, lines[7], cause=TABLE_FULL)
        if p.banks > 1:
            await self.pin(0, p.line_at(1, 0, 1))


@pyuvm.test()
class PinCountSaturated(PinTest):
    """65535 references on one line from two engines with the largest quota,
    sent as fast as the ports take them; the next PIN is refused although the
    engine is below its quota, and the line is then emptied."""

    max_cycles = 2_000_000
    drain_limit = 100_000

    def configure(self, bench):
        super().configure(bench)
        for bfm in bench.bfms:
            bfm.keep_completed = False

    async def pin_body(self):
        p = self.params
        bank = 1 % p.banks
        line, other = p.line_at(bank, 2, 1), p.line_at(bank, 3, 1)
        model = self.checker.model
        await self.quotas(QUOTA_MAX)
        total = env_int("IVTB_PIN_TOTAL", 0xFFFF)
        shares = [total // p.ports + (1 if i < total % p.ports else 0) for i in range(p.ports)]
        cycles = await self.stream(line, "PIN", shares)
        print(f"IVTB_METRIC pins={total} cycles={cycles} count={model.count(line)}")
        self.expect(model.count(line) == total and model.refusals[SATURATED] == 0,
                    f"model count {model.count(line)}, refusals {model.refusals}")
        if total == 0xFFFF:
            await self.pin(0, line, cause=SATURATED)
            await self.pin(1, other)
            await self.unpin(1, other)
        await self.unpin(2 % p.ports, line)
        await self.pin(3 % p.ports, line)

        # every reference removed as fast as the ports take UNPINs
        shares = [model.engine_count(bank, port) for port in range(p.ports)]
        self.expect(sum(shares) == model.count(line), "engine counts differ from the line's")
        await self.stream(line, "UNPIN", shares)
        self.expect(not model.pinned(line), "model: line still pinned")
        await self.unpin(0, line, error=regs.UNPIN_UNPINNED)

    async def stream(self, line, kind, shares):
        """Sends shares[p] requests of one kind from each port, keeping every
        port's queue full; returns the cycles taken."""
        bench = self.bench
        sent = [0] * len(shares)

        def feed(cycle):
            for bfm in bench.bfms:
                if sent[bfm.port] < shares[bfm.port] and len(bfm.queue) < 4:
                    bfm.enqueue(PinOp(kind, line))
                    sent[bfm.port] += 1

        bench.cycle_hooks.append(feed)
        start = bench.cycle
        await bench.wait_until(lambda: sent == shares and all(not b.queue and not b.outstanding
                                                             for b in bench.bfms),
                               None, f"every {kind} answered")
        bench.cycle_hooks.remove(feed)
        return bench.cycle - start


# =============================================================================
# UNPIN errors
# =============================================================================
@pyuvm.test()
class UnpinErrors(PinTest):
    """UNPIN of a missing line and of a resident unpinned line answers ERROR
    with UNPIN_UNPINNED; UNPIN of a pinned line from an engine with no count
    in the bank answers ERROR with QUOTA_UNDERFLOW and leaves the count.
    The error counters, the bank's log entries with the line's address and
    the sending port, and the interrupt status follow."""

    async def pin_body(self):
        p = self.params
        await self.quotas(4)
        missing, resident, pinned = (p.line_at(0, s, 3) for s in (1, 2, 3))
        await self.send(1, "RS", resident)
        await self.send(1, "EV", resident)
        events = []
        op = await self.unpin(0, missing, error=regs.UNPIN_UNPINNED)
        events.append((regs.UNPIN_UNPINNED, 0, op))
        self.expect(self.reads_of(missing) == 0, "UNPIN of a missing line read memory")
        op = await self.checker.send(2 % p.ports, "UNPIN", resident, addr_low=0x2A)
        events.append((regs.UNPIN_UNPINNED, 2 % p.ports, op))
        await self.pin(3 % p.ports, pinned)
        op = await self.unpin(1, pinned, error=regs.QUOTA_UNDERFLOW)
        events.append((regs.QUOTA_UNDERFLOW, 1, op))
        self.expect(self.checker.model.count(pinned) == 1, "model count after underflow")
        await self.unpin(3 % p.ports, pinned)
        op = await self.unpin(3 % p.ports, pinned, error=regs.UNPIN_UNPINNED)
        events.append((regs.UNPIN_UNPINNED, 3 % p.ports, op))
        await self.settle()
        await self.checker.check_error_counts(self.apb)

        # log: code, the line's bank as unit, the line's address and the port
        count = await self.apb.read(regs.ERR_LOG_STATUS)
        self.expect(count & 0x1F == len(events), f"ERR_LOG_STATUS.COUNT reads {count}, "
                                                 f"expected {len(events)}")
        for index, (code, port, op) in enumerate(events):
            value = await self.apb.read(regs.ERR_LOG_CODE)
            wanted = regs.err_log_code(code, regs.UNIT_BANK0 + p.bank_of(op.line))
            self.expect(value == wanted, f"log entry {index}: ERR_LOG_CODE {value:#010x}, "
                                         f"expected {wanted:#010x}")
            low = await self.apb.read(regs.ERR_LOG_ADDR_LO)
            high = await self.apb.read(regs.ERR_LOG_ADDR_HI)
            addr = (high & 0xFF) << 32 | low
            self.expect(addr == op.line << 6, f"log entry {index}: address {addr:#x}, "
                                              f"expected the line {op.line << 6:#x}")
            info = await self.apb.read(regs.ERR_LOG_INFO)
            self.expect(info & 0xFFFF == port, f"log entry {index}: ERR_LOG_INFO {info:#x}, "
                                               f"expected port {port}")
            await self.apb.write(regs.ERR_LOG_POP, 0)
        status = await self.apb.read(regs.IRQ_STATUS)
        self.expect(status == regs.IRQ_PROTOCOL, f"IRQ_STATUS reads {status:#x}, expected "
                                                 f"PROTOCOL only")
        await self.apb.write(regs.IRQ_STATUS, 0xFF)

    async def settle(self, cycles=60):
        await self.bench.cycles(cycles)


@pyuvm.test()
class CrossEngineUnpin(PinTest):
    """DR-5: every PIN and UNPIN is charged to the engine that sends it. An
    engine with a count in the bank may unpin a line that another engine
    pinned; an engine with none gets QUOTA_UNDERFLOW and nothing changes.
    Repeated many times, no engine's count drifts."""

    async def pin_body(self):
        p = self.params
        owner, other, idle = 3 % p.ports, 1, 2 % p.ports
        x, y, z = (p.line_at(0, s, 4) for s in (1, 2, 3))
        await self.quota(owner, 1)
        await self.quota(other, 1)
        await self.quota(idle, 1)
        await self.pin(owner, x)
        await self.pin(other, y)
        await self.unpin(other, x)
        self.expect(not self.checker.model.pinned(x), "model: x still pinned")
        await self.pin(owner, z, cause=QUOTA)
        await self.unpin(owner, y)
        await self.pin(owner, z, cause=None)
        await self.pin(other, x)
        await self.unpin(idle, z, error=regs.QUOTA_UNDERFLOW)
        await self.unpin(idle, x, error=regs.QUOTA_UNDERFLOW)

        # the review case repeated: the wrong engine's UNPIN never changes a count
        for round_index in range(24):
            await self.unpin(idle, z, error=regs.QUOTA_UNDERFLOW)
            await self.unpin(owner, z)
            await self.pin(owner, z)
        await self.pin(idle, y)
        await self.pin(idle, y, cause=QUOTA)
        self.expect(self.checker.model.engine_count(0, owner) == 1, "owner count")


# =============================================================================
# Pin flags
# =============================================================================
@pyuvm.test()
class PinnedReadShared(PinTest):
    """DR-11: a ReadShared with the pin flag of a line no one holds is
    granted S, and so is every ReadShared of a pinned line, also when the
    owner must be downgraded first. A ReadUnique with the pin flag is granted
    E and pins. Refused flags leave the grant as without them."""

    async def pin_body(self):
        p = self.params
        await self.quotas(8)
        a, b, c, d = (p.line_at(1 % p.banks, s, 5) for s in (1, 2, 3, 4))
        first = await self.read(0, "RS", a, pin=1, expect=S)
        self.expect(first.request.pin_status == PIN_PINNED, "pin flag of a free line refused")
        await self.read(1, "RS", a, expect=S)
        await self.send(0, "EV", a)
        await self.send(1, "EV", a)
        await self.read(2 % p.ports, "RS", a, expect=S)
        await self.send(2 % p.ports, "DROP", a)
        await self.read(3 % p.ports, "RS", a, pin=1, expect=S)

        unique = await self.read(3 % p.ports, "RU", b, pin=1, expect=E)
        self.expect(unique.request.pin_status == PIN_PINNED, "pin flag of a ReadUnique refused")
        await self.store(3 % p.ports, b, 1, 0xB1B1)
        await self.read(0, "RS", b, expect=S)
        self.expect_state(3 % p.ports, b, S)

        await self.read(1, "RU", c, expect=E)
        await self.read(2 % p.ports, "RS", c, pin=1, expect=S)
        self.expect_state(1, c, S)
        await self.read(0, "RU", c, pin=1, expect=E)
        self.expect(self.checker.model.count(c) == 2, "model count of c")

        await self.quota(1, 0)
        read = await self.read(1, "RS", d, pin=1, expect=E)
        self.expect(read.request.pin_status == PIN_REFUSED, "model: flag not refused")
        await self.send(1, "EV", d)
        await self.read(1, "RS", a, pin=1, expect=S)
        await self.churn_set(1 % p.banks, 1, 30)
        await self.churn_set(1 % p.banks, 3, 30)


class PinHashTest(PinTest):
    """Pin test with a table of two-bucket chains written in card memory
    before any access. key_line maps every stored key to its bucket's line."""

    async def chains(self, heads_needed=8):
        p, rng = self.params, self.rng
        table = 4
        desc = self.layout(2, False, 2, 4, 16 * p.banks)
        await self.program(table, desc)
        card = HashTableModel(CardLines(self.bench.memory), p.banks)
        card.set_descriptor(table, desc)
        by_head = {}
        for key in self.key_pool(desc, 12 * desc.buckets):
            by_head.setdefault(desc.head(key), []).append(key)
        self.key_line = {}
        self.card = card
        self.table = table
        for index in range(desc.buckets):
            head = desc.head_of_index(index)
            keys = by_head.get(head, [])
            stored = [(k, rng.getrandbits(64)) for k in keys[:5]]
            buckets = [stored[:3], stored[3:5]] if len(stored) > 3 else [stored]
            lines = card.build_chain(table, head, buckets, version=index)
            for depth, entries in enumerate(buckets):
                for key, _ in entries:
                    self.key_line[key] = lines[depth]
        self.absent = {head: keys[5:] for head, keys in by_head.items()}
        self.checker.probe_line = lambda op: self.key_line.get(op.key)
        return desc

    async def probe(self, port, key, pin=1, wait=True):
        op = HashOp(OP_PROBE, table=self.table, key=key, pin=pin)
        self.bench.bfms[port].enqueue(op)
        if wait:
            await self.wait_op(op, 20_000)
            self.expect_response(op, self.card.hash_effect(OP_PROBE, self.table, key).response)
        return op

    def chained_keys(self):
        return [k for k, line in self.key_line.items()
                if line != self.card.descriptors[self.table].head(k)]


@pyuvm.test()
class PinFlagProbe(PinHashTest):
    """A Probe with the pin flag pins the bucket that holds the key: the head
    on a hit in the head, the overflow bucket on a hit in a chained bucket. A
    miss pins nothing and reports NONE; a refused flag keeps HIT."""

    async def pin_body(self):
        p = self.params
        desc = await self.chains()
        await self.quotas(6)
        head_keys = [k for k, line in self.key_line.items() if line == desc.head(k)]
        chained = [k for k in self.chained_keys() if desc.head(k) != desc.head(head_keys[0])]
        self.expect(head_keys and chained, "table has no key in a head or in a chained bucket")

        hit = await self.probe(0, head_keys[0])
        self.expect(hit.request.pin_status == PIN_PINNED, "model: head hit not pinned")
        absent = next(k for keys in self.absent.values() for k in keys)
        miss = await self.probe(1, absent)
        self.expect(miss.request.response.result == RES_MISS and
                    miss.request.pin_status == PIN_NONE, "absent key")

        deep = chained[0]
        head, line = desc.head(deep), self.key_line[deep]
        await self.probe(2 % p.ports, deep)
        self.expect(self.checker.model.pinned(line) and not self.checker.model.pinned(head),
                    "model: chained hit did not pin the overflow bucket alone")
        await self.unpin(2 % p.ports, head, error=regs.UNPIN_UNPINNED)
        await self.unpin(2 % p.ports, line)
        await self.probe(2 % p.ports, deep)

        # quota spent: HIT with status REFUSED
        await self.quota(3 % p.ports, 0)
        refused = await self.probe(3 % p.ports, head_keys[1])
        self.expect(refused.request.response.result == RES_HIT and
                    refused.request.pin_status == PIN_REFUSED, "model: refused flag")
        await self.probe(1, head_keys[2], pin=0)

        # pinned buckets stay through misses to their sets
        for key in (head_keys[0], deep):
            target = self.key_line[key]
            await self.churn_set(p.bank_of(target), p.set_of(target), 40)
            await self.probe(0, key, pin=0)


@pyuvm.test()
class PinFlagIgnored(PinHashTest):
    """The pin flag is a field of ReadShared, ReadUnique and Probe only. Set
    on Upgrade, WriteBack, Evict, Insert, UpsertAdd, Delete, Atomic and UNPIN
    it pins nothing and every response reports NONE; an UNPIN of each line
    afterwards answers ERROR."""

    async def pin_body(self):
        p, bench = self.params, self.bench
        desc = await self.chains()
        await self.quotas(8)
        x, y = p.line_at(0, 5, 6), p.line_at(1 % p.banks, 5, 6)
        await self.send(0, "RS", x)
        await self.send(1, "RS", x)
        await self.stray(1, L1Op("UPG", x), expect=E)
        await self.store(1, x, 2, 0x5EED)
        await self.stray(1, L1Op("WB", x))
        await self.read(2 % p.ports, "RS", x, expect=E)
        await self.stray(2 % p.ports, L1Op("EV", x))

        live = HashTableModel(DictLines(default=bench.memory.peek), p.banks)
        live.set_descriptor(self.table, desc)
        stored = sorted(self.key_line)
        atomic = HashOp(OP_ATOMIC, addr=(y << 6) + 16, atomic_op=ATOMIC_ADD, value=7,
                        extra={"pin": 1})
        expected = live.atomic((y << 6) + 16, ATOMIC_ADD, 7)
        await self.stray(3 % p.ports, atomic)
        self.expect_response(atomic, expected)
        touched = [x, y]
        for opcode, key in ((OP_INSERT, stored[0]), (OP_UPSERT_ADD, stored[1]),
                            (OP_DELETE, stored[2])):
            op = HashOp(opcode, table=self.table, key=key, value=3, extra={"pin": 1})
            expected = live.hash_op(opcode, self.table, key, 3)
            await self.stray(opcode % p.ports, op)
            self.expect_response(op, expected)
            touched.append(self.key_line[key])
        unpin = PinOp("UNPIN", x)
        unpin.stray_pin = 1
        await self.stray(0, unpin)
        for line in touched:
            await self.unpin(1, line, error=regs.UNPIN_UNPINNED)

    async def stray(self, port, op, expect=None):
        if isinstance(op, L1Op) and not isinstance(op, (HashOp, PinOp)):
            op.stray_pin = 1
            op.expect_state = expect
        self.bench.bfms[port].enqueue(op)
        await self.wait_op(op, 20_000)
        self.expect(op.request.pin_status == PIN_NONE,
                    f"{op} with the pin flag set answered pin status {op.request.pin_status}")
        return op


@pyuvm.test()
class PinReset(PinTest):
    """A reset while PINs, UNPINs and flagged reads are in flight loses every
    pin and quota. A PIN sent in the first cycle after reset is refused by
    the reset quota of zero, an UNPIN of a line pinned before answers ERROR,
    and pins work again once the quotas are written."""

    async def pin_body(self):
        p, bench = self.params, self.bench
        await self.quotas(8)
        lines = [p.line_at(b % p.banks, 6, 1 + b) for b in range(4)]
        for index, line in enumerate(lines[:2]):
            await self.pin(index, line)
        for index, line in enumerate(lines):
            await self.checker.send(index % p.ports, "PIN", line, wait=False)
        await self.read(2 % p.ports, "RS", p.line_at(0, 7, 1), pin=1, wait=False)
        await bench.wait_until(lambda: sum(len(b.outstanding) for b in bench.bfms) >= 3, 200,
                               "pins in flight")
        bench.assert_reset()
        self.checker.reset()
        await bench.cycles(12)
        first = await self.checker.send(0, "PIN", lines[0], wait=False)
        bench.release_reset()
        await self.checker.wait(first, p.sets + 200)
        self.expect_cause(first, QUOTA)
        after = [c for c in bench.bfms[0].credit_cycles if c >= bench.release_cycle]
        self.expect(after and first.request.accept_cycle == after[0] + 1,
                    f"PIN accepted at cycle {first.request.accept_cycle}, first credit after "
                    f"reset at {after[0] if after else None}")
        await self.first_credits()
        for index, line in enumerate(lines[:2]):
            await self.unpin(index, line, error=regs.UNPIN_UNPINNED)
        await self.quotas(2)
        for index, line in enumerate(lines):
            await self.pin(index % p.ports, line)
        await self.read(3 % p.ports, "RS", lines[0], expect=S)


# =============================================================================
# Races with the victim choice
# =============================================================================
@pyuvm.test()
class UnpinAtVictimChoice(PinTest):
    """All but two ways of a set are pinned. A miss to the set and an UNPIN of
    one of its pinned lines are accepted at every offset from -6 to +6 cycles,
    same cycle included. In the UNPIN's cycle a higher port pins a missing
    line of the set, which only fits because the UNPIN is older. Both are let
    go and the line pinned again before the next round. Pinned lines must
    never leave, and every request completes."""

    max_cycles = 300_000

    async def pin_body(self):
        p, bench = self.params, self.bench
        await self.quotas(64)
        bank, set_index = 0, 9
        pinned = set_lines(p, bank, set_index, p.ways - 2, 1)
        for index, line in enumerate(pinned):
            await self.pin(index % 2, line)
        for line in set_lines(p, bank, set_index, 2, p.ways):
            await self.send(2 % p.ports, "RS", line)
            await self.send(2 % p.ports, "EV", line)
        tag = 100
        reader, pinner = 2 % p.ports, 3 % p.ports
        for round_index, offset in enumerate(range(-6, 7)):
            target = pinned[round_index % len(pinned)]
            owner = pinned.index(target) % 2
            miss, extra = p.line_at(bank, set_index, tag), p.line_at(bank, set_index, tag + 1)
            tag += 2
            ops = await self.at_offsets([(0, reader, L1Op("RS", miss)),
                                         (offset, owner, PinOp("UNPIN", target)),
                                         (offset, pinner, PinOp("PIN", extra))])
            read, unpin, pin = (op.request for op in ops)
            gap = unpin.accept_cycle - read.accept_cycle
            self.expect(gap == offset and pin.accept_cycle == unpin.accept_cycle,
                        f"offset {offset}: miss accepted at cycle {read.accept_cycle}, UNPIN "
                        f"at {unpin.accept_cycle}, PIN at {pin.accept_cycle}")
            if offset == 0 and gap == 0 and pin.accept_cycle == unpin.accept_cycle:
                coverage.sample_corner("unpin_at_victim_choice")
            self.expect_cause(ops[2], None)
            await self.unpin(pinner, extra)
            await self.send(reader, "EV", miss)
            await self.pin(owner, target)
        for line in pinned:
            reader = self.reader_of(line)
            await self.send(reader, "RS", line)
            await self.send(reader, "EV", line)


@pyuvm.test()
class WayWaitPinned(PinTest):
    """Second review, case 4, with pins: all but two ways of a set are
    pinned and two fills hold the others with their read data held back.
    An Atomic to a third line of the set finds no way and waits; a second
    request to the first fill's line follows. When the first fill is let go,
    the Atomic must evict its line and complete while the second fill is
    still held, and the second request to that line must complete."""

    max_cycles = 200_000

    async def pin_body(self):
        p, bench = self.params, self.bench
        await self.quotas(64)
        bank, set_index = 0, 11
        for index, line in enumerate(set_lines(p, bank, set_index, p.ways - 2, 1)):
            await self.pin(index % p.ports, line)
        a, c, b = set_lines(p, bank, set_index, 3, p.ways)
        hold_reads(bench, [a, c], True)
        fill_a = await self.read(1, "RS", a, wait=False)
        fill_c = await self.read(2 % p.ports, "RS", c, wait=False)
        await bench.wait_until(lambda: self.reads_of(a) == 1 and self.reads_of(c) == 1, 3000,
                               "both fills sent to memory")
        atomic = HashOp(OP_ATOMIC, addr=(b << 6) + 8, atomic_op=ATOMIC_ADD, value=3)
        bench.bfms[0].enqueue(atomic)
        await bench.wait_until(lambda: atomic.request is not None, 100, "Atomic sent")
        again = await self.read(3 % p.ports, "RS", a, wait=False)
        await bench.cycles(400)
        self.expect(not any(op.request and op.request.done_cycle for op in
                            (fill_a, fill_c, atomic, again)),
                    "a request completed while both free ways were held by fills")

        hold_reads(bench, [a], False)
        await self.wait_op(atomic, 5000)
        await self.wait_op(again, 5000)
        self.expect(fill_c.request.done_cycle is None, "second fill completed while held")
        expected = self.bench.model.value(b) >> 64 & ((1 << 64) - 1)
        self.expect(atomic.request.response.value == expected,
                    f"Atomic old value {atomic.request.response.value:#x}, expected "
                    f"{expected:#x}")
        hold_reads(bench, [c], False)
        await self.wait_op(fill_c, 5000)
        for line in (a, c):
            for bfm in bench.bfms:
                if bfm.state(line) != I and line not in bfm.line_busy:
                    await self.send(bfm.port, "EV", line)


@pyuvm.test()
class PinningProbeVictim(PinHashTest):
    """Second review, case 3: a Probe with the pin flag hits a bucket that a
    miss to the same set would choose as its victim. The set has all but
    three ways pinned, the bucket holds one of the others and a held fill
    another, so the bucket is the miss's only candidate. Probe and miss are
    accepted at every offset from -5 to +5 cycles. Whichever wins, the pin
    must not land on a line being evicted."""

    max_cycles = 300_000

    async def pin_body(self):
        p, bench = self.params, self.bench
        desc = await self.chains()
        await self.quotas(64)
        key = next(k for k, line in self.key_line.items() if line == desc.head(k))
        bucket = desc.head(key)
        bank, set_index = p.bank_of(bucket), p.set_of(bucket)
        others = [line for line in set_lines(p, bank, set_index, p.ways + 1, 200)
                  if line != bucket]
        for index, line in enumerate(others[:p.ways - 3]):
            await self.pin(index % p.ports, line)
        tag = 300
        for round_index, offset in enumerate(range(-5, 6)):
            for port, line in self.checker.model.release_plan(bucket):
                await self.unpin(port, line)
            await self.probe(0, key, pin=0)
            held = p.line_at(bank, set_index, tag)
            miss = p.line_at(bank, set_index, tag + 1)
            tag += 2
            hold_reads(bench, [held], True)
            fill = await self.read(1, "RS", held, wait=False)
            await bench.wait_until(lambda: self.reads_of(held) == 1, 3000, "fill sent")
            probe = HashOp(OP_PROBE, table=self.table, key=key, pin=1)
            ops = await self.at_offsets([(0, 3 % p.ports, L1Op("RS", miss)),
                                         (offset, 2 % p.ports, probe)], wait=False)
            await bench.cycles(300)
            hold_reads(bench, [held], False)
            for op in ops + [fill]:
                await self.wait_op(op, 10_000)
            self.expect(probe.request.accept_cycle - ops[0].request.accept_cycle == offset,
                        f"offset {offset}: miss accepted at cycle "
                        f"{ops[0].request.accept_cycle}, Probe at {probe.request.accept_cycle}")
            self.expect_response(probe, self.card.hash_effect(OP_PROBE, self.table,
                                                              key).response)
            await self.send(3 % p.ports, "EV", miss)
            await self.send(1, "EV", held)
            await self.probe(0, key, pin=0)


# =============================================================================
# Random traffic with pins
# =============================================================================
def pin_kind(op):
    return op.kind in ("PIN", "UNPIN") or bool(getattr(op, "pin", 0))


class PinGate:
    """Open for a bank while no PIN, UNPIN or pin flag of that bank is queued
    or outstanding at any port, for traffic that sends them one at a time
    per bank. A Probe's bank is not known, so it closes every bank."""

    def __init__(self, bfms, bank_of):
        self.bfms = bfms
        self.bank_of = bank_of

    def busy(self, line):
        for bfm in self.bfms:
            ops = list(bfm.queue) + [r.op for r in bfm.outstanding.values()]
            for op in ops:
                if pin_kind(op) and (op.line is None or line is None
                                     or self.bank_of(op.line) == self.bank_of(line)):
                    return True
        return False


class PinMix:
    """Adds PINs, UNPINs and pin flags to a port's random traffic. UNPINs go
    mostly to pinned lines of banks where the port holds references, and
    some to any line. With a gate, a new one waits until the last one is
    answered."""

    def __init__(self, rng, lines, model, pin_rate=0.08, flag_rate=0.3, probe=None, gate=None):
        self.rng = rng
        self.lines = list(lines)
        self.model = model
        self.pin_rate = pin_rate
        self.flag_rate = flag_rate
        self.probe = probe
        self.gate = gate
        self.paused = False

    def step(self, traffic, bfm, cycle):
        rng = self.rng
        if self.paused:
            return False
        if traffic.remaining > 0 and not bfm.queue and rng.random() < self.pin_rate:
            op = self.make(bfm)
            if self.gate is not None and self.gate.busy(op.line):
                return False
            traffic.remaining -= 1
            bfm.enqueue(op)
            return True
        return False

    def make(self, bfm):
        rng = self.rng
        pinned = self.model.pinned_lines()
        if self.probe is not None and rng.random() < 0.25:
            return self.probe(bfm)
        if rng.random() < 0.5:
            return PinOp("PIN", rng.choice(self.lines))
        held = [line for line in pinned
                if self.model.engine_count(self.model.bank_of(line), bfm.port)]
        pick = rng.random()
        if held and pick < 0.75:
            return PinOp("UNPIN", rng.choice(held))
        if pinned and pick < 0.9:
            return PinOp("UNPIN", rng.choice(pinned))
        return PinOp("UNPIN", rng.choice(self.lines))

    def flag(self, bfm, before):
        if self.paused:
            return
        for op in list(bfm.queue)[before:]:
            if op.kind in ("RS", "RU") and self.rng.random() < self.flag_rate:
                if self.gate is None or not self.gate.busy(op.line):
                    op.pin = 1
                return


class PinRandomTraffic(RandomTraffic):
    def __init__(self, mix, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.mix = mix

    def step(self, bfm, cycle):
        if self.mix.step(self, bfm, cycle):
            return
        before = len(bfm.queue)
        super().step(bfm, cycle)
        self.mix.flag(bfm, before)


QUOTA_CHOICES = (0, 1, 3, 8, 40)
SERIAL_QUOTAS = (2, 6, 40)
SERIAL_PIN_RATE = 0.25


@pyuvm.test()
class PinRandomMain(RandomBase):
    """Random coherent traffic with PINs, UNPINs and pin flags on the same
    lines, under random quotas. The pin checker judges every pin outcome and
    watches the pinned lines; at the end every reference is removed."""

    serial = False

    def configure(self, bench):
        super().configure(bench)
        self.checker = PinChecker(bench)

    async def scenario(self):
        p, bench = self.params, self.bench
        rng = random.Random(self.seed * 7919 + 3)
        self.apb = ApbRegisters(bench.dut, bench)
        await bench.wait_credits_home(slack=60)
        quotas = SERIAL_QUOTAS if self.serial else QUOTA_CHOICES
        for port in range(p.ports):
            await self.checker.write_quota(self.apb, port, rng.choice(quotas))
        pool, errors = self.make_pool(rng)
        bench.memory.error_lines = errors
        traffic = []
        gate = PinGate(bench.bfms, p.bank_of) if self.serial else None
        for bfm in bench.bfms:
            mix = PinMix(random.Random(rng.getrandbits(32)), pool, self.checker.model,
                         pin_rate=SERIAL_PIN_RATE if self.serial else 0.08, gate=gate)
            bfm.traffic = PinRandomTraffic(mix, random.Random(rng.getrandbits(32)), pool,
                                           self.ops_per_port, read_only=errors)
            traffic.append(bfm.traffic)
        half = False
        while not all(t.done() for t in traffic):
            if not half and sum(t.remaining for t in traffic) < len(traffic) * \
                    self.ops_per_port // 2:
                half = True
                await self.change_quota(traffic, rng)
            await bench.cycles(16)
        await bench.drain(self.drain_limit)
        self.logger.info(f"pins {self.checker.model.pins}, unpins {self.checker.model.unpins}, "
                         f"refusals {self.checker.model.refusals}, invalidates of pinned lines "
                         f"explained {self.checker.explained_invalidates}")
        released = await self.checker.release_all()
        await self.checker.check_error_counts(self.apb)
        self.logger.info(f"{released} lines released at the end")
        self.apb.stop()

    async def change_quota(self, traffic, rng):
        """Requests in flight during a register write may see either quota,
        so pins are held back until none is queued or outstanding."""
        bench = self.bench
        for generator in traffic:
            generator.mix.paused = True

        def quiet():
            for bfm in bench.bfms:
                ops = list(bfm.queue) + [r.op for r in bfm.outstanding.values()]
                if any(op.kind in ("PIN", "UNPIN") or getattr(op, "pin", 0) for op in ops):
                    return False
            return True

        await bench.wait_until(quiet, 20_000, "pin requests answered before a quota write")
        port = rng.randrange(self.params.ports)
        value = rng.choice(QUOTA_CHOICES)
        await self.checker.write_quota(self.apb, port, value)
        self.logger.info(f"QUOTA({port}) set to {value} in mid-traffic")
        for generator in traffic:
            generator.mix.paused = False


class PinHashTraffic(HashTraffic):
    mix = None

    def step(self, bfm, cycle):
        if self.mix.step(self, bfm, cycle):
            return
        before = len(bfm.queue)
        super().step(bfm, cycle)
        self.mix.flag(bfm, before)


@pyuvm.test()
class PinRandomHash(RandomHash):
    """RandomHash with PINs, UNPINs and pin flags mixed in, on the heads and
    the lines beside them, and Probes with the pin flag of a further table
    that nothing updates. Every check of RandomHash applies."""

    static_table = 9
    serial = False

    def configure(self, bench):
        super().configure(bench)
        self.checker = PinChecker(bench, probe_line=self.static_line)

    def static_line(self, op):
        return self.static_keys.get(op.key)

    async def body(self):
        p, bench, rng = self.params, self.bench, self.rng
        await self.first_credits()
        desc = self.layout(6, False, 1, 4, 0)
        for field, value in desc.register_writes():
            await self.apb.write(regs.desc(self.static_table, field), value)
        card = HashTableModel(CardLines(bench.memory), p.banks)
        card.set_descriptor(self.static_table, desc)
        self.static_desc, self.static_card = desc, card
        self.static_keys = {}
        keys = self.key_pool(desc, 4 * desc.buckets)
        for index in range(desc.buckets):
            card.write_bucket(desc.head_of_index(index), Bucket(False, version=index))
        for key in keys:
            bucket = card.read_bucket(self.static_table, desc.head(key))
            slot = bucket.free_slot()
            if slot is None:
                continue
            bucket.slots[slot] = (key, rng.getrandbits(64))
            bucket.occupancy |= 1 << slot
            card.write_bucket(desc.head(key), bucket)
            self.static_keys[key] = desc.head(key)
        self.static_all = keys
        quotas = SERIAL_QUOTAS if self.serial else QUOTA_CHOICES[1:]
        for port in range(p.ports):
            await self.checker.write_quota(self.apb, port, rng.choice(quotas))

        mixes = []
        gate = PinGate(bench.bfms, p.bank_of) if self.serial else None

        def make_probe(bfm):
            key = self.rng.choice(self.static_all)
            return HashOp(OP_PROBE, table=self.static_table, key=key, pin=1,
                          on_done=self.judge_static)

        class Traffic(PinHashTraffic):
            def __init__(inner, rng_inner, pool, *args, **kwargs):
                super().__init__(rng_inner, pool, *args, **kwargs)
                inner.mix = PinMix(random.Random(rng_inner.getrandbits(32)), pool,
                                   self.checker.model, probe=make_probe, gate=gate,
                                   pin_rate=SERIAL_PIN_RATE if self.serial else 0.08)
                mixes.append(inner.mix)

        saved = test_hash.HashTraffic
        test_hash.HashTraffic = Traffic
        try:
            await super().body()
        finally:
            test_hash.HashTraffic = saved
        self.expect(mixes, "no traffic carried pins")
        await bench.drain(self.drain_limit)
        released = await self.checker.release_all()
        await self.checker.check_error_counts(self.apb)
        self.logger.info(f"pins {self.checker.model.pins}, unpins {self.checker.model.unpins}, "
                         f"refusals {self.checker.model.refusals}, {released} lines released")

    def judge_static(self, op):
        expected = self.static_card.hash_effect(OP_PROBE, self.static_table, op.key).response
        if op.request.response != expected:
            self.bench.fail(f"{op} answered {op.request.response}, expected {expected}")

    def check_memory_reads(self, events, known, allocated):
        heads = {self.static_desc.head_of_index(i) for i in range(self.static_desc.buckets)}
        super().check_memory_reads(events, set(known) | heads, allocated)


@pyuvm.test()
class PinRandomSerial(PinRandomMain):
    """PinRandomMain with one PIN, UNPIN or pin flag in flight per bank, so
    their outcomes do not depend on the order in which waiting requests are
    decided."""

    serial = True


@pyuvm.test()
class PinRandomHashSerial(PinRandomHash):
    """PinRandomHash with one PIN, UNPIN or pin flag in flight per bank."""

    serial = True


# =============================================================================
# Pinned-line bound under saturation
# =============================================================================
@pyuvm.test()
class PinnedLatency(test_hash.ProbeThroughput):
    """DR-11 and DR-12: every port probes random keys of a resident table of
    single-bucket chains as fast as its credits allow. Two heads per bank are
    pinned; one probe in eight goes to a pinned head, and four ports also
    read pinned heads with ReadShared and drop them. No read or probe of a
    pinned line may take more than 160 cycles from acceptance to its first
    response beat."""

    bound = 160
    probes_per_port = 200
    max_cycles = 300_000

    def configure(self, bench):
        super().configure(bench)
        self.checker = PinChecker(bench)

    async def body(self):
        p, bench, rng = self.params, self.bench, self.rng
        table, card, stored, keys = await self.resident_table()
        desc = self.tables[table]
        for port in range(p.ports):
            await self.checker.write_quota(self.apb, port, 16)
        by_bank = {}
        for key in stored:
            by_bank.setdefault(p.bank_of(desc.head(key)), set()).add(desc.head(key))
        pinned = sorted(h for heads in by_bank.values() for h in sorted(heads)[:2])
        for index, head in enumerate(pinned):
            op = await self.checker.send(index % p.ports, "PIN", head)
            self.expect(op.request.pin_expect.status == PIN_PINNED, f"PIN of {head:#x} refused")
        pinned_keys = [k for k in stored if desc.head(k) in set(pinned)]
        others = [k for k in stored if desc.head(k) not in set(pinned)]

        probes, reads = [], []
        for port in range(p.ports):
            for index in range(self.probes_per_port):
                if index % 8 == port % 8:
                    key = rng.choice(pinned_keys)
                else:
                    key = rng.choice(others)
                op = HashOp(OP_PROBE, table=table, key=key)
                bench.bfms[port].enqueue(op)
                probes.append(op)
                if port < 4 and index % 10 == 5:
                    line = pinned[(port * 7 + index) % len(pinned)]
                    read = L1Op("RS", line, expect_state=S)
                    bench.bfms[port].enqueue(read)
                    bench.bfms[port].enqueue(L1Op("EV", line))
                    reads.append(read)
        for op in probes + reads:
            await self.wait_op(op, 100_000)
        for op in probes:
            self.expect_response(op, card.hash_effect(OP_PROBE, table, op.key).response)
        targets = [(op, f"Probe of {op.key:#x}") for op in probes
                   if desc.head(op.key) in set(pinned)]
        targets += [(op, f"ReadShared of {op.line:#x}") for op in reads]
        worst, what = max((op.request.first_beat_cycle - op.request.accept_cycle, name)
                          for op, name in targets)
        last_beat = max(op.request.done_cycle - op.request.accept_cycle for op, _ in targets)
        first = min(op.request.accept_cycle for op in probes)
        last = max(op.request.done_cycle for op in probes)
        rate = len(probes) / (last - first + 1)
        print(f"IVTB_METRIC pinned_latency_max={worst} last_beat_max={last_beat} "
              f"requests={len(targets)} probe_rate={rate:.3f} bound={self.bound}")
        self.expect(worst <= self.bound, f"{what} took {worst} cycles to its first response "
                                         f"beat, bound {self.bound}")
        await bench.drain(self.drain_limit)
        await self.checker.release_all()
