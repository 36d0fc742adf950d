# -----------------------------------------------------------------------------
# registers.py : APB register map, reset values and access rules
# -----------------------------------------------------------------------------

RO, RW, W1C, WC, WO = "RO", "RW", "W1C", "WC", "WO"

NUM_TABLES = 16
NUM_CLASSES = 4
NUM_CODES = 19
LOG_DEPTH = 16
REQ_CREDITS = 4

ADDR_LO_MASK = 0xFFFF_FFC0
ADDR_HI_MASK = 0x0000_00FF

# =============================================================================
# Offsets
# =============================================================================
ID = 0x0000
VERSION = 0x0004
BUILD0 = 0x0008
BUILD1 = 0x000C
STATUS = 0x0010
PART_MASK_BASE = 0x0300
REQ_CLASS0 = 0x0310
REQ_CLASS1 = 0x0314
QUOTA_BASE = 0x0340
PF_CTRL = 0x0380
MAINT_CTRL = 0x0400
MAINT_STATUS = 0x0404
MAINT_START_LO = 0x0408
MAINT_START_HI = 0x040C
MAINT_END_LO = 0x0410
MAINT_END_HI = 0x0414
MAINT_PINNED_COUNT = 0x0418
MAINT_PINNED_ADDR_LO = 0x041C
MAINT_PINNED_ADDR_HI = 0x0420
RAS_INJECT = 0x0430
ERR_COUNT_BASE = 0x0500
ERR_LOG_STATUS = 0x0600
ERR_LOG_OVERFLOW = 0x0604
ERR_LOG_CODE = 0x0608
ERR_LOG_INFO = 0x060C
ERR_LOG_ADDR_LO = 0x0610
ERR_LOG_ADDR_HI = 0x0614
ERR_LOG_POP = 0x0618
IRQ_STATUS = 0x0700
IRQ_ENABLE = 0x0704

DESC_FIELDS = {"DESC_CTRL": (0x00, 0x0000_1F33), "BASE_LO": (0x04, ADDR_LO_MASK),
               "BASE_HI": (0x08, ADDR_HI_MASK), "OVF_BASE_LO": (0x0C, ADDR_LO_MASK),
               "OVF_BASE_HI": (0x10, ADDR_HI_MASK), "OVF_LINES_LO": (0x14, 0xFFFF_FFFF),
               "OVF_LINES_HI": (0x18, 0x0000_0003)}

DESC_ENABLE = 0x1
DESC_KEY16 = 0x2
DESC_CHAIN_SHIFT = 4
DESC_LOG2_SHIFT = 8


def desc(table, field):
    return 0x0100 + 0x20 * table + DESC_FIELDS[field][0]


def part_mask(cls):
    return PART_MASK_BASE + 4 * cls


def quota(port):
    return QUOTA_BASE + 4 * port


def err_count(code):
    return ERR_COUNT_BASE + 4 * code


def bump_lo(bank, table):
    return 0x1000 + 0x100 * bank + 0x10 * table


def bump_hi(bank, table):
    return 0x1004 + 0x100 * bank + 0x10 * table


# =============================================================================
# Error codes, units and interrupt bits
# =============================================================================
DUP_ID, NO_CREDIT, BAD_OPCODE, TABLE_DISABLED, MISALIGNED = 1, 2, 3, 4, 5
MEM_READ, MEM_WRITE = 6, 7
DATA_CORRECTED, DATA_UNCORR, TAG_PARITY, TAG_UNCORR = 8, 9, 10, 11
STATE_CORRECTED, STATE_UNCORR, UNPIN_UNPINNED, QUOTA_UNDERFLOW = 12, 13, 14, 15
CORRUPT_CHAIN, IO_FIXED_BURST, PART_WIDENED, PINNED_IN_SWEEP = 16, 17, 18, 19

UNIT_HOST = 16
UNIT_MEMORY = 17
UNIT_BANK0 = 24

IRQ_UNCORRECTED = 1 << 0
IRQ_CORRECTED = 1 << 1
IRQ_PROTOCOL = 1 << 2
IRQ_MEMORY = 1 << 3
IRQ_TABLE = 1 << 4
IRQ_HOST = 1 << 5
IRQ_LOG_OVERFLOW = 1 << 6
IRQ_MAINT_DONE = 1 << 7

STATUS_BIT = {
    DUP_ID: IRQ_PROTOCOL, NO_CREDIT: IRQ_PROTOCOL, BAD_OPCODE: IRQ_PROTOCOL,
    TABLE_DISABLED: IRQ_PROTOCOL, MISALIGNED: IRQ_PROTOCOL,
    MEM_READ: IRQ_MEMORY, MEM_WRITE: IRQ_MEMORY,
    DATA_CORRECTED: IRQ_CORRECTED, DATA_UNCORR: IRQ_UNCORRECTED,
    TAG_PARITY: IRQ_CORRECTED, TAG_UNCORR: IRQ_UNCORRECTED,
    STATE_CORRECTED: IRQ_CORRECTED, STATE_UNCORR: IRQ_UNCORRECTED,
    UNPIN_UNPINNED: IRQ_PROTOCOL, QUOTA_UNDERFLOW: IRQ_PROTOCOL,
    CORRUPT_CHAIN: IRQ_TABLE, IO_FIXED_BURST: IRQ_HOST,
    PART_WIDENED: 0, PINNED_IN_SWEEP: 0,
}

LOG_CODE_VALID = 1 << 31


# =============================================================================
# Maintenance and injection fields
# =============================================================================
MAINT_START = 1 << 0
MAINT_OP_SHIFT = 4
MAINT_BY_TABLE = 1 << 8
MAINT_TABLE_SHIFT = 12

OP_NONE, OP_CLEAN, OP_INVALIDATE, OP_CLEAN_INVALIDATE = 0, 1, 2, 3
MAINT_OP_NAMES = ("none", "clean", "invalidate", "clean-invalidate")

MAINT_BUSY = 1 << 0
MAINT_DONE = 1 << 1
PINNED_ADDR_VALID = 1 << 31

INJECT_ARM = 1 << 0
INJECT_TARGET_SHIFT = 4
INJECT_DOUBLE = 1 << 8
INJECT_BANK_SHIFT = 12

TARGET_DATA, TARGET_TAG, TARGET_STATE = 0, 1, 2
TARGET_NAMES = ("data", "tag", "state")


def maint_ctrl(op, table=None, start=True):
    value = op << MAINT_OP_SHIFT | (MAINT_START if start else 0)
    if table is not None:
        value |= MAINT_BY_TABLE | table << MAINT_TABLE_SHIFT
    return value


def ras_inject(target, bank, double=False, arm=True):
    return (target << INJECT_TARGET_SHIFT | bank << INJECT_BANK_SHIFT
            | (INJECT_DOUBLE if double else 0) | (INJECT_ARM if arm else 0))


# =============================================================================
# Registers of one build
# =============================================================================
class Register:
    def __init__(self, name, offset, access, reset=0, mask=0, fixed_mask=0, fixed=0,
                 action_mask=0):
        self.name = name
        self.offset = offset
        self.access = access
        self.reset = reset
        self.mask = mask
        # bits that read a constant and ignore writes (bank bits of a bump pointer)
        self.fixed_mask = fixed_mask
        self.fixed = fixed
        # bits that start an action when written as 1 (a sweep, an injection)
        self.action_mask = action_mask

    def quiet(self, value):
        """value with the bits that would start an action cleared."""
        return value & ~self.action_mask

    def read_back(self, written):
        """Value read after a write of written over the reset value."""
        if self.access != RW:
            return self.reset
        return (written & self.mask & ~self.fixed_mask) | self.fixed

    def __repr__(self):
        return f"{self.name}@{self.offset:#06x}"


class RegisterMap:
    """Every register of the map for one build, and the rule for addresses
    that answer PSLVERR."""

    def __init__(self, params):
        self.params = params
        self.registers = {}
        p = params
        ways_mask = (1 << p.ways) - 1
        self.add("ID", ID, RO, 0x49564C32)
        self.add("VERSION", VERSION, RO, 0x00010000)
        self.add("BUILD0", BUILD0, RO, p.ports | p.banks << 8 | p.ways << 16 | p.mshrs << 24)
        self.add("BUILD1", BUILD1, RO, p.sets | REQ_CREDITS << 16 | NUM_TABLES << 24)
        self.add("STATUS", STATUS, RO, 1)
        for t in range(NUM_TABLES):
            for field, (_, mask) in DESC_FIELDS.items():
                self.add(f"{field}({t})", desc(t, field), RW, 0, mask)
        for c in range(NUM_CLASSES):
            self.add(f"PART_MASK({c})", part_mask(c), RW, ways_mask, ways_mask)
        self.add("REQ_CLASS0", REQ_CLASS0, RW, 0, (1 << (2 * p.ports)) - 1)
        self.add("REQ_CLASS1", REQ_CLASS1, RW, 0, 0xF)
        for port in range(p.ports):
            self.add(f"QUOTA({port})", quota(port), RW, 0, 0xFFFF)
        self.add("PF_CTRL", PF_CTRL, RW, 0, 0xF1)
        self.add("MAINT_CTRL", MAINT_CTRL, RW, 0, 0xF130, action_mask=MAINT_START)
        self.add("MAINT_STATUS", MAINT_STATUS, W1C, 0)
        self.add("MAINT_START_LO", MAINT_START_LO, RW, 0, ADDR_LO_MASK)
        self.add("MAINT_START_HI", MAINT_START_HI, RW, 0, ADDR_HI_MASK)
        self.add("MAINT_END_LO", MAINT_END_LO, RW, 0, ADDR_LO_MASK)
        self.add("MAINT_END_HI", MAINT_END_HI, RW, 0, ADDR_HI_MASK)
        self.add("MAINT_PINNED_COUNT", MAINT_PINNED_COUNT, RO, 0)
        self.add("MAINT_PINNED_ADDR_LO", MAINT_PINNED_ADDR_LO, RO, 0)
        self.add("MAINT_PINNED_ADDR_HI", MAINT_PINNED_ADDR_HI, RO, 0)
        self.add("RAS_INJECT", RAS_INJECT, RW, 0, 0x7131, action_mask=INJECT_ARM)
        for code in range(1, NUM_CODES + 1):
            self.add(f"ERR_COUNT({code})", err_count(code), WC, 0)
        self.add("ERR_LOG_STATUS", ERR_LOG_STATUS, RO, 0)
        self.add("ERR_LOG_OVERFLOW", ERR_LOG_OVERFLOW, WC, 0)
        self.add("ERR_LOG_CODE", ERR_LOG_CODE, RO, 0)
        self.add("ERR_LOG_INFO", ERR_LOG_INFO, RO, 0)
        self.add("ERR_LOG_ADDR_LO", ERR_LOG_ADDR_LO, RO, 0)
        self.add("ERR_LOG_ADDR_HI", ERR_LOG_ADDR_HI, RO, 0)
        self.add("ERR_LOG_POP", ERR_LOG_POP, WO, 0)
        self.add("IRQ_STATUS", IRQ_STATUS, W1C, 0)
        self.add("IRQ_ENABLE", IRQ_ENABLE, RW, 0, 0xFF)
        bank_field = ((1 << p.bank_bits) - 1) << 6
        for b in range(p.banks):
            for t in range(NUM_TABLES):
                self.add(f"BUMP_LO({b},{t})", bump_lo(b, t), RW, 0x40 * b, ADDR_LO_MASK,
                         fixed_mask=bank_field, fixed=b << 6)
                self.add(f"BUMP_HI({b},{t})", bump_hi(b, t), RW, 0, ADDR_HI_MASK)

    def add(self, name, offset, access, reset=0, mask=0, fixed_mask=0, fixed=0, action_mask=0):
        self.registers[offset] = Register(name, offset, access, reset, mask, fixed_mask, fixed,
                                          action_mask)

    def __getitem__(self, offset):
        return self.registers[offset]

    def __iter__(self):
        return iter(sorted(self.registers.values(), key=lambda r: r.offset))

    def by_access(self, access):
        return [r for r in self if r.access == access]

    def errors(self, offset, strobe=0xF, write=False):
        """True when a transfer to offset must answer PSLVERR."""
        if offset & 0x3:
            return True
        if write and strobe != 0xF:
            return True
        return offset not in self.registers

    def absent_instances(self):
        """Offsets that exist in the map only for ports or banks that this
        build does not have."""
        p = self.params
        offsets = [quota(port) for port in range(p.ports, 16)]
        for b in range(p.banks, 8):
            for t in range(NUM_TABLES):
                offsets += [bump_lo(b, t), bump_hi(b, t)]
        return offsets

    def unmapped(self):
        """Aligned offsets between or after registers that are not in the map."""
        holes = [0x0014, 0x00FC, 0x011C, 0x02FC, 0x0318, 0x033C, 0x0384, 0x03FC, 0x0424,
                 0x042C, 0x0434, 0x0500, 0x0550, 0x05FC, 0x061C, 0x06FC, 0x0708, 0x0800,
                 0x0FFC, 0x1008, 0x100C, 0x10F8, 0x1800, 0x2000, 0x8000, 0xFFFC]
        return [h for h in holes if h not in self.registers]

    @staticmethod
    def bump_start(ovf_base_line, bank, banks):
        """Byte address of the lowest line at or above the overflow base that
        the bank holds."""
        line = ovf_base_line + ((bank - ovf_base_line) % banks)
        return (line % (1 << 34)) << 6


def err_log_code(code, unit):
    return LOG_CODE_VALID | (unit & 0x1F) << 8 | (code & 0x1F)


def engine_info(req_id, opcode, atomic_op=0):
    return (req_id & 0x1F) | (opcode & 0xF) << 8 | (atomic_op & 0xF) << 12


# =============================================================================
# Maintenance and injection behaviour
# =============================================================================
class MaintRegisters:
    """Expected MAINT_* reads. START begins a sweep unless one is running,
    clears the pinned-line count and ADDR.VALID, and leaves DONE as it was;
    completion clears BUSY and sets DONE and IRQ_STATUS.MAINT_DONE. The
    address bits keep the last pinned line met until another is met."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.ctrl = 0
        self.busy = False
        self.done = False
        self.pinned_count = 0
        self.pinned_addr = None
        self.last_addr = 0
        self.irq_done = False

    def write_ctrl(self, value):
        """Returns True when the write starts a sweep."""
        self.ctrl = value & 0xF130
        if not value & MAINT_START or self.busy:
            return False
        self.busy = True
        self.pinned_count = 0
        self.pinned_addr = None
        return True

    def write_status(self, value):
        if value & MAINT_DONE:
            self.done = False

    def pinned_met(self, line):
        self.pinned_count = min(self.pinned_count + 1, 0xFFFF_FFFF)
        if self.pinned_addr is None:
            self.pinned_addr = line << 6
            self.last_addr = self.pinned_addr

    def complete(self):
        self.busy = False
        self.done = True
        self.irq_done = True

    def status(self):
        return (MAINT_BUSY if self.busy else 0) | (MAINT_DONE if self.done else 0)

    def addr_lo(self):
        return self.last_addr & ADDR_LO_MASK

    def addr_hi(self):
        valid = PINNED_ADDR_VALID if self.pinned_addr is not None else 0
        return valid | (self.last_addr >> 32) & ADDR_HI_MASK


class InjectRegister:
    """Expected RAS_INJECT reads: the fields as written, ARM until the
    corrupted write has been made."""

    MASK = 0x7131

    def __init__(self):
        self.value = 0

    def write(self, value):
        self.value = value & self.MASK

    def fired(self):
        self.value &= ~INJECT_ARM

    @property
    def armed(self):
        return bool(self.value & INJECT_ARM)

    @property
    def target(self):
        return self.value >> INJECT_TARGET_SHIFT & 0x3

    @property
    def bank(self):
        return self.value >> INJECT_BANK_SHIFT & 0x7

    @property
    def double(self):
        # the tag array always takes a single flip
        return bool(self.value & INJECT_DOUBLE) and self.target != TARGET_TAG


class RegisterFile:
    """Values of the RW registers as software last wrote them, for models
    that read configuration (quotas) at the time a request is accepted."""

    def __init__(self, params):
        self.map = RegisterMap(params)
        self.values = {r.offset: r.reset for r in self.map}

    def write(self, offset, value):
        register = self.map[offset]
        if register.access == RW:
            self.values[offset] = register.read_back(value)

    def read(self, offset):
        return self.values[offset]

    def quota(self, port):
        return self.values[quota(port)] & 0xFFFF

    def reset(self):
        self.values = {r.offset: r.reset for r in self.map}
