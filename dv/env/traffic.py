# -----------------------------------------------------------------------------
# traffic.py : random main-path traffic of one L1
# -----------------------------------------------------------------------------

from model.coherent import E, I, M, S

from .l1_bfm import L1Op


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
