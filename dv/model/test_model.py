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


def test_overflow_region_past_the_top():
    top = 1 << 34
    model = HashTableModel(DictLines(), BANKS)
    desc = Descriptor(enable=True, key16=False, chain_limit=4, log2_buckets=3, base=0x1000,
                      ovf_base=top - 2 * BANKS, ovf_lines=6 * BANKS)
    model.set_descriptor(0, desc)
    for bank in range(BANKS):
        taken = []
        while (line := model.allocate(0, bank)) is not None:
            taken.append(line)
        assert taken == [top - 2 * BANKS + bank, top - BANKS + bank]
        assert model.bump_pointer(bank, 0) == bank
        assert model.allocate(0, bank) is None
    # a written pointer is compared with the unwrapped end again
    model.set_bump_pointer(1, 0, 1)
    assert model.allocate(0, 1) == 1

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


# =============================================================================
# Linearizability checker
# =============================================================================
from model.linearize import History, Linearizer, check_acceptance_order  # noqa: E402


def run_sequential(model, steps):
    """Responses of the sequential model for (port, accept, done, op) steps
    applied in list order, as a history."""
    history = History()
    for port, accept, done, (kind, *args) in steps:
        if kind == "hash":
            table, opcode, key, value = args
            history.add_hash(port, accept, done, table, opcode, key, value,
                             model.hash_op(opcode, table, key, value))
        else:
            addr, op, operand = args
            history.add_atomic(port, accept, done, addr, op, operand, 0,
                               model.atomic(addr, op, operand))
    return history


def small_history():
    model, desc = table_model(chain_limit=2, log2_buckets=1, ovf_lines=16)
    initial = DictLines()
    for line, value in model.lines.values.items():
        initial.write(line, value, 0)
    head = desc.head(1)
    keys = keys_of_head(desc, head, 5)
    steps = [
        (0, 10, 30, ("hash", 0, OP_INSERT, keys[0], 5)),
        (1, 12, 25, ("hash", 0, OP_INSERT, keys[1], 6)),
        (2, 14, 40, ("hash", 0, OP_UPSERT_ADD, keys[0], 2)),
        (3, 16, 45, ("hash", 0, OP_INSERT, keys[2], 7)),
        (0, 31, 50, ("hash", 0, OP_INSERT, keys[3], 8)),
        (1, 33, 60, ("hash", 0, OP_PROBE, keys[3], 0)),
        (2, 41, 70, ("hash", 0, OP_DELETE, keys[1], 0)),
        (3, 46, 80, ("atomic", (0x300 << 6) + 8, ATOMIC_ADD, 3)),
        (0, 51, 90, ("hash", 0, OP_PROBE, keys[0], 0)),
        (1, 61, 95, ("atomic", (0x300 << 6) + 8, ATOMIC_ADD, 4)),
    ]
    history = run_sequential(model, steps)
    return model, desc, initial, history


def test_linearizer_accepts_sequential_run():
    model, desc, initial, history = small_history()
    checker = Linearizer(model.descriptors, BANKS, initial.read)
    assert checker.check(history, model.lines.read) == []
    parts = checker.partitions(history)
    assert len(parts) == 2
    for part in parts.values():
        assert check_acceptance_order(checker, part, model.lines.read) is None


def test_linearizer_rejects_one_wrong_response():
    model, desc, initial, history = small_history()
    probe = history.ops[5]
    assert probe.observed.result == RES_HIT
    probe.observed = Response(RES_HIT, probe.observed.value + 1, probe.observed.version)
    failures = Linearizer(model.descriptors, BANKS, initial.read).check(history, model.lines.read)
    assert len(failures) == 1 and "no order fits" in failures[0].message


def test_linearizer_rejects_wrong_atomic_and_wrong_final():
    model, desc, initial, history = small_history()
    history.ops[-1].observed = Response(RES_OK, 0)
    checker = Linearizer(model.descriptors, BANKS, initial.read)
    assert len(checker.check(history, model.lines.read)) == 1
    model, desc, initial, history = small_history()
    final = DictLines()
    for line, value in model.lines.values.items():
        final.write(line, value, 0)
    final.write(0x300, final.read(0x300)[0] ^ (1 << 64), 0)
    failures = Linearizer(model.descriptors, BANKS, initial.read).check(history, final.read)
    assert len(failures) == 1 and "final contents" in failures[0].message


def test_linearizer_finds_a_reordering_of_overlapping_operations():
    # two inserts overlap: the design served the younger one first
    model, desc = table_model(chain_limit=1, log2_buckets=1)
    initial = DictLines()
    for line, value in model.lines.values.items():
        initial.write(line, value, 0)
    head = desc.head(1)
    keys = keys_of_head(desc, head, 4)
    assert model.hash_op(OP_INSERT, 0, keys[1], 2) == Response(RES_INSERTED, 2, 1)
    assert model.hash_op(OP_INSERT, 0, keys[0], 1) == Response(RES_INSERTED, 1, 2)
    history = History()
    history.add_hash(0, 10, 40, 0, OP_INSERT, keys[0], 1, Response(RES_INSERTED, 1, 2))
    history.add_hash(1, 12, 20, 0, OP_INSERT, keys[1], 2, Response(RES_INSERTED, 2, 1))
    checker = Linearizer(model.descriptors, BANKS, initial.read)
    assert checker.check(history, model.lines.read) == []
    assert len(checker.order_mismatches) == 1
    # the same responses are impossible when the inserts do not overlap
    history.ops[1].accept, history.ops[1].done = 41, 50
    assert len(checker.check(history, model.lines.read)) == 1


def test_linearizer_port_order_and_stores():
    model = HashTableModel(DictLines(), BANKS)
    initial = DictLines()
    addr = (0x80 << 6) + 16
    history = History()
    # port 1 reads the line, stores into it, and port 0's atomic then sees the store
    history.add_read(1, 5, 12, 0x80, 0, 0)
    history.add_store(1, 15, 0x80, 2, 40, grant_accept=5)
    history.add_atomic(0, 8, 30, addr, ATOMIC_ADD, 2, 0, Response(RES_OK, 40))
    final = DictLines()
    final.write(0x80, 42 << 128, 0)
    checker = Linearizer(model.descriptors, BANKS, initial.read)
    assert checker.check(history, final.read) == []
    part = next(iter(checker.partitions(history).values()))
    assert check_acceptance_order(checker, part, final.read) is None
    # an atomic that returns the value from before the store is wrong
    history.ops[2].observed = Response(RES_OK, 0)
    assert len(checker.check(history, final.read)) == 1


def test_chain_partition_ignores_overflow_placement():
    model, desc = table_model(chain_limit=2, log2_buckets=1, ovf_lines=16)
    initial = DictLines()
    for line, value in model.lines.values.items():
        initial.write(line, value, 0)
    head = desc.head(1)
    keys = keys_of_head(desc, head, 4)
    history = History()
    for index, key in enumerate(keys):
        history.add_hash(index % 2, 10 * index, 10 * index + 5, 0, OP_INSERT, key, index,
                         model.hash_op(OP_INSERT, 0, key, index))
    # the design put the overflow bucket one line further on
    final = DictLines()
    for line, value in model.lines.values.items():
        final.write(line, value, 0)
    bucket = Bucket.parse(final.read(head)[0], False)
    moved = (bucket.next_addr >> 6) + BANKS
    final.write(moved, final.read(bucket.next_addr >> 6)[0], 0)
    bucket.next_addr = moved << 6
    final.write(head, bucket.value(), 0)
    checker = Linearizer(model.descriptors, BANKS, initial.read)
    assert checker.check(history, final.read) == []
    # a lost payload in the overflow bucket is still seen
    lost = Bucket.parse(final.read(moved)[0], False)
    lost.slots[0] = (lost.slots[0][0], 99)
    final.write(moved, lost.value(), 0)
    assert len(checker.check(history, final.read)) == 1


def concurrent_run(seed, ports=4, per_port=60, coupled=False):
    """A sequential run whose operations are given overlapping intervals
    around their points in the order, as a correct design might answer."""
    import random
    rng = random.Random(seed)
    model = HashTableModel(DictLines(), BANKS)
    tables = {0: Descriptor(enable=True, chain_limit=3, log2_buckets=2, base=0x1000,
                            ovf_base=0x2000, ovf_lines=2 if coupled else 16),
              1: Descriptor(enable=True, key16=True, chain_limit=2, log2_buckets=1,
                            base=0x1100, ovf_base=0x2100, ovf_lines=8)}
    for number, desc in tables.items():
        model.set_descriptor(number, desc)
        model.clear_heads(number)
    initial = DictLines()
    for line, value in model.lines.values.items():
        initial.write(line, value, 0)
    keys = {n: [rng.getrandbits(128 if d.key16 else 64) for _ in range(10)]
            for n, d in tables.items()}
    atomic_lines = [0x300, 0x301]
    plan = []
    for port in range(ports):
        cycle, point = 0, 0.0
        for _ in range(per_port):
            cycle += rng.randrange(1, 4)
            point = max(point, cycle) + rng.random() * 6
            done = int(point) + rng.randrange(0, 8)
            plan.append((point + port * 1e-3, port, max(cycle, 0), max(done, cycle)))
    plan.sort()
    history = History()
    for point, port, accept, done in plan:
        kind = rng.random()
        if kind < 0.7:
            number = rng.choice(list(tables))
            opcode = rng.choice([OP_PROBE, OP_INSERT, OP_UPSERT_ADD, OP_DELETE])
            key, value = rng.choice(keys[number]), rng.randrange(4)
            history.add_hash(port, accept, done, number, opcode, key, value,
                             model.hash_op(opcode, number, key, value))
        elif kind < 0.9:
            addr = (rng.choice(atomic_lines) << 6) + 8 * rng.randrange(8)
            op, operand = rng.randrange(10), rng.randrange(4)
            history.add_atomic(port, accept, done, addr, op, operand, 1,
                               model.atomic(addr, op, operand, 1))
        else:
            line = rng.choice(atomic_lines + [tables[0].head_of_index(rng.randrange(4))])
            value, poison = model.lines.read(line)
            history.add_read(port, accept, done, line, value, poison)
    return model, initial, history


@pytest.mark.parametrize("seed", range(6))
def test_linearizer_accepts_concurrent_runs(seed):
    model, initial, history = concurrent_run(seed, coupled=seed % 2 == 1)
    checker = Linearizer(model.descriptors, BANKS, initial.read, max_states=200_000)
    assert checker.check(history, model.lines.read) == []
    assert checker.check(history, model.lines.read, acceptance_first=False) == []


@pytest.mark.parametrize("seed", range(6))
def test_linearizer_rejects_a_flipped_response(seed):
    import random
    rng = random.Random(seed)
    model, initial, history = concurrent_run(seed, coupled=seed % 2 == 1)
    answered = [op for op in history.ops if op.kind in ("hash", "atomic")]
    op = rng.choice(answered)
    op.observed = Response(op.observed.result, op.observed.value ^ (1 << 63),
                           op.observed.version)
    checker = Linearizer(model.descriptors, BANKS, initial.read, max_states=200_000)
    failures = checker.check(history, model.lines.read)
    assert len(failures) == 1 and "undecided" not in failures[0].message


# =============================================================================
# Strict mode: overflow lines in acceptance order
# =============================================================================
def full_heads(model, desc, count):
    """Heads of one bank filled to their last slot, and a new key for each."""
    heads = [desc.head_of_index(index) for index in range(desc.buckets)
             if desc.head_of_index(index) % BANKS == 0][:count]
    fresh = []
    for head in heads:
        keys = keys_of_head(desc, head, desc.slots + 1)
        for key in keys[:-1]:
            model.hash_op(OP_INSERT, 0, key, key & 0xFF)
        fresh.append(keys[-1])
    return heads, fresh


def snapshot(model):
    lines = DictLines()
    for line, value in model.lines.values.items():
        lines.write(line, value, 0)
    return lines


def swapped_final(model, desc, heads):
    """Final lines with the new overflow buckets of two chains exchanged."""
    final = snapshot(model)
    first, second = (Bucket.parse(final.read(head)[0], False) for head in heads)
    line_a, line_b = first.next_addr >> 6, second.next_addr >> 6
    value_a, value_b = final.read(line_a)[0], final.read(line_b)[0]
    final.write(line_a, value_b, 0)
    final.write(line_b, value_a, 0)
    first.next_addr, second.next_addr = line_b << 6, line_a << 6
    final.write(heads[0], first.value(), 0)
    final.write(heads[1], second.value(), 0)
    return final


def racing_inserts():
    model, desc = table_model(chain_limit=2, log2_buckets=3, ovf_lines=16)
    heads, fresh = full_heads(model, desc, 2)
    initial = snapshot(model)
    history = History()
    history.add_hash(0, 10, 40, 0, OP_INSERT, fresh[0], 0xA,
                     model.hash_op(OP_INSERT, 0, fresh[0], 0xA))
    history.add_hash(1, 12, 30, 0, OP_UPSERT_ADD, fresh[1], 0xB,
                     model.hash_op(OP_UPSERT_ADD, 0, fresh[1], 0xB))
    assert [op.observed.result for op in history.ops] == [RES_INSERTED, RES_INSERTED]
    return model, desc, heads, initial, history


def test_strict_accepts_lines_in_acceptance_order():
    model, desc, heads, initial, history = racing_inserts()
    checker = Linearizer(model.descriptors, BANKS, initial.read, strict=True)
    assert 0 in checker.coupled
    assert checker.check(history, model.lines.read) == []


def test_strict_rejects_swapped_overflow_lines():
    model, desc, heads, initial, history = racing_inserts()
    final = swapped_final(model, desc, heads)
    # per chain the placement is ignored, and per bank another order explains it
    assert Linearizer(model.descriptors, BANKS, initial.read).check(history, final.read) == []
    coupled = Linearizer(model.descriptors, BANKS, initial.read, coupled_tables=(0,))
    assert coupled.check(history, final.read) == []
    assert len(coupled.order_mismatches) == 1
    strict = Linearizer(model.descriptors, BANKS, initial.read, strict=True)
    failures = strict.check(history, final.read)
    assert len(failures) == 1
    assert "another order fits" in failures[0].message


def test_strict_rejects_a_write_to_a_free_overflow_line():
    model, desc, heads, initial, history = racing_inserts()
    final = snapshot(model)
    spare = model.bump_pointer(0, 0)
    assert desc.in_overflow(spare)
    final.write(spare, 0x1234, 0)
    assert Linearizer(model.descriptors, BANKS, initial.read).check(history, final.read) == []
    strict = Linearizer(model.descriptors, BANKS, initial.read, strict=True)
    assert len(strict.check(history, final.read)) == 1


def test_strict_rejects_a_younger_operation_first_when_responses_differ():
    # one line left: the younger insert took it, the older got TABLE_FULL
    model, desc = table_model(chain_limit=2, log2_buckets=3, ovf_lines=2)
    heads, fresh = full_heads(model, desc, 2)
    initial = snapshot(model)
    history = History()
    history.add_hash(0, 10, 40, 0, OP_INSERT, fresh[0], 1, Response(RES_TABLE_FULL))
    history.add_hash(1, 12, 30, 0, OP_INSERT, fresh[1], 2, Response(RES_INSERTED, 2, 1))
    model.hash_op(OP_INSERT, 0, fresh[1], 2)
    strict = Linearizer(model.descriptors, BANKS, initial.read, strict=True)
    failures = strict.check(history, model.lines.read)
    assert len(failures) == 1 and "acceptance order gives" in failures[0].message


def ordered_run(seed, ports=4, per_port=40):
    """Operations applied in acceptance order with overlapping intervals, on
    chains that grow into the overflow region, as a correct design answers."""
    import random
    rng = random.Random(seed)
    model, desc = table_model(chain_limit=3, log2_buckets=2, ovf_lines=6)
    initial = snapshot(model)
    keys = [rng.getrandbits(64) for _ in range(40)]
    plan = []
    for port in range(ports):
        cycle = 0
        for _ in range(per_port):
            cycle += rng.randrange(1, 4)
            plan.append((cycle, port, cycle + rng.randrange(2, 30)))
    plan.sort()
    history = History()
    for accept, port, done in plan:
        opcode = rng.choice([OP_INSERT, OP_INSERT, OP_UPSERT_ADD, OP_PROBE, OP_DELETE])
        key, value = rng.choice(keys), rng.randrange(1, 9)
        history.add_hash(port, accept, done, 0, opcode, key, value,
                         model.hash_op(opcode, 0, key, value))
    return model, desc, initial, history


@pytest.mark.parametrize("seed", range(4))
def test_strict_random_runs(seed):
    model, desc, initial, history = ordered_run(seed)
    strict = Linearizer(model.descriptors, BANKS, initial.read, strict=True)
    assert strict.check(history, model.lines.read) == []
    # two chains of one bank that took overflow lines, swapped
    grown = [desc.head_of_index(i) for i in range(desc.buckets)
             if Bucket.parse(model.lines.read(desc.head_of_index(i))[0], False).next_addr]
    by_bank = {}
    for head in grown:
        by_bank.setdefault(head % BANKS, []).append(head)
    pairs = [heads[:2] for heads in by_bank.values() if len(heads) >= 2]
    assert pairs, "the run grew no two chains of one bank"
    final = swapped_final(model, desc, pairs[0])
    assert len(strict.check(history, final.read)) == 1
