# -----------------------------------------------------------------------------
# test_order_rule.py : the linearizability check against the order rule
# -----------------------------------------------------------------------------

from model.hash_table import (ATOMIC_ADD, OP_INSERT, OP_PROBE, OP_UPSERT_ADD, RES_HIT,
                              Descriptor, DictLines, HashTableModel)
from model.linearize import History, Linearizer

BANKS = 2
TABLE = 0
HEAD = 0x1000
DELTA = 0x1_0000_0003


# =============================================================================
# Set-up
# =============================================================================
def chain_model():
    """A table of chains up to four buckets, with one chain of three at
    HEAD: two full buckets, then one key in slot 0 of the third."""
    model = HashTableModel(DictLines(), BANKS)
    desc = Descriptor(enable=True, chain_limit=4, log2_buckets=2, base=HEAD, ovf_base=0x2000,
                      ovf_lines=16)
    model.set_descriptor(TABLE, desc)
    model.clear_heads(TABLE)
    keys, key = [], 1
    while len(keys) < 9:
        if desc.head(key) == HEAD:
            keys.append(key)
        key += 1
    entries = [[(k, 0x100 + k) for k in keys[0:3]], [(k, 0x200 + k) for k in keys[3:6]],
               [(keys[6], 0x300)]]
    lines = model.build_chain(TABLE, HEAD, entries, version=5)
    return model, desc, keys, lines


def snapshot(model):
    lines = DictLines()
    for line, value in model.lines.values.items():
        lines.write(line, value, model.lines.read(line)[1])
    return lines


def payload_addr(line, slot):
    return (line << 6) + 8 * (3 + 2 * slot)


def checker_for(model, initial):
    return Linearizer(model.descriptors, BANKS, initial.read, coupled_tables=(TABLE,))


def rejections(checker, history, final):
    return checker.check(history, final.read) + checker.order_mismatches


def probe_seeing_add(accept_probe, done_probe, accept_add, done_add, line, slot, key,
                     probe_port=0, add_port=0):
    """A Probe of key answered with the payload after an atomic add to its
    word, whatever the two intervals."""
    model, desc, keys, lines = chain_model()
    initial = snapshot(model)
    history = History()
    added = model.atomic(payload_addr(line, slot), ATOMIC_ADD, DELTA)
    seen = model.hash_op(OP_PROBE, TABLE, key)
    assert seen.result == RES_HIT
    history.add_hash(probe_port, accept_probe, done_probe, TABLE, OP_PROBE, key, 0, seen)
    history.add_atomic(add_port, accept_add, done_add, payload_addr(line, slot), ATOMIC_ADD,
                       DELTA, 0, added)
    return model, initial, history


# =============================================================================
# Later buckets: free while both are in flight
# =============================================================================
def test_probe_of_later_bucket_may_see_a_younger_atomic():
    # the atomic, accepted a cycle after the Probe from the same port, lands first
    model, desc, keys, lines = chain_model()
    model, initial, history = probe_seeing_add(10, 60, 11, 30, lines[2], 0, keys[6])
    checker = checker_for(model, initial)
    assert rejections(checker, history, snapshot(model)) == []
    # only the freedom of section 7.2 explains it; a check that kept acceptance
    # order for this pair would list the partition as an order mismatch
    assert len(checker.reordered) == 1


def test_probe_must_not_see_a_request_accepted_after_its_response():
    model, desc, keys, lines = chain_model()
    model, initial, history = probe_seeing_add(10, 60, 61, 80, lines[2], 0, keys[6])
    assert len(rejections(checker_for(model, initial), history, snapshot(model))) == 1


def test_request_accepted_in_the_response_cycle_is_ordered_after():
    # From another port, so only the rule and not port order decides. One cycle
    # earlier the pair is free; accepted in the cycle of the Probe's response the
    # atomic comes after it. A check that took "before the response" as "by the
    # response" would accept the second history.
    model, desc, keys, lines = chain_model()
    model, initial, history = probe_seeing_add(10, 60, 59, 80, lines[2], 0, keys[6], add_port=1)
    assert rejections(checker_for(model, initial), history, snapshot(model)) == []
    model, initial, history = probe_seeing_add(10, 60, 60, 80, lines[2], 0, keys[6], add_port=1)
    checker = checker_for(model, initial)
    assert len(rejections(checker, history, snapshot(model))) == 1
    assert checker.check(history, snapshot(model).read, acceptance_first=False) == []


# =============================================================================
# Orders with no exception
# =============================================================================
def test_hash_operations_of_one_chain_keep_acceptance_order():
    # The Probe, accepted first, sees the UpsertAdd of another port that was
    # accepted two cycles later. Plain linearizability accepts this, so a check
    # that freed hash operations of one chain among themselves would pass it.
    model, desc, keys, lines = chain_model()
    initial = snapshot(model)
    upsert = model.hash_op(OP_UPSERT_ADD, TABLE, keys[6], DELTA)
    probe = model.hash_op(OP_PROBE, TABLE, keys[6])
    history = History()
    history.add_hash(0, 10, 60, TABLE, OP_PROBE, keys[6], 0, probe)
    history.add_hash(1, 12, 40, TABLE, OP_UPSERT_ADD, keys[6], DELTA, upsert)
    checker = checker_for(model, initial)
    assert checker.check(history, snapshot(model).read) == []
    assert len(checker.order_mismatches) == 1
    assert checker.check(history, snapshot(model).read, acceptance_first=False) == []


def test_head_line_request_keeps_acceptance_order_against_its_chain():
    # As the first test, but the key and the atomic's word are in the head. A
    # check that freed requests to a head like those to later buckets would
    # pass it, and so does plain linearizability with the atomic on another port.
    model, desc, keys, lines = chain_model()
    model, initial, history = probe_seeing_add(10, 60, 11, 30, HEAD, 0, keys[0], add_port=1)
    checker = checker_for(model, initial)
    assert len(rejections(checker, history, snapshot(model))) == 1
    assert checker.check(history, snapshot(model).read, acceptance_first=False) == []


# =============================================================================
# Stores in L1s
# =============================================================================
def test_store_after_a_walk_that_the_grant_overtook():
    # A ReadUnique of the third bucket is accepted before an UpsertAdd of its
    # chain and granted after it, and the L1 stores once the UpsertAdd has
    # answered. The store counts from its own cycle against the chain; placed
    # at its grant's acceptance it would have to come before the UpsertAdd.
    model, desc, keys, lines = chain_model()
    initial = snapshot(model)
    upsert = model.hash_op(OP_UPSERT_ADD, TABLE, keys[6], DELTA)
    granted = model.lines.read(lines[2])
    history = History()
    history.add_read(2, 10, 60, lines[2], *granted)
    history.add_hash(1, 20, 40, TABLE, OP_UPSERT_ADD, keys[6], DELTA, upsert)
    history.add_store(2, 70, lines[2], 5, 0xABC, grant_accept=10)
    value, poison = granted
    model.lines.write(lines[2], value & ~(((1 << 64) - 1) << 320) | 0xABC << 320, poison)
    checker = checker_for(model, initial)
    assert rejections(checker, history, snapshot(model)) == []


def test_store_before_a_walk_is_seen_by_it():
    # The store is made before a Probe of the chain is accepted, in the word of
    # the Probe's key, and the Probe answers with the payload from before it. A
    # check that left stores free against the chain's walks would accept this.
    model, desc, keys, lines = chain_model()
    initial = snapshot(model)
    granted = model.lines.read(lines[2])
    probe = model.hash_op(OP_PROBE, TABLE, keys[6])
    history = History()
    history.add_read(2, 10, 30, lines[2], *granted)
    history.add_store(2, 35, lines[2], 3, 0xABC, grant_accept=10)
    history.add_hash(1, 40, 70, TABLE, OP_PROBE, keys[6], 0, probe)
    value, poison = granted
    model.lines.write(lines[2], value & ~(((1 << 64) - 1) << 192) | 0xABC << 192, poison)
    checker = checker_for(model, initial)
    assert len(rejections(checker, history, snapshot(model))) == 1


def issue_order_case(second_port):
    """Port 0 probes the third bucket's key and then a key of another chain
    of the bank, which is answered first. Port 1 then stores into the first
    key's payload word, and the first Probe answers with the stored value."""
    model, desc, keys, lines = chain_model()
    other = desc.head_of_index(2)
    assert other % BANKS == HEAD % BANKS and other != HEAD
    key = next(k for k in range(1, 1000) if desc.head(k) == other)
    model.hash_op(OP_INSERT, TABLE, key, 7)
    initial = snapshot(model)
    granted = model.lines.read(lines[2])
    other_probe = model.hash_op(OP_PROBE, TABLE, key)
    value, poison = granted
    model.lines.write(lines[2], value & ~(((1 << 64) - 1) << 192) | 0xABC << 192, poison)
    probe = model.hash_op(OP_PROBE, TABLE, keys[6])
    assert probe.value == 0xABC
    history = History()
    history.add_read(1, 2, 8, lines[2], *granted)
    history.add_hash(0, 10, 60, TABLE, OP_PROBE, keys[6], 0, probe)
    history.add_hash(second_port, 12, 20, TABLE, OP_PROBE, key, 0, other_probe)
    history.add_store(1, 30, lines[2], 3, 0xABC, grant_accept=2)
    return model, initial, history


def test_hash_operations_of_one_port_keep_issue_order():
    # The first Probe and the store are free, but the second Probe was answered
    # before the store and follows the first in its port's issue order. From
    # another port the second Probe is free. A check that dropped issue order
    # between hash operations of different chains, or the store's own interval,
    # would accept the first history.
    model, initial, history = issue_order_case(0)
    assert len(rejections(checker_for(model, initial), history, snapshot(model))) == 1
    model, initial, history = issue_order_case(2)
    assert rejections(checker_for(model, initial), history, snapshot(model)) == []
