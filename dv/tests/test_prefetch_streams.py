# -----------------------------------------------------------------------------
# test_prefetch_streams.py : prefetcher stream rules on the small builds
# -----------------------------------------------------------------------------

from collections import Counter

import cocotb
import pyuvm

from model import registers as regs
from tests.test_prefetch import PrefetchTest

REACH_AHEAD = 24
REACH_BEHIND = 8


class StreamTest(PrefetchTest):
    """Scans whose lines are spread over regions far apart, so no stream of
    one region can reach another. Every region is checked for its own
    prefetch reads only."""

    gap = 12

    def prefetched_in(self, low, high, since):
        return [(cycle, line) for cycle, _, line in self.reads.prefetches(since)
                if low <= line < high]

    def demand_reads_in(self, low, high, since):
        return [(cycle, line) for cycle, _, line, ahead in self.reads.reads
                if not ahead and cycle >= since and low <= line < high]

    def expect_within(self, distance, since, what):
        faults = self.reads.window_faults(distance, since, 0)
        self.expect(not faults, f"{what}: {len(faults)} prefetch reads lie more than "
                                f"{distance} lines from every earlier demand, first line "
                                f"{faults[0][2]:#x} at cycle {faults[0][0]}" if faults else "")

    def expect_prefetched_once(self, since, what):
        counts = Counter(line for _, _, line in self.reads.prefetches(since))
        twice = sorted(line for line, count in counts.items() if count > 1)
        self.expect(not twice, f"{what}: line {twice[0]:#x} prefetched {counts[twice[0]]} "
                               f"times" if twice else "")

    async def drop_all(self, port, lines):
        for line in lines:
            if self.state(port, line):
                await self.send(port, "EV", line)

    async def scan_strides(self, plans):
        """plans: (port, first line, stride, count); scans run side by side."""
        streams = [(port, [first + stride * i for i in range(count)])
                   for port, first, stride, count in plans]
        runs = await self.scan_together(streams, self.gap)
        for (port, lines) in streams:
            await self.drop_all(port, lines)
        return runs


# =============================================================================
# Confirmation, direction, reach and replacement
# =============================================================================
@pyuvm.test()
class PrefetchStreamRules(StreamTest):
    """With DISTANCE 4, ascending and descending scans with strides of one to
    three lines confirm streams, and every prefetch lies within DISTANCE
    lines of an earlier demand read; no line is prefetched twice while four
    streams live. Ten scans interleaved by two ports replace streams, and
    their prefetches still lie within the window. A scan with a stride of
    four lines never confirms a stream, so nothing near it is prefetched.
    A demand read within eight lines behind or 24 ahead of a confirmed
    stream moves it without opening a new one; this is not observed
    directly, but every prefetch must still be anchored."""

    async def body(self):
        bench, p = self.bench, self.params
        ports = [q % p.ports for q in range(4)]

        await self.set_prefetch(True, 4)
        start = bench.cycle
        await self.scan_strides([(ports[0], 0x21000, 1, 14), (ports[1], 0x23040, -1, 14),
                                 (ports[2], 0x25000, 2, 8), (ports[3], 0x27080, -3, 7)])
        await bench.cycles(200)
        self.expect_within(4, start, "four streams")
        self.expect_prefetched_once(start, "four streams")
        confirmed = self.prefetched_in(0x21000, 0x28000, start)
        bench.info(f"four streams: {len(confirmed)} prefetch reads")

        # ten interleaved runs, more than the eight streams
        start = bench.cycle
        tasks = []
        for port in ports[:2]:
            plan = []
            for step in range(5):
                for run in range(5):
                    first = 0x30000 + 0x800 * (5 * (port % 2) + run)
                    plan.append(first + step)
            tasks.append(cocotb.start_soon(self.scan(port, plan, 2)))
        for task in tasks:
            await task
        await bench.cycles(200)
        self.expect_within(4, start, "ten interleaved runs")
        for port in ports[:2]:
            await self.drop_all(port, [0x30000 + 0x800 * r + s for r in range(10)
                                       for s in range(5)])

        # a stride of four lines confirms nothing
        start = bench.cycle
        low = 0x38000
        await self.scan_strides([(ports[2], low, 4, 10)])
        await bench.cycles(200)
        near = self.prefetched_in(low - REACH_AHEAD, low + 40 + REACH_AHEAD, start)
        self.expect(not near, f"stride of four lines: {len(near)} prefetch reads near the "
                              f"scan, first {near[0][1]:#x}" if near else "")

        # reads behind and far ahead of a confirmed stream
        start = bench.cycle
        plan = [0x3A000 + offset for offset in (0, 1, 2, 3, -5, 4, 5, 30, 31, 6, 7)]
        requests = await self.scan(ports[3], plan, self.gap)
        await bench.cycles(200)
        self.expect_within(4, start, "reads behind and ahead of a stream")
        self.expect_prefetched_once(start, "reads behind and ahead of a stream")
        await self.drop_all(ports[3], plan)
        self.expect(len(requests) == len(plan), "scan lost a read")
        await self.set_prefetch(False, 4)


# =============================================================================
# ENABLE cleared in the middle of a scan
# =============================================================================
@pyuvm.test()
class PrefetchDisableMidScan(StreamTest):
    """A confirmed ascending stream is running when ENABLE is cleared. After
    the prefetches the banks had already taken are done, no line is read
    ahead of demand. With ENABLE set again the stream has been forgotten,
    so no prefetch comes before two demand reads of the scan have confirmed
    a new one. DISTANCE 0 with ENABLE set prefetches nothing."""

    async def body(self):
        bench, p = self.bench, self.params
        port = 1 % p.ports
        low = 0x42000
        lines = [low + offset for offset in range(40)]

        await self.set_prefetch(True, 3)
        await self.scan(port, lines[:10], self.gap)
        await self.set_prefetch(False, 3)
        await bench.cycles(300)
        start = bench.cycle
        await self.scan(port, lines[10:20], self.gap)
        after = self.prefetched_in(low, low + 64, start)
        self.expect(not after, f"ENABLE clear: {len(after)} prefetch reads, first "
                               f"{after[0][1]:#x}" if after else "")

        await self.set_prefetch(True, 3)
        start = bench.cycle
        await self.scan(port, lines[20:30], self.gap)
        await bench.cycles(200)
        ahead = self.prefetched_in(low, low + 64, start)
        demands = self.demand_reads_in(low, low + 64, start)
        if ahead:
            before = [c for c, _ in demands if c < ahead[0][0]]
            self.expect(len(before) >= 2,
                        f"ENABLE set again: prefetch of {ahead[0][1]:#x} after {len(before)} "
                        f"demand reads, so a stream outlived the clear of ENABLE")
        self.expect_within(3, start, "after ENABLE was set again")

        await self.set_prefetch(True, 0)
        await bench.cycles(300)
        start = bench.cycle
        await self.scan(port, lines[30:], self.gap)
        await bench.cycles(200)
        zero = self.prefetched_in(low, low + 64, start)
        self.expect(not zero, f"DISTANCE 0: {len(zero)} prefetch reads" if zero else "")
        await self.drop_all(port, lines)
        await self.set_prefetch(False, 0)


# =============================================================================
# Prefetch reads that fail
# =============================================================================
@pyuvm.test()
class PrefetchReadError(StreamTest):
    """Lines ahead of an ascending scan answer SLVERR. Whether the prefetch
    or the demand reads such a line, it is installed with every word
    poisoned, every requester sees all eight poison bits, and each failed
    read is counted once as MEM_READ."""

    async def body(self):
        bench, p = self.bench, self.params
        port = 2 % p.ports
        low = 0x4A000
        lines = [low + offset for offset in range(24)]
        failing = set(lines[8:20:3])
        bench.memory.error_lines |= failing
        for master in bench.masters:
            for line in failing:
                master.error_beats[line] = (0, 1)

        await self.set_prefetch(True, 4)
        requests = await self.scan(port, lines, self.gap)
        await bench.cycles(200)
        for request in requests:
            expected = 0xFF if request.line in failing else 0
            self.expect(request.poison == expected,
                        f"line {request.line:#x} read with poison bits {request.poison:#04x}, "
                        f"expected {expected:#04x}")
        await self.drop_all(port, lines)
        other = 3 % p.ports
        for line in sorted(failing):
            item = await self.send(other, "RS", line)
            self.expect(item.op.request.poison == 0xFF,
                        f"second read of {line:#x} carried poison bits "
                        f"{item.op.request.poison:#04x}")
            await self.send(other, "EV", line)

        failed_reads = sum(1 for _, _, line, _ in self.reads.reads if line in failing)
        prefetched = len([1 for _, _, line in self.reads.prefetches() if line in failing])
        counted = await self.apb.read(regs.err_count(regs.MEM_READ))
        bench.info(f"{failed_reads} failed reads, {prefetched} of them prefetches")
        self.expect(counted == failed_reads,
                    f"ERR_COUNT(MEM_READ) reads {counted}, memory answered {failed_reads} "
                    f"reads with SLVERR")
        await self.set_prefetch(False, 4)
        await self.apb.write(regs.IRQ_STATUS, 0xFF)


# =============================================================================
# A stream that reaches a line held in the write-back buffer
# =============================================================================
@pyuvm.test()
class PrefetchWriteBackHeld(StreamTest):
    """A dirty line ahead of a scan is evicted while memory holds back its
    write response, so the bank's write-back buffer holds it when the stream
    reaches it. No read of the line may be issued while its write is
    outstanding, so its prefetch is dropped and nothing reads it until the
    response is let go. The demand read then fetches it once, with the data
    written back."""

    async def body(self):
        bench, p = self.bench, self.params
        low = 0x52000
        lines = [low + offset for offset in range(20)]
        target = lines[10]
        writer, scanner = 1 % p.ports, 2 % p.ports
        await self.send(writer, "RU", target)
        await self.store(writer, target, 4, 0x7A7A_0000 | target)
        await self.send(writer, "WB", target)

        master = bench.masters[bench.masters[0].master_of(target)]
        writes = []
        master.watchers.append(lambda kind, index, line, cycle:
                               writes.append(cycle) if kind == "write" and line == target
                               else None)
        master.held_lines.add(target)
        bank, set_index = p.bank_of(target), p.set_of(target)
        for tag in range(0x100, 0x100 + 2 * p.ways):
            filler = p.line_at(bank, set_index, tag)
            await self.send(3 % p.ports, "RS", filler)
            await self.send(3 % p.ports, "EV", filler)
            if writes:
                break
        self.expect(bool(writes), f"line {target:#x} was never written back")

        await self.set_prefetch(True, 4)
        start = bench.cycle
        await self.scan(scanner, lines[:10], self.gap)
        await bench.cycles(300)
        early = self.reads.reads_of(target, start)
        ahead = self.prefetched_in(low, target, start)
        bench.info(f"{len(ahead)} lines prefetched before the held line")
        self.expect(not early, f"line {target:#x} read at cycle {early[0][0]} while its write "
                               f"response was held back" if early else "")
        master.held_lines.discard(target)
        await bench.cycles(50)
        requests = await self.scan(scanner, lines[10:], self.gap)
        self.expect(len(self.reads.reads_of(target, start)) == 1,
                    f"line {target:#x} read {len(self.reads.reads_of(target, start))} times "
                    f"after its write-back")
        self.expect(requests[0].line == target, "scan order")
        self.expect_within(4, start, "scan past the held line")
        await self.drop_all(scanner, lines)
        await self.set_prefetch(False, 4)


# =============================================================================
# Victims of prefetches in the prefetcher's own class
# =============================================================================
@pyuvm.test()
class PrefetchClassWay(StreamTest):
    """The prefetcher's class may evict one way of every set and the engines'
    class every other way. Every engine way of one set is filled with lines
    that port 3 keeps. Two scans stop just before a line of that set, so
    their streams prefetch into it: each prefetch takes the prefetcher's way,
    the second evicting the first, and port 3 is never snooped. No victim
    choice widens beyond its class."""

    async def body(self):
        bench, p = self.bench, self.params
        way = 0
        everything = (1 << p.ways) - 1
        await self.apb.write(regs.part_mask(0), everything & ~(1 << way))
        await self.apb.write(regs.part_mask(2), 1 << way)
        await self.apb.write(regs.REQ_CLASS1, 2 << 2)
        keeper, scanner = 3 % p.ports, 1 % p.ports
        set_index = 9
        kept = [p.line_at(0, set_index, 0x200 + k) for k in range(p.ways - 1)]
        for line in kept:
            await self.send(keeper, "RS", line)
        snoops = bench.bfms[keeper].snoop_count

        await self.set_prefetch(True, 4)
        start = bench.cycle
        landed = []
        for tag in (0x300, 0x340):
            target = p.line_at(0, set_index, tag)
            run = [target - offset for offset in range(10, 0, -1)]
            await self.scan(scanner, run, self.gap)
            await bench.cycles(300)
            landed += self.prefetched_in(target, target + 1, start)
            await self.drop_all(scanner, run)
        await self.set_prefetch(False, 4)
        bench.info(f"{len(landed)} prefetches into the kept set")
        self.expect(bench.bfms[keeper].snoop_count == snoops,
                    f"port {keeper}, which keeps every engine way of the set, was snooped "
                    f"{bench.bfms[keeper].snoop_count - snoops} times")
        self.expect_within(4, start, "scans into the kept set")
        widened = await self.apb.read(regs.err_count(regs.PART_WIDENED))
        self.expect(widened == 0, f"ERR_COUNT(PART_WIDENED) reads {widened}")
        for line in kept:
            await self.send(keeper, "EV", line)
        await self.apb.write(regs.REQ_CLASS1, 0)
        await self.apb.write(regs.part_mask(0), everything)
        await self.apb.write(regs.part_mask(2), everything)
