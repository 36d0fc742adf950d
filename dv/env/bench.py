# -----------------------------------------------------------------------------
# bench.py : cycle loop, scoreboard and watchdog of the top-level bench
# -----------------------------------------------------------------------------

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from builds import BUILDS
from model.coherent import I, CardMemory, CoherentModel, E, M, STATE_NAMES
from model.hash_table import RES_ERROR, RESULT_NAMES
from model.registers import REQ_CREDITS
from model.host import HostCoherentModel

from . import coverage
from .axi_memory import AxiMemory, AxiMemoryConfig
from .host_agent import HostMaster, HostMonitor
from .l1_bfm import OP_NAMES, SNP_NAMES, BfmConfig, L1Bfm
from .pins import HdlPins

COHERENT_OPCODES = range(5)
HASH_OPCODES = range(5, 9)
OP_ATOMIC = 11
ATOMIC_OPS = 10


class BuildParams:
    NAMES = ("NUM_PORTS", "NUM_BANKS", "NUM_WAYS", "NUM_MSHRS", "NUM_SETS")

    def __init__(self, ports=16, banks=8, ways=16, mshrs=16, sets=256):
        self.ports, self.banks, self.ways, self.mshrs, self.sets = ports, banks, ways, mshrs, sets

    @classmethod
    def from_env(cls):
        """IVTB_BUILD names each parameter (NUM_PORTS=4,...); without it the
        default build of the build table is taken."""
        text = os.environ.get("IVTB_BUILD")
        if text:
            values = dict(item.split("=") for item in text.split(","))
            values = {name: int(value) for name, value in values.items()}
        else:
            values = BUILDS["default"]
        missing = [name for name in cls.NAMES if name not in values]
        if missing:
            raise ValueError(f"build parameters {', '.join(missing)} not given")
        return cls(*[values[name] for name in cls.NAMES])

    @property
    def bank_bits(self):
        return self.banks.bit_length() - 1

    def bank_of(self, line):
        return line & (self.banks - 1)

    def set_of(self, line):
        return (line >> self.bank_bits) & (self.sets - 1)

    def line_at(self, bank, set_index, tag):
        return (((tag * self.sets) + set_index) << self.bank_bits) | bank

    def __str__(self):
        return (f"{self.ports} ports, {self.banks} banks, {self.ways} ways, "
                f"{self.mshrs} MSHRs, {self.sets} sets")


class BenchError(AssertionError):
    pass


class L2Bench:
    """Runs every agent once per clock: drive after the rising edge, sample in
    the read-only phase, so a handshake seen there completes at the next edge.
    The first check that fails ends the test."""

    def __init__(self, dut, params, seed, pins=None, log=None, host=False):
        self.dut = dut
        self.params = params
        self.seed = seed
        self.log = log
        self.rng = random.Random(seed)
        self.errors = []
        self.memory = CardMemory()
        model_class = HostCoherentModel if host else CoherentModel
        self.model = model_class(params.ports, self.memory)
        self.bfms = [L1Bfm(p, self.model, BfmConfig(), random.Random(self.rng.getrandbits(32)),
                           self.fail, listener=self) for p in range(params.ports)]
        self.mem_config = AxiMemoryConfig()
        self.masters = [AxiMemory(m, self.memory, params.banks, params.mshrs, self.mem_config,
                                  random.Random(self.rng.getrandbits(32)), self.fail, dut)
                        for m in range(2)]
        for master in self.masters:
            master.watchers.append(self._memory_event)
        self.pins = pins if pins is not None else HdlPins(dut, params.ports, self.fail)
        self.cycle = 0
        self.rst_n = 0
        self.in_reset = True
        self.max_cycles = 200_000
        self.stall_limit = 20_000
        self.last_progress = 0
        self.cycle_hooks = []
        self.observers = []
        self.open_by_line = {}
        self.back_invalidations = 0
        self.coverage_on = True
        self.trace_lines = {int(v, 16) for v in os.environ.get("IVTB_TRACE", "").split(",") if v}
        self.ports_out = [dict() for _ in range(params.ports)]
        self.masters_out = [dict() for _ in range(2)]
        self.running = False
        self.credit_deadline = None
        self.release_cycle = 0
        self.reset_cycle = 0
        self.irq = 0
        self.irq_allowed = False
        self.host = None
        self.host_monitor = None
        if host:
            self.host = HostMaster(dut, random.Random(self.rng.getrandbits(32)))
            self.host_monitor = HostMonitor(self)

    # -------------------------------------------------------------------------
    # Errors
    # -------------------------------------------------------------------------
    def fail(self, message):
        text = f"cycle {self.cycle}: {message}"
        self.errors.append(text)
        if self.log:
            self.log.error(text)
        raise BenchError(text)

    def info(self, message):
        if self.log:
            self.log.info(message)

    # -------------------------------------------------------------------------
    # Configuration
    # -------------------------------------------------------------------------
    def configure_bfms(self, **settings):
        for bfm in self.bfms:
            for key, value in settings.items():
                setattr(bfm.config, key, value)

    def configure_memory(self, **settings):
        for key, value in settings.items():
            setattr(self.mem_config, key, value)

    # -------------------------------------------------------------------------
    # Clock, reset and the cycle loop
    # -------------------------------------------------------------------------
    def start(self, period_ns=2):
        cocotb.start_soon(Clock(self.dut.clk, period_ns, unit="ns").start())
        self.pins.write_idle_host(axi=self.host is None)
        self.running = True
        return cocotb.start_soon(self._loop())

    def assert_reset(self):
        self.reset_cycle = self.cycle
        self.rst_n = 0
        self.in_reset = True
        self.pins.check_known = False
        for bfm in self.bfms:
            bfm.reset()
        for master in self.masters:
            master.reset()
        self.model.reset()
        self.open_by_line.clear()
        if self.host_monitor is not None:
            self.host_monitor.reset()

    def release_reset(self):
        self.rst_n = 1
        self.in_reset = False
        for master in self.masters:
            master.release()
        if self.host is not None:
            self.host.release()
        self.last_progress = self.cycle
        self.release_cycle = self.cycle
        self.credit_deadline = self.cycle + self.params.sets + 17

    async def reset(self, cycles=16):
        self.assert_reset()
        await self.cycles(cycles)
        self.release_reset()

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def wait_until(self, predicate, limit=None, what="condition"):
        start = self.cycle
        while not predicate():
            await RisingEdge(self.dut.clk)
            if limit is not None and self.cycle - start > limit:
                self.fail(f"{what} not reached within {limit} cycles")

    async def wait_credits_home(self, slack=40, what="first credits"):
        """Waits until every port holds all its request credits, as after the
        first credits of a reset, for at most NUM_SETS + slack cycles."""
        await self.wait_until(lambda: all(b.credits == REQ_CREDITS for b in self.bfms),
                              self.params.sets + slack, what)

    async def _loop(self):
        clk = self.dut.clk
        while self.running:
            await RisingEdge(clk)
            self.cycle += 1
            self._drive()
            await ReadOnly()
            self._sample()

    def _drive(self):
        cycle, in_reset = self.cycle, self.in_reset
        self.model.now = cycle
        ports = [bfm.drive(cycle, in_reset) for bfm in self.bfms]
        self.pins.write(self.rst_n, ports)

    def _sample(self):
        cycle = self.cycle
        irq = self.pins.read(self.ports_out, self.masters_out)
        self.irq = irq
        if self.in_reset:
            self._check_quiet_in_reset()
            return
        self.pins.check_known = True
        if irq and not self.irq_allowed:
            self.fail("irq raised")
        for bfm, out in zip(self.bfms, self.ports_out):
            if self.coverage_on:
                self._sample_response(bfm, out)
            bfm.sample(cycle, out)
        for master, out in zip(self.masters, self.masters_out):
            master.sample(cycle, out)
        if self.host_monitor is not None:
            self.host_monitor.sample(cycle)
        if self.coverage_on:
            self._sample_backpressure()
        if self.credit_deadline is not None and cycle >= self.credit_deadline:
            late = [b.port for b in self.bfms if not b.credit_cycles
                    or b.credit_cycles[-1] < self.release_cycle]
            if late:
                self.fail(f"ports {late} returned no credit within NUM_SETS + 16 cycles "
                          f"of reset release")
            self.credit_deadline = None
        for hook in self.cycle_hooks:
            hook(cycle)
        if cycle > self.max_cycles:
            self.fail(f"watchdog: test ran past {self.max_cycles} cycles")
        if any(bfm.outstanding for bfm in self.bfms):
            if cycle - self.last_progress > self.stall_limit:
                self.fail("watchdog: no response for "
                          f"{self.stall_limit} cycles; waiting: {self.pending_text()}")
        else:
            self.last_progress = cycle

    def _check_quiet_in_reset(self):
        # the internal reset follows rst_n through the synchronizer and fan-out
        if self.cycle - self.reset_cycle < 4:
            return
        for port, out in enumerate(self.ports_out):
            active = [f for f in ("req_credit", "rsp_valid", "snp_valid", "snpr_ready")
                      if out.get(f)]
            if active:
                self.fail(f"port {port} raises {', '.join(active)} in reset")
        for index, out in enumerate(self.masters_out):
            active = [f for f in ("arvalid", "awvalid", "wvalid") if out.get(f)]
            if active:
                self.fail(f"memory master {index} raises {', '.join(active)} in reset")
        if self.host_monitor is not None:
            self.host_monitor.check_quiet()

    def _sample_backpressure(self):
        for bfm, out in zip(self.bfms, self.ports_out):
            drv = bfm.drive_values
            if out["rsp_valid"] and not drv["rsp_ready"]:
                coverage.sample_backpressure("rsp_stall")
            if out["snp_valid"] and not drv["snp_ready"]:
                coverage.sample_backpressure("snp_stall")
            if drv["snpr_valid"] and not out["snpr_ready"]:
                coverage.sample_backpressure("snpr_stall")
            if bfm.queue and bfm.credits == 0:
                coverage.sample_backpressure("credit_wait")
        for master, out in zip(self.masters, self.masters_out):
            drv = master.drive_values
            for valid, ready, name in (("arvalid", "arready", "ar_stall"),
                                       ("awvalid", "awready", "aw_stall"),
                                       ("wvalid", "wready", "w_stall")):
                if out[valid] and not drv[ready]:
                    coverage.sample_backpressure(name)
            if drv["rvalid"] and not out["rready"]:
                coverage.sample_backpressure("r_stall")
            if drv["bvalid"] and not out["bready"]:
                coverage.sample_backpressure("b_stall")

    def _sample_response(self, bfm, out):
        """Opcode and result of every last response beat, read before the
        port model retires the request."""
        if not (bfm.drive_values["rsp_ready"] and out["rsp_valid"] and out["rsp_last"]):
            return
        opcode, result = out["rsp_opcode"], out["rsp_result"]
        request = bfm.outstanding.get(out["rsp_id"])
        if request is None:
            request = getattr(bfm, "raw_outstanding", {}).get(out["rsp_id"])
        fields = getattr(request, "op", None) or request
        if opcode > OP_ATOMIC:
            coverage.sample_response("unknown:ERROR" if result == RES_ERROR
                                     else f"unknown:{result}")
            if result == RES_ERROR:
                coverage.sample_refusal("port:BAD_OPCODE")
            return
        name = OP_NAMES[opcode]
        if opcode in COHERENT_OPCODES:
            if opcode == 2:
                with_data = bfm.rsp_current is not None
                grant = f"{STATE_NAMES[out['rsp_state']]}_with{'' if with_data else 'out'}_data"
            elif opcode in (0, 1):
                grant = STATE_NAMES[out["rsp_state"]]
            else:
                grant = RESULT_NAMES[result] if result < len(RESULT_NAMES) else str(result)
            coverage.sample_response(f"{name}:{grant}")
            return
        coverage.sample_response(f"{name}:"
                                 + (RESULT_NAMES[result] if result < len(RESULT_NAMES)
                                    else str(result)))
        if result != RES_ERROR or fields is None:
            return
        if opcode == OP_ATOMIC:
            if getattr(fields, "atomic_op", 0) >= ATOMIC_OPS:
                coverage.sample_refusal("port:BAD_ATOMIC_OP")
            elif getattr(fields, "addr", 0) & 7:
                coverage.sample_refusal("port:MISALIGNED")
        elif opcode in HASH_OPCODES:
            coverage.sample_refusal("port:TABLE_DISABLED")

    # -------------------------------------------------------------------------
    # Listener: request and snoop events from the L1 models
    # -------------------------------------------------------------------------
    def trace(self, line, text):
        if line in self.trace_lines:
            self.info(f"trace {line:#x} cycle {self.cycle}: {text}")

    def request_accepted(self, bfm, request, cycle):
        self.trace(request.line, f"port {bfm.port} {OP_NAMES[request.opcode]} id {request.id} "
                                 f"accepted, others hold {request.held_before}")
        request.miss = False
        request.snooped = False
        self.open_by_line.setdefault(request.line, set()).add(request)
        for observer in self.observers:
            observer.request_accepted(bfm, request, cycle)

    def request_done(self, bfm, request, cycle):
        self.trace(request.line, f"port {bfm.port} {OP_NAMES[request.opcode]} id {request.id} "
                                 f"done, state {STATE_NAMES[request.state]}, "
                                 f"beats {len(request.beats)}, poison {request.poison:#x}")
        self.last_progress = cycle
        if self.host_monitor is not None and request.opcode in (0, 1, 2):
            self.host_monitor.granted(bfm.port, request.line, cycle)
        requests = self.open_by_line.get(request.line)
        if requests is not None:
            requests.discard(request)
            if not requests:
                del self.open_by_line[request.line]
        for observer in self.observers:
            observer.request_done(bfm, request, cycle)
        if not self.coverage_on or request.opcode not in COHERENT_OPCODES:
            return
        name = OP_NAMES[request.opcode]
        if name in coverage.COHERENT_OPS:
            coverage.sample_request(name, "miss" if request.miss else "hit",
                                    self._directory_bin(request.held_before))
            if request.poison:
                coverage.sample_poison(name, "miss" if request.miss else "hit")
        else:
            coverage.sample_release(name, request.snooped)
        if name == "Upgrade" and request.with_data:
            coverage.sample_race("upgrade_non_sharer")
        if name == "Evict" and request.snooped:
            coverage.sample_race("evict_against_snoop")

    @staticmethod
    def _directory_bin(holders):
        if not holders:
            return "none"
        states = set(holders.values())
        if M in states:
            return "owner_dirty"
        if E in states:
            return "owner_clean"
        return "shared"

    def snoop_received(self, bfm, kind, line, cycle):
        self.trace(line, f"port {bfm.port} takes {SNP_NAMES[kind]}")
        for observer in self.observers:
            observer.snoop_received(bfm, kind, line, cycle)
        for request in self.open_by_line.get(line, ()):
            if request.line == line and bfm.outstanding.get(request.id) is request:
                request.snooped = True

    def snoop_answered(self, bfm, kind, line, held, from_wb, cycle):
        self.trace(line, f"port {bfm.port} answers {SNP_NAMES[kind]} with "
                         f"{STATE_NAMES[held]}{' from its write-back buffer' if from_wb else ''}")
        requesters = [r for r in self.open_by_line.get(line, ())
                      if r.opcode in (0, 1, 2) and r not in bfm.outstanding.values()]
        cause = "request" if requesters else "eviction"
        if cause == "eviction" and held != I:
            self.back_invalidations += 1
        if not self.coverage_on:
            return
        coverage.sample_snoop(SNP_NAMES[kind], "M_wb" if from_wb else STATE_NAMES[held], cause)
        if from_wb:
            coverage.sample_race(f"write_back_race_{SNP_NAMES[kind].lower()}")
        elif held == I:
            reads = [r for r in bfm.outstanding.values() if r.line == line and r.opcode in (0, 1)]
            if reads:
                coverage.sample_race("snoop_ahead_of_read")
            elif line in bfm.dropped_lines:
                coverage.sample_race(f"silent_drop_{SNP_NAMES[kind].lower()}")

    def _memory_event(self, kind, master, line, cycle):
        self.trace(line, f"memory master {master} {kind}")
        if kind == "read" and self.host_monitor is not None:
            self.model.memory_fill(line)
        if kind == "read":
            requests = self.open_by_line.get(line, ())
            for request in requests:
                request.miss = True
            readers = sum(1 for r in requests if r.opcode in (0, 1, 2))
            if self.coverage_on and readers >= 2:
                coverage.sample_merge(readers)
            if self.coverage_on and self.memory.read_fails(line):
                coverage.sample_memory_error("read_error")

    # -------------------------------------------------------------------------
    # End of test
    # -------------------------------------------------------------------------
    def idle(self):
        host = self.host is None or (self.host.idle() and self.host_monitor.idle())
        return host and all(b.idle() for b in self.bfms) and all(m.idle() for m in self.masters)

    async def drain(self, limit=20_000):
        for bfm in self.bfms:
            if bfm.traffic is not None:
                bfm.traffic.remaining = 0
        await self.wait_until(self.idle, limit, "drain (every request answered)")

    def pending_text(self, limit=8):
        items = []
        for bfm in self.bfms:
            for request in bfm.outstanding.values():
                where = "" if request.line is None else f" {request.line:#x}"
                items.append(f"port {bfm.port} id {request.id} {OP_NAMES[request.opcode]}"
                             f"{where} since {request.accept_cycle}")
        return "; ".join(items[:limit]) + (f" and {len(items) - limit} more"
                                           if len(items) > limit else "")

    def final_checks(self):
        for bfm in self.bfms:
            if bfm.outstanding:
                self.fail(f"requests lost: {self.pending_text()}")
        for master in self.masters:
            if not master.idle():
                self.fail(f"memory master {master.index} has transfers left")
        if self.host_monitor is not None and not self.host_monitor.idle():
            self.fail(f"host bursts left: {self.host_monitor.pending_text()}")
        if self.mem_config.write_error_rate and self.coverage_on:
            if any(m.write_errors for m in self.masters):
                coverage.sample_memory_error("write_error")
