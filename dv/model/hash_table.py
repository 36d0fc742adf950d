# -----------------------------------------------------------------------------
# hash_table.py : hash-table and atomic semantics over line memory
# -----------------------------------------------------------------------------

import zlib

from .coherent import LINE_MASK, WORD_MASK

# =============================================================================
# Encodings
# =============================================================================
OP_PROBE = 5
OP_INSERT = 6
OP_UPSERT_ADD = 7
OP_DELETE = 8
OP_PIN = 9
OP_UNPIN = 10
OP_ATOMIC = 11
HASH_OPS = (OP_PROBE, OP_INSERT, OP_UPSERT_ADD, OP_DELETE)
HASH_OP_NAMES = {OP_PROBE: "Probe", OP_INSERT: "Insert", OP_UPSERT_ADD: "UpsertAdd",
                 OP_DELETE: "Delete", OP_PIN: "PIN", OP_UNPIN: "UNPIN", OP_ATOMIC: "Atomic"}

RES_OK = 0
RES_HIT = 1
RES_MISS = 2
RES_INSERTED = 3
RES_EXISTS = 4
RES_TABLE_FULL = 5
RES_CHAIN_LIMIT = 6
RES_POISON = 7
RES_ERROR = 8
RES_PIN_REFUSED = 9
RESULT_NAMES = ("OK", "HIT", "MISS", "INSERTED", "EXISTS", "TABLE_FULL", "CHAIN_LIMIT",
                "POISON", "ERROR", "PIN_REFUSED")

ATOMIC_ADD = 0
ATOMIC_AND = 1
ATOMIC_OR = 2
ATOMIC_XOR = 3
ATOMIC_SWAP = 4
ATOMIC_CAS = 5
ATOMIC_SMIN = 6
ATOMIC_SMAX = 7
ATOMIC_UMIN = 8
ATOMIC_UMAX = 9
ATOMIC_NAMES = ("ADD", "AND", "OR", "XOR", "SWAP", "CAS", "SMIN", "SMAX", "UMIN", "UMAX")
NUM_ATOMIC_OPS = len(ATOMIC_NAMES)

# error codes an operation logs
ERR_DATA_UNCORR = 9
ERR_CORRUPT_CHAIN = 16

NUM_TABLES = 16
LINE_ADDR_BITS = 34
LINE_ADDR_MASK = (1 << LINE_ADDR_BITS) - 1
VERSION_MASK = 0xFFFF_FFFF
ALL_WORDS = 0xFF

# bucket header
NEXT_BYTES = 5
RESERVED_BYTES = 3
HEADER_BYTES = 16
KEY8_SLOTS = 3
KEY16_SLOTS = 2
KEY8_SLOT_BYTES = 16
KEY16_SLOT_BYTES = 24


def key_bytes(key, key16):
    return (key & ((1 << (128 if key16 else 64)) - 1)).to_bytes(16 if key16 else 8, "little")


def bucket_crc(key, key16):
    return zlib.crc32(key_bytes(key, key16))


def signed64(value):
    return value - (1 << 64) if value >> 63 else value


# =============================================================================
# Descriptors
# =============================================================================
class Descriptor:
    """One table descriptor; line addresses throughout, chain_limit 1 to 4."""

    def __init__(self, enable=False, key16=False, chain_limit=1, log2_buckets=0, base=0,
                 ovf_base=0, ovf_lines=0):
        if not 1 <= chain_limit <= 4:
            raise ValueError(f"chain limit {chain_limit} outside 1 to 4")
        if not 0 <= log2_buckets < 32:
            raise ValueError(f"LOG2_BUCKETS {log2_buckets} outside 0 to 31")
        self.enable = enable
        self.key16 = key16
        self.chain_limit = chain_limit
        self.log2_buckets = log2_buckets
        self.base = base & LINE_ADDR_MASK
        self.ovf_base = ovf_base & LINE_ADDR_MASK
        self.ovf_lines = ovf_lines & LINE_ADDR_MASK

    @property
    def slots(self):
        return KEY16_SLOTS if self.key16 else KEY8_SLOTS

    @property
    def buckets(self):
        return 1 << self.log2_buckets

    def key_mask(self):
        return (1 << (128 if self.key16 else 64)) - 1

    def head(self, key):
        crc = bucket_crc(key, self.key16)
        return (self.base + (crc & (self.buckets - 1))) & LINE_ADDR_MASK

    def head_of_index(self, index):
        return (self.base + index) & LINE_ADDR_MASK

    def in_overflow(self, line):
        return self.ovf_base <= line < self.ovf_base + self.ovf_lines

    def region_end(self):
        """First line past the overflow region. A region whose end passes the
        top of the line address space ends there and never wraps to line 0."""
        return min(self.ovf_base + self.ovf_lines, 1 << LINE_ADDR_BITS)

    def bump_start(self, bank, num_banks):
        """Not wrapped: a bank with no line at or above the base starts past
        the top of the line address space, so its part of the region is empty."""
        return self.ovf_base + ((bank - self.ovf_base) % num_banks)

    def ctrl(self):
        return (int(self.enable) | int(self.key16) << 1 | (self.chain_limit - 1) << 4
                | self.log2_buckets << 8)

    def register_writes(self):
        """(field, value) pairs in a safe order: addresses first, enable last."""
        base, ovf = self.base << 6, self.ovf_base << 6
        return [("DESC_CTRL", 0),
                ("BASE_LO", base & 0xFFFF_FFFF), ("BASE_HI", base >> 32),
                ("OVF_BASE_LO", ovf & 0xFFFF_FFFF), ("OVF_BASE_HI", ovf >> 32),
                ("OVF_LINES_LO", self.ovf_lines & 0xFFFF_FFFF),
                ("OVF_LINES_HI", self.ovf_lines >> 32),
                ("DESC_CTRL", self.ctrl())]

    def copy(self):
        return Descriptor(self.enable, self.key16, self.chain_limit, self.log2_buckets,
                          self.base, self.ovf_base, self.ovf_lines)

    def __repr__(self):
        return (f"Descriptor(enable={self.enable}, key16={self.key16}, "
                f"chain_limit={self.chain_limit}, log2_buckets={self.log2_buckets}, "
                f"base={self.base:#x}, ovf_base={self.ovf_base:#x}, "
                f"ovf_lines={self.ovf_lines:#x})")


# =============================================================================
# Buckets
# =============================================================================
class Bucket:
    """A bucket line split into its fields. Slot keys and payloads are kept
    whatever the occupancy, so a rewrite keeps every byte not changed."""

    def __init__(self, key16=False, next_addr=0, version=0, occupancy=0, slots=None,
                 reserved=0):
        self.key16 = key16
        self.next_addr = next_addr
        self.reserved = reserved
        self.version = version
        self.occupancy = occupancy
        count = KEY16_SLOTS if key16 else KEY8_SLOTS
        self.slots = list(slots) if slots is not None else [(0, 0)] * count
        if len(self.slots) != count:
            raise ValueError(f"{len(self.slots)} slots given, bucket has {count}")

    @classmethod
    def parse(cls, value, key16):
        raw = (value & LINE_MASK).to_bytes(64, "little")
        size = KEY16_SLOT_BYTES if key16 else KEY8_SLOT_BYTES
        key_size = 16 if key16 else 8
        slots = []
        for index in range(KEY16_SLOTS if key16 else KEY8_SLOTS):
            start = HEADER_BYTES + size * index
            key = int.from_bytes(raw[start:start + key_size], "little")
            payload = int.from_bytes(raw[start + key_size:start + key_size + 8], "little")
            slots.append((key, payload))
        return cls(key16,
                   next_addr=int.from_bytes(raw[0:5], "little"),
                   reserved=int.from_bytes(raw[5:8], "little"),
                   version=int.from_bytes(raw[8:12], "little"),
                   occupancy=int.from_bytes(raw[12:16], "little"),
                   slots=slots)

    def value(self):
        raw = bytearray(64)
        raw[0:5] = self.next_addr.to_bytes(5, "little")
        raw[5:8] = self.reserved.to_bytes(3, "little")
        raw[8:12] = (self.version & VERSION_MASK).to_bytes(4, "little")
        raw[12:16] = (self.occupancy & 0xFFFF_FFFF).to_bytes(4, "little")
        size = KEY16_SLOT_BYTES if self.key16 else KEY8_SLOT_BYTES
        key_size = 16 if self.key16 else 8
        for index, (key, payload) in enumerate(self.slots):
            start = HEADER_BYTES + size * index
            raw[start:start + key_size] = key.to_bytes(key_size, "little")
            raw[start + key_size:start + key_size + 8] = (payload & WORD_MASK).to_bytes(8, "little")
        return int.from_bytes(raw, "little")

    def occupied(self, index):
        return bool(self.occupancy >> index & 1)

    def find(self, key):
        for index, (slot_key, _) in enumerate(self.slots):
            if self.occupied(index) and slot_key == key:
                return index
        return None

    def free_slot(self):
        for index in range(len(self.slots)):
            if not self.occupied(index):
                return index
        return None

    def entries(self):
        return [(k, p) for i, (k, p) in enumerate(self.slots) if self.occupied(i)]

    def __repr__(self):
        return (f"Bucket(next={self.next_addr:#x}, version={self.version}, "
                f"occupancy={self.occupancy:#x}, slots={[(hex(k), hex(p)) for k, p in self.slots]})")


# =============================================================================
# Outcomes
# =============================================================================
class Response:
    """Result of one hash operation or atomic as the port returns it. For a
    hash operation value is the payload; for an atomic it is the old value."""

    __slots__ = ("result", "value", "version")

    def __init__(self, result, value=0, version=0):
        self.result = result
        self.value = value & WORD_MASK
        self.version = version & VERSION_MASK

    def data(self, atomic=False):
        return self.value if atomic else self.value | self.version << 64

    def key(self):
        return (self.result, self.value, self.version)

    def __eq__(self, other):
        return isinstance(other, Response) and self.key() == other.key()

    def __hash__(self):
        return hash(self.key())

    def __repr__(self):
        name = RESULT_NAMES[self.result] if self.result < len(RESULT_NAMES) else self.result
        return f"{name} value {self.value:#x} version {self.version}"


class Effect:
    """What one operation does: its response, the lines it writes (line ->
    (value, poison mask)), the bump pointer it advances, the lines it reads
    and the error code it logs."""

    __slots__ = ("response", "writes", "bump", "reads", "log")

    def __init__(self, response, writes=None, bump=None, reads=(), log=None):
        self.response = response
        self.writes = writes or {}
        self.bump = bump
        self.reads = tuple(reads)
        self.log = log


# =============================================================================
# Operations as pure functions of line state
# =============================================================================
def chain_walk(read, desc, head, key, num_banks):
    """Walks from the head and stops at the key. read(line) gives (value,
    poison mask). Returns (buckets, found, stop, log, last line read):
    buckets is a list of (line, Bucket) parsed, found is (depth, slot) or
    None, and stop is "found", "end", "limit", "poison" or "corrupt"."""
    head_bank = head % num_banks
    buckets = []
    line = head
    for depth in range(desc.chain_limit):
        value, poison = read(line)
        if poison:
            return buckets, None, "poison", ERR_DATA_UNCORR, line
        bucket = Bucket.parse(value, desc.key16)
        buckets.append((line, bucket))
        slot = bucket.find(key)
        if slot is not None:
            return buckets, (depth, slot), "found", None, line
        if bucket.next_addr == 0:
            return buckets, None, "end", None, line
        if depth + 1 == desc.chain_limit:
            return buckets, None, "limit", None, line
        next_line = bucket.next_addr >> 6
        if (bucket.next_addr & 0x3F or not desc.in_overflow(next_line)
                or next_line % num_banks != head_bank):
            return buckets, None, "corrupt", ERR_CORRUPT_CHAIN, line
        line = next_line
    raise AssertionError("chain walk ran past its limit")


def hash_effect(read, desc, opcode, key, value, bump_line, num_banks):
    """Outcome of one hash operation. bump_line is the bank's pointer for the
    table (the head's bank), or None when it is not known."""
    if desc is None or not desc.enable:
        return Effect(Response(RES_ERROR))
    key &= desc.key_mask()
    value &= WORD_MASK
    head = desc.head(key)
    buckets, found, stop, log, last = chain_walk(read, desc, head, key, num_banks)
    reads = [line for line, _ in buckets]
    if stop in ("poison", "corrupt"):
        if stop == "poison":
            reads.append(last)
        return Effect(Response(RES_POISON), reads=reads, log=log)

    if found is not None:
        depth, slot = found
        line, bucket = buckets[depth]
        stored = bucket.slots[slot][1]
        if opcode in (OP_PROBE, OP_INSERT):
            return Effect(Response(RES_HIT if opcode == OP_PROBE else RES_EXISTS,
                                   stored, bucket.version), reads=reads)
        bucket.version = (bucket.version + 1) & VERSION_MASK
        if opcode == OP_UPSERT_ADD:
            new = (stored + value) & WORD_MASK
            bucket.slots[slot] = (bucket.slots[slot][0], new)
            response = Response(RES_HIT, new, bucket.version)
        else:
            bucket.occupancy &= ~(1 << slot)
            response = Response(RES_HIT, stored, bucket.version)
        return Effect(response, {line: (bucket.value(), 0)}, reads=reads)

    if opcode in (OP_PROBE, OP_DELETE):
        return Effect(Response(RES_MISS), reads=reads)

    # not found: first free slot in walk order
    for line, bucket in buckets:
        slot = bucket.free_slot()
        if slot is not None:
            bucket.slots[slot] = (key, value)
            bucket.occupancy |= 1 << slot
            bucket.version = (bucket.version + 1) & VERSION_MASK
            return Effect(Response(RES_INSERTED, value, bucket.version),
                          {line: (bucket.value(), 0)}, reads=reads)

    if stop == "limit" or len(buckets) >= desc.chain_limit:
        return Effect(Response(RES_CHAIN_LIMIT), reads=reads)

    if bump_line is None or bump_line >= desc.region_end():
        return Effect(Response(RES_TABLE_FULL), reads=reads)

    new_line = bump_line
    fresh = Bucket(desc.key16, version=1, occupancy=1)
    fresh.slots[0] = (key, value)
    tail_line, tail = buckets[-1]
    tail.next_addr = new_line << 6
    tail.version = (tail.version + 1) & VERSION_MASK
    writes = {new_line: (fresh.value(), 0), tail_line: (tail.value(), 0)}
    return Effect(Response(RES_INSERTED, value, 1), writes,
                  bump=bump_line + num_banks, reads=reads)


def atomic_new_value(op, old, operand, compare):
    operand &= WORD_MASK
    if op == ATOMIC_ADD:
        return (old + operand) & WORD_MASK
    if op == ATOMIC_AND:
        return old & operand
    if op == ATOMIC_OR:
        return old | operand
    if op == ATOMIC_XOR:
        return old ^ operand
    if op == ATOMIC_SWAP:
        return operand
    if op == ATOMIC_CAS:
        return operand if old == compare & WORD_MASK else old
    if op == ATOMIC_SMIN:
        return old if signed64(old) <= signed64(operand) else operand
    if op == ATOMIC_SMAX:
        return old if signed64(old) >= signed64(operand) else operand
    if op == ATOMIC_UMIN:
        return min(old, operand)
    if op == ATOMIC_UMAX:
        return max(old, operand)
    raise ValueError(f"atomic operation {op} is not defined")


def atomic_effect(read, addr, op, operand, compare=0):
    if op >= NUM_ATOMIC_OPS or addr & 0x7:
        return Effect(Response(RES_ERROR))
    line, word = addr >> 6, (addr >> 3) & 0x7
    value, poison = read(line)
    if poison >> word & 1:
        return Effect(Response(RES_POISON), reads=[line], log=ERR_DATA_UNCORR)
    old = (value >> (64 * word)) & WORD_MASK
    new = atomic_new_value(op, old, operand, compare)
    writes = {}
    if op != ATOMIC_CAS or old == compare & WORD_MASK:
        shifted = WORD_MASK << (64 * word)
        writes[line] = ((value & ~shifted & LINE_MASK) | new << (64 * word), poison)
    return Effect(Response(RES_OK, old), writes, reads=[line])


# =============================================================================
# Sequential model over coherent line memory
# =============================================================================
class CoherentLines:
    """Line view over the coherent model: a line read by the cache carries
    the poison of a failing memory read in all eight words."""

    def __init__(self, model):
        self.model = model
        self.word_poison = {}

    def read(self, line):
        if line in self.word_poison:
            return self.model.value(line), self.word_poison[line]
        return self.model.value(line), ALL_WORDS if self.model.poisoned(line) else 0

    def write(self, line, value, poison):
        self.model.values[line] = value & LINE_MASK
        if poison:
            self.word_poison[line] = poison
        else:
            self.word_poison.pop(line, None)

    def reset(self):
        self.word_poison.clear()


class HashTableModel:
    """Sequential hash tables and atomics over a line store. lines has
    read(line) -> (value, poison mask) and write(line, value, poison); a
    CoherentModel may be passed instead and is wrapped."""

    def __init__(self, lines, num_banks):
        if hasattr(lines, "states"):
            lines = CoherentLines(lines)
        self.lines = lines
        self.num_banks = num_banks
        self.log = []
        self.reset()

    # configuration
    def reset(self):
        """Block reset: every table disabled and every pointer at bank x 64."""
        self.descriptors = [Descriptor() for _ in range(NUM_TABLES)]
        self.bump = {(b, t): b for b in range(self.num_banks) for t in range(NUM_TABLES)}

    def set_descriptor(self, table, desc, reset_bump=True):
        """As a full descriptor write; writing the overflow fields resets the
        table's pointers in every bank."""
        self.descriptors[table] = desc.copy()
        if reset_bump:
            for bank in range(self.num_banks):
                self.bump[(bank, table)] = desc.bump_start(bank, self.num_banks)

    def bump_pointer(self, bank, table):
        """As BUMP reads it. A pointer that has passed the top of the line
        address space is held past it here, so it stays exhausted, but reads
        back modulo 2**34."""
        return self.bump[(bank, table)] & LINE_ADDR_MASK

    def set_bump_pointer(self, bank, table, line):
        base = line & ~(self.num_banks - 1) & LINE_ADDR_MASK
        self.bump[(bank, table)] = base | bank

    def head(self, table, key):
        return self.descriptors[table].head(key)

    def bank_of(self, line):
        return line % self.num_banks

    # operations
    def hash_effect(self, opcode, table, key, value=0):
        desc = self.descriptors[table]
        bank = self.bank_of(desc.head(key & desc.key_mask()))
        return hash_effect(self.lines.read, desc, opcode, key, value,
                           self.bump[(bank, table)], self.num_banks)

    def hash_op(self, opcode, table, key, value=0):
        effect = self.hash_effect(opcode, table, key, value)
        self.commit(effect, table, key)
        return effect.response

    def atomic(self, addr, op, operand, compare=0):
        effect = atomic_effect(self.lines.read, addr, op, operand, compare)
        self.commit(effect)
        return effect.response

    def commit(self, effect, table=None, key=None):
        for line, (value, poison) in effect.writes.items():
            self.lines.write(line, value, poison)
        if effect.bump is not None:
            desc = self.descriptors[table]
            bank = self.bank_of(desc.head(key & desc.key_mask()))
            self.bump[(bank, table)] = effect.bump
        if effect.log is not None:
            self.log.append(effect.log)

    # table images
    def read_bucket(self, table, line):
        value, poison = self.lines.read(line)
        if poison:
            return None
        return Bucket.parse(value, self.descriptors[table].key16)

    def write_bucket(self, line, bucket):
        self.lines.write(line, bucket.value(), 0)

    def clear_heads(self, table):
        """Writes every head bucket of the table empty."""
        desc = self.descriptors[table]
        for index in range(desc.buckets):
            self.write_bucket(desc.head_of_index(index), Bucket(desc.key16))

    def allocate(self, table, bank):
        """Takes the bank's next overflow line as the hardware would, or None."""
        desc = self.descriptors[table]
        line = self.bump[(bank, table)]
        if line >= desc.region_end():
            return None
        self.bump[(bank, table)] = line + self.num_banks
        return line

    def build_chain(self, table, head, entries_per_bucket, version=0):
        """Writes a chain from the head: entries_per_bucket is a list, one per
        bucket, of [(key, payload), ...]. Overflow buckets are taken from the
        head bank's pointer. Returns the chain's lines."""
        desc = self.descriptors[table]
        lines = [head]
        for _ in entries_per_bucket[1:]:
            line = self.allocate(table, self.bank_of(head))
            if line is None:
                raise ValueError(f"table {table} has no overflow line left in bank "
                                 f"{self.bank_of(head)}")
            lines.append(line)
        for depth, entries in enumerate(entries_per_bucket):
            if len(entries) > desc.slots:
                raise ValueError(f"{len(entries)} entries for a bucket of {desc.slots} slots")
            bucket = Bucket(desc.key16, version=version)
            for slot, (key, payload) in enumerate(entries):
                bucket.slots[slot] = (key & desc.key_mask(), payload & WORD_MASK)
                bucket.occupancy |= 1 << slot
            if depth + 1 < len(lines):
                bucket.next_addr = lines[depth + 1] << 6
            self.write_bucket(lines[depth], bucket)
        return lines

    def fill(self, table, items):
        """Inserts (key, payload) pairs through the model's own Insert, for
        set-ups; returns the responses."""
        return [self.hash_op(OP_INSERT, table, key, payload) for key, payload in items]

    def contents(self, table):
        """{key: (payload, head)} of every key reachable from any head within
        the chain limit, walked as an operation would; poisoned or corrupt
        chains are listed in the second return value."""
        desc = self.descriptors[table]
        found, broken = {}, []
        for index in range(desc.buckets):
            head = desc.head_of_index(index)
            line, depth = head, 0
            while depth < desc.chain_limit:
                value, poison = self.lines.read(line)
                if poison:
                    broken.append(head)
                    break
                bucket = Bucket.parse(value, desc.key16)
                for key, payload in bucket.entries():
                    found.setdefault(key, (payload, head))
                depth += 1
                if bucket.next_addr == 0 or depth == desc.chain_limit:
                    break
                nxt = bucket.next_addr >> 6
                if (bucket.next_addr & 0x3F or not desc.in_overflow(nxt)
                        or nxt % self.num_banks != head % self.num_banks):
                    broken.append(head)
                    break
                line = nxt
        return found, broken

    def chain_lines(self, table, head):
        """Lines of the chain from head within the limit, as far as it is
        readable."""
        desc = self.descriptors[table]
        lines, line = [], head
        for _ in range(desc.chain_limit):
            lines.append(line)
            value, poison = self.lines.read(line)
            if poison:
                break
            bucket = Bucket.parse(value, desc.key16)
            if bucket.next_addr == 0:
                break
            line = bucket.next_addr >> 6
        return lines


class DictLines:
    """Plain line store for tests of the model: unwritten lines read as
    given by default(line)."""

    def __init__(self, default=lambda line: 0):
        self.values = {}
        self.poison = {}
        self.default = default

    def read(self, line):
        if line in self.values:
            return self.values[line], self.poison.get(line, 0)
        return self.default(line), self.poison.get(line, 0)

    def write(self, line, value, poison):
        self.values[line] = value & LINE_MASK
        if poison:
            self.poison[line] = poison
        else:
            self.poison.pop(line, None)


class CardLines:
    """Line view straight onto card memory, for writing table images while
    the cache holds nothing (after reset, before the first access)."""

    def __init__(self, memory):
        self.memory = memory

    def read(self, line):
        return self.memory.peek(line), ALL_WORDS if self.memory.read_fails(line) else 0

    def write(self, line, value, poison):
        self.memory.write(line, value, bool(poison))
