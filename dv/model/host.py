# -----------------------------------------------------------------------------
# host.py : host bursts, line operations and host-visible line values
# -----------------------------------------------------------------------------

from .coherent import LINE_BYTES, LINE_MASK, CoherentModel, E, M, set_word

FIXED, INCR, WRAP = 0, 1, 2
BURST_NAMES = {FIXED: "FIXED", INCR: "INCR", WRAP: "WRAP"}
LANES = 32
OKAY, SLVERR = 0, 2
FULL_LINE = (1 << LINE_BYTES) - 1
WORDS = LINE_BYTES // 8
ALL_WORDS = (1 << WORDS) - 1


# =============================================================================
# AXI4 burst rules
# =============================================================================
def beat_addresses(addr, beats, size, burst):
    nbytes = 1 << size
    aligned = addr & ~(nbytes - 1)
    if burst == FIXED:
        return [addr] * beats
    if burst == INCR:
        return [addr] + [aligned + k * nbytes for k in range(1, beats)]
    container = beats * nbytes
    base = aligned & ~(container - 1)
    return [base + ((aligned - base + k * nbytes) % container) for k in range(beats)]


def beat_bytes(addr, size):
    """Byte addresses of one beat: from its address to the end of its size."""
    nbytes = 1 << size
    return range(addr, (addr & ~(nbytes - 1)) + nbytes)


def byte_bits(mask):
    bits = 0
    for offset in range(LINE_BYTES):
        if (mask >> offset) & 1:
            bits |= 0xFF << (8 * offset)
    return bits


def word_bits(words):
    bits = 0
    for word in range(WORDS):
        if (words >> word) & 1:
            bits |= ((1 << 64) - 1) << (64 * word)
    return bits


def whole_words(mask):
    words = 0
    for word in range(WORDS):
        if (mask >> (8 * word)) & 0xFF == 0xFF:
            words |= 1 << word
    return words


def words_of(offsets):
    words = 0
    for offset in offsets:
        words |= 1 << (offset // 8)
    return words


def canonical(value, poison):
    """Poisoned words hold no meaning, so they are kept as zero."""
    return value & ~word_bits(poison) & LINE_MASK, poison


# =============================================================================
# Bursts and line operations
# =============================================================================
class LineWrite:
    """The part of one write burst that falls in one line."""

    def __init__(self, burst, line, mask, data):
        self.burst = burst
        self.line = line
        self.mask = mask
        self.bits = byte_bits(mask)
        self.data = data & self.bits
        self.words = whole_words(mask)

    @property
    def key(self):
        return (self.burst.serial, self.line)

    @property
    def axi_id(self):
        return self.burst.axi_id

    def apply(self, world):
        value, poison, applied = world
        value = (value & ~self.bits) | self.data
        value, poison = canonical(value, poison & ~self.words)
        return value, poison, applied | {self.key}

    def __repr__(self):
        return f"{self.burst} line {self.line:#x} mask {self.mask:#018x}"


class HostBurst:
    def __init__(self, serial, write, axi_id, addr, length, size, burst, cycle):
        self.serial = serial
        self.write = write
        self.axi_id = axi_id
        self.addr = addr
        self.length = length
        self.size = size
        self.burst = burst
        self.cycle = cycle
        self.beats = beat_addresses(addr, length, size, burst)
        self.beat_lines = [a // LINE_BYTES for a in self.beats]
        self.lines = list(dict.fromkeys(self.beat_lines))
        self.last_beat = {line: k for k, line in enumerate(self.beat_lines)}
        self.transfers = []
        self.ops = {}
        self.done_cycle = None

    @property
    def fixed(self):
        return self.burst == FIXED

    def complete(self):
        return len(self.transfers) == self.length

    def add_write_beat(self, data, strobe):
        """Takes one write beat and returns the line operations it completes."""
        self.transfers.append((data, strobe))
        k = len(self.transfers) - 1
        if self.fixed:
            return []
        return [self.line_write(line) for line in self.lines if self.last_beat[line] == k]

    def line_write(self, line):
        mask = data = 0
        for k, addr in enumerate(self.beats):
            if self.beat_lines[k] != line:
                continue
            beat_data, strobe = self.transfers[k]
            for byte in beat_bytes(addr, self.size):
                lane = byte % LANES
                if (strobe >> lane) & 1:
                    offset = byte % LINE_BYTES
                    mask |= 1 << offset
                    value = (beat_data >> (8 * lane)) & 0xFF
                    data = (data & ~(0xFF << (8 * offset))) | (value << (8 * offset))
        op = LineWrite(self, line, mask, data)
        self.ops[line] = op
        return op

    def read_groups(self):
        """Runs of consecutive beats in one line, each with its beat numbers."""
        groups = []
        for k, line in enumerate(self.beat_lines):
            if groups and groups[-1][0] == line:
                groups[-1][1].append(k)
            else:
                groups.append((line, [k]))
        return groups

    def __repr__(self):
        kind = BURST_NAMES.get(self.burst, f"burst {self.burst}")
        return (f"{'write' if self.write else 'read'} id {self.axi_id} addr {self.addr:#x} "
                f"len {self.length} size {self.size} {kind}")


# =============================================================================
# Possible values of one line
# =============================================================================
class LineWorlds:
    """Every (value, poison, applied writes) that the line can hold, given
    the host writes still in flight. A write in flight may take effect at
    any time, but after every earlier write of its AXI ID to the line, and
    never while an L1 holds the line E or M (frozen). The log keeps, from
    each change on, the values that could be read."""

    def __init__(self, value, poison):
        value, poison = canonical(value, poison)
        self.worlds = {(value, poison, frozenset())}
        self.pending = []
        self.log = [(-1, frozenset({(value, poison)}))]

    def allowed(self, write, applied):
        return all(other.key in applied for other in self.pending
                   if other.axi_id == write.axi_id and other.burst.serial < write.burst.serial)

    def closure(self, frozen=False):
        if frozen:
            return set(self.worlds)
        seen = set(self.worlds)
        frontier = list(self.worlds)
        while frontier:
            world = frontier.pop()
            for write in self.pending:
                if write.key in world[2] or not self.allowed(write, world[2]):
                    continue
                new = write.apply(world)
                if new not in seen:
                    seen.add(new)
                    frontier.append(new)
        return seen

    def observable(self, frozen=False):
        return frozenset((value, poison) for value, poison, _ in self.closure(frozen))

    def record(self, cycle, frozen=False):
        self.log.append((cycle, self.observable(frozen)))

    def possible(self, since, until):
        start = 0
        for index, (cycle, _) in enumerate(self.log):
            if cycle <= since:
                start = index
        values = set()
        for cycle, observed in self.log[start:]:
            if cycle > until:
                break
            values |= observed
        return values

    def values(self):
        return {(value, poison) for value, poison, _ in self.worlds}


def engine_match(candidate, value, poison_words):
    expected, poison = candidate
    if poison != poison_words:
        return False
    return value & ~word_bits(poison) & LINE_MASK == expected


# =============================================================================
# Coherent model with the host port
# =============================================================================
class HostCoherentModel(CoherentModel):
    """The coherent model, with lines that the host has touched kept as
    LineWorlds. Other lines follow the base model unchanged."""

    def __init__(self, num_ports, memory):
        super().__init__(num_ports, memory)
        self.host_lines = {}
        self.retired = 0
        self.now = 0

    def line_worlds(self, line):
        worlds = self.host_lines.get(line)
        if worlds is None:
            poison = ALL_WORDS if super().poisoned(line) else 0
            worlds = LineWorlds(super().value(line), poison)
            self.host_lines[line] = worlds
        return worlds

    def reset(self):
        super().reset()
        self.host_lines.clear()

    def frozen(self, line):
        return any(state in (E, M) for state in self.holders(line).values())

    def set_state(self, port, line, state, cycle=None):
        super().set_state(port, line, state, cycle)
        worlds = self.host_lines.get(line)
        if worlds is not None:
            worlds.record(self.now, self.frozen(line))

    # -------------------------------------------------------------------------
    # Values as the base model sees them
    # -------------------------------------------------------------------------
    def value(self, line):
        worlds = self.host_lines.get(line)
        if worlds is None:
            return super().value(line)
        values = worlds.values()
        if len(values) != 1:
            self.fail(f"line {line:#x} has {len(values)} possible values where one was needed")
        return next(iter(values))[0]

    def poison_of(self, line):
        worlds = self.host_lines.get(line)
        if worlds is None:
            return ALL_WORDS if super().poisoned(line) else 0
        poisons = {poison for _, poison in worlds.values()}
        return poisons.pop() if len(poisons) == 1 else None

    def poisoned(self, line):
        worlds = self.host_lines.get(line)
        if worlds is None:
            return super().poisoned(line)
        return any(poison for _, poison in worlds.values())

    # -------------------------------------------------------------------------
    # Engine events
    # -------------------------------------------------------------------------
    def store(self, port, line, word_index, word):
        worlds = self.host_lines.get(line)
        if worlds is None:
            return super().store(port, line, word_index, word)
        if self.state(port, line) not in (E, M):
            self.fail(f"port {port} stores to line {line:#x} while not its owner")
        worlds.worlds = {(set_word(value, word_index, word), poison, applied)
                         for value, poison, applied in worlds.worlds}
        worlds.record(self.now, frozen=True)
        self.stores += 1
        return self.value(line)

    def check_read(self, port, line, value, poison_words, cycle=None, since=None,
                   exclusive=False):
        worlds = self.host_lines.get(line)
        if worlds is None:
            return super().check_read(port, line, value, poison_words, cycle)
        when = "" if cycle is None else f" at cycle {cycle}"
        if exclusive:
            kept = {w for w in worlds.closure() if engine_match(w[:2], value, poison_words)}
            if not kept:
                self.fail(f"port {port} was granted line {line:#x}{when} with "
                          f"{self._text(value, poison_words)}, which no order of the host "
                          f"writes gives; possible: {self._choices(worlds.observable())}")
            worlds.worlds = kept
            worlds.record(self.now, self.frozen(line))
            return
        end = self.now if cycle is None else cycle
        start = end if since is None else since
        possible = worlds.possible(start, end)
        if not any(engine_match(c, value, poison_words) for c in possible):
            self.fail(f"port {port} read line {line:#x}{when} with "
                      f"{self._text(value, poison_words)}; possible: {self._choices(possible)}")

    # -------------------------------------------------------------------------
    # Host events
    # -------------------------------------------------------------------------
    def host_write_arrived(self, op, cycle):
        worlds = self.line_worlds(op.line)
        worlds.pending.append(op)
        worlds.record(cycle, self.frozen(op.line))

    def host_write_done(self, op, cycle):
        """The write response of op's burst has been sent, so op must have
        taken effect."""
        worlds = self.line_worlds(op.line)
        kept = set()
        for value, poison, applied in worlds.closure(self.frozen(op.line)):
            if op.key in applied:
                kept.add((value, poison, applied - {op.key}))
        worlds.pending.remove(op)
        if not kept:
            self.fail(f"write response of {op} at cycle {cycle}, but the write has not taken "
                      f"effect: an L1 holds the line exclusive since a grant without it")
        worlds.worlds = kept
        worlds.record(cycle, self.frozen(op.line))
        self.retired += 1

    def host_write_dropped(self, op):
        """A write lost in a reset: nothing more is known of it."""
        worlds = self.host_lines.get(op.line)
        if worlds is not None and op in worlds.pending:
            worlds.pending.remove(op)

    def memory_fill(self, line):
        """A fill from a failing memory read poisons every word. A write in
        flight may already have taken effect and been written back before
        the read, so the fill starts from every world of the closure and
        keeps the writes each has applied."""
        worlds = self.host_lines.get(line)
        if worlds is None or not self.memory.read_fails(line):
            return
        worlds.worlds = {(0, ALL_WORDS, applied)
                         for _, _, applied in worlds.closure(self.frozen(line))}
        worlds.record(self.now, self.frozen(line))

    def host_read_possible(self, line, since, until):
        return self.line_worlds(line).possible(since, until)

    # -------------------------------------------------------------------------
    # Messages
    # -------------------------------------------------------------------------
    @staticmethod
    def _text(value, poison):
        return f"value {value:#0130x} poison {poison:#04x}"

    def _choices(self, candidates, limit=3):
        items = sorted(candidates)
        text = "; ".join(self._text(v, p) for v, p in items[:limit])
        return text + (f" and {len(items) - limit} more" if len(items) > limit else "")
