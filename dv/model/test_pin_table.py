# -----------------------------------------------------------------------------
# test_pin_table.py : unit tests of the pin model
# -----------------------------------------------------------------------------

import pytest

from model import registers as regs
from model.hash_table import RES_ERROR, RES_OK, RES_PIN_REFUSED
from model.pin_table import (COUNT_MAX, PIN_PINNED, PIN_REFUSED, QUOTA, SATURATED, SET_LIMIT,
                             TABLE_ENTRIES, TABLE_FULL, PinError, PinModel)


class Params:
    def __init__(self, ports=4, banks=2, ways=8, sets=16):
        self.ports, self.banks, self.ways, self.sets = ports, banks, ways, sets
        self.mshrs = 4
        self.bank_bits = banks.bit_length() - 1

    def bank_of(self, line):
        return line & (self.banks - 1)

    def set_of(self, line):
        return (line >> self.bank_bits) & (self.sets - 1)

    def line_at(self, bank, set_index, tag):
        return (((tag * self.sets) + set_index) << self.bank_bits) | bank


def make(quota=100, **sizes):
    params = Params(**sizes)
    registers = regs.RegisterFile(params)
    for port in range(params.ports):
        registers.write(regs.quota(port), quota)
    return params, registers, PinModel(params, registers.quota)


# =============================================================================
# PIN and counts
# =============================================================================
def test_pin_adds_to_line_and_engine():
    params, _, model = make()
    line = params.line_at(1, 3, 1)
    assert model.pin(2, line).result == RES_OK
    assert model.pin(2, line).status == PIN_PINNED
    assert model.pin(0, line).result == RES_OK
    assert model.count(line) == 3
    assert model.engine_count(1, 2) == 2
    assert model.engine_count(1, 0) == 1
    assert model.engine_count(0, 2) == 0
    model.check_totals()


def test_reset_quota_refuses_every_pin():
    params = Params()
    model = PinModel(params, regs.RegisterFile(params).quota)
    outcome = model.pin(0, params.line_at(0, 0, 1))
    assert (outcome.result, outcome.status, outcome.cause) == (RES_PIN_REFUSED, PIN_REFUSED,
                                                               QUOTA)
    assert not model.pinned(params.line_at(0, 0, 1))


def test_set_limit_keeps_two_ways():
    params, _, model = make()
    lines = [params.line_at(0, 5, tag) for tag in range(1, params.ways + 1)]
    for line in lines[:params.ways - 2]:
        assert model.pin(0, line).result == RES_OK
    assert model.pin(1, lines[-2]).cause == SET_LIMIT
    # a line already pinned takes more references
    assert model.pin(1, lines[0]).result == RES_OK
    # another set and another bank are not limited
    assert model.pin(1, params.line_at(0, 6, 1)).result == RES_OK
    assert model.pin(1, params.line_at(1, 5, 1)).result == RES_OK


def test_set_limit_comes_before_quota():
    params, registers, model = make(quota=6)
    lines = [params.line_at(0, 2, tag) for tag in range(1, 8)]
    for line in lines[:6]:
        model.pin(0, line)
    assert model.engine_count(0, 0) == 6
    assert model.pin(0, lines[6]).cause == SET_LIMIT
    assert model.pin(0, lines[0]).cause == QUOTA


def test_quota_is_per_bank_and_lowered_quota_refuses():
    params, registers, model = make(quota=2)
    a, b, c = (params.line_at(0, s, 1) for s in range(3))
    assert model.pin(1, a).result == RES_OK
    assert model.pin(1, b).result == RES_OK
    assert model.pin(1, c).cause == QUOTA
    assert model.pin(1, params.line_at(1, 0, 1)).result == RES_OK
    registers.write(regs.quota(1), 1)
    assert model.pin(1, a).cause == QUOTA
    assert model.unpin(1, a).result == RES_OK
    assert model.pin(1, a).cause == QUOTA
    assert model.unpin(1, b).result == RES_OK
    assert model.pin(1, b).result == RES_OK


def test_table_full_at_256_lines():
    params, _, model = make(quota=1000, sets=256, ways=16)
    lines = [params.line_at(0, s, t) for t in range(1, 3) for s in range(params.sets)]
    for line in lines[:TABLE_ENTRIES]:
        assert model.pin(3, line).result == RES_OK
    assert model.entries(0) == TABLE_ENTRIES
    assert model.pin(3, lines[TABLE_ENTRIES]).cause == TABLE_FULL
    assert model.pin(3, lines[0]).result == RES_OK
    assert model.unpin(3, lines[5]).result == RES_OK
    assert model.pin(3, lines[TABLE_ENTRIES]).result == RES_OK


def test_count_saturates():
    params, registers, model = make(quota=0xFFFF)
    line = params.line_at(1, 1, 1)
    for _ in range(40000):
        model.pin(0, line)
    for _ in range(COUNT_MAX - 40000):
        assert model.pin(1, line).result == RES_OK
    assert model.count(line) == COUNT_MAX
    assert model.pin(1, line).cause == SATURATED
    registers.write(regs.quota(0), 40000)
    assert model.pin(0, line).cause == QUOTA
    assert model.pin(1, params.line_at(1, 2, 1)).result == RES_OK
    model.check_totals()


def test_pin_flag_reports_status_only():
    params, _, model = make(quota=1)
    line = params.line_at(0, 0, 1)
    first = model.pin_flag(2, line)
    assert (first.result, first.status) == (None, PIN_PINNED)
    assert model.pin_flag(2, line).status == PIN_REFUSED
    assert model.count(line) == 1


# =============================================================================
# UNPIN
# =============================================================================
def test_unpin_errors_and_codes():
    params, _, model = make()
    line = params.line_at(0, 4, 1)
    outcome = model.unpin(0, line)
    assert (outcome.result, outcome.error) == (RES_ERROR, regs.UNPIN_UNPINNED)
    model.pin(3, line)
    outcome = model.unpin(1, line)
    assert (outcome.result, outcome.error) == (RES_ERROR, regs.QUOTA_UNDERFLOW)
    assert model.count(line) == 1
    assert model.unpin(3, line).result == RES_OK
    assert not model.pinned(line)
    assert model.unpin(3, line).error == regs.UNPIN_UNPINNED


def test_cross_engine_unpin_is_charged_to_the_sender():
    params, _, model = make(quota=1, ports=8)
    x, y = params.line_at(0, 1, 1), params.line_at(0, 2, 1)
    other = 7
    model.pin(3, x)
    model.pin(other, y)
    assert model.unpin(other, x).result == RES_OK
    assert model.engine_count(0, other) == 0
    assert model.engine_count(0, 3) == 1
    assert model.pin(3, x).cause == QUOTA
    assert model.pin(other, x).result == RES_OK
    model.check_totals()


def test_epoch_counts_pinned_intervals():
    params, _, model = make()
    line = params.line_at(1, 0, 2)
    model.pin(0, line)
    model.pin(0, line)
    model.unpin(0, line)
    assert model.epoch(line) == 1
    model.unpin(0, line)
    model.pin(1, line)
    assert model.epoch(line) == 2


def test_release_plan_empties_the_line():
    params, _, model = make()
    line = params.line_at(0, 9, 1)
    for port in (0, 1, 1, 2):
        model.pin(port, line)
    model.pin(2, params.line_at(0, 9, 2))
    model.unpin(0, params.line_at(0, 9, 2))
    plan = model.release_plan(line)
    assert len(plan) == 4
    for port, target in plan:
        assert model.unpin(port, target).result == RES_OK
    assert not model.pinned(line)
    assert model.count(params.line_at(0, 9, 2)) == 0
    model.check_totals()


def test_totals_catch_a_lost_reference():
    params, _, model = make()
    model.pin(0, params.line_at(0, 0, 1))
    model.engine[(0, 0)] += 1
    with pytest.raises(PinError):
        model.check_totals()


def test_register_file_keeps_sixteen_bits_of_quota():
    params = Params()
    registers = regs.RegisterFile(params)
    registers.write(regs.quota(2), 0x1_2345)
    assert registers.quota(2) == 0x2345
    registers.write(regs.ID, 5)
    assert registers.read(regs.ID) == 0x49564C32
