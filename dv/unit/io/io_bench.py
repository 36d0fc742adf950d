# -----------------------------------------------------------------------------
# io_bench.py : host port bench, AXI rules and a bank model
# -----------------------------------------------------------------------------

import random
from collections import deque

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge
from cocotbext.axi import AxiBus
from cocotbext.axi.axi_channels import (AxiARSource, AxiAWSource, AxiBSink, AxiRSink,
                                        AxiWSource)

from model.host import beat_addresses, beat_bytes

# =============================================================================
# Constants from the specification
# =============================================================================
LINE = 64
LANES = 32
SRC_IO = 16
OP_IO_READ = 16
OP_IO_WRITE = 17
RES_OK = 0
RES_POISON = 7
RES_ERROR = 8
OKAY = 0
SLVERR = 2
FIXED, INCR, WRAP = 0, 1, 2
ERR_UNIT_IO = 16
ERR_IO_FIXED_BURST = 17
IO_MSGS = 8
NUM_IDS = 32

# request beat fields, most significant first
REQ_FIELDS = [("src", 5), ("id", 5), ("opcode", 5), ("line", 34), ("offset", 6),
              ("atomic_op", 4), ("table_id", 4), ("key16", 1), ("chain_limit_m1", 2),
              ("pin", 1), ("strobe", 32), ("beat", 1), ("last", 1), ("data", 256)]
REQ_W = sum(width for _, width in REQ_FIELDS)


class BenchError(Exception):
    pass


def check(condition, message):
    if not condition:
        raise BenchError(message)


def decode_req(value):
    fields = {}
    shift = REQ_W
    for name, width in REQ_FIELDS:
        shift -= width
        fields[name] = (value >> shift) & ((1 << width) - 1)
    return fields


# =============================================================================
# AXI burst rules
# =============================================================================
def lane_mask(addr, size):
    mask = 0
    for byte in beat_bytes(addr, size):
        mask |= 1 << (byte % LANES)
    return mask


class Burst:
    """One AXI burst and what it must do to the line memory."""

    def __init__(self, write, axi_id, addr, length, size, burst, strobes=None, data=None):
        self.write = write
        self.axi_id = axi_id
        self.addr = addr
        self.length = length
        self.size = size
        self.burst = burst
        self.beats = beat_addresses(addr, length, size, burst)
        self.beat_lines = [a // LINE for a in self.beats]
        # distinct lines in first-touch order
        self.lines = []
        for line in self.beat_lines:
            if line not in self.lines:
                self.lines.append(line)
        if strobes is not None:
            strobes = [strobes[k] & lane_mask(a, size) for k, a in enumerate(self.beats)]
        self.data = data
        self.strobes = strobes
        self.expected_ops = {}
        if write and burst != FIXED:
            for k, addr_k in enumerate(self.beats):
                line = addr_k // LINE
                mask, values = self.expected_ops.setdefault(line, [0, bytearray(LINE)])
                for byte in beat_bytes(addr_k, size):
                    lane = byte % LANES
                    if (strobes[k] >> lane) & 1:
                        offset = byte % LINE
                        mask |= 1 << offset
                        values[offset] = (data[k] >> (8 * lane)) & 0xFF
                self.expected_ops[line][0] = mask
        self.answered = 0
        self.error = False
        self.received = []

    @property
    def fixed(self):
        return self.burst == FIXED

    @property
    def revisit(self):
        """A WRAP burst that ends in the line it started in, after other lines."""
        return self.burst == WRAP and len(self.lines) > 1 and self.beat_lines[-1] == self.lines[0]

    def op_count(self):
        return 0 if self.fixed else len(self.lines)

    def complete(self):
        return self.answered == self.op_count()

    def __repr__(self):
        kind = {FIXED: "FIXED", INCR: "INCR", WRAP: "WRAP"}.get(self.burst, "?")
        return (f"{'W' if self.write else 'R'}(id={self.axi_id} addr={self.addr:#x} "
                f"len={self.length} size={self.size} {kind})")


def random_burst(rng, write, axi_id, base, span, fixed_rate=0.03):
    """A random legal burst inside [base, base+span)."""
    roll = rng.random()
    if roll < fixed_rate:
        kind = FIXED
    elif roll < 0.4:
        kind = WRAP
    else:
        kind = INCR
    size = rng.choice([0, 1, 2, 3, 4, 5, 5, 5])
    nbytes = 1 << size
    if kind == WRAP:
        length = rng.choice([b for b in (2, 4, 8, 16) if b * nbytes <= span])
        container = length * nbytes
        start = base + rng.randrange(0, span // container) * container
        addr = start + rng.randrange(0, length) * nbytes
    else:
        length = rng.choice([1, 1, 2, 3, 4, 5, 8, 16, rng.randint(1, 64), rng.randint(1, 256)])
        total = length * nbytes
        if total > span:
            length = max(1, span // nbytes // 2)
            total = length * nbytes
        page_room = 4096 - (base % 4096)
        limit = min(span, page_room) - total
        addr = base + rng.randrange(0, max(1, limit))
        if kind == FIXED:
            addr &= ~(nbytes - 1)
        elif rng.random() < 0.6:
            addr &= ~(nbytes - 1)
        # keep INCR inside one 4 KiB page
        while (addr % 4096) + total - (addr % nbytes) > 4096:
            length = max(1, length // 2)
            total = length * nbytes
    strobes = data = None
    if write:
        data = [rng.getrandbits(256) for _ in range(length)]
        strobes = []
        for _ in range(length):
            choice = rng.random()
            if choice < 0.7:
                strobes.append((1 << LANES) - 1)
            elif choice < 0.8:
                strobes.append(0)
            else:
                strobes.append(rng.getrandbits(LANES))
    return Burst(write, axi_id, addr, length, size, kind, strobes, data)


# =============================================================================
# Line memory behind the banks
# =============================================================================
class LineMemory:
    def __init__(self):
        self.lines = {}
        self.poison = {}

    def line(self, line):
        if line not in self.lines:
            seed = random.Random(line * 7919 + 13)
            self.lines[line] = bytearray(seed.getrandbits(8) for _ in range(LINE))
            self.poison[line] = 0
        return self.lines[line]

    def write(self, line, mask, data):
        values = self.line(line)
        for offset in range(LINE):
            if (mask >> offset) & 1:
                values[offset] = data[offset]
        for word in range(LINE // 8):
            if ((mask >> (8 * word)) & 0xFF) == 0xFF:
                self.poison[line] &= ~(1 << word)

    def read(self, line):
        return bytes(self.line(line)), self.poison[line]


# =============================================================================
# Host side: AXI channel drivers
# =============================================================================
class Host:
    def __init__(self, dut, rng, stall=0.2):
        bus = AxiBus.from_prefix(dut, "s_axi")
        clk = dut.clk
        rst = dut.rst_n
        self.aw = AxiAWSource(bus.write.aw, clk, rst, False)
        self.w = AxiWSource(bus.write.w, clk, rst, False)
        self.b = AxiBSink(bus.write.b, clk, rst, False)
        self.ar = AxiARSource(bus.read.ar, clk, rst, False)
        self.r = AxiRSink(bus.read.r, clk, rst, False)
        self.rng = rng
        self.set_stall(stall)

    def set_stall(self, stall):
        def pauses():
            while True:
                yield self.rng.random() < stall
        for channel in (self.aw, self.w, self.b, self.ar, self.r):
            channel.set_pause_generator(pauses())

    def clear(self):
        for channel in (self.aw, self.w, self.ar):
            channel.clear()
        for channel in (self.b, self.r):
            channel.clear()

    def send_write(self, burst):
        aw = self.aw._transaction_obj()
        aw.awid = burst.axi_id
        aw.awaddr = burst.addr
        aw.awlen = burst.length - 1
        aw.awsize = burst.size
        aw.awburst = burst.burst
        self.aw.send_nowait(aw)
        for k in range(burst.length):
            w = self.w._transaction_obj()
            w.wdata = burst.data[k]
            w.wstrb = burst.strobes[k]
            w.wlast = int(k == burst.length - 1)
            self.w.send_nowait(w)

    def send_read(self, burst):
        ar = self.ar._transaction_obj()
        ar.arid = burst.axi_id
        ar.araddr = burst.addr
        ar.arlen = burst.length - 1
        ar.arsize = burst.size
        ar.arburst = burst.burst
        self.ar.send_nowait(ar)


# =============================================================================
# Bank side: crossbar and bank model
# =============================================================================
class Answer:
    def __init__(self, op, due):
        self.op = op
        self.due = due


class Banks:
    """Takes the host port's line operations as the crossbar would, answers
    them after random delays in any order, and checks every beat."""

    def __init__(self, dut, rng, num_banks, memory, scoreboard, ready_rate=0.7,
                 max_delay=40, error_rate=0.0, poison_rate=0.0):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.ops = 0
        self.max_outstanding = 0
        self.num_banks = num_banks
        self.memory = memory
        self.board = scoreboard
        self.ready_rate = ready_rate
        self.max_delay = max_delay
        self.error_rate = error_rate
        self.poison_rate = poison_rate
        self.reset_state()

    def reset_state(self):
        self.enqueued = [0] * self.num_banks
        self.arrived = [0] * self.num_banks
        self.partial = [None] * self.num_banks
        self.ids_in_use = set()
        self.enq_order = [deque() for _ in range(self.num_banks)]
        self.sequence = 0
        self.waiting = []
        self.sending = deque()
        self.expect_delivered = 0
        self.prev_delivered = 0
        self.sample_valid = 0
        self.sample_enq = 0
        self.sample_delivered = 0

    async def run(self):
        dut = self.dut
        ready = 0
        rsp_valid = 0
        rsp_beat = None
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if not dut.rst_n.value or self.board.in_reset:
                dut.req_ready.value = 0
                dut.rsp_valid.value = 0
                self.reset_state()
                ready = rsp_valid = 0
                await ReadOnly()
                continue
            # handshakes of the cycle that just ended
            if rsp_valid:
                self.sending.popleft()
                if rsp_beat["last"]:
                    self.expect_delivered |= 1 << rsp_beat["bank"]
                    self.ids_in_use.discard(rsp_beat["answer"][0]["id"])
                    self.board.op_answered(*rsp_beat["answer"], self.cycle - 1)
            if self.sample_enq:
                self.enqueued[self.sample_enq_bank] += 1
                self.enq_order[self.sample_enq_bank].append((self.sequence, self.cycle - 1))
                self.sequence += 1
            for bank in range(self.num_banks):
                if (self.sample_valid >> bank) & 1 and (ready >> bank) & 1:
                    self.take_beat(bank, decode_req(self.sample_beats[bank]))

            for bank in range(self.num_banks):
                check(self.enqueued[bank] - self.arrived[bank] <= IO_MSGS,
                      f"more than {IO_MSGS} host messages buffered for bank {bank}")
            check(self.sample_delivered == self.prev_delivered,
                  f"delivered {self.sample_delivered:#x}, expected {self.prev_delivered:#x}")
            self.prev_delivered = self.expect_delivered
            self.expect_delivered = 0
            # answers that are due move to the response channel in random order
            due = [a for a in self.waiting if a.due <= self.cycle]
            self.rng.shuffle(due)
            for answer in due:
                self.waiting.remove(answer)
                self.sending.extend(self.answer_beats(answer.op))
            # drive the next cycle
            ready = 0
            for bank in range(self.num_banks):
                if self.rng.random() < self.ready_rate:
                    ready |= 1 << bank
            dut.req_ready.value = ready
            if self.sending:
                rsp_beat = self.sending[0]
                rsp_valid = 1
                dut.rsp_valid.value = 1
                dut.rsp_bank.value = rsp_beat["bank"]
                dut.rsp_id.value = rsp_beat["id"]
                dut.rsp_opcode.value = rsp_beat["opcode"]
                dut.rsp_result.value = rsp_beat["result"]
                dut.rsp_index.value = rsp_beat["beat"]
                dut.rsp_last.value = rsp_beat["last"]
                dut.rsp_poison.value = rsp_beat["poison"]
                dut.rsp_data.value = rsp_beat["data"]
            else:
                rsp_valid = 0
                dut.rsp_valid.value = 0
            await ReadOnly()
            check(int(dut.rsp_ready.value) == 1, "host port held back an answer")
            self.sample_valid = int(dut.req_valid.value)
            self.sample_beats = self.read_beats()
            self.sample_enq = int(dut.req_enq.value)
            if self.sample_enq:
                self.sample_enq_bank = int(dut.req_enq_bank.value)
            self.sample_delivered = int(dut.delivered.value)

    def read_beats(self):
        """Offered beats. Every bit of an offered beat must be known."""
        text = str(self.dut.req_beats.value)
        beats = []
        for b in range(self.num_banks):
            field = text[len(text) - REQ_W * (b + 1):len(text) - REQ_W * b]
            if (self.sample_valid >> b) & 1:
                check(all(c in "01" for c in field), f"unknown bits in the beat for bank {b}")
                beats.append(int(field, 2))
            else:
                beats.append(0)
        return beats

    sample_valid = 0
    sample_beats = []
    sample_enq = 0
    sample_enq_bank = 0
    sample_delivered = 0
    prev_delivered = 0

    def take_beat(self, bank, beat):
        check(beat["src"] == SRC_IO, f"source {beat['src']} on a host beat")
        check(beat["line"] % self.num_banks == bank,
              f"line {beat['line']:#x} offered to bank {bank}")
        check(beat["offset"] == 0 and beat["pin"] == 0 and beat["table_id"] == 0,
              "engine fields set on a host beat")
        partial = self.partial[bank]
        if partial is not None:
            check(beat["beat"] == 1 and beat["last"] == 1, "second write beat missing")
            check((beat["id"], beat["opcode"], beat["line"]) ==
                  (partial["id"], partial["opcode"], partial["line"]),
                  "second write beat of another message")
            self.partial[bank] = None
            op = dict(partial)
            op["strobe"] |= beat["strobe"] << LANES
            op["data"] |= beat["data"] << 256
            self.accept(bank, op)
            return
        check(beat["beat"] == 0, "message starts with beat 1")
        check(self.enqueued[bank] > self.arrived[bank],
              f"message for bank {bank} offered before its enqueue notice")
        if beat["opcode"] == OP_IO_READ:
            check(beat["last"] == 1, "read line operation is not one beat")
            self.accept(bank, dict(beat))
        else:
            check(beat["opcode"] == OP_IO_WRITE, f"opcode {beat['opcode']} from the host port")
            check(beat["last"] == 0, "write line operation is not two beats")
            self.partial[bank] = dict(beat)

    def accept(self, bank, op):
        self.arrived[bank] += 1
        op["seq"], op["enq_cycle"] = self.enq_order[bank].popleft()
        check(op["id"] not in self.ids_in_use, f"request ID {op['id']} reused while in use")
        self.ids_in_use.add(op["id"])
        check(len(self.ids_in_use) <= NUM_IDS, "more line operations outstanding than IDs")
        op["bank"] = bank
        self.ops += 1
        self.max_outstanding = max(self.max_outstanding, len(self.ids_in_use))
        self.board.op_issued(op)
        delay = self.rng.randint(1, self.max_delay)
        self.waiting.append(Answer(op, self.cycle + delay))

    def answer_beats(self, op):
        line = op["line"]
        base = {"bank": op["bank"], "id": op["id"], "opcode": op["opcode"]}
        error = self.rng.random() < self.error_rate
        if op["opcode"] == OP_IO_WRITE:
            result = RES_ERROR if error else RES_OK
            if not error:
                data = op["data"].to_bytes(LINE, "little")
                self.memory.write(line, op["strobe"], data)
            return [dict(base, result=result, beat=0, last=1, poison=0, data=0,
                         answer=(op, result, None, 0))]
        if error:
            return [dict(base, result=RES_ERROR, beat=0, last=1, poison=0, data=0,
                         answer=(op, RES_ERROR, None, 0))]
        if self.rng.random() < self.poison_rate:
            self.memory.line(line)
            self.memory.poison[line] |= 1 << self.rng.randrange(8)
        values, poison = self.memory.read(line)
        beats = []
        for half in range(2):
            beats.append(dict(base, result=RES_OK, beat=half, last=half,
                              poison=(poison >> (4 * half)) & 0xF,
                              data=int.from_bytes(values[32 * half:32 * half + 32], "little"),
                              answer=(op, RES_OK, values, poison)))
        return beats


# =============================================================================
# Scoreboard: expected line operations, responses and events
# =============================================================================
class PlainBoard:
    """Bank-side checks only, for traffic whose bursts the bench does not plan."""
    in_reset = False

    def op_issued(self, op):
        pass

    def op_answered(self, op, result, values, poison, cycle):
        pass


class Scoreboard:
    def __init__(self, dut, log):
        self.dut = dut
        self.log = log
        self.in_reset = False
        self.clear()
        self.writes_done = 0
        self.reads_done = 0
        self.read_beats = 0
        self.slverr_beats = 0
        self.fixed_events = 0
        self.kinds = {}

    def clear(self):
        self.write_bursts = []       # AW order, until the write response
        self.read_bursts = []        # AR order, until the last read beat
        self.read_ops = {}           # id -> (burst, line)
        self.write_ops = {}          # id -> burst
        self.expected_events = deque()
        self.read_beat_index = 0

    # ---- issue --------------------------------------------------------------
    def count_kind(self, burst):
        kind = ("W" if burst.write else "R",
                {FIXED: "fixed", INCR: "incr", WRAP: "wrap"}[burst.burst],
                "revisit" if burst.revisit else ("narrow" if burst.size < 5 else "full"))
        self.kinds[kind] = self.kinds.get(kind, 0) + 1

    def add_write(self, burst):
        self.count_kind(burst)
        burst.pending_ops = dict(burst.expected_ops)
        burst.claims = []
        burst.completed_cycle = -1
        self.write_bursts.append(burst)
        if burst.fixed:
            self.expected_events.append(burst.addr)

    def add_read(self, burst):
        self.count_kind(burst)
        burst.unclaimed = list(burst.lines) if not burst.fixed else []
        burst.claims = []
        burst.snapshots = {}
        self.read_bursts.append(burst)
        if burst.fixed:
            self.expected_events.append(burst.addr)

    def op_issued(self, op):
        line = op["line"]
        if op["opcode"] == OP_IO_READ:
            for burst in self.read_bursts:
                if line in burst.unclaimed:
                    self.claim(burst, op)
                    burst.unclaimed.remove(line)
                    self.read_ops[op["id"]] = (burst, line)
                    return
            raise BenchError(f"read of line {line:#x} that no burst asked for")
        mask = op["strobe"]
        data = op["data"].to_bytes(LINE, "little")
        for index, burst in enumerate(self.write_bursts):
            expected = burst.pending_ops.get(line)
            if expected is None or expected[0] != mask:
                continue
            if any(data[i] != expected[1][i] for i in range(LINE) if (mask >> i) & 1):
                continue
            for older in self.write_bursts[:index]:
                if older.axi_id == burst.axi_id:
                    check(older.complete() and older.completed_cycle < op["enq_cycle"],
                          f"{burst} issued in cycle {op['enq_cycle']} before the earlier "
                          f"{older} completed")
            self.claim(burst, op)
            del burst.pending_ops[line]
            self.write_ops[op["id"]] = burst
            return
        raise BenchError(f"write of line {line:#x} strobes {mask:#x} matches no burst")

    def claim(self, burst, op):
        """An INCR burst's line operations enter the port's buffer in address order."""
        if burst.burst == INCR:
            for seq, line in burst.claims:
                check((seq < op["seq"]) == (line < op["line"]),
                      f"line {op['line']:#x} out of address order in {burst}")
        burst.claims.append((op["seq"], op["line"]))

    def op_answered(self, op, result, values, poison, cycle):
        if op["opcode"] == OP_IO_READ:
            burst, line = self.read_ops.pop(op["id"])
            burst.snapshots[line] = (result, values, poison)
        else:
            burst = self.write_ops.pop(op["id"])
            burst.answered += 1
            burst.error |= result != RES_OK
            if burst.complete():
                burst.completed_cycle = cycle

    # ---- responses ----------------------------------------------------------
    def write_response(self, bid, bresp):
        check(self.write_bursts, f"write response id {bid} with no write outstanding")
        burst = self.write_bursts[0]
        check(bid == burst.axi_id, f"write response id {bid}, expected {burst} first")
        check(not burst.pending_ops and burst.complete(),
              f"write response for {burst} before every line operation took effect")
        expected = SLVERR if burst.fixed or burst.error else OKAY
        check(bresp == expected, f"{burst} answered {bresp}, expected {expected}")
        self.write_bursts.pop(0)
        self.writes_done += 1

    def read_beat(self, rid, data, rresp, rlast):
        check(self.read_bursts, f"read data id {rid} with no read outstanding")
        burst = self.read_bursts[0]
        k = self.read_beat_index
        check(rid == burst.axi_id, f"read data id {rid}, expected {burst} first")
        check(rlast == (k == burst.length - 1), f"rlast {rlast} on beat {k} of {burst}")
        addr = burst.beats[k]
        nbytes = beat_bytes(addr, burst.size)
        self.read_beats += 1
        if burst.fixed:
            check(rresp == SLVERR and data == 0, f"FIXED {burst} beat {k} not SLVERR with zero")
        else:
            line = addr // LINE
            check(line in burst.snapshots, f"beat {k} of {burst} returned before its line")
            result, values, poison = burst.snapshots[line]
            words = {(b % LINE) // 8 for b in nbytes}
            bad = result != RES_OK or any((poison >> w) & 1 for w in words)
            expected = SLVERR if bad else OKAY
            check(rresp == expected, f"beat {k} of {burst} resp {rresp}, expected {expected}")
            if not bad:
                for byte in nbytes:
                    got = (data >> (8 * (byte % LANES))) & 0xFF
                    want = values[byte % LINE]
                    check(got == want, f"beat {k} of {burst} byte {byte:#x} is {got:#x}, "
                                       f"expected {want:#x}")
        self.slverr_beats += rresp == SLVERR
        if rlast:
            self.read_bursts.pop(0)
            self.read_beat_index = 0
            self.reads_done += 1
        else:
            self.read_beat_index += 1

    def error_event(self, unit, code, addr):
        check(unit == ERR_UNIT_IO and code == ERR_IO_FIXED_BURST,
              f"error event unit {unit} code {code}")
        check(self.expected_events, f"error event for {addr:#x} with no FIXED burst")
        check(addr in self.expected_events, f"error event for {addr:#x} names no FIXED burst")
        self.expected_events.remove(addr)
        self.fixed_events += 1

    def idle(self):
        return not self.write_bursts and not self.read_bursts


# =============================================================================
# Monitors
# =============================================================================
async def response_monitor(dut, host, board):
    async def writes():
        while True:
            b = await host.b.recv()
            board.write_response(int(b.bid), int(b.bresp))

    async def reads():
        while True:
            r = await host.r.recv()
            board.read_beat(int(r.rid), int(r.rdata), int(r.rresp), int(r.rlast))

    async def events():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if dut.rst_n.value and dut.err_valid.value:
                board.error_event(int(dut.err_unit.value), int(dut.err_code.value),
                                  int(dut.err_addr.value))

    return [cocotb.start_soon(writes()), cocotb.start_soon(reads()),
            cocotb.start_soon(events())]


async def closed_monitor(dut, board):
    """No transfer is accepted in reset or before the block is ready."""
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if not dut.rst_n.value or not dut.block_ready.value:
            board.closed_cycles += 1
            for name in ("s_axi_awready", "s_axi_wready", "s_axi_arready", "s_axi_bvalid",
                         "s_axi_rvalid"):
                check(int(getattr(dut, name).value) == 0,
                      f"{name} high in reset or before the block is ready")


Scoreboard.closed_cycles = 0


def tie_off(dut):
    dut.block_ready.value = 0
    dut.req_ready.value = 0
    dut.rsp_valid.value = 0
    for name in ("rsp_bank", "rsp_id", "rsp_opcode", "rsp_result", "rsp_index", "rsp_last",
                 "rsp_poison", "rsp_data"):
        getattr(dut, name).value = 0
    for name in ("s_axi_awcache", "s_axi_awprot", "s_axi_arcache", "s_axi_arprot"):
        getattr(dut, name).value = 0


async def reset(dut, cycles=8, ready_after=20):
    dut.rst_n.value = 0
    dut.block_ready.value = 0
    for _ in range(cycles):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    for _ in range(ready_after):
        await RisingEdge(dut.clk)
    dut.block_ready.value = 1


async def wait_idle(dut, board, limit=200000):
    for _ in range(limit):
        await RisingEdge(dut.clk)
        if board.idle():
            return
    raise BenchError(f"traffic did not drain in {limit} cycles: "
                     f"{len(board.write_bursts)} writes, {len(board.read_bursts)} reads left")
