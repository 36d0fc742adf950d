# -----------------------------------------------------------------------------
# test_io.py : host port unit tests
# -----------------------------------------------------------------------------

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiBurstType, AxiBus, AxiMaster, AxiResp

from io_bench import (INCR, LINE, NUM_IDS, Banks, Burst, Host, LineMemory, PlainBoard,
                      Scoreboard, check, closed_monitor, random_burst, reset, response_monitor,
                      tie_off, wait_idle)

# cycle watchdog: 250,000 cycles of the 4 ns clock, over ten times the longest test
WATCHDOG_NS = 1_000_000

NUM_BANKS = int(os.environ.get("IVTB_NUM_BANKS", "2"))
PAGES = [0x0000, 0x1000, 0x7000, 0x3_2100_0000]


def seed():
    return int(os.environ.get("IVTB_SEED", "1"))


def ops():
    return int(os.environ.get("IVTB_OPS", "400"))


async def start(dut, rng, **bank_options):
    tie_off(dut)
    cocotb.start_soon(Clock(dut.clk, 4, unit="ns").start())
    memory = LineMemory()
    board = Scoreboard(dut, dut._log)
    host = Host(dut, rng)
    banks = Banks(dut, rng, NUM_BANKS, memory, board, **bank_options)
    await reset(dut)
    cocotb.start_soon(banks.run())
    cocotb.start_soon(closed_monitor(dut, board))
    await response_monitor(dut, host, board)
    return host, banks, board


async def traffic(dut, rng, host, board, count, write_ids, read_ids, span=1024,
                  fixed_rate=0.03, outstanding=24, read_share=0.5):
    """Random bursts, reads and writes interleaved. Bursts of one write ID
    share a small window, so a write that overtakes an earlier one of its
    ID shows in the data as well as in the issue check."""
    for _ in range(count):
        while len(board.write_bursts) + len(board.read_bursts) >= outstanding:
            await RisingEdge(dut.clk)
        page = rng.choice(PAGES)
        if rng.random() < read_share:
            burst = random_burst(rng, False, rng.choice(read_ids), page, span, fixed_rate)
            board.add_read(burst)
            host.send_read(burst)
        else:
            burst = random_burst(rng, True, rng.choice(write_ids), page, span, fixed_rate)
            board.add_write(burst)
            host.send_write(burst)
        if rng.random() < 0.3:
            await RisingEdge(dut.clk)


def report(dut, board, banks):
    dut._log.info(f"IVTB_METRIC writes={board.writes_done} reads={board.reads_done} "
                  f"read_beats={board.read_beats} slverr_beats={board.slverr_beats} "
                  f"fixed_events={board.fixed_events} line_ops={banks.ops} "
                  f"max_outstanding={banks.max_outstanding}")
    check(not board.expected_events, f"{len(board.expected_events)} FIXED bursts never logged")


# =============================================================================
# Tests
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def RandomTraffic(dut):
    """Every burst type, length and size, several IDs, reads and writes interleaved."""
    rng = random.Random(seed())
    host, banks, board = await start(dut, rng)
    await traffic(dut, rng, host, board, ops(), write_ids=[1, 2, 3, 0x80], read_ids=[4, 5, 0xFF])
    await wait_idle(dut, board)
    report(dut, board, banks)
    dut._log.info(f"burst kinds {sorted(board.kinds.items())}")
    for write in ("W", "R"):
        for kind in (("incr", "narrow"), ("incr", "full"), ("wrap", "narrow"), ("wrap", "full"),
                     ("wrap", "revisit")):
            check(board.kinds.get((write, *kind), 0) > 0, f"no {write} {kind} burst was sent")


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def SameIdWrites(dut):
    """Back-to-back writes of two IDs over one small window with slow, unordered answers."""
    rng = random.Random(seed() + 100)
    host, banks, board = await start(dut, rng, max_delay=80, ready_rate=0.5)
    await traffic(dut, rng, host, board, ops(), write_ids=[7, 9], read_ids=[7], span=256,
                  fixed_rate=0.0, read_share=0.2)
    await wait_idle(dut, board)
    report(dut, board, banks)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def PoisonAndErrors(dut):
    """Poisoned words, bank errors on reads and writes, and FIXED bursts."""
    rng = random.Random(seed() + 200)
    host, banks, board = await start(dut, rng, error_rate=0.1, poison_rate=0.3)
    await traffic(dut, rng, host, board, ops() // 2, write_ids=[1, 2], read_ids=[3, 4],
                  fixed_rate=0.15)
    await wait_idle(dut, board)
    report(dut, board, banks)
    check(board.slverr_beats > 0 and board.fixed_events > 0, "no error case was reached")


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def Backpressure(dut):
    """Host and bank sides stall often, and the host takes responses slowly."""
    rng = random.Random(seed() + 300)
    host, banks, board = await start(dut, rng, ready_rate=0.3, max_delay=10)
    host.set_stall(0.6)
    await traffic(dut, rng, host, board, ops() // 2, write_ids=[1, 2], read_ids=[3, 4])
    await wait_idle(dut, board)
    report(dut, board, banks)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def ResetMidTraffic(dut):
    """Reset in mid-traffic, nothing taken while closed, and an access in the
    first cycle the port opens again."""
    rng = random.Random(seed() + 400)
    host, banks, board = await start(dut, rng)
    for round_index in range(3):
        task = cocotb.start_soon(traffic(dut, rng, host, board, 200, write_ids=[1, 2],
                                         read_ids=[3, 4]))
        for _ in range(rng.randint(50, 600)):
            await RisingEdge(dut.clk)
        task.cancel()
        board.in_reset = True
        dut.rst_n.value = 0
        dut.block_ready.value = 0
        await RisingEdge(dut.clk)
        host.clear()
        board.clear()
        for _ in range(8):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        board.in_reset = False
        for _ in range(rng.randint(1, 30)):
            await RisingEdge(dut.clk)
        # the first bursts wait on the channels when the port opens
        first_write = random_burst(rng, True, 1, PAGES[0], 1024, 0.0)
        first_read = random_burst(rng, False, 3, PAGES[0], 1024, 0.0)
        board.add_write(first_write)
        host.send_write(first_write)
        board.add_read(first_read)
        host.send_read(first_read)
        await RisingEdge(dut.clk)
        dut.block_ready.value = 1
        await traffic(dut, rng, host, board, 60, write_ids=[1, 2], read_ids=[3, 4])
        await wait_idle(dut, board)
        dut._log.info(f"reset round {round_index} drained")
    check(board.closed_cycles > 0, "the closed port was never watched")
    report(dut, board, banks)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def AxiMasterTraffic(dut):
    """INCR and WRAP bursts through cocotbext-axi's AxiMaster, read back per ID."""
    rng = random.Random(seed() + 500)
    tie_off(dut)
    cocotb.start_soon(Clock(dut.clk, 4, unit="ns").start())
    memory = LineMemory()
    banks = Banks(dut, rng, NUM_BANKS, memory, PlainBoard())
    master = AxiMaster(AxiBus.from_prefix(dut, "s_axi"), dut.clk, dut.rst_n, False)
    await reset(dut)
    cocotb.start_soon(banks.run())

    async def worker(axi_id, base):
        image = bytearray()
        for offset in range(0, 4096, LINE):
            image += memory.line((base + offset) // LINE)
        for _ in range(ops() // 8):
            size = rng.choice([2, 3, 4, 5, 5])
            nbytes = 1 << size
            if rng.random() < 0.3:
                # WRAP of a container of 32 bytes or more, which AxiMaster lays out
                # on the lanes the AXI rules give
                beats = rng.choice([b for b in (2, 4, 8, 16) if b * nbytes >= 32])
                container = beats * nbytes
                # no 4 KiB split, which AxiMaster would apply to a WRAP too
                start = rng.randrange(0, (4096 - 2 * container) // container + 1) * container
                addr = start + rng.randrange(0, beats) * nbytes
                burst = AxiBurstType.WRAP
                length = container
            else:
                length = rng.randint(1, 600)
                addr = rng.randrange(0, 4096 - length)
                burst = AxiBurstType.INCR
            if rng.random() < 0.5:
                data = bytes(rng.getrandbits(8) for _ in range(length))
                result = await master.write(base + addr, data, awid=axi_id, burst=burst,
                                            size=size)
                check(result.resp == AxiResp.OKAY, f"write at {base + addr:#x} answered "
                                                   f"{result.resp}")
                if burst == AxiBurstType.WRAP:
                    for k in range(length // nbytes):
                        beat = start + ((addr - start + k * nbytes) % container)
                        image[beat:beat + nbytes] = data[k * nbytes:(k + 1) * nbytes]
                else:
                    image[addr:addr + length] = data
            else:
                result = await master.read(base + addr, length, arid=axi_id, burst=burst,
                                           size=size)
                check(result.resp == AxiResp.OKAY, f"read at {base + addr:#x} answered "
                                                   f"{result.resp}")
                if burst == AxiBurstType.WRAP:
                    want = bytearray()
                    for k in range(length // nbytes):
                        beat = start + ((addr - start + k * nbytes) % container)
                        want += image[beat:beat + nbytes]
                else:
                    want = image[addr:addr + length]
                check(bytes(result.data) == bytes(want),
                      f"ID {axi_id} read at {base + addr:#x} returned other data")

    tasks = [cocotb.start_soon(worker(axi_id, base))
             for axi_id, base in ((1, 0x0000), (2, 0x1000), (3, 0x2000), (4, 0x9000))]
    for task in tasks:
        await task
    dut._log.info(f"IVTB_METRIC line_ops={banks.ops} max_outstanding={banks.max_outstanding}")
    check(banks.ops > 0, "no line operation reached the banks")


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def IdPoolFull(dut):
    """Long bursts against slow banks fill every request ID of the pool."""
    rng = random.Random(seed() + 600)
    host, banks, board = await start(dut, rng, ready_rate=1.0, max_delay=400)
    for index in range(48):
        write = index % 3 != 2
        axi_id = (index % 4) if write else 8 + (index % 2)
        beats = rng.choice([16, 32, 64])
        addr = rng.choice(PAGES) + rng.randrange(0, 4096 // (beats * 32)) * beats * 32
        data = [rng.getrandbits(256) for _ in range(beats)] if write else None
        strobes = [(1 << 32) - 1] * beats if write else None
        burst = Burst(write, axi_id, addr, beats, 5, INCR, strobes, data)
        while len(board.write_bursts) + len(board.read_bursts) >= 24:
            await RisingEdge(dut.clk)
        if write:
            board.add_write(burst)
            host.send_write(burst)
        else:
            board.add_read(burst)
            host.send_read(burst)
    await wait_idle(dut, board)
    report(dut, board, banks)
    check(banks.max_outstanding == NUM_IDS,
          f"at most {banks.max_outstanding} of {NUM_IDS} request IDs were ever in use")


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def FastBanks(dut):
    """Answers in the cycle after each line operation, with no stall on either side."""
    rng = random.Random(seed() + 700)
    host, banks, board = await start(dut, rng, ready_rate=1.0, max_delay=1)
    host.set_stall(0.0)
    start_cycle = banks.cycle
    await traffic(dut, rng, host, board, ops(), write_ids=[1, 2, 3], read_ids=[4, 5])
    await wait_idle(dut, board)
    report(dut, board, banks)
    cycles = banks.cycle - start_cycle
    dut._log.info(f"IVTB_METRIC cycles={cycles} read_beats_per_cycle="
                  f"{board.read_beats / cycles:.2f}")
