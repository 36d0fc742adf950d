# -----------------------------------------------------------------------------
# test_order_cases.py : port order behind waiters, probe rate beside E lines
# -----------------------------------------------------------------------------

import pyuvm

from env.l1_bfm import L1Op
from env.maint import MaintDriver
from model import registers as regs
from model.coherent import E, M, STATE_NAMES
from model.registers import OP_CLEAN_INVALIDATE
from model.sweep import SweepScope
from tests import hash_expect as hx
from tests.test_hash import ProbeThroughput
from tests.test_pin import PinnedLatency
from tests.test_port_waiters import WaiterEvent, WaiterTest

TABLE_A = 1
TABLE_X = 2
TABLE_Y = 3
TABLE_K = 4
HEAD_A = 0x1_0001
HEAD_X = 0x1_1000
HEAD_Y = 0x1_2000
HEAD_K = 0x1_3000
OVERFLOW_K = 0x4_3000
OVERFLOW_OTHER = 0x4_0000
OWNER = 3
READ_LATENCY = 20
SLOW_READ_LATENCY = 300
ROUND_LIMIT = 6000
PAYLOAD_MASK = (1 << 64) - 1
START_MARGIN = 10

PAYLOAD_GRANTED = 2
PAYLOAD_LATE = 3
LATER_PAYLOAD = 0x4440
ATOMIC_DELTA = 0x100
PAYLOAD_BYTE = 24

HELD_SET = 3
HELD_TAG = 0x100


class Schedule:
    """Actions run in the sample phase of a given cycle, so each one takes
    effect from the drive of the next cycle."""

    def __init__(self, bench):
        self.bench = bench
        self.actions = []
        bench.cycle_hooks.append(self.run)

    def at(self, cycle, action):
        self.actions.append((cycle, action))

    def run(self, cycle):
        for item in [item for item in self.actions if item[0] <= cycle]:
            self.actions.remove(item)
            item[1]()

    def stop(self):
        self.bench.cycle_hooks.remove(self.run)


class OrderCase(WaiterTest):
    """One round of a directed case, judged by the serial-order search of
    the waiter tests: every response and the lines read back must fit an
    order that keeps each port's issue order of hash operations and every
    request-to-response interval."""

    def configure(self, bench):
        super().configure(bench)
        bench.configure_memory(read_latency=READ_LATENCY)

    async def resident(self, port, table, key):
        """Makes a head resident with no L1 copy by one Probe."""
        await self.run(port, hx.PROBE, table, key)

    def planned(self, request, cycle, what):
        return (request.sent_cycle == cycle,
                f"{what} was accepted at cycle {request.sent_cycle}, planned for {cycle}")

    def adopt(self, final):
        """Lines of a round that passed, as read back, become the coherent
        model's values, because the round's operations are judged outside it."""
        for line, (value, _) in final.items():
            self.bench.model.values[line] = value


# =============================================================================
# An operation behind another port's waiter on its chain
# =============================================================================
@pyuvm.test()
class PortOrderChainRecall(OrderCase):
    """Three single-bucket tables: HA in bank 1 with key A (payload 1), HX in
    bank 0 with key x and HY in bank 2 (bank 0 on two-bank builds) with key
    y, HX and HY resident with no L1 copy. Port 3 holds HA Modified with
    payload 2 for A and takes snoops only from cycle c+400, a schedule fixed
    before c. Port 1 probes A at c and deletes x at c+20. Port 0 probes x at
    c+40 and deletes y at c+60. Port 2 probes y at c+90. Port 3 stores
    payload 3 for A at c+395. Port 1's Probe of A reads the store, so port
    0's Delete of y follows it, and port 2 must not be answered MISS before
    the store."""

    sweep = ((20, 40, 60, 90, 395, 400),)

    def y_head(self):
        return HEAD_Y + (2 if self.params.banks > 2 else 0)

    async def tables(self):
        p = self.params
        heads = {TABLE_A: HEAD_A, TABLE_X: HEAD_X, TABLE_Y: self.y_head()}
        self.expect(p.bank_of(HEAD_A) == 1 and p.bank_of(HEAD_X) == 0,
                    "heads A and x are not in banks 1 and 0")
        for table, head in heads.items():
            await self.table(table, limit=1, log2=0, base=head,
                             ovf_base=OVERFLOW_OTHER + 0x1000 * table)

    async def round(self, index, offsets):
        bench = self.bench
        to_delete_x, to_probe_x, to_delete_y, to_probe_y, to_store, to_snoops = offsets
        head_y = self.y_head()
        key_a = self.keys(TABLE_A, HEAD_A, 1)[0]
        key_x = self.keys(TABLE_X, HEAD_X, 1)[0]
        key_y = self.keys(TABLE_Y, head_y, 1)[0]
        self.bucket(HEAD_A, [(key_a, 1)], version=0x10)
        self.bucket(HEAD_X, [(key_x, 0x5800)], version=0x20)
        self.bucket(head_y, [(key_y, 0x5900)], version=0x30)
        await self.resident(2, TABLE_X, key_x)
        await self.resident(2, TABLE_Y, key_y)

        # port 3 owns HA with payload 2 and holds its snoops back
        word = self.bucket_words(TABLE_A, False, 0)
        owner = bench.bfms[OWNER]
        await self.send(OWNER, "RU", HEAD_A, expect=E)
        await self.store(OWNER, HEAD_A, word, PAYLOAD_GRANTED)
        self.expect(owner.state(HEAD_A) == M, f"port {OWNER} does not hold HA Modified")
        owner.config.snp_stall = 1.0
        self.keep(HEAD_A, HEAD_X, head_y)

        # the whole schedule is fixed before cycle c
        start = bench.cycle + START_MARGIN
        stores = []

        def store():
            bench.bfms[OWNER].enqueue(L1Op("STORE", HEAD_A, word, PAYLOAD_LATE, optional=True,
                                           on_done=lambda op: stores.append(bench.cycle)))

        def take_snoops():
            owner.config.snp_stall = 0.0

        schedule = Schedule(bench)
        schedule.at(start + to_store - 1, store)
        schedule.at(start + to_snoops - 1, take_snoops)
        probe_a = self.issue(1, hx.PROBE, TABLE_A, key_a, at=start)
        delete_x = self.issue(1, hx.DELETE, TABLE_X, key_x, at=start + to_delete_x)
        probe_x = self.issue(0, hx.PROBE, TABLE_X, key_x, at=start + to_probe_x)
        delete_y = self.issue(0, hx.DELETE, TABLE_Y, key_y, at=start + to_delete_y)
        probe_y = self.issue(2, hx.PROBE, TABLE_Y, key_y, at=start + to_probe_y)
        requests = [probe_a, delete_x, probe_x, delete_y, probe_y]

        # every answer, then the Downgrade answered
        await self.done(requests, ROUND_LIMIT)
        await bench.wait_until(lambda: not schedule.actions and owner.idle(), ROUND_LIMIT,
                               f"port {OWNER} answered its snoops")
        schedule.stop()
        events = [WaiterEvent.hash_op(request) for request in requests]
        if stores:
            events.append(WaiterEvent.store(OWNER, HEAD_A, word, PAYLOAD_LATE, stores[0]))

        what = f"c = {start}"
        final = await self.read_back([HEAD_A, HEAD_X, head_y])
        fault = self.judge_round(what, events, final, {})
        if fault is None:
            self.adopt(final)
        await self.send(OWNER, "EV", HEAD_A)
        self.logger.info(
            f"{what}: port 1's Probe of A returned {probe_a.rsp_data & PAYLOAD_MASK:#x} at "
            f"c+{probe_a.done_cycle - start}, port 0's Probe of x "
            f"{hx.RESULT_NAMES[probe_x.result]} at c+{probe_x.done_cycle - start}, port 2's "
            f"Probe of y {hx.RESULT_NAMES[probe_y.result]} at c+{probe_y.done_cycle - start}")

        # reach: the planned cycles, and the Probe of A still open at the store
        store_cycle = stores[0] if stores else None
        reach = self.first_unmet([
            self.planned(probe_a, start, "port 1's Probe of A"),
            self.planned(delete_x, start + to_delete_x, "port 1's Delete of x"),
            self.planned(probe_x, start + to_probe_x, "port 0's Probe of x"),
            self.planned(delete_y, start + to_delete_y, "port 0's Delete of y"),
            self.planned(probe_y, start + to_probe_y, "port 2's Probe of y"),
            (store_cycle == start + to_store,
             f"port {OWNER} made no store at c+{to_store} (it no longer held HA in E or M)"),
            (store_cycle is None or probe_a.done_cycle > store_cycle,
             f"port 1's Probe of A was answered at cycle {probe_a.done_cycle}, before port "
             f"{OWNER}'s store at cycle {store_cycle}"),
            (probe_x.done_cycle > delete_y.sent_cycle,
             f"port 0's Probe of x was answered at cycle {probe_x.done_cycle}, before its "
             f"Delete of y was accepted at cycle {delete_y.sent_cycle}"),
        ])
        return reach, fault


# =============================================================================
# A walk's later bucket written after the port's younger operation
# =============================================================================
@pyuvm.test()
class PortOrderLaterBucketFill(OrderCase):
    """Table 4 (limit 2, one head H4 in bank 0, region of two lines per bank
    from O in bank 0) is built by four Inserts, the last of which puts key k
    into slot 0 of bucket B = O with payload 0x4440. Table 3 has one
    resident head in bank 1 with key y. A clean-invalidate of [H4, H4+1)
    takes the head out of the cache while B stays, and memory then answers
    reads after 300 cycles. Port 0 probes k at c and deletes y at c+10, port
    2 probes y at c+20, and once port 2 is answered port 3 adds 0x100 to k's
    payload in B with an atomic. Port 0's Probe precedes its Delete, so
    when port 2 saw the Delete the Probe must return 0x4440."""

    sweep = ((10, 20),)

    def y_head(self):
        return HEAD_Y + 1

    async def tables(self):
        p = self.params
        self.expect(p.bank_of(HEAD_K) == 0 and p.bank_of(OVERFLOW_K) == 0
                    and p.bank_of(self.y_head()) == 1, "heads not in banks 0 and 1")
        await self.table(TABLE_K, limit=2, log2=0, base=HEAD_K, ovf_base=OVERFLOW_K,
                         ovf_lines=2 * p.banks)
        await self.table(TABLE_Y, limit=1, log2=0, base=self.y_head(),
                         ovf_base=OVERFLOW_OTHER)

    async def round(self, index, offsets):
        bench = self.bench
        to_delete, to_observer = offsets
        head_y = self.y_head()
        later = OVERFLOW_K

        # three keys fill H4 and k takes slot 0 of B
        keys = self.keys(TABLE_K, HEAD_K, 4)
        key_k = keys[-1]
        for slot, key in enumerate(keys):
            payload = LATER_PAYLOAD if key == key_k else 0x4400 + slot
            request = await self.run(1, hx.INSERT, TABLE_K, key, payload)
            self.expect(request.result == hx.INSERTED, f"Insert {slot} of table {TABLE_K} "
                                                       f"answered {hx.RESULT_NAMES[request.result]}")
        head_value, later_value = bench.model.value(HEAD_K), bench.model.value(later)
        self.expect(hx.field(head_value, 0, 5) == later << 6
                    and hx.field(later_value, 16, 8) == key_k
                    and hx.field(later_value, PAYLOAD_BYTE, 8) == LATER_PAYLOAD,
                    f"key k is not in slot 0 of bucket {later:#x} with payload "
                    f"{LATER_PAYLOAD:#x}")
        key_y = self.keys(TABLE_Y, head_y, 1)[0]
        self.bucket(head_y, [(key_y, 0x5900)], version=0x30)
        await self.resident(2, TABLE_Y, key_y)

        # head out of the cache, B kept, slow memory
        maint = MaintDriver(bench, self.apb)
        self.allow_errors()
        await maint.run(OP_CLEAN_INVALIDATE, SweepScope.by_range(HEAD_K, HEAD_K + 1))
        await self.apb.write(regs.IRQ_STATUS, 0xFF)
        bench.irq_allowed = False
        bench.configure_memory(read_latency=SLOW_READ_LATENCY)
        self.keep(HEAD_K, later, head_y)

        # Probe and Delete of port 0, Probe of port 2, then the atomic
        start = bench.cycle + START_MARGIN
        probe_k = self.issue(0, hx.PROBE, TABLE_K, key_k, at=start)
        delete_y = self.issue(0, hx.DELETE, TABLE_Y, key_y, at=start + to_delete)
        probe_y = self.issue(2, hx.PROBE, TABLE_Y, key_y, at=start + to_observer)
        await self.done([probe_y], ROUND_LIMIT)
        atomic = self.issue_line(OWNER, hx.ATOMIC, later << 6 | PAYLOAD_BYTE, hx.ADD,
                                 ATOMIC_DELTA)
        requests = [probe_k, delete_y, probe_y, atomic]
        await self.done(requests, ROUND_LIMIT)
        events = [WaiterEvent.hash_op(request) for request in requests[:3]]
        events.append(WaiterEvent.atomic(atomic))

        what = f"c = {start}"
        reads = [(line, cycle) for master in bench.masters for kind, line, cycle in master.log
                 if kind == "read" and cycle >= start]
        final = await self.read_back([HEAD_K, later, head_y])
        fault = self.judge_round(what, events, final, {})
        if fault is None:
            self.adopt(final)
        self.logger.info(
            f"{what}: port 0's Probe of k {hx.RESULT_NAMES[probe_k.result]} payload "
            f"{probe_k.rsp_data & PAYLOAD_MASK:#x} at c+{probe_k.done_cycle - start}, port 2's "
            f"Probe of y {hx.RESULT_NAMES[probe_y.result]} at c+{probe_y.done_cycle - start}, "
            f"atomic accepted at c+{atomic.sent_cycle - start} with old value "
            f"{atomic.rsp_data:#x}")

        # reach: the planned cycles, the head fetched, B still cached
        reach = self.first_unmet([
            self.planned(probe_k, start, "port 0's Probe of k"),
            self.planned(delete_y, start + to_delete, "port 0's Delete of y"),
            self.planned(probe_y, start + to_observer, "port 2's Probe of y"),
            (probe_k.done_cycle > delete_y.sent_cycle,
             f"port 0's Probe of k was answered at cycle {probe_k.done_cycle}, before its "
             f"Delete of y was accepted at cycle {delete_y.sent_cycle}"),
            (any(line == HEAD_K for line, _ in reads),
             f"head {HEAD_K:#x} was not read from memory after cycle {start}"),
            (not any(line == later for line, _ in reads),
             f"bucket {later:#x} was read from memory after cycle {start}, so it was not "
             f"cached"),
        ])
        return reach, fault


# =============================================================================
# Probe throughput with lines held exclusive by the L1s
# =============================================================================
class HeldExclusive:
    """Before the measurement port 0 reads one line of every bank, outside
    the table, with ReadUnique and keeps it in E. No request touches those
    lines afterwards, and port 0 must still hold each one in E at the end."""

    def holdings(self):
        p = self.params
        return {0: [p.line_at(bank, HELD_SET, HELD_TAG) for bank in range(p.banks)]}

    async def take_lines(self):
        for port, lines in self.held.items():
            for line in lines:
                await self.send(port, "RU", line, expect=E)

    async def resident_table(self):
        found = await super().resident_table()
        self.held = self.holdings()
        await self.take_lines()
        return found

    def lost_lines(self):
        return {port: [f"{line:#x}" for line in lines if self.state(port, line) != E]
                for port, lines in self.held.items()}

    async def body(self):
        try:
            await super().body()
        finally:
            lost = {port: lines for port, lines in self.lost_lines().items() if lines}
            for port, lines in self.held.items():
                kept = len(lines) - len(lost.get(port, []))
                self.logger.info(f"port {port} holds {kept} of {len(lines)} lines in E at the "
                                 f"end, lost {lost.get(port, [])}")
        self.expect(not lost, f"lines no longer held in E, by port: {lost}")


class HeldExclusiveDense(HeldExclusive):
    """Before the measurement every port reads 16 lines of its own with
    ReadShared, which has no other holder and must be granted E. The lines
    lie outside the table and cover every (bank, set) pair exactly once.
    No request touches them afterwards, and every port must still hold its
    lines in E at the end."""

    lines_per_port = 16
    read_limit = 20_000

    def holdings(self):
        p = self.params
        pairs = [(bank, set_index) for set_index in range(p.sets) for bank in range(p.banks)]
        self.expect(len(pairs) == p.ports * self.lines_per_port,
                    f"{len(pairs)} (bank, set) pairs for {p.ports} ports of "
                    f"{self.lines_per_port} lines")
        lines = [p.line_at(bank, set_index, HELD_TAG) for bank, set_index in pairs]
        count = self.lines_per_port
        return {port: lines[port * count:(port + 1) * count] for port in range(p.ports)}

    async def take_lines(self):
        p = self.params
        lines = [line for port_lines in self.held.values() for line in port_lines]
        self.expect(not any(desc.base <= line < desc.base + desc.buckets
                            or desc.in_overflow(line)
                            for desc in self.tables.values() for line in lines),
                    "a held line lies inside the table")
        self.expect(len({(p.bank_of(line), p.set_of(line)) for line in lines})
                    == p.banks * p.sets, "held lines miss a (bank, set) pair")

        # all reads in flight together, each port's own lines only
        items = []
        for port, port_lines in self.held.items():
            for line in port_lines:
                items.append((port, await self.send(port, "RS", line, wait=False, expect=E)))
        await self.bench.wait_until(lambda: all(item.done.is_set() for _, item in items),
                                    self.read_limit, "ReadShared of every held line")
        for port, item in items:
            state = item.op.request.state
            self.expect(state == E, f"port {port}'s ReadShared of {item.line:#x} was granted "
                                    f"{STATE_NAMES[state]}, expected E")
            self.expect_state(port, item.line, E)


@pyuvm.test()
class ProbeThroughputOwners(HeldExclusive, ProbeThroughput):
    """ProbeThroughput while port 0 holds one line of every bank in E."""


@pyuvm.test()
class PinnedLatencyOwners(HeldExclusive, PinnedLatency):
    """PinnedLatency while port 0 holds one line of every bank in E."""


@pyuvm.test()
class ProbeThroughputDenseOwners(HeldExclusiveDense, ProbeThroughput):
    """ProbeThroughput while every port holds 16 lines in E, one line in
    every set of every bank."""
