# -----------------------------------------------------------------------------
# test_port_rules.py : request ID release and ports held in reset
# -----------------------------------------------------------------------------

import random

import pyuvm

from env.raw_port import RawBeat
from env.traffic import RandomTraffic
from model import registers as regs
from tests.test_regs import RegisterTest
from tests.test_top import DirectedTest

OP_EVICT = 4


# =============================================================================
# Request ID reuse at the last response beat
# =============================================================================
@pyuvm.test()
class IdReuseAtLastBeat(RegisterTest):
    """A request reusing an ID in the cycle in which the engine takes the
    last beat of that ID's response finds the ID in use: it is dropped with
    no response and logged as DUP_ID. The same reuse one cycle later is
    accepted."""

    async def body(self):
        p, bench = self.params, self.bench
        await bench.wait_credits_home()

        for index, port in enumerate(sorted({0, 1 % p.ports, p.ports - 1})):
            req_id = self.fresh_id(port)
            held = RawBeat(13, req_id, addr=0x21_0000_0040 + (port << 12))
            reuse = RawBeat(OP_EVICT, req_id, addr=0x22_0000_0080 + (port << 12), respond=False)
            await self.reuse_after(port, held, reuse, gap=0)
            self.raise_events([(port, regs.BAD_OPCODE, held.addr, regs.engine_info(req_id, 13))])
            self.raise_events([(port, regs.DUP_ID, reuse.addr,
                                regs.engine_info(req_id, OP_EVICT))])
            await self.settle()
            await self.check_counters(f"port {port}: reuse in the cycle of the last beat")
            await self.drain_log(f"port {port}: reuse in the cycle of the last beat")

            req_id = self.fresh_id(port)
            held = RawBeat(14, req_id, addr=0x23_0000_0100 + (port << 12))
            reuse = RawBeat(12, req_id, addr=0x24_0000_0140 + (port << 12))
            await self.reuse_after(port, held, reuse, gap=1)
            for beat in (held, reuse):
                self.raise_events([(port, regs.BAD_OPCODE, beat.addr,
                                    regs.engine_info(req_id, beat.opcode))])
            await self.settle()
            await self.check_counters(f"port {port}: reuse in the cycle after the last beat")
            await self.drain_log(f"port {port}: reuse in the cycle after the last beat")

    async def reuse_after(self, port, held, reuse, gap):
        """Holds the response of held until it is offered, then takes its
        last beat and sends reuse gap cycles later."""
        bench = self.bench
        bfm = self.raw(port)
        bfm.config.rsp_stall = 1.0
        armed = []

        def hook(cycle):
            out = bench.ports_out[port]
            if armed or held.sent_cycle is None:
                return
            if out["rsp_valid"] and out["rsp_last"] and out["rsp_id"] == held.id:
                bfm.config.rsp_stall = 0.0
                reuse.at_cycle = cycle + 1 + gap
                bfm.send_raw(reuse)
                armed.append(cycle)

        bench.cycle_hooks.append(hook)
        bfm.send_raw(held)
        await self.wait_raw([held])
        await bench.wait_until(lambda: reuse.sent_cycle is not None, 200, "reused ID sent")
        bench.cycle_hooks.remove(hook)
        if reuse.respond:
            await self.wait_raw([reuse])
        else:
            await bench.cycles(50)
        self.expect(reuse.sent_cycle == held.done_cycle + gap,
                    f"port {port}: reuse of id {held.id} sent in cycle {reuse.sent_cycle}, last "
                    f"beat taken in cycle {held.done_cycle}, wanted a gap of {gap}")


# =============================================================================
# Memory masters during reset and the initialization sweep
# =============================================================================
@pyuvm.test()
class MastersQuietInSweep(DirectedTest):
    """Neither memory master raises rready or bready while the internal
    reset is asserted or the initialization sweep runs, which ends when the
    engine ports return their first credits. Checked after the first reset
    and after a reset in mid-traffic."""

    def configure(self, bench):
        self.raised = []
        bench.cycle_hooks.append(self.watch)

    def credited(self):
        """Whether any port has returned a credit since the last reset."""
        bench = self.bench
        return any(bfm.credit_cycles and bfm.credit_cycles[-1] > bench.reset_cycle
                   for bfm in bench.bfms)

    def watch(self, cycle):
        bench = self.bench
        if cycle - bench.reset_cycle < 4 or self.credited():
            return
        for index, out in enumerate(bench.masters_out):
            for name in ("rready", "bready"):
                if out[name]:
                    self.raised.append((cycle, index, name))

    def check(self, what):
        bench = self.bench
        self.expect(not self.raised,
                    f"{what}: memory masters raise ready before the first credit "
                    f"(cycle after reset release, master, signal): "
                    f"{[(c - bench.release_cycle, m, n) for c, m, n in self.raised[:6]]}")
        self.raised = []

    async def scenario(self):
        p, bench = self.params, self.bench
        await bench.wait_until(self.credited, p.sets + 40, "first credits")
        self.check("first reset")

        rng = random.Random(self.seed)
        pool = sorted({p.line_at(rng.randrange(p.banks), rng.randrange(min(4, p.sets)),
                                 1 + rng.randrange(3 * p.ways)) for _ in range(24)})
        for bfm in bench.bfms:
            bfm.traffic = RandomTraffic(random.Random(rng.getrandbits(32)), pool, 40)
        await bench.cycles(400)
        for bfm in bench.bfms:
            bfm.traffic = None
        await bench.reset(12)
        await bench.wait_until(self.credited, p.sets + 40, "first credits after the reset")
        self.check("reset in mid-traffic")
        items = [await self.send(port, "RS", pool[port % len(pool)], wait=False)
                 for port in range(p.ports)]
        for item in items:
            await item.done.wait()
