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


# =============================================================================
# Hash tables and atomics
# =============================================================================
from model.hash_table import (ATOMIC_ADD, ATOMIC_CAS, ATOMIC_SMAX, ATOMIC_SMIN,  # noqa: E402
                              ATOMIC_SWAP, ATOMIC_UMAX, ATOMIC_UMIN, ATOMIC_XOR, OP_DELETE,
                              OP_INSERT, OP_PROBE, OP_UPSERT_ADD, RES_CHAIN_LIMIT, RES_ERROR,
                              RES_EXISTS, RES_HIT, RES_INSERTED, RES_MISS, RES_OK, RES_POISON,
                              RES_TABLE_FULL, Bucket, Descriptor, DictLines, HashTableModel,
                              Response)

BANKS = 2


def table_model(chain_limit=2, key16=False, log2_buckets=2, ovf_lines=8):
    model = HashTableModel(DictLines(), BANKS)
    desc = Descriptor(enable=True, key16=key16, chain_limit=chain_limit,
                      log2_buckets=log2_buckets, base=0x1000, ovf_base=0x2000,
                      ovf_lines=ovf_lines)
    model.set_descriptor(0, desc)
    model.clear_heads(0)
    return model, desc


def keys_of_head(desc, head, count, start=1):
    keys, key = [], start
    while len(keys) < count:
        if desc.head(key) == head:
            keys.append(key)
        key += 1
    return keys


def test_bucket_layout_round_trip():
    bucket = Bucket(False, next_addr=0x12_3456_7840, version=7, occupancy=0b101,
                    slots=[(1, 2), (3, 4), (5, 6)], reserved=0xABCDEF)
    value = bucket.value()
    assert value & 0xFF_FFFF_FFFF == 0x12_3456_7840
    assert (value >> 40) & 0xFF_FFFF == 0xABCDEF
    assert (value >> 64) & 0xFFFF_FFFF == 7
    assert (value >> 96) & 0xFFFF_FFFF == 0b101
    assert (value >> 128) & ((1 << 64) - 1) == 1
    assert (value >> (8 * 48)) & ((1 << 64) - 1) == 5
    wide = Bucket(True, slots=[(1 << 100, 9), (2, 10)]).value()
    assert (wide >> 128) & ((1 << 128) - 1) == 1 << 100
    assert (wide >> (8 * 32)) & ((1 << 64) - 1) == 9
    assert (wide >> (8 * 56)) & ((1 << 64) - 1) == 10
    assert Bucket.parse(value, False).slots == [(1, 2), (3, 4), (5, 6)]


def test_head_uses_zlib_crc():
    desc = Descriptor(enable=True, log2_buckets=4, base=0x1000)
    key = int.from_bytes(bytes(range(1, 9)), "little")
    assert desc.head(key) == 0x1000 + (0x3FCA88C5 & 0xF)
    wide = Descriptor(enable=True, key16=True, log2_buckets=8, base=0x1000)
    assert wide.head(int.from_bytes(bytes(range(1, 17)), "little")) == 0x1000 + 0xF1


def test_insert_probe_upsert_delete():
    model, desc = table_model()
    key = 0x1234
    assert model.hash_op(OP_PROBE, 0, key) == Response(RES_MISS)
    assert model.hash_op(OP_INSERT, 0, key, 10) == Response(RES_INSERTED, 10, 1)
    assert model.hash_op(OP_INSERT, 0, key, 11) == Response(RES_EXISTS, 10, 1)
    assert model.hash_op(OP_UPSERT_ADD, 0, key, 5) == Response(RES_HIT, 15, 2)
    assert model.hash_op(OP_UPSERT_ADD, 0, key, (1 << 64) - 15) == Response(RES_HIT, 0, 3)
    assert model.hash_op(OP_PROBE, 0, key) == Response(RES_HIT, 0, 3)
    assert model.hash_op(OP_DELETE, 0, key) == Response(RES_HIT, 0, 4)
    assert model.hash_op(OP_DELETE, 0, key) == Response(RES_MISS)
    bucket = model.read_bucket(0, desc.head(key))
    assert bucket.occupancy == 0 and bucket.slots[0] == (key, 0)
    assert model.hash_op(OP_UPSERT_ADD, 0, key, 3) == Response(RES_INSERTED, 3, 5)


def test_overflow_chain_limit_and_table_full():
    model, desc = table_model(chain_limit=2, log2_buckets=3, ovf_lines=4)
    head = desc.head(1)
    bank = head % BANKS
    keys = keys_of_head(desc, head, 12)
    for key in keys[:3]:
        assert model.hash_op(OP_INSERT, 0, key, key).result == RES_INSERTED
    start = model.bump_pointer(bank, 0)
    assert start == 0x2000 + bank
    assert model.hash_op(OP_INSERT, 0, keys[3], 1) == Response(RES_INSERTED, 1, 1)
    assert model.bump_pointer(bank, 0) == start + BANKS
    head_bucket = model.read_bucket(0, head)
    assert head_bucket.next_addr == start << 6 and head_bucket.version == 4
    for key in keys[4:6]:
        assert model.hash_op(OP_INSERT, 0, key, 1).result == RES_INSERTED
    assert model.hash_op(OP_INSERT, 0, keys[6], 1) == Response(RES_CHAIN_LIMIT)
    assert model.bump_pointer(bank, 0) == start + BANKS
    assert model.hash_op(OP_PROBE, 0, keys[5]).result == RES_HIT
    # another chain of the bank takes the last line, a third finds the region used up
    others = [h for h in range(0x1000, 0x1008) if h % BANKS == bank and h != head]
    for key in keys_of_head(desc, others[0], 4):
        last = model.hash_op(OP_INSERT, 0, key, 1)
    assert last == Response(RES_INSERTED, 1, 1)
    assert model.bump_pointer(bank, 0) == start + 2 * BANKS
    for key in keys_of_head(desc, others[1], 4):
        last = model.hash_op(OP_INSERT, 0, key, 1)
    assert last == Response(RES_TABLE_FULL)
    assert model.bump_pointer(bank, 0) == start + 2 * BANKS


def test_corrupt_next_and_poison():
    model, desc = table_model(chain_limit=3)
    head = desc.head(7)
    keys = keys_of_head(desc, head, 4)
    model.build_chain(0, head, [[(k, k) for k in keys[:3]], [(keys[3], 1)]])
    assert model.hash_op(OP_PROBE, 0, keys[3]).result == RES_HIT
    bucket = model.read_bucket(0, head)
    for bad in (bucket.next_addr | 0x8, 0x3000 << 6, (bucket.next_addr ^ 0x40)):
        broken = Bucket.parse(bucket.value(), False)
        broken.next_addr = bad
        model.write_bucket(head, broken)
        assert model.hash_op(OP_PROBE, 0, keys[3]) == Response(RES_POISON)
        assert model.hash_op(OP_PROBE, 0, keys[0]).result == RES_HIT
        assert model.hash_op(OP_INSERT, 0, 0xFFFF_0000 + keys[0], 1).result in (RES_POISON,
                                                                                 RES_INSERTED)
    model.write_bucket(head, bucket)
    model.lines.poison[head] = 0x10
    assert model.hash_op(OP_PROBE, 0, keys[0]) == Response(RES_POISON)
    assert model.hash_op(OP_DELETE, 0, keys[0]) == Response(RES_POISON)
    assert model.log[-1] == 9


def test_disabled_table_is_error():
    model, _ = table_model()
    assert model.hash_op(OP_PROBE, 5, 1) == Response(RES_ERROR)


def test_atomics():
    model = HashTableModel(DictLines(), BANKS)
    addr = (0x40 << 6) + 16
    model.lines.write(0x40, 5 << 128, 0)
    assert model.atomic(addr, ATOMIC_ADD, 3) == Response(RES_OK, 5)
    assert model.atomic(addr, ATOMIC_XOR, 0xF) == Response(RES_OK, 8)
    assert model.atomic(addr, ATOMIC_CAS, 1, compare=2) == Response(RES_OK, 7)
    assert model.atomic(addr, ATOMIC_CAS, 1, compare=7) == Response(RES_OK, 7)
    assert model.atomic(addr, ATOMIC_SMIN, (1 << 64) - 1) == Response(RES_OK, 1)
    assert model.atomic(addr, ATOMIC_SMAX, 4) == Response(RES_OK, (1 << 64) - 1)
    assert model.atomic(addr, ATOMIC_UMIN, 2) == Response(RES_OK, 4)
    assert model.atomic(addr, ATOMIC_UMAX, 1) == Response(RES_OK, 2)
    assert model.atomic(addr, ATOMIC_SWAP, 9) == Response(RES_OK, 2)
    assert model.lines.read(0x40)[0] == 9 << 128
    assert model.atomic(addr + 1, ATOMIC_ADD, 1) == Response(RES_ERROR)
    assert model.atomic(addr, 12, 1) == Response(RES_ERROR)
    model.lines.write(0x40, 9 << 128, 0x04)
    assert model.atomic(addr, ATOMIC_ADD, 1) == Response(RES_POISON)
    assert model.atomic(addr + 8, ATOMIC_ADD, 1) == Response(RES_OK, 0)
    assert model.lines.read(0x40) == ((9 << 128) | (1 << 192), 0x04)
