# -----------------------------------------------------------------------------
# test_hash_directed.py : directed hash-table and atomic tests at the top level
# -----------------------------------------------------------------------------

import os
import random

import pyuvm
from cocotb.triggers import RisingEdge

from env.apb import ApbRegisters
from env import coverage
from env.hash_port import HashBfm, HashRequest
from env.l1_bfm import BfmConfig
from env.raw_port import RawBeat
from model import registers as regs
from model.coherent import E, I, S
from model.hash_table import Descriptor, HashTableModel, atomic_effect
from tests import hash_expect as hx
from tests.test_top import DirectedTest, set_lines

FIRST_KEY = 0x5EED_0000_0000
WIDE_KEY = 0xA5A5 << 100
MEM_READ = 6
UNIT_MEMORY = 17


class HeldReads:
    """Memory reads of chosen lines held back on both masters until a given
    cycle, checked once per cycle."""

    def __init__(self, bench):
        self.bench = bench
        self.releases = []
        bench.cycle_hooks.append(self.release_due)

    def hold(self, line, cycle):
        for master in self.bench.masters:
            master.held_reads.add(line)
        self.releases.append((cycle, line))

    def release_due(self, cycle):
        for due, line in list(self.releases):
            if cycle >= due:
                for master in self.bench.masters:
                    master.held_reads.discard(line)
                self.releases.remove((due, line))


class HashTest(DirectedTest):
    """Ports that send hash operations and atomics beside coherent requests.
    Responses are judged once every request sent has been answered, by
    applying them in acceptance order (cycle, then port index) to the
    reference model; an independent reading of the specification must agree
    with the model on every outcome. Lines written are read back coherently
    at the end."""

    max_cycles = 150_000
    request_limit = 20_000

    def configure(self, bench):
        p = self.params
        bench.bfms = [HashBfm(port, bench.model, BfmConfig(),
                              random.Random(bench.rng.getrandbits(32)), bench.fail,
                              listener=bench) for port in range(p.ports)]
        self.model = HashTableModel(bench.model, p.banks)
        self.own = hx.HashExpect(p.banks, bench.model.value, lambda line, value: None,
                                 bench.model.poisoned)
        self.unsettled = []
        self.settled = []
        self.written = set()
        self.events = []
        self.next_id = [0] * p.ports
        self.key_count = 0
        bench.cycle_hooks.append(self.watch)
        self.start_memory_log()
        if os.environ.get("IVTB_HASH_STRESS"):
            bench.configure_bfms(rsp_stall=0.3, snp_stall=0.3, snoop_delay=(0, 20))
            bench.configure_memory(ar_stall=0.2, aw_stall=0.2, w_stall=0.2, r_gap=0.2,
                                   b_gap=0.2, latency_jitter=20)

    def watch(self, cycle):
        for bfm in self.bench.bfms:
            for request in bfm.raw_outstanding.values():
                if request.sent_cycle is not None and \
                        cycle - request.sent_cycle > self.request_limit:
                    self.bench.fail(f"watchdog: port {bfm.port} {request} unanswered for "
                                    f"{self.request_limit} cycles")

    async def scenario(self):
        bench = self.bench
        self.apb = ApbRegisters(bench.dut, bench)
        await bench.wait_credits_home()
        await self.body()
        await self.settle()
        await self.read_back(sorted(self.written))
        for bfm in bench.bfms:
            await bench.wait_until(bfm.idle, 20_000, f"port {bfm.port} idle")
        self.apb.stop()

    async def body(self):
        raise NotImplementedError

    # -------------------------------------------------------------------------
    # Tables
    # -------------------------------------------------------------------------
    async def table(self, table, key16=False, limit=2, log2=4, base=0x10000,
                    ovf_base=0x40000, ovf_lines=None, zero=True):
        p = self.params
        ovf_lines = 4 * p.banks if ovf_lines is None else ovf_lines
        desc = Descriptor(True, key16, limit, log2, base, ovf_base, ovf_lines)
        for name, value in desc.register_writes():
            await self.apb.write(regs.desc(table, name), value)
        self.model.set_descriptor(table, desc)
        own = self.own.tables[table]
        own.enable, own.key16, own.limit, own.log2 = True, key16, limit, log2
        own.base, own.ovf_base, own.ovf_lines = base, ovf_base, ovf_lines
        self.own.reset_bump(table)
        if zero:
            for index in range(1 << log2):
                self.bench.memory.lines[base + index] = 0
        return desc

    async def set_limit(self, table, limit):
        desc = self.model.descriptors[table].copy()
        desc.chain_limit = limit
        await self.apb.write(regs.desc(table, "DESC_CTRL"), desc.ctrl())
        self.model.set_descriptor(table, desc, reset_bump=False)
        self.own.tables[table].limit = limit

    def keys(self, table, head, count, key16=False):
        """Keys whose head bucket is the given line."""
        found = []
        first = WIDE_KEY if key16 else FIRST_KEY
        while len(found) < count:
            key = first + self.key_count
            self.key_count += 1
            if self.model.head(table, key) == head:
                found.append(key)
        return found

    def head_line(self, table, index):
        return self.model.descriptors[table].head_of_index(index)

    def put(self, line, value):
        """Writes a line into card memory; the line must not be cached yet."""
        self.bench.memory.lines[line] = value

    def bucket_words(self, table, key16, slot):
        layout = hx.Layout(key16)
        return layout.payload_at(slot) // 8

    async def bump(self, bank, table):
        low = await self.apb.read(regs.bump_lo(bank, table))
        high = await self.apb.read(regs.bump_hi(bank, table))
        return ((high & 0xFF) << 32 | low) >> 6

    async def expect_bump(self, bank, table, what):
        seen = await self.bump(bank, table)
        expected = self.model.bump_pointer(bank, table)
        self.expect(seen == expected, f"{what}: bump pointer of bank {bank} table {table} reads "
                                      f"line {seen:#x}, expected {expected:#x}")

    # -------------------------------------------------------------------------
    # Requests
    # -------------------------------------------------------------------------
    def fresh_id(self, port):
        free = self.bench.bfms[port].free_ids()
        req_id = free[self.next_id[port] % len(free)]
        self.next_id[port] += 5
        return req_id

    def hash(self, port, opcode, table, key, value=0, at_cycle=None):
        request = HashRequest(opcode, self.fresh_id(port), table=table, key=key, value=value,
                              at_cycle=at_cycle)
        self.bench.bfms[port].send_hash(request)
        self.unsettled.append(request)
        return request

    def atomic(self, port, addr, op, operand, compare=0, at_cycle=None):
        request = HashRequest(hx.ATOMIC, self.fresh_id(port), addr=addr, atomic_op=op,
                              operand=operand, compare=compare, at_cycle=at_cycle)
        self.bench.bfms[port].send_hash(request)
        self.unsettled.append(request)
        return request

    async def done(self, requests, limit=None):
        limit = limit or self.request_limit
        await self.bench.wait_until(lambda: all(r.done for r in requests), limit,
                                    f"{len(requests)} hash or atomic responses")

    async def run(self, port, opcode, table, key, value=0):
        request = self.hash(port, opcode, table, key, value)
        await self.done([request])
        await self.settle()
        return request

    async def run_atomic(self, port, addr, op, operand, compare=0):
        request = self.atomic(port, addr, op, operand, compare)
        await self.done([request])
        await self.settle()
        return request

    # -------------------------------------------------------------------------
    # Judging in acceptance order
    # -------------------------------------------------------------------------
    async def settle(self):
        await self.done(self.unsettled)
        order = sorted(self.unsettled, key=lambda r: (r.sent_cycle, r.port))
        for request in order:
            self.judge(request)
        self.settled += order
        self.unsettled = []

    def judge(self, request):
        if request.opcode == hx.ATOMIC:
            effect = self.model_atomic(request)
            own = self.own.atomic(request.addr, request.atomic_op, request.operand,
                                  request.compare)
            table = key = None
        else:
            table, key = request.table, request.key
            effect = self.model.hash_effect(request.opcode, table, key, request.value)
            own = self.own.operation(request.opcode, table, key, request.value)
        atomic = request.opcode == hx.ATOMIC
        model_writes = {line: value for line, (value, _) in effect.writes.items()}
        if (effect.response.result, effect.response.data(atomic)) != \
                (own.result, own.response_data()) or model_writes != own.writes:
            self.bench.fail(f"reference model and specification reading disagree on {request}: "
                            f"model {effect.response}, writes {sorted(model_writes)}; "
                            f"reading {own}, writes {sorted(own.writes)}")
        self.model.commit(effect, table, key)
        self.written.update(model_writes)
        for event in own.events:
            self.events.append(event)
        request.expected = effect.response
        name = f"port {request.port} {request} (accepted {request.sent_cycle})"
        seen = hx.RESULT_NAMES[request.result] if request.result < 10 else request.result
        expected_data = effect.response.data(atomic)
        self.expect(request.result == effect.response.result and
                    request.rsp_data == expected_data,
                    f"{name} answered {seen} data {request.rsp_data:#x}, expected "
                    f"{effect.response} (data {expected_data:#x})")

    def model_atomic(self, request):
        return atomic_effect(self.model.lines.read, request.addr, request.atomic_op,
                             request.operand, request.compare)

    # -------------------------------------------------------------------------
    # Read-back and the error log
    # -------------------------------------------------------------------------
    async def read_back(self, lines):
        """ReadShared from a port that holds no copy; the L1 model checks the
        data against the coherent line values."""
        for line in lines:
            reader = next((b.port for b in self.bench.bfms if b.state(line) == I
                           and line not in b.line_busy), None)
            if reader is None:
                continue
            await self.send(reader, "RS", line)

    def expect_fill_error(self, line, beats=(0,)):
        self.bench.memory.error_lines.add(line)
        for master in self.bench.masters:
            master.error_beats[line] = beats
        self.events.append((MEM_READ, line))

    def unit_of(self, code, line):
        return UNIT_MEMORY if code == MEM_READ else regs.UNIT_BANK0 + self.params.bank_of(line)

    async def check_log(self, what):
        """Every logged entry against the events expected since the last check,
        in any order; the address of a chain error may name the bucket or the
        pointer it holds."""
        await self.bench.cycles(40)
        entries = []
        count = await self.apb.read(regs.ERR_LOG_STATUS)
        for _ in range(count):
            code = await self.apb.read(regs.ERR_LOG_CODE)
            low = await self.apb.read(regs.ERR_LOG_ADDR_LO)
            high = await self.apb.read(regs.ERR_LOG_ADDR_HI)
            entries.append((code & 0x1F, code >> 8 & 0x1F, (high & 0xFF) << 32 | low))
            await self.apb.write(regs.ERR_LOG_POP, 0)
        overflow = await self.apb.read(regs.ERR_LOG_OVERFLOW)
        self.expect(overflow == 0, f"{what}: {overflow} events lost to a full error log, "
                                   f"logged {[(c, u, hex(a)) for c, u, a in entries]}")
        left = list(entries)
        missing = []
        for event in self.events:
            code, line = event[0], event[1]
            addresses = {line << 6}
            if code == hx.CORRUPT_CHAIN:
                addresses.add(event[2])
                addresses.add(event[2] & ~0x3F)
            match = next((e for e in left if e[0] == code and e[1] == self.unit_of(code, line)
                          and (e[2] in addresses or e[2] & ~0x3F == line << 6)), None)
            if match is None:
                missing.append(f"code {code} unit {self.unit_of(code, line)} line {line:#x}")
            else:
                left.remove(match)
        self.expect(not missing and not left,
                    f"{what}: error log missing {missing}, unexpected "
                    f"{[(c, u, hex(a)) for c, u, a in left]}")
        self.events = []
        await self.apb.write(regs.IRQ_STATUS, 0xFF)
        self.bench.irq_allowed = False

    def allow_errors(self):
        self.bench.irq_allowed = True


# =============================================================================
# Probe of a bucket held Modified in an L1
# =============================================================================
@pyuvm.test()
class HashProbeModified(HashTest):
    """Port 1 writes a payload in its M copy of a bucket; a Probe from another
    port and one from the owner itself must downgrade it and answer from the
    returned data."""

    async def body(self):
        table = 0
        await self.table(table, limit=1)
        head = self.head_line(table, 3)
        keys = self.keys(table, head, 2)
        for key in keys:
            await self.run(0, hx.INSERT, table, key, 0x100 + key % 7)
        word = self.bucket_words(table, False, 0)

        await self.send(1, "RU", head, expect=E)
        await self.store(1, head, word, 0xD1D1_0000_0001)
        probe = await self.run(2, hx.PROBE, table, keys[0])
        self.expect_state(1, head, S)
        self.expect_state(2, head, I)
        if probe.result == hx.RESULT_NAMES.index("HIT") and self.state(1, head) == S:
            coverage.sample_corner("probe_modified_bucket")

        await self.send(1, "EV", head)
        await self.send(1, "RU", head, expect=E)
        await self.store(1, head, word + 2, 0xD1D1_0000_0002)
        await self.run(1, hx.PROBE, table, keys[1])
        self.expect_state(1, head, S)

        # an update of the same bucket takes every copy back
        await self.send(3 % self.params.ports, "RS", head, expect=S)
        await self.run(2, hx.UPSERT_ADD, table, keys[0], 5)
        for port in range(self.params.ports):
            self.expect_state(port, head, I)


# =============================================================================
# Overflow region exhausted
# =============================================================================
@pyuvm.test()
class HashTableFull(HashTest):
    """Two overflow lines per bank. A chain takes both, then every insert or
    upsert of a new key in that bank that needs a third line gets TABLE_FULL
    and changes nothing; keys already present are still found."""

    async def body(self):
        p, table = self.params, 1
        await self.table(table, limit=4, log2=4, ovf_lines=2 * p.banks)
        head = self.head_line(table, 1)
        bank = p.bank_of(head)
        keys = self.keys(table, head, 11)
        for index, key in enumerate(keys[:9]):
            await self.run(index % p.ports, hx.INSERT, table, key, 0x2000 + index)
        await self.expect_bump(bank, table, "chain of three buckets")
        for opcode in (hx.INSERT, hx.UPSERT_ADD):
            request = await self.run(0, opcode, table, keys[9], 77)
            self.expect(request.result == hx.TABLE_FULL, f"{request} gave "
                                                        f"{hx.RESULT_NAMES[request.result]}")
            if opcode == hx.INSERT and request.result == hx.TABLE_FULL:
                coverage.sample_corner("insert_full_bucket_overflow_exhausted")
        other = self.head_line(table, 1 + p.banks)
        others = self.keys(table, other, 4)
        for key in others[:3]:
            await self.run(1 % p.ports, hx.INSERT, table, key, 1)
        await self.run(1 % p.ports, hx.INSERT, table, others[3], 1)
        for key in keys[:9] + others:
            await self.run(2 % p.ports, hx.PROBE, table, key)
        await self.expect_bump(bank, table, "after TABLE_FULL")
        await self.check_log("TABLE_FULL logs nothing")


@pyuvm.test()
class HashTableFullTop(HashTest):
    """An overflow region that starts two lines per bank below the top of the
    line address space and is sized six lines per bank, so its end passes the
    top. Each bank takes its two lines at the top and then answers
    TABLE_FULL: the region never wraps to line 0. Every bank fills a chain of
    three buckets and then gets TABLE_FULL for Insert and UpsertAdd, and the
    pointers read as the model holds them."""

    async def body(self):
        p, table = self.params, 3
        ovf_base = hx.LINE_SPACE - 2 * p.banks
        await self.table(table, limit=4, log2=4, ovf_base=ovf_base, ovf_lines=6 * p.banks)
        for bank in range(p.banks):
            await self.expect_bump(bank, table, "after the descriptor write")
        kept = []
        for bank in range(p.banks):
            head = self.head_line(table, bank + p.banks)
            keys = self.keys(table, head, 10)
            for index, key in enumerate(keys[:9]):
                await self.run(index % p.ports, hx.INSERT, table, key, 0x3000 + index)
            await self.expect_bump(bank, table, "chain of three buckets at the top")
            for opcode in (hx.INSERT, hx.UPSERT_ADD):
                request = await self.run(0, opcode, table, keys[9], 55)
                self.expect(request.result == hx.TABLE_FULL,
                            f"bank {bank}: {request} past the top gave "
                            f"{hx.RESULT_NAMES[request.result]}")
            kept += keys[:9]
        for key in kept:
            await self.run(1 % p.ports, hx.PROBE, table, key)
        for bank in range(p.banks):
            await self.expect_bump(bank, table, "after TABLE_FULL at the top")
        await self.check_log("TABLE_FULL logs nothing")


# =============================================================================
# Poisoned buckets
# =============================================================================
@pyuvm.test()
class HashPoisonBucket(HashTest):
    """A head whose fill had a read error answers POISON to every operation,
    never MISS. The same for a chained bucket met by a walk. DATA_UNCORR is
    logged by the bank for every operation that meets the poison, besides the
    memory's MEM_READ of the fill."""

    async def body(self):
        p, table = self.params, 2
        desc = await self.table(table, limit=3, log2=4)
        self.allow_errors()

        # poisoned head
        head = self.head_line(table, 2)
        keys = self.keys(table, head, 2)
        self.expect_fill_error(head, (1,))
        for opcode, key in ((hx.PROBE, keys[0]), (hx.INSERT, keys[0]), (hx.UPSERT_ADD, keys[1]),
                            (hx.DELETE, keys[1]), (hx.PROBE, keys[1])):
            request = await self.run(opcode % p.ports, opcode, table, key, 3)
            self.expect(request.result == hx.POISON, f"{request} on a poisoned head gave "
                                                     f"{hx.RESULT_NAMES[request.result]}")
        await self.check_log("poisoned head")

        # poisoned second bucket of a chain built in memory
        head2 = self.head_line(table, 5)
        chained = desc.ovf_base + 2 * p.banks + p.bank_of(head2)
        in_head = self.keys(table, head2, 5)
        self.put(head2, hx.make_bucket(False, [(s, in_head[s], 0x50 + s) for s in range(3)],
                                       next_addr=chained << 6, version=7))
        self.put(chained, hx.make_bucket(False, [(0, in_head[3], 0x60)], version=2))
        self.expect_fill_error(chained, (0, 1))
        await self.run(0, hx.PROBE, table, in_head[1])
        for opcode, key in ((hx.PROBE, in_head[3]), (hx.PROBE, in_head[4]),
                            (hx.INSERT, in_head[4]), (hx.UPSERT_ADD, in_head[3]),
                            (hx.DELETE, in_head[3])):
            request = await self.run(1 % p.ports, opcode, table, key, 9)
            self.expect(request.result == hx.POISON, f"{request} on a poisoned chained bucket "
                                                     f"gave {hx.RESULT_NAMES[request.result]}")
        await self.check_log("poisoned chained bucket")

        # the poison is still there, and the good head is unchanged
        await self.read_back([head, chained, head2])


# =============================================================================
# Double-bit error in a resident bucket
# =============================================================================
@pyuvm.test()
class HashDoubleBitProbe(HashTest):
    """A double-bit data flip is armed in a resident bucket's bank and lands
    with the next Insert into that bucket. A Probe of a key in the bucket, a
    Probe of a missing key, an Insert and a Delete must then answer POISON,
    never HIT or MISS, change nothing and log DATA_UNCORR each."""

    async def body(self):
        p, table = self.params, 3
        await self.table(table, limit=1, log2=4)
        self.allow_errors()
        head = self.head_line(table, 6)
        keys = self.keys(table, head, 3)
        await self.run(0, hx.INSERT, table, keys[0], 0x70)

        armed = regs.ras_inject(regs.TARGET_DATA, p.bank_of(head), double=True)
        await self.apb.write(regs.RAS_INJECT, armed)
        await self.run(1 % p.ports, hx.INSERT, table, keys[1], 0x71)
        for _ in range(50):
            if not await self.apb.read(regs.RAS_INJECT) & regs.INJECT_ARM:
                break
        else:
            self.bench.fail("RAS_INJECT still armed 50 reads after the Insert that writes "
                            "the bucket")

        # bits 0 and 1 of the bucket's lowest word are flipped
        self.model.lines.word_poison[head] = 0x01
        reading = self.own.poisoned
        self.own.poisoned = lambda line: line == head or reading(line)
        answers = []
        for port, opcode, key in ((2, hx.PROBE, keys[0]), (3, hx.PROBE, keys[2]),
                                  (0, hx.INSERT, keys[2]), (1, hx.DELETE, keys[1])):
            request = await self.run(port % p.ports, opcode, table, key, 5)
            answers.append(request.result)
            self.expect(request.result == hx.POISON,
                        f"{request} on a bucket with a double-bit error gave "
                        f"{hx.RESULT_NAMES[request.result]}")
        if answers[:2] == [hx.POISON, hx.POISON]:
            coverage.sample_corner("double_bit_probe_poison")
        await self.check_log("double-bit error in a bucket")

        # the line holds one poisoned word, which the coherent read-back does not model
        self.written.discard(head)


# =============================================================================
# Corrupt NEXT pointers
# =============================================================================
@pyuvm.test()
class HashCorruptNext(HashTest):
    """NEXT with low bits set, outside the overflow region, or in another
    bank: an operation that would follow it gets POISON and CORRUPT_CHAIN,
    one that finds its key first or stops at the limit does not."""

    async def body(self):
        p, table = self.params, 3
        desc = await self.table(table, limit=4, log2=5, ovf_lines=8 * p.banks)
        self.allow_errors()
        cases = []
        for case, index in enumerate((4, 8, 12)):
            head = self.head_line(table, index)
            bank = p.bank_of(head)
            good = desc.ovf_base + 4 * p.banks + bank
            pointer = [(good << 6) | 0x10,
                       (head + p.banks) << 6,
                       (desc.ovf_base + 4 * p.banks + (bank + 1) % p.banks) << 6][case]
            keys = self.keys(table, head, 5)
            self.put(head, hx.make_bucket(False, [(s, keys[s], 0x70 + s) for s in range(3)],
                                          next_addr=pointer, version=3))
            cases.append((head, keys))

        for head, keys in cases:
            await self.run(0, hx.PROBE, table, keys[0])
            for opcode in (hx.PROBE, hx.INSERT, hx.UPSERT_ADD, hx.DELETE):
                request = await self.run(1 % p.ports, opcode, table, keys[3], 4)
                self.expect(request.result == hx.POISON,
                            f"{request} with a corrupt NEXT gave "
                            f"{hx.RESULT_NAMES[request.result]}")
        await self.check_log("corrupt NEXT")

        # at the limit the pointer is never followed
        await self.set_limit(table, 1)
        for head, keys in cases:
            for opcode in (hx.PROBE, hx.INSERT, hx.DELETE):
                await self.run(2 % p.ports, opcode, table, keys[4], 4)
        await self.check_log("corrupt NEXT beyond the limit")


# =============================================================================
# Chain depth limits
# =============================================================================
@pyuvm.test()
class HashChainLimit(HashTest):
    """Limits 1 to 4 with 8- and 16-byte keys: a chain grows to its limit,
    then a new key gets CHAIN_LIMIT and the overflow region is not touched."""

    async def body(self):
        p = self.params
        for limit in range(1, 5):
            for key16 in (False, True):
                table = 4 + 2 * (limit - 1) + int(key16)
                await self.table(table, key16=key16, limit=limit, log2=3,
                                 base=0x10000 + 0x100 * table, ovf_base=0x40000 + 0x100 * table)
                head = self.head_line(table, limit % 8)
                bank = p.bank_of(head)
                slots = 2 if key16 else 3
                keys = self.keys(table, head, limit * slots + 2, key16)
                for index, key in enumerate(keys[:limit * slots]):
                    await self.run(index % p.ports, hx.INSERT, table, key, index + 1)
                for opcode in (hx.INSERT, hx.UPSERT_ADD):
                    request = await self.run(0, opcode, table, keys[-1], 1)
                    self.expect(request.result == hx.CHAIN_LIMIT,
                                f"limit {limit}, {16 if key16 else 8}-byte keys: {request} "
                                f"gave {hx.RESULT_NAMES[request.result]}")
                await self.run(1 % p.ports, hx.PROBE, table, keys[-2])
                await self.run(1 % p.ports, hx.PROBE, table, keys[limit * slots - 1])
                await self.expect_bump(bank, table, f"limit {limit}")


# =============================================================================
# Version and payload wrap
# =============================================================================
@pyuvm.test()
class HashVersionWrap(HashTest):
    """VERSION 0xFFFFFFFF wraps to zero, an upsert wraps modulo 2^64, and the
    reserved header bytes and unused occupancy bits are kept."""

    async def body(self):
        p, table = self.params, 12
        await self.table(table, limit=1, log2=2)
        head = self.head_line(table, 1)
        keys = self.keys(table, head, 3)
        self.put(head, hx.make_bucket(False, [(0, keys[0], (1 << 64) - 2)], version=0xFFFF_FFFF,
                                      occupancy=0xFFFF_FFF1 & ~0x6, reserved=0xABCDEF))
        request = await self.run(0, hx.UPSERT_ADD, table, keys[0], 5)
        self.expect(request.rsp_data == 3, f"wrapped upsert answered {request.rsp_data:#x}")
        await self.run(1 % p.ports, hx.INSERT, table, keys[1], 11)
        await self.run(0, hx.DELETE, table, keys[0])
        await self.run(1 % p.ports, hx.UPSERT_ADD, table, keys[2], (1 << 64) - 1)
        await self.run(1 % p.ports, hx.UPSERT_ADD, table, keys[2], 2)

        wide = 13
        await self.table(wide, key16=True, limit=1, log2=2, base=0x10100)
        head = self.head_line(wide, 2)
        keys = self.keys(wide, head, 1, True)
        self.put(head, hx.make_bucket(True, [(1, keys[0], 7)], version=0xFFFF_FFFE))
        for _ in range(3):
            await self.run(2 % p.ports, hx.UPSERT_ADD, wide, keys[0], (1 << 63))


# =============================================================================
# Slot reuse and EXISTS
# =============================================================================
@pyuvm.test()
class HashSlotReuse(HashTest):
    """Delete clears only the occupancy bit, the next insert reuses that slot
    without touching the overflow region, and an Insert of a present key
    answers EXISTS and changes nothing."""

    async def body(self):
        p, table = self.params, 14
        await self.table(table, limit=2, log2=3)
        head = self.head_line(table, 5)
        keys = self.keys(table, head, 5)
        for index, key in enumerate(keys[:3]):
            await self.run(index % p.ports, hx.INSERT, table, key, 0x900 + index)
        exists = await self.run(1 % p.ports, hx.INSERT, table, keys[0], 0xBAD)
        self.expect(exists.result == hx.EXISTS, f"{exists} gave "
                                                f"{hx.RESULT_NAMES[exists.result]}")
        await self.run(2 % p.ports, hx.DELETE, table, keys[1])
        await self.run(2 % p.ports, hx.DELETE, table, keys[1])
        await self.run(3 % p.ports, hx.PROBE, table, keys[1])
        reused = await self.run(0, hx.INSERT, table, keys[3], 0x777)
        self.expect(reused.result == hx.INSERTED, f"{reused} gave "
                                                  f"{hx.RESULT_NAMES[reused.result]}")
        await self.expect_bump(p.bank_of(head), table, "slot reused")
        await self.run(1 % p.ports, hx.INSERT, table, keys[1], 0x778)
        await self.run(1 % p.ports, hx.PROBE, table, keys[1])
        writes = sum(1 for m in self.bench.masters for e in m.log if e[0] == "write")
        self.expect(writes == 0, f"{writes} memory writes with no eviction")


# =============================================================================
# New overflow bucket
# =============================================================================
@pyuvm.test()
class HashOverflowBucket(HashTest):
    """A new overflow bucket, taken by Insert and then by UpsertAdd, is written
    whole over whatever memory held, the tail is linked with its version
    incremented, and no read of the new line is ever sent to memory."""

    async def body(self):
        p = self.params
        for table, key16 in ((15, False), (0, True)):
            await self.table(table, key16=key16, limit=3, log2=3, base=0x10000 + 0x40 * table,
                             ovf_base=0x40000 + 0x100 * table, zero=True)
            head = self.head_line(table, 2)
            bank = p.bank_of(head)
            slots = 2 if key16 else 3
            keys = self.keys(table, head, 2 * slots + 1, key16)
            fresh = [self.model.bump_pointer(bank, table),
                     self.model.bump_pointer(bank, table) + p.banks]
            for index, key in enumerate(keys):
                opcode = hx.UPSERT_ADD if index == len(keys) - 1 else hx.INSERT
                request = await self.run(index % p.ports, opcode, table, key, 0xF00 + index)
                self.expect(request.result == hx.INSERTED, f"{request} gave "
                                                           f"{hx.RESULT_NAMES[request.result]}")
            for key in keys:
                await self.run(1 % p.ports, hx.PROBE, table, key)
            await self.expect_bump(bank, table, f"{16 if key16 else 8}-byte chain of three")
            await self.read_back([head] + fresh)
            for line in fresh:
                self.expect(self.reads_of(line) == 0,
                            f"overflow line {line:#x} was read from memory")


# =============================================================================
# DR-1: atomics and upserts on one line
# =============================================================================
@pyuvm.test()
class AtomicSameLine(HashTest):
    """Two ADD 1 atomics from two ports a cycle apart, then back-to-back
    atomics on a bucket's payload word mixed with upserts of its key from
    every port. Every old value and the final sum must match the serial
    order of acceptance."""

    async def body(self):
        p, bench = self.params, self.bench
        line = self.line(bank=p.banks - 1, set_index=3, tag=2)
        start = bench.cycle + 4
        first = self.atomic(0, (line << 6) + 8, hx.ADD, 1, at_cycle=start)
        second = self.atomic(1, (line << 6) + 8, hx.ADD, 1, at_cycle=start + 1)
        await self.done([first, second])
        await self.settle()
        self.expect(first.sent_cycle + 1 == second.sent_cycle,
                    f"atomics sent at cycles {first.sent_cycle} and {second.sent_cycle}")
        olds = sorted([first.rsp_data, second.rsp_data])
        self.expect(olds[1] == (olds[0] + 1) & hx.WORD_MASK, f"two ADD 1 saw old values "
                                                             f"{[hex(v) for v in olds]}")

        table = 1
        await self.table(table, limit=1, log2=2)
        head = self.head_line(table, 0)
        key = self.keys(table, head, 1)[0]
        await self.run(0, hx.INSERT, table, key, 1000)
        word = self.bucket_words(table, False, 0)
        start = bench.cycle + 4
        requests = []
        for port in range(p.ports):
            for step in range(6):
                if (port + step) % 2:
                    requests.append(self.atomic(port, (head << 6) + 8 * word, hx.ADD, port + 1,
                                                at_cycle=start))
                else:
                    requests.append(self.hash(port, hx.UPSERT_ADD, table, key, 100 * (port + 1),
                                              at_cycle=start))
        await self.done(requests)
        await self.settle()
        total = 1000 + sum(port + 1 if (port + step) % 2 else 100 * (port + 1)
                           for port in range(p.ports) for step in range(6))
        probe = await self.run(0, hx.PROBE, table, key)
        self.expect(probe.rsp_data & hx.WORD_MASK == total,
                    f"payload {probe.rsp_data & hx.WORD_MASK} after the updates, sum {total}")


# =============================================================================
# Every atomic operation
# =============================================================================
@pyuvm.test()
class AtomicOperations(HashTest):
    """Each operation of the atomic table, CAS taken and refused, and signed
    against unsigned min and max on values of both signs."""

    async def body(self):
        p = self.params
        line = self.line(bank=0, set_index=6, tag=3)
        base = line << 6
        negative, positive = (1 << 64) - 5, 7
        steps = [
            (hx.SWAP, 0, negative, 0), (hx.SMIN, 0, positive, 0), (hx.UMIN, 0, positive, 0),
            (hx.SWAP, 1, positive, 0), (hx.SMAX, 1, negative, 0), (hx.UMAX, 1, negative, 0),
            (hx.SWAP, 2, negative, 0), (hx.SMAX, 2, positive, 0), (hx.UMIN, 2, 3, 0),
            (hx.SWAP, 3, positive, 0), (hx.SMIN, 3, negative, 0), (hx.UMAX, 3, 1, 0),
            (hx.ADD, 4, (1 << 64) - 1, 0), (hx.AND, 4, 0xFF00_FF00_FF00_FF00, 0),
            (hx.OR, 4, 0x0F, 0), (hx.XOR, 4, 0xFFFF, 0),
            (hx.CAS, 5, 0x1234, 0xDEAD),
            (hx.SWAP, 6, 0x5555, 0), (hx.CAS, 6, 0x6666, 0x5555), (hx.CAS, 6, 0x7777, 0x5555),
            (hx.ADD, 7, 1 << 63, 0), (hx.ADD, 7, 1 << 63, 0),
        ]
        for index, (op, word, operand, compare) in enumerate(steps):
            await self.run_atomic(index % p.ports, base + 8 * word, op, operand, compare)
        cas = [r for r in self.settled if r.atomic_op == hx.CAS and r.addr == base + 48]
        self.expect(cas[0].rsp_data == 0x5555 and cas[1].rsp_data == 0x6666,
                    "CAS taken then refused answered old values "
                    f"{cas[0].rsp_data:#x} and {cas[1].rsp_data:#x}")


# =============================================================================
# Atomics and L1 copies
# =============================================================================
@pyuvm.test()
class AtomicHeldLine(HashTest):
    """A line shared by three ports, one held M elsewhere and one held E by
    the requester: every copy is invalidated before the atomic is done, the
    M data is the old value, and a missing line is fetched once and granted
    to no L1."""

    async def body(self):
        p, bench = self.params, self.bench
        shared = self.line(bank=0, set_index=2, tag=5)
        for port in range(3):
            await self.send(port, "RS", shared)
        await self.run_atomic(0, (shared << 6) + 16, hx.ADD, 3)
        for port in range(p.ports):
            self.expect_state(port, shared, I)

        owned = self.line(bank=1 % p.banks, set_index=2, tag=6)
        await self.send(1, "RU", owned, expect=E)
        await self.store(1, owned, 4, 0x4444_0000)
        request = await self.run_atomic(2, (owned << 6) + 32, hx.OR, 1)
        self.expect(request.rsp_data == 0x4444_0000, f"atomic old value {request.rsp_data:#x}, "
                                                     f"the owner's M data was 0x44440000")
        self.expect_state(1, owned, I)

        mine = self.line(bank=0, set_index=3, tag=7)
        await self.send(3 % p.ports, "RS", mine, expect=E)
        await self.run_atomic(3 % p.ports, mine << 6, hx.XOR, 0xFF)
        self.expect_state(3 % p.ports, mine, I)

        missing = self.line(bank=1 % p.banks, set_index=7, tag=8)
        snoops = sum(b.snoop_count for b in bench.bfms)
        await self.run_atomic(0, (missing << 6) + 56, hx.SWAP, 0xABC)
        self.expect(self.reads_of(missing) == 1, f"missing line read {self.reads_of(missing)} "
                                                 f"times for an atomic")
        self.expect(sum(b.snoop_count for b in bench.bfms) == snoops,
                    "an atomic on a missing line snooped a port")
        for port in range(p.ports):
            self.expect_state(port, missing, I)
        await self.send(1 % p.ports, "RS", missing, expect=E)
        self.expect(self.reads_of(missing) == 1, "line fetched for an atomic was not kept")


# =============================================================================
# Atomic on a poisoned word
# =============================================================================
@pyuvm.test()
class AtomicPoison(HashTest):
    """Every word of a line whose fill had a read error is poisoned: atomics
    on it answer POISON with old value zero, write nothing and log
    DATA_UNCORR; the line still reads poisoned afterwards."""

    async def body(self):
        p = self.params
        self.allow_errors()
        line = self.line(bank=0, set_index=4, tag=9)
        self.expect_fill_error(line, (0,))
        for index, (word, op) in enumerate(((2, hx.ADD), (5, hx.SWAP), (2, hx.CAS))):
            request = await self.run_atomic(index % p.ports, (line << 6) + 8 * word, op, 1, 0)
            self.expect(request.result == hx.POISON and request.rsp_data == 0,
                        f"{request} on a poisoned word gave "
                        f"{hx.RESULT_NAMES[request.result]} data {request.rsp_data:#x}")
        await self.check_log("atomics on a poisoned line")
        await self.read_back([line])


# =============================================================================
# DR-2: a parked update and a younger probe from the same port
# =============================================================================
@pyuvm.test()
class HashParkedProbe(HashTest):
    """Every transaction entry of the bank is busy with slow fills when port 0
    sends UpsertAdd K and then Probe K: the probe must see the new payload."""

    max_cycles = 120_000

    def configure(self, bench):
        super().configure(bench)
        bench.configure_memory(read_latency=800)
        bench.stall_limit = 8000

    async def body(self):
        p, bench = self.params, self.bench
        table = 2
        await self.table(table, limit=1, log2=3)
        head = self.head_line(table, 0)
        bank = p.bank_of(head)
        key = self.keys(table, head, 1)[0]
        await self.run(0, hx.INSERT, table, key, 40)
        fills = [await self.send(i % p.ports, "RS", p.line_at(bank, 1 + i % (p.sets - 1),
                                                              100 + i), wait=False)
                 for i in range(p.mshrs)]
        await bench.wait_until(lambda: sum(m.outstanding_reads() for m in bench.masters)
                               >= p.mshrs, 5000, "transaction table full")
        start = bench.cycle + 2
        upsert = self.hash(0, hx.UPSERT_ADD, table, key, 2, at_cycle=start)
        probe = self.hash(0, hx.PROBE, table, key, at_cycle=start + 1)
        await bench.wait_until(lambda: probe.sent_cycle is not None, 100, "probe sent")
        self.expect(not any(f.done.is_set() for f in fills),
                    "a fill completed before the upsert and the probe were accepted")
        await self.done([upsert, probe], 10_000)
        await self.settle()
        self.expect(probe.rsp_data & hx.WORD_MASK == 42,
                    f"probe after a parked upsert answered {probe.rsp_data & hx.WORD_MASK}")
        for item in fills:
            await item.done.wait()


# =============================================================================
# DR-4: two walks into one set with all but two ways locked
# =============================================================================
@pyuvm.test()
class HashWayDeadlock(HashTest):
    """All but two ways of a set are locked by fills whose memory reads are
    held. Two inserts on chains whose heads and second buckets all lie in
    that set must both finish while the fills are still held."""

    max_cycles = 150_000

    async def body(self):
        p, bench = self.params, self.bench
        table, bank, set_index = 3, 0, 5
        span = p.banks * p.sets
        log2 = (2 * span).bit_length() - 1
        desc = await self.table(table, limit=2, log2=log2, base=0x100000,
                                ovf_base=0x200000, ovf_lines=4 * span)
        heads = [self.head_line(table, set_index * p.banks + bank + k * span) for k in range(2)]
        seconds = [desc.ovf_base + (set_index + (k + 1) * p.sets) * p.banks + bank
                   for k in range(2)]
        for line in heads + seconds:
            self.expect(p.bank_of(line) == bank and p.set_of(line) == set_index,
                        f"line {line:#x} is not in bank {bank} set {set_index}")
        new_keys = []
        for head, second in zip(heads, seconds):
            keys = self.keys(table, head, 5)
            self.put(head, hx.make_bucket(False, [(s, keys[s], s + 1) for s in range(3)],
                                          next_addr=second << 6, version=1))
            self.put(second, hx.make_bucket(False, [(0, keys[3], 4)], version=1))
            new_keys.append(keys[4])

        held = set_lines(p, bank, set_index, p.ways - 2, first_tag=40)
        for line in held:
            bench.masters[0].held_reads.add(line)
            bench.masters[1].held_reads.add(line)
        fills = [await self.send(i % p.ports, "RS", line, wait=False)
                 for i, line in enumerate(held)]
        await bench.wait_until(lambda: all(self.reads_of(line) == 1 for line in held),
                               3000, "every held fill sent to memory")
        start = bench.cycle + 2
        inserts = [self.hash(k % p.ports, hx.INSERT, table, key, 0x4D4D + k, at_cycle=start + k)
                   for k, key in enumerate(new_keys)]
        await self.done(inserts, 8000)
        self.expect(not any(f.done.is_set() for f in fills),
                    "a held fill completed before its read data")
        for line in held:
            bench.masters[0].held_reads.discard(line)
            bench.masters[1].held_reads.discard(line)
        for item in fills:
            await item.done.wait()
        await self.settle()
        for key in new_keys:
            await self.run(2 % p.ports, hx.PROBE, table, key)


# =============================================================================
# DR-8: chain limit rewritten between inserts, bump pointers saved and restored
# =============================================================================
@pyuvm.test()
class HashRewriteLimit(HashTest):
    """Raising a table's chain limit by a descriptor write must not reset its
    bump pointers, so the next overflow bucket is a fresh line. The pointers
    are then saved, reset by an overflow-size write and restored over APB."""

    async def body(self):
        p, table = self.params, 5
        await self.table(table, limit=2, log2=3, ovf_lines=8 * p.banks)
        heads = [self.head_line(table, index) for index in (1, 1 + p.banks)]
        bank = p.bank_of(heads[0])
        keys = [self.keys(table, head, 12) for head in heads]
        for index in range(4):
            await self.run(index % p.ports, hx.INSERT, table, keys[0][index], index + 10)
        await self.expect_bump(bank, table, "first chain of two")
        await self.set_limit(table, 4)
        for index in range(4):
            await self.run(index % p.ports, hx.INSERT, table, keys[1][index], index + 20)
        await self.expect_bump(bank, table, "after the limit was raised")
        for index in range(4, 8):
            await self.run(index % p.ports, hx.INSERT, table, keys[0][index], index + 10)

        # save, reset by a size write, restore
        saved = [await self.bump(b, table) for b in range(p.banks)]
        for b in range(p.banks):
            self.expect(saved[b] == self.model.bump_pointer(b, table),
                        f"saved bump pointer of bank {b} {saved[b]:#x}, expected "
                        f"{self.model.bump_pointer(b, table):#x}")
        desc = self.model.descriptors[table]
        await self.apb.write(regs.desc(table, "OVF_LINES_LO"), desc.ovf_lines)
        self.model.set_descriptor(table, desc)
        self.own.reset_bump(table)
        for b in range(p.banks):
            await self.expect_bump(b, table, "after an overflow-size write")
        for b in range(p.banks):
            await self.apb.write(regs.bump_lo(b, table), (saved[b] << 6) & 0xFFFF_FFFF)
            await self.apb.write(regs.bump_hi(b, table), saved[b] >> 26)
            self.model.set_bump_pointer(b, table, saved[b])
            self.own.bump[(b, table)] = saved[b]
        for b in range(p.banks):
            await self.expect_bump(b, table, "restored")
        for index in range(4, 9):
            await self.run(index % p.ports, hx.INSERT, table, keys[1][index], index + 20)
        for key in keys[0][:8] + keys[1][:9]:
            await self.run(0, hx.PROBE, table, key)


# =============================================================================
# DR-9: probes in opposite bank orders beside inserts
# =============================================================================
@pyuvm.test()
class HashCrossBank(HashTest):
    """Port A probes K1 (bank 0) then K2 (bank 1), port D probes K2 then K1,
    and ports B and C insert K1 and K2, at several relative timings. Every
    response must match the serial order of acceptance, and A and D may never
    see the two inserts in opposite orders."""

    async def body(self):
        p, bench = self.params, self.bench
        table = 6
        await self.table(table, limit=2, log2=4)
        port_a, port_b, port_c, port_d = 0, 1, 2, 3
        for round_index in range(12):
            head1 = self.head_line(table, 2 * (round_index % 4))
            head2 = self.head_line(table, 2 * (round_index % 4) + 1)
            k1, k2 = self.keys(table, head1, 1)[0], self.keys(table, head2, 1)[0]
            start = bench.cycle + 3
            shift = round_index % 4
            a1 = self.hash(port_a, hx.PROBE, table, k1, at_cycle=start)
            a2 = self.hash(port_a, hx.PROBE, table, k2, at_cycle=start)
            d1 = self.hash(port_d, hx.PROBE, table, k2, at_cycle=start + shift // 2)
            d2 = self.hash(port_d, hx.PROBE, table, k1, at_cycle=start + shift // 2)
            self.hash(port_b, hx.INSERT, table, k1, 1, at_cycle=start + shift % 2)
            self.hash(port_c, hx.INSERT, table, k2, 2, at_cycle=start + shift)
            await self.done([a1, a2, d1, d2])
            await self.settle()
            a_order = (a1.result == hx.HIT, a2.result == hx.HIT)
            d_order = (d2.result == hx.HIT, d1.result == hx.HIT)
            self.expect(not (a_order == (True, False) and d_order == (False, True)),
                        f"round {round_index}: port A saw K1 before K2 and port D saw K2 "
                        f"before K1")


# =============================================================================
# Section 8.7: hash walks meet misses parked for lack of an entry
# =============================================================================
@pyuvm.test()
class HashParkedDeadlock(HashTest):
    """Every transaction entry of a bank holds a fill whose memory read is
    held. ReadShared misses to the second bucket of several chains then park
    for lack of an entry, and inserts on those chains follow. When the fills
    are let go, the walks reach lines with older parked misses; everything
    must finish, and each miss sees its bucket as it was before the insert."""

    max_cycles = 120_000

    async def body(self):
        p, bench = self.params, self.bench
        table, bank = 7, 1 % p.banks
        desc = await self.table(table, limit=2, log2=6, base=0x180000, ovf_base=0x1C0000,
                                ovf_lines=16 * p.banks)
        heads = [self.head_line(table, bank + p.banks * (2 + k)) for k in range(p.mshrs)]
        seconds = [desc.ovf_base + bank + p.banks * (3 + k) for k in range(p.mshrs)]
        new_keys = []
        for head, second in zip(heads, seconds):
            keys = self.keys(table, head, 5)
            self.put(head, hx.make_bucket(False, [(s, keys[s], s) for s in range(3)],
                                          next_addr=second << 6, version=4))
            self.put(second, hx.make_bucket(False, [(0, keys[3], 9)], version=2))
            new_keys.append(keys[4])

        held = [p.line_at(bank, 1 + k % (p.sets - 1), 200 + k) for k in range(p.mshrs)]
        for master in bench.masters:
            master.held_reads.update(held)
        fills = [await self.send(k % p.ports, "RS", line, wait=False)
                 for k, line in enumerate(held)]
        await bench.wait_until(lambda: all(self.reads_of(line) == 1 for line in held), 3000,
                               "every held fill sent to memory")
        misses = [await self.send((k + 1) % p.ports, "RS", line, wait=False)
                  for k, line in enumerate(seconds)]
        await bench.cycles(20)
        inserts = [self.hash(k % p.ports, hx.INSERT, table, key, 0x8700 + k)
                   for k, key in enumerate(new_keys)]
        await bench.cycles(200)
        self.expect(not any(self.reads_of(line) for line in seconds + heads),
                    "a read was sent while every transaction entry was held")
        for master in bench.masters:
            master.held_reads.difference_update(held)
        await self.done(inserts, 10_000)
        for item in misses + fills:
            await item.done.wait()
        for item, insert in zip(misses, inserts):
            self.expect(item.op.request.accept_cycle < insert.sent_cycle,
                        "a parked miss was not accepted before its insert")
        await self.settle()


# =============================================================================
# TABLE_FULL in acceptance order
# =============================================================================
@pyuvm.test()
class HashTableFullOrder(HashTest):
    """One overflow line left in the bank. Port 0 inserts into chain A, whose
    tail must be fetched, then into the resident full chain B. The first
    insert in acceptance order gets the line, the second TABLE_FULL."""

    max_cycles = 150_000

    async def body(self):
        p, bench = self.params, self.bench
        table = 8
        await self.table(table, limit=3, log2=5, ovf_lines=3 * p.banks)
        bank = 0
        head_a = self.head_line(table, bank + p.banks)
        head_b = self.head_line(table, bank + 2 * p.banks)
        keys_a, keys_b = self.keys(table, head_a, 7), self.keys(table, head_b, 7)
        for keys in (keys_a, keys_b):
            for index, key in enumerate(keys[:6]):
                await self.run(index % p.ports, hx.INSERT, table, key, index)
        tail_a = self.model.descriptors[table].ovf_base + bank
        for index, line in enumerate(set_lines(p, bank, p.set_of(tail_a), 2 * p.ways, 60)):
            await self.send(index % p.ports, "RS", line)
            await self.send(index % p.ports, "EV", line)
        reads = self.reads_of(tail_a)
        start = bench.cycle + 2
        first = self.hash(0, hx.INSERT, table, keys_a[6], 0xAA, at_cycle=start)
        second = self.hash(0, hx.INSERT, table, keys_b[6], 0xBB, at_cycle=start + 1)
        await self.done([first, second])
        self.expect(self.reads_of(tail_a) == reads + 1, "chain A's tail was not fetched")
        await self.settle()
        self.expect(first.result == hx.INSERTED and second.result == hx.TABLE_FULL,
                    f"first insert {hx.RESULT_NAMES[first.result]}, second "
                    f"{hx.RESULT_NAMES[second.result]}")


@pyuvm.test()
class HashTableFullRace(HashTest):
    """Three overflow lines left in a bank and two new keys per port for full
    chains of that bank, sent by every port in the same cycles. Half of the
    heads are resident and half must be fetched. Exactly the first three in
    acceptance order get a line, and every later one gets TABLE_FULL."""

    max_cycles = 150_000

    async def body(self):
        p, bench = self.params, self.bench
        table, bank, left = 10, 0, 3
        chains = 2 * p.ports
        log2 = (chains * p.banks).bit_length()
        await self.table(table, limit=2, log2=log2, ovf_lines=left * p.banks)
        heads = [self.head_line(table, bank + p.banks * (1 + k)) for k in range(chains)]
        new_keys = []
        for head in heads:
            keys = self.keys(table, head, 4)
            self.put(head, hx.make_bucket(False, [(s, keys[s], 0x30 + s) for s in range(3)],
                                          version=6))
            new_keys.append(keys[3])
        for index, head in enumerate(heads[::2]):
            await self.run(index % p.ports, hx.PROBE, table, self.keys(table, head, 1)[0])
        start = bench.cycle + 3
        races = []
        for k, key in enumerate(new_keys):
            opcode = hx.UPSERT_ADD if k % 3 == 2 else hx.INSERT
            races.append(self.hash(k % p.ports, opcode, table, key, 0x5100 + k,
                                   at_cycle=start + k // p.ports))
        await self.done(races)
        await self.settle()
        order = sorted(races, key=lambda r: (r.sent_cycle, r.port))
        results = [hx.RESULT_NAMES[r.result] for r in order]
        expected = ["INSERTED"] * left + ["TABLE_FULL"] * (len(order) - left)
        self.expect(results == expected, f"results in acceptance order {results}")
        await self.expect_bump(bank, table, "after the race")


@pyuvm.test()
class HashChainRace(HashTest):
    """Every port sends three operations on one chain in the same cycles: new
    keys that grow the chain up to its limit, upserts and deletes of present
    keys, and probes. The chain's second bucket is held Modified by an engine
    with a payload changed in its copy, so the first walk to it recalls it.
    Every response must match the serial order of acceptance."""

    async def body(self):
        p, bench = self.params, self.bench
        table = 11
        await self.table(table, limit=4, log2=3)
        head = self.head_line(table, 3)
        keys = self.keys(table, head, 4 + 2 * p.ports)
        present, fresh = keys[:4], keys[4:]
        for index, key in enumerate(present):
            await self.run(index % p.ports, hx.INSERT, table, key, 0x600 + index)
        second = hx.Bucket(bench.model.value(head), hx.Layout(False)).next >> 6
        self.expect(second != 0, "the fourth insert did not link a second bucket")
        owner = p.ports - 1
        await self.send(owner, "RU", second, expect=E)
        await self.store(owner, second, self.bucket_words(table, False, 0), 0x7777)

        start = bench.cycle + 3
        races = []
        for port in range(p.ports):
            races.append(self.hash(port, hx.INSERT, table, fresh[2 * port], port,
                                   at_cycle=start))
            middle = [(hx.UPSERT_ADD, present[3], 0x10 * (port + 1)),
                      (hx.DELETE, present[port % 3], 0),
                      (hx.PROBE, present[3], 0)][port % 3]
            races.append(self.hash(port, middle[0], table, middle[1], middle[2],
                                   at_cycle=start))
            races.append(self.hash(port, hx.UPSERT_ADD, table, fresh[2 * port + 1], 1,
                                   at_cycle=start))
        await self.done(races)
        await self.settle()
        self.expect_state(owner, second, I)
        for key in keys:
            await self.run(0, hx.PROBE, table, key)


# =============================================================================
# Disabled table
# =============================================================================
@pyuvm.test()
class HashTableDisabled(HashTest):
    """A hash operation naming a disabled table is answered ERROR by the port
    and logged as TABLE_DISABLED, also while other tables are enabled."""

    async def body(self):
        p = self.params
        self.allow_errors()
        await self.table(9, limit=1, log2=2)
        writes = sum(m.writes_accepted for m in self.bench.masters)
        for index, opcode in enumerate((hx.PROBE, hx.INSERT, hx.UPSERT_ADD, hx.DELETE)):
            port = index % p.ports
            beat = RawBeat(opcode, self.fresh_id(port), table=10 + index,
                           data=0x1234 + index | 5 << 128)
            self.bench.bfms[port].send_raw(beat)
            await self.bench.wait_until(lambda: beat.done, 2000, "ERROR response")
            self.events.append(("port", port, opcode, beat.id))
        await self.bench.cycles(40)
        count = await self.apb.read(regs.ERR_LOG_STATUS)
        self.expect(count == 4, f"{count} log entries for four refused operations")
        for _, port, opcode, req_id in list(self.events):
            code = await self.apb.read(regs.ERR_LOG_CODE)
            info = await self.apb.read(regs.ERR_LOG_INFO)
            self.expect(code == regs.err_log_code(regs.TABLE_DISABLED, port),
                        f"log code {code:#x}, expected TABLE_DISABLED from port {port}")
            self.expect(info & 0xFFFF == regs.engine_info(req_id, opcode),
                        f"log info {info:#x} for port {port} opcode {opcode}")
            await self.apb.write(regs.ERR_LOG_POP, 0)
        self.events = []
        await self.apb.write(regs.IRQ_STATUS, 0xFF)
        self.bench.irq_allowed = False
        self.expect(sum(m.writes_accepted for m in self.bench.masters) == writes,
                    "memory written by refused operations")
        head = self.head_line(9, 1)
        await self.run(0, hx.INSERT, 9, self.keys(9, head, 1)[0], 3)


@pyuvm.test()
class HashWalkParkedMiss(HashTest):
    """An engine holds the heads of resident chains of one bank shared and
    answers snoops 60 cycles late. Inserts on those chains take every
    transaction entry of the bank to recall the heads, and ReadShared misses
    to the chains' second buckets then park for lack of an entry. Each walk
    meets a parked miss on its second bucket, which it must fill with its own
    entry, then goes back to write the free slot of its head. The second
    buckets are never written, so every miss sees its bucket as memory holds
    it, and every request must finish."""

    async def body(self):
        p, bench = self.params, self.bench
        table, bank = 12, 1 % p.banks
        holder = p.ports - 1
        desc = await self.table(table, limit=2, log2=6, base=0x190000, ovf_base=0x1D0000,
                                ovf_lines=16 * p.banks)
        heads = [self.head_line(table, bank + p.banks * (2 + k)) for k in range(p.mshrs)]
        seconds = [desc.ovf_base + bank + p.banks * (3 + k) for k in range(p.mshrs)]
        new_keys, stored = [], []
        for head, second in zip(heads, seconds):
            keys = self.keys(table, head, 6)
            self.put(head, hx.make_bucket(False, [(s, keys[s], s) for s in range(2)],
                                          next_addr=second << 6, version=4))
            self.put(second, hx.make_bucket(False, [(s, keys[2 + s], 9 + s) for s in range(3)],
                                            version=2))
            new_keys.append(keys[5])
            stored.append(keys[0])
        # a Probe of a key in the head fetches the head and not the second bucket
        for index, key in enumerate(stored):
            await self.run(index % p.ports, hx.PROBE, table, key)
        bench.configure_bfms(snoop_delay=(60, 60))
        for head in heads:
            await self.send(holder, "RS", head)

        inserts = [self.hash(k % p.ports, hx.INSERT, table, key, 0x8800 + k)
                   for k, key in enumerate(new_keys)]
        await bench.cycles(20)
        misses = [await self.send(k % p.ports, "RS", line, wait=False)
                  for k, line in enumerate(seconds)]
        await self.done(inserts, 10_000)
        for item in misses:
            await item.done.wait()
        bench.configure_bfms(snoop_delay=(0, 0))
        self.expect(all(self.reads_of(line) == 1 for line in seconds),
                    "a second bucket was not fetched exactly once")
