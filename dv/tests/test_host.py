# -----------------------------------------------------------------------------
# test_host.py : host DMA tests at the top level
# -----------------------------------------------------------------------------

import random

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiBurstType, AxiResp

from env.apb import ApbRegisters
from env import coverage
from env.hash_port import HashBfm
from env.l1_bfm import BfmConfig, L1Op
from env.raw_port import OP_PIN, OP_UNPIN, RES_ERROR, RawBeat, RawBfm
from env.traffic import RandomTraffic
from model import registers as regs
from model.coherent import E, I, M, S, initial_value, set_word
from model.hash_table import Bucket
from model.host import LINE_BYTES
from tests import hash_expect as hx
from tests.test_hash_directed import HashTest
from tests.test_top import DirectedTest, RandomBase, env_int, set_lines

INCR, WRAP, FIXED = AxiBurstType.INCR, AxiBurstType.WRAP, AxiBurstType.FIXED
OKAY, SLVERR = AxiResp.OKAY, AxiResp.SLVERR
RES_OK = 0
PIN_NONE, PIN_PINNED = 0, 1
PAGE = 4096
WORD_MASK = (1 << 64) - 1


def line_bytes(value):
    return value.to_bytes(LINE_BYTES, "little")


def merge(value, offset, data):
    """A line value with data written from byte offset on."""
    image = bytearray(line_bytes(value))
    image[offset:offset + len(data)] = data
    return int.from_bytes(image, "little")


# =============================================================================
# Random host bursts
# =============================================================================
class HostTraffic:
    """Random bursts from several IDs over a pool of lines: full-line and
    partial writes (unaligned, narrow or with sparse strobes), INCR, WRAP
    and a few FIXED. A line has at most max_inflight writes in flight, which
    keeps the model's set of possible values small."""

    def __init__(self, host, rng, lines, ops, ids, fail, hot=(), hot_rate=0.7, max_inflight=2,
                 fixed_rate=0.02, sparse_rate=0.25, read_share=0.45):
        self.host = host
        self.rng = rng
        self.lines = list(lines)
        self.hot = list(hot)
        self.hot_rate = hot_rate
        self.remaining = ops
        self.ids = ids
        self.fail = fail
        self.max_inflight = max_inflight
        self.fixed_rate = fixed_rate
        self.sparse_rate = sparse_rate
        self.read_share = read_share
        self.inflight = {}
        self.touched = set()
        self.poisoned = set()
        self.flush_allowed = False
        self.flushed = 0
        self.done = {"write": 0, "read": 0, "fixed": 0, "sparse": 0, "wrap": 0, "full": 0}

    # -------------------------------------------------------------------------
    # Burst shapes
    # -------------------------------------------------------------------------
    def shape(self):
        rng = self.rng
        line = rng.choice(self.hot if self.hot and rng.random() < self.hot_rate else self.lines)
        roll = rng.random()
        if roll < self.fixed_rate:
            size = rng.choice([3, 4, 5])
            nbytes = 1 << size
            addr = line * LINE_BYTES + rng.randrange(0, LINE_BYTES // nbytes) * nbytes
            return FIXED, addr, rng.randint(1, 4) * nbytes, size
        if roll < 0.3:
            size = rng.choice([2, 3, 4, 5, 5, 5])
            nbytes = 1 << size
            beats = rng.choice([b for b in (2, 4, 8, 16) if 32 <= b * nbytes <= 512])
            container = beats * nbytes
            base = (line * LINE_BYTES) & ~(container - 1)
            addr = base + rng.randrange(beats) * nbytes
            # AxiMaster splits a burst at a 4 KiB boundary counted from its start
            if addr % PAGE + container > PAGE:
                addr = base
            return WRAP, addr, container, size
        if rng.random() < 0.3:
            return INCR, line * LINE_BYTES, LINE_BYTES * rng.choice([1, 1, 2, 3]), 5
        size = rng.choice([0, 1, 2, 3, 4, 5, 5, 5, 5])
        nbytes = 1 << size
        addr = line * LINE_BYTES + (rng.randrange(LINE_BYTES) if rng.random() < 0.6 else 0)
        length = rng.choice([1, 4, 8, 32, 64, rng.randint(1, 200)])
        length = min(length, 48 * nbytes, PAGE - addr % PAGE)
        return INCR, addr, length, size

    @staticmethod
    def lines_of(kind, addr, length):
        if kind == WRAP:
            base = addr & ~(length - 1)
            return range(base // LINE_BYTES, (base + length - 1) // LINE_BYTES + 1)
        if kind == FIXED:
            return range(addr // LINE_BYTES, addr // LINE_BYTES + 1)
        return range(addr // LINE_BYTES, (addr + length - 1) // LINE_BYTES + 1)

    def strobes(self, kind, addr, length, size):
        rng = self.rng
        nbytes = 1 << size
        beats = length // nbytes if kind != INCR else \
            (length + addr % nbytes + nbytes - 1) // nbytes
        masks = []
        for _ in range(beats):
            pick = rng.random()
            masks.append((1 << 32) - 1 if pick < 0.4 else 0 if pick < 0.55 else
                         rng.getrandbits(32))
        return masks

    # -------------------------------------------------------------------------
    # Workers
    # -------------------------------------------------------------------------
    async def run(self, workers_per_id=2):
        tasks = [cocotb.start_soon(self.worker(axi_id)) for axi_id in self.ids
                 for _ in range(workers_per_id)]
        for task in tasks:
            await task

    async def worker(self, axi_id):
        rng = self.rng
        while self.remaining > 0:
            kind, addr, length, size = self.shape()
            write = rng.random() >= self.read_share
            lines = list(self.lines_of(kind, addr, length))
            if write and kind != FIXED and \
                    any(self.inflight.get(x, 0) >= self.max_inflight for x in lines):
                await RisingEdge(self.host.axi.write_if.clock)
                continue
            self.remaining -= 1
            expected = {SLVERR} if kind == FIXED else {OKAY}
            if not write and self.poisoned.intersection(lines):
                expected.add(SLVERR)
            if write:
                strobes = None
                if kind != FIXED and rng.random() < self.sparse_rate:
                    strobes = self.strobes(kind, addr, length, size)
                    self.done["sparse"] += 1
                data = bytes(rng.getrandbits(8) for _ in range(length))
                if kind != FIXED:
                    for x in lines:
                        self.inflight[x] = self.inflight.get(x, 0) + 1
                        self.touched.add(x)
                resp = await self.host.write(addr, data, axi_id, kind, size, strobes)
                if kind != FIXED:
                    for x in lines:
                        self.inflight[x] -= 1
                self.done["write"] += 1
            else:
                answer = await self.host.read(addr, length, axi_id, kind, size)
                resp = None if answer is None else answer[0]
                self.done["read"] += 1
            self.done["fixed"] += int(kind == FIXED)
            self.done["wrap"] += int(kind == WRAP)
            self.done["full"] += int(kind == INCR and addr % LINE_BYTES == 0
                                     and length % LINE_BYTES == 0 and size == 5)
            if resp is None:
                if not self.flush_allowed:
                    self.fail(f"host {'write' if write else 'read'} at {addr:#x} flushed "
                              f"without a reset")
                self.flushed += 1
            elif resp not in expected:
                self.fail(f"host {'write' if write else 'read'} {kind.name} at {addr:#x} "
                          f"length {length} size {size} answered {resp.name}")


class HostRandomBase(RandomBase):
    host_port = True
    host_ops = 200
    host_ids = (0, 1, 5, 0x80, 0xFF)
    max_inflight = 2
    engine_weights = None

    def configure(self, bench):
        super().configure(bench)
        bench.host.set_backpressure(valid_gap=0.2, ready_stall=0.2)
        self.host_ops = env_int("IVTB_HOST_OPS", self.host_ops)

    def expect(self, ok, message):
        if not ok:
            self.bench.fail(message)

    def host_lines(self, pool):
        """The engines' lines, and as many more that only the host uses."""
        rng = random.Random(self.seed * 104729 + 3)
        p = self.params
        extra = {p.line_at(rng.randrange(p.banks), rng.randrange(p.sets),
                           rng.randrange(1, 4 * p.ways)) for _ in range(len(pool) // 2)}
        return sorted(set(pool) | extra)

    def host_traffic(self, lines, ops, hot=()):
        """Most bursts start in a line that the engines use too. Lines whose
        memory fails reads may answer reads SLVERR."""
        rng = random.Random(self.seed * 7907 + 11)
        traffic = HostTraffic(self.bench.host, rng, lines, ops, self.host_ids, self.bench.fail,
                              hot=hot, max_inflight=self.max_inflight)
        traffic.poisoned = set(self.bench.memory.error_lines)
        return traffic

    async def read_back(self, lines):
        """Every touched line read back whole; the monitor checks the data
        and the SLVERR of poisoned words."""
        host = self.bench.host
        for index, line in enumerate(sorted(lines)):
            answer = await host.read(line * LINE_BYTES, LINE_BYTES, index % 4)
            self.expect(answer is not None, f"read-back of line {line:#x} flushed")

    def report(self, traffic):
        monitor = self.bench.host_monitor
        kinds = " ".join(f"{'_'.join(k)}={v}" for k, v in sorted(monitor.kinds.items()))
        print(f"IVTB_METRIC host_writes={monitor.writes_done} host_reads={monitor.reads_done} "
              f"read_beats={monitor.read_beats} slverr_beats={monitor.slverr_beats} "
              f"sparse={traffic.done['sparse']} full_line={traffic.done['full']} "
              f"retired_line_writes={self.bench.model.retired} {kinds}")


@pyuvm.test()
class HostRandom(HostRandomBase):
    """Random host bursts from five IDs beside random engine traffic on the
    same lines, then every line the host wrote read back. IVTB_OPS caps the
    engine requests per port; engines stop when the host is done."""

    async def scenario(self):
        pool, errors = self.make_pool(random.Random(self.seed * 7919 + 1))
        self.bench.memory.error_lines = errors
        lines = self.host_lines(pool)
        traffic = self.host_traffic(lines, self.host_ops, hot=pool)
        host_task = cocotb.start_soon(traffic.run())
        engine_task = cocotb.start_soon(self.run_traffic(self.ops_per_port))
        if self.engine_weights:
            await RisingEdge(self.bench.dut.clk)
            for bfm in self.bench.bfms:
                bfm.traffic.weights = self.engine_weights
        await host_task
        # engines stop with the host, so the two overlap to the end
        for bfm in self.bench.bfms:
            if bfm.traffic is not None:
                bfm.traffic.remaining = 0
        await engine_task
        await self.bench.drain(self.drain_limit)
        await self.read_back(traffic.touched)
        self.report(traffic)
        self.expect(traffic.done["write"] > 0 and traffic.done["read"] > 0,
                    "random host traffic made no write or no read")


@pyuvm.test()
class HostHotLines(HostRandom):
    """Random host and engine traffic on six lines only, with up to three
    host writes in flight per line, so that most operations meet another
    one on their line. Engines mostly take lines unique and write them."""

    pool_lines = 6
    host_ids = (0, 1, 2, 3)
    max_inflight = 3
    engine_weights = {
        I: [("RS", 25), ("RU", 75)],
        S: [("UPG", 70), ("EV", 20), ("DROP", 10)],
        E: [("EV", 15), ("DROP", 5), ("STORE", 80)],
        M: [("WB", 25), ("STORE", 75)],
    }

    def host_lines(self, pool):
        return list(pool)


@pyuvm.test()
class HostBackpressure(HostRandom):
    """Random traffic with the host slow to offer data and slower to take
    responses, and engines slow to take theirs."""

    def configure(self, bench):
        super().configure(bench)
        bench.host.set_backpressure(valid_gap=0.6, ready_stall=0.85)
        bench.configure_bfms(rsp_stall=0.5, snp_stall=0.5)


@pyuvm.test()
class HostResetMidDma(HostRandomBase):
    """Reset while host bursts and engine requests are in flight, twice.
    Bursts in flight are lost, memory keeps what was written back, and a
    write and a read queued during reset start in the first cycle after it."""

    ops_per_port = 60

    async def scenario(self):
        bench, host = self.bench, self.bench.host
        rng = random.Random(self.seed)
        pool, _ = self.make_pool(rng)
        lines = self.host_lines(pool)
        touched = set()
        for round_index in range(2):
            traffic = self.host_traffic(lines, 10_000, hot=pool)
            traffic.flush_allowed = True
            for bfm in bench.bfms:
                bfm.traffic = RandomTraffic(random.Random(rng.getrandbits(32)), pool,
                                            self.ops_per_port)
            task = cocotb.start_soon(traffic.run())
            await bench.cycles(400 + 300 * round_index)
            outstanding = len(bench.host_monitor.writes) + len(bench.host_monitor.reads)
            traffic.remaining = 0
            for bfm in bench.bfms:
                bfm.traffic = None
            bench.assert_reset()
            await bench.cycles(10 + 5 * round_index)
            self.logger.info(f"reset with {outstanding} host bursts outstanding")

            # queued in reset, so both are offered from the first cycle after it
            line = lines[round_index]
            data = bytes(rng.getrandbits(8) for _ in range(LINE_BYTES))
            seen = {}
            hook = self.opening_hook(seen)
            bench.cycle_hooks.append(hook)
            write = cocotb.start_soon(host.write(line * LINE_BYTES, data, 3))
            read = cocotb.start_soon(host.read(lines[-1 - round_index] * LINE_BYTES,
                                               LINE_BYTES, 4))
            await bench.cycles(2)
            bench.release_reset()
            self.expect(await write == OKAY, "write queued in reset not answered OKAY")
            answer = await read
            self.expect(answer is not None and answer[0] == OKAY,
                        "read queued in reset not answered OKAY")
            await task
            touched |= traffic.touched
            bench.cycle_hooks.remove(hook)
            opened = bench.host_monitor.opened
            self.expect("valid" in seen and seen["valid"] <= bench.release_cycle + 2,
                        f"host address first offered at cycle {seen.get('valid')}, reset "
                        f"released at cycle {bench.release_cycle}")
            self.expect(opened is not None and "accepted" in seen
                        and seen["accepted"] <= opened + 2,
                        f"first host address accepted at cycle {seen.get('accepted')}, the "
                        f"engine ports opened at cycle {opened}")
            self.logger.info(f"{traffic.flushed} host bursts flushed by the reset; port "
                             f"opened {opened - bench.release_cycle} cycles after release")
            touched.add(line)
        await self.read_back(touched | set(pool))

    def opening_hook(self, seen):
        pins = self.bench.pins

        def hook(cycle):
            for name in ("aw", "ar"):
                valid = pins.get(f"s_axi_{name}valid")
                if valid and "valid" not in seen:
                    seen["valid"] = cycle
                if valid and pins.get(f"s_axi_{name}ready") and "accepted" not in seen:
                    seen["accepted"] = cycle
        return hook


# =============================================================================
# Directed tests
# =============================================================================
class HostTest(DirectedTest):
    host_port = True
    max_cycles = 150_000

    @property
    def host(self):
        return self.bench.host

    async def write(self, addr, data, axi_id=0, burst=INCR, size=5, strobes=None,
                    expect=OKAY):
        resp = await self.host.write(addr, data, axi_id, burst, size, strobes)
        self.expect(resp == expect, f"host write at {addr:#x} answered "
                                    f"{resp and resp.name}, expected {expect.name}")
        return resp

    async def read(self, addr, length, axi_id=0, burst=INCR, size=5, expect=OKAY):
        answer = await self.host.read(addr, length, axi_id, burst, size)
        self.expect(answer is not None, f"host read at {addr:#x} flushed")
        resp, data = answer
        self.expect(resp == expect, f"host read at {addr:#x} answered {resp.name}, "
                                    f"expected {expect.name}")
        return data

    async def read_line(self, line, axi_id=0):
        data = await self.read(line * LINE_BYTES, LINE_BYTES, axi_id)
        return int.from_bytes(data, "little")

    def expect_line(self, line, seen, expected, what):
        if seen != expected:
            diff = [w for w in range(8) if (seen >> 64 * w) & WORD_MASK
                    != (expected >> 64 * w) & WORD_MASK]
            self.bench.fail(f"{what}: line {line:#x} differs in words {diff}: "
                            f"seen {seen:#0130x}, expected {expected:#0130x}")

    def engine_value(self, port, line):
        return self.bench.bfms[port].data(line)


@pyuvm.test()
class HostReadModified(HostTest):
    """A host read of a line held Modified returns the owner's data and
    leaves the owner in S; a line held E is downgraded too; a narrow read
    of one word of a Modified line."""

    async def scenario(self):
        dirty, clean, narrow = (self.line(bank=b % self.params.banks, tag=t)
                                for b, t in ((0, 1), (1, 2), (1, 3)))
        await self.send(0, "RU", dirty)
        await self.store(0, dirty, 3, 0x0123_4567_89AB_CDEF)
        await self.store(0, dirty, 6, 0xFEDC_BA98_7654_3210)
        expected = set_word(set_word(initial_value(dirty), 3, 0x0123_4567_89AB_CDEF),
                            6, 0xFEDC_BA98_7654_3210)
        self.expect_line(dirty, await self.read_line(dirty), expected, "host read of M line")
        self.expect_state(0, dirty, S)

        await self.send(1, "RU", clean)
        self.expect_line(clean, await self.read_line(clean), initial_value(clean),
                         "host read of E line")
        self.expect_state(1, clean, S)

        await self.send(2, "RU", narrow)
        await self.store(2, narrow, 5, 0x1111_2222_3333_4444)
        data = await self.read(narrow * LINE_BYTES + 40, 4, axi_id=7, size=2)
        self.expect(data == (0x3333_4444).to_bytes(4, "little"),
                    f"narrow host read of word 5 returned {data.hex()}")
        self.expect_state(2, narrow, S)
        await self.send(2, "UPG", narrow)
        await self.store(2, narrow, 5, 0x5555)
        data = await self.read(narrow * LINE_BYTES + 40, 8, axi_id=7, size=3)
        self.expect(int.from_bytes(data, "little") == 0x5555,
                    f"host read after the owner wrote again returned {data.hex()}")


@pyuvm.test()
class HostWriteShared(HostTest):
    """A host write to a line shared by several engines invalidates every
    copy before the write response; engines then read the new data. Full
    line first, then a partial write to a line shared by every port."""

    async def scenario(self):
        p = self.params
        full, partial = self.line(tag=4), self.line(bank=1 % p.banks, tag=5)
        for port in range(3):
            await self.send(port, "RS", full)
        data = bytes(range(64))
        await self.write(full * LINE_BYTES, data, axi_id=2)
        for port in range(3):
            self.expect_state(port, full, I)
        await self.send(3 % p.ports, "RS", full, expect=None)
        self.expect_line(full, self.engine_value(3 % p.ports, full),
                         int.from_bytes(data, "little"), "engine read after host write")

        for port in range(p.ports):
            await self.send(port, "RS", partial)
        chunk = bytes([0xA5] * 13)
        await self.write(partial * LINE_BYTES + 21, chunk, axi_id=9)
        for port in range(p.ports):
            self.expect_state(port, partial, I)
        expected = merge(initial_value(partial), 21, chunk)
        self.expect_line(partial, await self.read_line(partial), expected,
                         "host read after partial write")
        await self.send(0, "RS", partial)
        self.expect_line(partial, self.engine_value(0, partial), expected,
                         "engine read after partial write")


@pyuvm.test()
class HostVisibleAtResponse(HostTest):
    """An engine read sent in the cycle after a host write response must
    see the write, for full and partial writes to lines held by engines,
    missing or resident."""

    async def scenario(self):
        bench, p = self.bench, self.params
        rng = random.Random(self.seed + 17)
        reads = []

        def on_response(kind, burst, cycle):
            if kind != "write":
                return
            for line in burst.lines:
                port = next((b.port for b in bench.bfms if b.state(line) == I
                             and line not in b.line_busy and not b.queue), None)
                if port is not None:
                    reads.append((port, line))
                    bench.bfms[port].enqueue(L1Op("RS", line))

        bench.host_monitor.watchers.append(on_response)
        lines = [self.line(bank=b % p.banks, set_index=2, tag=t) for b in range(2)
                 for t in range(1, 4)]
        for round_index in range(24):
            line = rng.choice(lines)
            holder = rng.randrange(p.ports)
            if rng.random() < 0.5 and self.state(holder, line) == I:
                await self.send(holder, rng.choice(["RS", "RU"]), line)
            offset = rng.choice([0, 0, 8, 17])
            length = LINE_BYTES - offset if rng.random() < 0.5 else rng.randint(1, 40)
            await self.write(line * LINE_BYTES + offset,
                             bytes(rng.getrandbits(8) for _ in range(length)), axi_id=3)
            await bench.wait_until(lambda: all(b.idle() for b in bench.bfms), 5000,
                                   "reads after the write response answered")
            for port in range(p.ports):
                state = self.state(port, line)
                if state != I and line not in bench.bfms[port].line_busy:
                    await self.send(port, "WB" if state == M else "EV", line)
        bench.host_monitor.watchers.remove(on_response)
        self.expect(len(reads) >= 20, f"only {len(reads)} reads followed a write response")


@pyuvm.test()
class HostPartialModified(HostTest):
    """A partial write with sparse strobes merges into a line held Modified:
    the owner's words, the strobed bytes and nothing else."""

    async def scenario(self):
        x = self.line(tag=6)
        await self.send(0, "RU", x)
        await self.store(0, x, 1, 0x1111_1111_1111_1111)
        await self.store(0, x, 5, 0x5555_5555_5555_5555)
        owner = set_word(set_word(initial_value(x), 1, 0x1111_1111_1111_1111),
                         5, 0x5555_5555_5555_5555)
        data = bytes(0xC0 + (i % 64) for i in range(64))
        # beat 0: bytes 8 to 11 of word 1 and all of word 2; beat 1: bytes 40 to 43
        strobes = [(0xF << 8) | (0xFF << 16), 0xF << 8]
        await self.write(x * LINE_BYTES, data, axi_id=1, strobes=strobes)
        self.expect_state(0, x, I)
        expected = owner
        for offset in list(range(8, 12)) + list(range(16, 24)) + list(range(40, 44)):
            expected = merge(expected, offset, data[offset:offset + 1])
        self.expect_line(x, await self.read_line(x), expected, "merged line")
        await self.send(1, "RS", x)
        self.expect_line(x, self.engine_value(1, x), expected, "engine read of merged line")

        # the same through a narrow unaligned burst over two lines, one held M
        y, z = x + 1, x + 2
        await self.send(2, "RU", y)
        await self.store(2, y, 7, 0x7777_7777_7777_7777)
        chunk = bytes(range(0x30, 0x30 + 40))
        await self.write(y * LINE_BYTES + 50, chunk, axi_id=1, size=1)
        expected_y = merge(set_word(initial_value(y), 7, 0x7777_7777_7777_7777), 50, chunk[:14])
        expected_z = merge(initial_value(z), 0, chunk[14:])
        self.expect_line(y, await self.read_line(y), expected_y, "first line of narrow burst")
        self.expect_line(z, await self.read_line(z), expected_z, "second line of narrow burst")


@pyuvm.test()
class HostWriteAllocate(HostTest):
    """A full-line write to a missing line allocates without a fetch, a
    partial one fetches once and merges; both lines are dirty, so eviction
    writes them to memory, and they are read back from there."""

    async def scenario(self):
        bench, p = self.bench, self.params
        self.start_memory_log()
        bank, set_index = 1 % p.banks, 13
        full_line, partial_line = p.line_at(bank, set_index, 1), p.line_at(bank, set_index, 2)
        full = bytes((3 * i + 1) & 0xFF for i in range(64))
        await self.write(full_line * LINE_BYTES, full, axi_id=8)
        self.expect(self.reads_of(full_line) == 0,
                    f"full-line write fetched line {full_line:#x}")
        chunk = bytes([0x6B] * 20)
        await self.write(partial_line * LINE_BYTES + 36, chunk, axi_id=8)
        self.expect(self.reads_of(partial_line) == 1,
                    f"partial write read line {partial_line:#x} {self.reads_of(partial_line)} "
                    f"times from memory, expected once")
        merged = merge(initial_value(partial_line), 36, chunk)

        await evict_pressure(self, bank, set_index)
        for line, value in ((full_line, int.from_bytes(full, "little")),
                            (partial_line, merged)):
            self.expect(any(e[0] == "write" and e[1] == line for m in bench.masters
                            for e in m.log), f"dirty line {line:#x} was never written back")
            self.expect(bench.memory.peek(line) == value,
                        f"memory holds the wrong data for line {line:#x} after its write-back")
            self.expect_line(line, await self.read_line(line, axi_id=9), value,
                             "host read after write-back")
        self.expect(self.reads_of(full_line) == 1,
                    f"line {full_line:#x} was not fetched again after its eviction")


@pyuvm.test()
class HostWriteBackHazard(HostTest):
    """A dirty line waits in the write-back buffer with its memory write
    response held back. A host read and a partial host write of the line
    must see the engine's data, and any fetch of it must wait for the write
    response (the memory model refuses a read of a line being written)."""

    max_cycles = 150_000

    async def scenario(self):
        bench, p = self.bench, self.params
        self.start_memory_log()
        bank, set_index = 0, 14
        x = p.line_at(bank, set_index, 1)
        master = bench.masters[bench.masters[0].master_of(x)]
        await self.send(0, "RU", x)
        await self.store(0, x, 4, 0x4444_0000_4444_0000)
        await self.send(0, "WB", x)
        master.held_lines.add(x)
        for index, line in enumerate(set_lines(p, bank, set_index, 2 * p.ways, first_tag=2)):
            await self.send(1 + index % (p.ports - 1), "RS", line)
            await self.send(1 + index % (p.ports - 1), "EV", line)
            if any(e[0] == "write" and e[1] == x for e in master.log):
                break
        self.expect(any(e[0] == "write" and e[1] == x for e in master.log),
                    f"line {x:#x} was never written back")

        owner = set_word(initial_value(x), 4, 0x4444_0000_4444_0000)
        read = cocotb.start_soon(self.read_line(x, axi_id=1))
        chunk = bytes([0x77] * 6)
        write = cocotb.start_soon(self.write(x * LINE_BYTES + 35, chunk, axi_id=2))
        await bench.cycles(400)
        master.held_lines.discard(x)
        self.expect_line(x, await read, owner, "host read of a line in the write-back buffer")
        await write
        self.expect_line(x, await self.read_line(x, axi_id=1), merge(owner, 35, chunk),
                         "partial write to a line in the write-back buffer")


@pyuvm.test()
class HostFullTable(HostTest):
    """Host writes and reads of one bank while every transaction entry of
    the bank waits on a slow memory: they wait, keep their order per ID and
    complete with the right data."""

    max_cycles = 150_000
    read_latency = 1500

    def configure(self, bench):
        bench.configure_memory(read_latency=self.read_latency)
        bench.stall_limit = 3 * self.read_latency + 5000
        bench.host_monitor.stall_limit = 6 * self.read_latency + 5000

    async def scenario(self):
        bench, p = self.bench, self.params
        resident = [p.line_at(0, 15 % p.sets, t) for t in (1, 2)]
        for line in resident:
            await self.send(0, "RS", line)
        misses = [p.line_at(0, s % p.sets, 200 + s // p.sets) for s in range(2 * p.mshrs)]
        items = [await self.send(i % p.ports, "RS", line, wait=False)
                 for i, line in enumerate(misses)]
        await bench.wait_until(lambda: sum(m.outstanding_reads() for m in bench.masters)
                               >= p.mshrs, 5000, "transaction table full")
        targets = resident + [p.line_at(0, 9 % p.sets, 300 + t) for t in range(3)]
        tasks = []
        for index, line in enumerate(targets):
            data = bytes([0x40 + index] * (64 if index % 2 == 0 else 24))
            tasks.append(cocotb.start_soon(self.write(line * LINE_BYTES + (index % 2) * 8,
                                                      data, axi_id=5)))
            tasks.append(cocotb.start_soon(self.read(line * LINE_BYTES, LINE_BYTES,
                                                     axi_id=6)))
        for task in tasks:
            await task
        for item in items:
            await item.done.wait()


@pyuvm.test()
class HostSameIdOrder(HostTest):
    """Writes with one ID take effect in order: eight overlapping writes to
    one line queued back to back, then a write to a line whose owner holds
    off its Invalidate, followed by a write to a second line with the same
    ID that an engine keeps reading. The second write must not be seen
    before the owner has given up the first line."""

    async def scenario(self):
        bench, p = self.bench, self.params
        x = self.line(tag=7)
        expected = initial_value(x)
        tasks = []
        for index in range(8):
            offset = (index * 8) % 40
            chunk = bytes([0x10 + index] * 24)
            expected = merge(expected, offset, chunk)
            tasks.append(cocotb.start_soon(self.write(x * LINE_BYTES + offset, chunk, axi_id=4)))
        for task in tasks:
            await task
        self.expect_line(x, await self.read_line(x), expected, "eight writes with one ID")

        slow, second = self.line(tag=8), self.line(bank=1 % p.banks, tag=9)
        await self.send(0, "RU", slow)
        await self.store(0, slow, 0, 0xDEAD)
        bench.bfms[0].config.snoop_delay = (800, 800)
        new = bytes([0x5C] * 64)
        first_write = cocotb.start_soon(self.write(slow * LINE_BYTES, bytes(64), axi_id=6))
        await RisingEdge(bench.dut.clk)
        second_write = cocotb.start_soon(self.write(second * LINE_BYTES, new, axi_id=6))
        reader = 1 % p.ports
        held_reads = seen_new = 0
        while not second_write.done():
            await self.send(reader, "RS", second)
            value = self.engine_value(reader, second)
            owner_done = bench.bfms[0].state(slow) == I
            held_reads += int(not owner_done)
            if value == int.from_bytes(new, "little"):
                seen_new += 1
                self.expect(owner_done, "the second write with ID 6 was seen while the owner of "
                                        "the first write's line had not answered its Invalidate")
            await self.send(reader, "EV", second)
        await first_write
        await second_write
        bench.bfms[0].config.snoop_delay = (0, 0)
        self.expect(held_reads > 0, "no read of the second line while the first was held")
        await self.send(reader, "RS", second)
        self.expect_line(second, self.engine_value(reader, second),
                         int.from_bytes(new, "little"), "second line after both writes")
        self.logger.info(f"second line read {held_reads} times while the first was held, "
                         f"{seen_new} times with the new data before its write response")


@pyuvm.test()
class HostPoison(HostTest):
    """A line filled from a failing memory read is poisoned in every word.
    Host reads answer SLVERR on each beat that includes a poisoned word; a
    write that covers a whole word clears that word, a partial one leaves
    it poisoned; a full-line write clears the line."""

    async def scenario(self):
        bench = self.bench
        x = self.line(tag=10)
        bench.memory.error_lines.add(x)
        for master in bench.masters:
            master.error_beats[x] = (0, 1)

        await self.read(x * LINE_BYTES, LINE_BYTES, expect=SLVERR)
        await self.read(x * LINE_BYTES + 8, 8, size=3, expect=SLVERR)

        # word 2 whole, four bytes of word 3
        data = bytes([0x22] * 8 + [0x33] * 4)
        await self.write(x * LINE_BYTES + 16, data, axi_id=3)
        word2 = await self.read(x * LINE_BYTES + 16, 8, size=3)
        self.expect(word2 == bytes([0x22] * 8), f"word 2 read {word2.hex()} after its write")
        await self.read(x * LINE_BYTES + 24, 8, size=3, expect=SLVERR)
        await self.read(x * LINE_BYTES, 32, size=3, expect=SLVERR)

        # an engine sees the same words poisoned
        item = await self.send(0, "RS", x)
        poison = item.op.request.poison
        self.expect(poison == 0xFF & ~(1 << 2),
                    f"engine read after the host write carried poison {poison:#04x}, "
                    f"expected {0xFF & ~(1 << 2):#04x}")
        await self.send(0, "EV", x)

        # a full-line write clears every word
        full = bytes(range(100, 164))
        await self.write(x * LINE_BYTES, full, axi_id=3)
        self.expect_line(x, await self.read_line(x), int.from_bytes(full, "little"),
                         "line after full write")
        item = await self.send(1, "RS", x)
        self.expect(item.op.request.poison == 0, "engine read after full write was poisoned")


@pyuvm.test()
class HostPartitionClass(HostTest):
    """The host port allocates in its own class: with an empty class mask
    every host miss that allocates widens and is counted as PART_WIDENED,
    a host hit is not, and with a one-way mask a second host miss to a set
    evicts the first host line."""

    async def scenario(self):
        bench, p = self.bench, self.params
        apb = ApbRegisters(bench.dut, bench)
        self.start_memory_log()
        await apb.write(regs.REQ_CLASS1, 1)
        await apb.write(regs.part_mask(1), 0)
        misses = [p.line_at(b % p.banks, 6, 40 + b) for b in range(6)]
        for index, line in enumerate(misses):
            if index % 3 == 0:
                await self.read_line(line)
            elif index % 3 == 1:
                await self.write(line * LINE_BYTES, bytes([index] * 64), axi_id=1)
            else:
                await self.write(line * LINE_BYTES + 5, bytes([index] * 9), axi_id=1)
        for line in misses[:2]:
            await self.read_line(line)
        widened = await apb.read(regs.err_count(regs.PART_WIDENED))
        self.expect(widened == len(misses), f"PART_WIDENED counts {widened} after "
                                            f"{len(misses)} host misses with an empty mask")
        logged = await apb.read(regs.ERR_LOG_STATUS)
        self.expect(logged & 0x1F == 0, f"PART_WIDENED left {logged & 0x1F} log entries")

        await apb.write(regs.REQ_CLASS1, 2)
        await apb.write(regs.part_mask(2), 1 << (p.ways - 1))
        first, second = p.line_at(0, 7, 1), p.line_at(0, 7, 2)
        data = bytes((5 * i) & 0xFF for i in range(64))
        await self.write(first * LINE_BYTES, data, axi_id=2)
        await self.read_line(second)
        self.expect(any(e[0] == "write" and e[1] == first for m in bench.masters
                        for e in m.log),
                    f"host line {first:#x} was not evicted by a second host miss to its set "
                    f"with a one-way class mask")
        reads = self.reads_of(first)
        self.expect_line(first, await self.read_line(first), int.from_bytes(data, "little"),
                         "host line after its eviction")
        self.expect(self.reads_of(first) == reads + 1, f"line {first:#x} was still cached")
        await apb.write(regs.REQ_CLASS1, 0)
        await apb.write(regs.part_mask(1), (1 << p.ways) - 1)
        await apb.write(regs.part_mask(2), (1 << p.ways) - 1)
        apb.stop()


@pyuvm.test()
class HostFixedBurst(HostTest):
    """FIXED bursts are answered SLVERR (reads with zero data), their write
    data is dropped, and each is logged as IO_FIXED_BURST of the host port."""

    async def scenario(self):
        bench = self.bench
        apb = ApbRegisters(bench.dut, bench)
        x = self.line(tag=11)
        write_addr, read_addr = x * LINE_BYTES + 32, x * LINE_BYTES + 8
        await self.write(write_addr, bytes([0xEE] * 64), axi_id=1, burst=FIXED, expect=SLVERR)
        data = await self.read(read_addr, 24, axi_id=2, size=3, burst=FIXED, expect=SLVERR)
        self.expect(data == bytes(24), f"FIXED read returned {data.hex()}, expected zero")
        self.expect_line(x, await self.read_line(x), initial_value(x),
                         "line after a FIXED write")

        count = await apb.read(regs.ERR_LOG_STATUS)
        self.expect(count & 0x1F == 2, f"error log holds {count & 0x1F} entries, expected 2")
        for addr in (write_addr, read_addr):
            code = await apb.read(regs.ERR_LOG_CODE)
            low = await apb.read(regs.ERR_LOG_ADDR_LO)
            high = await apb.read(regs.ERR_LOG_ADDR_HI)
            logged = (high & 0xFF) << 32 | low
            self.expect(code & 0x1F == regs.IO_FIXED_BURST and (code >> 8) & 0x1F == 16
                        and code >> 31, f"error log entry {code:#010x}, expected code "
                                        f"{regs.IO_FIXED_BURST} from unit 16")
            self.expect(logged == addr, f"FIXED burst logged at {logged:#x}, expected {addr:#x}")
            await apb.write(regs.ERR_LOG_POP, 0)
        status = await apb.read(regs.IRQ_STATUS)
        self.expect(status & regs.IRQ_HOST, f"IRQ_STATUS {status:#x} lacks HOST")
        apb.stop()


# =============================================================================
# Host writes to a pinned line
# =============================================================================
# raw beats that do not check a pin status of their own get the check here
NATIVE_PIN_STATUS = hasattr(RawBeat(0, 0), "expect_pin_status")


class PinStatus:
    """Raw beats that may expect a pin status other than NONE."""

    def _response_beat(self, cycle, sig):
        beat = self.raw_outstanding.get(sig["rsp_id"])
        if not NATIVE_PIN_STATUS and beat is not None and self.rsp_current is None:
            status = getattr(beat, "expect_pin_status", None)
            if status is not None:
                if sig["rsp_pin_status"] != status:
                    self.fail(f"raw request {beat} answered pin status "
                              f"{sig['rsp_pin_status']}, expected {status}, at cycle {cycle}")
                sig = dict(sig, rsp_pin_status=PIN_NONE)
        super()._response_beat(cycle, sig)


class PinBfm(PinStatus, RawBfm):
    pass


class PinHashBfm(PinStatus, HashBfm):
    pass


async def pin_op(bench, port, opcode, line, result, status):
    bfm = bench.bfms[port]
    beat = RawBeat(opcode, bfm.free_ids()[0], addr=line * LINE_BYTES, expect_result=result)
    beat.expect_pin_status = status
    bfm.send_raw(beat)
    name = "PIN" if opcode == OP_PIN else "UNPIN"
    await bench.wait_until(lambda: beat.done, 5000, f"{name} of {line:#x} answered")


async def evict_pressure(test, bank, set_index):
    """Every way of the set taken and given back twice over by other lines."""
    p = test.params
    for index, line in enumerate(set_lines(p, bank, set_index, 2 * p.ways, first_tag=20)):
        port = 1 + index % (p.ports - 1)
        await test.send(port, "RS", line)
        await test.send(port, "EV", line)


@pyuvm.test()
class HostPinnedWrite(HostTest):
    """A host full-line write and a partial write to a pinned bucket: the
    line stays in the cache under eviction pressure (no memory read of it
    after its PIN), reads return the host data, one UNPIN answers OK and a
    second answers ERROR, so the write neither added nor dropped a pin."""

    max_cycles = 200_000

    def configure(self, bench):
        bench.bfms = [PinBfm(p, bench.model, BfmConfig(), random.Random(bench.rng.getrandbits(32)),
                             bench.fail, listener=bench) for p in range(bench.params.ports)]

    async def scenario(self):
        bench, p = self.bench, self.params
        apb = ApbRegisters(bench.dut, bench)
        await apb.write(regs.quota(0), 4)
        self.start_memory_log()
        bank, set_index = 0, 12
        x = p.line_at(bank, set_index, 1)
        await pin_op(bench, 0, OP_PIN, x, RES_OK, PIN_PINNED)
        reads = self.reads_of(x)

        full = bytes((7 * i) & 0xFF for i in range(64))
        await self.write(x * LINE_BYTES, full, axi_id=2)
        await evict_pressure(self, bank, set_index)
        self.expect_line(x, await self.read_line(x), int.from_bytes(full, "little"),
                         "pinned line after host write")

        chunk = bytes([0x99] * 10)
        await self.write(x * LINE_BYTES + 30, chunk, axi_id=2)
        await evict_pressure(self, bank, set_index)
        expected = merge(int.from_bytes(full, "little"), 30, chunk)
        await self.send(1, "RS", x)
        self.expect_line(x, self.engine_value(1, x), expected, "pinned line after partial write")
        await self.send(1, "EV", x)
        self.expect(self.reads_of(x) == reads,
                    f"pinned line {x:#x} was read from memory {self.reads_of(x) - reads} more "
                    f"time(s) after its PIN, so it left the cache")

        await pin_op(bench, 0, OP_UNPIN, x, RES_OK, PIN_NONE)
        await pin_op(bench, 0, OP_UNPIN, x, RES_ERROR, PIN_NONE)
        apb.stop()


@pyuvm.test()
class HostPinnedBucket(HashTest):
    """A host full-line write replaces a pinned bucket: Probes answer from
    the host's image before and after eviction pressure on the set, the
    bucket is never fetched again, and the pin count is unchanged."""

    host_port = True

    def configure(self, bench):
        super().configure(bench)
        bench.bfms = [PinHashBfm(port, bench.model, BfmConfig(),
                                 random.Random(bench.rng.getrandbits(32)), bench.fail,
                                 listener=bench) for port in range(self.params.ports)]

    async def body(self):
        bench, p = self.bench, self.params
        table = 0
        await self.table(table, limit=1)
        head = self.head_line(table, 5)
        old_key, new_key = self.keys(table, head, 2)
        await self.run(0, hx.INSERT, table, old_key, 0x1234)
        await self.apb.write(regs.quota(0), 4)
        await pin_op(bench, 0, OP_PIN, head, RES_OK, PIN_PINNED)
        reads = self.reads_of(head)

        image = Bucket(False, version=9, occupancy=1,
                       slots=[(new_key, 0xBEEF), (0, 0), (0, 0)]).value()
        resp = await bench.host.write(head * LINE_BYTES, line_bytes(image), 2)
        self.expect(resp == OKAY, f"host write of the pinned bucket answered {resp}")
        hit = await self.run(1 % p.ports, hx.PROBE, table, new_key)
        self.expect(hit.result == hx.RESULT_NAMES.index("HIT"),
                    f"Probe of the key the host wrote answered {hit.result}")
        await self.run(1 % p.ports, hx.PROBE, table, old_key)

        bank, set_index = p.bank_of(head), p.set_of(head)
        await evict_pressure(self, bank, set_index)
        await self.run(2 % p.ports, hx.PROBE, table, new_key)
        self.expect(self.reads_of(head) == reads,
                    f"pinned bucket {head:#x} was read from memory "
                    f"{self.reads_of(head) - reads} more time(s) after its PIN")
        await pin_op(bench, 0, OP_UNPIN, head, RES_OK, PIN_NONE)
        await pin_op(bench, 0, OP_UNPIN, head, RES_ERROR, PIN_NONE)
        if resp == OKAY and hit.result == hx.RESULT_NAMES.index("HIT") \
                and self.reads_of(head) == reads:
            coverage.sample_corner("host_full_write_pinned_bucket")
