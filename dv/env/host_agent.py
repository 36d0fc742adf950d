# -----------------------------------------------------------------------------
# host_agent.py : host DMA master and host port monitor
# -----------------------------------------------------------------------------

import logging
from collections import deque

from cocotbext.axi import AxiBurstType, AxiBus, AxiMaster, AxiResp

from model.coherent import E, M, STATE_NAMES
from model.host import (LANES, LINE_BYTES, OKAY, SLVERR, HostBurst, beat_bytes,
                        words_of)

HOST_READY = ("s_axi_awready", "s_axi_wready", "s_axi_arready")
HOST_VALID = ("s_axi_bvalid", "s_axi_rvalid")


# =============================================================================
# Master
# =============================================================================
class HostMaster:
    """cocotbext-axi's AxiMaster on the s_axi_* ports, reset with the block.
    A write may carry a strobe mask per beat, which is ANDed into the strobes
    that AxiMaster derives from the address and length."""

    def __init__(self, dut, rng):
        self.rng = rng
        self.axi = AxiMaster(AxiBus.from_prefix(dut, "s_axi"), dut.clk, dut.rst_n,
                             reset_active_level=False)
        write_if, read_if = self.axi.write_if, self.axi.read_if
        for log in (write_if.log, read_if.log):
            log.setLevel(logging.WARNING)
        self.channels = (write_if.aw_channel, write_if.w_channel, write_if.b_channel,
                         read_if.ar_channel, read_if.r_channel)
        for channel in self.channels:
            channel.log.setLevel(logging.WARNING)

        # payload starts at zero, not X, so that a two-state simulator can take it
        for channel in (write_if.aw_channel, write_if.w_channel, read_if.ar_channel):
            for signal in channel.bus._signals.values():
                if signal is not channel.valid:
                    signal.setimmediatevalue(0)

        self.strobe_plans = {}
        send = write_if.w_channel.send

        async def send_masked(beat):
            command = write_if.current_write_command
            key = None if command is None else (command.address, command.data)
            plan = self.strobe_plans.get(key)
            if plan:
                beat.wstrb = int(beat.wstrb) & plan.pop(0)
                if not plan:
                    del self.strobe_plans[key]
            await send(beat)

        write_if.w_channel.send = send_masked
        self.flushed = 0
        self.hold()

    # Until the bench's first reset, rst_n is unknown and the package would
    # start sampling the block's outputs at once, so the master is held in
    # reset of its own until the block's reset is released.
    def hold(self):
        for part in (self.axi.write_if, self.axi.read_if) + self.channels:
            part.assert_reset(True)

    def release(self):
        for part in (self.axi.write_if, self.axi.read_if) + self.channels:
            part.assert_reset(False)

    def set_backpressure(self, valid_gap=0.0, ready_stall=0.0):
        rng = self.rng

        def pauses(rate):
            while True:
                yield rate > 0 and rng.random() < rate

        write_if, read_if = self.axi.write_if, self.axi.read_if
        for channel in (write_if.aw_channel, write_if.w_channel, read_if.ar_channel):
            channel.set_pause_generator(pauses(valid_gap))
        for channel in (write_if.b_channel, read_if.r_channel):
            channel.set_pause_generator(pauses(ready_stall))

    async def write(self, addr, data, axi_id, burst=AxiBurstType.INCR, size=5, strobes=None):
        """Returns the write response, or None when a reset flushed the write."""
        data = bytes(data)
        if strobes is not None:
            key = (addr, data)
            if key in self.strobe_plans:
                raise ValueError(f"two strobed writes of the same data to {addr:#x} queued")
            self.strobe_plans[key] = list(strobes)
        result = await self.axi.write(addr, data, awid=axi_id, burst=burst, size=size)
        if result is None:
            self.flushed += 1
            self.strobe_plans.pop((addr, data), None)
            return None
        return AxiResp(result.resp)

    async def read(self, addr, length, axi_id, burst=AxiBurstType.INCR, size=5):
        """Returns (response, data), or None when a reset flushed the read."""
        result = await self.axi.read(addr, length, arid=axi_id, burst=burst, size=size)
        if result is None:
            self.flushed += 1
            return None
        return AxiResp(result.resp), bytes(result.data)

    def idle(self):
        return self.axi.idle()


# =============================================================================
# Monitor
# =============================================================================
class HostMonitor:
    """Follows every transfer on the host port in the read-only phase and
    checks it: responses in address acceptance order, read data against
    the model, write responses only after their writes took effect, no L1
    left with a stale or exclusive copy, and nothing accepted in reset."""

    def __init__(self, bench):
        self.bench = bench
        self.pins = bench.pins
        self.model = bench.model
        self.serial = 0
        self.grants = {}
        self.watchers = []
        self.writes_done = 0
        self.reads_done = 0
        self.read_beats = 0
        self.slverr_beats = 0
        self.write_errors = 0
        self.kinds = {}
        self.stall_limit = 20_000
        self.reset()

    def reset(self):
        self.writes = deque()
        self.w_open = deque()
        self.w_orphans = deque()
        self.reads = deque()
        self.last_progress = self.bench.cycle
        self.early = []
        self.opened = None

    def fail(self, message):
        self.bench.fail(f"host port: {message}")

    def idle(self):
        return not (self.writes or self.reads or self.w_orphans)

    def pending_text(self, limit=6):
        items = [str(b) for b in list(self.writes)[:limit] + list(self.reads)[:limit]]
        return "; ".join(items)

    # -------------------------------------------------------------------------
    # Listener: grants to L1s
    # -------------------------------------------------------------------------
    def granted(self, port, line, cycle):
        self.grants[(port, line)] = cycle

    # -------------------------------------------------------------------------
    # Reset
    # -------------------------------------------------------------------------
    def check_quiet(self):
        for name in HOST_READY + HOST_VALID:
            if self.pins.get(name):
                self.fail(f"{name} high in reset")

    def check_opening(self, cycle, what):
        if self.opened is None:
            self.early.append((cycle, what))

    def _note_opening(self, cycle):
        """A transfer taken before the engine ports get their first credit
        after reset is taken during the initialization sweep."""
        release = self.bench.release_cycle
        if not any(b.credit_cycles and b.credit_cycles[-1] >= release for b in self.bench.bfms):
            return
        self.opened = cycle
        for early_cycle, what in self.early:
            if early_cycle < cycle - 2:
                self.fail(f"{what} accepted at cycle {early_cycle}, before the first engine "
                          f"credit at cycle {cycle} after reset")
        self.early.clear()

    # -------------------------------------------------------------------------
    # Sample
    # -------------------------------------------------------------------------
    def sample(self, cycle):
        get = self.pins.get
        if self.opened is None:
            self._note_opening(cycle)
        if get("s_axi_awvalid") and get("s_axi_awready"):
            self._address(cycle, True)
        if get("s_axi_wvalid") and get("s_axi_wready"):
            self._write_beat(cycle)
        if get("s_axi_bvalid") and get("s_axi_bready"):
            self._response(cycle)
        if get("s_axi_arvalid") and get("s_axi_arready"):
            self._address(cycle, False)
        if get("s_axi_rvalid") and get("s_axi_rready"):
            self._read_beat(cycle)
        if self.writes or self.reads:
            if cycle - self.last_progress > self.stall_limit:
                self.fail(f"no response for {self.stall_limit} cycles; waiting: "
                          f"{self.pending_text()}")
        else:
            self.last_progress = cycle

    def _address(self, cycle, write):
        get = self.pins.get
        prefix = "s_axi_aw" if write else "s_axi_ar"
        burst = HostBurst(self.serial, write, get(prefix + "id"), get(prefix + "addr"),
                          get(prefix + "len") + 1, get(prefix + "size"), get(prefix + "burst"),
                          cycle)
        self.serial += 1
        self.check_opening(cycle, str(burst))
        if burst.burst not in (0, 1, 2):
            self.fail(f"bench sent reserved burst type in {burst}")
        kind = ("write" if write else "read", "fixed" if burst.fixed else
                ("wrap" if burst.burst == 2 else "incr"),
                "full" if burst.size == 5 else "narrow")
        self.kinds[kind] = self.kinds.get(kind, 0) + 1
        if not burst.fixed:
            for line in burst.lines:
                self.model.line_worlds(line)
                held = ("read" if not write else "write", "meets", self._holders(line))
                self.kinds[held] = self.kinds.get(held, 0) + 1
        if write:
            self.writes.append(burst)
            self.w_open.append(burst)
            while self.w_orphans and self.w_open:
                self._take_write_beat(*self.w_orphans.popleft())
        else:
            burst.read_index = 0
            self.reads.append(burst)

    def _write_beat(self, cycle):
        get = self.pins.get
        beat = (cycle, get("s_axi_wdata"), get("s_axi_wstrb"), get("s_axi_wlast"))
        self.check_opening(cycle, f"write beat {beat[1]:#x}")
        if self.w_open:
            self._take_write_beat(*beat)
        else:
            self.w_orphans.append(beat)

    def _take_write_beat(self, cycle, data, strobe, last):
        burst = self.w_open[0]
        k = len(burst.transfers)
        if last != int(k == burst.length - 1):
            self.fail(f"bench drove wlast {last} on beat {k} of {burst}")
        for op in burst.add_write_beat(data, strobe):
            self.bench.trace(op.line, f"host {burst} arrived, words {op.words:#04x}, "
                                      f"mask {op.mask:#018x}")
            self.model.host_write_arrived(op, cycle)
        if burst.complete():
            burst.last_beat_cycle = cycle
            self.w_open.popleft()

    def _response(self, cycle):
        get = self.pins.get
        bid, bresp = get("s_axi_bid"), get("s_axi_bresp")
        if not self.writes:
            self.fail(f"write response id {bid} at cycle {cycle} with no write outstanding")
        burst = self.writes[0]
        if bid != burst.axi_id:
            self.fail(f"write response id {bid} at cycle {cycle}, expected the response of "
                      f"the oldest write, {burst}")
        if not burst.complete() or burst.last_beat_cycle >= cycle:
            self.fail(f"write response of {burst} at cycle {cycle} before its last data beat")
        expected = SLVERR if burst.fixed else OKAY
        if bresp != expected:
            self.write_errors += 1
            self.fail(f"{burst} answered {self._resp(bresp)} at cycle {cycle}, expected "
                      f"{self._resp(expected)}")
        for op in burst.ops.values():
            self.bench.trace(op.line, f"host {burst} done, words {op.words:#04x}")
            self.model.host_write_done(op, cycle)
            if op.mask:
                self._check_no_copy(op.line, burst, cycle, exclusive_only=False)
        self.writes.popleft()
        burst.done_cycle = cycle
        self.writes_done += 1
        self.last_progress = cycle
        for watcher in self.watchers:
            watcher("write", burst, cycle)

    def _read_beat(self, cycle):
        get = self.pins.get
        rid, rdata, rresp, rlast = (get("s_axi_rid"), get("s_axi_rdata"), get("s_axi_rresp"),
                                    get("s_axi_rlast"))
        if not self.reads:
            self.fail(f"read data id {rid} at cycle {cycle} with no read outstanding")
        burst = self.reads[0]
        k = burst.read_index
        if rid != burst.axi_id:
            self.fail(f"read data id {rid} at cycle {cycle}, expected beat {k} of the oldest "
                      f"read, {burst}")
        if rlast != int(k == burst.length - 1):
            self.fail(f"rlast {rlast} on beat {k} of {burst} at cycle {cycle}")
        burst.transfers.append((rdata, rresp, cycle))
        burst.read_index += 1
        self.read_beats += 1
        self.slverr_beats += int(rresp == SLVERR)
        self.last_progress = cycle
        if burst.fixed:
            if rresp != SLVERR or rdata != 0:
                self.fail(f"beat {k} of {burst} answered {self._resp(rresp)} with data "
                          f"{rdata:#x}, expected SLVERR with zero")
        else:
            for line, beats in burst.read_groups():
                if beats[-1] == k:
                    self._check_read_group(burst, line, beats)
        if rlast:
            self.reads.popleft()
            burst.done_cycle = cycle
            self.reads_done += 1
            for watcher in self.watchers:
                watcher("read", burst, cycle)

    # -------------------------------------------------------------------------
    # Read data against the model
    # -------------------------------------------------------------------------
    def _check_read_group(self, burst, line, beats):
        first_cycle = burst.transfers[beats[0]][2]
        candidates = self.model.host_read_possible(line, burst.cycle, first_cycle)
        for value, poison in candidates:
            if self._group_matches(burst, beats, value, poison) is None:
                break
        else:
            value, poison = sorted(candidates)[-1]
            reason = self._group_matches(burst, beats, value, poison)
            self.fail(f"{burst} line {line:#x}: {reason} ({len(candidates)} possible "
                      f"line value(s) between cycles {burst.cycle} and {first_cycle})")
        self.bench.trace(line, f"host {burst} read, resp "
                               f"{[burst.transfers[k][1] for k in beats]}")
        self._check_no_copy(line, burst, first_cycle, exclusive_only=True)

    def _group_matches(self, burst, beats, value, poison):
        """None when the beats fit the line value, else the first difference."""
        for k in beats:
            data, resp, _ = burst.transfers[k]
            addrs = beat_bytes(burst.beats[k], burst.size)
            bad = poison & words_of(a % LINE_BYTES for a in addrs)
            expected = SLVERR if bad else OKAY
            if resp != expected:
                return (f"beat {k} answered {self._resp(resp)}, expected "
                        f"{self._resp(expected)} (poison {poison:#04x})")
            if bad:
                continue
            for addr in addrs:
                got = (data >> (8 * (addr % LANES))) & 0xFF
                want = (value >> (8 * (addr % LINE_BYTES))) & 0xFF
                if got != want:
                    return f"beat {k} byte {addr:#x} is {got:#04x}, expected {want:#04x}"
        return None

    # -------------------------------------------------------------------------
    # L1 copies left behind by a host operation
    # -------------------------------------------------------------------------
    def _check_no_copy(self, line, burst, cycle, exclusive_only):
        for bfm in self.bench.bfms:
            state = bfm.state(line)
            granted = self.grants.get((bfm.port, line))
            if granted is None or granted >= burst.cycle:
                continue
            if exclusive_only and state in (E, M):
                self.fail(f"port {bfm.port} still holds line {line:#x} in "
                          f"{STATE_NAMES[state]} (granted at cycle {granted}) after {burst} "
                          f"read it at cycle {cycle}, so it was not downgraded")
            if not exclusive_only and state != 0:
                self.fail(f"port {bfm.port} still holds line {line:#x} in "
                          f"{STATE_NAMES[state]} (granted at cycle {granted}) after {burst} "
                          f"wrote it, answered at cycle {cycle}")

    def _holders(self, line):
        states = set(self.model.holders(line).values())
        if M in states:
            return "modified"
        if E in states:
            return "exclusive"
        return "shared" if states else "none"

    @staticmethod
    def _resp(resp):
        return {0: "OKAY", 1: "EXOKAY", 2: "SLVERR", 3: "DECERR"}.get(resp, str(resp))

