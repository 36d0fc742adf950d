# -----------------------------------------------------------------------------
# test_waiter_judge.py : serial-order judge of the port waiter tests
# -----------------------------------------------------------------------------

from model.coherent import set_word
from model.hash_table import (ATOMIC_ADD, OP_DELETE, OP_INSERT, OP_PROBE, Descriptor,
                              DictLines, HashTableModel)
from model.pin_table import PIN_NONE, PIN_PINNED
from tests import hash_expect as hx
from tests.test_port_waiters import WaiterEvent, WaiterJudge

BANKS = 2
STORE_WORD = 3
LATE = 0x73


# =============================================================================
# Set-up
# =============================================================================
def descriptors():
    tables = [Descriptor() for _ in range(16)]
    tables[1] = Descriptor(True, False, 1, 4, 0x1000, 0x4000, 16)
    tables[2] = Descriptor(True, False, 1, 4, 0x1100, 0x4100, 16)
    tables[3] = Descriptor(True, False, 1, 4, 0x1200, 0x4200, 16)
    tables[4] = Descriptor(True, False, 2, 4, 0x1300, 0x4300, 16)
    tables[5] = Descriptor(True, False, 2, 4, 0x1400, 0x4400, 16)
    return tables


def key_of(desc, head, skip=0):
    key = 1
    while True:
        if desc.head(key) == head:
            if skip == 0:
                return key
            skip -= 1
        key += 1


class Round:
    """Lines before a round, the operations by name, and serial runs of
    them through the model."""

    def __init__(self, lines, ops, times):
        self.tables = descriptors()
        self.lines = lines
        self.ops = ops
        self.times = times
        self.bump = {(bank, table): desc.bump_start(bank, BANKS)
                     for bank in range(BANKS) for table, desc in enumerate(self.tables)}

    def model(self):
        model = HashTableModel(DictLines(default=lambda line: self.lines.get(line, 0)), BANKS)
        for table, desc in enumerate(self.tables):
            model.set_descriptor(table, desc, reset_bump=False)
        model.bump = dict(self.bump)
        return model

    def run(self, order):
        """Responses of the named operations applied in order, and the final
        lines."""
        model, seen = self.model(), {}
        for name in order:
            kind, *args = self.ops[name]
            if kind == "store":
                line, word, value = args
                model.lines.write(line, set_word(model.lines.read(line)[0], word, value), 0)
            elif kind == "atomic":
                response = model.atomic(*args)
                seen[name] = (response.result, response.data(atomic=True))
            else:
                opcode, table, key, value, pin = args
                response = model.hash_op(opcode, table, key, value)
                seen[name] = (response.result, response.data())
                if pin:
                    seen[name] += (PIN_PINNED if response.result == hx.HIT else PIN_NONE,)
        return seen, {line: model.lines.read(line) for line in self.lines}

    def events(self, seen):
        out = []
        for name, (kind, *args) in self.ops.items():
            port, accept, answer = self.times[name]
            if kind == "store":
                line, word, value = args
                out.append(WaiterEvent.store(port, line, word, value, accept))
            elif kind == "atomic":
                addr, op, operand = args
                out.append(WaiterEvent("atomic", port, accept, answer, atomic_op=op,
                                       line=addr >> 6, word=(addr >> 3) & 7, value=operand,
                                       observed=seen[name]))
            else:
                opcode, table, key, value, pin = args
                out.append(WaiterEvent("hash", port, accept, answer, pin=pin, opcode=opcode,
                                       table=table, key=key, value=value, observed=seen[name]))
        return out

    def allowed(self, seen, final):
        judge = WaiterJudge(self.lines, self.tables, self.bump, BANKS)
        return judge.witness(self.events(seen), final, {}) is not None


def chain_round(pin=False):
    """The waiter shape of review case H-1 with its cycles from a run."""
    tables = descriptors()
    head_x, head_y, head_e = 0x1000, 0x1101, 0x1201
    x, y, e = key_of(tables[1], head_x), key_of(tables[2], head_y), key_of(tables[3], head_e)
    lines = {head_x: hx.make_bucket(False, [(0, x, 0x58)], version=3),
             head_y: hx.make_bucket(False, [(0, y, 0x72)], version=4),
             head_e: hx.make_bucket(False, [(0, e, 0x4E)], version=5)}
    ops = {"probe_y": ("hash", OP_PROBE, 2, y, 0, 0),
           "delete_x": ("hash", OP_DELETE, 1, x, 0, 0),
           "probe_x": ("hash", OP_PROBE, 1, x, 0, int(pin)),
           "delete_e": ("hash", OP_DELETE, 3, e, 0, 0),
           "probe_e": ("hash", OP_PROBE, 3, e, 0, 0),
           "store": ("store", head_y, STORE_WORD, LATE)}
    times = {"probe_y": (1, 379, 721), "delete_x": (1, 389, 738), "probe_x": (0, 399, 751),
             "delete_e": (0, 409, 752), "probe_e": (3, 424, 449), "store": (2, 451, 451)}
    return Round(lines, ops, times)


# =============================================================================
# Cases
# =============================================================================
def test_chain_outcome_of_the_review_is_rejected():
    case = chain_round()
    seen, _ = case.run(["delete_x", "probe_x", "delete_e", "probe_e", "store", "probe_y"])
    _, final = case.run(["probe_y", "delete_x", "probe_x", "delete_e", "probe_e", "store"])
    assert not case.allowed(seen, final)


def test_chain_outcomes_in_issue_order_are_allowed():
    case = chain_round()
    for order in (["probe_y", "delete_x", "probe_x", "delete_e", "probe_e", "store"],
                  ["probe_x", "delete_e", "probe_e", "store", "probe_y", "delete_x"],
                  ["probe_e", "store", "probe_y", "delete_x", "probe_x", "delete_e"]):
        seen, final = case.run(order)
        assert case.allowed(seen, final), order


def test_lost_update_in_the_final_lines_is_rejected():
    case = chain_round()
    seen, final = case.run(["probe_y", "delete_x", "probe_x", "delete_e", "probe_e", "store"])
    final[0x1000] = (case.lines[0x1000], 0)
    assert not case.allowed(seen, final)


def test_pin_status_follows_the_result():
    case = chain_round(pin=True)
    order = ["probe_y", "delete_x", "probe_x", "delete_e", "probe_e", "store"]
    seen, final = case.run(order)
    assert case.allowed(seen, final)
    result, data, _ = seen["probe_x"]
    seen["probe_x"] = (result, data, PIN_PINNED)
    assert not case.allowed(seen, final)


def test_overflow_lines_follow_the_serial_order():
    tables = descriptors()
    head_a, head_b, head_y, head_e = 0x1300, 0x1302, 0x1101, 0x1201
    full_a = [key_of(tables[4], head_a, n) for n in range(4)]
    full_b = [key_of(tables[4], head_b, n) for n in range(4)]
    y, e = key_of(tables[2], head_y), key_of(tables[3], head_e)
    lines = {head_a: hx.make_bucket(False, [(s, k, s) for s, k in enumerate(full_a[:3])]),
             head_b: hx.make_bucket(False, [(s, k, s) for s, k in enumerate(full_b[:3])]),
             head_y: hx.make_bucket(False, [(0, y, 0x72)], version=4),
             head_e: hx.make_bucket(False, [(0, e, 0x4E)], version=5),
             0x4300: 0, 0x4302: 0}
    ops = {"probe_y": ("hash", OP_PROBE, 2, y, 0, 0),
           "insert_a": ("hash", OP_INSERT, 4, full_a[3], 0xA0, 0),
           "insert_b": ("hash", OP_INSERT, 4, full_b[3], 0xB0, 0),
           "delete_e": ("hash", OP_DELETE, 3, e, 0, 0),
           "probe_e": ("hash", OP_PROBE, 3, e, 0, 0),
           "store": ("store", head_y, STORE_WORD, LATE)}
    times = {"probe_y": (1, 520, 862), "insert_a": (1, 530, 893), "insert_b": (0, 540, 906),
             "delete_e": (0, 550, 907), "probe_e": (3, 565, 590), "store": (2, 592, 592)}
    case = Round(lines, ops, times)

    # the Insert accepted first took the lower line although port 3 saw the Delete
    seen, final = case.run(["probe_y", "insert_a", "insert_b", "delete_e", "probe_e", "store"])
    late, _ = case.run(["insert_b", "delete_e", "probe_e", "store", "probe_y", "insert_a"])
    seen.update(probe_y=late["probe_y"], probe_e=late["probe_e"])
    assert not case.allowed(seen, final)
    seen, final = case.run(["insert_b", "delete_e", "probe_e", "store", "probe_y", "insert_a"])
    assert case.allowed(seen, final)


def test_later_bucket_written_after_the_observer_is_rejected():
    tables = descriptors()
    head, later, head_e = 0x1400, 0x4400, 0x1201
    x, e = key_of(tables[5], head), key_of(tables[3], head_e)
    lines = {head: hx.make_bucket(False, [], next_addr=later << 6, version=1),
             later: hx.make_bucket(False, [(0, x, 5)], version=2),
             head_e: hx.make_bucket(False, [(0, e, 0x4E)], version=5)}
    word = hx.Layout(False).payload_at(0) // 8
    ops = {"probe_x": ("hash", OP_PROBE, 5, x, 0, 0),
           "delete_e": ("hash", OP_DELETE, 3, e, 0, 0),
           "probe_e": ("hash", OP_PROBE, 3, e, 0, 0),
           "atomic": ("atomic", later << 6 | word << 3, ATOMIC_ADD, 100)}
    times = {"probe_x": (0, 281, 386), "delete_e": (0, 282, 387), "probe_e": (3, 302, 319),
             "atomic": (2, 320, 335)}
    case = Round(lines, ops, times)

    seen, final = case.run(["delete_e", "probe_e", "atomic", "probe_x"])
    assert not case.allowed(seen, final)
    seen, final = case.run(["probe_x", "delete_e", "probe_e", "atomic"])
    assert case.allowed(seen, final)
