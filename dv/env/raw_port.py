# -----------------------------------------------------------------------------
# raw_port.py : L1 model that can also send malformed request beats
# -----------------------------------------------------------------------------

from collections import deque

from .l1_bfm import NUM_IDS, REQ_CREDITS, L1Bfm

OP_PROBE = 5
OP_INSERT = 6
OP_UPSERT_ADD = 7
OP_DELETE = 8
OP_PIN = 9
OP_UNPIN = 10
OP_ATOMIC = 11

RES_ERROR = 8
RES_PIN_REFUSED = 9

PIN_STATUS_REFUSED = 2


class RawBeat:
    """One request beat sent as given. credit is False for a beat sent while
    the port holds no credit. respond tells whether the block must answer it;
    a beat that must not be answered leaves its ID to the request that holds
    it. at_cycle holds the beat until that cycle."""

    def __init__(self, opcode, req_id, addr=0, table=0, atomic_op=0, pin=0, data=0,
                 credit=True, respond=True, at_cycle=None, expect_result=RES_ERROR,
                 expect_data=0, expect_pin_status=0):
        self.opcode = opcode
        self.id = req_id
        self.addr = addr
        self.table = table
        self.atomic_op = atomic_op
        self.pin = pin
        self.data = data
        self.credit = credit
        self.respond = respond
        self.at_cycle = at_cycle
        self.expect_result = expect_result
        self.expect_data = expect_data
        self.expect_pin_status = expect_pin_status
        self.sent_cycle = None
        self.beats = []
        self.done_cycle = None

    @property
    def done(self):
        return self.done_cycle is not None

    def __repr__(self):
        return f"opcode {self.opcode} id {self.id} addr {self.addr:#x}"


class RawBfm(L1Bfm):
    def reset(self):
        super().reset()
        self.raw_queue = deque()
        self.raw_outstanding = {}
        self.raw_sent = []

    def idle(self):
        return super().idle() and not self.raw_queue and not self.raw_outstanding

    def free_ids(self):
        queued = {b.id for b in self.raw_queue if b.respond}
        return [i for i in range(NUM_IDS) if i not in self.outstanding
                and i not in self.raw_outstanding and i not in queued]

    def send_raw(self, beat):
        self.raw_queue.append(beat)
        return beat

    # -------------------------------------------------------------------------
    # Drive
    # -------------------------------------------------------------------------
    def drive(self, cycle, in_reset):
        out = super().drive(cycle, in_reset)
        if in_reset or not self.raw_queue or out["req_valid"] or self.second_beat is not None:
            return out
        beat = self.raw_queue[0]
        if beat.at_cycle is not None and cycle < beat.at_cycle:
            return out
        if beat.credit and self.credits == 0:
            return out
        if not beat.credit and self.credits != 0:
            return out
        if beat.respond and (beat.id in self.outstanding or beat.id in self.raw_outstanding):
            return out
        self.raw_queue.popleft()
        out.update(req_valid=1, req_opcode=beat.opcode, req_id=beat.id, req_addr=beat.addr,
                   req_table=beat.table, req_atomic_op=beat.atomic_op, req_pin=beat.pin,
                   req_data=beat.data)
        if beat.credit:
            self.credits -= 1
        beat.sent_cycle = cycle
        self.raw_sent.append(beat)
        if beat.respond:
            self.raw_outstanding[beat.id] = beat
        return out

    # -------------------------------------------------------------------------
    # Responses to raw beats: one beat with the expected result and data
    # -------------------------------------------------------------------------
    def _response_beat(self, cycle, sig):
        beat = self.raw_outstanding.get(sig["rsp_id"])
        if beat is None or self.rsp_current is not None:
            super()._response_beat(cycle, sig)
            return
        name = f"raw request {beat}"
        if not sig["rsp_last"]:
            self.fail(f"{name} answered with more than one beat at cycle {cycle}")
        checks = [("rsp_opcode", beat.opcode), ("rsp_result", beat.expect_result),
                  ("rsp_state", 0), ("rsp_pin_status", beat.expect_pin_status), ("rsp_data", beat.expect_data)]
        for field, expected in checks:
            if sig[field] != expected:
                self.fail(f"{name} answered {field[4:]} {sig[field]:#x}, expected "
                          f"{expected:#x}, at cycle {cycle}")
        beat.beats.append(dict(sig))
        beat.done_cycle = cycle
        del self.raw_outstanding[beat.id]

    def credits_home(self):
        return self.credits == REQ_CREDITS
