# -----------------------------------------------------------------------------
# hash_expect.py : expected outcomes of directed hash and atomic tests
# -----------------------------------------------------------------------------

import zlib

# result codes
OK, HIT, MISS, INSERTED, EXISTS, TABLE_FULL, CHAIN_LIMIT, POISON = 0, 1, 2, 3, 4, 5, 6, 7
RESULT_NAMES = ("OK", "HIT", "MISS", "INSERTED", "EXISTS", "TABLE_FULL", "CHAIN_LIMIT",
                "POISON", "ERROR", "PIN_REFUSED")

# opcodes
PROBE, INSERT, UPSERT_ADD, DELETE, ATOMIC = 5, 6, 7, 8, 11
OP_NAMES = {PROBE: "Probe", INSERT: "Insert", UPSERT_ADD: "UpsertAdd", DELETE: "Delete",
            ATOMIC: "Atomic"}

# atomic operations
ADD, AND, OR, XOR, SWAP, CAS, SMIN, SMAX, UMIN, UMAX = range(10)

# error codes
DATA_UNCORR = 9
CORRUPT_CHAIN = 16

LINE_SPACE = 1 << 34
WORD_MASK = (1 << 64) - 1
VERSION_MASK = (1 << 32) - 1
NEXT_MASK = (1 << 40) - 1


# =============================================================================
# Bucket layout
# =============================================================================
class Layout:
    def __init__(self, key16):
        self.key16 = key16
        self.key_bytes = 16 if key16 else 8
        self.slots = 2 if key16 else 3
        self.slot_bytes = 24 if key16 else 16

    def key_at(self, slot):
        return 16 + self.slot_bytes * slot

    def payload_at(self, slot):
        return self.key_at(slot) + self.key_bytes


def field(value, byte, count):
    return (value >> (8 * byte)) & ((1 << (8 * count)) - 1)


def put_field(value, byte, count, data):
    mask = ((1 << (8 * count)) - 1) << (8 * byte)
    return (value & ~mask) | ((data << (8 * byte)) & mask)


def make_bucket(key16, slots=(), next_addr=0, version=0, occupancy=None, reserved=0):
    """slots: (slot index, key, payload); occupancy defaults to those slots."""
    layout = Layout(key16)
    value = put_field(0, 0, 5, next_addr)
    value = put_field(value, 5, 3, reserved)
    value = put_field(value, 8, 4, version)
    bits = 0
    for slot, key, payload in slots:
        value = put_field(value, layout.key_at(slot), layout.key_bytes, key)
        value = put_field(value, layout.payload_at(slot), 8, payload)
        bits |= 1 << slot
    return put_field(value, 12, 4, bits if occupancy is None else occupancy)


class Bucket:
    def __init__(self, value, layout):
        self.value = value
        self.layout = layout

    @property
    def next(self):
        return field(self.value, 0, 5)

    @property
    def version(self):
        return field(self.value, 8, 4)

    @property
    def occupancy(self):
        return field(self.value, 12, 4)

    def key(self, slot):
        return field(self.value, self.layout.key_at(slot), self.layout.key_bytes)

    def payload(self, slot):
        return field(self.value, self.layout.payload_at(slot), 8)

    def find(self, key):
        for slot in range(self.layout.slots):
            if self.occupancy >> slot & 1 and self.key(slot) == key:
                return slot
        return None

    def free_slot(self):
        for slot in range(self.layout.slots):
            if not self.occupancy >> slot & 1:
                return slot
        return None

    def bumped(self):
        return put_field(self.value, 8, 4, (self.version + 1) & VERSION_MASK)


# =============================================================================
# Tables and the serial outcome of each operation
# =============================================================================
class Table:
    def __init__(self):
        self.enable = False
        self.key16 = False
        self.limit = 1
        self.log2 = 0
        self.base = 0
        self.ovf_base = 0
        self.ovf_lines = 0


class Outcome:
    def __init__(self, result, payload=0, version=0, data=None):
        self.result = result
        self.payload = payload
        self.version = version
        self.data = data
        self.events = []
        self.writes = {}
        self.allocated = None

    def response_data(self):
        if self.data is not None:
            return self.data
        return (self.payload & WORD_MASK) | (self.version & VERSION_MASK) << 64

    def __repr__(self):
        return (f"{RESULT_NAMES[self.result]} payload {self.payload:#x} "
                f"version {self.version:#x}")


class HashExpect:
    """Sequential semantics of the hash operations and atomics as the
    interface specification gives them (sections 4.2, 8 and 9), over a line
    store the test owns: read_line(line), write_line(line, value) and
    poisoned(line)."""

    def __init__(self, banks, read_line, write_line, poisoned):
        self.banks = banks
        self.read_line = read_line
        self.write_line = write_line
        self.poisoned = poisoned
        self.tables = [Table() for _ in range(16)]
        self.bump = {}

    # descriptors and bump pointers
    def bank_of(self, line):
        return line & (self.banks - 1)

    def start_line(self, table, bank):
        base = self.tables[table].ovf_base
        return base + ((bank - base) % self.banks)

    def reset_bump(self, table):
        for bank in range(self.banks):
            self.bump[(bank, table)] = self.start_line(table, bank)

    def head(self, table, key):
        t = self.tables[table]
        data = key.to_bytes(16 if t.key16 else 8, "little")
        return (t.base + (zlib.crc32(data) & ((1 << t.log2) - 1))) % LINE_SPACE

    def corrupt(self, table, head, next_addr):
        t = self.tables[table]
        line = next_addr >> 6
        return (next_addr & 0x3F != 0
                or not t.ovf_base <= line < t.ovf_base + t.ovf_lines
                or self.bank_of(line) != self.bank_of(head))

    # chain walk: buckets read, the slot holding the key, or a POISON outcome
    def walk(self, table, key):
        t = self.tables[table]
        layout = Layout(t.key16)
        head = line = self.head(table, key)
        chain = []
        while True:
            if self.poisoned(line):
                outcome = Outcome(POISON)
                outcome.events.append((DATA_UNCORR, line))
                return chain, None, outcome
            bucket = Bucket(self.read_line(line), layout)
            chain.append((line, bucket))
            slot = bucket.find(key & ((1 << (8 * layout.key_bytes)) - 1))
            if slot is not None:
                return chain, slot, None
            if bucket.next == 0 or len(chain) == t.limit:
                return chain, None, None
            if self.corrupt(table, head, bucket.next):
                outcome = Outcome(POISON)
                outcome.events.append((CORRUPT_CHAIN, line, bucket.next))
                return chain, None, outcome
            line = bucket.next >> 6

    def operation(self, opcode, table, key, value=0):
        """Applies one operation to the line store and returns its outcome."""
        t = self.tables[table]
        layout = Layout(t.key16)
        key &= (1 << (8 * layout.key_bytes)) - 1
        chain, slot, failed = self.walk(table, key)
        if failed is not None:
            return failed
        if slot is not None:
            line, bucket = chain[-1]
            if opcode in (PROBE, INSERT):
                return Outcome(HIT if opcode == PROBE else EXISTS, bucket.payload(slot),
                               bucket.version)
            if opcode == UPSERT_ADD:
                payload = (bucket.payload(slot) + value) & WORD_MASK
                new = put_field(bucket.bumped(), layout.payload_at(slot), 8, payload)
                outcome = Outcome(HIT, payload, Bucket(new, layout).version)
            else:
                payload = bucket.payload(slot)
                new = put_field(bucket.bumped(), 12, 4, bucket.occupancy & ~(1 << slot))
                outcome = Outcome(HIT, payload, Bucket(new, layout).version)
            self._write(outcome, line, new)
            return outcome
        if opcode in (PROBE, DELETE):
            return Outcome(MISS)

        # not found: first free slot in walk order
        for line, bucket in chain:
            free = bucket.free_slot()
            if free is None:
                continue
            new = put_field(bucket.bumped(), layout.key_at(free), layout.key_bytes, key)
            new = put_field(new, layout.payload_at(free), 8, value)
            new = put_field(new, 12, 4, bucket.occupancy | 1 << free)
            outcome = Outcome(INSERTED, value, Bucket(new, layout).version)
            self._write(outcome, line, new)
            return outcome
        if len(chain) >= t.limit:
            return Outcome(CHAIN_LIMIT)
        tail, bucket = chain[-1]
        bank = self.bank_of(self.head(table, key))
        pointer = self.bump.setdefault((bank, table), self.start_line(table, bank))
        if pointer >= t.ovf_base + t.ovf_lines or pointer >= LINE_SPACE:
            return Outcome(TABLE_FULL)
        self.bump[(bank, table)] = pointer + self.banks
        fresh = make_bucket(t.key16, [(0, key, value)], version=1)
        outcome = Outcome(INSERTED, value, 1)
        outcome.allocated = pointer
        self._write(outcome, pointer, fresh)
        self._write(outcome, tail, put_field(bucket.bumped(), 0, 5, pointer << 6))
        return outcome

    def atomic(self, addr, op, operand, compare=0):
        line, word = addr >> 6, (addr >> 3) & 7
        if self.poisoned(line):
            outcome = Outcome(POISON, data=0)
            outcome.events.append((DATA_UNCORR, line))
            return outcome
        value = self.read_line(line)
        old = field(value, 8 * word, 8)
        new = atomic_result(op, old, operand, compare)
        outcome = Outcome(OK, data=old)
        if op != CAS or old == compare:
            self._write(outcome, line, put_field(value, 8 * word, 8, new))
        return outcome

    def _write(self, outcome, line, value):
        outcome.writes[line] = value
        self.write_line(line, value)


def signed(value):
    return value - (1 << 64) if value >> 63 else value


def atomic_result(op, old, operand, compare=0):
    if op == ADD:
        return (old + operand) & WORD_MASK
    if op == AND:
        return old & operand
    if op == OR:
        return old | operand
    if op == XOR:
        return old ^ operand
    if op == SWAP:
        return operand
    if op == CAS:
        return operand if old == compare else old
    if op == SMIN:
        return old if signed(old) <= signed(operand) else operand
    if op == SMAX:
        return old if signed(old) >= signed(operand) else operand
    if op == UMIN:
        return min(old, operand)
    if op == UMAX:
        return max(old, operand)
    raise ValueError(f"atomic operation {op}")
