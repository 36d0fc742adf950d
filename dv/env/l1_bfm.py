# -----------------------------------------------------------------------------
# l1_bfm.py : MESI L1 bus-functional model of one engine port
# -----------------------------------------------------------------------------

from collections import deque

from model.coherent import E, I, M, S, STATE_NAMES, join_beats, set_word, split_beats
from model.hash_table import (HASH_OP_NAMES, OP_ATOMIC, OP_PIN, OP_PROBE, OP_UNPIN, RES_OK,
                              Response)

OP_READ_SHARED = 0
OP_READ_UNIQUE = 1
OP_UPGRADE = 2
OP_WRITE_BACK = 3
OP_EVICT = 4

OP_NAMES = {OP_READ_SHARED: "ReadShared", OP_READ_UNIQUE: "ReadUnique",
            OP_UPGRADE: "Upgrade", OP_WRITE_BACK: "WriteBack", OP_EVICT: "Evict"}
OP_NAMES.update(HASH_OP_NAMES)
BUS_OPS = {"RS": OP_READ_SHARED, "RU": OP_READ_UNIQUE, "UPG": OP_UPGRADE,
           "WB": OP_WRITE_BACK, "EV": OP_EVICT}

SNP_INVALIDATE = 0
SNP_DOWNGRADE = 1
SNP_NAMES = ("Invalidate", "Downgrade")

PIN_NONE = 0
HASH_DATA_BITS = 96
ATOMIC_DATA_BITS = 64
ALLOWED = {"RS": (I,), "RU": (I,), "UPG": (S,), "WB": (M,), "EV": (S, E),
           "DROP": (S, E), "STORE": (E, M)}
REQ_CREDITS = 4
NUM_IDS = 32


class BfmConfig:
    def __init__(self, **overrides):
        self.rsp_stall = 0.0
        self.snp_stall = 0.0
        self.snoop_delay = (0, 0)
        self.max_outstanding = NUM_IDS
        self.wb_gap = 0.0
        for key, value in overrides.items():
            if not hasattr(self, key):
                raise KeyError(key)
            setattr(self, key, value)


class L1Op:
    """One step for a port: a bus request (RS, RU, UPG, WB, EV), a store to a
    held line (STORE) or a silent drop of a clean line (DROP)."""

    def __init__(self, kind, line, word=0, value=0, on_done=None, expect_state=None,
                 optional=False, pin=0):
        self.optional = optional
        self.pin = pin
        self.stray_pin = 0
        self.kind = kind
        self.line = line
        self.word = word
        self.value = value
        self.on_done = on_done
        self.expect_state = expect_state
        self.request = None

    def __repr__(self):
        return f"{self.kind}({self.line:#x})"


class HashOp(L1Op):
    """A hash operation (kind HASH) or an atomic (kind ATOMIC). extra holds
    bits that the opcode ignores: it is ORed into the unused data bits, and
    into the address, table or atomic fields that the opcode does not use."""

    def __init__(self, opcode, table=0, key=0, value=0, addr=0, atomic_op=0, compare=0,
                 pin=0, on_done=None, extra=None):
        atomic = opcode == OP_ATOMIC
        super().__init__("ATOMIC" if atomic else "HASH", addr >> 6 if atomic else None,
                         on_done=on_done)
        self.opcode = opcode
        self.table = table
        self.key = key
        self.value = value
        self.addr = addr
        self.atomic_op = atomic_op
        self.compare = compare
        self.pin = pin
        self.extra = extra

    def fields(self):
        extra = self.extra or {}
        if self.kind == "ATOMIC":
            data = (self.value & ((1 << 64) - 1)) | (self.compare & ((1 << 64) - 1)) << 64
            data |= extra.get("data", 0) << 128
            return {"req_addr": self.addr, "req_atomic_op": self.atomic_op,
                    "req_table": extra.get("table", 0), "req_pin": extra.get("pin", 0),
                    "req_data": data}
        data = (self.key & ((1 << 128) - 1)) | (self.value & ((1 << 64) - 1)) << 128
        data |= extra.get("data", 0) << 192
        return {"req_addr": extra.get("addr", 0), "req_atomic_op": extra.get("atomic_op", 0),
                "req_table": self.table, "req_pin": self.pin | extra.get("pin", 0),
                "req_data": data}

    def __repr__(self):
        if self.kind == "ATOMIC":
            return f"Atomic(op {self.atomic_op}, {self.addr:#x})"
        return f"{OP_NAMES[self.opcode]}(table {self.table}, key {self.key:#x})"


class PinOp(L1Op):
    """PIN (kind PIN) or UNPIN (kind UNPIN) of one line, sent as opcode 9 or
    10 with the line's byte address."""

    def __init__(self, kind, line, on_done=None, addr_low=0):
        super().__init__(kind, line, on_done=on_done)
        self.opcode = OP_PIN if kind == "PIN" else OP_UNPIN
        self.pin = int(kind == "PIN")
        self.addr_low = addr_low

    def fields(self):
        return {"req_addr": self.line << 6 | self.addr_low, "req_atomic_op": 0,
                "req_table": 0, "req_pin": self.stray_pin, "req_data": 0}

    def __repr__(self):
        return f"{self.kind}({self.line:#x})"


class Request:
    def __init__(self, op, opcode, req_id, line, accept_cycle, data=None):
        self.op = op
        self.opcode = opcode
        self.id = req_id
        self.line = line
        self.accept_cycle = accept_cycle
        self.data = data
        self.beats = []
        self.poison = 0
        self.first_beat_cycle = None
        self.done_cycle = None
        self.state = None
        self.with_data = False
        self.held_before = {}
        self.pin_status = None
        self.response = None


class L1Bfm:
    """Keeps MESI state per line, issues requests under credits and request
    IDs, answers snoops after a random delay with the state it held (M answers
    carry the line), also from its write-back buffer, and applies random
    backpressure on the response and snoop channels."""

    def __init__(self, port, model, config, rng, report, listener=None):
        self.port = port
        self.model = model
        self.config = config
        self.rng = rng
        self.report = report
        self.listener = listener
        self.traffic = None
        self.tracked = None
        self.reset()
        self.completed = []
        self.keep_completed = True
        self.credit_cycles = []

    def reset(self):
        self.credits = 0
        self.lines = {}
        self.wb_buffer = {}
        self.outstanding = {}
        self.line_busy = {}
        self.granted_at = {}
        self.queue = deque()
        self.second_beat = None
        self.snoops = []
        self.answer = None
        self.rsp_current = None
        self.drive_values = self._idle()
        self.snoop_count = 0
        self.wb_answers = 0
        self.dropped_ops = 0
        self.dropped_lines = set()

    @staticmethod
    def _idle():
        return {"req_valid": 0, "req_opcode": 0, "req_id": 0, "req_addr": 0,
                "req_table": 0, "req_atomic_op": 0, "req_pin": 0, "req_data": 0,
                "rsp_ready": 0, "snp_ready": 0, "snpr_valid": 0, "snpr_line": 0,
                "snpr_state": 0, "snpr_last": 0, "snpr_data": 0}

    # -------------------------------------------------------------------------
    # Queries
    # -------------------------------------------------------------------------
    def state(self, line):
        entry = self.lines.get(line)
        return I if entry is None else entry[0]

    def data(self, line):
        return self.lines[line][1]

    def idle(self):
        return not (self.queue or self.outstanding or self.second_beat
                    or self.snoops or self.answer or self.rsp_current)

    def free_ids(self):
        return [i for i in range(NUM_IDS) if i not in self.outstanding]

    def fail(self, message):
        self.report(f"port {self.port}: {message}")

    def enqueue(self, op):
        self.queue.append(op)

    # -------------------------------------------------------------------------
    # Drive
    # -------------------------------------------------------------------------
    def drive(self, cycle, in_reset):
        if in_reset:
            self.drive_values = self._idle()
            return self.drive_values
        rng, cfg = self.rng, self.config
        out = self._idle()
        out["rsp_ready"] = int(rng.random() >= cfg.rsp_stall)
        out["snp_ready"] = int(rng.random() >= cfg.snp_stall)

        self._drive_answer(cycle, out)
        self._drive_request(cycle, out)
        if self.traffic is not None:
            self.traffic.step(self, cycle)
        self.drive_values = out
        return out

    def _drive_answer(self, cycle, out):
        if self.answer is None:
            due = [s for s in self.snoops if s[0] <= cycle]
            if due:
                snoop = self.rng.choice(due)
                self.snoops.remove(snoop)
                self.answer = self._make_answer(cycle, snoop)
        if self.answer is not None:
            line, held, beats = self.answer
            out.update(snpr_valid=1, snpr_line=line, snpr_state=held,
                       snpr_last=int(len(beats) == 1), snpr_data=beats[0])

    def _make_answer(self, cycle, snoop):
        _, kind, line = snoop
        self.snoop_count += 1
        from_wb = line in self.wb_buffer
        if from_wb:
            self.wb_answers += 1
            held = M
            data = self.wb_buffer[line]
        else:
            held = self.state(line)
            data = self.lines[line][1] if held != I else 0
            if kind == SNP_INVALIDATE:
                self._set_state(line, I, cycle)
            elif held in (E, M):
                self._set_state(line, S, cycle, data, self.lines[line][2])
        if self.listener:
            self.listener.snoop_answered(self, kind, line, held, from_wb, cycle)
        self.dropped_lines.discard(line)
        beats = split_beats(data) if held == M else [0]
        return [line, held, beats]

    def _drive_request(self, cycle, out):
        if self.second_beat is not None:
            if self.credits == 0 or self.rng.random() < self.config.wb_gap:
                return
            request = self.second_beat
            self._put_beat(out, request, split_beats(request.data)[1])
            self.credits -= 1
            self.second_beat = None
            return
        while self.queue:
            op = self.queue[0]
            if op.kind in ("STORE", "DROP"):
                if op.line in self.line_busy:
                    return
                self.queue.popleft()
                if op.optional and self.state(op.line) not in ALLOWED[op.kind]:
                    self.dropped_ops += 1
                    continue
                self._local_op(op, cycle)
                continue
            if not self._can_issue(op):
                return
            self.queue.popleft()
            if op.optional and self.state(op.line) not in ALLOWED[op.kind]:
                self.dropped_ops += 1
                continue
            self._issue(op, cycle, out)
            return

    def _can_issue(self, op):
        if self.credits < 1 or len(self.outstanding) >= self.config.max_outstanding:
            return False
        if op.kind in ("HASH", "PIN", "UNPIN"):
            return True
        if op.kind == "ATOMIC":
            return op.line not in self.wb_buffer
        if op.line in self.line_busy or op.line in self.wb_buffer:
            return False
        return True

    def _issue(self, op, cycle, out):
        if op.kind in ("HASH", "ATOMIC", "PIN", "UNPIN"):
            self._issue_hash(op, cycle, out)
            return
        opcode = BUS_OPS[op.kind]
        state = self.state(op.line)
        if state not in ALLOWED[op.kind]:
            raise AssertionError(f"port {self.port}: test asked for {op} in state "
                                 f"{STATE_NAMES[state]}")
        req_id = self.rng.choice(self.free_ids())
        data = None
        if op.kind == "WB":
            data = self.lines[op.line][1]
            self.wb_buffer[op.line] = data
            self._set_state(op.line, I, cycle)
        elif op.kind == "EV":
            self._set_state(op.line, I, cycle)
        request = Request(op, opcode, req_id, op.line, cycle, data)
        request.held_before = self.model.holders(op.line, exclude=self.port)
        op.request = request
        self.outstanding[req_id] = request
        self.line_busy[op.line] = request
        self._put_beat(out, request, split_beats(data)[0] if data is not None else 0)
        out["req_pin"] = op.pin if op.kind in ("RS", "RU") else op.stray_pin
        self.credits -= 1
        if op.kind == "WB":
            self.second_beat = request
        if self.listener:
            self.listener.request_accepted(self, request, cycle)

    def _issue_hash(self, op, cycle, out):
        req_id = self.rng.choice(self.free_ids())
        request = Request(op, op.opcode, req_id, op.line, cycle)
        if op.line is not None:
            request.held_before = self.model.holders(op.line, exclude=self.port)
        op.request = request
        self.outstanding[req_id] = request
        out.update(req_valid=1, req_opcode=op.opcode, req_id=req_id, **op.fields())
        self.credits -= 1
        if self.listener:
            self.listener.request_accepted(self, request, cycle)

    def _put_beat(self, out, request, data):
        out.update(req_valid=1, req_opcode=request.opcode, req_id=request.id,
                   req_addr=request.line << 6, req_data=data)

    def _local_op(self, op, cycle):
        state = self.state(op.line)
        if op.kind == "STORE":
            if state not in (E, M):
                raise AssertionError(f"port {self.port}: store to {op.line:#x} held "
                                     f"{STATE_NAMES[state]}")
            if state == E:
                self._set_state(op.line, M, cycle, self.lines[op.line][1])
            value = self.model.store(self.port, op.line, op.word, op.value)
            if self.tracked is not None and op.line in self.tracked.lines:
                # the line's value is the checker's; the L1 copy is the base
                value = set_word(self.lines[op.line][1], op.word, op.value)
                self.model.values[op.line] = value
                self.tracked.store(self, op.line, op.word, op.value, cycle,
                                   self.granted_at.get(op.line, cycle))
            self.lines[op.line] = [M, value, False]
        elif op.kind == "DROP":
            if state not in (S, E):
                raise AssertionError(f"port {self.port}: drop of {op.line:#x} held "
                                     f"{STATE_NAMES[state]}")
            self._set_state(op.line, I, cycle)
            self.dropped_lines.add(op.line)
        if op.on_done:
            op.on_done(op)

    def store(self, line, word, value, cycle):
        """Store from random traffic: line must be held E or M."""
        self._local_op(L1Op("STORE", line, word, value), cycle)

    def _set_state(self, line, state, cycle, data=None, poisoned=False):
        if self.listener:
            self.listener.trace(line, f"port {self.port} now {STATE_NAMES[state]}")
        if state == I:
            self.lines.pop(line, None)
        else:
            self.lines[line] = [state, data, poisoned]
            self.dropped_lines.discard(line)
        self.model.set_state(self.port, line, state, cycle)

    # -------------------------------------------------------------------------
    # Sample
    # -------------------------------------------------------------------------
    def sample(self, cycle, sig):
        drv = self.drive_values
        if sig["req_credit"]:
            self.credits += 1
            self.credit_cycles.append(cycle)
            if self.credits > REQ_CREDITS:
                self.fail(f"credit returned beyond {REQ_CREDITS} at cycle {cycle}")
        if drv["rsp_ready"] and sig["rsp_valid"]:
            self._response_beat(cycle, sig)
        if drv["snp_ready"] and sig["snp_valid"]:
            low, high = self.config.snoop_delay
            delay = self.rng.randint(low, high) if high else 0
            self.snoops.append((cycle + 1 + delay, sig["snp_kind"], sig["snp_line"]))
            if self.listener:
                self.listener.snoop_received(self, sig["snp_kind"], sig["snp_line"], cycle)
        if drv["snpr_valid"] and sig["snpr_ready"]:
            beats = self.answer[2]
            beats.pop(0)
            if not beats:
                self.answer = None

    def _response_beat(self, cycle, sig):
        rsp_id = sig["rsp_id"]
        if self.rsp_current is not None and self.rsp_current.id != rsp_id:
            self.fail(f"response beat for id {rsp_id} at cycle {cycle} splits the "
                      f"response of id {self.rsp_current.id}")
            return
        request = self.outstanding.get(rsp_id)
        if request is None:
            self.fail(f"response for id {rsp_id} (opcode {sig['rsp_opcode']}) at cycle "
                      f"{cycle} with no request outstanding")
            return
        if sig["rsp_opcode"] != request.opcode:
            self.fail(f"response for id {rsp_id} carries opcode {sig['rsp_opcode']}, "
                      f"request was {OP_NAMES[request.opcode]}")
        if request.first_beat_cycle is None:
            request.first_beat_cycle = cycle
        request.beats.append(sig["rsp_data"])
        request.poison |= sig["rsp_poison"] << (4 * (len(request.beats) - 1))
        request.result = sig["rsp_result"]
        request.state = sig["rsp_state"]
        request.pin_status = sig["rsp_pin_status"]
        if not sig["rsp_last"]:
            if len(request.beats) >= 2:
                self.fail(f"response for id {rsp_id} runs past two beats")
            self.rsp_current = request
            return
        self.rsp_current = None
        del self.outstanding[rsp_id]
        if self.line_busy.get(request.line) is request:
            del self.line_busy[request.line]
        request.done_cycle = cycle
        self._complete(request, cycle)

    def _complete(self, request, cycle):
        if request.opcode >= OP_PROBE:
            self._complete_hash(request, cycle)
            return
        name = OP_NAMES[request.opcode]
        line = request.line
        beats = len(request.beats)
        tracked = self.tracked is not None and line in self.tracked.lines
        if request.result != RES_OK:
            self.fail(f"{name} of {line:#x} id {request.id} answered result "
                      f"{request.result} at cycle {cycle}")
        if not request.op.pin and request.pin_status != PIN_NONE:
            self.fail(f"{name} of {line:#x} id {request.id} answered pin status "
                      f"{request.pin_status} without the pin flag at cycle {cycle}")
        if request.opcode in (OP_READ_SHARED, OP_READ_UNIQUE, OP_UPGRADE):
            expected = (S, E) if request.opcode == OP_READ_SHARED else (E,)
            if request.state not in expected:
                self.fail(f"{name} of {line:#x} granted "
                          f"{STATE_NAMES[request.state]} at cycle {cycle}")
            if request.opcode == OP_UPGRADE and beats == 1:
                held = self.state(line)
                if held != S:
                    self.fail(f"Upgrade of {line:#x} granted without data at cycle "
                              f"{cycle}, but the port was invalidated (holds "
                              f"{STATE_NAMES[held]})")
                else:
                    _, value, poisoned = self.lines[line]
                    if tracked:
                        self.tracked.read(self, request, value, int(poisoned))
                    else:
                        self.model.check_read(self.port, line, value, int(poisoned),
                                              cycle, since=request.accept_cycle, exclusive=True)
                    self._set_state(line, E, cycle, value, poisoned)
                    self.granted_at[line] = request.accept_cycle
            elif beats != 2:
                self.fail(f"{name} of {line:#x} answered with {beats} beat(s) at cycle {cycle}")
            else:
                request.with_data = True
                value = join_beats(request.beats)
                poisoned = request.poison
                self._set_state(line, request.state, cycle, value, poisoned)
                if tracked:
                    self.tracked.read(self, request, value, request.poison)
                else:
                    self.model.check_read(self.port, line, value, request.poison, cycle,
                                          since=request.accept_cycle,
                                          exclusive=request.state == E)
                if request.state == E:
                    self.granted_at[line] = request.accept_cycle
        else:
            if beats != 1:
                self.fail(f"{name} of {line:#x} acknowledged with {beats} beats")
            if request.opcode == OP_WRITE_BACK:
                self.wb_buffer.pop(line, None)
        op = request.op
        if op.expect_state is not None and request.state != op.expect_state and \
                request.opcode in (OP_READ_SHARED, OP_READ_UNIQUE, OP_UPGRADE):
            self.fail(f"{name} of {line:#x} granted {STATE_NAMES[request.state]}, "
                      f"expected {STATE_NAMES[op.expect_state]}")
        if self.keep_completed:
            self.completed.append(request)
        if self.listener:
            self.listener.request_done(self, request, cycle)
        if op.on_done:
            op.on_done(op)

    # -------------------------------------------------------------------------
    # Hash operations, pins and atomics: one beat, state I, fields zero
    # -------------------------------------------------------------------------
    def _complete_hash(self, request, cycle):
        name = OP_NAMES.get(request.opcode, f"opcode {request.opcode}")
        what = f"{name} id {request.id} answered at cycle {cycle}"
        op = request.op
        if len(request.beats) != 1:
            self.fail(f"{what} with {len(request.beats)} beats")
        if request.state != I:
            self.fail(f"{what} with state {STATE_NAMES[request.state]}, expected I")
        if not getattr(op, "pin", 0) and request.pin_status != PIN_NONE:
            self.fail(f"{what} with pin status {request.pin_status} without the pin flag")
        data = request.beats[0]
        atomic = request.opcode == OP_ATOMIC
        width = ATOMIC_DATA_BITS if atomic else HASH_DATA_BITS
        if data >> width:
            self.fail(f"{what} with data bits above {width - 1} set ({data:#x})")
        if atomic and request.result != RES_OK and data:
            self.fail(f"{what} with result {request.result} and old value {data:#x}, "
                      f"expected zero")
        request.response = Response(request.result, data & ((1 << 64) - 1),
                                    0 if atomic else data >> 64)
        if self.keep_completed:
            self.completed.append(request)
        if self.listener:
            self.listener.request_done(self, request, cycle)
        if op.on_done:
            op.on_done(op)
