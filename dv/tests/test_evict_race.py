# -----------------------------------------------------------------------------
# test_evict_race.py : requests that meet the eviction of their line
# -----------------------------------------------------------------------------

import pyuvm

from model import registers as regs
from model.coherent import E, I, S
from tests.test_ras import RasTest

NARROW_CLASS = 1


class EvictRaceTest(RasTest):
    """Port 0 belongs to a class whose mask holds one way, so the line it
    fetches first into an empty set sits in that way, and its next miss to
    the set must take that way back. The other ports keep class 0 and every
    way."""

    narrow = 0
    trials = 2

    async def ras_body(self):
        p = self.params
        self.way = p.ways - 1
        await self.write(regs.part_mask(NARROW_CLASS), 1 << self.way)
        await self.write(regs.REQ_CLASS0, NARROW_CLASS << (2 * self.narrow))
        for trial in range(self.trials):
            bank = trial % p.banks
            set_index = 3 + 2 * trial
            await self.trial(trial, p.line_at(bank, set_index, 1), p.line_at(bank, set_index, 2))
        await self.write(regs.REQ_CLASS0, 0)
        await self.write(regs.part_mask(NARROW_CLASS), (1 << p.ways) - 1)

    async def trial(self, index, victim, evictor):
        raise NotImplementedError

    async def together(self, sends):
        """Requests enqueued in one cycle; the lower port is accepted first."""
        items = [await self.send(port, kind, line, wait=False) for port, kind, line in sends]
        for item in items:
            await item.done.wait()
        return [item.op.request for item in items]


# =============================================================================
# Upgrade of a line that a miss of the set evicts first
# =============================================================================
class UpgradeEvictedBase(EvictRaceTest):
    """Port 1 holds the victim line in S and sends Upgrade in the cycle of
    port 0's miss to the set. The miss is older and evicts the line, so
    port 1 is invalidated and its Upgrade waits for the eviction and is
    served as a miss: the line is read from memory and granted E with two
    data beats."""

    other_sharer = False
    fill_error = False
    fill_errors = 0

    async def trial(self, index, victim, evictor):
        bench = self.bench
        upgrader, sharer = 1, 2 % self.params.ports
        await self.send(self.narrow, "RS", victim, expect=E)
        await self.send(upgrader, "RS", victim, expect=S)
        if self.other_sharer:
            await self.send(sharer, "RS", victim, expect=S)
        await self.send(self.narrow, "EV", victim)
        if self.fill_error:
            bench.memory.error_lines.add(victim)
            for master in bench.masters:
                master.error_beats[victim] = (0, 1)

        start = bench.cycle
        miss, upgrade = await self.together([(self.narrow, "RS", evictor),
                                             (upgrader, "UPG", victim)])
        what = f"trial {index}: Upgrade of {victim:#x} behind the miss to {evictor:#x}"
        self.expect(miss.state == E, f"trial {index}: miss to {evictor:#x} granted "
                                     f"{miss.state}, expected E")
        self.expect(upgrade.with_data and upgrade.state == E,
                    f"{what} answered without data, but its line was evicted first")
        self.expect(upgrade.accept_cycle == miss.accept_cycle,
                    f"{what}: accepted at {upgrade.accept_cycle}, the miss at "
                    f"{miss.accept_cycle}")
        self.expect(self.reads_since(victim, start) == 1,
                    f"{what}: {self.reads_since(victim, start)} reads of the line, expected one")
        if self.other_sharer:
            self.expect_state(sharer, victim, I)
        if self.fill_error:
            self.expect(upgrade.poison == 0xFF,
                        f"{what}: fill with a read error gave poison bits "
                        f"{upgrade.poison:#04x}, expected 0xff")
            self.fill_errors += 1
            bench.memory.error_lines.discard(victim)
            for master in bench.masters:
                master.error_beats.pop(victim, None)
        await self.send(upgrader, "EV", victim)
        await self.send(self.narrow, "EV", evictor)


@pyuvm.test()
class UpgradeEvicted(UpgradeEvictedBase):
    pass


@pyuvm.test()
class UpgradeEvictedShared(UpgradeEvictedBase):
    """As above with a third port holding the line in S, which the eviction
    invalidates as well."""

    other_sharer = True


@pyuvm.test()
class UpgradeEvictedPoison(UpgradeEvictedBase):
    """As above, and the refetch for the Upgrade answers SLVERR on both
    beats, so the grant carries all eight poison bits and MEM_READ is
    logged by the memory masters."""

    fill_error = True

    async def ras_body(self):
        await super().ras_body()
        await self.settle()
        logged = await self.read(regs.err_count(regs.MEM_READ))
        self.expect(logged == self.fill_errors,
                    f"ERR_COUNT(MEM_READ) reads {logged}, expected {self.fill_errors}")
        await self.write(regs.IRQ_STATUS, 0xFF)


# =============================================================================
# Back-invalidation answered from the write-back buffer
# =============================================================================
@pyuvm.test()
class EvictWriteBackBuffer(EvictRaceTest):
    """Port 1 holds the victim line in M and sends its WriteBack in the cycle
    of port 0's miss to the set. The miss is older, so the line is evicted
    and port 1 is back-invalidated while the line waits in its write-back
    buffer: it answers M with the data, which the eviction writes to
    memory. The WriteBack then meets an absent line and is acknowledged
    with its data dropped, and the next read of the line fetches memory."""

    async def trial(self, index, victim, evictor):
        bench = self.bench
        owner, reader = 1, 2 % self.params.ports
        value = 0x5EED_0000 + index
        await self.send(self.narrow, "RS", victim, expect=E)
        await self.send(owner, "RU", victim, expect=E)
        await self.store(owner, victim, 3, value)

        start = bench.cycle
        answers = bench.bfms[owner].wb_answers
        await self.together([(self.narrow, "RS", evictor), (owner, "WB", victim)])
        self.expect(bench.bfms[owner].wb_answers == answers + 1,
                    f"trial {index}: back-invalidation of {victim:#x} answered "
                    f"{bench.bfms[owner].wb_answers - answers} times from the write-back buffer, "
                    f"expected once")
        await bench.wait_until(lambda: self.writes_of(victim, start) >= 1, 2000,
                               f"write of evicted line {victim:#x}")
        await bench.cycles(50)
        self.expect(self.writes_of(victim, start) == 1,
                    f"trial {index}: line {victim:#x} written {self.writes_of(victim, start)} "
                    f"times, expected once by its eviction")
        self.expect(bench.memory.peek(victim) == bench.model.value(victim),
                    f"trial {index}: memory does not hold the data of {victim:#x} answered "
                    f"from the write-back buffer")
        since = bench.cycle
        await self.send(reader, "RS", victim, expect=E)
        self.expect(self.reads_since(victim, since) == 1,
                    f"trial {index}: read of evicted line {victim:#x} did not fetch memory")
        await self.send(reader, "EV", victim)
        await self.send(self.narrow, "EV", evictor)
