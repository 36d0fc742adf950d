# -----------------------------------------------------------------------------
# pin_check.py : pin outcomes and pinned-line invariants at the ports
# -----------------------------------------------------------------------------

import os

from model import registers as regs
from model.coherent import E, S, STATE_NAMES
from model.hash_table import OP_ATOMIC, OP_DELETE, OP_INSERT, OP_PROBE, OP_UPSERT_ADD, RES_HIT
from model.pin_table import PIN_NONE, PIN_PINNED, PIN_STATUS_NAMES, PinModel

from . import coverage
from .l1_bfm import OP_READ_SHARED, OP_READ_UNIQUE, OP_UPGRADE, SNP_INVALIDATE, PinOp

OP_PIN = 9
OP_UNPIN = 10
HASH_UPDATES = (OP_INSERT, OP_UPSERT_ADD, OP_DELETE)


class PinChecker:
    """Follows every request in acceptance order through the pin model and
    judges the pin outcome of its response. A line is taken as resident and
    pinned from the first response that pinned it until the UNPIN that
    removes its last reference is accepted; in that time the memory must not
    read it or write it back, and no L1 copy of it may be invalidated unless
    an open request explains the Invalidate.

    probe_line(op) gives the line of the bucket that holds a Probe's key, or
    None when the key is absent; a Probe with the pin flag fails the test
    when it is not given."""

    def __init__(self, bench, probe_line=None):
        self.bench = bench
        self.params = bench.params
        self.registers = regs.RegisterFile(bench.params)
        self.model = PinModel(bench.params, self.registers.quota)
        self.probe_line = probe_line
        self.resident = set()
        self.open_updates = 0
        self.errors_expected = {regs.UNPIN_UNPINNED: [], regs.QUOTA_UNDERFLOW: []}
        self.latencies = []
        self.allow_writes = False
        self.pinned_reads = 0
        self.explained_invalidates = 0
        self.tracing = bool(os.environ.get("IVTB_PIN_TRACE"))
        bench.observers.append(self)
        for master in bench.masters:
            master.watchers.append(self.memory_event)

    def fail(self, message):
        self.bench.fail(message)

    # -------------------------------------------------------------------------
    # Acceptance: the model moves in acceptance order
    # -------------------------------------------------------------------------
    def request_accepted(self, bfm, request, cycle):
        op, port, model = request.op, bfm.port, self.model
        request.pin_expect = None
        request.pinned_before = False
        if request.opcode in HASH_UPDATES:
            self.open_updates += 1
        if request.opcode == OP_PIN:
            request.pin_expect = model.pin(port, request.line)
            request.pin_epoch = model.epoch(request.line)
        elif request.opcode == OP_UNPIN:
            request.pin_expect = model.unpin(port, request.line)
            if request.pin_expect.error:
                self.errors_expected[request.pin_expect.error].append(
                    (port, request.line, request.id))
            if not model.pinned(request.line):
                self.resident.discard(request.line)
        elif request.opcode in (OP_READ_SHARED, OP_READ_UNIQUE) and op.pin:
            request.pin_expect = model.pin_flag(port, request.line)
            request.pin_epoch = model.epoch(request.line)
        elif request.opcode == OP_PROBE and getattr(op, "pin", 0):
            if self.probe_line is None:
                self.fail(f"port {port} Probe with the pin flag: the test gives no line "
                          f"for its key")
            line = self.probe_line(op)
            request.pin_line = line
            if line is not None:
                request.pin_expect = model.pin_flag(port, line)
                request.pin_epoch = model.epoch(line)
        if request.line is not None:
            request.pinned_before = model.pinned(request.line)
            request.pin_epoch_before = model.epoch(request.line)
        if self.tracing and request.pin_expect is not None:
            line = getattr(request, "pin_line", request.line)
            self.bench.info(f"pin model: port {port} {op} id {request.id} accepted {cycle}: "
                            f"{request.pin_expect}; line count {model.count(line)}, engine "
                            f"count {model.engine_count(model.bank_of(line), port)}, set pins "
                            f"{model.set_pins(line)}")

    # -------------------------------------------------------------------------
    # Responses
    # -------------------------------------------------------------------------
    def request_done(self, bfm, request, cycle):
        if request.opcode in HASH_UPDATES:
            self.open_updates -= 1
        expect = getattr(request, "pin_expect", None)
        name = f"port {bfm.port} {request.op} id {request.id} (accepted {request.accept_cycle})"
        if request.opcode in (OP_PIN, OP_UNPIN):
            self._judge_pin_op(name, request, expect, cycle)
        elif request.opcode in (OP_READ_SHARED, OP_READ_UNIQUE) and request.op.pin:
            self._judge_status(name, request, expect.status, cycle)
            if request.pin_status == PIN_PINNED:
                self._now_resident(request.line, request.pin_epoch)
        elif request.opcode == OP_PROBE and getattr(request.op, "pin", 0):
            line = request.pin_line
            if line is None:
                self._judge_status(name, request, PIN_NONE, cycle)
            elif request.response.result != RES_HIT:
                self.fail(f"{name}: model has the key in line {line:#x}, but the Probe "
                          f"answered {request.response}")
            else:
                self._judge_status(name, request, expect.status, cycle)
                if request.pin_status == PIN_PINNED:
                    self._now_resident(line, request.pin_epoch)
        if request.opcode == OP_READ_SHARED:
            self._judge_shared(name, request, cycle)
        if request.line is not None and request.pinned_before \
                and request.opcode in (OP_READ_SHARED, OP_READ_UNIQUE, OP_PROBE, OP_ATOMIC):
            self.latencies.append((request.done_cycle - request.accept_cycle, name))

    def _judge_pin_op(self, name, request, expect, cycle):
        seen = (request.result, request.pin_status)
        wanted = (expect.result, expect.status)
        if seen != wanted:
            self.fail(f"{name} answered result {request.result} status "
                      f"{PIN_STATUS_NAMES[request.pin_status]} at cycle {cycle}, expected "
                      f"{expect}")
        if request.beats[0] != 0:
            self.fail(f"{name} answered data {request.beats[0]:#x}, expected zero")
        if seen == wanted and self.bench.coverage_on:
            if expect.cause:
                coverage.sample_refusal(f"PIN:{expect.cause}")
            if expect.error:
                coverage.sample_refusal(f"UNPIN:{coverage.ERROR_CODES[expect.error - 1]}")
        if request.opcode == OP_PIN and expect.status == PIN_PINNED:
            self._now_resident(request.line, request.pin_epoch)

    def _judge_status(self, name, request, status, cycle):
        expect = getattr(request, "pin_expect", None)
        if request.pin_status == status and expect is not None and expect.cause \
                and self.bench.coverage_on:
            coverage.sample_refusal(f"pin flag:{expect.cause}")
        if request.pin_status != status:
            expect = getattr(request, "pin_expect", None)
            cause = f" ({expect.cause})" if expect is not None and expect.cause else ""
            self.fail(f"{name} answered pin status {PIN_STATUS_NAMES[request.pin_status]} at "
                      f"cycle {cycle}, expected {PIN_STATUS_NAMES[status]}{cause}")

    def _judge_shared(self, name, request, cycle):
        """A ReadShared of a line pinned when it is served is granted S, and
        one whose own pin flag pinned the line too."""
        pinned = request.pinned_before
        own = request.op.pin and request.pin_status == PIN_PINNED
        if (pinned or own) and request.state != S:
            why = "its pin flag pinned the line" if own else "the line was pinned"
            self.fail(f"{name} granted {STATE_NAMES[request.state]} at cycle {cycle}, but "
                      f"{why}: a ReadShared of a pinned line is granted S")
        if request.state not in (S, E):
            self.fail(f"{name} granted {STATE_NAMES[request.state]}")

    def _now_resident(self, line, epoch):
        if self.model.pinned(line) and self.model.epoch(line) == epoch:
            self.resident.add(line)

    # -------------------------------------------------------------------------
    # Invariants
    # -------------------------------------------------------------------------
    def memory_event(self, kind, master, line, cycle):
        if line not in self.resident:
            return
        if kind == "read":
            self.fail(f"pinned line {line:#x} read from memory at cycle {cycle} (count "
                      f"{self.model.count(line)}): it left the cache")
        if kind == "write" and not self.allow_writes:
            self.fail(f"pinned line {line:#x} written back at cycle {cycle} (count "
                      f"{self.model.count(line)}) with no clean running: it was evicted")

    def snoop_received(self, bfm, kind, line, cycle):
        if kind != SNP_INVALIDATE or line not in self.resident:
            return
        if self.open_updates:
            self.explained_invalidates += 1
            return
        for request in self.bench.open_by_line.get(line, ()):
            other = request not in bfm.outstanding.values()
            if request.opcode == OP_ATOMIC or (other and request.opcode in
                                               (OP_READ_UNIQUE, OP_UPGRADE)):
                self.explained_invalidates += 1
                return
        self.fail(f"port {bfm.port} got an Invalidate of pinned line {line:#x} at cycle "
                  f"{cycle} with no request open that takes the line: a back-invalidation")

    def reset(self):
        """Block reset: every pin, quota and error counter is lost."""
        self.model.reset()
        self.registers.reset()
        self.resident.clear()
        self.open_updates = 0
        for events in self.errors_expected.values():
            events.clear()

    # -------------------------------------------------------------------------
    # Quotas and the end of a test
    # -------------------------------------------------------------------------
    async def write_quota(self, apb, port, value):
        await apb.write(regs.quota(port), value)
        self.registers.write(regs.quota(port), value)

    async def send(self, port, kind, line, wait=True, limit=20_000, addr_low=0):
        op = PinOp(kind, line, addr_low=addr_low)
        self.bench.bfms[port].enqueue(op)
        if wait:
            await self.wait(op, limit)
        return op

    async def wait(self, op, limit=20_000):
        await self.bench.wait_until(lambda: op.request is not None
                                    and op.request.done_cycle is not None,
                                    limit, f"response to {op}")

    async def release_all(self):
        """Removes every reference the model holds, one UNPIN at a time: the
        last one of each line answers OK, and one more answers ERROR."""
        model = self.model
        lines = model.pinned_lines()
        for line in lines:
            for port, target in model.release_plan(line):
                await self.send(port, "UNPIN", target)
            if model.pinned(line):
                self.fail(f"line {line:#x} still holds {model.count(line)} references")
            await self.send(line % self.params.ports, "UNPIN", line)
        model.check_totals()
        if model.counts or model.engine:
            self.fail(f"references left after the release: {model.counts}")
        return len(lines)

    async def check_error_counts(self, apb):
        for code, events in self.errors_expected.items():
            value = await apb.read(regs.err_count(code))
            if value != len(events):
                self.fail(f"ERR_COUNT({code}) reads {value}, expected {len(events)} UNPIN "
                          f"errors of that code")

    def worst_latency(self):
        return max(self.latencies, default=(None, None))
