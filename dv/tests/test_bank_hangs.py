# -----------------------------------------------------------------------------
# test_bank_hangs.py : bank progress under allocation holds and walks
# -----------------------------------------------------------------------------

import os
import random

import pyuvm

from env.l1_bfm import HashOp, L1Op, PinOp
from model import registers as regs
from model.coherent import I
from model.hash_table import (ATOMIC_OR, OP_ATOMIC, OP_DELETE, OP_INSERT, OP_PROBE,
                              OP_UPSERT_ADD, RES_ERROR, RES_HIT, RES_INSERTED, RES_OK,
                              RES_TABLE_FULL, RESULT_NAMES, CardLines, Descriptor,
                              HashTableModel)
from model.linearize import History, Linearizer
from model.pin_table import PIN_PINNED
from tests.test_pin import PinTest
from tests.test_pin_walk import BucketReads, SerialTable
from tests.test_top import env_int

WORD_MASK = (1 << 64) - 1
ANSWER_LIMIT = 4_000


class SerialAtAcceptance:
    """Applies every hash operation and atomic to the serial model in the
    cycle it is accepted and keeps the model's answer on the request. A
    Probe also gets the line of the bucket that holds its key then, which
    the pin checker asks for."""

    def __init__(self, serial):
        self.serial = serial

    def request_accepted(self, bfm, request, cycle):
        op = request.op
        if op.kind == "HASH":
            request.serial_line = self.serial.key_line(op.table, op.key)
            request.expected = self.serial.apply(op)
        elif op.kind == "ATOMIC":
            request.expected = self.serial.apply(op)

    def request_done(self, bfm, request, cycle):
        pass

    def snoop_received(self, bfm, kind, line, cycle):
        pass


class BankHangTest(PinTest):
    """Bank test with the serial model moved in acceptance order. Every hash
    answer is judged against it, and a request still open ANSWER_LIMIT
    cycles after it was sent fails the test, as does a bank that answers
    nothing for stall_limit cycles."""

    read_latency = 40
    stall_limit = 2_000

    def configure(self, bench):
        super().configure(bench)
        bench.stall_limit = self.stall_limit
        bench.configure_memory(read_latency=self.read_latency)

    # -------------------------------------------------------------------------
    # Set-up
    # -------------------------------------------------------------------------
    async def start_serial(self, tables):
        """Programs the tables, writes their heads empty in card memory and
        starts the serial model on that image."""
        p, bench = self.params, self.bench
        card = HashTableModel(CardLines(bench.memory), p.banks)
        for table, desc in tables.items():
            await self.program(table, desc)
            card.set_descriptor(table, desc)
            card.clear_heads(table)
        self.card = card
        self.serial = SerialTable(bench.memory, card, p.banks)
        self.checker.probe_line = lambda op: op.request.serial_line
        bench.observers.insert(0, SerialAtAcceptance(self.serial))
        bench.cycle_hooks.append(self.watch_progress)

    def bank_of(self, request):
        op = request.op
        if op.kind == "HASH":
            desc = self.serial.model.descriptors[op.table]
            return self.params.bank_of(desc.head(op.key & desc.key_mask()))
        return self.params.bank_of(request.line)

    def watch_progress(self, cycle):
        """Runs ahead of the bench's own watchdog and lists every open
        request with its bank, oldest first."""
        bench = self.bench
        if cycle - bench.last_progress <= bench.stall_limit:
            return
        rows = sorted((request.accept_cycle, bfm.port, request) for bfm in bench.bfms
                      for request in bfm.outstanding.values())
        if not rows:
            return
        lines = []
        for accept, port, request in rows:
            flag = " flagged" if request.op.kind == "HASH" and request.op.pin else ""
            lines.append(f"bank {self.bank_of(request)} port {port} {request.op}{flag} "
                         f"accepted at cycle {accept}")
        for line in lines:
            self.logger.error(f"open: {line}")
        banks = sorted({self.bank_of(request) for _, _, request in rows})
        bench.fail(f"watchdog: no response for {bench.stall_limit} cycles, {len(rows)} "
                   f"requests open in banks {banks}; oldest: {'; '.join(lines[:5])}")

    def keys(self, count):
        return [self.rng.getrandbits(64) | 1 << 63 for _ in range(count)]

    # -------------------------------------------------------------------------
    # Requests
    # -------------------------------------------------------------------------
    def hash_request(self, opcode, table, key, value=0, pin=0):
        return HashOp(opcode, table=table, key=key, value=value, pin=pin)

    async def run_hash(self, port, opcode, table, key, value=0):
        op = self.hash_request(opcode, table, key, value)
        self.bench.bfms[port].enqueue(op)
        await self.answered([op])
        return op

    async def answered(self, ops, limit=ANSWER_LIMIT):
        bench = self.bench
        start = bench.cycle
        while not all(op.request is not None and op.request.done_cycle is not None
                      for op in ops):
            if bench.cycle - start > limit:
                open_ops = [op for op in ops if op.request is None
                            or op.request.done_cycle is None]
                self.expect(False, f"hang: {len(open_ops)} of {len(ops)} requests unanswered "
                                   f"{limit} cycles after cycle {start}: "
                                   f"{', '.join(self.describe(op) for op in open_ops)}")
            await bench.cycles(1)
        for op in ops:
            self.judge(op)

    def describe(self, op):
        request = op.request
        if request is None:
            return f"{op} not accepted"
        return f"{op} accepted at cycle {request.accept_cycle}"

    def judge(self, op):
        if op.kind == "HASH":
            self.expect_response(op, op.request.expected)

    def expect_result(self, op, result, what):
        expected = op.request.expected
        self.expect(expected.result == result,
                    f"{what}: the model answers {expected}, the case needs "
                    f"{RESULT_NAMES[result]}")


# =============================================================================
# Pin turn against the allocation order of two tables
# =============================================================================
@pyuvm.test()
class AllocTurnTables(BankHangTest):
    """Table 1 has a chain of three full buckets in bank 0 and no overflow
    line left there, and table 7 a single empty head in bank 0. An UpsertAdd
    and an Insert of table 1 and a flagged Probe of table 1 are accepted in
    one cycle, then an UNPIN of table 7's head, which is not pinned, then an
    Insert of table 7. The Insert of table 1 finds the region exhausted and
    the UNPIN is an error, and every request must still be answered as the
    serial model answers it in acceptance order."""

    read_latency = 40

    async def pin_body(self):
        p, bench = self.params, self.bench
        await self.quotas(4)

        # three lines of bank 0 in different sets
        head_1 = p.line_at(0, 1, 9)
        overflow = p.line_at(0, 2, 9)
        head_7 = p.line_at(0, 4, 9)
        tables = {
            1: Descriptor(True, False, 4, 0, head_1, overflow, 2 * p.banks),
            7: Descriptor(True, False, 1, 0, head_7, 0, 0),
        }
        await self.start_serial(tables)

        # head and two full overflow buckets
        keys = self.keys(12)
        for index, key in enumerate(keys[:9]):
            op = await self.run_hash(index % p.ports, OP_INSERT, 1, key, 0x1100 + index)
            self.expect_result(op, RES_INSERTED, f"set-up insert {index}")
        self.expect(self.serial.key_line(1, keys[3]) == overflow,
                    f"key 3 is not in the first overflow bucket {overflow:#x}")
        region = tables[1]
        self.expect(region.bump_start(0, p.banks) == overflow
                    and region.region_end() == overflow + 2 * p.banks,
                    "the region does not hold exactly two lines of bank 0")

        update = self.hash_request(OP_UPSERT_ADD, 1, keys[4], 1)
        insert = self.hash_request(OP_INSERT, 1, keys[9], 0x1F00)
        probe = self.hash_request(OP_PROBE, 1, keys[3], pin=1)
        unpin = PinOp("UNPIN", head_7)
        insert_7 = self.hash_request(OP_INSERT, 7, keys[10], 0x7700)
        plan = [(0, 0, update), (0, 1, insert), (0, 3, probe), (1, 0, unpin), (2, 0, insert_7)]
        await self.at_offsets(plan, wait=False)
        await self.answered([update, insert, probe, unpin, insert_7])

        # the case is the one meant
        self.expect_result(update, RES_HIT, "UpsertAdd of key 4")
        self.expect_result(insert, RES_TABLE_FULL, "Insert into the full chain")
        self.expect_result(probe, RES_HIT, "flagged Probe of key 3")
        self.expect_result(insert_7, RES_INSERTED, "Insert into table 7")
        self.expect(probe.request.pin_status == PIN_PINNED,
                    f"the flagged Probe answered pin status {probe.request.pin_status}")
        self.expect(unpin.request.result == RES_ERROR,
                    f"the UNPIN of {head_7:#x} answered result {unpin.request.result}")
        accepted = [op.request.accept_cycle for op in (update, insert, probe, unpin, insert_7)]
        self.expect(accepted[0] == accepted[1] == accepted[2] == accepted[3] - 1
                    == accepted[4] - 2, f"requests accepted in cycles {accepted}")
        for op in (update, insert, probe, unpin, insert_7):
            self.logger.info(f"{op}: accepted at cycle {op.request.accept_cycle}, answered "
                             f"at cycle {op.request.done_cycle}, {op.request.response}")
        await self.check_unpin_log(head_7)

    async def check_unpin_log(self, line):
        p = self.params
        await self.bench.cycles(40)
        count = await self.apb.read(regs.ERR_LOG_STATUS)
        self.expect(count & 0x1F == 1, f"ERR_LOG_STATUS.COUNT reads {count}, expected 1")
        code = await self.apb.read(regs.ERR_LOG_CODE)
        wanted = regs.err_log_code(regs.UNPIN_UNPINNED, regs.UNIT_BANK0 + p.bank_of(line))
        self.expect(code == wanted, f"ERR_LOG_CODE {code:#010x}, expected {wanted:#010x}")
        low = await self.apb.read(regs.ERR_LOG_ADDR_LO)
        high = await self.apb.read(regs.ERR_LOG_ADDR_HI)
        addr = (high & 0xFF) << 32 | low
        self.expect(addr == line << 6, f"log address {addr:#x}, expected {line << 6:#x}")
        info = await self.apb.read(regs.ERR_LOG_INFO)
        self.expect(info & 0xFFFF == 0, f"ERR_LOG_INFO {info:#x}, expected port 0")
        await self.apb.write(regs.ERR_LOG_POP, 0)
        await self.apb.write(regs.IRQ_STATUS, 0xFF)


# =============================================================================
# Hash update walking onto an overflow bucket held by atomics
# =============================================================================
@pyuvm.test()
class WalkAtomicLivelock(BankHangTest):
    """A chain of three buckets in bank 0 with keys in every bucket. Port 0
    updates a key of the second bucket B while port 1 sends an atomic OR 0
    to word 0 of B. Then, after 0 to 5 idle cycles, port 0 reads B, which it
    does not hold, and port 1 sends an atomic OR 0 to word 1 of B. Each
    spacing runs on a chain of its own. The read and the atomics meet the
    update on a bucket other than the head while in flight together, so each
    may see B before or after it, and all four must be answered."""

    read_latency = 30
    update = OP_UPSERT_ADD
    read_kind = "RS"

    async def pin_body(self):
        p = self.params
        # IVTB_WALK_SPACINGS picks spacings, so each can be run alone
        self.spacings = [int(text) for text in
                         os.environ.get("IVTB_WALK_SPACINGS", "0,1,2,3,4,5").split(",")]
        self.reads = BucketReads(self.bench.bfms, [])
        chains = []
        for index, spacing in enumerate(self.spacings):
            table = 2 + index
            head = p.line_at(0, 1 + index, 3)
            ovf_base = p.line_at(0, 8 + index, 16 + 4 * index)
            chains.append((table, Descriptor(True, False, 4, 0, head, ovf_base, 64 * p.banks)))
        await self.start_serial(dict(chains))

        for spacing, (table, desc) in zip(self.spacings, chains):
            await self.walk_case(spacing, table, desc)

        # final chains against the model
        lines = [line for table, desc in chains
                 for line in self.serial.model.chain_lines(table, desc.base)]
        for line in lines:
            value, poison = await self.read_line(line)
            self.expect(poison == 0 and value == self.serial.value(line),
                        f"line {line:#x} reads back {value:#x} poison {poison:#x}, the model "
                        f"holds {self.serial.value(line):#x}")

    async def walk_case(self, spacing, table, desc):
        p = self.params
        keys = self.keys(8)
        for index, key in enumerate(keys[:7]):
            op = await self.run_hash(2 % p.ports, OP_INSERT, table, key, 0x2200 + index)
            self.expect_result(op, RES_INSERTED, f"set-up insert {index} of table {table}")
        bucket = desc.ovf_base
        self.expect(all(self.serial.key_line(table, key) == bucket for key in keys[3:6]),
                    f"keys 3 to 5 of table {table} are not in overflow bucket {bucket:#x}")
        self.reads.lines.update(self.serial.model.chain_lines(table, desc.base))
        before = self.serial.value(bucket)

        update = self.hash_request(self.update, table, keys[4], 1)
        first = HashOp(OP_ATOMIC, addr=bucket << 6, atomic_op=ATOMIC_OR, value=0)
        read = L1Op(self.read_kind, bucket)
        second = HashOp(OP_ATOMIC, addr=(bucket << 6) + 8, atomic_op=ATOMIC_OR, value=0)
        gap = 1 + spacing
        plan = [(0, 0, update), (0, 1, first), (gap, 0, read), (gap, 1, second)]
        await self.at_offsets(plan, wait=False)
        await self.answered([update, first, read, second])
        after = self.serial.value(bucket)
        for op in (update, first, read, second):
            self.logger.info(f"spacing {spacing}: {op} accepted at cycle "
                             f"{op.request.accept_cycle}, answered at cycle "
                             f"{op.request.done_cycle}, {op.request.response}")

        # the case is the one meant
        self.expect_result(update, RES_HIT, f"{update} of a key in B")
        self.expect(before != after, f"{update} leaves bucket {bucket:#x} unchanged")
        accepted = [op.request.accept_cycle for op in (update, first, read, second)]
        self.expect(accepted[0] == accepted[1] and accepted[2] == accepted[3] == accepted[0]
                    + gap, f"requests accepted in cycles {accepted}")
        self.expect(update.request.done_cycle > accepted[2],
                    f"{update} answered at cycle {update.request.done_cycle}, before the read "
                    f"was accepted at {accepted[2]}, so the two were not in flight together")

        # either side of the update
        self.expect_word(first, {word_of(before, 0)}, "atomic of word 0")
        self.expect_word(second, {word_of(before, 1), word_of(after, 1)}, "atomic of word 1")
        seen = self.reads.value_of(read.request)
        self.expect(seen in (before, after),
                    f"spacing {spacing}: {read} answered {seen:#x}, neither B before the update "
                    f"({before:#x}) nor after it ({after:#x})")
        if self.state(0, bucket) != I:
            await self.send(0, "EV", bucket)

    def expect_word(self, op, allowed, what):
        response = op.request.response
        self.expect(response.result == RES_OK and response.value in allowed,
                    f"{what}: {op} answered {response}, expected OK with "
                    f"{' or '.join(f'{v:#x}' for v in sorted(allowed))}")


@pyuvm.test()
class WalkAtomicLivelockDelete(WalkAtomicLivelock):
    """WalkAtomicLivelock with a Delete of the key in B."""

    update = OP_DELETE


@pyuvm.test()
class WalkAtomicLivelockUnique(WalkAtomicLivelock):
    """WalkAtomicLivelock with a ReadUnique of B."""

    read_kind = "RU"


def word_of(value, index):
    return value >> (64 * index) & WORD_MASK


# =============================================================================
# Random: allocation holds of three tables against the pin turn
# =============================================================================
class TurnTraffic:
    """Probes (a fifth of them flagged), Inserts, UpsertAdds, Deletes and
    UNPINs of three tables from one port, at most one request every two
    cycles. An UNPIN mostly names a line the port holds a reference on."""

    WEIGHTS = [("probe", 30), ("flag", 8), (OP_INSERT, 25), (OP_UPSERT_ADD, 17),
               (OP_DELETE, 12), ("UNPIN", 8)]

    def __init__(self, rng, keys, lines, model, ops, on_done, rate=0.6):
        self.rng = rng
        self.keys = keys
        self.lines = lines
        self.model = model
        self.remaining = ops
        self.on_done = on_done
        self.rate = rate
        self.last_issue = -2
        self.total = sum(weight for _, weight in self.WEIGHTS)

    def done(self):
        return self.remaining <= 0

    def pick(self):
        choice = self.rng.randrange(self.total)
        for kind, weight in self.WEIGHTS:
            if choice < weight:
                return kind
            choice -= weight
        return self.WEIGHTS[-1][0]

    def make(self, bfm):
        rng, kind = self.rng, self.pick()
        done = (lambda op, port=bfm.port: self.on_done(port, op))
        if kind == "UNPIN":
            held = [line for line in self.model.pinned_lines()
                    if self.model.engine_count(self.model.bank_of(line), bfm.port)]
            return PinOp("UNPIN", rng.choice(held if held and rng.random() < 0.85
                                             else self.lines))
        table, key = rng.choice(self.keys)
        if kind in ("probe", "flag"):
            return HashOp(OP_PROBE, table=table, key=key, pin=int(kind == "flag"),
                          on_done=done)
        value = 1 if rng.random() < 0.5 else rng.getrandbits(64)
        return HashOp(kind, table=table, key=key, value=value, on_done=done)

    def step(self, bfm, cycle):
        if self.remaining <= 0 or bfm.queue or cycle - self.last_issue < 2:
            return
        if self.rng.random() < self.rate:
            self.remaining -= 1
            self.last_issue = cycle
            bfm.enqueue(self.make(bfm))


@pyuvm.test()
class AllocTurnRandom(BankHangTest):
    """Random traffic from every port on three tables whose chains of up to
    three buckets start in both banks. One table runs out of overflow lines,
    so its inserts are held for the overflow order while those of the other
    tables are counted and flagged Probes wait for the pin turn. Quotas are 0 to 5, memory latency
    5 to 80 cycles and responses are taken in 70% of cycles. Every answer
    must equal the serial model's in acceptance order, the pin checker
    judges every pin outcome, the final tables must be linearizable, and
    every request must be answered."""

    max_cycles = 600_000
    stall_limit = 3_000
    drain_limit = 10_000
    regions = {4: 1, 7: 64, 9: 2}
    heads_log2 = 1
    keys_per_head = 11

    def configure(self, bench):
        super().configure(bench)
        bench.configure_bfms(rsp_stall=0.3)
        bench.configure_memory(read_latency=5, latency_jitter=75)

    async def pin_body(self):
        p, bench = self.params, self.bench
        rng = random.Random(self.seed * 7919 + 3)
        ops_per_port = env_int("IVTB_OPS", 3000)

        # one head per bank; table 4 runs out of overflow lines, table 9 has just room
        # for its chains and table 7 plenty, so its inserts are counted beside held ones
        tables = {}
        for index, (table, lines_per_bank) in enumerate(self.regions.items()):
            base = p.line_at(0, 1 + 4 * index, 5)
            ovf_base = p.line_at(0, 2 + 4 * index, 12 + 8 * index)
            tables[table] = Descriptor(True, False, 3, self.heads_log2, base, ovf_base,
                                       lines_per_bank * p.banks)
        await self.start_serial(tables)
        for port in range(p.ports):
            await self.quota(port, rng.randrange(6))

        keys, lines = [], []
        for table, desc in tables.items():
            by_head = {}
            while min((len(v) for v in by_head.values()), default=0) < self.keys_per_head \
                    or len(by_head) < desc.buckets:
                key = rng.getrandbits(64)
                by_head.setdefault(desc.head(key), [])
                if len(by_head[desc.head(key)]) < self.keys_per_head:
                    by_head[desc.head(key)].append(key)
            keys += [(table, key) for head in sorted(by_head) for key in by_head[head]]
            lines += [desc.head_of_index(i) for i in range(desc.buckets)]
            # a chain takes at most two overflow lines
            lines += list(range(desc.ovf_base, desc.ovf_base + min(desc.ovf_lines, 2 * p.banks)))
        BucketReads(bench.bfms, lines)

        history = History()

        def done(port, op):
            request = op.request
            self.expect_response(op, request.expected, f"port {port} ")
            history.add_hash(port, request.accept_cycle, request.done_cycle, op.table,
                             op.opcode, op.key, op.value, request.response)

        traffic = []
        for bfm in bench.bfms:
            generator = TurnTraffic(random.Random(rng.getrandbits(32)), keys, lines,
                                    self.checker.model, ops_per_port, done)
            bfm.traffic = generator
            traffic.append(generator)
        await bench.wait_until(lambda: all(t.done() for t in traffic), None)
        for bfm in bench.bfms:
            bfm.traffic = None
        await bench.drain(self.drain_limit)
        self.logger.info(f"traffic issued by cycle {bench.cycle}")
        await self.judge_tables(history, lines)

    async def judge_tables(self, history, lines):
        p = self.params
        final_read = await self.read_back(lines)

        counts = {}
        for op in history.ops:
            name = RESULT_NAMES[op.observed.result]
            counts[name] = counts.get(name, 0) + 1
        checker = Linearizer([self.card.descriptors[t] for t in range(16)], p.banks,
                             self.serial.initial, coupled_tables=tuple(self.regions),
                             bump=dict(self.card.bump))
        failures = checker.check(history, final_read)
        model = self.checker.model
        self.logger.info(f"results {counts}; {model.pins} pins, {model.unpins} unpins, "
                         f"refusals {model.refusals}; linearizability: "
                         f"{len(checker.partitions(history))} partitions, "
                         f"{checker.explored} states searched")
        for failure in failures:
            self.logger.error(f"not linearizable, {failure}")
        self.expect(counts.get("TABLE_FULL", 0) > 0 and model.pins > 0,
                    f"traffic reached no TABLE_FULL or no pin: {counts}, {model.pins} pins")
        self.expect(not failures, f"{len(failures)} partitions not linearizable; first: "
                                  f"{failures[0] if failures else ''}")
        self.expect(not checker.order_mismatches,
                    f"{len(checker.order_mismatches)} partitions that no order of section 7.2 "
                    f"fits; first: "
                    f"{checker.order_mismatches[0] if checker.order_mismatches else ''}")
