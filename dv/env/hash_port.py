# -----------------------------------------------------------------------------
# hash_port.py : L1 model that also sends hash operations and atomics
# -----------------------------------------------------------------------------

from .raw_port import OP_ATOMIC, RawBeat, RawBfm

KEY_MASK_16 = (1 << 128) - 1
WORD_MASK = (1 << 64) - 1


class HashRequest(RawBeat):
    """A hash operation or an atomic whose one-beat response is kept for the
    test to judge. at_cycle holds the beat until that cycle."""

    def __init__(self, opcode, req_id, table=0, key=0, value=0, addr=0, atomic_op=0,
                 operand=0, compare=0, pin=0, at_cycle=None, tag=None):
        if opcode == OP_ATOMIC:
            data = (operand & WORD_MASK) | (compare & WORD_MASK) << 64
        else:
            data = (key & KEY_MASK_16) | (value & WORD_MASK) << 128
        super().__init__(opcode, req_id, addr=addr, table=table, atomic_op=atomic_op, pin=pin,
                         data=data, at_cycle=at_cycle)
        self.key = key
        self.value = value
        self.operand = operand
        self.compare = compare
        self.tag = tag
        self.port = None
        self.response = None

    @property
    def result(self):
        return self.response["rsp_result"]

    @property
    def rsp_data(self):
        return self.response["rsp_data"]

    def __repr__(self):
        if self.opcode == OP_ATOMIC:
            return f"atomic op {self.atomic_op} at {self.addr:#x} id {self.id}"
        return f"opcode {self.opcode} table {self.table} key {self.key:#x} id {self.id}"


class HashBfm(RawBfm):
    """Raw beats keep their ERROR check; a HashRequest keeps its response,
    which must be one beat that echoes the opcode and grants no state."""

    def send_hash(self, request):
        request.port = self.port
        return self.send_raw(request)

    def _response_beat(self, cycle, sig):
        request = self.raw_outstanding.get(sig["rsp_id"])
        if not isinstance(request, HashRequest) or self.rsp_current is not None:
            super()._response_beat(cycle, sig)
            return
        name = f"port {self.port} {request}"
        if not sig["rsp_last"]:
            self.fail(f"{name} answered with more than one beat at cycle {cycle}")
        if sig["rsp_opcode"] != request.opcode:
            self.fail(f"{name} answered opcode {sig['rsp_opcode']} at cycle {cycle}")
        if sig["rsp_state"] != 0:
            self.fail(f"{name} granted state {sig['rsp_state']} at cycle {cycle}")
        if sig["rsp_pin_status"] != 0:
            self.fail(f"{name} answered pin status {sig['rsp_pin_status']} at cycle {cycle}")
        request.response = dict(sig)
        request.done_cycle = cycle
        del self.raw_outstanding[request.id]
