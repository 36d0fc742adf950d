# -----------------------------------------------------------------------------
# test_top.py : top-level main-path tests
# -----------------------------------------------------------------------------

import os
import random

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from env.components import L2BaseTest, RandomTrafficSeq
from env.l1_bfm import L1Op
from env.traffic import RandomTraffic
from model.coherent import E, I, S, STATE_NAMES


def env_int(name, default):
    return int(os.environ.get(name, default))


class DirectedTest(L2BaseTest):
    max_cycles = 60_000

    def expect(self, ok, message):
        if not ok:
            self.bench.fail(message)

    def expect_state(self, port, line, state):
        held = self.state(port, line)
        self.expect(held == state, f"port {port} holds line {line:#x} in "
                                   f"{STATE_NAMES[held]}, expected {STATE_NAMES[state]}")

    def line(self, bank=0, set_index=1, tag=1):
        return self.params.line_at(bank, set_index, tag)

    def reads_of(self, line):
        return sum(1 for m in self.bench.masters for e in m.log if e[0] == "read" and e[1] == line)

    def start_memory_log(self):
        for master in self.bench.masters:
            master.log = []
            master.watchers.append(lambda kind, index, line, cycle, log=master.log:
                                   log.append((kind, line, cycle)))

    async def send_together(self, sends):
        """Enqueues requests on several ports in one cycle; ties in one
        cycle are ordered by port index."""
        items = []
        for port, kind, line in sends:
            items.append(await self.send(port, kind, line, wait=False))
        for item in items:
            await item.done.wait()
        return items


# =============================================================================
# Reset and the first credit
# =============================================================================
@pyuvm.test()
class FirstCredit(DirectedTest):
    """Every port sends a ReadShared in the cycle after its first credit."""

    async def scenario(self):
        bench = self.bench
        release = bench.cycle
        items = [await self.send(p, "RS", self.line(p % self.params.banks, 2, p), wait=False)
                 for p in range(self.params.ports)]
        for item in items:
            await item.done.wait()
        for bfm, item in zip(bench.bfms, items):
            first = bfm.credit_cycles[0]
            accept = item.op.request.accept_cycle
            self.expect(accept == first + 1,
                        f"port {bfm.port} accepted at cycle {accept}, first credit at {first}")
            self.expect(len(bfm.credit_cycles) >= 4,
                        f"port {bfm.port} got {len(bfm.credit_cycles)} credits")
        self.logger.info(f"first credit {min(b.credit_cycles[0] for b in bench.bfms) - release} "
                         f"cycles after reset release")


# =============================================================================
# Coherence table rows
# =============================================================================
@pyuvm.test()
class ReadSharedNoHolder(DirectedTest):
    async def scenario(self):
        x = self.line()
        await self.send(0, "RS", x, expect=E)
        await self.send(0, "EV", x)
        await self.send(1, "RS", x, expect=E)
        self.expect_state(1, x, E)


@pyuvm.test()
class ReadSharedSharers(DirectedTest):
    async def scenario(self):
        x = self.line()
        await self.send(0, "RS", x, expect=E)
        await self.send(1, "RS", x, expect=S)
        self.expect_state(0, x, S)
        await self.send(2, "RS", x, expect=S)
        for port in range(3):
            self.expect_state(port, x, S)


@pyuvm.test()
class ReadSharedOwner(DirectedTest):
    """Downgrade of a clean and of a dirty owner; the M data is returned and
    stays visible after the owner lets go."""

    async def scenario(self):
        clean, dirty = self.line(tag=1), self.line(tag=2)
        await self.send(0, "RS", clean, expect=E)
        await self.send(1, "RS", clean, expect=S)
        self.expect_state(0, clean, S)

        await self.send(0, "RU", dirty, expect=E)
        await self.store(0, dirty, 3, 0x1111_2222_3333_4444)
        await self.send(1, "RS", dirty, expect=S)
        self.expect_state(0, dirty, S)
        await self.send(0, "EV", dirty)
        await self.send(1, "EV", dirty)
        await self.send(2, "RS", dirty, expect=E)


@pyuvm.test()
class ReadUniqueSharers(DirectedTest):
    async def scenario(self):
        x = self.line()
        for port in range(3):
            await self.send(port, "RS", x)
        await self.send(3, "RU", x, expect=E)
        for port in range(3):
            self.expect_state(port, x, I)
        await self.store(3, x, 0, 0xABCD)
        await self.send(0, "RU", x, expect=E)
        self.expect_state(3, x, I)


@pyuvm.test()
class UpgradeSharer(DirectedTest):
    async def scenario(self):
        x = self.line()
        await self.send(0, "RS", x)
        await self.send(1, "RS", x)
        item = await self.send(0, "UPG", x, expect=E)
        self.expect(not item.op.request.with_data, "Upgrade from a sharer carried data")
        self.expect_state(1, x, I)
        await self.store(0, x, 5, 0x55)
        await self.send(1, "RS", x, expect=S)


@pyuvm.test()
class UpgradeNonSharer(DirectedTest):
    """Port 0's ReadUnique is accepted one cycle before port 1's Upgrade, so
    the Upgrade finds port 1 invalidated and must come back with data."""

    async def scenario(self):
        x = self.line()
        await self.send(1, "RS", x)
        await self.send(2, "RS", x)
        unique = await self.send(0, "RU", x, wait=False)
        await RisingEdge(self.bench.dut.clk)
        upgrade = await self.send(1, "UPG", x, wait=False)
        await unique.done.wait()
        await upgrade.done.wait()
        self.expect(unique.op.request.accept_cycle < upgrade.op.request.accept_cycle,
                    "ReadUnique was not accepted before the Upgrade")
        self.expect(upgrade.op.request.with_data,
                    "Upgrade from a port that was invalidated came back without data")
        self.expect_state(0, x, I)
        self.expect_state(1, x, E)
        self.expect_state(2, x, I)


@pyuvm.test()
class WriteBackOwner(DirectedTest):
    async def scenario(self):
        x = self.line()
        await self.send(0, "RU", x, expect=E)
        await self.store(0, x, 7, 0xFEED_F00D)
        await self.send(0, "WB", x)
        await self.send(1, "RS", x, expect=E)
        await self.send(1, "EV", x)
        await self.send(2, "RU", x, expect=E)


@pyuvm.test()
class WriteBackRace(DirectedTest):
    """Stale WriteBack and stale Evict after an Invalidate, in both orders.
    In one cycle the lower port index is accepted first."""

    async def scenario(self):
        bench = self.bench

        # Invalidate first: port 0 ReadUnique beside port 1 WriteBack
        x = self.line(tag=1)
        await self.send(1, "RU", x)
        await self.store(1, x, 1, 0x1001)
        answers = bench.bfms[1].wb_answers
        await self.send_together([(0, "RU", x), (1, "WB", x)])
        self.expect(bench.bfms[1].wb_answers == answers + 1,
                    "the ReadUnique did not snoop the line out of the write-back buffer")
        self.expect_state(0, x, E)
        await self.store(0, x, 2, 0x2002)
        await self.send(2, "RS", x, expect=S)
        self.expect_state(0, x, S)

        # WriteBack first: port 0 WriteBack beside port 1 ReadUnique
        y = self.line(tag=2)
        await self.send(0, "RU", y)
        await self.store(0, y, 3, 0x3003)
        await self.send_together([(0, "WB", y), (1, "RU", y)])
        self.expect_state(1, y, E)
        await self.store(1, y, 4, 0x4004)
        await self.send(2, "RS", y, expect=S)

        # Invalidate first: port 0 ReadUnique beside port 1 Evict
        z = self.line(tag=3)
        await self.send(1, "RS", z, expect=E)
        unique, evict = await self.send_together([(0, "RU", z), (1, "EV", z)])
        self.expect(unique.op.request.accept_cycle == evict.op.request.accept_cycle,
                    "ReadUnique and Evict were not accepted in one cycle")
        await self.store(0, z, 5, 0x5005)
        await self.send(2, "RS", z, expect=S)
        self.expect_state(0, z, S)

        # Evict first: port 0 Evict beside port 1 ReadUnique
        w = self.line(tag=4)
        await self.send(0, "RS", w, expect=E)
        await self.send_together([(0, "EV", w), (1, "RU", w)])
        await self.store(1, w, 6, 0x6006)
        await self.send(2, "RS", w, expect=S)

        # snoop answered from the write-back buffer while the ack is held
        v = self.line(tag=5)
        self.bench.bfms[1].config.rsp_stall = 0.9
        await self.send(1, "RU", v)
        await self.store(1, v, 7, 0x7007)
        await self.send_together([(0, "RS", v), (1, "WB", v)])
        self.bench.bfms[1].config.rsp_stall = 0.0
        await self.send(0, "EV", v)
        await self.send(3, "RU", v, expect=E)


@pyuvm.test()
class ReviewCase1(DirectedTest):
    """An Invalidate must not overtake the grant it cancels: port 0 reads a
    line shared by port 1 while port 1 upgrades it in the next cycle, with
    port 0's response channel mostly stalled."""

    async def scenario(self):
        bench = self.bench
        for round_index in range(6):
            x = self.line(set_index=3, tag=round_index + 1)
            await self.send(1, "RS", x)
            await self.send(2, "RS", x)
            await self.send(2, "DROP", x)
            bench.bfms[0].config.rsp_stall = 0.95
            read = await self.send(0, "RS", x, wait=False)
            for _ in range(round_index % 3):
                await RisingEdge(bench.dut.clk)
            upgrade = await self.send(1, "UPG", x, wait=False)
            await read.done.wait()
            await upgrade.done.wait()
            bench.bfms[0].config.rsp_stall = 0.0
            self.expect_state(1, x, E)
            self.expect_state(0, x, I)
            await self.store(1, x, 0, round_index)
            await self.send(1, "WB", x)


# =============================================================================
# Eviction, write-back hazard and merging
# =============================================================================
def set_lines(params, bank, set_index, count, first_tag=1):
    return [params.line_at(bank, set_index, first_tag + t) for t in range(count)]


@pyuvm.test()
class BackInvalidation(DirectedTest):
    """Fill one set past its ways with lines held in L1s, some dirty."""

    async def scenario(self):
        p = self.params
        lines = set_lines(p, 1 % p.banks, 4, 2 * p.ways)
        invalidates = []
        bench = self.bench
        for port, line in enumerate(lines):
            owner = port % p.ports
            await self.send(owner, "RS" if port % 3 else "RU", line)
            if port % 3 == 0:
                await self.store(owner, line, port % 8, 0xD1D1_0000 + port)
        held = sum(1 for line in lines[:p.ways] for bfm in bench.bfms if bfm.state(line) != I)
        self.expect(held < p.ways, "no L1 copy of the first lines was back-invalidated")
        self.expect(bench.back_invalidations > 0, "no back-invalidation seen")
        for index, line in enumerate(lines):
            reader = next(b.port for b in bench.bfms if b.state(line) == I)
            await self.send(reader, "RS", line)


@pyuvm.test()
class WriteBackRefetch(DirectedTest):
    """A dirty line is evicted while its AXI write response is held back; a
    refetch of the line must wait for the response. The line is then
    dirtied and evicted again, and read back (DR-6 on the main path)."""

    max_cycles = 120_000

    async def scenario(self):
        bench, p = self.bench, self.params
        self.start_memory_log()
        bank, set_index = 0, 6
        x = p.line_at(bank, set_index, 1)
        master = bench.masters[bench.masters[0].master_of(x)]
        await self.send(0, "RU", x)
        await self.store(0, x, 2, 0xAAAA)
        await self.send(0, "WB", x)
        master.held_lines.add(x)

        fillers = set_lines(p, bank, set_index, 2 * p.ways, first_tag=2)
        for index, line in enumerate(fillers):
            await self.send(1 + index % (p.ports - 1), "RS", line)
            await self.send(1 + index % (p.ports - 1), "EV", line)
            if any(e[0] == "write" and e[1] == x for e in master.log):
                break
        self.expect(any(e[0] == "write" and e[1] == x for e in master.log),
                    f"line {x:#x} was never written back")

        refetch = await self.send(0, "RU", x, wait=False)
        await bench.cycles(400)
        self.expect(not refetch.done.is_set(), "refetch finished while the write response "
                                               "was held back")
        master.held_lines.discard(x)
        await refetch.done.wait()
        await self.store(0, x, 3, 0xBBBB)
        await self.send(0, "WB", x)
        master.held_lines.add(x)
        writes_before = sum(1 for e in master.log if e[0] == "write" and e[1] == x)
        for index, line in enumerate(fillers):
            await self.send(1 + index % (p.ports - 1), "RS", line)
            await self.send(1 + index % (p.ports - 1), "EV", line)
            if sum(1 for e in master.log if e[0] == "write" and e[1] == x) > writes_before:
                break
        await bench.cycles(200)
        master.held_lines.discard(x)
        await self.send(2, "RS", x, expect=E)


@pyuvm.test()
class MergedMisses(DirectedTest):
    """Every port reads one missing line in the same cycle: one memory read."""

    async def scenario(self):
        self.start_memory_log()
        for round_index in range(3):
            x = self.line(bank=round_index % self.params.banks, set_index=7, tag=round_index + 1)
            items = [await self.send(p, "RS", x, wait=False) for p in range(self.params.ports)]
            for item in items:
                await item.done.wait()
            self.expect(self.reads_of(x) == 1, f"line {x:#x} read {self.reads_of(x)} times")
            for port in range(self.params.ports):
                self.expect_state(port, x, S if self.params.ports > 1 else E)


class ManyMisses(DirectedTest):
    """Distinct misses from every port against a slow memory."""

    read_latency = 1500
    max_cycles = 120_000

    def configure(self, bench):
        bench.configure_memory(read_latency=self.read_latency)
        bench.stall_limit = 3 * self.read_latency + 5000

    def outstanding(self):
        return sum(m.outstanding_reads() for m in self.bench.masters)

    def miss_lines(self, per_bank, banks=None):
        p = self.params
        banks = range(p.banks) if banks is None else banks
        return [p.line_at(b, s % p.sets, 100 + s // p.sets)
                for b in banks for s in range(per_bank)]


@pyuvm.test()
class FullTransactionTable(ManyMisses):
    """Three times NUM_MSHRS misses to one bank: the table fills and every
    request still completes."""

    async def scenario(self):
        p, bench = self.params, self.bench
        lines = self.miss_lines(3 * p.mshrs, banks=[0])
        peak = [0]
        bench.cycle_hooks.append(lambda cycle: peak.__setitem__(0, max(peak[0], self.outstanding())))
        items = [await self.send(i % p.ports, "RS", line, wait=False) for i, line in enumerate(lines)]
        for item in items:
            await item.done.wait()
        self.logger.info(f"peak outstanding reads of bank 0: {peak[0]}")
        self.expect(peak[0] == p.mshrs, f"peak outstanding reads of one bank {peak[0]}, "
                                        f"expected NUM_MSHRS = {p.mshrs}")


@pyuvm.test()
class ReadDataBurst(DirectedTest):
    """NUM_MSHRS misses to bank 0 in consecutive sets, so that both memory
    masters serve the bank. Both masters hold the reads until every one is
    on the bus and then answer them at one edge, so read data for one bank
    arrives on both masters together. Every request completes in E with
    one memory read of its line."""

    async def scenario(self):
        p, bench = self.params, self.bench
        self.start_memory_log()
        lines = [p.line_at(0, set_index, 60) for set_index in range(p.mshrs)]
        masters = {bench.masters[0].master_of(line) for line in lines}
        self.expect(masters == {0, 1}, f"lines {[hex(x) for x in lines]} use masters "
                                       f"{masters}, expected both")
        for master in bench.masters:
            master.held_reads.update(lines)
        items = [await self.send(i % p.ports, "RS", line, wait=False)
                 for i, line in enumerate(lines)]
        await bench.wait_until(lambda: all(self.reads_of(x) == 1 for x in lines), 3000,
                               "every read on the bus")
        await bench.cycles(100)
        self.expect(not any(item.done.is_set() for item in items),
                    "a request completed before its read data")

        # both masters answer at the same edge
        for master in bench.masters:
            master.held_reads.difference_update(lines)
        for item in items:
            await item.done.wait()
        for i, line in enumerate(lines):
            self.expect(self.reads_of(line) == 1, f"line {line:#x} read {self.reads_of(line)} "
                                                  f"times, expected once")
            self.expect_state(i % p.ports, line, E)


@pyuvm.test()
class OutstandingMisses(ManyMisses):
    """DR-13: NUM_BANKS x NUM_MSHRS distinct misses outstanding at once."""

    async def scenario(self):
        p, bench = self.params, self.bench
        lines = self.miss_lines(p.mshrs)
        peak = [0]
        bench.cycle_hooks.append(lambda cycle: peak.__setitem__(0, max(peak[0], self.outstanding())))
        items = [await self.send(i % p.ports, "RS", line, wait=False) for i, line in enumerate(lines)]
        for item in items:
            await item.done.wait()
        target = p.banks * p.mshrs
        print(f"IVTB_METRIC outstanding_misses={peak[0]} target={target}")
        self.expect(peak[0] >= target, f"peak outstanding misses {peak[0]}, expected {target}")


@pyuvm.test()
class ParkedOrder(ManyMisses):
    """DR-2 on the main path: with every entry of bank 0 busy, a ReadUnique
    to a resident shared line must park, and a younger ReadShared of that
    line must not pass it."""

    read_latency = 800

    async def scenario(self):
        p, bench = self.params, self.bench
        y = p.line_at(0, 9, 1)
        await self.send(2, "RS", y)
        await self.send(3, "RS", y)
        fill = [await self.send(i % p.ports, "RS", line, wait=False)
                for i, line in enumerate(self.miss_lines(p.mshrs, banks=[0]))]
        await self.wait_until_full(p.mshrs)
        older = await self.send(0, "RU", y, wait=False)
        await RisingEdge(bench.dut.clk)
        younger = await self.send(1, "RS", y, wait=False)
        await younger.done.wait()
        await older.done.wait()
        a, b = older.op.request, younger.op.request
        self.expect(a.done_cycle < b.done_cycle,
                    f"younger ReadShared (done {b.done_cycle}) passed the parked "
                    f"ReadUnique (done {a.done_cycle})")
        self.expect(b.state == S, f"younger ReadShared granted {STATE_NAMES[b.state]}")
        for item in fill:
            await item.done.wait()

    async def wait_until_full(self, count):
        await self.bench.wait_until(lambda: self.bench.masters[0].outstanding_reads()
                                    + self.bench.masters[1].outstanding_reads() >= count,
                                    5000, "transaction table full")


# =============================================================================
# Random traffic
# =============================================================================
class RandomBase(L2BaseTest):
    ops_per_port = 200
    pool_lines = 64
    error_lines = 2
    max_cycles = 400_000

    def configure(self, bench):
        bench.configure_bfms(rsp_stall=0.3, snp_stall=0.3, snoop_delay=(0, 20), wb_gap=0.2)
        bench.configure_memory(ar_stall=0.2, aw_stall=0.2, w_stall=0.2, r_gap=0.2,
                               b_gap=0.2, latency_jitter=20, write_error_rate=0.05,
                               interleave=True)
        self.ops_per_port = env_int("IVTB_OPS", self.ops_per_port)

    def make_pool(self, rng):
        p = self.params
        sets = rng.sample(range(p.sets), min(4, p.sets))
        pool = set()
        while len(pool) < self.pool_lines:
            bank = rng.randrange(p.banks)
            tag = rng.randrange(1, 3 * p.ways)
            pool.add(p.line_at(bank, rng.choice(sets), tag))
        pool = sorted(pool)
        errors = set(rng.sample(pool, self.error_lines))
        return pool, errors

    async def run_traffic(self, ops):
        bench = self.bench
        rng = random.Random(self.seed * 7919 + 1)
        pool, errors = self.make_pool(rng)
        bench.memory.error_lines = errors
        seqs = []
        for agent in self.env.agents:
            traffic = RandomTraffic(random.Random(rng.getrandbits(32)), pool, ops,
                                    read_only=errors)
            seqs.append(RandomTrafficSeq(f"random_{agent.bfm.port}", traffic))
        for seq, agent in zip(seqs, self.env.agents):
            cocotb.start_soon(seq.start(agent.seqr))
        await bench.wait_until(lambda: all(s.traffic.done() for s in seqs))
        return seqs


@pyuvm.test()
class RandomMain(RandomBase):
    async def scenario(self):
        await self.run_traffic(self.ops_per_port)
        self.logger.info(f"stores {self.bench.model.stores}, snoops "
                         f"{sum(b.snoop_count for b in self.bench.bfms)}")


@pyuvm.test()
class RandomInitialState(RandomBase):
    """Short random run; the runner starts this one from a random state."""
    ops_per_port = 40

    async def scenario(self):
        await self.run_traffic(self.ops_per_port)


@pyuvm.test()
class ResetMidTraffic(RandomBase):
    """Reset in the middle of random traffic; afterwards the cache is empty
    and memory holds what was written back."""

    ops_per_port = 60

    async def scenario(self):
        bench = self.bench
        rng = random.Random(self.seed)
        pool, errors = self.make_pool(rng)
        for round_index in range(2):
            for bfm in bench.bfms:
                bfm.traffic = RandomTraffic(random.Random(rng.getrandbits(32)), pool,
                                            self.ops_per_port, read_only=errors)
            await bench.cycles(300 + 200 * round_index)
            for bfm in bench.bfms:
                bfm.traffic = None
            await bench.reset(10 + 7 * round_index)
            items = [await self.send(p, "RS", pool[p % len(pool)], wait=False)
                     for p in range(self.params.ports)]
            for bfm, item in zip(bench.bfms, items):
                await item.done.wait()


# =============================================================================
# Targets
# =============================================================================
@pyuvm.test()
class ReadHitLatency(DirectedTest):
    """Unloaded read hit: acceptance to the first data beat."""

    target = 14

    async def scenario(self):
        p = self.params
        latencies = []
        for index in range(2 * p.banks):
            x = p.line_at(index % p.banks, 11, 1 + index // p.banks)
            await self.send(0, "RS", x)
            await self.send(0, "EV", x)
            await self.bench.cycles(20)
            item = await self.send(1 + index % (p.ports - 1), "RS", x, expect=E)
            request = item.op.request
            self.expect(not request.miss, f"line {x:#x} missed on the second read")
            latencies.append(request.first_beat_cycle - request.accept_cycle)
        worst = max(latencies)
        print(f"IVTB_METRIC read_hit_latency_max={worst} min={min(latencies)} "
              f"target={self.target}")
        self.expect(worst <= self.target,
                    f"read hit latency {worst} cycles, target {self.target}")


@pyuvm.test()
class StreamingMisses(DirectedTest):
    """Every port streams ReadShared misses over new lines, keeping the lines
    it reads, so victims are held in L1s. Measures the read data rate of both
    memory masters against their 64 bytes per cycle."""

    target = 0.90
    max_cycles = 200_000

    def configure(self, bench):
        bench.configure_bfms(snoop_delay=(0, 20))
        for bfm in bench.bfms:
            bfm.keep_completed = False

    async def scenario(self):
        p, bench = self.params, self.bench
        capacity = p.banks * p.sets * p.ways
        warmup = capacity + 512
        window = env_int("IVTB_STREAM_WINDOW", 3000)
        next_line = [0x40000 + port * 0x10000 for port in range(p.ports)]
        per_port_depth = 12
        issued = [0]

        def feed(cycle):
            for bfm in bench.bfms:
                if len(bfm.queue) + len(bfm.outstanding) < per_port_depth:
                    line = next_line[bfm.port]
                    next_line[bfm.port] += 1
                    bfm.enqueue(L1Op("RS", line))
                    issued[0] += 1

        bench.cycle_hooks.append(feed)
        await bench.wait_until(lambda: issued[0] >= warmup, 100_000, "warm-up")
        beats0 = sum(m.read_beats for m in bench.masters)
        stalls0 = [m.r_stall_cycles for m in bench.masters]
        start = bench.cycle
        await bench.cycles(window)
        beats = sum(m.read_beats for m in bench.masters) - beats0
        cycles = bench.cycle - start
        stalls = [m.r_stall_cycles - s for m, s in zip(bench.masters, stalls0)]
        bench.cycle_hooks.remove(feed)
        ratio = beats / (2.0 * cycles)
        print(f"IVTB_METRIC streaming_fraction={ratio:.3f} beats={beats} cycles={cycles} "
              f"r_stall_m0={stalls[0]} r_stall_m1={stalls[1]} target={self.target}")
        self.expect(ratio >= self.target,
                    f"streaming reached {ratio:.3f} of 64 bytes per cycle, target {self.target}")


# =============================================================================
# Victim-way waits (second review, case 4)
# =============================================================================
def hold_reads(bench, lines, held):
    for master in bench.masters:
        if held:
            master.held_reads.update(lines)
        else:
            master.held_reads.difference_update(lines)


@pyuvm.test()
class WayWaitRelease(DirectedTest):
    """Every way of one set is taken by a fill whose read data memory holds
    back, with a second reader merged on each. Misses to the set from several
    ports then find no way and wait. One fill is let go, and the waiters must
    all pass through that one way while the other seven fills are still held;
    then the rest are let go."""

    max_cycles = 150_000
    waiter_sends = [(2, "RS", 0), (3, "RS", 1), (4, "RU", 0), (5, "RS", 2),
                    (6, "RS", 0), (7, "RU", 1), (0, "RS", 3), (1, "RU", 4),
                    (2, "RS", 5)]

    async def scenario(self):
        p, bench = self.params, self.bench
        self.start_memory_log()
        bank, set_index = 0, 5
        held = set_lines(p, bank, set_index, p.ways, first_tag=1)
        waiting = set_lines(p, bank, set_index, 6, first_tag=p.ways + 1)
        hold_reads(bench, held, True)

        # every way taken by a held fill
        fills = [await self.send(i % p.ports, "RS", line, wait=False)
                 for i, line in enumerate(held)]
        await bench.wait_until(lambda: all(self.reads_of(line) == 1 for line in held),
                               3000, "every fill of the set sent to memory")
        merged = [await self.send((i + 1) % p.ports, "RS", line, wait=False)
                  for i, line in enumerate(held)]

        # misses that find no way, one cycle apart
        waiters = []
        for port, kind, index in self.waiter_sends:
            item = await self.send(port % p.ports, kind, waiting[index], wait=False)
            item.port = port % p.ports
            waiters.append((item, waiting[index]))
            await RisingEdge(bench.dut.clk)
        await bench.cycles(500)
        early = [line for item, line in waiters if item.done.is_set()]
        self.expect(not early, f"misses {[hex(x) for x in early]} completed while every "
                               f"way of the set was held by a fill")
        self.expect(not any(i.done.is_set() for i in fills + merged),
                    "a held fill completed before its read data")

        # one way comes free: every waiter must get through it
        hold_reads(bench, held[:1], False)
        for item in (fills[0], merged[0]):
            await item.done.wait()
        await self.wait_for_waiters(waiters, 20_000)
        self.expect(not any(i.done.is_set() for i in fills[1:] + merged[1:]),
                    "a fill completed while memory still held its data")
        self.check_line_order(waiters)
        firsts = {}
        for item, line in waiters:
            firsts.setdefault(line, item)
        order = sorted(firsts.values(), key=lambda i: i.op.request.accept_cycle)
        done = [i.op.request.done_cycle for i in order]
        self.expect(done == sorted(done),
                    "misses waiting for a way of one set were not served in arrival order "
                    f"(done cycles {done})")

        # the rest of the fills
        hold_reads(bench, held, False)
        for item in fills + merged:
            await item.done.wait()
        self.logger.info(f"back-invalidations {bench.back_invalidations}")

        # read every line back from a port that does not hold it
        for line in held + waiting:
            reader = next(b.port for b in bench.bfms if b.state(line) == I
                          and line not in b.line_busy)
            await self.send(reader, "RS", line)

    async def wait_for_waiters(self, waiters, limit):
        bench = self.bench
        start = bench.cycle
        while not all(item.done.is_set() for item, _ in waiters):
            if bench.cycle - start > limit:
                text = ", ".join(f"port {item.port} {item.kind} {line:#x} "
                                 f"{'done' if item.done.is_set() else 'waiting'}"
                                 for item, line in waiters)
                bench.fail(f"misses waiting for a way not all served through the one "
                           f"free way within {limit} cycles: {text}")
            await RisingEdge(bench.dut.clk)

    def check_line_order(self, waiters):
        """Two requests to one line of which one is a ReadUnique must be
        answered in acceptance order, because the younger one has to take the
        line back from the older one's L1 first."""
        for first, (a, line_a) in enumerate(waiters):
            for b, line_b in waiters[first + 1:]:
                if line_a != line_b or "RU" not in (a.kind, b.kind):
                    continue
                ra, rb = a.op.request, b.op.request
                self.expect(ra.done_cycle < rb.done_cycle,
                            f"line {line_a:#x}: {b.kind} from port {b.port} (accepted "
                            f"{rb.accept_cycle}, done {rb.done_cycle}) answered before the "
                            f"older {a.kind} from port {a.port} (accepted {ra.accept_cycle}, "
                            f"done {ra.done_cycle})")


# =============================================================================
# Memory errors on the main path
# =============================================================================
@pyuvm.test()
class ReadErrorPoison(DirectedTest):
    """A demand fill whose read has an error response on beat 0, beat 1 or
    both must answer every requester with result OK and all eight poison bits
    set, and the poison stays with the cached line. A WriteBack from the owner
    clears it, and the clean line is written to memory without WUSER."""

    max_cycles = 120_000

    def error_line(self, line, beats):
        self.bench.memory.error_lines.add(line)
        for master in self.bench.masters:
            master.error_beats[line] = beats

    def clear_error(self, line):
        self.bench.memory.error_lines.discard(line)
        for master in self.bench.masters:
            master.error_beats.pop(line, None)

    def expect_poison(self, item, poison):
        request = item.op.request
        self.expect(request.result == 0, f"{item.kind} of {request.line:#x} answered result "
                                         f"{request.result}, expected OK")
        self.expect(request.poison == poison,
                    f"{item.kind} of {request.line:#x} carried poison bits "
                    f"{request.poison:#04x}, expected {poison:#04x}")

    async def evict_set(self, bank, set_index, first_tag):
        p = self.params
        for index, line in enumerate(set_lines(p, bank, set_index, 2 * p.ways, first_tag)):
            port = index % p.ports
            await self.send(port, "RS", line)
            await self.send(port, "EV", line)

    async def scenario(self):
        p, bench = self.params, self.bench
        self.start_memory_log()
        bank, set_index = 1 % p.banks, 10
        first, second, both, merged, cleared = set_lines(p, bank, set_index, 5)
        self.error_line(first, (0,))
        self.error_line(second, (1,))
        self.error_line(both, (0, 1))
        self.error_line(merged, (0,))
        self.error_line(cleared, (1,))

        # one requester per fill, then hits on the poisoned lines
        self.expect_poison(await self.send(0, "RS", first, expect=E), 0xFF)
        self.expect_poison(await self.send(1, "RS", first, expect=S), 0xFF)
        self.expect_poison(await self.send(1, "RU", second, expect=E), 0xFF)
        self.expect_poison(await self.send(2, "RS", second, expect=S), 0xFF)
        upgrade = await self.send(2, "UPG", second, expect=E)
        self.expect(not upgrade.op.request.with_data, "Upgrade from a sharer carried data")
        self.expect_poison(await self.send(3 % p.ports, "RU", both, expect=E), 0xFF)
        self.expect_poison(await self.send(0, "RU", both, expect=E), 0xFF)

        # an Upgrade overtaken by a ReadUnique comes back with the poisoned line
        unique = await self.send(2, "RU", first, wait=False)
        await RisingEdge(bench.dut.clk)
        upgrade = await self.send(1, "UPG", first, wait=False)
        await unique.done.wait()
        await upgrade.done.wait()
        self.expect(upgrade.op.request.with_data,
                    "Upgrade from a port that was invalidated came back without data")
        self.expect_poison(unique, 0xFF)
        self.expect_poison(upgrade, 0xFF)

        # every port merged on one failing fill
        items = [await self.send(port, "RS", merged, wait=False) for port in range(p.ports)]
        for item in items:
            await item.done.wait()
            self.expect_poison(item, 0xFF)
        self.expect(self.reads_of(merged) == 1, f"line {merged:#x} read "
                                                f"{self.reads_of(merged)} times")

        # a full-line WriteBack from the owner clears the poison
        self.expect_poison(await self.send(1, "RU", cleared, expect=E), 0xFF)
        for word in range(8):
            await self.store(1, cleared, word, 0xC1EA_0000 + word)
        await self.send(1, "WB", cleared)
        self.clear_error(cleared)
        self.expect_poison(await self.send(2, "RS", cleared, expect=E), 0x00)
        await self.send(2, "EV", cleared)

        # evicted and fetched again: memory still fails the first four lines
        await self.evict_set(bank, set_index, first_tag=20)
        self.expect(any(e[0] == "write" and e[1] == cleared for m in bench.masters
                        for e in m.log), f"dirty line {cleared:#x} was never written back")
        reads_before = self.reads_of(first)
        reader = next(b.port for b in bench.bfms if b.state(first) == I)
        self.expect_poison(await self.send(reader, "RS", first), 0xFF)
        self.expect(self.reads_of(first) == reads_before + 1,
                    f"line {first:#x} was not fetched again after its eviction")
        reader = next(b.port for b in bench.bfms if b.state(cleared) == I)
        self.expect_poison(await self.send(reader, "RS", cleared), 0x00)


@pyuvm.test()
class WriteErrorNoHang(DirectedTest):
    """Every write response is SLVERR. Dirty lines of one set are evicted
    through the write-back buffer many times over its eight entries; nothing
    may hang, and the lines read back as memory holds them."""

    max_cycles = 150_000

    def configure(self, bench):
        bench.configure_memory(write_error_rate=1.0)

    async def scenario(self):
        p, bench = self.params, self.bench
        self.start_memory_log()
        lines = set_lines(p, 0, 8, 3 * p.ways)
        for index, line in enumerate(lines):
            port = index % p.ports
            await self.send(port, "RU", line)
            await self.store(port, line, index % 8, 0xE770_0000 + index)
            await self.send(port, "WB", line)
        writes = sum(1 for m in bench.masters for e in m.log if e[0] == "write")
        errors = sum(m.write_errors for m in bench.masters)
        self.logger.info(f"write-backs {writes}, error responses {errors}")
        self.expect(writes >= 2 * p.ways, f"only {writes} write-backs for {len(lines)} dirty "
                                          f"lines in a set of {p.ways} ways")
        self.expect(errors >= 2 * p.ways, f"only {errors} write responses were errors")
        for index, line in enumerate(lines):
            await self.send((index + 1) % p.ports, "RS", line)
