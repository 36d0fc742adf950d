# -----------------------------------------------------------------------------
# coherent.py : coherent line memory and L1 MESI states
# -----------------------------------------------------------------------------

import hashlib

LINE_BYTES = 64
BEAT_BITS = 256
BEAT_MASK = (1 << BEAT_BITS) - 1
LINE_MASK = (1 << (2 * BEAT_BITS)) - 1
WORD_MASK = (1 << 64) - 1

I, S, E, M = 0, 1, 2, 3
STATE_NAMES = "ISEM"


class ModelError(AssertionError):
    pass


def initial_value(line):
    digest = hashlib.blake2b(line.to_bytes(8, "little"), digest_size=64).digest()
    return int.from_bytes(digest, "little")


def split_beats(value):
    return [value & BEAT_MASK, (value >> BEAT_BITS) & BEAT_MASK]


def join_beats(beats):
    return (beats[0] & BEAT_MASK) | ((beats[1] & BEAT_MASK) << BEAT_BITS)


def set_word(value, index, word):
    shift = 64 * index
    return (value & ~(WORD_MASK << shift) & LINE_MASK) | ((word & WORD_MASK) << shift)


# =============================================================================
# Card memory
# =============================================================================
class CardMemory:
    """Sparse line store shared by both memory masters.

    Lines never written read as a fixed pattern of their address. Lines in
    error_lines always answer a read with an error, and a line written with
    poison answers reads with an error until it is written clean.
    """

    def __init__(self):
        self.lines = {}
        self.poisoned = set()
        self.error_lines = set()
        # lines whose write-back may carry poison from a corrupted data array
        self.poison_expected = set()

    def peek(self, line):
        value = self.lines.get(line)
        return initial_value(line) if value is None else value

    def read_fails(self, line):
        return line in self.error_lines or line in self.poisoned

    def write(self, line, value, poison):
        self.lines[line] = value & LINE_MASK
        if poison:
            self.poisoned.add(line)
        else:
            self.poisoned.discard(line)


# =============================================================================
# Coherent line memory
# =============================================================================
class CoherentModel:
    """Value of every line as its latest write in the global order, and the
    MESI state that every L1 holds.

    The value of a line that no L1 has written since the last reset is the
    card memory's. The single-writer rule is checked on every state change.
    """

    def __init__(self, num_ports, memory):
        self.num_ports = num_ports
        self.memory = memory
        self.values = {}
        self.states = {}
        self.errors = []
        self.stores = 0
        self.watchers = []

    # values
    def value(self, line):
        value = self.values.get(line)
        return self.memory.peek(line) if value is None else value

    def poisoned(self, line):
        return line not in self.values and self.memory.read_fails(line)

    def store(self, port, line, word_index, word):
        if self.state(port, line) not in (E, M):
            self.fail(f"port {port} stores to line {line:#x} held "
                      f"{STATE_NAMES[self.state(port, line)]}")
        self.values[line] = set_word(self.value(line), word_index, word)
        self.stores += 1
        for watcher in self.watchers:
            watcher(line, self.values[line])
        return self.values[line]

    # states
    def state(self, port, line):
        return self.states.get(line, {}).get(port, I)

    def holders(self, line, exclude=None):
        return {p: s for p, s in self.states.get(line, {}).items()
                if s != I and p != exclude}

    def set_state(self, port, line, state, cycle=None):
        per_line = self.states.setdefault(line, {})
        if state == I:
            per_line.pop(port, None)
            if not per_line:
                del self.states[line]
            return
        per_line[port] = state
        others = self.holders(line, exclude=port)
        if state in (E, M) and others:
            self.fail(self._holders_text(line, cycle, "writer beside other holders"))
        elif any(s in (E, M) for s in others.values()):
            self.fail(self._holders_text(line, cycle, "reader beside a writer"))

    def _holders_text(self, line, cycle, what):
        held = ", ".join(f"port {p}: {STATE_NAMES[s]}"
                         for p, s in sorted(self.states.get(line, {}).items()))
        when = "" if cycle is None else f" at cycle {cycle}"
        return f"{what} on line {line:#x}{when} ({held})"

    # data checks
    def check_read(self, port, line, value, poison_words, cycle=None, since=None,
                   exclusive=False):
        when = "" if cycle is None else f" at cycle {cycle}"
        if self.poisoned(line):
            if poison_words != 0xFF:
                self.fail(f"port {port} read poisoned line {line:#x}{when} "
                          f"with poison bits {poison_words:#04x}, expected 0xff")
            return
        if poison_words:
            self.fail(f"port {port} read line {line:#x}{when} with poison bits "
                      f"{poison_words:#04x}, expected none")
        expected = self.value(line)
        if value != expected:
            self.fail(f"port {port} read line {line:#x}{when}: "
                      f"expected {expected:#0130x}, seen {value:#0130x}")

    # reset: L1s and cache are empty, memory keeps what was written back
    def reset(self):
        self.values.clear()
        self.states.clear()

    def fail(self, message):
        self.errors.append(message)
        raise ModelError(message)
