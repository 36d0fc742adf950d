# -----------------------------------------------------------------------------
# test_hash_litmus.py : cross-chain issue-order litmus tests at the heads
# -----------------------------------------------------------------------------

import random

import pyuvm

from model.coherent import E
from model.hash_table import DictLines, HashTableModel, Response
from tests import hash_expect as hx
from tests.test_hash_directed import HashTest, HeldReads

TABLE = 12
LOG2_HEADS = 6
CHAIN_LIMIT = 2
HEAD_BASE = 0x20000
OVF_BASE = 0x60000
OVF_LINES_PER_BANK = 16
UPDATES = (hx.UPSERT_ADD, hx.INSERT, hx.DELETE)
DELTA = 0x0001_0000_0000_0203
STORED = 0x0D0D_0000_0000_0001
LONG_DELAY = (90, 240)
SHORT_DELAY = (0, 30)
ROUND_LIMIT = 5000
WALK_LEAD = 3


# =============================================================================
# Litmus patterns
# =============================================================================
class Pattern:
    """Programs of the ports (update or probe of chain X or Y, in issue
    order), the chains whose heads are slowed and the ports that own or walk
    them. schedule gives the start of each port's first operation in a
    round, and the slowed chains with the one held longest first."""

    name = ""
    programs = {}
    slowed = ()
    owners = {}
    walkers = {}

    def schedule(self, rng, index):
        raise NotImplementedError

    def forbidden(self, saw):
        raise NotImplementedError


class StoreBuffering(Pattern):
    """Port 0 updates X then probes Y, port 1 updates Y then probes X. Both
    Probes must not miss both updates."""

    name = "store buffering"
    programs = {0: (("update", "X"), ("probe", "Y")), 1: (("update", "Y"), ("probe", "X"))}
    slowed = ("X", "Y")
    owners = {"X": 2, "Y": 3}
    walkers = {"X": 2, "Y": 3}
    shifts = (2, 3, 6, 12, 1, 4)

    def schedule(self, rng, index):
        shift = self.shifts[index % len(self.shifts)] + rng.randrange(2)
        first, second = (0, 1) if index % 2 == 0 else (1, 0)
        return {first: 0, second: shift}, ("X", "Y") if first == 0 else ("Y", "X")

    def forbidden(self, saw):
        return not saw[(0, 1)] and not saw[(1, 1)]


class MessagePassing(Pattern):
    """Port 0 updates X then Y, port 1 probes Y then X. Port 1 must not see
    Y's update and miss X's."""

    name = "message passing"
    programs = {0: (("update", "X"), ("update", "Y")), 1: (("probe", "Y"), ("probe", "X"))}
    slowed = ("X",)
    owners = {"X": 2}
    walkers = {"X": 2}
    shifts = (2, 3, 5, 8, 13, 21)

    def schedule(self, rng, index):
        return {0: 0, 1: self.shifts[index % len(self.shifts)] + rng.randrange(3)}, ("X",)

    def forbidden(self, saw):
        return saw[(1, 0)] and not saw[(1, 1)]


class ReadRead(Pattern):
    """Port 0 updates X and port 1 updates Y. Port 2 probes X then Y, port 3
    probes Y then X. Ports 2 and 3 must not see the two updates in opposite
    orders."""

    name = "independent reads of independent writes"
    programs = {0: (("update", "X"),), 1: (("update", "Y"),),
                2: (("probe", "X"), ("probe", "Y")), 3: (("probe", "Y"), ("probe", "X"))}
    slowed = ("X", "Y")
    owners = {"X": 1, "Y": 0}
    walkers = {"X": 0, "Y": 1}
    shifts = (1, 2, 4, 8, 0, 16)

    def schedule(self, rng, index):
        shift = self.shifts[index % len(self.shifts)] + rng.randrange(2)
        if index % 2 == 0:
            return {0: 0, 2: 1, 1: 2 + shift, 3: 3 + shift}, ("X", "Y")
        return {1: 0, 3: 1, 0: 2 + shift, 2: 3 + shift}, ("Y", "X")

    def forbidden(self, saw):
        return (saw[(2, 0)] and not saw[(2, 1)] and saw[(3, 0)] and not saw[(3, 1)])


class LitmusOp:
    def __init__(self, port, index, kind, chain, at):
        self.port = port
        self.index = index
        self.kind = kind
        self.chain = chain
        self.at = at
        self.opcode = hx.PROBE
        self.key = 0
        self.value = 0
        self.request = None

    @property
    def accept(self):
        return self.request.sent_cycle

    @property
    def answer(self):
        return self.request.done_cycle

    @property
    def response(self):
        return (self.request.result, self.request.rsp_data)

    def __repr__(self):
        return f"port {self.port} {hx.OP_NAMES[self.opcode]} {self.chain}"


# =============================================================================
# Test
# =============================================================================
class LitmusTest(HashTest):
    """Runs one litmus pattern on the heads of two chains in different banks
    for a number of rounds, each on fresh chains, with the older operation of
    a port slowed by one cause: its head missing (fetch), held Modified by
    another port's L1 (recall), or locked by another walk whose second
    bucket misses (lock). Every round must give responses that some serial
    order keeping each port's issue order and each request-to-response
    interval gives, and at least one round must show a younger operation of
    a port in effect before the port's older one was answered."""

    pattern = None
    slowing = None
    rounds = 6

    def configure(self, bench):
        super().configure(bench)
        bench.configure_bfms(rsp_stall=0.2)

    async def body(self):
        p, bench = self.params, self.bench
        self.rng = random.Random(self.seed * 7919 + 13)
        self.expect(p.ports >= 4, f"the litmus tests need four ports, the build has {p.ports}")
        await self.table(TABLE, limit=CHAIN_LIMIT, log2=LOG2_HEADS, base=HEAD_BASE,
                         ovf_base=OVF_BASE, ovf_lines=OVF_LINES_PER_BANK * p.banks)
        self.held = HeldReads(bench)
        heads = [self.head_line(TABLE, index) for index in range(1 << LOG2_HEADS)]
        self.fresh = {bank: [h for h in heads if p.bank_of(h) == bank] for bank in range(p.banks)}
        reached = []
        for index in range(self.rounds):
            if await self.round(index):
                reached.append(index)
        self.logger.info(f"{self.pattern.name}, {self.slowing}: rounds {reached} of "
                         f"{self.rounds} show a younger operation in effect before its "
                         f"port's older one was answered")
        self.expect(reached, f"{self.pattern.name}, {self.slowing}: no round showed a younger "
                             f"operation in effect before its port's older one was answered")

    # -------------------------------------------------------------------------
    # One round
    # -------------------------------------------------------------------------
    async def round(self, index):
        p, bench, rng, pattern = self.params, self.bench, self.rng, self.pattern
        starts, order = pattern.schedule(rng, index)
        delays = {order[0]: rng.randrange(*LONG_DELAY)}
        for chain in order[1:]:
            delays[chain] = rng.randrange(*SHORT_DELAY)

        # fresh chains X and Y in two banks
        chains = {}
        for position, chain in enumerate(("X", "Y")):
            bank = (position + index) % p.banks
            head = self.fresh[bank].pop(0)
            update = UPDATES[(index + position) % len(UPDATES)]
            filler, key, deep = self.keys(TABLE, head, 3)
            slots = [(0, filler, rng.getrandbits(64))]
            if update != hx.INSERT:
                slots.append((1, key, rng.getrandbits(64)))
            second = None
            if self.slowing == "lock" and chain in pattern.slowed:
                second = OVF_BASE + bank + p.banks * index
                self.put(second, hx.make_bucket(False, [(0, deep, rng.getrandbits(64))],
                                                version=rng.getrandbits(32)))
            self.put(head, hx.make_bucket(False, slots, next_addr=(second or 0) << 6,
                                          version=rng.getrandbits(32)))
            chains[chain] = {"head": head, "filler": filler, "key": key, "deep": deep,
                             "second": second, "update": update}

        # slowed heads: missing, Modified in an owner's L1, or behind a walk
        for chain, info in chains.items():
            slowed = chain in pattern.slowed
            if self.slowing == "recall" and slowed:
                owner = pattern.owners[chain]
                await self.send(owner, "RU", info["head"], expect=E)
                await self.store(owner, info["head"], self.bucket_words(TABLE, False, 1),
                                 STORED + index)
            elif self.slowing != "fetch" or not slowed:
                await self.run(3, hx.PROBE, TABLE, info["filler"])

        # operations of the round, a port's two one cycle apart
        start = bench.cycle + 10
        ops = []
        for port, program in pattern.programs.items():
            for position, (kind, chain) in enumerate(program):
                ops.append(LitmusOp(port, position, kind, chain, start + starts[port] + position))
        walks = []
        if self.slowing == "lock":
            for chain in pattern.slowed:
                first = min(op.at for op in ops if op.chain == chain)
                walks.append(LitmusOp(pattern.walkers[chain], -1, "walk", chain,
                                      first - WALK_LEAD))
        for op in ops + walks:
            info = chains[op.chain]
            if op.kind == "update":
                op.opcode, op.key, op.value = info["update"], info["key"], DELTA + op.port
            elif op.kind == "walk":
                op.opcode, op.key, op.value = hx.UPSERT_ADD, info["deep"], DELTA
            else:
                op.key = info["key"]

        for chain in pattern.slowed:
            delay = delays[chain]
            if self.slowing == "fetch":
                self.held.hold(chains[chain]["head"], start + delay)
            elif self.slowing == "lock":
                self.held.hold(chains[chain]["second"], start + delay)
            else:
                bench.bfms[pattern.owners[chain]].config.snoop_delay = (delay, delay)

        every = sorted(walks + ops, key=lambda op: (op.at, op.index))
        for op in every:
            op.request = self.hash(op.port, op.opcode, TABLE, op.key, op.value, at_cycle=op.at)
        await self.done([op.request for op in every], ROUND_LIMIT)
        for chain in pattern.slowed:
            if self.slowing == "recall":
                bench.bfms[pattern.owners[chain]].config.snoop_delay = (0, 0)

        reached = self.judge_round(index, chains, ops, walks, delays)
        await self.settle()
        return reached

    # -------------------------------------------------------------------------
    # Serial orders from the reference model
    # -------------------------------------------------------------------------
    def fresh_model(self):
        model = HashTableModel(DictLines(default=self.bench.model.value), self.params.banks)
        for table, desc in enumerate(self.model.descriptors):
            model.set_descriptor(table, desc, reset_bump=False)
        model.bump = dict(self.model.bump)
        return model

    def outcome(self, order, ops):
        model = self.fresh_model()
        answers = {}
        for op in order:
            answer = model.hash_op(op.opcode, TABLE, op.key, op.value)
            answers[op] = (answer.result, answer.data())
        return tuple(answers[op] for op in ops)

    def serial_orders(self, ops, timed):
        """Every order of ops that keeps each port's issue order and, when
        timed, places an operation answered before another was accepted
        ahead of it."""
        def ready(op, placed):
            for other in ops:
                if other in placed or other is op:
                    continue
                if other.port == op.port and other.index < op.index:
                    return False
                if timed and other.answer < op.accept:
                    return False
            return True

        def extend(placed):
            if len(placed) == len(ops):
                yield list(placed)
                return
            for op in ops:
                if op not in placed and ready(op, placed):
                    placed.append(op)
                    yield from extend(placed)
                    placed.pop()

        yield from extend([])

    def judge_round(self, index, chains, ops, walks, delays):
        pattern = self.pattern
        every = walks + ops
        for op in sorted(every, key=lambda op: (op.accept, op.port)):
            data = op.request.rsp_data
            answer = Response(op.request.result, data & hx.WORD_MASK, data >> 64)
            self.logger.info(f"round {index}: {op} accepted at cycle {op.accept}, answered at "
                             f"cycle {op.answer}, {answer}")

        # probe answers before the update of their chain
        model = self.fresh_model()
        before = {chain: model.hash_effect(hx.PROBE, TABLE, info["key"]).response
                  for chain, info in chains.items()}

        def saw_from(answers):
            saw = {}
            for op, answer in zip(every, answers):
                if op.kind == "probe":
                    saw[(op.port, op.index)] = answer != (before[op.chain].result,
                                                          before[op.chain].data())
            return saw

        # the pattern's outcome is one that no serial order in issue order gives
        untimed = {self.outcome(order, every) for order in self.serial_orders(every, False)}
        self.expect(len(untimed) > 1 and not any(pattern.forbidden(saw_from(answers))
                                                 for answers in untimed),
                    f"round {index}: the model gives {len(untimed)} outcomes, of which "
                    f"{sum(pattern.forbidden(saw_from(a)) for a in untimed)} are forbidden")

        # observed outcome against the serial orders within the intervals
        observed = tuple(op.response for op in every)
        saw = saw_from(observed)
        allowed = {}
        for order in self.serial_orders(every, True):
            allowed.setdefault(self.outcome(order, every), order)
        seen = "; ".join(f"{op} {'saw' if saw[(op.port, op.index)] else 'missed'} the update"
                         for op in ops if op.kind == "probe")
        self.logger.info(f"round {index}: delays {delays}; {seen}; {len(allowed)} outcomes "
                         f"allowed")
        self.expect(not pattern.forbidden(saw),
                    f"round {index}: {pattern.name} outcome forbidden by the issue order of "
                    f"each port: {seen}")
        self.expect(observed in allowed,
                    f"round {index}: no serial order that keeps each port's issue order and "
                    f"each request-to-response interval gives the answers seen")

        # a younger operation in effect before its port's older one was answered
        reached = False
        for port, program in pattern.programs.items():
            if len(program) < 2:
                continue
            older, younger = (next(op for op in ops if op.port == port and op.index == i)
                              for i in (0, 1))
            if younger.kind == "probe":
                update = next(op for op in ops if op.chain == younger.chain
                              and op.kind == "update")
                hit = not saw[(port, 1)] and update.answer < older.answer
            else:
                hit = any(saw[(op.port, op.index)] and op.answer < older.answer for op in ops
                          if op.kind == "probe" and op.chain == younger.chain)
            if hit:
                self.logger.info(f"round {index}: {younger} took effect before {older} was "
                                 f"answered at cycle {older.answer}")
            reached = reached or hit
        return reached


# =============================================================================
# Store buffering
# =============================================================================
@pyuvm.test()
class LitmusStoreBufferingFetch(LitmusTest):
    """Store buffering with both heads missing, the fetch of the head that
    is updated first held longer."""

    pattern = StoreBuffering()
    slowing = "fetch"


@pyuvm.test()
class LitmusStoreBufferingRecall(LitmusTest):
    """Store buffering with both heads Modified in the L1s of ports 2 and 3,
    the owner of the head that is updated first answering later."""

    pattern = StoreBuffering()
    slowing = "recall"


@pyuvm.test()
class LitmusStoreBufferingLock(LitmusTest):
    """Store buffering with both heads behind walks of ports 2 and 3 whose
    second buckets miss, the walk on the head that is updated first held
    longer."""

    pattern = StoreBuffering()
    slowing = "lock"


# =============================================================================
# Message passing
# =============================================================================
@pyuvm.test()
class LitmusMessagePassingFetch(LitmusTest):
    """Message passing with X's head missing."""

    pattern = MessagePassing()
    slowing = "fetch"


@pyuvm.test()
class LitmusMessagePassingRecall(LitmusTest):
    """Message passing with X's head Modified in another port's L1."""

    pattern = MessagePassing()
    slowing = "recall"


@pyuvm.test()
class LitmusMessagePassingLock(LitmusTest):
    """Message passing with X's head behind another port's walk whose second
    bucket misses."""

    pattern = MessagePassing()
    slowing = "lock"


# =============================================================================
# Independent reads of independent writes
# =============================================================================
@pyuvm.test()
class LitmusReadReadFetch(LitmusTest):
    """Two readers of two updates with both heads missing."""

    pattern = ReadRead()
    slowing = "fetch"


@pyuvm.test()
class LitmusReadReadRecall(LitmusTest):
    """Two readers of two updates with both heads Modified in the L1 of the
    other chain's updater."""

    pattern = ReadRead()
    slowing = "recall"


@pyuvm.test()
class LitmusReadReadLock(LitmusTest):
    """Two readers of two updates with each head behind a walk of its own
    updater, sent ahead of the update."""

    pattern = ReadRead()
    slowing = "lock"
