# -----------------------------------------------------------------------------
# pin_table.py : pin reference counts, quotas and refusals
# -----------------------------------------------------------------------------

from .hash_table import RES_ERROR, RES_OK, RES_PIN_REFUSED
from .registers import QUOTA_UNDERFLOW, UNPIN_UNPINNED

PIN_NONE = 0
PIN_PINNED = 1
PIN_REFUSED = 2
PIN_STATUS_NAMES = ("NONE", "PINNED", "REFUSED")

TABLE_ENTRIES = 256
COUNT_MAX = 0xFFFF

# refusal causes, in the order the specification lists them
SET_LIMIT = "set limit"
QUOTA = "quota"
TABLE_FULL = "pin table full"
SATURATED = "count saturated"


class PinError(AssertionError):
    pass


class PinOutcome:
    """Answer to one PIN, UNPIN or pin flag: result code, pin status, the
    refusal cause or the error code logged."""

    __slots__ = ("result", "status", "cause", "error")

    def __init__(self, result, status=PIN_NONE, cause=None, error=None):
        self.result = result
        self.status = status
        self.cause = cause
        self.error = error

    def __eq__(self, other):
        return (isinstance(other, PinOutcome) and self.result == other.result
                and self.status == other.status)

    def __repr__(self):
        extra = f", {self.cause}" if self.cause else ""
        extra += f", error code {self.error}" if self.error else ""
        return f"result {self.result} status {PIN_STATUS_NAMES[self.status]}{extra}"


class PinModel:
    """Pin table of every bank as the ports see it. Operations are applied in
    acceptance order. quota(port) gives the engine's QUOTA(p).LIMIT as the
    registers hold it when the request is accepted."""

    def __init__(self, params, quota):
        self.params = params
        self.quota = quota
        self.reset()

    def reset(self):
        self.counts = {}
        self.engine = {}
        self.epochs = {}
        self.pins = 0
        self.unpins = 0
        self.refusals = {SET_LIMIT: 0, QUOTA: 0, TABLE_FULL: 0, SATURATED: 0}

    # -------------------------------------------------------------------------
    # Queries
    # -------------------------------------------------------------------------
    def bank_of(self, line):
        return self.params.bank_of(line)

    def count(self, line):
        return self.counts.get(line, 0)

    def pinned(self, line):
        return line in self.counts

    def epoch(self, line):
        """Number of times the line went from unpinned to pinned."""
        return self.epochs.get(line, 0)

    def engine_count(self, bank, port):
        return self.engine.get((bank, port), 0)

    def entries(self, bank):
        return sum(1 for line in self.counts if self.bank_of(line) == bank)

    def set_pins(self, line):
        bank, set_index = self.bank_of(line), self.params.set_of(line)
        return sum(1 for other in self.counts
                   if self.bank_of(other) == bank and self.params.set_of(other) == set_index)

    def pinned_lines(self):
        return sorted(self.counts)

    def holders(self, bank):
        """Engines with references in the bank, lowest first."""
        return sorted(p for (b, p), n in self.engine.items() if b == bank and n)

    # -------------------------------------------------------------------------
    # Operations
    # -------------------------------------------------------------------------
    def refusal(self, port, line):
        count = self.count(line)
        if count == 0 and self.set_pins(line) >= self.params.ways - 2:
            return SET_LIMIT
        if self.engine_count(self.bank_of(line), port) >= self.quota(port):
            return QUOTA
        if count == 0 and self.entries(self.bank_of(line)) >= TABLE_ENTRIES:
            return TABLE_FULL
        if count >= COUNT_MAX:
            return SATURATED
        return None

    def add_reference(self, port, line):
        """One reference from a PIN or a pin flag; returns the cause when it
        is refused, otherwise None."""
        cause = self.refusal(port, line)
        if cause is not None:
            self.refusals[cause] += 1
            return cause
        if line not in self.counts:
            self.epochs[line] = self.epoch(line) + 1
        self.counts[line] = self.count(line) + 1
        key = (self.bank_of(line), port)
        self.engine[key] = self.engine.get(key, 0) + 1
        self.pins += 1
        return None

    def pin(self, port, line):
        cause = self.add_reference(port, line)
        if cause is not None:
            return PinOutcome(RES_PIN_REFUSED, PIN_REFUSED, cause)
        return PinOutcome(RES_OK, PIN_PINNED)

    def pin_flag(self, port, line):
        """Pin status of a request with the pin flag that completes on line."""
        cause = self.add_reference(port, line)
        return PinOutcome(None, PIN_REFUSED if cause else PIN_PINNED, cause)

    def unpin(self, port, line):
        if not self.pinned(line):
            return PinOutcome(RES_ERROR, error=UNPIN_UNPINNED)
        key = (self.bank_of(line), port)
        if self.engine.get(key, 0) == 0:
            return PinOutcome(RES_ERROR, error=QUOTA_UNDERFLOW)
        self.engine[key] -= 1
        if self.engine[key] == 0:
            del self.engine[key]
        self.counts[line] -= 1
        if self.counts[line] == 0:
            del self.counts[line]
        self.unpins += 1
        return PinOutcome(RES_OK)

    # -------------------------------------------------------------------------
    # End of test
    # -------------------------------------------------------------------------
    def release_plan(self, line):
        """UNPINs, as (port, line), that remove every reference of the line,
        each from an engine that holds a count in the line's bank. Counts of
        other lines of the bank may be spent, so the plan is followed on the
        model as it is sent."""
        bank = self.bank_of(line)
        plan = []
        spent = {}
        for _ in range(self.count(line)):
            port = next((p for p in self.holders(bank)
                         if self.engine_count(bank, p) - spent.get(p, 0) > 0), None)
            if port is None:
                raise PinError(f"line {line:#x} holds references that no engine in bank "
                               f"{bank} can remove")
            spent[port] = spent.get(port, 0) + 1
            plan.append((port, line))
        return plan

    def check_totals(self):
        """Reference counts of lines and engines agree per bank."""
        for bank in range(self.params.banks):
            lines = sum(n for line, n in self.counts.items() if self.bank_of(line) == bank)
            engines = sum(n for (b, _), n in self.engine.items() if b == bank)
            if lines != engines:
                raise PinError(f"bank {bank}: lines hold {lines} references, engines {engines}")
            if self.entries(bank) > TABLE_ENTRIES:
                raise PinError(f"bank {bank}: {self.entries(bank)} pinned lines")
        if sum(self.counts.values()) != self.pins - self.unpins:
            raise PinError("reference count differs from pins minus unpins")
