# -----------------------------------------------------------------------------
# test_prefetch.py : prefetcher tests at the top level
# -----------------------------------------------------------------------------

import random
import statistics
from collections import Counter

import cocotb
import pyuvm

from env.apb import ApbRegisters
from env.components import RandomTrafficSeq
from env.l1_bfm import L1Op
from env.traffic import RandomTraffic
from model import registers as regs
from model.coherent import E
from tests.test_top import DirectedTest, RandomBase, env_int

PF_ENABLE = 0x1
PF_DISTANCE_LSB = 4
PF_DISTANCE_MAX = 15
DEMAND_OPCODES = (0, 1, 2)  # ReadShared, ReadUnique, Upgrade


def pf_ctrl(enable, distance):
    return (PF_ENABLE if enable else 0) | (distance << PF_DISTANCE_LSB)


class ReadLog:
    """Every AXI read address of both masters, marked as a prefetch read when
    no demand request (ReadShared, ReadUnique or Upgrade) was open on its line
    when the address was accepted, and every demand accepted at a port."""

    def __init__(self, bench):
        self.bench = bench
        self.reads = []
        self.demands = []
        for master in bench.masters:
            master.watchers.append(self._memory_event)
        accepted = bench.request_accepted

        def request_accepted(bfm, request, cycle):
            accepted(bfm, request, cycle)
            if request.opcode in DEMAND_OPCODES:
                self.demands.append((cycle, request.line, bfm.port))

        bench.request_accepted = request_accepted

    def _memory_event(self, kind, master, line, cycle):
        if kind != "read":
            return
        open_requests = self.bench.open_by_line.get(line, ())
        demand = any(r.opcode in DEMAND_OPCODES for r in open_requests)
        self.reads.append((cycle, master, line, not demand))

    def prefetches(self, since=0):
        return [(c, m, line) for c, m, line, ahead in self.reads if ahead and c >= since]

    def reads_of(self, line, since=0):
        return [(c, m) for c, m, other, _ in self.reads if other == line and c >= since]

    def first_read(self, line, since=0):
        cycles = [c for c, _ in self.reads_of(line, since)]
        return min(cycles) if cycles else None

    def window_faults(self, distance, since=0, direction=1):
        """Prefetch reads of a line L with no demand of a line L - d accepted
        before the read, 1 <= d <= distance, taking d as L - M for ascending
        streams (direction 1), M - L for descending ones (-1) and either for
        both (0)."""
        faults = []
        for cycle, master, line in self.prefetches(since):
            anchored = any(1 <= ((line - other) * direction if direction else abs(line - other))
                           <= distance and accepted < cycle
                           for accepted, other, _ in self.demands)
            if not anchored:
                faults.append((cycle, master, line))
        return faults


class PrefetchTest(DirectedTest):
    """Directed test with the register master and the read log."""

    max_cycles = 200_000

    async def scenario(self):
        self.apb = ApbRegisters(self.bench.dut, self.bench)
        self.reads = ReadLog(self.bench)
        await self.body()
        self.apb.stop()

    async def body(self):
        raise NotImplementedError

    async def set_prefetch(self, enable, distance):
        value = pf_ctrl(enable, distance)
        await self.apb.write(regs.PF_CTRL, value)
        read = await self.apb.read(regs.PF_CTRL)
        self.expect(read == value, f"PF_CTRL reads {read:#x} after writing {value:#x}")

    def latency(self, request):
        return request.first_beat_cycle - request.accept_cycle

    def read_ahead(self, request, since):
        first = self.reads.first_read(request.line, since)
        return first is not None and first < request.accept_cycle

    async def scan(self, port, lines, gap):
        """Reads the lines in order, each after the previous one completed and
        gap cycles passed; returns the requests."""
        requests = []
        for line in lines:
            item = await self.send(port, "RS", line)
            requests.append(item.op.request)
            await self.bench.cycles(gap)
        return requests

    async def scan_together(self, streams, gap):
        tasks = [cocotb.start_soon(self.scan(port, lines, gap)) for port, lines in streams]
        return [await task for task in tasks]


# =============================================================================
# Scans by several engines
# =============================================================================
@pyuvm.test()
class PrefetchScan(PrefetchTest):
    """Four engines scan their own ascending runs of new lines in three
    phases: prefetcher off (the reset value), on with DISTANCE 0, and on with
    DISTANCE 6. Off and at distance 0 no line may be read ahead of its demand.
    At distance 6 at least half of the demands after each run's first eight
    lines must find their line already read ahead (a prefetcher that trains
    on misses alone still covers DISTANCE of every DISTANCE + 1 lines), every
    prefetch
    must lie within DISTANCE lines ahead of a demand accepted before it, no
    line may be read twice, lines the cache already held must not be read
    at all, and the mean demand latency must fall below that of the phase
    without prefetch. Lines prefetched past the end of a run must then be
    granted E without a memory read or a snoop, because a prefetch installs
    a line without an L1 grant."""

    engines = 4
    run_lines = 48
    gap = 16
    distance = 6
    training = 8
    min_prefetched = 0.5
    direction = 1

    def run_of(self, phase, engine):
        # runs of different engines and phases start in different sets
        base = 0x20000 + phase * 0x4030 + engine * 0x440
        lines = [base + offset for offset in range(self.run_lines)]
        return lines if self.direction > 0 else lines[::-1]

    def after_training(self, requests):
        return [r for run in requests for r in run[self.training:]]

    async def body(self):
        bench, p = self.bench, self.params
        engines = range(min(self.engines, p.ports - 1))
        observer = p.ports - 1

        reset_value = await self.apb.read(regs.PF_CTRL)
        self.expect(reset_value == 0, f"PF_CTRL reads {reset_value:#x} after reset, expected 0")

        # phase 0: off
        start = bench.cycle
        off = await self.scan_together([(e, self.run_of(0, e)) for e in engines], self.gap)
        ahead = self.reads.prefetches(start)
        self.expect(not ahead, f"prefetcher off: {len(ahead)} lines read ahead of demand, "
                               f"first {ahead[0][2]:#x}" if ahead else "")
        off_latency = statistics.mean(self.latency(r) for r in self.after_training(off))

        # phase 1: on, DISTANCE 0
        await self.set_prefetch(True, 0)
        start = bench.cycle
        await self.scan_together([(e, self.run_of(1, e)) for e in engines], self.gap)
        ahead = self.reads.prefetches(start)
        self.expect(not ahead, f"DISTANCE 0: {len(ahead)} lines read ahead of demand, "
                               f"first {ahead[0][2]:#x}" if ahead else "")

        # lines the cache holds before the run reaches them; read with the
        # prefetcher off so they train no stream
        await self.set_prefetch(False, self.distance)
        resident = [self.run_of(2, 0)[offset] for offset in (30, 31, 36)]
        for line in resident:
            await self.send(observer, "RS", line)
            await self.send(observer, "EV", line)

        # phase 2: on, DISTANCE 6
        await self.set_prefetch(True, self.distance)
        start = bench.cycle
        on = await self.scan_together([(e, self.run_of(2, e)) for e in engines], self.gap)
        await bench.cycles(200)

        counted = [r for r in self.after_training(on) if r.line not in resident]
        early = [r for r in counted if self.read_ahead(r, start)]
        fraction = len(early) / len(counted)
        on_latency = statistics.mean(self.latency(r) for r in counted)
        prefetches = self.reads.prefetches(start)
        print(f"IVTB_METRIC prefetched_ahead={fraction:.3f} ({len(early)}/{len(counted)}) "
              f"prefetch_reads={len(prefetches)} mean_latency_off={off_latency:.1f} "
              f"mean_latency_on={on_latency:.1f} distance={self.distance}")

        self.expect(fraction >= self.min_prefetched,
                    f"only {len(early)} of {len(counted)} demands after training found their "
                    f"line read ahead, expected at least {self.min_prefetched:.0%}")
        faults = self.reads.window_faults(self.distance, start, self.direction)
        self.expect(not faults, f"{len(faults)} prefetch reads lie more than DISTANCE "
                                f"{self.distance} lines ahead of every earlier demand, first "
                                f"line {faults[0][2]:#x} at cycle {faults[0][0]}"
                                if faults else "")
        counts = Counter(line for cycle, _, line, _ in self.reads.reads if cycle >= start)
        twice = sorted(line for line, count in counts.items() if count > 1)
        self.expect(not twice, f"line {twice[0]:#x} read {counts[twice[0]]} times from memory "
                               f"in one scan" if twice else "")
        for line in resident:
            self.expect(not self.reads.reads_of(line, start),
                        f"line {line:#x}, present in the cache, was read from memory")
        self.expect(on_latency < off_latency,
                    f"mean demand latency {on_latency:.1f} cycles with the prefetcher on, "
                    f"{off_latency:.1f} with it off")

        # lines prefetched past the end of each run
        await self.set_prefetch(False, self.distance)
        beyond = sorted(line for _, _, line in prefetches
                        if any(0 < (line - run[-1].line) * self.direction <= self.distance
                               for run in on))
        self.expect(bool(beyond), "no line past the end of a run was prefetched")
        snoops = sum(b.snoop_count for b in bench.bfms)
        for line in beyond:
            reads_before = len(self.reads.reads_of(line))
            item = await self.send(observer, "RS", line, expect=E)
            self.expect(len(self.reads.reads_of(line)) == reads_before,
                        f"prefetched line {line:#x} was read again on demand")
            self.expect(not item.op.request.miss, f"prefetched line {line:#x} missed")
        self.expect(sum(b.snoop_count for b in bench.bfms) == snoops,
                    "a demand for a prefetched line snooped an L1")


@pyuvm.test()
class PrefetchScanDescending(PrefetchScan):
    """PrefetchScan with every run read from its highest line down, so each
    stream is confirmed as descending and prefetches below its last read."""

    direction = -1


@pyuvm.test()
class PrefetchResetMidScan(PrefetchTest):
    """Four engines scan with the prefetcher at DISTANCE 8 and the block is
    reset while prefetch reads are outstanding. After the reset PF_CTRL
    reads 0 and a new scan reads no line ahead of its demand, so nothing
    trained or queued before the reset survives it. With the prefetcher
    enabled again, a third scan is prefetched as in PrefetchScan."""

    engines = 4
    run_lines = 48
    distance = 8
    min_prefetched = 0.5

    def run_of(self, phase, engine):
        base = 0x60000 + phase * 0x4030 + engine * 0x440
        return [base + offset for offset in range(self.run_lines)]

    async def body(self):
        bench, p = self.bench, self.params
        engines = range(min(self.engines, p.ports - 1))

        await self.set_prefetch(True, self.distance)
        tasks = [cocotb.start_soon(self.scan(e, self.run_of(0, e), 4)) for e in engines]
        await bench.wait_until(lambda: len(self.reads.prefetches()) >= 12, 3000,
                               "twelve prefetch reads before the reset")
        await bench.cycles(20)
        outstanding = sum(m.outstanding_reads() for m in bench.masters)
        for task in tasks:
            task.cancel()
        await bench.reset(12)
        await bench.cycles(p.sets + 20)

        value = await self.apb.read(regs.PF_CTRL)
        self.expect(value == 0, f"PF_CTRL reads {value:#x} after the reset, expected 0")
        start = bench.cycle
        await self.scan_together([(e, self.run_of(1, e)) for e in engines], 8)
        ahead = self.reads.prefetches(start)
        self.expect(not ahead, f"after the reset {len(ahead)} lines were read ahead of demand, "
                               f"first {ahead[0][2]:#x}" if ahead else "")

        await self.set_prefetch(True, self.distance)
        start = bench.cycle
        runs = await self.scan_together([(e, self.run_of(2, e)) for e in engines], 8)
        counted = [r for run in runs for r in run[8:]]
        early = [r for r in counted if self.read_ahead(r, start)]
        fraction = len(early) / len(counted)
        print(f"IVTB_METRIC reads_outstanding_at_reset={outstanding} "
              f"prefetched_ahead_after_reset={fraction:.3f}")
        self.expect(fraction >= self.min_prefetched,
                    f"after the reset only {len(early)} of {len(counted)} demands found their "
                    f"line read ahead, expected at least {self.min_prefetched:.0%}")
        faults = self.reads.window_faults(self.distance, start)
        self.expect(not faults, f"{len(faults)} prefetch reads lie more than DISTANCE "
                                f"{self.distance} lines ahead of every earlier demand"
                                if faults else "")


# =============================================================================
# DR-3: a demand that joins a prefetch waiting behind demand misses
# =============================================================================
@pyuvm.test()
class PrefetchPromotion(PrefetchTest):
    """Port 0 scans lines S to S+15 with the prefetcher at DISTANCE 4, so the
    stream is confirmed and its last demand read is S+11. Master 0 serves S
    to S+7 and S+16 to S+23, master 1 serves S+8 to S+15. Master 0 stops
    taking read addresses after S+7. Port 1 does the same on a second run
    U to U+16, so the prefetches of U+17 to U+20 wait first. Port 0 then
    reads S+16, whose demand read becomes the stream's last read, and the
    prefetches of S+17 to S+20 stay inside the block behind it. U+17 and
    S+17 are both in bank 1 and on master 0, so the prefetch that S+17's
    demand joins is not the only one waiting there for that master.
    Background ports then keep four misses each outstanding on master 0, in
    banks other than bank 1, and master 0 opens again, taking one read
    address every 4 cycles. Demand reads go first, so the prefetches wait as
    long as this traffic lasts. Port 0 then reads S+17, which joins its
    prefetch fill, and must see its first data beat within 290 cycles, while
    the prefetch of U+17 is still waiting.

    The bound follows from the memory and the queueing:
      10   acceptance to the join in the bank (port 3, crossbar 1, bank
           stages to the lock check 4, a replay 2)
      198  the raised read waits behind at most the 48 demand reads of the
           background (12 ports with 4 each) and goes out at the 49th
           opening of arready, which opens every 4 cycles, 2 cycles after
           the memory takes the previous address out
      60   memory read latency
      4    read data beats of reads issued just before it
      14   fill buffer to the first response beat, the read-hit budget
    or 286 cycles, rounded up to 290. Without the raise to demand priority
    the read would wait until the background stops, which this test holds
    off for four times the bound."""

    distance = 4
    read_interval = 4
    background_depth = 4
    bound = 290

    async def body(self):
        bench, p = self.bench, self.params
        self.expect(p.banks == 8 and p.ports == 16, "this test needs 16 ports and 8 banks")
        rng = random.Random(self.seed * 131 + 3)
        master0 = bench.masters[0]
        stream = [0x30000 + offset for offset in range(24)]  # S is a multiple of 16
        other = [0x34000 + offset for offset in range(24)]  # U, in other sets
        last, target = stream[16], stream[17]
        self.expect(master0.master_of(last) == 0 and master0.master_of(stream[8]) == 1
                    and p.bank_of(target) == 1, "stream layout")
        self.expect(master0.master_of(other[17]) == 0 and p.bank_of(other[17]) == 1,
                    "second stream layout")

        # train both streams with no other traffic, so no other stream displaces them
        await self.set_prefetch(True, self.distance)
        await self.scan(0, stream[:8], 4)
        await self.scan(1, other[:8], 4)
        master0.ar_closed = True
        for port, run in ((0, stream), (1, other)):
            scan_start = bench.cycle
            await self.scan(port, run[8:16], 4)
            ahead = [line for _, m, line in self.reads.prefetches(scan_start) if m == 1]
            self.expect(bool(ahead), f"precondition: the prefetcher read no line of {run[8]:#x} "
                                     f"to {run[15]:#x} ahead of its demand, so no stream was "
                                     f"confirmed")
        other_first = await self.send(1, "RS", other[16], wait=False)
        await bench.cycles(60)
        first = await self.send(0, "RS", last, wait=False)
        await bench.cycles(60)

        # background misses on master 0, banks other than bank 1
        used = set()

        def new_line():
            while True:
                line = (rng.randrange(0x8000, 0x40000) << 4) | rng.choice((0, 2, 3, 4, 5, 6, 7))
                if line not in used:
                    used.add(line)
                    return line

        background = range(4, p.ports)

        def feed(cycle):
            for port in background:
                bfm = bench.bfms[port]
                if len(bfm.queue) + len(bfm.outstanding) < self.background_depth:
                    bfm.enqueue(L1Op("RS", new_line()))

        bench.cycle_hooks.append(feed)
        await bench.cycles(100)
        bench.configure_memory(ar_interval=self.read_interval)
        master0.ar_closed = False
        await first.done.wait()
        await other_first.done.wait()
        await bench.cycles(300)

        # preconditions: S+16 a demand read, master 0 busy, S+17 not yet read
        reads = self.reads.reads_of(last)
        accepted = first.op.request.accept_cycle
        self.expect(len(reads) == 1 and reads[0][0] > accepted,
                    f"precondition: line S+16 ({last:#x}) was not read on its own demand")
        window_start = bench.cycle - 200
        taken = sum(1 for c, m, _, _ in self.reads.reads if m == 0 and c >= window_start)
        self.expect(taken >= 0.9 * 200 / self.read_interval,
                    f"precondition: master 0 took only {taken} read addresses in 200 cycles")
        self.expect(not self.reads.reads_of(target),
                    f"precondition: line S+17 ({target:#x}) was read before its demand, so "
                    f"its prefetch did not wait behind the demand reads")

        item = await self.send(0, "RS", target, wait=False)
        limit = 4 * self.bound
        await bench.wait_until(lambda: getattr(item.op, "request", None) is not None
                               and item.op.request.first_beat_cycle is not None, limit + 50,
                               f"DR-3: first beat of the demand joined to the prefetch of "
                               f"{target:#x}")
        request = item.op.request
        waited = self.latency(request)
        print(f"IVTB_METRIC promoted_latency={waited} bound={self.bound} "
              f"read_interval={self.read_interval}")
        self.expect(waited <= self.bound,
                    f"DR-3: demand for {target:#x} joined to a waiting prefetch took {waited} "
                    f"cycles to its first beat, bound {self.bound}")
        self.expect(len(self.reads.reads_of(target)) == 1,
                    f"line {target:#x} read {len(self.reads.reads_of(target))} times")
        passed = not self.reads.reads_of(other[17])
        await item.done.wait()

        # stop the background; the held prefetches go out once demand reads stop
        bench.cycle_hooks.remove(feed)
        bench.configure_memory(ar_interval=1)
        await bench.wait_until(lambda: all(not b.outstanding and not b.queue for b in bench.bfms),
                               20_000, "background drained")
        await bench.cycles(300)
        held = [line for line in stream[18:17 + self.distance]
                if any(ahead for _, _, read, ahead in self.reads.reads if read == line)]
        other_held = any(ahead for _, _, read, ahead in self.reads.reads if read == other[17])
        print(f"IVTB_METRIC held_prefetches_issued={len(held)} "
              f"second_stream_prefetch_passed={int(passed and other_held)}")
        self.expect(bool(held), "none of S+18 to S+20 was ever prefetched, so the demand for "
                                "S+17 cannot be shown to have joined a prefetch")
        self.expect(other_held and passed,
                    f"precondition: the prefetch of U+17 ({other[17]:#x}) was not waiting in bank "
                    f"1 for master 0 when the read of S+17 went out")


# =============================================================================
# Streaming target with the prefetcher on and off
# =============================================================================
class PrefetchStreaming(PrefetchTest):
    """Eight ports stream ReadShared over their own ascending runs of new
    lines, at most sixteen outstanding each, with victims held in the L1s.
    Both the AXI read data rate and the rate of demand lines completed must
    reach 90% of the two masters' 64 bytes per cycle."""

    target = 0.90
    enable = True
    distance = 8
    streams = 8
    depth = 16

    def configure(self, bench):
        bench.configure_bfms(snoop_delay=(0, 20))
        for bfm in bench.bfms:
            bfm.keep_completed = False

    async def body(self):
        bench, p = self.bench, self.params
        await self.set_prefetch(self.enable, self.distance)
        capacity = p.banks * p.sets * p.ways
        warmup = capacity + 512
        window = env_int("IVTB_STREAM_WINDOW", 3000)
        ports = range(min(self.streams, p.ports))
        next_line = {port: 0x40000 + port * 0x10000 for port in ports}
        issued = [0]
        done = []

        def feed(cycle):
            for port in ports:
                bfm = bench.bfms[port]
                if len(bfm.queue) + len(bfm.outstanding) < self.depth:
                    op = L1Op("RS", next_line[port],
                              on_done=lambda op: done.append(op.request.done_cycle))
                    next_line[port] += 1
                    bfm.enqueue(op)
                    issued[0] += 1

        bench.cycle_hooks.append(feed)
        start_all = bench.cycle
        await bench.wait_until(lambda: issued[0] >= warmup, 100_000, "warm-up")
        beats0 = sum(m.read_beats for m in bench.masters)
        start = bench.cycle
        await bench.cycles(window)
        beats = sum(m.read_beats for m in bench.masters) - beats0
        cycles = bench.cycle - start
        lines = sum(1 for cycle in done if start < cycle <= bench.cycle)
        bench.cycle_hooks.remove(feed)

        read_rate = beats / (2.0 * cycles)
        demand_rate = lines / cycles
        prefetches = self.reads.prefetches(start_all)
        print(f"IVTB_METRIC streaming_fraction={read_rate:.3f} demand_fraction={demand_rate:.3f} "
              f"prefetch_reads={len(prefetches)} cycles={cycles} enable={int(self.enable)} "
              f"distance={self.distance} target={self.target}")
        self.expect(read_rate >= self.target,
                    f"read data reached {read_rate:.3f} of 64 bytes per cycle, "
                    f"target {self.target}")
        self.expect(demand_rate >= self.target,
                    f"demand lines completed at {demand_rate:.3f} per cycle, target {self.target}")
        if self.enable:
            self.expect(bool(prefetches), "prefetcher on, but no line was read ahead of demand")
        else:
            self.expect(not prefetches, f"prefetcher off, but {len(prefetches)} lines were read "
                                        f"ahead of demand")


@pyuvm.test()
class PrefetchStreamingOn(PrefetchStreaming):
    enable = True


@pyuvm.test()
class PrefetchStreamingOff(PrefetchStreaming):
    enable = False


# =============================================================================
# Random main traffic with the prefetcher on
# =============================================================================
@pyuvm.test()
class PrefetchRandom(RandomBase):
    """Random main-path traffic with every check of RandomMain while two
    ports scan an ascending run of new lines, so the prefetcher trains and
    fills lines that the other ports read, write and evict at random. Half
    of the random pool is taken from the run. DISTANCE is drawn from the
    seed. At least one line must be read ahead of demand, and every prefetch
    must lie within DISTANCE lines of an earlier demand, on either side,
    because random misses can also confirm descending streams."""

    run_length = 160

    async def scenario(self):
        bench, p = self.bench, self.params
        rng = random.Random(self.seed * 7919 + 5)
        distance = rng.randrange(1, PF_DISTANCE_MAX + 1)
        apb = ApbRegisters(bench.dut, bench)
        reads = ReadLog(bench)
        await apb.write(regs.PF_CTRL, pf_ctrl(True, distance))

        pool, errors = self.make_pool(rng)
        run = [0x50000 + offset for offset in range(self.run_length)]
        shared = rng.sample(run[8:], len(pool) // 2)
        pool = sorted(set(pool[: len(pool) // 2]) | set(shared))
        errors = set(e for e in errors if e in pool)
        bench.memory.error_lines = errors

        scanners = [0, 1] if p.ports > 2 else [0]
        halves = [run[: self.run_length // 2], run[self.run_length // 2:]]
        seqs = []
        for agent in self.env.agents:
            if agent.bfm.port in scanners:
                continue
            traffic = RandomTraffic(random.Random(rng.getrandbits(32)), pool, self.ops_per_port,
                                    read_only=errors)
            seqs.append(RandomTrafficSeq(f"random_{agent.bfm.port}", traffic))
            cocotb.start_soon(seqs[-1].start(agent.seqr))
        scans = [cocotb.start_soon(self.scan(port, lines)) for port, lines
                 in zip(scanners, halves)]
        for task in scans:
            await task
        await bench.wait_until(lambda: all(s.traffic.done() for s in seqs))

        prefetches = reads.prefetches()
        faults = reads.window_faults(distance, direction=0)
        print(f"IVTB_METRIC prefetch_reads={len(prefetches)} distance={distance}")
        apb.stop()
        if not prefetches:
            bench.fail("prefetcher on, but no line was read ahead of demand")
        if faults:
            bench.fail(f"{len(faults)} prefetch reads lie more than DISTANCE {distance} lines "
                       f"from every earlier demand, first line {faults[0][2]:#x}")

    async def scan(self, port, lines):
        gap_rng = random.Random(self.seed * 31 + port)
        for line in lines:
            if self.bench.bfms[port].state(line) == 0:
                await self.send(port, "RS", line)
            await self.bench.cycles(gap_rng.randrange(0, 24))
