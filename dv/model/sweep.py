# -----------------------------------------------------------------------------
# sweep.py : scope and expected outcome of maintenance sweeps
# -----------------------------------------------------------------------------

from .coherent import E, M, STATE_NAMES
from .registers import MAINT_OP_NAMES, OP_CLEAN, OP_CLEAN_INVALIDATE, OP_INVALIDATE

READ_OPCODES = (0, 1, 2)
LINE_SPACE = 1 << 34


# =============================================================================
# Scope
# =============================================================================
class SweepScope:
    """Lines a sweep covers, as half-open line ranges. A range sweep covers
    [MAINT_START, MAINT_END); a table sweep covers the head buckets and the
    overflow region. Head addresses are taken modulo 2**34, so a bucket
    array that passes the top continues at line 0, while an overflow region
    that passes the top ends there."""

    def __init__(self, ranges, table=None):
        self.ranges = [(first, end) for first, end in ranges if end > first]
        self.table = table

    @classmethod
    def by_range(cls, first_line, end_line):
        return cls([(first_line, end_line)])

    @classmethod
    def by_table(cls, table, desc):
        heads_end = desc.base + desc.buckets
        return cls([(desc.base, min(heads_end, LINE_SPACE)),
                    (0, heads_end - LINE_SPACE),
                    (desc.ovf_base, min(desc.ovf_base + desc.ovf_lines, LINE_SPACE))], table)

    def __contains__(self, line):
        return any(first <= line < end for first, end in self.ranges)

    def select(self, lines):
        return sorted(line for line in lines if line in self)

    def __repr__(self):
        text = ", ".join(f"[{first:#x}, {end:#x})" for first, end in self.ranges)
        return f"table {self.table}: {text}" if self.table is not None else text


# =============================================================================
# Expected outcome of one sweep
# =============================================================================
class SweepCheck:
    """Takes a picture of the coherent model when START is written and
    judges the state at DONE.

    Clean and clean-invalidate: memory holds, for every line in scope, the
    line's value at the start or a later one. Invalidate and
    clean-invalidate: no L1 holds a line in scope unless it requested the
    line again after the start, or its request was still waiting at the
    start with no fill of the line in flight. Clean: no L1 that held a line in scope in
    E or M at the start still holds it so without a new request. Invalidate
    drops dirty data, so the model's value of each line in scope that was
    not requested again falls back to memory."""

    def __init__(self, op, scope, model, bfms, cycle, pinned=(), slack=0, fills=()):
        self.op = op
        self.scope = scope
        self.model = model
        self.bfms = bfms
        self.start_cycle = cycle
        # requests accepted this many cycles before START may still reach
        # their bank after the sweep has passed the line
        self.slack = slack
        # lines with a memory read outstanding at START: their fills are in
        # flight, and the sweep must handle them
        self.fills = frozenset(fills)
        self.pinned = set(pinned)
        self.before = {line: value for line, value in model.values.items() if line in scope}
        self.later = {}
        self.unique_at_start = {(bfm.port, line) for bfm in bfms
                                for line, entry in bfm.lines.items()
                                if line in scope and entry[0] in (E, M)}
        self.held_at_start = {(bfm.port, line) for bfm in bfms for line in bfm.lines
                              if line in scope}
        model.watchers.append(self._stored)
        self.done_cycle = None

    @property
    def name(self):
        return MAINT_OP_NAMES[self.op]

    def _stored(self, line, value):
        if line in self.scope and self.done_cycle is None:
            self.later.setdefault(line, []).append(value)

    def requested_again(self, bfm, line):
        """A request accepted after START, or one still waiting at START
        without a fill in flight, may meet the line before or after the
        sweep passes it."""
        for request in bfm.completed:
            if request.line != line or request.opcode not in READ_OPCODES:
                continue
            if request.accept_cycle >= self.start_cycle - self.slack:
                return True
            if request.done_cycle >= self.start_cycle and line not in self.fills:
                return True
        return False

    def abandon(self, cycle):
        """The sweep was cut short by a reset."""
        self.done_cycle = cycle
        if self._stored in self.model.watchers:
            self.model.watchers.remove(self._stored)

    def finish(self, memory, cycle):
        """Returns the list of differences from the specified outcome."""
        self.abandon(cycle)
        faults = []
        if self.op in (OP_CLEAN, OP_CLEAN_INVALIDATE):
            for line, value in sorted(self.before.items()):
                held = memory.peek(line)
                if held != value and held not in self.later.get(line, ()):
                    faults.append(f"line {line:#x}: memory does not hold the value written "
                                  f"before the {self.name} started")
        if self.op in (OP_INVALIDATE, OP_CLEAN_INVALIDATE):
            for bfm in self.bfms:
                for line in self.scope.select(bfm.lines):
                    if not self.requested_again(bfm, line):
                        faults.append(f"line {line:#x}: port {bfm.port} still holds it "
                                      f"{STATE_NAMES[bfm.state(line)]} after the {self.name}")
        if self.op == OP_CLEAN:
            for port, line in sorted(self.unique_at_start):
                bfm = self.bfms[port]
                if bfm.state(line) in (E, M) and not self.requested_again(bfm, line):
                    faults.append(f"line {line:#x}: port {port} held it unique at the start "
                                  f"and still holds it {STATE_NAMES[bfm.state(line)]}")
        if self.op == OP_INVALIDATE:
            self.drop_values()
        return faults

    def drop_values(self):
        """Invalidate loses dirty data. A pinned line stays cached with its
        data, and a line some L1 requested again keeps the model's value."""
        again = {line for bfm in self.bfms for line in self.before
                 if self.requested_again(bfm, line)}
        for line in list(self.before):
            if line in self.pinned or line in again or line in self.later:
                continue
            self.model.values.pop(line, None)
