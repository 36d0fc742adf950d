# -----------------------------------------------------------------------------
# test_hash_outcomes.py : every hash and atomic answer, port request checks
# -----------------------------------------------------------------------------

import pyuvm

from env.raw_port import OP_ATOMIC, RawBeat
from model import registers as regs
from model.hash_table import Descriptor
from tests import hash_expect as hx
from tests.test_hash_directed import HashTest
from tests.test_regs import RegisterTest

RESERVED = 0xA5C3E1
HIGH_OCCUPANCY = 0xF0F0_0000
JUNK_HIGH = 0xBAD0_0000_0000_0000 << 64


# =============================================================================
# Slot, bucket and chain outcomes
# =============================================================================
class SlotMatrixBase(HashTest):
    """A chain of four buckets at the table's limit is built in memory: a
    full head, a second bucket with a free slot that still holds a stale copy
    of a key, a full third bucket and a tail with one key. Reserved header
    bytes and high occupancy bits are set in every bucket. Every key is
    probed, inserted again, upserted (once with a wrapping delta) and some
    deleted, keys are inserted into the free slots in walk order until the
    chain is full, and then Insert and UpsertAdd of a new key answer
    CHAIN_LIMIT. Every answer and every bucket written are judged against
    the reference model and the specification reading."""

    key16 = False
    table_number = 5

    async def body(self):
        p, key16, table = self.params, self.key16, self.table_number
        desc = await self.table(table, key16=key16, limit=4, log2=4, ovf_lines=8 * p.banks)
        layout = hx.Layout(key16)
        slots = layout.slots
        head = self.head_line(table, 7)
        bank = p.bank_of(head)
        chain = [head] + [desc.ovf_base + k * p.banks + bank for k in (5, 6, 7)]
        keys = self.keys(table, head, 5 * slots + 8, key16)
        stored, spare = keys[:4 * slots], keys[4 * slots:]

        # occupancy per bucket: full, one free slot, full, one slot used
        occupied = [list(range(slots)), [s for s in range(slots) if s != 1],
                    list(range(slots)), [0]]
        stale = stored[slots + 1]
        present = []
        for depth, line in enumerate(chain):
            entries = [(s, stored[depth * slots + s], 0x1000 * (depth + 1) + s)
                       for s in range(slots)]
            bits = sum(1 << s for s in occupied[depth]) | HIGH_OCCUPANCY
            next_addr = chain[depth + 1] << 6 if depth + 1 < len(chain) else 0
            self.put(line, hx.make_bucket(key16, entries, next_addr=next_addr,
                                          version=0x100 * depth + 3, occupancy=bits,
                                          reserved=RESERVED))
            present += [key for s, key, _ in entries if s in occupied[depth]]

        port = 0

        def next_port():
            nonlocal port
            port = (port + 1) % p.ports
            return port

        # every stored key, found in its bucket
        for key in present:
            await self.run(next_port(), hx.PROBE, table, key)
            await self.run(next_port(), hx.INSERT, table, key, 0x77)
        await self.run(next_port(), hx.PROBE, table, stale)
        await self.run(next_port(), hx.DELETE, table, stale)
        for index, key in enumerate(present):
            await self.run(next_port(), hx.UPSERT_ADD, table, key, index + 1)
        await self.run(next_port(), hx.UPSERT_ADD, table, present[-1], hx.WORD_MASK - 2)

        # key bytes beyond the key width are ignored, a partial key match is a miss
        if key16:
            await self.run(next_port(), hx.PROBE, table, present[0] ^ (1 << 120))
            await self.run(next_port(), hx.PROBE, table, present[0] ^ 1)
        else:
            await self.run(next_port(), hx.PROBE, table, present[0] | JUNK_HIGH)
            await self.run(next_port(), hx.UPSERT_ADD, table, present[1] | JUNK_HIGH, 9)

        # deletes in the head and in a chained bucket, then slot reuse in walk order
        for key in (present[1], present[slots + 1], present[-1]):
            await self.run(next_port(), hx.DELETE, table, key)
            await self.run(next_port(), hx.PROBE, table, key)
            await self.run(next_port(), hx.DELETE, table, key)
        free = 1 + 2 + slots
        for key in spare[:free]:
            await self.run(next_port(), hx.INSERT, table, key, key & 0xFFFF)
        await self.run(next_port(), hx.INSERT, table, stale, 0x55)
        await self.run(next_port(), hx.UPSERT_ADD, table, spare[free], 4)
        await self.run(next_port(), hx.INSERT, table, spare[free + 1], 4)
        await self.run(next_port(), hx.PROBE, table, spare[free + 1])
        await self.run(next_port(), hx.PROBE, table, present[1])

        # a shorter limit stops the walk before the tail
        await self.set_limit(table, 2)
        for key in (present[-2], present[slots], spare[0]):
            await self.run(next_port(), hx.PROBE, table, key)
        await self.run(next_port(), hx.INSERT, table, spare[free + 2], 6)
        await self.set_limit(table, 4)
        await self.check_log("slot matrix logs nothing")


@pyuvm.test()
class HashSlotMatrix(SlotMatrixBase):
    pass


@pyuvm.test()
class HashSlotMatrixWide(SlotMatrixBase):
    key16 = True
    table_number = 6


# =============================================================================
# Head buckets past the top of the line address space
# =============================================================================
@pyuvm.test()
class HashHeadWrap(HashTest):
    """A table whose head buckets start four lines below the top of the line
    address space: head index 4 and above wrap to lines 0 to 3. Keys on
    heads either side of the top are inserted, grown into an overflow
    bucket, found, upserted and deleted, and the lines read back."""

    async def body(self):
        p, table = self.params, 2
        base = hx.LINE_SPACE - 4
        await self.table(table, limit=2, log2=3, base=base, zero=False)
        for index in range(8):
            self.put((base + index) % hx.LINE_SPACE, 0)
        below, above = self.head_line(table, 1), self.head_line(table, 5)
        self.expect(below == hx.LINE_SPACE - 3 and above == 1,
                    f"heads {below:#x} and {above:#x} not either side of the top")
        for head in (below, above):
            keys = self.keys(table, head, 5)
            for index, key in enumerate(keys[:4]):
                await self.run(index % self.params.ports, hx.INSERT, table, key, 0x900 + index)
            for key in keys:
                await self.run(1 % p.ports, hx.PROBE, table, key)
            await self.run(2 % p.ports, hx.UPSERT_ADD, table, keys[3], 10)
            await self.run(3 % p.ports, hx.DELETE, table, keys[0])
            await self.run(0, hx.UPSERT_ADD, table, keys[4], 11)
            await self.expect_bump(p.bank_of(head), table, f"chain on head {head:#x}")
        await self.check_log("heads either side of the top")


# =============================================================================
# Atomics on a line with one poisoned word
# =============================================================================
class WordPoisonExpect(hx.HashExpect):
    """Section 9 read word by word: only the addressed word's poison counts."""

    def __init__(self, *args):
        super().__init__(*args)
        self.word_poison = {}

    def atomic(self, addr, op, operand, compare=0):
        line, word = addr >> 6, (addr >> 3) & 7
        if self.word_poison.get(line, 0) >> word & 1:
            outcome = hx.Outcome(hx.POISON, data=0)
            outcome.events.append((hx.DATA_UNCORR, line))
            return outcome
        return super().atomic(addr, op, operand, compare)


OPERANDS = [(hx.ADD, 5, 0), (hx.AND, 0xFF, 0), (hx.OR, 0x100, 0), (hx.XOR, 0x3, 0),
            (hx.SWAP, 0x8000_0000_0000_0001, 0), (hx.CAS, 7, 0x8000_0000_0000_0001),
            (hx.SMIN, 0x10, 0), (hx.SMAX, hx.WORD_MASK, 0), (hx.UMIN, hx.WORD_MASK, 0),
            (hx.UMAX, 0x20, 0)]


@pyuvm.test()
class AtomicWordPoison(HashTest):
    """A double-bit flip is injected into the write-back of a line, which
    poisons the lowest word of its first half. Every atomic operation on
    that word answers POISON with old value zero and writes nothing, and
    logs DATA_UNCORR. Every operation on the other seven words answers OK
    from the line's data. A second flip is injected into an atomic's write
    of a word in the second half, which poisons that half's lowest word
    (word 4). The words after it stay usable."""

    def configure(self, bench):
        super().configure(bench)
        self.own = WordPoisonExpect(self.params.banks, bench.model.value,
                                    lambda line, value: None, bench.model.poisoned)

    async def inject(self, line, write, what):
        await self.apb.write(regs.RAS_INJECT,
                             regs.ras_inject(regs.TARGET_DATA, self.params.bank_of(line),
                                             double=True))
        await write()
        for _ in range(50):
            if not await self.apb.read(regs.RAS_INJECT) & regs.INJECT_ARM:
                return
        self.bench.fail(f"RAS_INJECT still armed 50 reads after {what}")

    def poison_word(self, line, word):
        mask = self.own.word_poison.get(line, 0) | 1 << word
        self.own.word_poison[line] = mask
        self.model.lines.word_poison[line] = mask

    async def every_operation(self, base, words):
        port = 0
        for word in words:
            for op, operand, compare in OPERANDS:
                port = (port + 1) % self.params.ports
                await self.run_atomic(port, base + 8 * word, op, operand + word, compare)

    async def body(self):
        p = self.params
        self.allow_errors()
        line = self.line(bank=1 % p.banks, set_index=5, tag=4)
        base = line << 6
        await self.send(0, "RU", line)
        for word in range(8):
            await self.store(0, line, word, 0x0101_0000_0000 * (word + 1) + word)
        await self.inject(line, lambda: self.send(0, "WB", line), "the write-back")
        self.poison_word(line, 0)

        await self.every_operation(base, range(8))
        await self.run_atomic(1 % p.ports, base, hx.ADD, 0)
        await self.check_log("atomics on a line with word 0 poisoned")

        await self.inject(line, lambda: self.run_atomic(2 % p.ports, base + 48, hx.SWAP, 0x66),
                          "an atomic on word 6")
        self.poison_word(line, 4)
        await self.every_operation(base, range(4, 8))
        await self.check_log("atomics on a line with words 0 and 4 poisoned")

        # a line with poisoned words is not read back coherently
        self.written.discard(line)


# =============================================================================
# Requests the port refuses
# =============================================================================
@pyuvm.test()
class PortRequestChecks(RegisterTest):
    """Every unknown opcode, every unknown atomic operation, an atomic at
    every misaligned offset, and every hash operation on disabled tables
    (a table never enabled and one disabled after use, while another is
    enabled) are answered ERROR by the port with zero data and state I.
    Each is logged with its code, the port as unit, the request address,
    and its ID, opcode and atomic operation as info. No memory access is
    made for any of them."""

    async def body(self):
        p, bench = self.params, self.bench
        await bench.wait_credits_home()
        enabled = Descriptor(True, False, 1, 2, 0x20000, 0x30000, 4 * p.banks)
        for name, value in enabled.register_writes():
            await self.write(regs.desc(3, name), value)
        for name, value in Descriptor(True, True, 2, 3, 0x21000, 0x31000, 0).register_writes():
            await self.write(regs.desc(12, name), value)
        await self.write(regs.desc(12, "DESC_CTRL"), 0)
        traffic = self.memory_traffic()

        cases = []
        for opcode in range(12, 16):
            cases.append((RawBeat(opcode, 0, addr=0x12_3456_7800 + opcode, table=3,
                                  data=0xFFFF), regs.BAD_OPCODE, f"opcode {opcode}"))
        for op in range(10, 16):
            cases.append((RawBeat(OP_ATOMIC, 0, addr=0x01_0000_0100 + 8 * op, atomic_op=op,
                                  data=1), regs.BAD_OPCODE, f"atomic operation {op}"))
        for offset in range(1, 8):
            cases.append((RawBeat(OP_ATOMIC, 0, addr=0x02_0000_0200 + offset, atomic_op=offset,
                                  data=2), regs.MISALIGNED, f"atomic at offset {offset}"))
        for table in (0, 12, 15):
            for opcode in (hx.PROBE, hx.INSERT, hx.UPSERT_ADD, hx.DELETE):
                cases.append((RawBeat(opcode, 0, addr=0x03_0000_0000 + (table << 8) + opcode,
                                      table=table, data=0x0123_4567 | 9 << 128),
                               regs.TABLE_DISABLED, f"opcode {opcode} on table {table}"))

        for index, (beat, code, what) in enumerate(cases):
            port = index % p.ports
            beat.id = self.fresh_id(port)
            self.raw(port).send_raw(beat)
            await self.wait_raw([beat])
            self.raise_events([(port, code, beat.addr,
                                regs.engine_info(beat.id, beat.opcode, beat.atomic_op))])
            await self.settle()
            await self.check_counters(what)
            await self.check_log_status(what)
            await self.check_log_head(what)
            await self.pop()
        await self.check_log_status("every refused request")
        self.expect(self.memory_traffic() == traffic,
                    f"memory accessed by refused requests: {traffic} before, "
                    f"{self.memory_traffic()} after")
        await self.write(regs.IRQ_STATUS, 0xFF)
        self.irq_status = 0

    def memory_traffic(self):
        return tuple((m.reads_accepted, m.writes_accepted) for m in self.bench.masters)
