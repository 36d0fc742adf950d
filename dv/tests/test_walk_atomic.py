# -----------------------------------------------------------------------------
# test_walk_atomic.py : hash walks onto overflow buckets held by atomics
# -----------------------------------------------------------------------------

import pyuvm

from env.hash_port import HashRequest
from env.l1_bfm import L1Op
from model.coherent import I
from model.hash_table import atomic_effect
from tests import hash_expect as hx
from tests.test_hash_directed import HashTest
from tests.test_hash_order import ReadBack

KEYS = 7
GAPS = range(6)
MEMORY_LATENCY = 30
RACE_LIMIT = 4000


class WalkAtomic(HashTest):
    """A chain of three buckets with the walked key in the first overflow
    bucket B. In cycle c port 0 sends an update of that key and port 1 an
    atomic OR 0 of word 0 of B. A few cycles later port 0, which holds no
    copy, reads B and port 1 sends an atomic OR 0 of word 1 of B. All four
    must be answered for every gap of 0 to 5 cycles. The reads and atomics
    on B may take effect on either side of the walk, but in their own
    acceptance order."""

    walk_opcode = hx.UPSERT_ADD
    read_kind = "RS"

    def configure(self, bench):
        super().configure(bench)
        bench.configure_memory(read_latency=MEMORY_LATENCY)
        self.tracker = ReadBack(bench.fail)

    async def body(self):
        for gap in GAPS:
            await self.race(gap, table=gap)

    # -------------------------------------------------------------------------
    # Chain of three buckets
    # -------------------------------------------------------------------------
    async def build_chain(self, table):
        p = self.params
        head = p.line_at(0, 2 * table + 1, 40 + table)
        ovf_base = 0x40000 + table * (64 * p.banks + 2 * p.banks)
        await self.table(table, limit=4, log2=0, base=head, ovf_base=ovf_base,
                         ovf_lines=64 * p.banks)
        self.expect(self.head_line(table, 0) == head and p.bank_of(head) == 0,
                    f"table {table}: head {self.head_line(table, 0):#x} not in bank 0")
        keys = self.keys(table, head, KEYS)
        for key in keys:
            request = await self.run(0, hx.INSERT, table, key, 0x7000 + (key & 0xFF))
            self.expect(request.result == hx.INSERTED,
                        f"table {table}: Insert of {key:#x} answered "
                        f"{hx.RESULT_NAMES[request.result]}")

        layout = hx.Layout(False)
        lines = [head]
        while len(lines) < 3:
            lines.append(hx.Bucket(self.bench.model.value(lines[-1]), layout).next >> 6)
        bucket = lines[1]
        key = keys[3]
        self.expect(bucket != 0 and p.bank_of(bucket) == 0 and
                    hx.Bucket(self.bench.model.value(bucket), layout).find(key) is not None,
                    f"table {table}: key {key:#x} is not in the first overflow bucket "
                    f"{bucket:#x}")
        return bucket, key

    # -------------------------------------------------------------------------
    # The race
    # -------------------------------------------------------------------------
    def issue(self, port, request):
        request.port = port
        self.bench.bfms[port].send_hash(request)
        return request

    def atomic_steps(self, gap):
        """Atomics OR 0 on B as (port, cycle after c, word)."""
        return [(1, 0, 0), (1, 1 + gap, 1)]

    async def race(self, gap, table):
        bench = self.bench
        bucket, key = await self.build_chain(table)
        for port in range(self.params.ports):
            self.expect(self.state(port, bucket) == I,
                        f"port {port} holds bucket {bucket:#x} before the race")
        before = bench.model.value(bucket)

        start = bench.cycle + 4
        walk = self.issue(0, HashRequest(self.walk_opcode, self.fresh_id(0), table=table,
                                         key=key, value=1, at_cycle=start))
        atomics = [self.issue(port, HashRequest(hx.ATOMIC, self.fresh_id(port),
                                                addr=(bucket << 6) + 8 * word,
                                                atomic_op=hx.OR, operand=0,
                                                at_cycle=start + offset))
                   for port, offset, word in self.atomic_steps(gap)]
        self.tracker.lines = {bucket}
        bench.bfms[0].tracked = self.tracker
        read = L1Op(self.read_kind, bucket)
        await bench.wait_until(lambda: bench.cycle >= start + gap, gap + 10, "read cycle")
        bench.bfms[0].enqueue(read)

        what = f"gap {gap}, table {table}"
        names = {"walk": walk}
        names.update((f"atomic {index}", atomic) for index, atomic in enumerate(atomics))
        deadline = bench.cycle + RACE_LIMIT
        while bench.cycle < deadline and not (all(r.done for r in names.values()) and
                                              self.answered(read)):
            await bench.cycles(1)
        bench.bfms[0].tracked = None
        missing = [name for name, request in names.items() if not request.done]
        if not self.answered(read):
            missing.append(self.read_kind)
        self.expect(not missing, f"{what}: {', '.join(missing)} not answered within "
                                 f"{RACE_LIMIT} cycles")
        self.logger.info(f"{what}: walk accepted {walk.sent_cycle} answered "
                         f"{walk.done_cycle}, atomics accepted "
                         f"{[a.sent_cycle for a in atomics]}, read accepted "
                         f"{read.request.accept_cycle} answered {read.request.done_cycle}")
        self.judge_race(what, bucket, before, walk, atomics, read)

    @staticmethod
    def answered(read):
        return read.request is not None and read.request.done_cycle is not None

    def judge_race(self, what, bucket, before, walk, atomics, read):
        """The walk against the reference model in the state the inserts
        left. Each plain request on B sees B as it was before the walk or as
        the walk left it, and none sees it before the walk once an older one
        has seen it after."""
        effect = self.model.hash_effect(walk.opcode, walk.table, walk.key, walk.value)
        own = self.own.operation(walk.opcode, walk.table, walk.key, walk.value)
        self.expect((effect.response.result, effect.response.data(False)) ==
                    (own.result, own.response_data()),
                    f"{what}: reference model {effect.response} and specification reading "
                    f"{own} disagree")
        self.expect(walk.result == effect.response.result and
                    walk.rsp_data == effect.response.data(False),
                    f"{what}: {hx.OP_NAMES[walk.opcode]} answered "
                    f"{hx.RESULT_NAMES[walk.result]} data {walk.rsp_data:#x}, expected "
                    f"{effect.response}")
        self.model.commit(effect, walk.table, walk.key)
        self.written.update(effect.writes)
        after = self.bench.model.value(bucket)
        self.expect(after != before, f"{what}: the walk left bucket {bucket:#x} unchanged")

        # side of the walk each request saw, None where the word tells nothing
        sides = []
        for atomic in atomics:
            olds = [atomic_effect(lambda line, value=value: (value, 0), atomic.addr,
                                  atomic.atomic_op, atomic.operand,
                                  atomic.compare).response.data(True)
                    for value in (before, after)]
            seen = atomic.rsp_data if atomic.result == hx.OK else None
            self.expect(seen in olds, f"{what}: atomic at {atomic.addr:#x} answered "
                                      f"{hx.RESULT_NAMES[atomic.result]} old value "
                                      f"{atomic.rsp_data:#x}, expected {olds[0]:#x} before "
                                      f"the walk or {olds[1]:#x} after it")
            if olds[0] != olds[1]:
                sides.append((atomic.sent_cycle, seen == olds[1]))
        value, poison = self.tracker.values.pop(bucket, (None, 0))
        self.expect(value in (before, after) and not poison,
                    f"{what}: {self.read_kind} of {bucket:#x} saw neither side of the walk")
        sides.append((read.request.accept_cycle, value == after))
        for early, early_after in sides:
            for late, late_after in sides:
                self.expect(not (early < late and early_after and not late_after),
                            f"{what}: a request to {bucket:#x} accepted at cycle {late} saw "
                            f"it before the walk, one accepted at cycle {early} after it")
        self.settled += [walk] + atomics


@pyuvm.test()
class WalkAtomicUpsert(WalkAtomic):
    pass


@pyuvm.test()
class WalkAtomicDelete(WalkAtomic):
    walk_opcode = hx.DELETE


@pyuvm.test()
class WalkAtomicReadUnique(WalkAtomic):
    read_kind = "RU"


@pyuvm.test()
class WalkAtomicStream(WalkAtomic):
    """Every other port sends a stream of atomics on the words of B from
    cycle c, so B's transaction entry always has a waiter while the walk
    waits to recall the bucket."""

    def atomic_steps(self, gap):
        return [(port, 2 * step + (port + gap) % 2, (port + step) % 8)
                for port in range(1, self.params.ports) for step in range(8)]
