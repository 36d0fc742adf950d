# -----------------------------------------------------------------------------
# test_sweep.py : unit tests of the sweep and maintenance register models
# -----------------------------------------------------------------------------

from model import registers as regs
from model.coherent import E, M, S, CardMemory, CoherentModel
from model.hash_table import Descriptor
from model.sweep import SweepCheck, SweepScope


class Request:
    def __init__(self, line, opcode, accept_cycle, done_cycle=None):
        self.line = line
        self.opcode = opcode
        self.accept_cycle = accept_cycle
        self.done_cycle = accept_cycle + 10 if done_cycle is None else done_cycle


class Port:
    """Just enough of an L1 model for the sweep check."""

    def __init__(self, port):
        self.port = port
        self.lines = {}
        self.completed = []

    def state(self, line):
        entry = self.lines.get(line)
        return 0 if entry is None else entry[0]

    def hold(self, model, line, state):
        self.lines[line] = [state, None, False]
        model.set_state(self.port, line, state)


def setup(ports=2):
    memory = CardMemory()
    model = CoherentModel(ports, memory)
    return memory, model, [Port(p) for p in range(ports)]


# =============================================================================
# Scope
# =============================================================================
def test_range_scope_is_half_open():
    scope = SweepScope.by_range(0x10, 0x14)
    assert 0x10 in scope and 0x13 in scope
    assert 0x0F not in scope and 0x14 not in scope


def test_table_scope_holds_heads_and_overflow():
    desc = Descriptor(enable=True, log2_buckets=2, base=0x100, ovf_base=0x200, ovf_lines=3)
    scope = SweepScope.by_table(5, desc)
    assert scope.select(range(0xF0, 0x210)) == [0x100, 0x101, 0x102, 0x103,
                                                0x200, 0x201, 0x202]


def test_table_scope_at_the_top():
    top = 1 << 34
    desc = Descriptor(enable=True, log2_buckets=2, base=top - 2, ovf_base=top - 3, ovf_lines=8)
    scope = SweepScope.by_table(5, desc)
    assert scope.select(range(0, 8)) == [0, 1]
    assert scope.select(range(top - 8, top)) == [top - 3, top - 2, top - 1]


# =============================================================================
# Outcome at DONE
# =============================================================================
def test_clean_needs_the_value_written_before_start():
    memory, model, ports = setup()
    ports[0].hold(model, 0x10, E)
    value = model.store(0, 0x10, 0, 0xAB)
    check = SweepCheck(regs.OP_CLEAN, SweepScope.by_range(0x10, 0x11), model, ports, 100)
    assert check.finish(memory, 200)
    check = SweepCheck(regs.OP_CLEAN, SweepScope.by_range(0x10, 0x11), model, ports, 100)
    memory.write(0x10, value, False)
    ports[0].hold(model, 0x10, S)
    assert check.finish(memory, 200) == []


def test_clean_accepts_a_later_value():
    memory, model, ports = setup()
    ports[0].hold(model, 0x10, E)
    model.store(0, 0x10, 0, 0x1)
    check = SweepCheck(regs.OP_CLEAN, SweepScope.by_range(0x10, 0x11), model, ports, 100)
    later = model.store(0, 0x10, 1, 0x2)
    memory.write(0x10, later, False)
    ports[0].hold(model, 0x10, S)
    assert check.finish(memory, 200) == []
    assert model.watchers == []


def test_clean_faults_a_unique_holder_left_unique():
    memory, model, ports = setup()
    ports[1].hold(model, 0x10, E)
    check = SweepCheck(regs.OP_CLEAN, SweepScope.by_range(0x10, 0x11), model, ports, 100)
    assert check.finish(memory, 200)


def test_invalidate_faults_an_l1_copy_not_requested_again():
    memory, model, ports = setup()
    ports[0].hold(model, 0x10, S)
    ports[1].hold(model, 0x20, S)
    check = SweepCheck(regs.OP_INVALIDATE, SweepScope.by_range(0x10, 0x11), model, ports, 100)
    faults = check.finish(memory, 200)
    assert len(faults) == 1 and "0x10" in faults[0]


def test_invalidate_accepts_a_copy_requested_after_start():
    memory, model, ports = setup()
    ports[0].hold(model, 0x10, S)
    ports[0].completed.append(Request(0x10, 0, 120))
    check = SweepCheck(regs.OP_INVALIDATE, SweepScope.by_range(0x10, 0x11), model, ports, 100)
    assert check.finish(memory, 200) == []
    ports[0].completed[0].accept_cycle = 80
    ports[0].completed[0].done_cycle = 95
    check = SweepCheck(regs.OP_INVALIDATE, SweepScope.by_range(0x10, 0x11), model, ports, 100)
    assert check.finish(memory, 200)
    check = SweepCheck(regs.OP_INVALIDATE, SweepScope.by_range(0x10, 0x11), model, ports, 100,
                       slack=20)
    assert check.finish(memory, 200) == []


def test_request_waiting_at_start_may_keep_the_line_unless_its_fill_was_in_flight():
    memory, model, ports = setup()
    ports[0].hold(model, 0x10, E)
    ports[0].completed.append(Request(0x10, 1, 50, done_cycle=150))
    scope = SweepScope.by_range(0x10, 0x11)
    check = SweepCheck(regs.OP_INVALIDATE, scope, model, ports, 100)
    assert check.finish(memory, 200) == []
    check = SweepCheck(regs.OP_INVALIDATE, scope, model, ports, 100, fills={0x10})
    assert check.finish(memory, 200)
    ports[0].completed[0].done_cycle = 90
    check = SweepCheck(regs.OP_INVALIDATE, scope, model, ports, 100)
    assert check.finish(memory, 200)


def test_invalidate_drops_dirty_data_except_pinned():
    memory, model, ports = setup()
    for line in (0x10, 0x11):
        ports[0].hold(model, line, M)
        model.store(0, line, 0, 0x77)
        ports[0].lines.pop(line)
        model.set_state(0, line, 0)
    check = SweepCheck(regs.OP_INVALIDATE, SweepScope.by_range(0x10, 0x12), model, ports, 100,
                       pinned={0x11})
    assert check.finish(memory, 200) == []
    assert model.value(0x10) == memory.peek(0x10)
    assert model.value(0x11) != memory.peek(0x11)


# =============================================================================
# Registers
# =============================================================================
def test_start_ignored_while_busy():
    maint = regs.MaintRegisters()
    assert maint.write_ctrl(regs.maint_ctrl(regs.OP_CLEAN))
    maint.pinned_met(0x40)
    maint.pinned_met(0x80)
    assert not maint.write_ctrl(regs.maint_ctrl(regs.OP_INVALIDATE))
    assert maint.pinned_count == 2 and maint.addr_lo() == 0x40 << 6
    maint.complete()
    assert maint.status() == regs.MAINT_DONE
    assert maint.addr_hi() == regs.PINNED_ADDR_VALID
    maint.write_status(regs.MAINT_DONE)
    assert maint.write_ctrl(regs.maint_ctrl(regs.OP_CLEAN, table=3))
    assert maint.status() == regs.MAINT_BUSY and maint.pinned_count == 0
    assert maint.addr_hi() & regs.PINNED_ADDR_VALID == 0 and maint.addr_lo() == 0x40 << 6
    assert maint.ctrl == regs.MAINT_BY_TABLE | 3 << 12 | regs.OP_CLEAN << 4


def test_inject_arm_clears_and_keeps_fields():
    inject = regs.InjectRegister()
    inject.write(regs.ras_inject(regs.TARGET_STATE, 5, double=True))
    assert inject.armed and inject.bank == 5 and inject.double
    inject.fired()
    assert inject.value == regs.ras_inject(regs.TARGET_STATE, 5, double=True, arm=False)
    inject.write(regs.ras_inject(regs.TARGET_TAG, 1, double=True))
    assert not inject.double


def test_map_keeps_start_and_arm_out_of_quiet_writes():
    class Params:
        ports, banks, ways, mshrs, sets, bank_bits = 4, 2, 8, 4, 16, 1
    register_map = regs.RegisterMap(Params())
    assert register_map[regs.MAINT_CTRL].quiet(0xFFFF_FFFF) & regs.MAINT_START == 0
    assert register_map[regs.RAS_INJECT].quiet(0xFFFF_FFFF) & regs.INJECT_ARM == 0
    assert register_map[regs.IRQ_ENABLE].quiet(0xFF) == 0xFF
