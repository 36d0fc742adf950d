# -----------------------------------------------------------------------------
# port_order.py : one order for all chains, with port issue order
# -----------------------------------------------------------------------------

from .linearize import HASH, STORE, check_acceptance_order


class Placement:
    __slots__ = ("op", "cycle", "cause", "reason")

    def __init__(self, op, cycle, cause, reason):
        self.op = op
        self.cycle = cycle
        self.cause = cause
        self.reason = reason


class PortOrderWitness:
    """Joins the partitions of a Linearizer into one serial order over every
    chain and line, for histories in which each partition must take effect in
    acceptance order (chains of one bucket, every request on the head, an L1
    store placed right after the grant of its line).

    Each operation is placed at the earliest cycle that its acceptance, the
    operation before it in its partition and the previous hash operation of
    its port allow, and a store at the cycle it was made. Those placements
    form an order that keeps every partition's acceptance order, each port's
    issue order and every interval exactly when no operation is placed after
    its response (a store after its own cycle). Every step only delays, so a
    placement past the response means that no such order exists."""

    def __init__(self, linearizer):
        self.linearizer = linearizer
        self.placed = {}

    def faults(self, history, final, limit=4):
        faults = []
        parts = self.linearizer.partitions(history)
        partition_of = {}
        for key, part in parts.items():
            mismatch = check_acceptance_order(self.linearizer, part, final)
            if mismatch is not None:
                faults.append(f"{part} does not fit acceptance order: {mismatch}")
            for op in part.ops:
                partition_of[op.seq] = key
        faults += self._response_order(history)

        # earliest placements
        last_in_partition, last_hash = {}, {}
        late = []
        for op in sorted(history.ops, key=lambda o: o.order):
            place = Placement(op, op.accept, None, "acceptance")
            before = last_in_partition.get(partition_of[op.seq])
            if before is not None and self.placed[before.seq].cycle > place.cycle:
                place = Placement(op, self.placed[before.seq].cycle, before, "line order")
            if op.kind == HASH:
                older = last_hash.get(op.port)
                if older is not None and self.placed[older.seq].cycle > place.cycle:
                    place = Placement(op, self.placed[older.seq].cycle, older, "issue order")
                last_hash[op.port] = op
            self.placed[op.seq] = place
            last_in_partition[partition_of[op.seq]] = op
            if place.cycle > op.done:
                late.append(place)

        for place in late[:limit]:
            faults.append(self.explain(place))
        if len(late) > limit:
            faults.append(f"and {len(late) - limit} more operations placed after their "
                          f"response")
        return faults

    def _response_order(self, history):
        faults = []
        last = {}
        for op in sorted((o for o in history.ops if o.kind == HASH), key=lambda o: o.order):
            older = last.get(op.port)
            if older is not None and op.done <= older.done:
                faults.append(f"port {op.port}: response of {op.describe()} delivered before "
                              f"that of the older {older.describe()}")
            last[op.port] = op
        return faults

    def explain(self, place):
        what = "made" if place.op.kind == STORE else "answered"
        lines = [f"{place.op.describe()} cannot take effect by cycle {place.op.done}, when it "
                 f"was {what}; the earliest cycle is {place.cycle}:"]
        step = place
        while step.cause is not None:
            lines.append(f"  after {step.cause.describe()} ({step.reason})")
            step = self.placed[step.cause.seq]
        lines.append(f"  which takes effect at cycle {step.cycle}, "
                     f"{'its own cycle' if step.op.kind == STORE else 'its acceptance'}")
        return "\n".join(lines)

    def delayed(self):
        """Operations placed after their acceptance, by reason."""
        counts = {}
        for place in self.placed.values():
            if place.cause is not None and place.op.kind != STORE:
                counts[place.reason] = counts.get(place.reason, 0) + 1
        return counts
