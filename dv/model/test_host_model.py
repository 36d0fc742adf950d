# -----------------------------------------------------------------------------
# test_host_model.py : unit tests of the host part of the model
# -----------------------------------------------------------------------------

import pytest

from model.coherent import E, CardMemory, ModelError, initial_value, set_word
from model.host import (FIXED, INCR, WRAP, HostBurst, HostCoherentModel, beat_addresses,
                        beat_bytes)

FULL_STROBE = (1 << 32) - 1


def make_model(ports=4):
    return HostCoherentModel(ports, CardMemory())


def write_burst(serial, axi_id, addr, beats, size=5, burst=INCR, strobes=None, cycle=0):
    host = HostBurst(serial, True, axi_id, addr, len(beats), size, burst, cycle)
    ops = []
    for k, data in enumerate(beats):
        ops += host.add_write_beat(data, FULL_STROBE if strobes is None else strobes[k])
    return host, ops


def test_burst_addresses():
    assert beat_addresses(0x13, 3, 2, INCR) == [0x13, 0x14, 0x18]
    assert beat_addresses(0x38, 4, 3, WRAP) == [0x38, 0x20, 0x28, 0x30]
    assert beat_addresses(0x40, 3, 5, FIXED) == [0x40] * 3
    assert list(beat_bytes(0x13, 2)) == [0x13]


def test_full_line_write_is_one_operation():
    host, ops = write_burst(0, 1, 0x1000, [0x11, 0x22])
    assert len(ops) == 1 and ops[0].mask == (1 << 64) - 1 and ops[0].words == 0xFF
    assert ops[0].data == 0x11 | (0x22 << 256)


def test_wrap_revisit_merges_into_one_operation():
    # four 32-byte beats from 0x1020 wrap at 0x1080 and come back to line 0x40
    host, ops = write_burst(0, 1, 0x1020, [1, 2, 3, 4], burst=WRAP)
    assert host.beat_lines == [0x40, 0x41, 0x41, 0x40]
    assert [op.line for op in ops] == [0x41, 0x40]
    assert host.read_groups() == [(0x40, [0]), (0x41, [1, 2]), (0x40, [3])]


def test_write_visible_after_response_only():
    model = make_model()
    line = 0x40
    _, (op,) = write_burst(0, 1, line * 64, [5, 6])
    old = initial_value(line)
    model.host_write_arrived(op, 10)
    assert model.host_read_possible(line, 10, 10) == {(old, 0), (op.data, 0)}
    model.host_write_done(op, 20)
    assert model.host_read_possible(line, 21, 30) == {(op.data, 0)}
    assert (old, 0) in model.host_read_possible(line, 5, 30)


def test_same_id_writes_apply_in_order():
    model = make_model()
    line = 0x80
    _, (first,) = write_burst(0, 3, line * 64, [1, 1])
    _, (second,) = write_burst(1, 3, line * 64, [2, 2])
    model.host_write_arrived(first, 1)
    model.host_write_arrived(second, 2)
    values = {v for v, _ in model.host_read_possible(line, 3, 3)}
    assert first.data in values and second.data in values
    model.host_write_done(first, 4)
    model.host_write_done(second, 5)
    assert model.host_read_possible(line, 6, 6) == {(second.data, 0)}


def test_other_ids_may_apply_in_either_order():
    model = make_model()
    line = 0x80
    _, (first,) = write_burst(0, 3, line * 64, [1, 1])
    _, (second,) = write_burst(1, 4, line * 64, [2, 2])
    model.host_write_arrived(first, 1)
    model.host_write_arrived(second, 2)
    model.host_write_done(first, 4)
    model.host_write_done(second, 5)
    assert model.host_read_possible(line, 6, 6) == {(first.data, 0), (second.data, 0)}


def test_response_before_effect_is_caught():
    model = make_model()
    line = 0xC0
    _, (op,) = write_burst(0, 1, line * 64, [7, 7])
    model.set_state(0, line, E)
    model.host_write_arrived(op, 1)
    # the owner was granted the old value, so the write has not taken effect
    model.check_read(0, line, initial_value(line), 0, cycle=2, exclusive=True)
    with pytest.raises(ModelError):
        model.host_write_done(op, 3)


def test_old_value_after_response_is_caught():
    model = make_model()
    line = 0xC0
    _, (op,) = write_burst(0, 1, line * 64, [7, 7])
    model.host_write_arrived(op, 1)
    model.host_write_done(op, 3)
    with pytest.raises(ModelError):
        model.check_read(1, line, initial_value(line), 0, cycle=4, since=4)


def test_write_waits_for_the_owner():
    model = make_model()
    line = 0x1C0
    model.set_state(0, line, E)
    _, (op,) = write_burst(0, 1, line * 64, [9, 9])
    model.now = 5
    model.host_write_arrived(op, 5)
    assert model.host_read_possible(line, 5, 5) == {(initial_value(line), 0)}
    model.now = 8
    model.set_state(0, line, 0)
    assert (op.data, 0) in model.host_read_possible(line, 5, 9)


def test_engine_store_under_partial_write():
    model = make_model()
    line = 0x100
    model.set_state(2, line, E)
    model.check_read(2, line, initial_value(line), 0, cycle=1, exclusive=True)
    stored = model.store(2, line, 1, 0xABCD)
    strobes = [0x0000_00FF, 0]
    _, (op,) = write_burst(0, 1, line * 64, [0x5A5A, 0], strobes=strobes)
    model.host_write_arrived(op, 5)
    model.set_state(2, line, 0)
    model.host_write_done(op, 9)
    expected = (stored & ~((1 << 64) - 1)) | 0x5A5A
    assert model.host_read_possible(line, 10, 10) == {(expected, 0)}


def test_partial_write_keeps_poison_whole_word_clears_it():
    memory = CardMemory()
    memory.error_lines.add(0x140)
    model = HostCoherentModel(4, memory)
    line = 0x140
    # word 2 whole, word 3 in part
    strobes = [(0xFF << 16) | (0x0F << 24), 0]
    _, (op,) = write_burst(0, 1, line * 64, [(1 << 256) - 1, 0], strobes=strobes)
    model.host_write_arrived(op, 1)
    model.host_write_done(op, 2)
    ((value, poison),) = model.host_read_possible(line, 3, 3)
    assert poison == 0xFF & ~(1 << 2)
    assert value == set_word(0, 2, (1 << 64) - 1)


def test_failing_fill_after_write_took_effect():
    memory = CardMemory()
    memory.error_lines.add(0x1C0)
    model = HostCoherentModel(4, memory)
    line = 0x1C0
    _, (op,) = write_burst(0, 5, line * 64, [0x77, 0x88])
    model.host_write_arrived(op, 1)
    # the write lands, the line is evicted and fetched again before the response
    model.memory_fill(line)
    model.host_write_done(op, 3)
    assert model.host_read_possible(line, 4, 4) == {(0, 0xFF), (op.data, 0)}
    model.set_state(1, line, E)
    model.check_read(1, line, op.data, 0xFF, cycle=5, exclusive=True)
    assert model.poison_of(line) == 0xFF
