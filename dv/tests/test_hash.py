# -----------------------------------------------------------------------------
# test_hash.py : hash operations and atomics at the top level
# -----------------------------------------------------------------------------

import random
import time

import pyuvm

from env.apb import ApbRegisters
from env.l1_bfm import HashOp
from env.traffic import HashTraffic
from model import registers as regs
from model.coherent import I, initial_value
from model.hash_table import (ATOMIC_ADD, ATOMIC_CAS, OP_ATOMIC, OP_DELETE, OP_INSERT,
                              OP_PROBE, OP_UPSERT_ADD, RES_ERROR, RES_HIT, RESULT_NAMES,
                              Bucket, CardLines, Descriptor, DictLines, HashTableModel)
from model.linearize import History, Linearizer
from tests.test_top import DirectedTest, env_int

# table layout of the tests, line addresses
HEAD_AREA = 0x0004_0000
OVERFLOW_AREA = 0x0008_0000
AREA_STRIDE = 0x1000
WORD_BYTES = 8


class Tracker:
    """Takes the coherent reads and L1 stores of the lines the linearizability
    check owns; while collecting, reads are final values instead."""

    def __init__(self, history, lines):
        self.history = history
        self.lines = set(lines)
        self.collecting = False

    def read(self, bfm, request, value, poison):
        if not self.collecting:
            self.history.add_read(bfm.port, request.accept_cycle, request.done_cycle,
                                  request.line, value, poison,
                                  label=f"({bfm.port} {request.op.kind})")

    def store(self, bfm, line, word, value, cycle, grant_accept):
        self.history.add_store(bfm.port, cycle, line, word, value, grant_accept)


def history_recorder(history):
    """The completion callback that adds each hash operation or atomic to
    the history."""

    def done(port, op):
        request = op.request
        if op.kind == "ATOMIC":
            history.add_atomic(port, request.accept_cycle, request.done_cycle, op.addr,
                               op.atomic_op, op.value, op.compare, request.response)
        else:
            history.add_hash(port, request.accept_cycle, request.done_cycle, op.table,
                             op.opcode, op.key, op.value, request.response)

    return done


class HashTest(DirectedTest):
    """Directed test with the APB master and hash tables written into card
    memory before the first access."""

    max_cycles = 150_000

    async def scenario(self):
        self.apb = ApbRegisters(self.bench.dut, self.bench)
        self.rng = random.Random(self.seed * 104729 + 17)
        self.tables = {}
        self.read_lines = []
        for master in self.bench.masters:
            master.watchers.append(self._memory_event)
        await self.body()
        self.apb.stop()

    async def body(self):
        raise NotImplementedError

    def _memory_event(self, kind, index, line, cycle):
        self.read_lines.append((kind, line, cycle))

    async def first_credits(self):
        bench = self.bench
        await bench.wait_credits_home(slack=60)

    # -------------------------------------------------------------------------
    # Tables
    # -------------------------------------------------------------------------
    def layout(self, index, key16, chain_limit, log2_buckets, ovf_lines):
        return Descriptor(enable=True, key16=key16, chain_limit=chain_limit,
                          log2_buckets=log2_buckets, base=HEAD_AREA + index * AREA_STRIDE,
                          ovf_base=OVERFLOW_AREA + index * AREA_STRIDE, ovf_lines=ovf_lines)

    async def program(self, table, desc):
        for field, value in desc.register_writes():
            await self.apb.write(regs.desc(table, field), value)
        self.tables[table] = desc

    async def write_bump(self, bank, table, line):
        addr = line << 6
        await self.apb.write(regs.bump_lo(bank, table), addr & 0xFFFF_FFFF)
        await self.apb.write(regs.bump_hi(bank, table), addr >> 32)

    async def read_bump(self, bank, table):
        low = await self.apb.read(regs.bump_lo(bank, table))
        high = await self.apb.read(regs.bump_hi(bank, table))
        return ((high & 0xFF) << 32 | low) >> 6

    def write_heads(self, model, table, keys, fill=0.4):
        """Every head bucket written with random header bits that must be kept,
        random bytes in its free slots, a version near the wrap on some, and
        part of the key pool already stored."""
        rng = self.rng
        desc = model.descriptors[table]
        stored = {}
        for index in range(desc.buckets):
            head = desc.head_of_index(index)
            version = rng.choice([0, 1, 0xFFFF_FFFE, 0xFFFF_FFFF, rng.getrandbits(32)])
            bucket = Bucket(desc.key16, version=version,
                            occupancy=rng.getrandbits(32 - desc.slots) << desc.slots,
                            reserved=rng.getrandbits(24),
                            slots=[(rng.getrandbits(128 if desc.key16 else 64),
                                    rng.getrandbits(64)) for _ in range(desc.slots)])
            model.write_bucket(head, bucket)
        for key in keys:
            head = desc.head(key)
            bucket = model.read_bucket(table, head)
            if rng.random() < fill and bucket.free_slot() is not None \
                    and bucket.find(key) is None:
                slot = bucket.free_slot()
                payload = rng.getrandbits(64)
                bucket.slots[slot] = (key, payload)
                bucket.occupancy |= 1 << slot
                model.write_bucket(head, bucket)
                stored[key] = payload
        return stored

    def key_pool(self, desc, count, heads=None):
        rng = self.rng
        keys = set()
        while len(keys) < count:
            key = rng.getrandbits(128 if desc.key16 else 64)
            if heads is None or desc.head(key) in heads:
                keys.add(key)
        return sorted(keys)

    def head_lines(self, table):
        desc = self.tables[table]
        return [desc.head_of_index(i) for i in range(desc.buckets)]

    # -------------------------------------------------------------------------
    # Random traffic
    # -------------------------------------------------------------------------
    def start_hash_traffic(self, lines, keys, atomic_addrs, read_only):
        """Starts hash, atomic and coherent traffic on every port and returns
        the history it fills, the tracker of reads and stores on lines, and
        the generators."""
        history = History()
        tracker = Tracker(history, set(lines))
        done = history_recorder(history)

        traffic = []
        for bfm in self.bench.bfms:
            bfm.tracked = tracker
            generator = HashTraffic(random.Random(self.rng.getrandbits(32)), lines,
                                    self.ops_per_port, dict(self.tables), keys, atomic_addrs,
                                    done, read_only=read_only, **self.traffic_settings())
            bfm.traffic = generator
            traffic.append(generator)
        return history, tracker, traffic

    def traffic_settings(self):
        return {}

    # -------------------------------------------------------------------------
    # Single operations
    # -------------------------------------------------------------------------
    async def hash_op(self, port, opcode, table=0, key=0, value=0, addr=0, atomic_op=0,
                      compare=0, wait=True):
        op = HashOp(opcode, table=table, key=key, value=value, addr=addr,
                    atomic_op=atomic_op, compare=compare)
        self.bench.bfms[port].enqueue(op)
        if wait:
            await self.wait_op(op)
        return op

    async def wait_op(self, op, limit=5000):
        await self.bench.wait_until(lambda: op.request is not None
                                    and op.request.done_cycle is not None,
                                    limit, f"response to {op}")

    def expect_response(self, op, expected, what=""):
        seen = op.request.response
        self.expect(seen == expected,
                    f"{what}{op} accepted at cycle {op.request.accept_cycle}: answered "
                    f"{seen}, expected {expected}")

    # -------------------------------------------------------------------------
    # Read-back
    # -------------------------------------------------------------------------
    def final_reader(self, final):
        """The read of a line's final contents for a linearizability check,
        from the lines read back; a line that was not read back fails."""

        def final_read(line):
            if line not in final:
                self.bench.fail(f"the check asked for line {line:#x}, which was not read back")
            return final[line]

        return final_read

    async def read_back(self, lines):
        """Reads every line back coherently and returns its final read."""
        final = {}
        for line in lines:
            final[line] = await self.read_line(line)
        return self.final_reader(final)

    def expect_linearizable(self, failures, checker):
        """Every partition fits an order, and one that section 7.2 allows."""
        self.expect(not failures, f"{len(failures)} partitions not linearizable; first: "
                                  f"{failures[0] if failures else ''}")
        self.expect(not checker.order_mismatches,
                    f"{len(checker.order_mismatches)} partitions that no order of section 7.2 "
                    f"fits; first: "
                    f"{checker.order_mismatches[0] if checker.order_mismatches else ''}")

    async def read_line(self, line):
        """Coherent value of a line: an L1 copy if one is held, otherwise a
        ReadShared from a port that holds nothing, then an Evict."""
        for bfm in self.bench.bfms:
            if bfm.tracked is not None:
                bfm.tracked.lines.add(line)
        for bfm in self.bench.bfms:
            if bfm.state(line) != I and line not in bfm.line_busy:
                return bfm.data(line), 0xFF if bfm.lines[line][2] else 0
        port = self.rng.randrange(self.params.ports)
        item = await self.send(port, "RS", line)
        request = item.op.request
        value = self.bench.bfms[port].data(line)
        await self.send(port, "EV", line)
        return value, request.poison


# =============================================================================
# Random hash traffic against the linearizability check
# =============================================================================
@pyuvm.test()
class RandomHash(HashTest):
    """Hash operations and atomics from every port, mixed with coherent
    reads of the head lines and coherent requests and stores on lines in the
    same sets, which the atomics also use. Atomics also change slot and
    header words (never NEXT) of a few head lines. Three tables: 8-byte keys with room for every
    chain, 16-byte keys, and one whose overflow region runs out. Every
    response and the final table must fit one of the orders that section 7.2
    of the specification allows."""

    ops_per_port = 120
    max_cycles = 600_000

    def configure(self, bench):
        bench.configure_bfms(rsp_stall=0.2, snp_stall=0.2, snoop_delay=(0, 16), wb_gap=0.2)
        bench.configure_memory(ar_stall=0.2, aw_stall=0.2, w_stall=0.2, r_gap=0.2,
                               b_gap=0.2, latency_jitter=16, interleave=True)
        self.ops_per_port = env_int("IVTB_OPS", self.ops_per_port)

    async def body(self):
        p, bench, rng = self.params, self.bench, self.rng
        await self.first_credits()

        card = HashTableModel(CardLines(bench.memory), p.banks)
        keys = {}
        for index, (table, (key16, limit, log2, ovf_lines)) in \
                enumerate(self.table_specs().items()):
            buckets = 1 << log2
            room = buckets * (limit - 1) + p.banks
            desc = self.layout(index, key16, limit, log2, room if ovf_lines is None else ovf_lines)
            await self.program(table, desc)
            card.set_descriptor(table, desc)
            keys[table] = self.key_pool(desc, self.key_count(desc, ovf_lines))
            self.write_heads(card, table, keys[table])
        heads = [h for t in self.tables for h in self.head_lines(t)]

        # lines beside the heads, in the same sets
        pool = set()
        while len(pool) < 24:
            head = rng.choice(heads)
            pool.add(p.line_at(p.bank_of(head), p.set_of(head), rng.randrange(1, 2 * p.ways)))
        pool = sorted(pool)
        atomic_addrs = [(line << 6) + WORD_BYTES * w for line in pool[:8] for w in range(8)]
        atomic_addrs += [(head << 6) + WORD_BYTES * w for head in rng.sample(heads, 4)
                         for w in range(1, 8)]

        snapshot = dict(bench.memory.lines)
        initial = (lambda line: (snapshot.get(line, initial_value(line)), 0))
        history, tracker, traffic = self.start_hash_traffic(pool + heads, keys, atomic_addrs,
                                                            frozenset(heads))
        await bench.wait_until(lambda: all(t.done() for t in traffic), None)
        for bfm in bench.bfms:
            bfm.traffic = None
        await bench.drain(self.drain_limit)
        traffic_reads = list(self.read_lines)
        hash_ops = sum(1 for op in history.ops if op.kind in ("hash", "atomic"))
        results = {}
        for op in history.ops:
            if op.kind in ("hash", "atomic"):
                name = RESULT_NAMES[op.observed.result] if op.observed.result < 10 else "?"
                results[name] = results.get(name, 0) + 1
        self.logger.info(f"{hash_ops} hash operations and atomics, "
                         f"{len(history) - hash_ops} coherent reads and stores; results "
                         f"{results}")
        errors = results.get("ERROR", 0)

        # final table, read back coherently
        tracker.collecting = True
        final = {}
        for line in pool + heads:
            final[line] = await self.read_line(line)
        allocated = {}
        for table, desc in self.tables.items():
            region = range(desc.ovf_base, desc.ovf_base + desc.ovf_lines)
            if self.read_region(table):
                for line in region:
                    final[line] = await self.read_line(line)
            for head in self.head_lines(table):
                line = head
                for depth in range(desc.chain_limit - 1):
                    nxt = Bucket.parse(final[line][0], desc.key16).next_addr
                    if nxt == 0 or nxt & 0x3F or (nxt >> 6) not in region \
                            or (nxt >> 6) % p.banks != head % p.banks:
                        break
                    line = nxt >> 6
                    if line not in final:
                        final[line] = await self.read_line(line)
                    allocated.setdefault((table, head % p.banks), []).append(line)
        await self.check_allocation(allocated)
        self.check_memory_reads(traffic_reads, set(pool) | set(heads), allocated)
        final_read = self.final_reader(final)

        checker = self.make_checker([self.tables.get(t, Descriptor()) for t in range(16)],
                                    initial)
        started = time.monotonic()
        failures = checker.check(history, final_read)
        self.logger.info(f"linearizability: {len(checker.partitions(history))} partitions, "
                         f"{checker.explored} states searched in "
                         f"{time.monotonic() - started:.1f} s, tables checked per bank "
                         f"{sorted(checker.coupled)}")
        for failure in failures:
            self.logger.error(f"not linearizable, {failure}")
        for mismatch in checker.order_mismatches:
            self.logger.error(f"linearizable only outside the orders of section 7.2, {mismatch}")
        self.expect(errors == 0, f"{errors} hash operations or atomics answered ERROR, "
                                 f"{len(failures)} partitions not linearizable")
        self.expect_linearizable(failures, checker)

    def table_specs(self):
        """table: (16-byte keys, chain limit, LOG2_BUCKETS, overflow lines),
        where None gives room for every chain. Room for every chain, 16-byte
        keys, and a region that runs out."""
        return {0: (False, 3, 3, None), 5: (True, 2, 2, None),
                15: (False, 2, self.params.bank_bits + 1, self.params.banks)}

    def key_count(self, desc, ovf_lines):
        return desc.buckets * (desc.slots + (1 if ovf_lines is not None else 2))

    def read_region(self, table):
        return self.table_specs()[table][3] is not None

    def make_checker(self, descriptors, initial):
        return Linearizer(descriptors, self.params.banks, initial, max_states=300_000)

    async def check_allocation(self, allocated):
        """Each bank's overflow buckets are the first lines of its part of the
        region, each linked once, and the bump pointer is just past them."""
        p = self.params
        for table, desc in self.tables.items():
            for bank in range(p.banks):
                lines = sorted(allocated.get((table, bank), []))
                start = desc.bump_start(bank, p.banks)
                expected = [start + i * p.banks for i in range(len(lines))]
                self.expect(lines == expected,
                            f"table {table} bank {bank}: overflow buckets linked "
                            f"{[hex(x) for x in lines]}, expected {[hex(x) for x in expected]}")
                pointer = await self.read_bump(bank, table)
                self.expect(pointer == start + len(lines) * p.banks,
                            f"BUMP({bank},{table}) reads line {pointer:#x}, expected "
                            f"{start + len(lines) * p.banks:#x} after {len(lines)} allocations")

    def check_memory_reads(self, events, known, allocated):
        """Every line the block reads is one the model touches, and an
        overflow bucket is never fetched before it has been written back."""
        overflow = {line for lines in allocated.values() for line in lines}
        written = set()
        for kind, line, cycle in events:
            if kind == "write":
                written.add(line)
            elif kind == "read":
                in_region = any(d.in_overflow(line) for d in self.tables.values())
                self.expect(line in known or line in overflow or in_region,
                            f"memory read of line {line:#x} at cycle {cycle}, which no "
                            f"operation of the test touches")
                self.expect(not in_region or line in written,
                            f"overflow line {line:#x} read from memory at cycle {cycle} "
                            f"before it was ever written")


# =============================================================================
# Reset in the middle of hash traffic
# =============================================================================
@pyuvm.test()
class ResetMidHash(HashTest):
    """Reset lands in the middle of random hash traffic. In the first cycle
    after the ports return their credits, one port sends an Atomic and
    another a Probe of a table that reset disabled. The table is then
    programmed again, its bump pointers are restored from the chains in
    memory, and operations one at a time must match the model over what
    memory kept."""

    max_cycles = 200_000

    def configure(self, bench):
        bench.configure_bfms(rsp_stall=0.2, snp_stall=0.2, snoop_delay=(0, 10))
        bench.configure_memory(latency_jitter=10, interleave=True)

    async def body(self):
        p, bench, rng = self.params, self.bench, self.rng
        await self.first_credits()
        table = 3
        desc = self.layout(0, False, 3, 3, 8 * 2 + 2 * p.banks)
        await self.program(table, desc)
        card = HashTableModel(CardLines(bench.memory), p.banks)
        card.set_descriptor(table, desc)
        keys = self.key_pool(desc, 40)
        self.write_heads(card, table, keys)
        pool = sorted({p.line_at(b, s, 1) for b in range(p.banks) for s in range(2)})
        atomic_addrs = [(line << 6) + WORD_BYTES * w for line in pool for w in range(8)]
        # the atomics change these lines, so their reads are not checked before the reset
        ignored = Tracker(History(), pool)
        for bfm in bench.bfms:
            bfm.tracked = ignored
            bfm.traffic = HashTraffic(random.Random(rng.getrandbits(32)), pool, 200,
                                      {table: desc}, {table: keys}, atomic_addrs,
                                      lambda port, op: None, hash_rate=0.6)
        await bench.cycles(rng.randrange(300, 600))
        await bench.wait_until(lambda: sum(r.opcode >= OP_PROBE for b in bench.bfms
                                           for r in b.outstanding.values()) >= 2,
                               5000, "two hash operations or atomics in flight")
        in_flight = sum(len(b.outstanding) for b in bench.bfms)
        self.logger.info(f"reset with {in_flight} requests outstanding")
        for bfm in bench.bfms:
            bfm.traffic = None
        bench.assert_reset()
        await bench.cycles(10)

        # queued now, sent in the first cycle with a credit
        atomic_line = pool[0]
        first = [HashOp(OP_ATOMIC, addr=(atomic_line << 6) + 16, atomic_op=ATOMIC_ADD,
                        value=5),
                 HashOp(OP_PROBE, table=table, key=keys[0])]
        bench.bfms[0].enqueue(first[0])
        bench.bfms[1 % p.ports].enqueue(first[1])
        bench.release_reset()
        lines = DictLines(default=lambda line: bench.memory.peek(line))
        model = HashTableModel(lines, p.banks)
        expected_atomic = model.atomic((atomic_line << 6) + 16, ATOMIC_ADD, 5)
        expected_probe = model.hash_op(OP_PROBE, table, keys[0])
        for op in first:
            await self.wait_op(op, p.sets + 2000)
        for port, op in ((0, first[0]), (1 % p.ports, first[1])):
            credit = bench.bfms[port].credit_cycles
            after = [c for c in credit if c >= bench.release_cycle]
            self.expect(after and op.request.accept_cycle == after[0] + 1,
                        f"{op} accepted at cycle {op.request.accept_cycle}, first credit "
                        f"after reset at {after[0] if after else None}")
        self.expect_response(first[0], expected_atomic, "first Atomic after reset: ")
        self.expect(expected_probe.result == RES_ERROR, "model: table enabled after reset")
        self.expect_response(first[1], expected_probe, "Probe of a table disabled by reset: ")

        # table back, pointers restored past the chains memory kept
        await self.program(table, desc)
        model.set_descriptor(table, desc)
        used = {}
        for index in range(desc.buckets):
            head = desc.head_of_index(index)
            for line in model.chain_lines(table, head)[1:]:
                if desc.in_overflow(line) and line % p.banks == head % p.banks:
                    used[head % p.banks] = max(used.get(head % p.banks, 0), line)
        for bank in range(p.banks):
            start = desc.bump_start(bank, p.banks)
            pointer = used[bank] + p.banks if bank in used else start
            await self.write_bump(bank, table, pointer)
            model.set_bump_pointer(bank, table, pointer)
        self.logger.info(f"pointers restored: {used}")

        # one at a time against the model
        opcodes = [OP_PROBE, OP_INSERT, OP_UPSERT_ADD, OP_DELETE]
        answered = {}
        for step in range(60):
            port = rng.randrange(p.ports)
            if step % 6 == 5:
                addr = rng.choice(atomic_addrs)
                operation = rng.choice([ATOMIC_ADD, ATOMIC_CAS])
                value, compare = rng.getrandbits(8), rng.getrandbits(1)
                expected = model.atomic(addr, operation, value, compare)
                op = await self.hash_op(port, OP_ATOMIC, addr=addr, atomic_op=operation,
                                        value=value, compare=compare)
            else:
                opcode, key = rng.choice(opcodes), rng.choice(keys)
                value = rng.getrandbits(64)
                expected = model.hash_op(opcode, table, key, value)
                op = await self.hash_op(port, opcode, table=table, key=key, value=value)
            self.expect_response(op, expected, f"step {step} after reset: ")
            answered[RESULT_NAMES[expected.result]] = answered.get(
                RESULT_NAMES[expected.result], 0) + 1
        self.logger.info(f"results after reset {answered}")


# =============================================================================
# Misses of an atomic and a probe meeting in one bank
# =============================================================================
@pyuvm.test()
class MissPairs(HashTest):
    """An Atomic and a Probe that both miss reach one bank a few cycles
    apart, in both orders, at every gap from 0 to 12 cycles. Their fills
    return close together; both answers must match the model."""

    gaps = range(13)

    async def body(self):
        p, bench = self.params, self.bench
        await self.first_credits()
        table = 2
        desc = self.layout(0, False, 1, 7, 0)
        await self.program(table, desc)
        card = HashTableModel(CardLines(bench.memory), p.banks)
        card.set_descriptor(table, desc)
        for index in range(desc.buckets):
            card.write_bucket(desc.head_of_index(index), Bucket(False, version=index))
        cached = HashTableModel(DictLines(default=bench.memory.peek), p.banks)
        heads = {}
        for key in self.key_pool(desc, 4 * desc.buckets):
            heads.setdefault(desc.head(key), key)
        free_heads = {b: sorted(h for h in heads if h % p.banks == b) for b in range(p.banks)}
        tag = 1
        for gap in self.gaps:
            for atomic_first in (True, False):
                bank = tag % p.banks
                head = free_heads[bank].pop(0)
                line = p.line_at(bank, 9, tag)
                tag += 1
                atomic = HashOp(OP_ATOMIC, addr=(line << 6) + 8, atomic_op=ATOMIC_ADD, value=1)
                probe = HashOp(OP_PROBE, table=table, key=heads[head])
                first, second = (atomic, probe) if atomic_first else (probe, atomic)
                bench.bfms[0].enqueue(first)
                await bench.wait_until(lambda: first.request is not None, 100, "first sent")
                await bench.cycles(gap)
                bench.bfms[1 % p.ports].enqueue(second)
                expected_atomic = cached.atomic((line << 6) + 8, ATOMIC_ADD, 1)
                expected_probe = card.hash_effect(OP_PROBE, table, heads[head]).response
                for op in (atomic, probe):
                    await self.wait_op(op, 5000)
                what = (f"gap {gap}, {'Atomic' if atomic_first else 'Probe'} first: ")
                self.expect_response(atomic, expected_atomic, what)
                self.expect_response(probe, expected_probe, what)
                self.logger.info(f"{what}Atomic line {line:#x} [{atomic.request.accept_cycle}, "
                                 f"{atomic.request.done_cycle}], Probe head {head:#x} "
                                 f"[{probe.request.accept_cycle}, {probe.request.done_cycle}]")
                await bench.cycles(30)


# =============================================================================
# Last overflow line of a bank taken in acceptance order
# =============================================================================
@pyuvm.test()
class TableFullOrder(HashTest):
    """Two resident chains of one bank are full and the bank has one overflow
    line left. An Insert on the first chain must recall a copy of its head
    from an L1 that answers late; an Insert on the second chain, accepted a few cycles
    later, has nothing to wait for. The older one must get the line and the
    younger one TABLE_FULL, at every gap from 0 to 8 cycles."""

    def configure(self, bench):
        bench.configure_bfms(snoop_delay=(40, 40))

    async def body(self):
        p, bench = self.params, self.bench
        await self.first_credits()
        for gap in range(9):
            table = gap % 16
            desc = self.layout(gap, False, 2, p.bank_bits + 1, p.banks)
            await self.program(table, desc)
            lines = DictLines(default=bench.memory.peek)
            model = HashTableModel(lines, p.banks)
            model.set_descriptor(table, desc)
            keys = self.key_pool(desc, 20 * desc.buckets)
            by_head = {}
            for key in keys:
                by_head.setdefault(desc.head(key), []).append(key)
            for index in range(desc.buckets):
                head = desc.head_of_index(index)
                stored = by_head[head][:3]
                bucket = Bucket(False, version=10, occupancy=0b111,
                                slots=[(k, k & 0xFFFF) for k in stored])
                bench.memory.write(head, bucket.value(), False)
            bank = gap % p.banks
            first, second = [h for h in (desc.head_of_index(i) for i in range(desc.buckets))
                             if h % p.banks == bank][:2]
            for head in (first, second):
                warm = await self.hash_op(3 % p.ports, OP_PROBE, table=table,
                                          key=by_head[head][0])
                self.expect_response(warm, model.hash_op(OP_PROBE, table, by_head[head][0]),
                                     "warm-up: ")
            await self.send(1 % p.ports, "RS", first)
            older = HashOp(OP_INSERT, table=table, key=by_head[first][3], value=0xA)
            younger = HashOp(OP_INSERT, table=table, key=by_head[second][3], value=0xB)
            expected = [model.hash_op(OP_INSERT, table, by_head[first][3], 0xA),
                        model.hash_op(OP_INSERT, table, by_head[second][3], 0xB)]
            bench.bfms[0].enqueue(older)
            await bench.wait_until(lambda: older.request is not None, 100, "older Insert sent")
            await bench.cycles(gap)
            bench.bfms[2 % p.ports].enqueue(younger)
            for op in (older, younger):
                await self.wait_op(op, 5000)
            what = f"gap {gap}: "
            self.expect_response(older, expected[0], what)
            self.expect_response(younger, expected[1], what)
            self.logger.info(f"{what}older [{older.request.accept_cycle}, "
                             f"{older.request.done_cycle}] {older.request.response}, younger "
                             f"[{younger.request.accept_cycle}, {younger.request.done_cycle}] "
                             f"{younger.request.response}")


# =============================================================================
# Targets
# =============================================================================
class ProbeTarget(HashTest):
    """A table of single-bucket chains, three keys in each head, made
    resident by one Probe of every head."""

    log2_buckets = 6

    async def resident_table(self):
        p, bench = self.params, self.bench
        await self.first_credits()
        table = 1
        desc = self.layout(0, False, 1, self.log2_buckets, 0)
        await self.program(table, desc)
        card = HashTableModel(CardLines(bench.memory), p.banks)
        card.set_descriptor(table, desc)
        keys = self.key_pool(desc, 4 * desc.buckets)
        for index in range(desc.buckets):
            bucket = Bucket(False, version=self.rng.getrandbits(32))
            card.write_bucket(desc.head_of_index(index), bucket)
        stored = []
        for key in keys:
            bucket = card.read_bucket(table, desc.head(key))
            slot = bucket.free_slot()
            if slot is None:
                continue
            bucket.slots[slot] = (key, self.rng.getrandbits(64))
            bucket.occupancy |= 1 << slot
            card.write_bucket(desc.head(key), bucket)
            stored.append(key)
        firsts = {}
        for key in stored + keys:
            firsts.setdefault(desc.head(key), key)
        ops = []
        for index, key in enumerate(firsts.values()):
            ops.append(await self.hash_op(index % p.ports, OP_PROBE, table=table, key=key,
                                          wait=False))
        for op in ops:
            await self.wait_op(op, 20_000)
            self.expect_response(op, card.hash_effect(OP_PROBE, table, op.key).response,
                                 "warm-up: ")
        await bench.cycles(50)
        return table, card, stored, keys


@pyuvm.test()
class ProbeHitLatency(ProbeTarget):
    """Unloaded resident probe hit: acceptance to the response beat."""

    target = 18

    async def body(self):
        p = self.params
        table, card, stored, _ = await self.resident_table()
        latencies = []
        for index in range(4 * p.banks):
            key = stored[index * len(stored) // (4 * p.banks)]
            op = await self.hash_op(index % p.ports, OP_PROBE, table=table, key=key)
            expected = card.hash_effect(OP_PROBE, table, key).response
            self.expect(expected.result == RES_HIT, "latency key is not stored in the table")
            self.expect_response(op, expected)
            request = op.request
            latencies.append(request.first_beat_cycle - request.accept_cycle)
            await self.bench.cycles(20)
        worst = max(latencies)
        print(f"IVTB_METRIC probe_hit_latency_max={worst} min={min(latencies)} "
              f"target={self.target}")
        self.expect(worst <= self.target,
                    f"resident probe hit latency {worst} cycles, target {self.target}")


@pyuvm.test()
class ProbeThroughput(ProbeTarget):
    """Every port probes random keys of the resident table as fast as its
    credits allow; three in four keys are stored."""

    target = 3.0
    log2_buckets = 9
    probes_per_port = 150
    max_cycles = 200_000

    async def body(self):
        p, bench, rng = self.params, self.bench, self.rng
        table, card, stored, keys = await self.resident_table()
        absent = [k for k in keys if k not in set(stored)]
        ops = []
        for port in range(p.ports):
            for _ in range(self.probes_per_port):
                key = rng.choice(stored) if rng.random() < 0.75 or not absent \
                    else rng.choice(absent)
                ops.append(await self.hash_op(port, OP_PROBE, table=table, key=key,
                                              wait=False))
        for op in ops:
            await self.wait_op(op, 50_000)
        hits = 0
        for op in ops:
            expected = card.hash_effect(OP_PROBE, table, op.key).response
            hits += expected.result == RES_HIT
            self.expect_response(op, expected)
        first = min(op.request.accept_cycle for op in ops)
        last = max(op.request.done_cycle for op in ops)
        rate = len(ops) / (last - first + 1)
        print(f"IVTB_METRIC probe_throughput={rate:.3f} probes={len(ops)} hits={hits} "
              f"cycles={last - first + 1} target={self.target}")
        self.expect(rate >= self.target,
                    f"{rate:.3f} probes per cycle with every port probing, target "
                    f"{self.target}")

