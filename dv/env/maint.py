# -----------------------------------------------------------------------------
# maint.py : sweep and error-injection driver over APB
# -----------------------------------------------------------------------------

from model import registers as regs
from model.sweep import SweepCheck

from .raw_port import RawBeat, RawBfm

# raw beats that check the pin status themselves need no help here
NATIVE_PIN_STATUS = hasattr(RawBeat(0, 0), "expect_pin_status")


class PinBfm(RawBfm):
    """Raw port whose beats may expect a pin status: a beat with the
    attribute expect_pin_status is checked against it instead of NONE."""

    def _response_beat(self, cycle, sig):
        beat = self.raw_outstanding.get(sig["rsp_id"])
        expected = getattr(beat, "expect_pin_status", None)
        if NATIVE_PIN_STATUS or beat is None or expected is None \
                or self.rsp_current is not None:
            super()._response_beat(cycle, sig)
            return
        if sig["rsp_pin_status"] != expected:
            self.fail(f"raw request {beat} answered pin status {sig['rsp_pin_status']}, "
                      f"expected {expected}, at cycle {cycle}")
        sig = dict(sig)
        sig["rsp_pin_status"] = 0
        super()._response_beat(cycle, sig)


class Sweep:
    def __init__(self, op, scope, check, start_cycle):
        self.op = op
        self.scope = scope
        self.check = check
        self.start_cycle = start_cycle
        self.done_cycle = None
        self.busy_seen = False


class MaintDriver:
    """Writes the scope and MAINT_CTRL, polls MAINT_STATUS and holds the
    expected register state in a MaintRegisters model."""

    def __init__(self, bench, apb, slack=0):
        self.bench = bench
        self.slack = slack
        self.apb = apb
        self.regs = regs.MaintRegisters()
        self.inject = regs.InjectRegister()

    def fail(self, message):
        self.bench.fail(message)

    # -------------------------------------------------------------------------
    # Scope registers
    # -------------------------------------------------------------------------
    async def write_range(self, first_line, end_line):
        start, end = first_line << 6, end_line << 6
        await self.apb.write(regs.MAINT_START_LO, start & 0xFFFF_FFFF)
        await self.apb.write(regs.MAINT_START_HI, start >> 32)
        await self.apb.write(regs.MAINT_END_LO, end & 0xFFFF_FFFF)
        await self.apb.write(regs.MAINT_END_HI, end >> 32)

    async def write_descriptor(self, table, desc):
        for field, value in desc.register_writes():
            await self.apb.write(regs.desc(table, field), value)

    # -------------------------------------------------------------------------
    # Start and completion
    # -------------------------------------------------------------------------
    async def start(self, op, scope, pinned=(), write_scope=True):
        """Clears DONE, writes the scope and START, and returns the sweep with
        its check taken at the cycle START was written."""
        await self.clear_done()
        if write_scope and scope.table is None:
            first, end = scope.ranges[0] if scope.ranges else (0, 0)
            await self.write_range(first, end)
        value = regs.maint_ctrl(op, scope.table)
        bench = self.bench
        transfer = await self.apb.write(regs.MAINT_CTRL, value)
        started = self.regs.write_ctrl(value)
        if not started:
            self.fail(f"START of a {regs.MAINT_OP_NAMES[op]} written while the model "
                      f"expects a sweep running")
        fills = set().union(*(master.reads_by_line for master in bench.masters))
        check = SweepCheck(op, scope, bench.model, bench.bfms, transfer.cycle, pinned,
                           self.slack, fills)
        bench.info(f"{check.name} of {scope} started at cycle {transfer.cycle}")
        return Sweep(op, scope, check, transfer.cycle)

    async def write_start_while_busy(self, op, scope):
        value = regs.maint_ctrl(op, scope.table)
        transfer = await self.apb.write(regs.MAINT_CTRL, value)
        if self.regs.write_ctrl(value):
            self.fail("the model took a START while BUSY")
        return transfer

    async def status(self):
        value = await self.apb.read(regs.MAINT_STATUS)
        if value & ~(regs.MAINT_BUSY | regs.MAINT_DONE):
            self.fail(f"MAINT_STATUS reads {value:#x}, reserved bits set")
        return value

    async def wait_done(self, sweep, limit=20_000):
        """Polls until DONE. BUSY must read 1 on every poll before it, and
        DONE must come with BUSY clear."""
        bench = self.bench
        start = bench.cycle
        while True:
            value = await self.status()
            if value & regs.MAINT_DONE:
                break
            if not value & regs.MAINT_BUSY:
                self.fail(f"{sweep.check.name} started at cycle {sweep.start_cycle}: "
                          f"MAINT_STATUS reads {value:#x} before DONE, BUSY expected")
            sweep.busy_seen = True
            if bench.cycle - start > limit:
                self.fail(f"{sweep.check.name} not DONE within {limit} cycles")
        if value & regs.MAINT_BUSY:
            self.fail(f"MAINT_STATUS reads {value:#x}: DONE with BUSY still set")
        sweep.done_cycle = self.apb.transfers[-1].cycle
        self.regs.complete()
        faults = sweep.check.finish(bench.memory, sweep.done_cycle)
        if faults:
            more = f" and {len(faults) - 4} more" if len(faults) > 4 else ""
            self.fail(f"{sweep.check.name} of {sweep.scope} done at cycle {sweep.done_cycle}: "
                      + "; ".join(faults[:4]) + more)
        return sweep

    async def run(self, op, scope, pinned=(), limit=20_000):
        sweep = await self.start(op, scope, pinned)
        return await self.wait_done(sweep, limit)

    async def clear_done(self):
        await self.apb.write(regs.MAINT_STATUS, regs.MAINT_DONE)
        self.regs.write_status(regs.MAINT_DONE)

    async def expect_not_done(self, what):
        value = await self.status()
        if value & regs.MAINT_DONE or not value & regs.MAINT_BUSY:
            self.fail(f"{what}: MAINT_STATUS reads {value:#x}, expected BUSY without DONE")

    async def check_pinned(self, what, count, addresses=None):
        """MAINT_PINNED_COUNT equals count, and ADDR with VALID names one of
        addresses (byte addresses), or VALID is clear when count is zero."""
        value = await self.apb.read(regs.MAINT_PINNED_COUNT)
        if value != count:
            self.fail(f"{what}: MAINT_PINNED_COUNT reads {value}, expected {count}")
        low = await self.apb.read(regs.MAINT_PINNED_ADDR_LO)
        high = await self.apb.read(regs.MAINT_PINNED_ADDR_HI)
        if count == 0:
            # START clears VALID; the address bits may keep an older sweep's line
            if high & regs.PINNED_ADDR_VALID:
                self.fail(f"{what}: MAINT_PINNED_ADDR_HI.VALID set ({high:#x}) with no "
                          f"pinned line met")
            return None
        if not high & regs.PINNED_ADDR_VALID:
            self.fail(f"{what}: MAINT_PINNED_ADDR_HI.VALID clear after {count} pinned lines")
        if high & 0x7FFF_FF00 or low & 0x3F:
            self.fail(f"{what}: MAINT_PINNED_ADDR reserved bits set ({high:#x}, {low:#x})")
        addr = (high & 0xFF) << 32 | low
        if addresses is not None and addr not in addresses:
            self.fail(f"{what}: MAINT_PINNED_ADDR holds {addr:#x}, expected one of "
                      f"{[hex(a) for a in sorted(addresses)]}")
        return addr

    # -------------------------------------------------------------------------
    # Error injection
    # -------------------------------------------------------------------------
    async def arm(self, target, bank, double=False):
        value = regs.ras_inject(target, bank, double)
        await self.apb.write(regs.RAS_INJECT, value)
        self.inject.write(value)
        read = await self.apb.read(regs.RAS_INJECT)
        if read != self.inject.value:
            self.fail(f"RAS_INJECT reads {read:#x} right after arming, expected "
                      f"{self.inject.value:#x}")

    async def expect_fired(self, what, limit=400):
        """The armed write has been made: ARM reads 0 and the other fields
        keep what was written."""
        self.inject.fired()
        bench = self.bench
        start = bench.cycle
        while True:
            read = await self.apb.read(regs.RAS_INJECT)
            if read == self.inject.value:
                return
            if bench.cycle - start > limit:
                self.fail(f"{what}: RAS_INJECT reads {read:#x} {limit} cycles after the "
                          f"write that should take the error, expected {self.inject.value:#x}")

    async def expect_armed(self, what):
        read = await self.apb.read(regs.RAS_INJECT)
        if read != self.inject.value or not read & regs.INJECT_ARM:
            self.fail(f"{what}: RAS_INJECT reads {read:#x}, expected {self.inject.value:#x} "
                      f"still armed")

