# -----------------------------------------------------------------------------
# test_model.py : unit tests of the reference model
# -----------------------------------------------------------------------------

import zlib

import pytest

from model.coherent import (E, I, M, S, CardMemory, CoherentModel, ModelError,
                            initial_value, join_beats, split_beats)
from model.hash_index import head_line


def make_model(ports=4):
    return CoherentModel(ports, CardMemory())


def test_beats_round_trip():
    value = initial_value(0x1234)
    assert join_beats(split_beats(value)) == value
    assert split_beats(value)[0] == value & ((1 << 256) - 1)


def test_unwritten_line_reads_memory_pattern():
    model = make_model()
    model.check_read(0, 0x40, initial_value(0x40), 0)
    with pytest.raises(ModelError):
        model.check_read(0, 0x40, initial_value(0x41), 0)


def test_store_is_the_new_value():
    model = make_model()
    model.set_state(1, 0x40, E)
    value = model.store(1, 0x40, 2, 0xDEAD)
    assert (value >> 128) & 0xFFFF_FFFF_FFFF_FFFF == 0xDEAD
    model.set_state(1, 0x40, S)
    model.set_state(2, 0x40, S)
    model.check_read(2, 0x40, value, 0)


def test_store_needs_ownership():
    model = make_model()
    model.set_state(0, 0x40, S)
    with pytest.raises(ModelError):
        model.store(0, 0x40, 0, 1)


def test_single_writer():
    model = make_model()
    model.set_state(0, 0x80, S)
    model.set_state(1, 0x80, S)
    with pytest.raises(ModelError):
        model.set_state(2, 0x80, E)
    model = make_model()
    model.set_state(0, 0x80, M)
    with pytest.raises(ModelError):
        model.set_state(1, 0x80, S)


def test_invalidate_then_grant_is_legal():
    model = make_model()
    model.set_state(0, 0x80, S)
    model.set_state(0, 0x80, I)
    model.set_state(1, 0x80, E)
    assert model.holders(0x80) == {1: E}


def test_poisoned_line_needs_every_poison_bit():
    model = make_model()
    model.memory.error_lines.add(0x99)
    model.check_read(0, 0x99, 0, 0xFF)
    with pytest.raises(ModelError):
        model.check_read(0, 0x99, initial_value(0x99), 0x0F)


def test_reset_keeps_memory():
    model = make_model()
    model.set_state(0, 0x10, E)
    model.store(0, 0x10, 0, 7)
    model.memory.write(0x20, 1234, poison=False)
    model.reset()
    assert model.value(0x10) == initial_value(0x10)
    assert model.value(0x20) == 1234
    assert model.holders(0x10) == {}


def test_crc_check_values():
    assert zlib.crc32(bytes(range(1, 9))) == 0x3FCA88C5
    assert zlib.crc32(bytes(range(1, 17))) == 0x094C80F1


def test_head_line():
    key = int.from_bytes(bytes(range(1, 9)), "little")
    assert head_line(key, False, 0x1000, 4) == 0x1000 + (0x3FCA88C5 & 0xF)
