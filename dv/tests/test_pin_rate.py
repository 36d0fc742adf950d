# -----------------------------------------------------------------------------
# test_pin_rate.py : pin, unpin and upsert throughput
# -----------------------------------------------------------------------------

import pyuvm

from env.l1_bfm import HashOp, PinOp
from env.pin_check import PinChecker
from model import registers as regs
from model.hash_table import OP_PROBE, OP_UPSERT_ADD, RES_HIT, Descriptor
from model.linearize import History, Linearizer
from model.pin_table import PIN_PINNED
from tests.test_hash import ProbeTarget
from tests.test_pin_walk import BucketReads

QUOTA = 64


class RateTest(ProbeTarget):
    """Every port sends its whole list as fast as its credits allow. The
    rate is the number of counted requests over the cycles from the first
    acceptance to the last response. With queue_depth set, each port is
    handed its list a few requests at a time, so that at most that many wait
    to be sent."""

    log2_buckets = 9
    ops_per_port = 64
    queue_depth = None
    target = None
    max_cycles = 300_000

    def rate(self, counted, every):
        first = min(op.request.accept_cycle for op in every)
        last = max(op.request.done_cycle for op in every)
        return len(counted) / (last - first + 1), last - first + 1

    async def run_all(self, plan):
        bench = self.bench
        waiting = {port: list(reversed(ops)) for port, ops in plan.items()}

        def top_up(cycle):
            for port, ops in waiting.items():
                queue = bench.bfms[port].queue
                while ops and (self.queue_depth is None or len(queue) < self.queue_depth):
                    bench.bfms[port].enqueue(ops.pop())

        top_up(bench.cycle)
        bench.cycle_hooks.append(top_up)
        every = [op for ops in plan.values() for op in ops]
        for op in every:
            await self.wait_op(op, 100_000)
        bench.cycle_hooks.remove(top_up)
        return every

    def expect_target(self, rate, what):
        self.expect(rate >= self.target, f"{rate:.3f} {what} per cycle with every port "
                                         f"sending them, floor {self.target}")


class PinRateTest(RateTest):
    def configure(self, bench):
        super().configure(bench)
        self.checker = PinChecker(bench)

    async def pinned_table(self):
        table, card, stored, keys = await self.resident_table()
        desc = self.tables[table]
        stored_set = set(stored)
        self.checker.probe_line = lambda op: desc.head(op.key) if op.key in stored_set else None
        for port in range(self.params.ports):
            await self.checker.write_quota(self.apb, port, QUOTA)
        return table, card, stored, keys, desc

    def expect_no_refusal(self, pins):
        refused = [op for op in pins if op.request.pin_expect.status != PIN_PINNED]
        self.expect(not refused, f"{len(refused)} pins refused by the model, the measurement "
                                 f"assumes none; first {refused[0] if refused else ''}")

    async def finish_pins(self):
        await self.bench.drain(self.drain_limit)
        await self.checker.release_all()
        await self.checker.check_error_counts(self.apb)


# =============================================================================
# Probes with the pin flag
# =============================================================================
@pyuvm.test()
class FlagProbeThroughput(PinRateTest):
    """Every port probes random keys of the resident table with the pin flag,
    three in four of them stored, and unpins the head right after every
    Probe of a stored key. Each UNPIN is accepted after its Probe, so in
    acceptance order it finds the reference that the Probe added. The floor
    is the rate stated for the RTL before the hash turn."""

    target = 0.333

    async def body(self):
        p, rng = self.params, self.rng
        table, card, stored, keys, desc = await self.pinned_table()
        absent = [k for k in keys if k not in set(stored)]
        plan, probes, unpins = {}, [], []
        for port in range(p.ports):
            plan[port] = []
            for _ in range(self.ops_per_port):
                hit = rng.random() < 0.75
                key = rng.choice(stored if hit or not absent else absent)
                probe = HashOp(OP_PROBE, table=table, key=key, pin=1)
                plan[port].append(probe)
                probes.append(probe)
                if hit:
                    unpin = PinOp("UNPIN", desc.head(key))
                    plan[port].append(unpin)
                    unpins.append(unpin)
        every = await self.run_all(plan)

        hits = 0
        for op in probes:
            expected = card.hash_effect(OP_PROBE, table, op.key).response
            hits += expected.result == RES_HIT
            self.expect_response(op, expected)
        self.expect_no_refusal([op for op in probes if op.key in set(stored)])
        errors = [op for op in unpins if op.request.pin_expect.error]
        self.expect(not errors, f"{len(errors)} UNPINs found no reference in the model")
        rate, cycles = self.rate(probes, every)
        print(f"IVTB_METRIC flag_probe_throughput={rate:.3f} probes={len(probes)} hits={hits} "
              f"unpins={len(unpins)} cycles={cycles} all_requests_per_cycle="
              f"{len(every) / cycles:.3f} target={self.target}")
        await self.finish_pins()
        self.expect_target(rate, "flagged Probes")


# =============================================================================
# PIN and UNPIN, one PIN in four of a missing line
# =============================================================================
@pyuvm.test()
class PinUnpinThroughput(PinRateTest):
    """Every port pins a line and unpins it again, over and over. Three PINs
    in four go to heads of the resident table and one in four to a line
    that no request has touched, so it misses and holds back the later pin
    requests of its bank until its fill is done."""

    async def body(self):
        p, rng = self.params, self.rng
        table, card, stored, keys, desc = await self.pinned_table()
        heads = self.head_lines(table)
        plan, pins, unpins, missing = {}, [], [], 0
        for port in range(p.ports):
            plan[port] = []
            for index in range(self.ops_per_port // 2):
                if index % 4 == port % 4:
                    bank = rng.randrange(p.banks)
                    line = p.line_at(bank, rng.randrange(p.sets), 4 * p.ways + missing)
                    missing += 1
                else:
                    line = rng.choice(heads)
                pin, unpin = PinOp("PIN", line), PinOp("UNPIN", line)
                plan[port] += [pin, unpin]
                pins.append(pin)
                unpins.append(unpin)
        every = await self.run_all(plan)

        self.expect_no_refusal(pins)
        errors = [op for op in unpins if op.request.pin_expect.error]
        self.expect(not errors, f"{len(errors)} UNPINs found no reference in the model")
        fetched = sum(self.reads_of(op.line) for op in pins if op.line not in set(heads))
        self.expect(fetched == missing, f"{fetched} of the {missing} missing lines were read "
                                        f"from memory")
        rate, cycles = self.rate(every, every)
        print(f"IVTB_METRIC pin_unpin_throughput={rate:.3f} pins={len(pins)} "
              f"unpins={len(unpins)} missing={missing} cycles={cycles}")
        await self.finish_pins()

    def configure(self, bench):
        super().configure(bench)
        self.start_memory_log()


# =============================================================================
# UpsertAdd on single-bucket chains, the group-by case
# =============================================================================
@pyuvm.test()
class UpsertThroughput(RateTest):
    """Every port adds random deltas to random stored keys of the resident
    table. Responses depend on the order of updates to one key, so they and
    the final heads are judged by the linearizability search, and acceptance
    order must be one of the orders that fit. The floor is the rate stated
    for the RTL before the hash turn."""

    target = 0.305

    async def body(self):
        p, rng = self.params, self.rng
        table, card, stored, keys = await self.resident_table()
        desc = self.tables[table]
        snapshot = {head: self.bench.memory.peek(head) for head in self.head_lines(table)}
        plan = {port: [HashOp(OP_UPSERT_ADD, table=table, key=rng.choice(stored),
                              value=rng.getrandbits(64)) for _ in range(self.ops_per_port)]
                for port in range(p.ports)}
        every = await self.run_all(plan)
        rate, cycles = self.rate(every, every)

        history = History()
        for port, ops in plan.items():
            for op in ops:
                request = op.request
                history.add_hash(port, request.accept_cycle, request.done_cycle, table,
                                 op.opcode, op.key, op.value, request.response)
        heads = sorted({desc.head(op.key) for op in every})
        BucketReads(self.bench.bfms, heads)
        final_read = await self.read_back(heads)

        checker = Linearizer([self.tables.get(t, Descriptor()) for t in range(16)], p.banks,
                             lambda line: (snapshot[line], 0))
        failures = checker.check(history, final_read)
        hits = sum(1 for op in every if op.request.response.result == RES_HIT)
        print(f"IVTB_METRIC upsert_throughput={rate:.3f} upserts={len(every)} hits={hits} "
              f"cycles={cycles} chains={len(heads)} states={checker.explored} "
              f"target={self.target}")
        for failure in failures:
            self.logger.error(f"not linearizable, {failure}")
        self.expect(not failures, f"{len(failures)} chains fit no order; first: "
                                  f"{failures[0] if failures else ''}")
        self.expect(not checker.order_mismatches,
                    f"{len(checker.order_mismatches)} chains that no order of section 7.2 "
                    f"fits; first: "
                    f"{checker.order_mismatches[0] if checker.order_mismatches else ''}")
        self.expect_target(rate, "UpsertAdds")


# =============================================================================
# The same two rates with two requests queued per port
# =============================================================================
@pyuvm.test()
class FlagProbeThroughputQueued(FlagProbeThroughput):
    """FlagProbeThroughput with 120 flagged Probes per port and at most two
    requests of each port waiting to be sent."""

    ops_per_port = 120
    queue_depth = 2


@pyuvm.test()
class UpsertThroughputQueued(UpsertThroughput):
    """UpsertThroughput with 120 UpsertAdds per port, at most two requests
    of each port waiting to be sent, and the quotas of the flagged test."""

    ops_per_port = 120
    queue_depth = 2

    async def resident_table(self):
        found = await super().resident_table()
        for port in range(self.params.ports):
            await self.apb.write(regs.quota(port), QUOTA)
        return found
