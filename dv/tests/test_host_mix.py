# -----------------------------------------------------------------------------
# test_host_mix.py : host DMA beside hash operations and atomics
# -----------------------------------------------------------------------------

import random

import cocotb
import pyuvm
from cocotbext.axi import AxiBurstType

from env.l1_bfm import HashOp
from env.host_agent import HostMonitor
from model.coherent import LINE_MASK, initial_value, set_word
from model.hash_table import (ATOMIC_ADD, ATOMIC_CAS, ATOMIC_SWAP, ATOMIC_UMAX, ATOMIC_XOR,
                              OP_ATOMIC, OP_DELETE, OP_INSERT, OP_PROBE, OP_UPSERT_ADD, RES_ERROR,
                              RES_POISON, RESULT_NAMES, Bucket,
                              CardLines, Descriptor, DictLines, HashTableModel)
from model.host import (LANES, LINE_BYTES, OKAY, SLVERR, HostCoherentModel, beat_bytes,
                        byte_bits, whole_words, words_of)
from model.linearize import History, Linearizer, Operation
from tests.test_hash import WORD_BYTES, HashTest
from tests.test_top import env_int

HOST_WRITE = "host_write"
HOST_READ = "host_read"
ENGINES = -1
HOST_WRITE_PORT = 500
HOST_READ_PORT = 1000
STORE_PORT = 100_000
FULL_LINE = (1 << LINE_BYTES) - 1
KEY8_PAYLOAD = 8
KEY16_PAYLOAD = 16


# =============================================================================
# Lines checked by the linearizability search instead of the host model
# =============================================================================
class MixModel(HostCoherentModel):
    """The host coherent model, except for owned lines, whose values hash
    operations and atomics change. Host writes to them are left to the
    test's own check, and an engine read of one goes to owned_read."""

    def __init__(self, num_ports, memory, owned):
        super().__init__(num_ports, memory)
        self.owned = owned
        self.owned_read = None

    def host_write_arrived(self, op, cycle):
        if op.line not in self.owned:
            super().host_write_arrived(op, cycle)

    def host_write_done(self, op, cycle):
        if op.line not in self.owned:
            super().host_write_done(op, cycle)
        else:
            self.retired += 1

    def check_read(self, port, line, value, poison_words, cycle=None, since=None,
                   exclusive=False):
        if line not in self.owned:
            super().check_read(port, line, value, poison_words, cycle, since, exclusive)
        elif self.owned_read is None:
            self.fail(f"port {port} read line {line:#x}, which no check of the test covers")
        else:
            self.owned_read(port, line, value, poison_words, cycle)


class HostLineRead:
    """The bytes of one line that a host read burst returned, with the byte
    mask and response of each of its beats."""

    __slots__ = ("burst", "line", "start", "end", "value", "beats")

    def __init__(self, burst, line, start, end, value, beats):
        self.burst = burst
        self.line = line
        self.start = start
        self.end = end
        self.value = value
        self.beats = beats

    @property
    def mask(self):
        mask = 0
        for beat_mask, _ in self.beats:
            mask |= beat_mask
        return mask


class MixMonitor(HostMonitor):
    """Host port monitor that hands the reads of owned lines, whole or
    partial, to the test, with the cycle of their address and of their first
    data beat."""

    def __init__(self, bench, owned):
        self.owned = owned
        self.line_reads = []
        self.line_writes = []
        super().__init__(bench)
        self.watchers.append(self._writes_done)

    def _check_read_group(self, burst, line, beats):
        if line not in self.owned:
            super()._check_read_group(burst, line, beats)
            return
        value, seen = 0, []
        for k in beats:
            data, resp, _ = burst.transfers[k]
            if resp not in (OKAY, SLVERR):
                self.fail(f"{burst} line {line:#x}: beat {k} answered {self._resp(resp)}")
            mask = 0
            for addr in beat_bytes(burst.beats[k], burst.size):
                offset = addr % LINE_BYTES
                value |= ((data >> (8 * (addr % LANES))) & 0xFF) << (8 * offset)
                mask |= 1 << offset
            seen.append((mask, resp))
        first = burst.transfers[beats[0]][2]
        self.line_reads.append(HostLineRead(burst, line, burst.cycle, first, value, seen))
        self._check_no_copy(line, burst, first, exclusive_only=True)

    def _writes_done(self, kind, burst, cycle):
        if kind != "write" or burst.fixed:
            return
        for op in burst.ops.values():
            if op.line in self.owned:
                self.line_writes.append((op, burst.cycle, cycle))


# =============================================================================
# Linearizability with host line operations
# =============================================================================
class HostLineWrite(Operation):
    __slots__ = ()

    def describe(self):
        line, mask, data = self.args
        return (f"host {self.label} [{self.accept}, {self.done}] write of line {line:#x} "
                f"bytes {mask:#018x} data {data:#x}")


class HostLineReadOp(Operation):
    __slots__ = ()

    def describe(self):
        line, beats = self.args
        shown = ", ".join(f"bytes {mask:#018x} {'SLVERR' if resp == SLVERR else 'OKAY'}"
                          for mask, resp in beats)
        return (f"host {self.label} [{self.accept}, {self.done}] read of line {line:#x}: "
                f"{shown}, data {self.observed:#x}")


class HostLinearizer(Linearizer):
    """The linearizability check with host line writes and host line reads
    as two more kinds of operation. A host line read may take effect anywhere
    between its address handshake and its first data beat. A beat answers
    SLVERR exactly when one of its words is poisoned, and every other byte
    it returns must equal the line's. In a chain partition the overflow
    buckets sit on lines of its own, so a read of a head does not compare
    NEXT bytes that point to a valid overflow bucket."""

    def step(self, part, state, op):
        if op.kind == HOST_READ:
            return self.read_step(part, state, op)
        if op.kind != HOST_WRITE:
            return super().step(part, state, op)
        line, mask, data = op.args
        lines, bump = state
        table, read = self._reader(lines, part)
        value, poison = read(line)
        bits = byte_bits(mask)
        table[line] = ((value & ~bits & LINE_MASK) | (data & bits), poison & ~whole_words(mask))
        state = tuple(sorted((each, v, p) for each, (v, p) in table.items()))
        return True, (state, bump), None


    def read_step(self, part, state, op):
        line, beats = op.args
        lines, _ = state
        _, read = self._reader(lines, part)
        value, poison = read(line)
        skipped = 0
        if part.kind == "chain":
            desc = self.descriptors[part.table]
            pointer = value & NEXT_BYTES_VALUE
            if pointer and self._valid_next(desc, part.head, pointer):
                skipped = NEXT_BYTES
        for mask, resp in beats:
            bad = poison & words_of(offset for offset in range(LINE_BYTES) if mask >> offset & 1)
            if resp != (SLVERR if bad else OKAY):
                return False, state, (value, poison)
            bits = byte_bits(mask & ~skipped)
            if not bad and (value ^ op.observed) & bits:
                return False, state, (value, poison)
        return True, state, (value, poison)


NEXT_BYTES = 0x1F
NEXT_BYTES_VALUE = (1 << 40) - 1


def add_host_ops(history, monitor):
    """Host line writes, one pseudo-port per AXI ID so that same-ID writes keep
    their order, and host line reads, each on a pseudo-port of its own."""
    for op, start, end in monitor.line_writes:
        entry = HostLineWrite(HOST_WRITE_PORT + op.axi_id, HOST_WRITE, start, end,
                              (op.line, op.mask, op.data), None, label=f"id {op.axi_id}")
        history._add(entry)
    for index, read in enumerate(monitor.line_reads):
        entry = HostLineReadOp(HOST_READ_PORT + index, HOST_READ, read.start, read.end,
                               (read.line, read.beats), read.value,
                               label=f"id {read.burst.axi_id}")
        history._add(entry)


# =============================================================================
# Base test
# =============================================================================
class HostMixTest(HashTest):
    """Hash operations and atomics from the engines beside host DMA. Engine
    operations on one line or one chain must take effect in acceptance
    order, so in the directed tests they share one pseudo-port of the check,
    and each host line operation may take effect anywhere in its interval."""

    host_port = True
    max_cycles = 200_000
    min_overlaps = 4
    coupled = ()

    def configure(self, bench):
        self.owned = set()
        model = MixModel(self.params.ports, bench.memory, self.owned)
        bench.model = model
        for bfm in bench.bfms:
            bfm.model = model
        bench.host_monitor = MixMonitor(bench, self.owned)
        self.monitor = bench.host_monitor
        self.engine_ops = []

    @property
    def host(self):
        return self.bench.host

    # -------------------------------------------------------------------------
    # Tables in card memory
    # -------------------------------------------------------------------------
    async def table_with_keys(self, table, index, key16, log2, per_head):
        """A table of single-bucket chains whose heads each hold up to
        per_head stored keys; returns the descriptor and the stored keys by
        head."""
        desc = self.layout(index, key16, 1, log2, 0)
        await self.program(table, desc)
        card = HashTableModel(CardLines(self.bench.memory), self.params.banks)
        card.set_descriptor(table, desc)
        stored = {}
        keys = self.key_pool(desc, desc.buckets * 8)
        for head in self.head_lines(table):
            card.write_bucket(head, Bucket(key16, version=self.rng.getrandbits(32),
                                           reserved=self.rng.getrandbits(24)))
        for key in keys:
            head = desc.head(key)
            if len(stored.get(head, [])) >= per_head:
                continue
            bucket = card.read_bucket(table, head)
            slot = bucket.free_slot()
            bucket.slots[slot] = (key, self.rng.getrandbits(64))
            bucket.occupancy |= 1 << slot
            card.write_bucket(head, bucket)
            stored.setdefault(head, []).append(key)
        self.owned.update(self.head_lines(table))
        absent = [k for k in keys if k not in {s for v in stored.values() for s in v}]
        return desc, stored, absent

    def serial_model(self):
        """Sequential model over card memory as it is now."""
        snapshot = dict(self.bench.memory.lines)
        lines = DictLines(default=lambda line: snapshot.get(line, initial_value(line)))
        model = HashTableModel(lines, self.params.banks)
        for table, desc in self.tables.items():
            model.set_descriptor(table, desc)
        return model, snapshot

    # -------------------------------------------------------------------------
    # Traffic
    # -------------------------------------------------------------------------
    def engine(self, port, op):
        self.engine_ops.append(op)
        self.bench.bfms[port].enqueue(op)
        return op

    def spread(self, plan, rate=0.06):
        """Feeds each port's list of ops into its queue, one at a time with
        random gaps; returns a task that ends when every op is answered."""
        bench, rng = self.bench, random.Random(self.rng.getrandbits(32))
        pending = {port: list(ops) for port, ops in plan.items()}

        def feed(cycle):
            for port, ops in pending.items():
                bfm = bench.bfms[port]
                if ops and not bfm.queue and rng.random() < rate:
                    self.engine(port, ops.pop(0))

        async def run():
            bench.cycle_hooks.append(feed)
            await bench.wait_until(lambda: not any(pending.values()), 50_000, "ops queued")
            bench.cycle_hooks.remove(feed)
            for ops in plan.values():
                for op in ops:
                    await self.wait_op(op, 20_000)

        return cocotb.start_soon(run())

    async def host_write(self, addr, data, axi_id, size=5, delay=0):
        await self.bench.cycles(delay)
        resp = await self.host.write(addr, bytes(data), axi_id, size=size)
        self.expect(resp == OKAY, f"host write at {addr:#x} answered {resp}")

    async def host_read(self, line, axi_id, delay=0):
        await self.bench.cycles(delay)
        answer = await self.host.read(line * LINE_BYTES, LINE_BYTES, axi_id)
        self.expect(answer is not None and answer[0] == OKAY,
                    f"host read of line {line:#x} answered {answer and answer[0]}")
        return int.from_bytes(answer[1], "little")

    async def partial_read(self, line, rng, axi_id, delay=0, header=False):
        """A read of some bytes of a line, narrow or full width, judged by
        the monitor and the linearizability check; with header set it covers
        NEXT. Poisoned beats answer SLVERR, so no response is expected here."""
        await self.bench.cycles(delay)
        size = rng.choice([0, 2, 3, 5])
        if header:
            offset = rng.randrange(0, 5)
        else:
            offset = rng.randrange(LINE_BYTES)
        length = rng.randint(1, LINE_BYTES - offset)
        answer = await self.host.read(line * LINE_BYTES + offset, length, axi_id, size=size)
        self.expect(answer is not None, f"host read of line {line:#x} was flushed")

    async def fixed_burst(self, line, rng, axi_id, delay=0):
        """A FIXED burst, read or write, which must change nothing."""
        await self.bench.cycles(delay)
        offset = 8 * rng.randrange(8)
        if rng.random() < 0.5:
            data = bytes(rng.getrandbits(8) for _ in range(8 * rng.randint(1, 4)))
            resp = await self.host.write(line * LINE_BYTES + offset, data, axi_id,
                                         burst=AxiBurstType.FIXED, size=3)
        else:
            answer = await self.host.read(line * LINE_BYTES + offset, 8 * rng.randint(1, 4),
                                          axi_id, burst=AxiBurstType.FIXED, size=3)
            resp = answer and answer[0]
        self.expect(resp == SLVERR, f"FIXED burst to line {line:#x} answered {resp}")

    async def final_lines(self, lines):
        """Whole-line host reads once every port is idle."""
        await self.bench.wait_until(lambda: all(b.idle() for b in self.bench.bfms), 20_000,
                                    "engines idle")
        final = {}
        for line in sorted(lines):
            final[line] = (await self.host_read(line, 3), 0)
        return final

    # -------------------------------------------------------------------------
    # Judging
    # -------------------------------------------------------------------------
    def engine_history(self, history):
        """Engine hash operations and atomics in acceptance order, on one
        pseudo-port."""
        ops = sorted(self.engine_ops, key=lambda o: (o.request.accept_cycle,
                                                     self.port_of(o)))
        for op in ops:
            request = op.request
            if op.kind == "ATOMIC":
                history.add_atomic(ENGINES, request.accept_cycle, request.done_cycle, op.addr,
                                   op.atomic_op, op.value, op.compare, request.response,
                                   label=f"port {self.port_of(op)}")
            else:
                history.add_hash(ENGINES, request.accept_cycle, request.done_cycle, op.table,
                                 op.opcode, op.key, op.value, request.response,
                                 label=f"port {self.port_of(op)}")

    def port_of(self, op):
        return next(b.port for b in self.bench.bfms if op.request in b.completed)

    def judge(self, initial, final, what):
        history = History()
        self.engine_history(history)
        add_host_ops(history, self.monitor)
        checker = HostLinearizer([self.tables.get(t, Descriptor()) for t in range(16)],
                                 self.params.banks, initial, coupled_tables=self.coupled,
                                 max_states=300_000)

        final_read = self.final_reader(final)

        failures = checker.check(history, final_read, acceptance_first=False)
        host_ops = len(self.monitor.line_writes) + len(self.monitor.line_reads)
        overlaps = self.overlaps()
        results = {}
        for op in self.engine_ops:
            result = op.request.response.result
            name = RESULT_NAMES[result] if result < len(RESULT_NAMES) else str(result)
            results[name] = results.get(name, 0) + 1
        self.logger.info(f"{what}: {len(self.engine_ops)} engine operations, {host_ops} host "
                         f"line operations, {overlaps} of them in flight with an engine "
                         f"operation on their line, {checker.explored} states searched; "
                         f"results {results}")
        span = (min(o.request.accept_cycle for o in self.engine_ops),
                max(o.request.done_cycle for o in self.engine_ops))
        print(f"IVTB_METRIC engine_ops={len(self.engine_ops)} host_line_ops={host_ops} "
              f"overlapping={overlaps} engine_cycles={span[1] - span[0]}")
        for failure in failures:
            self.logger.error(f"not linearizable, {failure}")
        self.expect(not failures, f"{what}: {len(failures)} partitions fit no order; first: "
                                  f"{failures[0] if failures else ''}")
        self.expect(overlaps >= self.min_overlaps, f"{what}: only {overlaps} host line "
                                                   f"operations met an engine operation")

    def overlaps(self):
        """Host line operations in flight together with an engine operation
        on their line (the head, for a hash operation)."""
        spans = {}
        for op in self.engine_ops:
            line = op.line if op.kind == "ATOMIC" else self.tables[op.table].head(op.key)
            spans.setdefault(line, []).append((op.request.accept_cycle,
                                                      op.request.done_cycle))
        host = [(w[0].line, w[1], w[2]) for w in self.monitor.line_writes]
        host += [(r.line, r.start, r.end) for r in self.monitor.line_reads]
        return sum(1 for line, start, end in host
                   if any(a <= end and d >= start for a, d in spans.get(line, ())))


# =============================================================================
# Host reads of buckets beside inserts
# =============================================================================
@pyuvm.test()
class HostMixReadInserts(HostMixTest):
    """Engines insert, upsert and probe keys of four heads while the host
    reads those heads whole, from two IDs. Every host read must show each
    operation whose response came before the read's address was accepted,
    none accepted after its first data beat, and the chain as acceptance
    order leaves it at some point in between."""

    async def body(self):
        p, rng = self.params, self.rng
        await self.first_credits()
        desc, stored, absent = await self.table_with_keys(0, 0, False, 2, 1)
        heads = self.head_lines(0)
        _, snapshot = self.serial_model()
        plan = {}
        for port in range(p.ports):
            ops = []
            for _ in range(env_int("IVTB_MIX_OPS", 12)):
                opcode = rng.choice([OP_INSERT, OP_INSERT, OP_UPSERT_ADD, OP_PROBE])
                key = rng.choice(absent[:10] + [k for v in stored.values() for k in v])
                ops.append(HashOp(opcode, table=0, key=key, value=rng.getrandbits(64)))
            plan[port] = ops
        engines = self.spread(plan)
        readers = [cocotb.start_soon(self.read_loop(heads, axi_id, engines))
                   for axi_id in (1, 2, 1, 2)]
        await engines
        for task in readers:
            await task
        final = await self.final_lines(heads)
        self.judge(lambda line: (snapshot.get(line, initial_value(line)), 0), final,
                   "reads beside inserts")

    async def read_loop(self, heads, axi_id, engines, least=10):
        count = 0
        while count < least or not engines.done():
            await self.host_read(self.rng.choice(heads), axi_id, delay=self.rng.randrange(4))
            count += 1


@pyuvm.test()
class HostMixPartialReads(HostMixReadInserts):
    """The same traffic, with the host reading parts of the heads: one byte
    to the whole line, narrow and full-width beats, half of them from the
    header, so NEXT, VERSION and OCCUPANCY are read while inserts change
    them."""

    async def read_loop(self, heads, axi_id, engines, least=10):
        count = 0
        while count < least or not engines.done():
            await self.partial_read(self.rng.choice(heads), self.rng, axi_id,
                                    delay=self.rng.randrange(4),
                                    header=self.rng.random() < 0.5)
            count += 1


# =============================================================================
# Host writes of NEXT and of overflow lines
# =============================================================================
@pyuvm.test()
class HostMixChainWrites(HostMixTest):
    """One head with a full bucket and room for one overflow bucket. Engines
    insert, upsert, probe and delete its keys, so inserts link overflow
    buckets, while the host rewrites the head's NEXT bytes (zero, a line of
    the bank's part of the region, or a pointer with low bits set, which is
    corrupt), writes whole bucket images and single payload words into those
    region lines, and reads parts of the head and of the region. The table
    is checked one bank at a time with the real bump pointer, and every
    region line of the bank is read back at the end."""

    coupled = (0,)
    min_overlaps = 3

    def configure(self, bench):
        super().configure(bench)
        # corrupt chains are logged and raise the interrupt
        bench.irq_allowed = True

    async def body(self):
        p, rng = self.params, self.rng
        await self.first_credits()
        desc, stored, absent = await self.table_with_keys(0, 0, False, 1, 3)
        desc.chain_limit = 2
        desc.ovf_lines = 4 * p.banks
        await self.program(0, desc)
        head = next(h for h, keys in stored.items() if len(keys) == 3)
        bank = p.bank_of(head)
        region = list(range(desc.bump_start(bank, p.banks), desc.ovf_base + desc.ovf_lines,
                            p.banks))
        self.owned.update(region)
        keys = stored[head] + [k for k in absent if desc.head(k) == head][:6]
        self.expect(len(keys) == 9, f"head {head:#x} has {len(keys)} keys, the test needs 9")
        snapshot = dict(self.bench.memory.lines)

        plan = {}
        for port in range(p.ports):
            plan[port] = []
            for _ in range(env_int("IVTB_MIX_OPS", 14)):
                opcode = rng.choice([OP_INSERT, OP_INSERT, OP_UPSERT_ADD, OP_PROBE, OP_DELETE])
                plan[port].append(HashOp(opcode, table=0, key=rng.choice(keys),
                                         value=rng.getrandbits(16)))
        engines = self.spread(plan)
        tasks = [cocotb.start_soon(self.next_writer(head, region, 5, engines)),
                 cocotb.start_soon(self.region_writer(region, keys, 6, engines)),
                 cocotb.start_soon(self.reader([head] + region, 7, engines))]
        await engines
        for task in tasks:
            await task
        final = await self.final_lines([head] + region)
        self.judge(lambda line: (snapshot.get(line, initial_value(line)), 0), final,
                   "NEXT and overflow writes beside inserts")

    async def next_writer(self, head, region, axi_id, engines, least=4):
        """NEXT in turn a corrupt pointer (bit 3 set), which is left for
        longer so that walks meet it, zero and two lines of the region."""
        rng, count = self.rng, 0
        while count < least or not engines.done():
            pointer = rng.choice(region) * LINE_BYTES
            if count % 4 == 0:
                pointer |= 8
            elif count % 4 == 1:
                pointer = 0
            await self.host_write(head * LINE_BYTES, pointer.to_bytes(5, "little"), axi_id,
                                  size=0, delay=rng.randrange(20))
            self.logger.info(f"NEXT of {head:#x} written {pointer:#x} at cycle {self.bench.cycle}")
            if pointer & 8:
                await self.bench.cycles(150)
            count += 1

    async def region_writer(self, region, keys, axi_id, engines, least=4):
        rng, count = self.rng, 0
        while count < least or not engines.done():
            line = rng.choice(region)
            if rng.random() < 0.5:
                image = Bucket(False, version=rng.getrandbits(32),
                               occupancy=rng.getrandbits(3), reserved=rng.getrandbits(24),
                               slots=[(key, rng.getrandbits(64)) for key in
                                      rng.sample(keys, 3)])
                await self.host_write(line * LINE_BYTES, image.value().to_bytes(64, "little"),
                                      axi_id, delay=rng.randrange(20))
            else:
                offset = 16 + 16 * rng.randrange(3) + KEY8_PAYLOAD
                await self.host_write(line * LINE_BYTES + offset,
                                      rng.getrandbits(64).to_bytes(8, "little"), axi_id,
                                      size=3, delay=rng.randrange(20))
            count += 1

    async def reader(self, lines, axi_id, engines, least=4):
        rng, count = self.rng, 0
        while count < least or not engines.done():
            line = rng.choice(lines)
            await self.partial_read(line, rng, axi_id, delay=rng.randrange(10),
                                    header=rng.random() < 0.5)
            count += 1


# =============================================================================
# Host writes clearing a poisoned bucket
# =============================================================================
@pyuvm.test()
class HostMixPoisonBucket(HostMixTest):
    """A head whose memory read fails, so it is filled with every word
    poisoned. Engines probe, insert and upsert its keys and get POISON until
    the host has rewritten all eight words. The host writes whole words
    (which clear them), parts of words (which leave them poisoned) and then
    a whole bucket image, and reads parts of the line, whose beats answer
    SLVERR exactly when they hold a poisoned word. A second round of engine
    operations runs beside host writes of slot payloads."""

    min_overlaps = 3

    def configure(self, bench):
        super().configure(bench)
        # poison results are logged and raise the interrupt
        bench.irq_allowed = True

    async def body(self):
        p, rng = self.params, self.rng
        await self.first_credits()
        desc, stored, absent = await self.table_with_keys(0, 0, False, 1, 2)
        head = next(h for h, keys in stored.items() if len(keys) == 2)
        keys = stored[head] + [k for k in absent if desc.head(k) == head][:2]
        snapshot = dict(self.bench.memory.lines)
        self.bench.memory.write(head, snapshot[head], True)

        # while the host clears the words, then while it rewrites payloads
        ops = env_int("IVTB_MIX_OPS", 10) // 2
        plans = [{port: [HashOp(rng.choice([OP_PROBE, OP_PROBE, OP_INSERT, OP_UPSERT_ADD]),
                                table=0, key=rng.choice(keys), value=rng.getrandbits(16))
                         for _ in range(ops)] for port in range(p.ports)} for _ in range(2)]
        first = self.spread(plans[0], rate=0.02)
        reads = cocotb.start_soon(self.reader(head, 6, first))
        await self.clear(head, keys, 5)
        await first
        await reads
        second = self.spread(plans[1], rate=0.03)
        tasks = [cocotb.start_soon(self.payload_writer(head, 5, second)),
                 cocotb.start_soon(self.reader(head, 6, second))]
        await second
        for task in tasks:
            await task
        final = await self.final_lines([head])
        self.judge(lambda line: (snapshot.get(line, initial_value(line)),
                                 0xFF if line == head else 0), final, "writes over poison")
        poisoned = sum(1 for op in self.engine_ops if op.request.response.result == RES_POISON)
        self.expect(0 < poisoned < len(self.engine_ops),
                    f"{poisoned} of {len(self.engine_ops)} engine operations answered POISON, "
                    f"the test needs some before the bucket is cleared and some after")

    async def clear(self, head, keys, axi_id):
        """Six whole words and parts of a seventh, then the image."""
        rng = self.rng
        words = list(range(8))
        rng.shuffle(words)
        for word in words[:6]:
            await self.host_write(head * LINE_BYTES + 8 * word,
                                  rng.getrandbits(64).to_bytes(8, "little"), axi_id, size=3,
                                  delay=rng.randrange(20))
            if rng.random() < 0.5:
                await self.host_write(head * LINE_BYTES + 8 * words[7] + 2,
                                      rng.getrandbits(32).to_bytes(4, "little"), axi_id,
                                      size=2, delay=rng.randrange(20))
        image = Bucket(False, version=rng.getrandbits(32), occupancy=0b011,
                       reserved=rng.getrandbits(24),
                       slots=[(keys[0], rng.getrandbits(64)), (keys[2], rng.getrandbits(64)),
                              (0, 0)])
        await self.host_write(head * LINE_BYTES, image.value().to_bytes(64, "little"), axi_id,
                              delay=rng.randrange(20))

    async def payload_writer(self, head, axi_id, engines):
        rng = self.rng
        while not engines.done():
            offset = 16 + 16 * rng.randrange(3) + KEY8_PAYLOAD
            await self.host_write(head * LINE_BYTES + offset,
                                  rng.getrandbits(64).to_bytes(8, "little"), axi_id, size=3,
                                  delay=rng.randrange(30))

    async def reader(self, head, axi_id, engines, least=6):
        rng, count = self.rng, 0
        while count < least or not engines.done():
            await self.partial_read(head, rng, axi_id, delay=rng.randrange(20),
                                    header=rng.random() < 0.3)
            count += 1


# =============================================================================
# Reset in the middle of host and hash traffic
# =============================================================================
@pyuvm.test()
class HostMixResetMid(HostMixTest):
    """Reset lands while engines update four heads and the host writes their
    payload words and reads parts of them. Bursts and requests in flight are
    lost. A host write of a head and an engine Probe queued during reset
    are sent from the first cycle after it: the write is answered OKAY and
    the Probe ERROR, because reset disabled the table. With the table
    programmed again, a second round of the same traffic must fit one order
    over the lines as memory kept them, with the first write among them."""

    min_overlaps = 3

    async def body(self):
        p, rng, bench = self.params, self.rng, self.bench
        await self.first_credits()
        desc, stored, absent = await self.table_with_keys(0, 0, False, 2, 2)
        heads = sorted(stored)
        keys = [k for head in heads for k in stored[head]] + absent[:4]

        # first round, cut by reset
        self.running = True
        feed = self.feeder(keys)
        bench.cycle_hooks.append(feed)
        host_tasks = [cocotb.start_soon(self.flushable_writes(heads, axi_id))
                      for axi_id in (1, 2)]
        host_tasks.append(cocotb.start_soon(self.flushable_reads(heads, 3)))
        await bench.cycles(rng.randrange(200, 400))
        await bench.wait_until(lambda: sum(r.opcode >= OP_PROBE for b in bench.bfms
                                           for r in b.outstanding.values()) >= 2
                               and self.monitor.writes, 5000,
                               "two hash operations and a host write in flight")
        in_flight = sum(len(b.outstanding) for b in bench.bfms)
        host_open = len(self.monitor.writes) + len(self.monitor.reads)
        self.running = False
        bench.cycle_hooks.remove(feed)
        bench.assert_reset()
        await bench.cycles(10)
        self.logger.info(f"reset with {in_flight} engine requests and {host_open} host bursts "
                         f"outstanding")
        for task in host_tasks:
            await task
        self.engine_ops.clear()
        self.monitor.line_writes.clear()
        self.monitor.line_reads.clear()

        # queued in reset, sent from the first cycle after it
        snapshot = dict(bench.memory.lines)
        first_head = heads[0]
        first_write = cocotb.start_soon(
            self.host.write(first_head * LINE_BYTES + 16 + KEY8_PAYLOAD,
                            rng.getrandbits(64).to_bytes(8, "little"), 4, size=3))
        probe = HashOp(OP_PROBE, table=0, key=keys[0])
        bench.bfms[1 % p.ports].enqueue(probe)
        bench.release_reset()
        await self.wait_op(probe, p.sets + 2000)
        resp = await first_write
        self.expect(resp == OKAY, f"host write queued in reset answered {resp}")
        credit = bench.bfms[1 % p.ports].credit_cycles
        after = [c for c in credit if c >= bench.release_cycle]
        self.expect(after and probe.request.accept_cycle == after[0] + 1,
                    f"{probe} accepted at cycle {probe.request.accept_cycle}, first credit "
                    f"after reset at {after[0] if after else None}")
        self.expect(probe.request.response.result == RES_ERROR,
                    f"Probe of a table disabled by reset answered {probe.request.response}")

        # second round over what memory kept
        await self.program(0, desc)
        plan = {port: [HashOp(rng.choice([OP_PROBE, OP_UPSERT_ADD, OP_INSERT, OP_DELETE]),
                              table=0, key=rng.choice(keys), value=rng.getrandbits(16))
                       for _ in range(env_int("IVTB_MIX_OPS", 10))] for port in range(p.ports)}
        engines = self.spread(plan)
        tasks = [cocotb.start_soon(self.payload_loop(heads, axi_id, engines))
                 for axi_id in (1, 2)]
        tasks.append(cocotb.start_soon(self.partial_loop(heads, 3, engines)))
        await engines
        for task in tasks:
            await task
        final = await self.final_lines(heads)
        self.judge(lambda line: (snapshot.get(line, initial_value(line)), 0), final,
                   "after reset")

    def feeder(self, keys):
        bench, rng = self.bench, random.Random(self.rng.getrandbits(32))

        def feed(cycle):
            for bfm in bench.bfms:
                if not bfm.queue and rng.random() < 0.08:
                    bfm.enqueue(HashOp(rng.choice([OP_PROBE, OP_UPSERT_ADD, OP_INSERT,
                                                   OP_DELETE]),
                                       table=0, key=rng.choice(keys),
                                       value=rng.getrandbits(16)))
        return feed

    async def flushable_writes(self, heads, axi_id):
        rng = self.rng
        while self.running:
            await self.bench.cycles(rng.randrange(10))
            head = rng.choice(heads)
            resp = await self.host.write(head * LINE_BYTES + 16 + 16 * rng.randrange(3)
                                         + KEY8_PAYLOAD,
                                         rng.getrandbits(64).to_bytes(8, "little"), axi_id,
                                         size=3)
            self.expect(resp in (None, OKAY), f"host write of {head:#x} answered {resp}")

    async def flushable_reads(self, heads, axi_id):
        rng = self.rng
        while self.running:
            await self.bench.cycles(rng.randrange(10))
            answer = await self.host.read(rng.choice(heads) * LINE_BYTES + rng.randrange(32),
                                          16, axi_id, size=3)
            self.expect(answer is None or answer[0] == OKAY,
                        f"host read answered {answer and answer[0]}")

    async def payload_loop(self, heads, axi_id, engines, least=3):
        rng, count = self.rng, 0
        while count < least or not engines.done():
            head = rng.choice(heads)
            await self.host_write(head * LINE_BYTES + 16 + 16 * rng.randrange(3) + KEY8_PAYLOAD,
                                  rng.getrandbits(64).to_bytes(8, "little"), axi_id, size=3,
                                  delay=rng.randrange(10))
            count += 1

    async def partial_loop(self, heads, axi_id, engines, least=3):
        rng, count = self.rng, 0
        while count < least or not engines.done():
            await self.partial_read(rng.choice(heads), rng, axi_id, delay=rng.randrange(10),
                                    header=rng.random() < 0.3)
            count += 1


# =============================================================================
# Host full-line write of a bucket
# =============================================================================
@pyuvm.test()
class HostMixBucketWrite(HostMixTest):
    """The host writes a whole bucket image over a head that is dirty in the
    cache and shared by an engine, over one held Modified by an engine, and
    over one not cached. Probes, inserts and upserts accepted after the
    write response see the host's image, its version and free slot, and a
    host read afterwards shows their updates on top of it."""

    async def body(self):
        p, rng = self.params, self.rng
        await self.first_credits()
        desc, stored, absent = await self.table_with_keys(0, 0, False, 3, 2)
        model, _ = self.serial_model()
        self.model_lines = model
        self.bench.model.owned_read = self.engine_read
        heads = [h for h in self.head_lines(0) if h in stored]
        self.expect(len(heads) >= 3, "fewer than three heads hold keys")

        for case, head in enumerate(heads[:3]):
            old = stored[head][0]
            if case == 0:
                await self.hash_check(1, OP_UPSERT_ADD, old, 5)
                await self.send(2 % p.ports, "RS", head)
            elif case == 1:
                owner = 3 % p.ports
                await self.send(owner, "RU", head)
                await self.store(owner, head, 7, rng.getrandbits(64))

            fresh = [k for k in absent if desc.head(k) == head][:2]
            self.expect(len(fresh) == 2, f"fewer than two absent keys map to head {head:#x}")
            image = Bucket(False, version=rng.getrandbits(32), occupancy=0b101,
                           reserved=rng.getrandbits(24),
                           slots=[(fresh[0], rng.getrandbits(64)), (rng.getrandbits(64), 0),
                                  (old, rng.getrandbits(64))])
            await self.host_write(head * LINE_BYTES, image.value().to_bytes(64, "little"), 2)
            self.model_lines.lines.write(head, image.value(), 0)
            for port in range(p.ports):
                self.expect_state(port, head, 0)

            await self.hash_check(0, OP_PROBE, old)
            await self.hash_check(1 % p.ports, OP_PROBE, fresh[0])
            await self.hash_check(2 % p.ports, OP_UPSERT_ADD, old, 9)
            await self.hash_check(3 % p.ports, OP_INSERT, fresh[1], 0x77)
            await self.hash_check(0, OP_PROBE, fresh[1])
            seen = await self.host_read(head, 4)
            expected = self.model_lines.lines.read(head)[0]
            self.expect(seen == expected, f"host read of head {head:#x} after the updates: "
                                          f"{seen:#x}, expected {expected:#x}")
        self.monitor.line_reads.clear()

    async def hash_check(self, port, opcode, key, value=0):
        op = HashOp(opcode, table=0, key=key, value=value)
        self.bench.bfms[port].enqueue(op)
        await self.wait_op(op, 20_000)
        self.expect_response(op, self.model_lines.hash_op(opcode, 0, key, value))

    def engine_read(self, port, line, value, poison, cycle):
        expected = self.model_lines.lines.read(line)[0]
        self.expect(value == expected and not poison,
                    f"port {port} read head {line:#x} at cycle {cycle}: {value:#x}, expected "
                    f"{expected:#x}")

    async def store(self, port, line, word, value):
        await super().store(port, line, word, value)
        current = self.model_lines.lines.read(line)[0]
        self.model_lines.lines.write(line, set_word(current, word, value), 0)


# =============================================================================
# Host partial write of a bucket beside upserts of its other slots
# =============================================================================
@pyuvm.test()
class HostMixPartialUpsert(HostMixTest):
    """One head holds three keys. Engines upsert the keys of slots 0 and 1
    and probe the key of slot 2 while the host rewrites slot 2's payload
    with partial writes from two IDs and reads the line. Each host line
    operation may take effect anywhere in its interval and engine operations
    take effect in acceptance order; the responses, reads and final line
    must fit one such order, so a merge that writes back stale bytes of the
    other slots is caught."""

    async def body(self):
        p, rng = self.params, self.rng
        await self.first_credits()
        desc, stored, absent = await self.table_with_keys(0, 0, False, 1, 3)
        head = next(h for h, keys in stored.items() if len(keys) == 3)
        keys = stored[head]
        self.absent = [k for k in absent if desc.head(k) == head][:2]
        _, snapshot = self.serial_model()
        plan = {}
        for port in range(p.ports):
            plan[port] = [self.slot_op(keys) for _ in range(env_int("IVTB_MIX_OPS", 10))]
        engines = self.spread(plan)
        writers = [cocotb.start_soon(self.writer(head, keys, axi_id, engines))
                   for axi_id in (5, 6, 5, 6)]
        readers = cocotb.start_soon(self.read_loop(head, 7, engines))
        await engines
        for task in writers + [readers]:
            await task
        final = await self.final_lines([head])
        self.judge(lambda line: (snapshot.get(line, initial_value(line)), 0), final,
                   self.what)

    what = "partial writes beside upserts"

    async def writer(self, head, keys, axi_id, engines):
        payload = head * LINE_BYTES + 16 + 16 * 2 + KEY8_PAYLOAD
        await self.write_loop(payload, axi_id, engines)

    def slot_op(self, keys):
        """Slot 2's payload belongs to the host, so its key is only probed."""
        rng = self.rng
        pick = rng.random()
        if pick < 0.3:
            return HashOp(OP_PROBE, table=0, key=keys[2])
        if pick < 0.4:
            return HashOp(OP_PROBE, table=0, key=rng.choice(keys[:2]))
        return HashOp(OP_UPSERT_ADD, table=0, key=rng.choice(keys[:2]),
                      value=rng.getrandbits(16))

    async def write_loop(self, addr, axi_id, engines, least=3):
        rng, count = self.rng, 0
        while count < least or not engines.done():
            count += 1
            if rng.random() < 0.5:
                await self.host_write(addr, rng.getrandbits(64).to_bytes(8, "little"), axi_id,
                                      size=3, delay=rng.randrange(10))
            else:
                await self.host_write(addr + 2, rng.getrandbits(32).to_bytes(4, "little"),
                                      axi_id, size=1, delay=rng.randrange(10))

    async def read_loop(self, line, axi_id, engines, least=3):
        count = 0
        while count < least or not engines.done():
            await self.host_read(line, axi_id, delay=self.rng.randrange(10))
            count += 1


@pyuvm.test()
class HostMixFullUpsert(HostMixPartialUpsert):
    """The same head, with the host writing whole bucket images of its keys
    (random payloads, version and occupancy) from two IDs while engines
    probe, upsert, insert and delete those keys and two absent keys of the
    head. The outcome of every engine operation depends on which image it
    meets, and all of them must fit one order."""

    what = "bucket images beside updates"

    def slot_op(self, keys):
        rng = self.rng
        key = rng.choice(keys + self.absent)
        opcode = rng.choice([OP_PROBE, OP_UPSERT_ADD, OP_UPSERT_ADD, OP_INSERT, OP_DELETE])
        return HashOp(opcode, table=0, key=key, value=rng.getrandbits(16))

    async def writer(self, head, keys, axi_id, engines, least=3):
        rng, count = self.rng, 0
        while count < least or not engines.done():
            order = rng.sample(keys, 3)
            image = Bucket(False, version=rng.getrandbits(32), occupancy=rng.getrandbits(3),
                           reserved=rng.getrandbits(24),
                           slots=[(key, rng.getrandbits(64)) for key in order])
            await self.host_write(head * LINE_BYTES, image.value().to_bytes(64, "little"),
                                  axi_id, delay=rng.randrange(10))
            count += 1


# =============================================================================
# Atomics and host writes to one word
# =============================================================================
@pyuvm.test()
class HostMixAtomicWord(HostMixTest):
    """Engines run atomics on word 3 of a line while the host writes all or
    two bytes of that word from one ID, half of word 4 from another, and
    reads the line.
    The atomics' old values, the reads and the final line must fit one
    order; the host's word-4 bytes must survive every atomic."""

    ATOMIC_CHOICES = (ATOMIC_ADD, ATOMIC_ADD, ATOMIC_XOR, ATOMIC_SWAP, ATOMIC_CAS, ATOMIC_UMAX)

    async def body(self):
        p, rng = self.params, self.rng
        await self.first_credits()
        line = p.line_at(1 % p.banks, 9, 3)
        self.owned.add(line)
        snapshot = dict(self.bench.memory.lines)
        word = (line << 6) + 3 * WORD_BYTES
        plan = {}
        for port in range(p.ports):
            plan[port] = []
            for _ in range(env_int("IVTB_MIX_OPS", 10)):
                op = rng.choice(self.ATOMIC_CHOICES)
                plan[port].append(HashOp(OP_ATOMIC, addr=word, atomic_op=op,
                                         value=rng.getrandbits(64),
                                         compare=rng.getrandbits(64)))
        engines = self.spread(plan)
        tasks = [cocotb.start_soon(self.write_loop(word, 8, 1, engines)),
                 cocotb.start_soon(self.write_loop(word + 2, 2, 1, engines)),
                 cocotb.start_soon(self.write_loop(word + WORD_BYTES, 4, 2, engines)),
                 cocotb.start_soon(self.read_loop(line, 3, engines))]
        await engines
        for task in tasks:
            await task
        final = await self.final_lines([line])
        self.judge(lambda x: (snapshot.get(x, initial_value(x)), 0), final,
                   "atomics beside host writes")

    async def write_loop(self, addr, length, axi_id, engines, least=3):
        rng, count = self.rng, 0
        while count < least or not engines.done():
            await self.host_write(addr, rng.getrandbits(8 * length).to_bytes(length, "little"),
                                  axi_id, size=length.bit_length() - 1,
                                  delay=rng.randrange(10))
            count += 1

    async def read_loop(self, line, axi_id, engines, least=3):
        count = 0
        while count < least or not engines.done():
            await self.host_read(line, axi_id, delay=self.rng.randrange(10))
            count += 1


# =============================================================================
# Random mix
# =============================================================================
class HostMixTraffic:
    """Host bursts on lines whose values the linearizability check follows:
    whole-line and partial reads of heads, pool lines and atomic lines
    (header bytes with NEXT included), writes of any bytes of pool and atomic
    lines, 8-byte writes of slot payloads in heads (never NEXT, so every
    chain keeps its shape), and FIXED bursts, which change nothing."""

    def __init__(self, test, rng, heads, lines, ops, ids=(0, 1, 2)):
        self.test = test
        self.rng = rng
        self.heads = heads
        self.lines = lines
        self.remaining = ops
        self.ids = ids
        self.done = {"read": 0, "partial": 0, "write": 0, "payload": 0, "fixed": 0}

    def payload_offsets(self, head):
        desc = self.test.table_of_head[head]
        if desc.key16:
            return [16 + 24 * i + KEY16_PAYLOAD for i in range(desc.slots)]
        return [16 + 16 * i + KEY8_PAYLOAD for i in range(desc.slots)]

    async def worker(self, axi_id):
        while self.remaining > 0:
            self.remaining -= 1
            await self.test.bench.cycles(self.rng.randrange(6))
            await self.burst(axi_id, self.rng.random())

    async def burst(self, axi_id, pick):
        rng, test = self.rng, self.test
        if pick < 0.25:
            await test.host_read(rng.choice(self.heads + self.lines), axi_id)
            self.done["read"] += 1
        elif pick < 0.4:
            line = rng.choice(self.heads + self.lines)
            await test.partial_read(line, rng, axi_id,
                                    header=line in self.heads and rng.random() < 0.5)
            self.done["partial"] += 1
        elif pick < 0.45:
            await test.fixed_burst(rng.choice(self.heads + self.lines), rng, axi_id)
            self.done["fixed"] += 1
        elif pick < 0.6:
            head = rng.choice(self.heads)
            offset = rng.choice(self.payload_offsets(head))
            await test.host_write(head * LINE_BYTES + offset,
                                  rng.getrandbits(64).to_bytes(8, "little"), axi_id, size=3)
            self.done["payload"] += 1
        else:
            line = rng.choice(self.lines)
            offset = rng.choice([0, 0, rng.randrange(LINE_BYTES)])
            length = LINE_BYTES - offset if rng.random() < 0.5 else \
                rng.randint(1, LINE_BYTES - offset)
            await test.host_write(line * LINE_BYTES + offset,
                                  bytes(rng.getrandbits(8) for _ in range(length)), axi_id)
            self.done["write"] += 1

    async def run(self):
        tasks = [cocotb.start_soon(self.worker(axi_id)) for axi_id in self.ids]
        for task in tasks:
            await task


@pyuvm.test()
class HostMixRandom(HostMixTest):
    """Random hash operations, atomics and coherent requests and stores from
    every port, with host bursts from three IDs on the same heads, on lines
    the engines share coherently and on lines only atomics use. Every
    response, engine read, host read and the final contents must fit one
    order that respects port order, same-ID order of host writes and every
    operation's interval; where no host operation takes part, acceptance
    order must be such an order."""

    ops_per_port = 80
    host_ops = 60
    max_cycles = 600_000

    def configure(self, bench):
        super().configure(bench)
        # FIXED bursts are logged and raise the host interrupt
        bench.irq_allowed = True
        bench.configure_bfms(rsp_stall=0.2, snp_stall=0.2, snoop_delay=(0, 16), wb_gap=0.2)
        bench.configure_memory(ar_stall=0.2, aw_stall=0.2, w_stall=0.2, r_gap=0.2,
                               b_gap=0.2, latency_jitter=16, interleave=True)
        bench.host.set_backpressure(valid_gap=0.2, ready_stall=0.2)
        self.ops_per_port = env_int("IVTB_OPS", self.ops_per_port)
        self.host_ops = env_int("IVTB_HOST_OPS", self.host_ops)

    def region_size(self, buckets, limit):
        return buckets * (limit - 1) + self.params.banks

    async def prepare_regions(self, card, keys):
        self.poisoned = set()
        self.bump_lines = {}

    def host_traffic(self, rng, heads, lines):
        return HostMixTraffic(self, rng, heads, lines, self.host_ops)

    def region_read_back(self):
        return []

    def extra_metrics(self, host, history):
        return ""

    async def body(self):
        p, bench, rng = self.params, self.bench, self.rng
        await self.first_credits()

        # two tables with room for every chain
        card = HashTableModel(CardLines(bench.memory), p.banks)
        keys = {}
        self.table_of_head = {}
        for index, (table, key16, limit, log2) in enumerate(((0, False, 3, 3),
                                                             (5, True, 2, 2))):
            buckets = 1 << log2
            desc = self.layout(index, key16, limit, log2, self.region_size(buckets, limit))
            await self.program(table, desc)
            card.set_descriptor(table, desc)
            keys[table] = self.key_pool(desc, buckets * (desc.slots + 2))
            self.write_heads(card, table, keys[table])
            for head in self.head_lines(table):
                self.table_of_head[head] = desc
        heads = sorted(self.table_of_head)

        # lines beside the heads, and lines that only atomics and the host use
        pool = set()
        while len(pool) < 16:
            head = rng.choice(heads)
            pool.add(p.line_at(p.bank_of(head), p.set_of(head), rng.randrange(1, 2 * p.ways)))
        pool = sorted(pool)
        lonely = sorted({p.line_at(b % p.banks, 11, 60 + b) for b in range(4)})
        atomic_addrs = [(line << 6) + WORD_BYTES * w for line in pool[:6] + lonely
                        for w in range(8)]
        self.owned.update(heads, pool, lonely)
        await self.prepare_regions(card, keys)

        snapshot = dict(bench.memory.lines)
        history, tracker, traffic = self.start_hash_traffic(pool + heads, keys, atomic_addrs,
                                                            frozenset(heads))
        host = self.host_traffic(random.Random(rng.getrandbits(32)), heads, pool + lonely)
        host_task = cocotb.start_soon(host.run())
        await bench.wait_until(lambda: all(t.done() for t in traffic), None)
        await host_task
        for bfm in bench.bfms:
            bfm.traffic = None
        await bench.drain(self.drain_limit)

        # final contents, read back coherently
        tracker.collecting = True
        final = {}
        for line in pool + heads + lonely + self.region_read_back():
            final[line] = await self.read_line(line)
        for table, desc in self.tables.items():
            region = range(desc.ovf_base, desc.ovf_base + desc.ovf_lines)
            for head in self.head_lines(table):
                line = head
                for _ in range(desc.chain_limit - 1):
                    nxt = Bucket.parse(final[line][0], desc.key16).next_addr
                    if nxt == 0 or nxt & 0x3F or (nxt >> 6) not in region:
                        break
                    line = nxt >> 6
                    if line not in final:
                        final[line] = await self.read_line(line)

        # An L1 store can land before a request that its own port issued earlier
        # and is still waiting on the line (an Atomic that must first recall
        # that very copy), so stores keep their order among themselves and the
        # real-time order, not the order of the port's requests.
        for op in history.ops:
            if op.kind == "store":
                op.port += STORE_PORT
        add_host_ops(history, self.monitor)
        host_ports = {op.port for op in history.ops if HOST_WRITE_PORT <= op.port < STORE_PORT}
        checker = HostLinearizer([self.tables.get(t, Descriptor()) for t in range(16)],
                                 p.banks, lambda line: (snapshot.get(line, initial_value(line)),
                                                        0xFF if line in self.poisoned else 0),
                                 coupled_tables=self.coupled, bump=self.bump_lines,
                                 max_states=300_000)

        final_read = self.final_reader(final)

        failures = checker.check(history, final_read)
        engine_only = [m for m in checker.order_mismatches
                       if not any(op.port in host_ports for op in m.ops)]
        print(f"IVTB_METRIC history={len(history)} host_reads={host.done['read']} "
              f"partial_reads={host.done['partial']} fixed_bursts={host.done['fixed']} "
              f"host_writes={host.done['write']} payload_writes={host.done['payload']} "
              f"partitions={len(checker.partitions(history))} states={checker.explored} "
              f"host_order_mismatches={len(checker.order_mismatches) - len(engine_only)}"
              f"{self.extra_metrics(host, history)}")
        for failure in failures:
            self.logger.error(f"not linearizable, {failure}")
        for mismatch in engine_only:
            self.logger.error(f"linearizable only outside the orders of section 7.2, {mismatch}")
        errors = sum(1 for op in history.ops if op.kind in ("hash", "atomic")
                     and op.observed.result == 8)
        self.expect(errors == 0, f"{errors} hash operations or atomics answered ERROR")
        self.expect(not failures, f"{len(failures)} partitions not linearizable; first: "
                                  f"{failures[0] if failures else ''}")
        self.expect(not engine_only,
                    f"{len(engine_only)} partitions without host operations where acceptance "
                    f"order does not fit; first: {engine_only[0] if engine_only else ''}")
        self.expect(all(host.done.values()), f"host traffic left a kind out: {host.done}")


# =============================================================================
# Random mix with NEXT, header and overflow-line writes
# =============================================================================
class HostMixChainTraffic(HostMixTraffic):
    """The traffic above, with a share of bursts that change chains: NEXT
    written zero, to a reserved line of the head's own chain, or corrupt (low
    bits set, a line of another bank, a line outside the region), header
    bytes and whole images written into heads, whole images and single words
    written into overflow lines, and parts of overflow lines read. A valid
    pointer of a reserved line only leads to a later reserved line of its
    head, so no chain loops or shares a bucket with another."""

    CHAIN_KINDS = (("next_bytes", 0.2), ("header", 0.15), ("head_image", 0.1),
                   ("region_image", 0.2), ("region_word", 0.15), ("region_read", 0.2))

    def __init__(self, test, rng, heads, lines, ops, chain_share=0.5):
        super().__init__(test, rng, heads, lines, ops)
        self.chain_share = chain_share
        self.done.update((kind, 0) for kind, _ in self.CHAIN_KINDS)

    async def burst(self, axi_id, pick):
        if pick >= self.chain_share:
            await super().burst(axi_id, (pick - self.chain_share) / (1 - self.chain_share))
            return
        pick = self.rng.random()
        for kind, weight in self.CHAIN_KINDS:
            if pick < weight:
                break
            pick -= weight
        await getattr(self, kind)(axi_id)
        self.done[kind] += 1

    # -------------------------------------------------------------------------
    # Values
    # -------------------------------------------------------------------------
    def pointer(self, table, bank, owner=None, after=-1):
        rng, test = self.rng, self.test
        desc, banks = test.tables[table], test.params.banks
        valid = test.host_lines.get(owner, [])[after + 1:]
        pick = rng.random()
        if pick < 0.25:
            return 0
        if pick < 0.65 and valid:
            return rng.choice(valid) << 6
        region = test.region[table]
        kind = rng.randrange(3)
        if kind == 0:
            return rng.choice(region) << 6 | rng.randrange(1, 64)
        others = [line for line in region if line % banks != bank]
        if kind == 1 and others:
            return rng.choice(others) << 6
        outside = rng.choice([desc.ovf_base - 1 - rng.randrange(4),
                              desc.region_end() + rng.randrange(4), desc.head_of_index(0)])
        return outside << 6

    def image(self, table, line):
        """A bucket image for a head or an overflow line, holding distinct keys
        of the chain it belongs to."""
        rng, test = self.rng, self.test
        desc, banks = test.tables[table], test.params.banks
        owner = line if line in test.table_of_head else test.line_owner.get(line)
        after = test.host_lines[owner].index(line) if line in test.line_owner else -1
        if owner is not None:
            own = [key for key in test.chain_keys[table] if desc.head(key) == owner]
        else:
            own = [key for key in test.chain_keys[table] if desc.head(key) % banks == line % banks]
        keys = rng.sample(own, min(len(own), rng.randint(1, desc.slots)))
        while len(keys) < desc.slots:
            keys.append(rng.getrandbits(128 if desc.key16 else 64))
        rng.shuffle(keys)
        occupancy = rng.getrandbits(desc.slots)
        if rng.random() < 0.3:
            occupancy |= rng.getrandbits(8) << desc.slots
        return Bucket(desc.key16, next_addr=self.pointer(table, line % banks, owner, after),
                      version=rng.choice([rng.getrandbits(32), 0xFFFF_FFFF]),
                      occupancy=occupancy, reserved=rng.getrandbits(24),
                      slots=[(key, rng.getrandbits(64)) for key in keys])

    # -------------------------------------------------------------------------
    # Bursts
    # -------------------------------------------------------------------------
    async def next_bytes(self, axi_id):
        """All five NEXT bytes, or byte 0 alone with low bits set, which makes
        the pointer corrupt whatever the other bytes hold."""
        rng, test = self.rng, self.test
        head = rng.choice(self.heads)
        table = test.table_number[head]
        if rng.random() < 0.2:
            data = bytes([rng.randrange(1, 64) | rng.getrandbits(2) << 6])
            await test.host_write(head * LINE_BYTES, data, axi_id, size=0)
            return
        pointer = self.pointer(table, head % test.params.banks, head)
        await test.host_write(head * LINE_BYTES, pointer.to_bytes(5, "little"), axi_id,
                              size=rng.choice([0, 3, 5]))

    async def header(self, axi_id):
        """The whole header, or some of bytes 5 to 15 (reserved, VERSION and
        OCCUPANCY)."""
        rng, test = self.rng, self.test
        head = rng.choice(self.heads)
        table = test.table_number[head]
        if rng.random() < 0.4:
            pointer = self.pointer(table, head % test.params.banks, head)
            data = pointer.to_bytes(5, "little") + bytes(rng.getrandbits(8) for _ in range(11))
            await test.host_write(head * LINE_BYTES, data, axi_id, size=rng.choice([3, 5]))
            return
        offset = rng.randint(5, 15)
        length = rng.randint(1, 16 - offset)
        await test.host_write(head * LINE_BYTES + offset,
                              bytes(rng.getrandbits(8) for _ in range(length)), axi_id,
                              size=rng.choice([0, 2, 3, 5]))

    async def head_image(self, axi_id):
        head = self.rng.choice(self.heads)
        image = self.image(self.test.table_number[head], head)
        await self.test.host_write(head * LINE_BYTES, image.value().to_bytes(64, "little"),
                                   axi_id)

    async def region_image(self, axi_id):
        test = self.test
        table = self.rng.choice(sorted(test.region))
        line = self.rng.choice(test.region[table])
        image = self.image(table, line)
        await test.host_write(line * LINE_BYTES, image.value().to_bytes(64, "little"), axi_id)

    async def region_word(self, axi_id):
        """One word of an overflow line that was not poisoned, so that every
        poisoned line is poisoned whole until an image clears it."""
        rng, test = self.rng, self.test
        table = rng.choice(sorted(test.region))
        line = rng.choice([each for each in test.region[table] if each not in test.poisoned])
        word = rng.randrange(8)
        if word == 0:
            owner = test.line_owner.get(line)
            after = test.host_lines[owner].index(line) if owner is not None else -1
            value = self.pointer(table, line % test.params.banks, owner, after)
            value |= rng.getrandbits(24) << 40
        else:
            value = rng.getrandbits(64)
        await test.host_write(line * LINE_BYTES + WORD_BYTES * word,
                              value.to_bytes(8, "little"), axi_id, size=3)

    async def region_read(self, axi_id):
        rng, test = self.rng, self.test
        line = rng.choice(test.region[rng.choice(sorted(test.region))])
        await test.partial_read(line, rng, axi_id, header=rng.random() < 0.5)


@pyuvm.test()
class HostMixRandomChains(HostMixRandom):
    """The random mix of HostMixRandom, with the host also rewriting NEXT,
    VERSION and OCCUPANCY of heads, writing whole bucket images into heads,
    and images and single words into the overflow lines of both tables,
    and reading those lines in parts. Each bank's part of a region starts
    with lines reserved for the host's chains, one per overflow bucket a
    chain may have, and the bump pointer is written past them; one of them
    per table and bank starts poisoned. Both tables are checked one bank at
    a time with the real bump pointer, and every overflow line is read back
    at the end."""

    coupled = (0, 5)

    def region_size(self, buckets, limit):
        """Reserved lines, then half as many for allocation, so that some
        banks run out."""
        reserved = (limit - 1) * -(-buckets // self.params.banks)
        return (reserved + max(1, reserved // 2)) * self.params.banks

    async def prepare_regions(self, card, keys):
        p, rng, memory = self.params, self.rng, self.bench.memory
        self.poisoned = set()
        self.bump_lines = {}
        self.chain_keys = keys
        self.region = {}
        self.host_lines = {}
        self.line_owner = {}
        self.table_number = {}
        for table, desc in self.tables.items():
            self.region[table] = list(range(desc.ovf_base, desc.region_end()))
            self.owned.update(self.region[table])
            for bank in range(p.banks):
                lines = list(range(desc.bump_start(bank, p.banks), desc.region_end(), p.banks))
                heads = [h for h in self.head_lines(table) if h % p.banks == bank]
                for head in heads:
                    self.table_number[head] = table
                    self.host_lines[head] = [lines.pop(0) for _ in range(desc.chain_limit - 1)]
                    for line in self.host_lines[head]:
                        self.line_owner[line] = head
                bump = lines[0] if lines else desc.region_end()
                await self.write_bump(bank, table, bump)
                self.bump_lines[(bank, table)] = bump

            # reserved lines start as buckets of their chain, NEXT zero
            for head in self.head_lines(table):
                own = [key for key in keys[table] if desc.head(key) == head]
                for line in self.host_lines[head]:
                    slots = rng.sample(own, min(len(own), desc.slots))
                    while len(slots) < desc.slots:
                        slots.append(rng.getrandbits(128 if desc.key16 else 64))
                    card.write_bucket(line, Bucket(
                        desc.key16, version=rng.getrandbits(32),
                        occupancy=rng.getrandbits(desc.slots), reserved=rng.getrandbits(24),
                        slots=[(key, rng.getrandbits(64)) for key in slots]))
            for bank in range(p.banks):
                reserved = [line for head in self.head_lines(table) if head % p.banks == bank
                            for line in self.host_lines[head]]
                if reserved:
                    line = rng.choice(reserved)
                    memory.write(line, memory.peek(line), True)
                    memory.poison_expected.add(line)
                    self.poisoned.add(line)

    def host_traffic(self, rng, heads, lines):
        return HostMixChainTraffic(self, rng, heads, lines, self.host_ops)

    def region_read_back(self):
        return [line for table in sorted(self.region) for line in self.region[table]]

    def extra_metrics(self, host, history):
        counts = " ".join(f"{kind}={host.done[kind]}" for kind, _ in host.CHAIN_KINDS)
        results = {}
        for op in history.ops:
            if op.kind == "hash" and op.observed.result < len(RESULT_NAMES):
                name = RESULT_NAMES[op.observed.result].lower()
                results[name] = results.get(name, 0) + 1
        shown = " ".join(f"{name.lower()}={results.get(name.lower(), 0)}"
                         for name in RESULT_NAMES[1:8])
        return f" {counts} poisoned_lines={len(self.poisoned)} {shown}"
