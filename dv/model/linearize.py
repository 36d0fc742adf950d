# -----------------------------------------------------------------------------
# linearize.py : linearizability check of hash operations and atomics
# -----------------------------------------------------------------------------

from .coherent import LINE_MASK, WORD_MASK
from .hash_table import (HASH_OP_NAMES, LINE_ADDR_MASK, RES_INSERTED, RES_TABLE_FULL, Bucket,
                         atomic_effect, hash_effect)

NEXT_MASK = (1 << 40) - 1

READ = "read"
STORE = "store"
HASH = "hash"
ATOMIC = "atomic"
ENGINE_KINDS = (READ, STORE, HASH, ATOMIC)


class Operation:
    """One completed operation seen at a port. accept is the cycle its
    request was accepted and done the cycle its last response beat was
    taken; a store by an L1 is a point, accept == done. observed is a
    Response for hash operations and atomics and (value, poison) for reads.
    order places the operation in acceptance order: a store sits right after
    the request that granted its L1 the line, because every request accepted
    later has to take the line back from that L1 first."""

    __slots__ = ("port", "kind", "accept", "done", "args", "observed", "seq", "label",
                 "order")

    def __init__(self, port, kind, accept, done, args, observed, label=""):
        if done < accept:
            raise ValueError(f"operation answered at {done} before its acceptance at {accept}")
        self.port = port
        self.kind = kind
        self.accept = accept
        self.done = done
        self.args = args
        self.observed = observed
        self.seq = 0
        self.label = label
        self.order = None

    def describe(self):
        where = f"port {self.port} [{self.accept}, {self.done}]"
        if self.kind == HASH:
            table, opcode, key, value = self.args
            return (f"{where} {HASH_OP_NAMES[opcode]} table {table} key {key:#x} "
                    f"value {value:#x} -> {self.observed}")
        if self.kind == ATOMIC:
            addr, op, operand, compare = self.args
            return (f"{where} Atomic op {op} addr {addr:#x} operand {operand:#x} "
                    f"compare {compare:#x} -> {self.observed}")
        if self.kind == READ:
            return f"{where} read of line {self.args[0]:#x} {self.label}".rstrip()
        line, word, value = self.args
        return f"{where} store line {line:#x} word {word} value {value:#x}"


class History:
    def __init__(self):
        self.ops = []

    def _add(self, op, order=None):
        op.seq = len(self.ops)
        op.order = order or (op.accept, op.port, 0, op.seq)
        self.ops.append(op)
        return op

    def add_hash(self, port, accept, done, table, opcode, key, value, response, label=""):
        return self._add(Operation(port, HASH, accept, done, (table, opcode, key, value),
                                   response, label))

    def add_atomic(self, port, accept, done, addr, op, operand, compare, response, label=""):
        return self._add(Operation(port, ATOMIC, accept, done, (addr, op, operand, compare),
                                   response, label))

    def add_read(self, port, accept, done, line, value, poison, label=""):
        return self._add(Operation(port, READ, accept, done, (line,), (value, poison), label))

    def add_store(self, port, cycle, line, word, value, grant_accept):
        """grant_accept is the acceptance cycle of the request that granted the
        storing L1 its exclusive copy."""
        op = Operation(port, STORE, cycle, cycle, (line, word, value), None)
        return self._add(op, (grant_accept, port, 1, len(self.ops)))

    def __len__(self):
        return len(self.ops)


# =============================================================================
# Partitions
# =============================================================================
class Partition:
    """State that no operation outside the partition reads or writes. A chain
    partition holds one table's chain from one head and places its overflow
    buckets on lines of its own (addresses never reach a response); a bank
    partition holds every chain of one table in one bank with the real bump
    pointer; a line partition holds one line."""

    def __init__(self, key, kind, table=None, head=None, bank=None):
        self.key = key
        self.kind = kind
        self.table = table
        self.head = head
        self.bank = bank
        self.ops = []

    def __repr__(self):
        if self.kind == "chain":
            return f"chain of table {self.table} at head {self.head:#x}"
        if self.kind == "bank":
            return f"table {self.table} in bank {self.bank}"
        if self.kind == "line":
            return f"line {self.key[1]:#x}"
        return "operations with no state"


class Failure:
    def __init__(self, partition, message, ops):
        self.partition = partition
        self.message = message
        self.ops = ops

    def __str__(self):
        return f"{self.partition}: {self.message}"


class Linearizer:
    """Checks a history against the sequential model. descriptors is the list
    of table descriptors in force; initial(line) and final(line) give
    (value, poison) of a line before the history and after it (the final
    table as read back). A table in coupled_tables is checked one partition
    per bank, because its overflow region can run out; any other table must
    have room in every bank's part of the region for every chain to reach its
    limit, and is checked one partition per chain.

    In strict mode every table is checked one partition per bank with the
    real bump pointer, acceptance order is the only order accepted, and every
    overflow line of the bank, allocated or not, must read back as the model
    leaves it. final(line) must then give every line of each region."""

    def __init__(self, descriptors, num_banks, initial, coupled_tables=(), bump=None,
                 max_states=2_000_000, strict=False):
        self.descriptors = descriptors
        self.num_banks = num_banks
        self.initial = initial
        self.coupled = set(coupled_tables)
        self.bump = bump or {}
        self.max_states = max_states
        self.strict = strict
        self.explored = 0
        self.order_mismatches = []
        for table, desc in enumerate(descriptors):
            if desc.enable and table not in self.coupled and (strict or not self._room(desc)):
                self.coupled.add(table)

    def _room(self, desc):
        heads_per_bank = -(-desc.buckets // self.num_banks)
        per_bank = desc.ovf_lines // self.num_banks
        return per_bank >= heads_per_bank * (desc.chain_limit - 1)

    # -------------------------------------------------------------------------
    # Mapping operations to partitions
    # -------------------------------------------------------------------------
    def table_of_line(self, line):
        for table, desc in enumerate(self.descriptors):
            if not desc.enable:
                continue
            if (line - desc.base) % (1 << 34) < desc.buckets:
                return table, "head"
            if desc.in_overflow(line):
                return table, "overflow"
        return None, None

    def partition_key(self, op):
        if op.kind == HASH:
            table, _, key, _ = op.args
            desc = self.descriptors[table]
            if not desc.enable:
                return ("none", op.seq)
            head = desc.head(key & desc.key_mask())
            return self._table_key(table, head)
        line = op.args[0] >> 6 if op.kind == ATOMIC else op.args[0]
        table, where = self.table_of_line(line)
        if table is None:
            return ("line", line)
        if where == "overflow" and table not in self.coupled:
            raise ValueError(f"{op.describe()} touches overflow line {line:#x} of table "
                             f"{table}, which is checked one chain at a time")
        if where == "overflow":
            return ("bank", table, line % self.num_banks)
        return self._table_key(table, line)

    def _table_key(self, table, head):
        if table in self.coupled:
            return ("bank", table, head % self.num_banks)
        return ("chain", table, head)

    def partitions(self, history):
        parts = {}
        for op in history.ops:
            key = self.partition_key(op)
            part = parts.get(key)
            if part is None:
                kind = key[0]
                part = Partition(key, kind,
                                 table=key[1] if kind in ("chain", "bank") else None,
                                 head=key[2] if kind == "chain" else None,
                                 bank=key[2] if kind == "bank" else None)
                parts[key] = part
            part.ops.append(op)
        return parts

    # -------------------------------------------------------------------------
    # States: (tuple of (line, value, poison) sorted by line, bump line)
    # -------------------------------------------------------------------------
    def _synthetic_line(self, desc, head, depth):
        start = desc.bump_start(head % self.num_banks, self.num_banks)
        return (start + (depth - 1) * self.num_banks) & LINE_ADDR_MASK

    def _chain_lines(self, desc, head, read):
        """(line, value, poison) of the chain walked from head as an operation
        would, stopping at poison, a corrupt or unfollowed NEXT or the limit."""
        out, line = [], head
        for depth in range(desc.chain_limit):
            value, poison = read(line)
            out.append((line, value, poison))
            if poison:
                break
            nxt = Bucket.parse(value, desc.key16).next_addr
            if nxt == 0 or depth + 1 == desc.chain_limit or not self._valid_next(desc, head, nxt):
                break
            line = nxt >> 6
        return out

    def _valid_next(self, desc, head, nxt):
        line = nxt >> 6
        return (nxt & 0x3F) == 0 and desc.in_overflow(line) and \
            line % self.num_banks == head % self.num_banks

    def _logical(self, desc, head, read):
        """The chain moved onto the partition's own lines: every NEXT that an
        operation would follow points at the next of those lines."""
        chain = self._chain_lines(desc, head, read)
        lines = []
        for depth, (_, value, poison) in enumerate(chain):
            line = head if depth == 0 else self._synthetic_line(desc, head, depth)
            if depth + 1 < len(chain):
                target = self._synthetic_line(desc, head, depth + 1)
                value = (value & ~NEXT_MASK & LINE_MASK) | target << 6
            lines.append((line, value, poison))
        return lines

    def initial_state(self, part):
        if part.kind == "line":
            line = part.key[1]
            value, poison = self.initial(line)
            return (((line, value, poison),), None)
        if part.kind == "chain":
            desc = self.descriptors[part.table]
            lines = self._logical(desc, part.head, self.initial)
            return (tuple(sorted(lines)), self._synthetic_line(desc, part.head, len(lines)))
        if part.kind == "bank":
            desc = self.descriptors[part.table]
            lines = {}
            for index in range(desc.buckets):
                head = desc.head_of_index(index)
                if head % self.num_banks != part.bank:
                    continue
                for line, value, poison in self._chain_lines(desc, head, self.initial):
                    lines[line] = (value, poison)
            bump = self.bump.get((part.bank, part.table),
                                 desc.bump_start(part.bank, self.num_banks))
            return (tuple(sorted((l, v, p) for l, (v, p) in lines.items())), bump)
        return ((), None)

    def _reader(self, lines, part):
        table = dict((line, (value, poison)) for line, value, poison in lines)

        def read(line):
            found = table.get(line)
            if found is not None:
                return found
            if part.kind == "chain":
                raise KeyError(f"line {line:#x} is not in {part}")
            return self.initial(line)
        return table, read

    # -------------------------------------------------------------------------
    # One step of the sequential model
    # -------------------------------------------------------------------------
    def step(self, part, state, op):
        """(matches, new state, expected) of op applied to state."""
        lines, bump = state
        table, read = self._reader(lines, part)
        if op.kind in (HASH, ATOMIC):
            effect = self._effect(read, bump, op)
            ok = effect.response == op.observed
            expected = effect.response
        elif op.kind == READ:
            line = op.args[0]
            value, poison = read(line)
            ok = self._read_matches(part, line, (value, poison), op.observed)
            return ok, state, (value, poison)
        else:
            line, word, word_value = op.args
            value, poison = read(line)
            shift = 64 * word
            value = (value & ~(WORD_MASK << shift) & LINE_MASK) | (word_value & WORD_MASK) << shift
            table[line] = (value, poison & ~(1 << word))
            return True, (tuple(sorted((l, v, p) for l, (v, p) in table.items())), bump), None
        if not ok:
            return False, state, expected
        if not effect.writes and effect.bump is None:
            return True, state, expected
        for line, written in effect.writes.items():
            table[line] = written
        new_bump = effect.bump if effect.bump is not None else bump
        return True, (tuple(sorted((l, v, p) for l, (v, p) in table.items())), new_bump), expected

    def _effect(self, read, bump, op):
        if op.kind == HASH:
            number, opcode, key, value = op.args
            return hash_effect(read, self.descriptors[number], opcode, key, value, bump,
                               self.num_banks)
        addr, atomic_op, operand, compare = op.args
        return atomic_effect(read, addr, atomic_op, operand, compare)

    def _apply(self, part, state, op):
        """State after op whatever it answered."""
        if op.kind not in (HASH, ATOMIC):
            return self.step(part, state, op)[1]
        lines, bump = state
        table, read = self._reader(lines, part)
        effect = self._effect(read, bump, op)
        if not effect.writes and effect.bump is None:
            return state
        table.update(effect.writes)
        new_bump = effect.bump if effect.bump is not None else bump
        return tuple(sorted((l, v, p) for l, (v, p) in table.items())), new_bump

    def _read_matches(self, part, line, model, seen):
        value, poison = model
        seen_value, seen_poison = seen
        if poison or seen_poison:
            return poison == seen_poison
        if part.kind != "chain":
            return value == seen_value
        # a chain partition places overflow buckets on its own lines
        model_next = value & NEXT_MASK
        seen_next = seen_value & NEXT_MASK
        if (value & ~NEXT_MASK) != (seen_value & ~NEXT_MASK):
            return False
        desc = self.descriptors[part.table]
        if self._valid_next(desc, part.head, model_next) and model_next != 0:
            return self._valid_next(desc, part.head, seen_next)
        return model_next == seen_next

    def final_matches(self, part, state, final):
        lines, _ = state
        table, read = self._reader(lines, part)
        if part.kind == "line":
            line = part.key[1]
            return table[line] == final(line)
        if part.kind == "chain":
            desc = self.descriptors[part.table]
            model = self._logical(desc, part.head, read)
            seen = self._logical(desc, part.head, final)
            return model == seen
        if part.kind == "bank":
            for line, value, poison in lines:
                if final(line) != (value, poison):
                    return False
            if self.strict:
                for line in self.region_lines(part):
                    if final(line) != read(line):
                        return False
            return True
        return True

    def region_lines(self, part):
        """Overflow lines of the partition's table that sit in its bank."""
        desc = self.descriptors[part.table]
        start = desc.bump_start(part.bank, self.num_banks)
        return range(start, desc.region_end(), self.num_banks)

    # -------------------------------------------------------------------------
    # Search
    # -------------------------------------------------------------------------
    def check(self, history, final, acceptance_first=True):
        """Failures of the linearizability check. Acceptance order is tried
        first: when it fits the responses, the intervals and the final
        contents it is the witness and no search is needed. Otherwise the
        orders that the specification allows are searched (see
        check_rule_order). A partition that none of them fits, but that
        some order keeping port order and the request intervals does, is
        listed in order_mismatches; one that no such order fits either is a
        failure. Partitions that needed an order other than acceptance
        order are listed in reordered. With acceptance_first False only the
        orders of port order and request intervals are searched."""
        failures = []
        self.order_mismatches = []
        self.reordered = []
        for part in self.partitions(history).values():
            if acceptance_first or self.strict:
                mismatch = check_acceptance_order(self, part, final)
                if mismatch is None:
                    continue
                ruled = self.check_rule_order(part, final)
                if ruled is None:
                    self.reordered.append(Failure(part, mismatch, part.ops))
                    continue
                if "undecided" in ruled.message:
                    failures.append(ruled)
                    continue
            failure = self.check_partition(part, final)
            if self.strict:
                if failure is None:
                    other = "another order fits, but strict mode takes only the orders of " \
                            "section 7.2"
                elif "undecided" in failure.message:
                    other = "the search for another order was undecided"
                else:
                    other = "no other order fits either"
                failures.append(Failure(part, f"acceptance order: {mismatch}; {other}",
                                        part.ops))
            elif failure is not None:
                failures.append(failure)
            elif acceptance_first:
                self.order_mismatches.append(
                    Failure(part, f"{mismatch}; no order that section 7.2 allows fits: "
                                  f"{ruled.message}", part.ops))
        return failures

    def check_partition(self, part, final):
        """Depth-first search over the orders allowed by port order and the
        request-to-response intervals, memoised on (operations done, state)."""
        ops = sorted(part.ops, key=lambda o: (o.accept, o.port, o.seq))
        earlier_same_port = []
        last_of_port = {}
        every_pair = type(self).port_ordered is Linearizer.port_ordered
        for index, op in enumerate(ops):
            earlier = last_of_port.setdefault(op.port, [])
            if every_pair:
                required = 1 << earlier[-1] if earlier else 0
            else:
                required = 0
                for position in earlier:
                    if self.port_ordered(ops[position], op):
                        required |= 1 << position
            earlier_same_port.append(required)
            earlier.append(index)

        return self._search(part, ops, earlier_same_port, final, lambda op: op.accept,
                            lambda op: True)

    def port_ordered(self, earlier, later):
        """Whether two operations of one port must take effect in issue
        order. Every pair must, unless a subclass states an exception."""
        return True

    def _explain(self, part, ops, best, final):
        count, mask, state = best
        if count == len(ops):
            lines, _ = state
            _, read = self._reader(lines, part)
            shown = []
            for line, value, poison in lines:
                seen = final(line)
                if (value, poison) != seen:
                    shown.append(f"line {line:#x}: model {value:#x} poison {poison:#x}, "
                                 f"read back {seen[0]:#x} poison {seen[1]:#x}")
            return ("every response fits an order, but no such order gives the final "
                    "contents; " + "; ".join(shown[:4]))
        text = [f"no order fits the responses; longest prefix {count} of {len(ops)} "
                f"operations, then none of these fits:"]
        for index, op in enumerate(ops):
            if mask >> index & 1:
                continue
            ok, _, expected = self.step(part, state, op)
            if op.kind in (HASH, ATOMIC):
                text.append(f"  {op.describe()} (model gives {expected})")
            elif op.kind == READ:
                text.append(f"  {op.describe()} (model value {expected[0]:#x}, "
                            f"read {op.observed[0]:#x})")
            else:
                text.append(f"  {op.describe()}")
            if len(text) > 8:
                break
        return "\n".join(text)

    # -------------------------------------------------------------------------
    # Orders of section 7.2
    # -------------------------------------------------------------------------
    def line_of(self, op):
        return op.args[0] >> 6 if op.kind == ATOMIC else op.args[0]

    def chain_of(self, op):
        table, _, key, _ = op.args
        desc = self.descriptors[table]
        return desc.head(key & desc.key_mask())

    def chain_buckets(self, part):
        """Line -> heads of the chains that hold it as a bucket other than
        their head. A bank partition takes its chains from the table
        contents: each chain of the bank walked before the history, and the
        chain of every hash operation walked again after it is applied in
        acceptance order, so a bucket that an Insert links is known from
        then on. A plain request reaches no later bucket in the other
        partitions."""
        if part.kind != "bank":
            return {}
        desc = self.descriptors[part.table]
        buckets = {}

        def walk(head, state):
            _, read = self._reader(state[0], part)
            for line, _, _ in self._chain_lines(desc, head, read)[1:]:
                buckets.setdefault(line, set()).add(head)

        state = self.initial_state(part)
        for index in range(desc.buckets):
            head = desc.head_of_index(index)
            if head % self.num_banks == part.bank:
                walk(head, state)
        for op in sorted(part.ops, key=lambda o: o.order):
            state = self._apply(part, state, op)
            if op.kind == HASH:
                walk(self.chain_of(op), state)
        return buckets

    def free_pair(self, first, second, buckets):
        """Whether section 7.2 leaves two engine operations in either order:
        a plain request (read, store or atomic) to the line of a bucket
        other than a chain's head, and a hash operation of that chain, while
        both are in flight. A store is a point in time."""
        if first.kind == HASH and second.kind != HASH:
            hash_op, plain = first, second
        elif second.kind == HASH and first.kind != HASH:
            hash_op, plain = second, first
        else:
            return False
        if not (plain.accept < hash_op.done and hash_op.accept < plain.done):
            return False
        return self.chain_of(hash_op) in buckets.get(self.line_of(plain), ())

    @staticmethod
    def takes_overflow(op):
        """A response that shows a hash operation took a new bucket (a fresh
        bucket has version 1) or found the region used up."""
        if op.kind != HASH or op.observed is None:
            return False
        result = op.observed.result
        return result == RES_TABLE_FULL or (result == RES_INSERTED and op.observed.version == 1)

    def rule_predecessors(self, ops, buckets):
        """For ops in acceptance order, the mask of operations that section
        7.2 orders before each one: requests to one line, hash operations of
        one chain or of chains that share a bucket, hash operations of one
        port, a chain's hash operations and the requests to its lines, and
        the operations that take overflow buckets of the partition, less the
        free pairs. A store sits right after the request that granted its
        line, except against the hash operations of a chain whose later
        bucket it writes: there it counts as a request made in its own
        cycle, because the grant itself may have taken effect after such an
        operation. A store also keeps its cycle against every request
        interval. Host line operations keep their port's issue order. The
        search keeps the intervals of all other operations itself."""
        chains_of_line = {}
        for line, heads in buckets.items():
            for head in heads:
                chains_of_line.setdefault(line, set()).add(head)
        linked = {}
        for heads in buckets.values():
            for head in heads:
                linked.setdefault(head, set()).update(heads)

        before = []
        line_prefix, hash_prefix, plain_prefix, port_prefix = {}, {}, {}, {}
        hash_list, bucket_plain_list, hash_port_prefix = {}, {}, {}
        overflow_prefix = 0
        for index, op in enumerate(ops):
            bit = 1 << index
            mask = 0
            if op.kind not in ENGINE_KINDS:
                mask = port_prefix.get(op.port, 0)
                port_prefix[op.port] = mask | bit
                before.append(mask)
                continue

            if op.kind == HASH:
                head = self.chain_of(op)
                mask |= hash_port_prefix.get(op.port, 0)
                hash_port_prefix[op.port] = hash_port_prefix.get(op.port, 0) | bit
                for chain in linked.get(head, set()) | {head}:
                    mask |= hash_prefix.get(chain, 0)
                mask |= plain_prefix.get(head, 0)
                for other in bucket_plain_list.get(head, ()):
                    if self.free_pair(ops[other], op, buckets):
                        mask &= ~(1 << other)
                    elif ops[other].kind == STORE and op.accept < ops[other].accept:
                        mask &= ~(1 << other)
                        before[other] |= bit
                if self.takes_overflow(op):
                    mask |= overflow_prefix
                    overflow_prefix |= bit
                hash_prefix[head] = hash_prefix.get(head, 0) | bit
                hash_list.setdefault(head, []).append(index)
            else:
                line = self.line_of(op)
                mask |= line_prefix.get(line, 0)
                line_prefix[line] = line_prefix.get(line, 0) | bit
                mask |= hash_prefix.get(line, 0)
                plain_prefix[line] = plain_prefix.get(line, 0) | bit
                for head in chains_of_line.get(line, ()):
                    mask |= hash_prefix.get(head, 0)
                    for other in hash_list.get(head, ()):
                        if self.free_pair(ops[other], op, buckets):
                            mask &= ~(1 << other)
                    plain_prefix[head] = plain_prefix.get(head, 0) | bit
                    bucket_plain_list.setdefault(head, []).append(index)
            before.append(mask)

        # stores against every request interval
        for index, op in enumerate(ops):
            if op.kind != STORE:
                continue
            for other_index, other in enumerate(ops):
                if other_index == index:
                    continue
                if other.done < op.accept:
                    before[index] |= 1 << other_index
                elif op.accept < other.accept:
                    before[other_index] |= 1 << index
        return before

    def check_rule_order(self, part, final):
        """Depth-first search over the orders that section 7.2 allows,
        memoised on (operations done, state). Pairs that meet keep
        acceptance order as rule_predecessors gives it, and every operation
        keeps its request interval. Returns None when such an order fits, or
        a Failure."""
        ops = sorted(part.ops, key=lambda o: o.order)
        before = self.rule_predecessors(ops, self.chain_buckets(part))
        return self._search(part, ops, before, final, lambda op: op.order[0],
                            lambda op: op.kind != STORE)

    def _search(self, part, ops, before, final, accepted, bounds):
        """Depth-first search over the orders of ops (sorted by acceptance)
        in which every operation follows the ones its mask in before names
        and none is placed after an operation answered before its own
        acceptance (accepted gives that cycle, and bounds says whether an
        operation's answer bounds the others). Memoised on (operations done,
        state). Returns None when such an order fits, or a Failure."""
        count = len(ops)
        full = (1 << count) - 1
        start = self.initial_state(part)
        seen = set()
        best = (0, 0, start)
        stack = [(0, start, 0)]
        while stack:
            mask, state, low = stack.pop()
            if mask == full:
                if self.final_matches(part, state, final):
                    return None
                best = max(best, (count, mask, state), key=lambda b: b[0])
                continue
            memo = (mask, state)
            if memo in seen:
                continue
            seen.add(memo)
            self.explored += 1
            if self.explored > self.max_states:
                return Failure(part, f"search stopped after {self.max_states} states; "
                                     f"the check is undecided", ops)
            while mask >> low & 1:
                low += 1
            done_count = bin(mask).count("1")
            if done_count > best[0]:
                best = (done_count, mask, state)

            # an operation waits for every one answered before its acceptance
            first_done = None
            children = []
            for index in range(low, count):
                if mask >> index & 1:
                    continue
                op = ops[index]
                if first_done is not None and accepted(op) > first_done:
                    break
                if bounds(op):
                    first_done = op.done if first_done is None else min(first_done, op.done)
                if before[index] & ~mask:
                    continue
                ok, new_state, _ = self.step(part, state, op)
                if ok:
                    children.append((mask | 1 << index, new_state, low))
            stack.extend(reversed(children))
        return Failure(part, self._explain(part, ops, best, final), ops)


# =============================================================================
# Acceptance order
# =============================================================================
def check_acceptance_order(linearizer, part, final=None):
    """Apply the partition's operations in acceptance order and return the
    first mismatch, or None. A store counts as accepted at its own cycle
    here, so this is the quick witness and never looser than the search of
    Linearizer.check_rule_order."""
    state = linearizer.initial_state(part)
    latest_accept, latest = -1, None
    for op in sorted(part.ops, key=lambda o: o.order):
        if op.done < latest_accept:
            return (f"{op.describe()} completed before the acceptance of {latest.describe()}, "
                    f"which comes earlier in acceptance order")
        if op.accept > latest_accept:
            latest_accept, latest = op.accept, op
        ok, state, expected = linearizer.step(part, state, op)
        if not ok:
            if op.kind == READ:
                return (f"{op.describe()}: acceptance order gives "
                        f"{word_difference(expected, op.observed)}")
            return f"{op.describe()}: acceptance order gives {expected}"
    if final is not None and not linearizer.final_matches(part, state, final):
        return "acceptance order does not give the final contents"
    return None



def word_difference(model, seen):
    """The 64-bit words in which a line read differs from the model."""
    (value, poison), (seen_value, seen_poison) = model, seen
    if poison != seen_poison:
        return f"poison {poison:#04x}, read poison {seen_poison:#04x}"
    words = []
    for word in range(8):
        expected = value >> (64 * word) & WORD_MASK
        read = seen_value >> (64 * word) & WORD_MASK
        if expected != read:
            words.append(f"word {word} {expected:#x}, read {read:#x}")
    return "; ".join(words) if words else "the same value"
