# -----------------------------------------------------------------------------
# test_port_witness.py : self-tests of the cross-chain port-order witness
# -----------------------------------------------------------------------------

from model.coherent import set_word
from model.hash_table import (OP_DELETE, OP_PROBE, OP_UPSERT_ADD, RES_HIT, RES_MISS, Bucket,
                              Descriptor, DictLines, HashTableModel, Response)
from model.linearize import History, Linearizer
from model.port_order import PortOrderWitness

BANKS = 2
TABLE = 0
PAYLOAD_WORD = 3


def two_chains():
    """Heads X (bank 0) and Y (bank 1) of one table of chain limit 1, key A
    stored in X with payload 1 and key B in Y with payload 0xB."""
    desc = Descriptor(enable=True, chain_limit=1, log2_buckets=1, base=0x1000,
                      ovf_base=0x2000, ovf_lines=0)
    head_x, head_y = desc.head_of_index(0), desc.head_of_index(1)
    key_a = next(k for k in range(1, 1000) if desc.head(k) == head_x)
    key_b = next(k for k in range(1, 1000) if desc.head(k) == head_y)
    lines = DictLines()
    lines.write(head_x, Bucket(False, version=4, occupancy=1, slots=[(key_a, 1), (0, 0),
                                                                      (0, 0)]).value(), 0)
    lines.write(head_y, Bucket(False, version=9, occupancy=1, slots=[(key_b, 0xB), (0, 0),
                                                                      (0, 0)]).value(), 0)
    model = HashTableModel(DictLines(default=lambda line: lines.read(line)[0]), BANKS)
    model.set_descriptor(TABLE, desc)
    return desc, lines, model, head_x, key_a, key_b


def recalled_store(delete_done, reader_accept, reader_done):
    """Port 2 owns X and stores payload 3 at cycle 60. Port 0 probes A from
    cycle 10 and is answered with that payload at 80, and deletes B from
    cycle 20. Port 1 probes B from reader_accept."""
    desc, lines, model, head_x, key_a, key_b = two_chains()
    history = History()
    value, _ = lines.read(head_x)
    history.add_read(2, 5, 8, head_x, value, 0)
    history.add_store(2, 60, head_x, PAYLOAD_WORD, 3, grant_accept=5)
    model.lines.write(head_x, set_word(value, PAYLOAD_WORD, 3), 0)
    history.add_hash(0, 10, 80, TABLE, OP_PROBE, key_a, 0, model.hash_op(OP_PROBE, TABLE, key_a))
    deleted = model.hash_op(OP_DELETE, TABLE, key_b)
    history.add_hash(0, 20, delete_done, TABLE, OP_DELETE, key_b, 0, deleted)
    history.add_hash(1, reader_accept, reader_done, TABLE, OP_PROBE, key_b, 0,
                     model.hash_op(OP_PROBE, TABLE, key_b))
    assert history.ops[2].observed.value == 3 and deleted.result == RES_HIT
    checker = Linearizer([desc] + [Descriptor()] * 15, BANKS, lines.read)
    return checker, history, model.lines.read


def test_witness_accepts_a_recall_that_holds_the_port():
    checker, history, final = recalled_store(delete_done=90, reader_accept=95, reader_done=99)
    assert checker.check(history, final) == []
    witness = PortOrderWitness(checker)
    assert witness.faults(history, final) == []
    assert witness.delayed() == {"line order": 1, "issue order": 1}


def test_witness_rejects_a_younger_operation_ahead_of_a_recall():
    # port 1 misses B before the store that port 0's older Probe returns
    checker, history, final = recalled_store(delete_done=85, reader_accept=40, reader_done=50)
    assert history.ops[-1].observed.result == RES_MISS
    assert checker.check(history, final) == []
    faults = PortOrderWitness(checker).faults(history, final)
    assert len(faults) == 1
    steps = faults[0].splitlines()
    assert "port 1 [40, 50] Probe" in steps[0] and "earliest cycle is 60" in steps[0]
    assert "Delete" in steps[1] and "(line order)" in steps[1]
    assert "Probe" in steps[2] and "(issue order)" in steps[2]
    assert "store" in steps[3] and "its own cycle" in steps[4]


def test_witness_rejects_responses_out_of_issue_order():
    desc, lines, model, head_x, key_a, key_b = two_chains()
    history = History()
    history.add_hash(0, 10, 40, TABLE, OP_PROBE, key_a, 0, model.hash_op(OP_PROBE, TABLE, key_a))
    history.add_hash(0, 11, 30, TABLE, OP_UPSERT_ADD, key_b, 5,
                     model.hash_op(OP_UPSERT_ADD, TABLE, key_b, 5))
    checker = Linearizer([desc] + [Descriptor()] * 15, BANKS, lines.read)
    faults = PortOrderWitness(checker).faults(history, model.lines.read)
    assert len(faults) == 1 and "delivered before" in faults[0]


def test_witness_rejects_a_partition_out_of_acceptance_order():
    desc, lines, model, head_x, key_a, key_b = two_chains()
    history = History()
    history.add_hash(0, 10, 40, TABLE, OP_DELETE, key_a, 0, Response(RES_HIT, 1, 5))
    history.add_hash(1, 12, 20, TABLE, OP_PROBE, key_a, 0, Response(RES_HIT, 1, 4))
    model.hash_op(OP_DELETE, TABLE, key_a)
    checker = Linearizer([desc] + [Descriptor()] * 15, BANKS, lines.read)
    assert checker.check(history, model.lines.read) == []
    faults = PortOrderWitness(checker).faults(history, model.lines.read)
    assert len(faults) == 1 and "does not fit acceptance order" in faults[0]
