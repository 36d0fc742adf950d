# -----------------------------------------------------------------------------
# test_sweep_wb_full.py : clean of an owned line with the write-back buffer full
# -----------------------------------------------------------------------------

import pyuvm

from model import registers as regs
from model.coherent import E, M, S, STATE_NAMES
from model.registers import OP_CLEAN
from model.sweep import SweepScope
from tests.test_ras import RasTest
from tests.test_top import set_lines

SNOOP_DELAY = 300
READ_LATENCY = 20
WRITE_LATENCY = 600
WB_SLOTS = 8


class SnoopLog:
    """Snoops that the ports take, by port and line."""

    def __init__(self):
        self.seen = []

    def request_accepted(self, bfm, request, cycle):
        pass

    def request_done(self, bfm, request, cycle):
        pass

    def snoop_received(self, bfm, kind, line, cycle):
        self.seen.append((cycle, bfm.port, kind, line))

    def cycles(self, port, line, since=0):
        return [cycle for cycle, p, _, x in self.seen if p == port and x == line and cycle >= since]


@pyuvm.test()
class SweepCleanWriteBackFull(RasTest):
    """Port 0 holds line L Modified and answers snoops 300 cycles late. A
    clean of L starts, and port 2 then misses on every way of two other sets
    of L's bank, whose lines are all dirty with no L1 copy, so the bank's
    write-back buffer fills and stays busy behind 600-cycle write responses.
    At DONE memory must hold port 0's store and port 0 must hold L Shared. A
    ReadShared of L from another port then takes no snoop to port 0, and L's
    eviction leaves port 0's data in memory."""

    max_cycles = 200_000

    async def ras_body(self):
        bench, p = self.bench, self.params
        bench.configure_memory(read_latency=READ_LATENCY, write_latency=WRITE_LATENCY)
        log = SnoopLog()
        bench.observers.append(log)

        # two dirty sets with no L1 copy, and port 0's Modified line
        owned = p.line_at(0, 5, 3)
        dirty = set_lines(p, 0, 9, p.ways, 1) + set_lines(p, 0, 10, p.ways, 1)
        fresh = [line for tag in range(1 + p.ways, 1 + 2 * p.ways)
                 for line in (p.line_at(0, 9, tag), p.line_at(0, 10, tag))]
        for index, line in enumerate(dirty):
            await self.make_dirty(line, 1 + index % (p.ports - 1), word=index % 8,
                                  value=0xA7 << 56 | index)
        await self.send(0, "RU", owned, expect=E)
        await self.store(0, owned, 3, 0x5C << 56 | owned)
        self.expect(bench.bfms[0].state(owned) == M, "port 0 does not hold the line Modified")
        bench.bfms[0].config.snoop_delay = (SNOOP_DELAY, SNOOP_DELAY)

        # clean of L, then misses that push the dirty sets out
        start = bench.cycle
        sweep = await self.maint.start(OP_CLEAN, SweepScope.by_range(owned, owned + 1))
        reads = [await self.send(2, "RS", line, wait=False) for line in fresh]
        await self.maint.wait_done(sweep, limit=40_000)
        self.irq_status |= regs.IRQ_MAINT_DONE
        for item in reads:
            await item.done.wait()
        bench.bfms[0].config.snoop_delay = (0, 0)

        # Every write-back slot was busy when port 0 answered, because each
        # slot holds its line until the write response.
        snoops = log.cycles(0, owned, start)
        self.expect(len(snoops) == 1, f"port 0 took {len(snoops)} snoops of {owned:#x} in the "
                                      f"clean, expected one Downgrade")
        answer = snoops[0] + SNOOP_DELAY if snoops else start
        busy = [line for m in bench.masters for kind, line, cycle in m.log
                if kind == "write" and line in dirty and answer - WRITE_LATENCY < cycle <= answer]
        self.expect(len(busy) >= WB_SLOTS, f"{len(busy)} write-backs in flight when port 0 "
                                           f"answered, expected {WB_SLOTS} or more")

        # port 0 is a plain sharer
        state = bench.bfms[0].state(owned)
        self.expect(state == S, f"port 0 holds {owned:#x} {STATE_NAMES[state]} after the "
                                f"clean, expected S")
        self.expect(bench.memory.peek(owned) == bench.model.value(owned),
                    f"memory does not hold port 0's store to {owned:#x} at DONE")
        since = bench.cycle
        await self.send(1, "RS", owned, expect=S)
        self.expect(not log.cycles(0, owned, since),
                    f"a ReadShared of {owned:#x} snooped port 0, which holds it Shared")

        # eviction keeps the store
        await self.send(0, "EV", owned)
        await self.send(1, "EV", owned)
        await self.evict_set_of(owned, first_tag=20, ports=[1, 2, 3 % p.ports])
        await bench.wait_until(lambda: all(m.idle() for m in bench.masters), 4000,
                               "memory traffic drained")
        self.expect(bench.memory.peek(owned) == bench.model.value(owned),
                    f"memory does not hold port 0's store to {owned:#x} after its eviction")
        await self.read_back(owned)
        await self.clear_irq()
        await self.expect_no_events("clean with the write-back buffer full")
