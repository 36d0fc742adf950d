# -----------------------------------------------------------------------------
# test_pin_check.py : the pin checker rejects wrong runs
# -----------------------------------------------------------------------------

import pytest

from env.l1_bfm import HashOp, L1Op, PinOp, Request
from env.pin_check import PinChecker
from model import registers as regs
from model.coherent import E, S
from model.hash_table import OP_PROBE, RES_ERROR, RES_HIT, RES_OK, RES_PIN_REFUSED, Response
from model.pin_table import PIN_NONE, PIN_PINNED, PIN_REFUSED
from model.test_pin_table import Params


class Failure(AssertionError):
    pass


class Master:
    def __init__(self):
        self.watchers = []


class Port:
    def __init__(self, port):
        self.port = port
        self.outstanding = {}


class Bench:
    def __init__(self):
        self.params = Params()
        self.observers = []
        self.masters = [Master(), Master()]
        self.open_by_line = {}
        self.bfms = [Port(p) for p in range(self.params.ports)]
        self.cycle = 0
        self.coverage_on = False

    def fail(self, message):
        raise Failure(message)


class Run:
    """Drives the checker as the bench would: acceptance, then a response."""

    def __init__(self, quota=4, probe_line=None):
        self.bench = Bench()
        self.checker = PinChecker(self.bench, probe_line)
        for port in range(self.bench.params.ports):
            self.checker.registers.write(regs.quota(port), quota)
        self.cycle = 0
        self.next_id = 0

    def accept(self, port, op, opcode):
        self.cycle += 1
        self.next_id += 1
        request = Request(op, opcode, self.next_id % 32, op.line, self.cycle)
        op.request = request
        bfm = self.bench.bfms[port]
        bfm.outstanding[request.id] = request
        if request.line is not None:
            self.bench.open_by_line.setdefault(request.line, set()).add(request)
        self.checker.request_accepted(bfm, request, self.cycle)
        return request

    def answer(self, port, request, result=RES_OK, status=PIN_NONE, state=0, data=0,
               response=None):
        self.cycle += 1
        request.result, request.pin_status, request.state = result, status, state
        request.beats = [data]
        request.first_beat_cycle = request.done_cycle = self.cycle
        request.response = response
        bfm = self.bench.bfms[port]
        del bfm.outstanding[request.id]
        if request.line is not None:
            self.bench.open_by_line[request.line].discard(request)
        self.checker.request_done(bfm, request, self.cycle)

    def pin(self, port, line, result=RES_OK, status=PIN_PINNED):
        self.answer(port, self.accept(port, PinOp("PIN", line), 9), result, status)

    def unpin(self, port, line, result=RES_OK):
        self.answer(port, self.accept(port, PinOp("UNPIN", line), 10), result)


LINE = 0x40


def test_right_answers_pass():
    run = Run()
    run.pin(0, LINE)
    run.pin(1, LINE)
    run.unpin(2, LINE, RES_ERROR)
    run.unpin(0, LINE)
    run.unpin(0, LINE, RES_ERROR)
    run.unpin(1, LINE)
    run.unpin(1, LINE, RES_ERROR)
    assert not run.checker.model.pinned(LINE)
    assert [len(v) for v in run.checker.errors_expected.values()] == [1, 2]


def test_wrong_pin_result_fails():
    run = Run()
    with pytest.raises(Failure):
        run.pin(0, LINE, RES_ERROR, PIN_NONE)
    run = Run(quota=0)
    with pytest.raises(Failure):
        run.pin(0, LINE)
    run = Run(quota=0)
    run.pin(0, LINE, RES_PIN_REFUSED, PIN_REFUSED)


def test_unpin_of_an_unpinned_line_must_be_an_error():
    run = Run()
    with pytest.raises(Failure):
        run.unpin(0, LINE)


def test_nonzero_data_on_pin_fails():
    run = Run()
    request = run.accept(0, PinOp("PIN", LINE), 9)
    with pytest.raises(Failure):
        run.answer(0, request, RES_OK, PIN_PINNED, data=1)


def test_memory_read_of_a_pinned_line_fails():
    run = Run()
    run.pin(0, LINE)
    for watcher in run.bench.masters[0].watchers:
        watcher("read", 0, LINE + 2, 10)
    with pytest.raises(Failure):
        for watcher in run.bench.masters[1].watchers:
            watcher("read", 1, LINE, 10)


def test_read_before_the_pin_response_passes_and_after_the_last_unpin():
    run = Run()
    request = run.accept(0, PinOp("PIN", LINE), 9)
    run.checker.memory_event("read", 0, LINE, 5)
    run.answer(0, request, RES_OK, PIN_PINNED)
    run.unpin(0, LINE)
    run.checker.memory_event("read", 0, LINE, 50)
    run.checker.memory_event("write", 0, LINE, 51)


def test_write_back_of_a_pinned_line_fails():
    run = Run()
    run.pin(0, LINE)
    with pytest.raises(Failure):
        run.checker.memory_event("write", 0, LINE, 20)


def test_invalidate_needs_an_open_request_of_another_port():
    run = Run()
    run.pin(0, LINE)
    unique = run.accept(2, L1Op("RU", LINE), 1)
    run.checker.snoop_received(run.bench.bfms[1], 0, LINE, run.cycle)
    run.checker.snoop_received(run.bench.bfms[1], 1, LINE, run.cycle)
    run.answer(2, unique, state=E)
    with pytest.raises(Failure):
        run.checker.snoop_received(run.bench.bfms[1], 0, LINE, run.cycle)


def test_pinned_read_shared_must_be_granted_s():
    run = Run()
    run.pin(0, LINE)
    read = run.accept(1, L1Op("RS", LINE), 0)
    with pytest.raises(Failure):
        run.answer(1, read, state=E)
    run = Run()
    read = run.accept(1, L1Op("RS", LINE, pin=1), 0)
    with pytest.raises(Failure):
        run.answer(1, read, status=PIN_PINNED, state=E)
    run = Run(quota=0)
    read = run.accept(1, L1Op("RS", LINE, pin=1), 0)
    run.answer(1, read, status=PIN_REFUSED, state=E)


def test_pin_flag_status_is_judged():
    run = Run(quota=1)
    read = run.accept(1, L1Op("RU", LINE, pin=1), 1)
    with pytest.raises(Failure):
        run.answer(1, read, status=PIN_NONE, state=E)


def test_probe_pins_the_bucket_holding_the_key():
    lines = {0x11: 0x80, 0x22: None}
    run = Run(probe_line=lambda op: lines[op.key])
    hit = run.accept(0, HashOp(OP_PROBE, key=0x11, pin=1), OP_PROBE)
    run.answer(0, hit, RES_HIT, PIN_PINNED, response=Response(RES_HIT, 5, 1))
    assert run.checker.model.count(0x80) == 1
    miss = run.accept(0, HashOp(OP_PROBE, key=0x22, pin=1), OP_PROBE)
    with pytest.raises(Failure):
        run.answer(0, miss, 2, PIN_PINNED, response=Response(2))
    run = Run(probe_line=lambda op: lines[op.key])
    hit = run.accept(0, HashOp(OP_PROBE, key=0x11, pin=1), OP_PROBE)
    with pytest.raises(Failure):
        run.answer(0, hit, 2, PIN_NONE, response=Response(2))


def test_probe_with_the_flag_needs_a_line_from_the_test():
    run = Run()
    with pytest.raises(Failure):
        run.accept(0, HashOp(OP_PROBE, key=1, pin=1), OP_PROBE)


def test_read_shared_unpinned_may_be_e():
    run = Run()
    read = run.accept(1, L1Op("RS", LINE), 0)
    run.answer(1, read, state=E)
    read = run.accept(2, L1Op("RS", LINE), 0)
    run.answer(2, read, state=S)
