# -----------------------------------------------------------------------------
# test_hash_order.py : overflow lines taken in acceptance order
# -----------------------------------------------------------------------------

import pyuvm

from env.l1_bfm import HashOp
from model import registers as regs
from model.coherent import E, I
from model.hash_table import (OP_INSERT, OP_PROBE, OP_UPSERT_ADD, CardLines, DictLines,
                              HashTableModel)
from model.linearize import Linearizer
from tests import hash_expect as hx
from tests import test_hash
from tests.test_hash import RandomHash
from tests.test_hash_directed import HashTest

CHAIN_VERSION = 5
SPARE_LINES = 12


class ReadBack:
    """Coherent reads of chosen lines, kept for the test to judge instead of
    the L1 model's own check, so a wrong link is reported as such."""

    def __init__(self, fail):
        self.lines = set()
        self.values = {}
        self.fail = fail

    def read(self, bfm, request, value, poison):
        self.values[request.line] = (value, poison)

    def store(self, bfm, line, word, value, cycle, grant_accept):
        self.fail(f"port {bfm.port} stored into line {line:#x} while it was read back")

    async def fetch(self, test, line):
        """Value and poison of a line as a port that holds no copy reads it,
        with the line evicted again afterwards."""
        bfms = test.bench.bfms
        port = next((b.port for b in bfms if b.state(line) == I and line not in b.line_busy),
                    None)
        test.expect(port is not None, f"no port free to read line {line:#x} back")
        self.lines = {line}
        for bfm in bfms:
            bfm.tracked = self
        try:
            await test.send(port, "RS", line)
        finally:
            for bfm in bfms:
                bfm.tracked = None
        test.expect(line in self.values, f"read of line {line:#x} gave no data")
        await test.send(port, "EV", line)
        return self.values.pop(line)


class OrderTest(HashTest):
    """Full chains built in card memory, with the bank's bump pointer set
    past them over APB. The bank's next overflow lines must go to the
    operations that need one in acceptance order."""

    def configure(self, bench):
        super().configure(bench)
        self.reader = ReadBack(bench.fail)
        self.growing = []

    # -------------------------------------------------------------------------
    # Chains
    # -------------------------------------------------------------------------
    async def order_table(self, table, lines_per_bank, limit=3, log2=5, base=0x10000,
                          ovf_base=0x40000, key16=False):
        """lines_per_bank: overflow lines the test takes in one bank, built
        chains and new buckets together."""
        lines = (lines_per_bank + SPARE_LINES) * self.params.banks
        return await self.table(table, key16=key16, limit=limit, log2=log2, base=base,
                                ovf_base=ovf_base, ovf_lines=lines)

    def heads_in(self, table, bank, count):
        desc = self.model.descriptors[table]
        heads = [desc.head_of_index(index) for index in range(desc.buckets)
                 if self.params.bank_of(desc.head_of_index(index)) == bank]
        if len(heads) < count:
            raise ValueError(f"table {table} has {len(heads)} heads in bank {bank}, "
                             f"{count} needed")
        return heads[:count]

    def full_chain(self, table, head, buckets, tail_free=0):
        """Writes a chain of full buckets into card memory, with tail_free
        slots left in its tail, and returns its lines, the keys stored bucket
        by bucket and one new key."""
        desc = self.model.descriptors[table]
        keys = self.keys(table, head, desc.slots * buckets + 1, desc.key16)
        entries = [[(key, 0x4000 + (key & 0xFFF)) for key in keys[b * desc.slots:
                                                                  (b + 1) * desc.slots]]
                   for b in range(buckets)]
        if tail_free:
            entries[-1] = entries[-1][:desc.slots - tail_free]
        bank = self.params.bank_of(head)
        lines = [head] + [self.model.allocate(table, bank) for _ in range(buckets - 1)]
        if None in lines:
            raise ValueError(f"table {table} bank {bank} has no overflow line left")
        for depth, line in enumerate(lines):
            next_addr = lines[depth + 1] << 6 if depth + 1 < len(lines) else 0
            self.put(line, hx.make_bucket(desc.key16,
                                          [(s, k, v) for s, (k, v) in enumerate(entries[depth])],
                                          next_addr=next_addr, version=CHAIN_VERSION + depth))
        self.own.bump[(bank, table)] = self.model.bump_pointer(bank, table)
        return lines, [[k for k, _ in bucket] for bucket in entries], keys[-1]

    async def set_bumps(self, table):
        """Writes every bank's pointer of the table as the model holds it."""
        for bank in range(self.params.banks):
            addr = self.model.bump_pointer(bank, table) << 6
            await self.apb.write(regs.bump_lo(bank, table), addr & 0xFFFF_FFFF)
            await self.apb.write(regs.bump_hi(bank, table), addr >> 32)
        await self.bench.cycles(20)
        for bank in range(self.params.banks):
            await self.expect_bump(bank, table, "pointer written past the built chains")

    async def make_resident(self, table, stored, depth):
        """Probes a key of bucket depth, so the buckets up to it are cached
        with no L1 copy."""
        await self.run(0, hx.PROBE, table, stored[depth][0])

    # -------------------------------------------------------------------------
    # Judging
    # -------------------------------------------------------------------------
    def judge(self, request):
        if request.opcode in (hx.INSERT, hx.UPSERT_ADD):
            table, key = request.table, request.key
            desc = self.model.descriptors[table]
            bank = self.params.bank_of(desc.head(key & desc.key_mask()))
            pointer = self.model.bump_pointer(bank, table)
            effect = self.model.hash_effect(request.opcode, table, key, request.value)
            if effect.bump is not None:
                request.allocated = pointer
                request.tail = next(line for line in effect.writes if line != pointer)
                self.growing.append(request)
        super().judge(request)

    async def peek(self, line):
        """Value and poison of a line as a port that holds no copy reads it."""
        return await self.reader.fetch(self, line)

    async def expect_links(self, what):
        """Every operation that took a line in the model must have linked
        exactly that line from its tail and written its key there."""
        await self.settle()
        wrong = []
        for request in self.growing:
            desc = self.model.descriptors[request.table]
            layout = hx.Layout(desc.key16)
            tail, _ = await self.peek(request.tail)
            linked = hx.Bucket(tail, layout).next >> 6
            fresh, poison = await self.peek(request.allocated)
            slot = hx.Bucket(fresh, layout).find(request.key & desc.key_mask())
            if linked != request.allocated or slot != 0 or poison:
                wrong.append(f"port {request.port} {hx.OP_NAMES[request.opcode]} key "
                             f"{request.key:#x} accepted {request.sent_cycle}: tail "
                             f"{request.tail:#x} links {linked:#x} and line "
                             f"{request.allocated:#x} holds the key in slot {slot}, expected "
                             f"link {request.allocated:#x} and slot 0")
        self.growing = []
        self.expect(not wrong, f"{what}: overflow lines not in acceptance order: "
                               + "; ".join(wrong))
        for table in sorted({r.table for r in self.settled}):
            for bank in range(self.params.banks):
                await self.expect_bump(bank, table, what)

    async def read_back(self, lines):
        """First the two free lines after each pointer the test moved: no
        operation may have written them."""
        touched = set()
        for request in self.settled:
            if request.opcode in (hx.INSERT, hx.UPSERT_ADD):
                desc = self.model.descriptors[request.table]
                head = desc.head(request.key & desc.key_mask())
                touched.add((request.table, self.params.bank_of(head)))
        stray = []
        for table, bank in sorted(touched):
            desc = self.model.descriptors[table]
            pointer = self.model.bump_pointer(bank, table)
            for line in range(pointer, pointer + 2 * self.params.banks, self.params.banks):
                if not desc.in_overflow(line):
                    break
                value, poison = await self.peek(line)
                if (value, poison) != (self.bench.model.value(line), 0):
                    stray.append(f"table {table} line {line:#x}")
        self.expect(not stray, f"free overflow lines written: {stray}")
        await super().read_back(lines)

    async def expect_results(self, requests, results, what):
        """Judges against the model first, then checks that the scenario
        came about as built."""
        await self.settle()
        seen = [hx.RESULT_NAMES[r.result] for r in requests]
        wanted = [hx.RESULT_NAMES[r] for r in results]
        self.expect(seen == wanted, f"{what}: results {seen}, expected {wanted}")


# =============================================================================
# Older insert fetches its tail, younger one finds its chain resident
# =============================================================================
@pyuvm.test()
class HashOrderFetchedTail(OrderTest):
    """Port 0 sends an insert into a full chain whose head is cached but
    whose tail must be fetched, then an insert into a resident full chain of
    the same table and bank, one, two and four cycles later, and once with
    the fetched head as well. The first must take the bank's next line, the
    second the line after."""

    async def body(self):
        p, bench = self.params, self.bench
        table, bank = 1, 1 % p.banks
        rounds = [(1, True), (2, True), (4, True), (1, False)]
        await self.order_table(table, 4 * len(rounds))
        heads = self.heads_in(table, bank, 2 * len(rounds))
        chains = [self.full_chain(table, head, 2) for head in heads]
        await self.set_bumps(table)

        for index, (gap, head_cached) in enumerate(rounds):
            (lines_a, stored_a, new_a), (_, stored_b, new_b) = chains[2 * index:2 * index + 2]
            if head_cached:
                await self.make_resident(table, stored_a, 0)
            await self.make_resident(table, stored_b, 1)
            reads = self.reads_of(lines_a[-1])
            start = bench.cycle + 3
            first = self.hash(0, hx.INSERT, table, new_a, 0xA0 + index, at_cycle=start)
            second = self.hash(0, hx.INSERT, table, new_b, 0xB0 + index, at_cycle=start + gap)
            await self.done([first, second])
            self.expect(self.reads_of(lines_a[-1]) == reads + 1,
                        f"round {index}: chain A's tail was not fetched once")
            await self.expect_results([first, second], [hx.INSERTED, hx.INSERTED], f"round {index}")
            await self.expect_links(f"round {index}, gap {gap}")


# =============================================================================
# Upserts, and an operation between that needs no line
# =============================================================================
@pyuvm.test()
class HashOrderUpsert(OrderTest):
    """As the fetched-tail case with UpsertAdd of new keys, then with three
    operations from one port: the older one needs a fetched tail, the middle
    one needs no line (an upsert of a present key, an insert into a free
    slot, or an upsert on the younger one's own chain), and the younger one
    grows a resident chain."""

    async def body(self):
        p, bench = self.params, self.bench
        table, bank = 2, 0
        await self.order_table(table, 16, limit=4, log2=6)
        heads = self.heads_in(table, bank, 9)
        chains = [self.full_chain(table, head, 2) for head in heads[:8]]
        free_head = heads[8]
        free_keys = self.keys(table, free_head, 2)
        self.put(free_head, hx.make_bucket(False, [(0, free_keys[0], 0x77)], version=9))
        await self.set_bumps(table)

        # upserts only
        (_, stored_a, new_a), (_, stored_b, new_b) = chains[0:2]
        await self.make_resident(table, stored_a, 0)
        await self.make_resident(table, stored_b, 1)
        start = bench.cycle + 3
        pair = [self.hash(0, hx.UPSERT_ADD, table, new_a, 0x11, at_cycle=start),
                self.hash(0, hx.UPSERT_ADD, table, new_b, 0x22, at_cycle=start + 1)]
        await self.done(pair)
        await self.expect_results(pair, [hx.INSERTED, hx.INSERTED], "two upserts")
        await self.expect_links("two upserts")

        # three operations, the middle one takes no line
        middles = [
            ("upsert of a present key on another chain", 2, hx.UPSERT_ADD,
             chains[0][1][0][1], hx.HIT),
            ("insert into a free slot", 4, hx.INSERT, free_keys[1], hx.INSERTED),
            ("upsert of a present key on the younger one's chain", 6, hx.UPSERT_ADD,
             chains[7][1][1][0], hx.HIT),
        ]
        for what, first, opcode, middle_key, middle_result in middles:
            chain_a, chain_b = chains[first], chains[first + 1]
            await self.make_resident(table, chain_a[1], 0)
            await self.make_resident(table, chain_b[1], 1)
            start = bench.cycle + 3
            ops = [self.hash(0, hx.INSERT, table, chain_a[2], 0x31, at_cycle=start),
                   self.hash(0, opcode, table, middle_key, 0x5, at_cycle=start + 1),
                   self.hash(0, hx.UPSERT_ADD, table, chain_b[2], 0x33, at_cycle=start + 2)]
            await self.done(ops)
            await self.expect_results(ops, [hx.INSERTED, middle_result, hx.INSERTED], what)
            await self.expect_links(what)


# =============================================================================
# Several ports in one cycle
# =============================================================================
@pyuvm.test()
class HashOrderPorts(OrderTest):
    """Every port sends an insert or upsert of a new key into its own full
    chain of one bank in the same cycle, and again in the next cycle. Heads
    are resident, tails not, or nothing resident, by port. Acceptance order
    is by port index within a cycle, so the lines must be taken in port
    order, the first wave before the second."""

    async def body(self):
        p, bench = self.params, self.bench
        table, bank = 3, p.banks - 1
        waves = 2
        count = waves * p.ports
        log2 = max(5, (2 * count * p.banks - 1).bit_length())
        await self.order_table(table, 2 * count, limit=3, log2=log2)
        heads = self.heads_in(table, bank, count)
        chains = [self.full_chain(table, head, 2) for head in heads]
        await self.set_bumps(table)
        for index, (_, stored, _) in enumerate(chains):
            if index % 3 == 0:
                await self.make_resident(table, stored, 1)
            elif index % 3 == 1:
                await self.make_resident(table, stored, 0)

        start = bench.cycle + 3
        ops = []
        for wave in range(waves):
            for port in range(p.ports):
                index = wave * p.ports + port
                opcode = hx.UPSERT_ADD if index % 2 else hx.INSERT
                ops.append(self.hash(port, opcode, table, chains[index][2], 0x100 + index,
                                     at_cycle=start + wave))
        await self.done(ops)
        await self.expect_results(ops, [hx.INSERTED] * count, "every port")
        await self.expect_links("every port in one cycle")


# =============================================================================
# Older insert must recall a Modified tail
# =============================================================================
@pyuvm.test()
class HashOrderRecall(OrderTest):
    """An engine holds chain A's tail Modified, with a payload changed in its
    copy, and in a second round chain A's head. Port 0 inserts into A, whose
    walk must recall the line first, then into the resident chain B. A must
    take the bank's next line and B the one after."""

    async def body(self):
        p, bench = self.params, self.bench
        table, bank = 4, 0
        owner = p.ports - 1
        await self.order_table(table, 8)
        heads = self.heads_in(table, bank, 4)
        chains = [self.full_chain(table, head, 2) for head in heads]
        await self.set_bumps(table)

        for index, held_depth in enumerate((1, 0)):
            (lines_a, stored_a, new_a), (_, stored_b, new_b) = chains[2 * index:2 * index + 2]
            await self.make_resident(table, stored_a, 1)
            await self.make_resident(table, stored_b, 1)
            held = lines_a[held_depth]
            await self.send(owner, "RU", held, expect=E)
            await self.store(owner, held, self.bucket_words(table, False, 1), 0xD00D + index)
            start = bench.cycle + 3
            pair = [self.hash(0, hx.INSERT, table, new_a, 0xA1, at_cycle=start),
                    self.hash(0, hx.INSERT, table, new_b, 0xB1, at_cycle=start + 1)]
            await self.done(pair)
            self.expect_state(owner, held, I)
            await self.expect_results(pair, [hx.INSERTED, hx.INSERTED], f"depth {held_depth} held")
            await self.expect_links(f"bucket at depth {held_depth} held Modified")


# =============================================================================
# Two tables in one bank
# =============================================================================
@pyuvm.test()
class HashOrderTwoTables(OrderTest):
    """Two tables with full chains in one bank, one with 8-byte and one with
    16-byte keys. Ports 0 and 1 interleave
    inserts and upserts on both, fetched chains first, resident ones after.
    Each table's region is separate, so each table's lines must follow that
    table's own acceptance order."""

    async def body(self):
        p, bench = self.params, self.bench
        tables, bank = (5, 6), 1 % p.banks
        for number, table in enumerate(tables):
            await self.order_table(table, 6, base=0x10000 + 0x400 * number,
                                   ovf_base=0x40000 + 0x400 * number, key16=number == 1)
        chains = {}
        for table in tables:
            chains[table] = [self.full_chain(table, head, 2)
                             for head in self.heads_in(table, bank, 3)]
            await self.set_bumps(table)
        for table in tables:
            for index, (_, stored, _) in enumerate(chains[table]):
                if index:
                    await self.make_resident(table, stored, index - 1)

        start = bench.cycle + 3
        order = [(0, tables[0], 0), (1, tables[1], 0), (0, tables[1], 1), (1, tables[0], 1),
                 (0, tables[0], 2), (1, tables[1], 2)]
        ops = []
        for step, (port, table, index) in enumerate(order):
            opcode = hx.UPSERT_ADD if step % 3 == 2 else hx.INSERT
            ops.append(self.hash(port % p.ports, opcode, table, chains[table][index][2],
                                 0x600 + step, at_cycle=start + step // 2))
        await self.done(ops)
        await self.expect_results(ops, [hx.INSERTED] * len(ops), "two tables")
        await self.expect_links("two tables interleaved")


# =============================================================================
# Older operation that takes no line in the end
# =============================================================================
@pyuvm.test()
class HashOrderNoGap(OrderTest):
    """Port 0 sends an operation on chain A, whose tail must be fetched and
    which in the end takes no line (EXISTS, a free slot in the tail,
    CHAIN_LIMIT, an upsert hit, a delete miss, POISON, a corrupt NEXT), then
    an insert into the resident full chain B and an upsert of a new key into
    the resident full chain C. B must take the bank's next line and C the
    one after, with no line skipped for A."""

    async def body(self):
        p, bench = self.params, self.bench
        table, bank = 7, 1 % p.banks
        cases = ["exists", "free slot", "chain limit", "upsert hit", "delete miss", "poison",
                 "corrupt next"]
        await self.order_table(table, 6 * len(cases), log2=7)
        heads = iter(self.heads_in(table, bank, 3 * len(cases)))
        rounds = []
        for case in cases:
            buckets = 3 if case == "chain limit" else 2
            chain_a = self.full_chain(table, next(heads), buckets,
                                      tail_free=1 if case == "free slot" else 0)
            rounds.append((case, chain_a, self.full_chain(table, next(heads), 2),
                           self.full_chain(table, next(heads), 2)))
        await self.set_bumps(table)
        self.allow_errors()

        for case, chain_a, chain_b, chain_c in rounds:
            lines_a, stored_a, new_a = chain_a
            if case == "corrupt next":
                # the head links a line of the other bank, and nothing of A is cached
                head = hx.Bucket(self.bench.model.value(lines_a[0]), hx.Layout(False))
                self.put(lines_a[0], hx.put_field(head.value, 0, 5,
                                                  (lines_a[1] ^ 1) << 6 if p.banks > 1
                                                  else (lines_a[1] << 6) | 0x20))
            else:
                await self.make_resident(table, stored_a, 0)
            await self.make_resident(table, chain_b[1], 1)
            await self.make_resident(table, chain_c[1], 1)
            opcode, key, result = {
                "exists": (hx.INSERT, stored_a[-1][-1], hx.EXISTS),
                "free slot": (hx.INSERT, new_a, hx.INSERTED),
                "chain limit": (hx.INSERT, new_a, hx.CHAIN_LIMIT),
                "upsert hit": (hx.UPSERT_ADD, stored_a[-1][0], hx.HIT),
                "delete miss": (hx.DELETE, new_a, hx.MISS),
                "poison": (hx.INSERT, new_a, hx.POISON),
                "corrupt next": (hx.UPSERT_ADD, new_a, hx.POISON),
            }[case]
            if case == "poison":
                self.expect_fill_error(lines_a[-1], (1,))
            start = bench.cycle + 3
            ops = [self.hash(0, opcode, table, key, 0x41, at_cycle=start),
                   self.hash(0, hx.INSERT, table, chain_b[2], 0x42, at_cycle=start + 1),
                   self.hash(0, hx.UPSERT_ADD, table, chain_c[2], 0x43, at_cycle=start + 2)]
            await self.done(ops)
            await self.expect_results(ops, [result, hx.INSERTED, hx.INSERTED], case)
            await self.expect_links(f"older {case}")
        await self.check_log("fetched tails")


# =============================================================================
# Last free line kept for a younger operation
# =============================================================================
@pyuvm.test()
class HashOrderLastLineKept(OrderTest):
    """One free line left in the bank. Port 0 sends an operation on chain A,
    whose tail must be fetched and which in the end needs no line (EXISTS,
    CHAIN_LIMIT, POISON), then inserts into the resident full chains B and
    C. B must take the last line and C must get TABLE_FULL."""

    async def body(self):
        p, bench = self.params, self.bench
        bank = 0
        self.allow_errors()
        for number, case in enumerate(["exists", "chain limit", "poison"]):
            table = 11 + number
            desc = await self.table(table, limit=3, log2=5, base=0x28000 + 0x400 * number,
                                    ovf_base=0x70000 + 0x400 * number, ovf_lines=8 * p.banks)
            heads = self.heads_in(table, bank, 3)
            lines_a, stored_a, new_a = self.full_chain(table, heads[0],
                                                       3 if case == "chain limit" else 2)
            chain_b = self.full_chain(table, heads[1], 2)
            chain_c = self.full_chain(table, heads[2], 2)
            last = desc.ovf_base + desc.ovf_lines - p.banks + bank
            self.model.set_bump_pointer(bank, table, last)
            self.own.bump[(bank, table)] = last
            await self.set_bumps(table)

            await self.make_resident(table, stored_a, 0)
            await self.make_resident(table, chain_b[1], 1)
            await self.make_resident(table, chain_c[1], 1)
            opcode, key, result = {
                "exists": (hx.INSERT, stored_a[-1][-1], hx.EXISTS),
                "chain limit": (hx.UPSERT_ADD, new_a, hx.CHAIN_LIMIT),
                "poison": (hx.INSERT, new_a, hx.POISON),
            }[case]
            if case == "poison":
                self.expect_fill_error(lines_a[-1], (0,))
            start = bench.cycle + 3
            ops = [self.hash(0, opcode, table, key, 0x51, at_cycle=start),
                   self.hash(0, hx.INSERT, table, chain_b[2], 0x52, at_cycle=start + 1),
                   self.hash(0, hx.INSERT, table, chain_c[2], 0x53, at_cycle=start + 2)]
            await self.done(ops)
            await self.expect_results(ops, [result, hx.INSERTED, hx.TABLE_FULL], case)
            await self.expect_links(f"last line, older {case}")
        await self.check_log("fetched tails")


# =============================================================================
# Younger operation on the older one's chain
# =============================================================================
@pyuvm.test()
class HashOrderSameChain(OrderTest):
    """Port 0 inserts a new key into chain A, whose tail must be fetched,
    then a second new key into A, which fits the bucket the first one adds,
    then a new key into the resident full chain B. A must take the bank's
    next line and B the one after."""

    async def body(self):
        p, bench = self.params, self.bench
        table, bank = 12, 1 % p.banks
        await self.order_table(table, 6, limit=4, base=0x2C000, ovf_base=0x78000)
        chains = [self.full_chain(table, head, 2) for head in self.heads_in(table, bank, 2)]
        await self.set_bumps(table)
        (lines_a, stored_a, new_a), (_, stored_b, new_b) = chains
        second_a = self.keys(table, lines_a[0], 1)[0]
        await self.make_resident(table, stored_a, 0)
        await self.make_resident(table, stored_b, 1)
        start = bench.cycle + 3
        ops = [self.hash(0, hx.INSERT, table, new_a, 0x61, at_cycle=start),
               self.hash(0, hx.UPSERT_ADD, table, second_a, 0x62, at_cycle=start + 1),
               self.hash(0, hx.INSERT, table, new_b, 0x63, at_cycle=start + 2)]
        await self.done(ops)
        await self.expect_results(ops, [hx.INSERTED] * 3, "same chain")
        await self.expect_links("younger operation on the same chain")


# =============================================================================
# Older operation parked behind a fill or for lack of an entry
# =============================================================================
@pyuvm.test()
class HashOrderParked(OrderTest):
    """Chain A's head is being filled for a ReadShared whose memory read is
    held, so port 0's insert into A waits behind the fill's lock while its
    insert into the resident chain B could go ahead. In a second round every
    transaction entry of the bank holds a fill whose read is held, so both
    inserts park for lack of an entry. A must take the bank's next line."""

    max_cycles = 120_000

    async def body(self):
        p, bench = self.params, self.bench
        table, bank = 8, 0
        await self.order_table(table, 8, log2=6, base=0x30000, ovf_base=0x50000)
        heads = self.heads_in(table, bank, 4)
        chains = [self.full_chain(table, head, 2) for head in heads]
        await self.set_bumps(table)

        # behind a held fill of A's head
        (lines_a, _, new_a), (_, stored_b, new_b) = chains[0:2]
        await self.make_resident(table, stored_b, 1)
        for master in bench.masters:
            master.held_reads.add(lines_a[0])
        reader = await self.send(1 % p.ports, "RS", lines_a[0], wait=False)
        await bench.wait_until(lambda: self.reads_of(lines_a[0]) == 1, 3000,
                               "fill of chain A's head sent")
        start = bench.cycle + 2
        pair = [self.hash(0, hx.INSERT, table, new_a, 0xA2, at_cycle=start),
                self.hash(0, hx.INSERT, table, new_b, 0xB2, at_cycle=start + 1)]
        await bench.cycles(150)
        for master in bench.masters:
            master.held_reads.discard(lines_a[0])
        await reader.done.wait()
        await self.done(pair)
        await self.expect_results(pair, [hx.INSERTED, hx.INSERTED], "behind a held fill")
        await self.expect_links("older insert behind a held fill")

        # every entry of the bank busy
        (_, stored_a, new_a), (_, stored_b, new_b) = chains[2:4]
        await self.make_resident(table, stored_a, 1)
        await self.make_resident(table, stored_b, 1)
        held = [p.line_at(bank, 1 + k % (p.sets - 1), 300 + k) for k in range(p.mshrs)]
        for master in bench.masters:
            master.held_reads.update(held)
        fills = [await self.send(k % p.ports, "RS", line, wait=False)
                 for k, line in enumerate(held)]
        await bench.wait_until(lambda: all(self.reads_of(line) == 1 for line in held), 3000,
                               "every held fill sent to memory")
        start = bench.cycle + 2
        pair = [self.hash(0, hx.INSERT, table, new_a, 0xA3, at_cycle=start),
                self.hash(1 % p.ports, hx.UPSERT_ADD, table, new_b, 0xB3, at_cycle=start)]
        await bench.cycles(150)
        self.expect(not any(r.done for r in pair),
                    "an insert finished while every transaction entry was held")
        for line in reversed(held):
            for master in bench.masters:
                master.held_reads.discard(line)
            await bench.cycles(3)
        for fill in fills:
            await fill.done.wait()
        await self.done(pair)
        await self.expect_results(pair, [hx.INSERTED, hx.INSERTED], "no free entry")
        await self.expect_links("both inserts parked for lack of an entry")


# =============================================================================
# Last free lines of a bank
# =============================================================================
@pyuvm.test()
class HashOrderLastLines(OrderTest):
    """Three free lines left in a bank and two new keys per port for full
    chains of that bank, resident or not, sent by every port in two cycles.
    The first three in acceptance order take the three lines in increasing
    address order and the rest get TABLE_FULL."""

    async def body(self):
        p, bench = self.params, self.bench
        table, bank, left = 9, 1 % p.banks, 3
        count = 2 * p.ports
        log2 = max(5, (2 * count * p.banks - 1).bit_length())
        await self.table(table, limit=3, log2=log2, base=0x20000, ovf_base=0x60000,
                         ovf_lines=(count + left) * p.banks)
        chains = [self.full_chain(table, head, 2)
                  for head in self.heads_in(table, bank, count)]
        await self.set_bumps(table)
        for index, (_, stored, _) in enumerate(chains):
            if index % 2:
                await self.make_resident(table, stored, 1)

        start = bench.cycle + 3
        ops = [self.hash(k % p.ports, hx.UPSERT_ADD if k % 3 == 2 else hx.INSERT, table,
                         chain[2], 0x700 + k, at_cycle=start + k // p.ports)
               for k, chain in enumerate(chains)]
        await self.done(ops)
        await self.expect_results(ops, [hx.INSERTED] * left + [hx.TABLE_FULL] * (count - left),
                                  "last lines")
        await self.expect_links("last lines")


# =============================================================================
# Two banks of one table
# =============================================================================
@pyuvm.test()
class HashOrderTwoBanks(OrderTest):
    """Inserts into full chains of two banks of one table, interleaved from
    two ports, fetched chains first. Each bank's lines follow that bank's
    own acceptance order and its pointer alone moves."""

    async def body(self):
        p, bench = self.params, self.bench
        table = 10
        banks = (0, 1 % p.banks) if p.banks > 1 else (0,)
        await self.order_table(table, 6, base=0x24000, ovf_base=0x68000)
        chains = {bank: [self.full_chain(table, head, 2)
                         for head in self.heads_in(table, bank, 3)] for bank in banks}
        await self.set_bumps(table)
        for bank in banks:
            for index, (_, stored, _) in enumerate(chains[bank]):
                if index:
                    await self.make_resident(table, stored, 1)

        start = bench.cycle + 3
        ops = []
        for step in range(3):
            for number, bank in enumerate(banks):
                ops.append(self.hash(number % p.ports, hx.INSERT, table, chains[bank][step][2],
                                     0x800 + step, at_cycle=start + step))
        await self.done(ops)
        await self.expect_results(ops, [hx.INSERTED] * len(ops), "two banks")
        await self.expect_links("two banks interleaved")


# =============================================================================
# Many younger operations behind a slow older one
# =============================================================================
@pyuvm.test()
class HashOrderCrowd(OrderTest):
    """An engine holds chain A's tail and answers snoops 400 cycles late.
    Port 0 inserts into A, then every port sends inserts and upserts into
    resident full chains of the same bank, twice as many as the bank has
    transaction entries, beside ReadShared misses in that bank. Everything
    must finish and the lines follow acceptance order. The second round
    does the same with one free line, which A must take."""

    max_cycles = 200_000

    async def body(self):
        p, bench = self.params, self.bench
        bank, owner = 0, p.ports - 1
        crowd = 2 * p.mshrs
        log2 = max(5, (4 * (crowd + 1) * p.banks - 1).bit_length())
        for number, last_line in enumerate((False, True)):
            table = 13 + number
            desc = await self.order_table(table, 2 * (crowd + 1), log2=log2,
                                          base=0x100000 + 0x1000 * number,
                                          ovf_base=0x140000 + 0x1000 * number)
            chains = [self.full_chain(table, head, 2)
                      for head in self.heads_in(table, bank, crowd + 1)]
            if last_line:
                last = desc.ovf_base + desc.ovf_lines - p.banks + bank
                self.model.set_bump_pointer(bank, table, last)
                self.own.bump[(bank, table)] = last
            await self.set_bumps(table)
            (lines_a, stored_a, new_a), others = chains[0], chains[1:]
            await self.make_resident(table, stored_a, 1)
            for _, stored, _ in others:
                await self.make_resident(table, stored, 1)
            await self.send(owner, "RS", lines_a[-1])
            bench.bfms[owner].config.snoop_delay = (400, 400)

            start = bench.cycle + 3
            ops = [self.hash(0, hx.INSERT, table, new_a, 0x90, at_cycle=start)]
            for k, (_, _, key) in enumerate(others):
                port = (k + 1) % p.ports
                if port == owner:
                    port = 0
                opcode = hx.UPSERT_ADD if k % 2 else hx.INSERT
                ops.append(self.hash(port, opcode, table, key, 0x91 + k,
                                     at_cycle=start + 1 + k // p.ports))
            misses = [await self.send(k % owner if owner else 0, "RS",
                                      p.line_at(bank, 1 + k % (p.sets - 1), 400 + k + 50 * number),
                                      wait=False)
                      for k in range(p.mshrs)]
            await self.done(ops, 20_000)
            for miss in misses:
                await miss.done.wait()
            bench.bfms[owner].config.snoop_delay = (0, 0)
            self.expect_state(owner, lines_a[-1], I)
            results = [hx.INSERTED] * (1 if last_line else len(ops))
            results += [hx.TABLE_FULL] * (len(ops) - len(results))
            await self.expect_results(ops, results, f"crowd, round {number}")
            await self.expect_links(f"crowd behind a slow recall, round {number}")


# =============================================================================
# Reset while operations wait for their allocation turn
# =============================================================================
@pyuvm.test()
class HashOrderReset(test_hash.HashTest):
    """An engine holds chain A's tail and answers snoops 400 cycles late.
    Port 0 inserts into A and the other ports then send inserts into
    resident full chains of the same bank, more than the bank has
    transaction entries, so they wait for A. Reset lands while they wait.
    After reset the table is programmed again and its pointers restored
    from the chains memory holds, and one new key per chain from every port
    must take the lines in acceptance order."""

    max_cycles = 200_000

    async def body(self):
        p, bench = self.params, self.bench
        await self.first_credits()
        table, bank, owner = 3, 0, p.ports - 1
        count = 2 * p.mshrs + 1
        log2 = max(5, (4 * count * p.banks - 1).bit_length())
        desc = self.layout(0, False, 3, log2, (3 * count + 4) * p.banks)
        await self.program(table, desc)
        card = HashTableModel(CardLines(bench.memory), p.banks)
        card.set_descriptor(table, desc)
        card.clear_heads(table)
        heads = [desc.head_of_index(i) for i in range(desc.buckets)
                 if desc.head_of_index(i) % p.banks == bank][:count]
        chains = []
        for head in heads:
            keys = self.key_pool(desc, 2 * desc.slots + 2, heads={head})
            entries = [[(key, 0x300 + index) for index, key in enumerate(keys[b * desc.slots:
                                                                           (b + 1) * desc.slots])]
                       for b in range(2)]
            chains.append((card.build_chain(table, head, entries, version=3), keys))
        for number in range(p.banks):
            await self.write_bump(number, table, card.bump_pointer(number, table))
        await bench.cycles(20)

        # A's tail held by a slow engine, every other chain resident
        for lines, keys in chains[1:]:
            op = await self.hash_op(0, OP_PROBE, table=table, key=keys[desc.slots])
            self.expect_response(op, card.hash_effect(OP_PROBE, table, keys[desc.slots]).response,
                                 "resident chain: ")
        tail_a = chains[0][0][-1]
        await self.send(owner, "RS", tail_a)
        bench.bfms[owner].config.snoop_delay = (400, 400)
        waiting = [await self.hash_op(0, OP_INSERT, table=table, key=chains[0][1][-2], value=1,
                                      wait=False)]
        for k, (_, keys) in enumerate(chains[1:]):
            waiting.append(await self.hash_op(k % owner, OP_UPSERT_ADD, table=table,
                                              key=keys[-2], value=2, wait=False))
        await bench.cycles(150)
        answered = sum(1 for op in waiting if op.request is not None
                       and op.request.done_cycle is not None)
        self.logger.info(f"reset with {len(waiting) - answered} of {len(waiting)} inserts "
                         f"unanswered")
        bench.assert_reset()
        await bench.cycles(10)
        bench.bfms[owner].config.snoop_delay = (0, 0)
        bench.release_reset()
        await self.first_credits()

        # table back, pointers past what memory holds
        model = HashTableModel(DictLines(default=lambda line: bench.memory.peek(line)),
                               p.banks)
        await self.program(table, desc)
        model.set_descriptor(table, desc)
        for number in range(p.banks):
            used = [line for head in heads if head % p.banks == number
                    for line in model.chain_lines(table, head)[1:]]
            pointer = max(used) + p.banks if used else desc.bump_start(number, p.banks)
            await self.write_bump(number, table, pointer)
            model.set_bump_pointer(number, table, pointer)
        await bench.cycles(20)

        # one new key per chain, then the lines against the model in acceptance order
        ops = []
        for k, (_, keys) in enumerate(chains):
            op = HashOp(OP_INSERT if k % 2 else OP_UPSERT_ADD, table=table, key=keys[-1],
                        value=0x500 + k)
            bench.bfms[k % p.ports].enqueue(op)
            ops.append((k % p.ports, op))
        for _, op in ops:
            await self.wait_op(op, 20_000)
        written = set()
        for _, op in sorted(ops, key=lambda item: (item[1].request.accept_cycle, item[0])):
            effect = model.hash_effect(op.opcode, table, op.key, op.value)
            model.commit(effect, table, op.key)
            written.update(effect.writes)
            self.expect_response(op, effect.response, "after reset: ")
        reader = ReadBack(bench.fail)
        wrong = []
        for line in sorted(written):
            reader.lines = {line}
            port = next(b.port for b in bench.bfms if b.state(line) == I)
            for bfm in bench.bfms:
                bfm.tracked = reader
            try:
                await self.send(port, "RS", line)
            finally:
                for bfm in bench.bfms:
                    bfm.tracked = None
            await self.send(port, "EV", line)
            if reader.values.get(line) != model.lines.read(line):
                wrong.append(f"{line:#x}")
        self.expect(not wrong, f"lines written after reset differ from acceptance order: {wrong}")
        for number in range(p.banks):
            pointer = await self.read_bump(number, table)
            self.expect(pointer == model.bump_pointer(number, table),
                        f"bank {number} pointer {pointer:#x} after reset, expected "
                        f"{model.bump_pointer(number, table):#x}")


# =============================================================================
# Strict random check
# =============================================================================
@pyuvm.test()
class RandomHashStrict(RandomHash):
    """Random hash traffic whose tables are all checked per bank with the
    real bump pointer and in the orders of section 7.2 only. Chains grow into the
    overflow region through inserts and upserts, beside probes, deletes,
    atomics and coherent traffic on head lines and lines of their sets."""

    ops_per_port = 100

    def table_specs(self):
        p = self.params
        return {0: (False, 4, p.bank_bits + 2, None), 5: (True, 4, p.bank_bits + 1, None),
                15: (False, 3, p.bank_bits + 1, p.banks)}

    def key_count(self, desc, ovf_lines):
        return desc.buckets * (desc.slots * desc.chain_limit + 1)

    def read_region(self, table):
        return True

    def traffic_settings(self):
        return {"hash_rate": 0.8}

    def make_checker(self, descriptors, initial):
        return Linearizer(descriptors, self.params.banks, initial, max_states=100_000,
                          strict=True)
