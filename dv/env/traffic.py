# -----------------------------------------------------------------------------
# traffic.py : random main-path traffic of one L1
# -----------------------------------------------------------------------------

from model.coherent import E, I, M, S
from model.hash_table import (NUM_ATOMIC_OPS, OP_ATOMIC, OP_DELETE, OP_INSERT, OP_PROBE,
                              OP_UPSERT_ADD)

from .l1_bfm import HashOp, L1Op


class RandomTraffic:
    """Picks a line of the pool and a request that suits the state the L1
    holds it in. Lines in read_only (those with memory errors) are never
    stored to."""

    def __init__(self, rng, pool, ops, issue_rate=0.3, store_rate=0.1,
                 read_only=frozenset(), weights=None):
        self.rng = rng
        self.pool = list(pool)
        self.remaining = ops
        self.issue_rate = issue_rate
        self.store_rate = store_rate
        self.read_only = read_only
        self.weights = weights or {
            I: [("RS", 55), ("RU", 45)],
            S: [("UPG", 35), ("EV", 35), ("DROP", 30)],
            E: [("EV", 40), ("DROP", 25), ("STORE", 35)],
            M: [("WB", 60), ("STORE", 40)],
        }
        self.issued = 0

    def done(self):
        return self.remaining <= 0

    def _choose(self, state):
        table = self.weights[state]
        pick = self.rng.randrange(sum(w for _, w in table))
        for kind, weight in table:
            if pick < weight:
                return kind
            pick -= weight
        return table[-1][0]

    def step(self, bfm, cycle):
        rng = self.rng
        if self.store_rate and not bfm.queue and rng.random() < self.store_rate:
            line = rng.choice(self.pool)
            state = bfm.state(line)
            if state in (E, M) and line not in self.read_only and \
                    line not in bfm.line_busy and not bfm.lines[line][2]:
                bfm.store(line, rng.randrange(8), rng.getrandbits(64), cycle)
        if self.remaining <= 0 or bfm.queue or rng.random() >= self.issue_rate:
            return
        line = rng.choice(self.pool)
        if line in bfm.line_busy or line in bfm.wb_buffer:
            return
        kind = self._choose(bfm.state(line))
        if kind == "STORE" and (line in self.read_only or bfm.lines[line][2]):
            kind = "DROP" if bfm.state(line) != M else "WB"
        if kind == "STORE":
            bfm.store(line, rng.randrange(8), rng.getrandbits(64), cycle)
            return
        self.remaining -= 1
        self.issued += 1
        bfm.enqueue(L1Op(kind, line, optional=True))


class HashTraffic(RandomTraffic):
    """Random traffic with hash operations and atomics mixed in. tables maps
    a table number to its descriptor and keys to the key pool of each table;
    atomic_addrs are the word addresses atomics may use. Every hash operation
    and atomic goes to on_done(port, op) once it is answered. With junk set,
    the fields and data bits an opcode ignores carry random values."""

    HASH_WEIGHTS = [(OP_PROBE, 35), (OP_INSERT, 25), (OP_UPSERT_ADD, 25), (OP_DELETE, 15)]
    SMALL_VALUES = (0, 1, 2, 3, (1 << 64) - 1, 1 << 63)

    def __init__(self, rng, pool, ops, tables, keys, atomic_addrs, on_done, hash_rate=0.3,
                 atomic_share=0.25, junk=True, **settings):
        super().__init__(rng, pool, ops, **settings)
        self.tables = tables
        self.keys = keys
        self.atomic_addrs = list(atomic_addrs)
        self.on_done = on_done
        self.hash_rate = hash_rate
        self.atomic_share = atomic_share
        self.junk = junk
        self.table_numbers = sorted(tables)

    def _value(self):
        rng = self.rng
        return rng.choice(self.SMALL_VALUES) if rng.random() < 0.3 else rng.getrandbits(64)

    def _extra(self):
        rng = self.rng
        if not self.junk:
            return None
        return {"data": rng.getrandbits(64), "addr": rng.getrandbits(40),
                "atomic_op": rng.getrandbits(4), "table": rng.getrandbits(4)}

    def make_op(self, bfm):
        rng = self.rng
        done = (lambda op, port=bfm.port: self.on_done(port, op))
        if self.atomic_addrs and rng.random() < self.atomic_share:
            addr = rng.choice(self.atomic_addrs)
            extra = self._extra()
            if extra:
                extra["data"] = rng.getrandbits(128)
                extra["pin"] = extra["table"] & 1
            return HashOp(OP_ATOMIC, addr=addr, atomic_op=rng.randrange(NUM_ATOMIC_OPS),
                          value=self._value(), compare=self._value(), on_done=done,
                          extra=extra)
        table = rng.choice(self.table_numbers)
        desc = self.tables[table]
        key = rng.choice(self.keys[table])
        if self.junk and not desc.key16:
            key |= rng.getrandbits(64) << 64
        pick = rng.randrange(sum(w for _, w in self.HASH_WEIGHTS))
        for opcode, weight in self.HASH_WEIGHTS:
            if pick < weight:
                break
            pick -= weight
        value = self._value()
        extra = self._extra()
        # the pin flag is ignored by every hash operation but Probe
        if extra and opcode != OP_PROBE:
            extra["pin"] = extra["addr"] >> 7 & 1
        return HashOp(opcode, table=table, key=key, value=value, on_done=done, extra=extra)

    def step(self, bfm, cycle):
        if self.remaining > 0 and not bfm.queue and self.rng.random() < self.hash_rate:
            self.remaining -= 1
            self.issued += 1
            bfm.enqueue(self.make_op(bfm))
            return
        super().step(bfm, cycle)
