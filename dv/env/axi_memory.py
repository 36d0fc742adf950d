# -----------------------------------------------------------------------------
# axi_memory.py : AXI4 memory slave on cocotbext-axi channels
# -----------------------------------------------------------------------------

from collections import deque

from cocotbext.axi import AxiARBus, AxiAWBus, AxiBBus, AxiRBus, AxiWBus
from cocotbext.axi.axi_channels import AxiARSink, AxiAWSink, AxiBSource, AxiRSource, AxiWSink

from model.coherent import join_beats, split_beats

RESP_OKAY = 0
RESP_SLVERR = 2
BURST_INCR = 1


class AxiMemoryConfig:
    def __init__(self, **overrides):
        self.read_latency = 60
        self.write_latency = 20
        self.latency_jitter = 0
        self.ar_stall = 0.0
        self.ar_interval = 1
        self.aw_stall = 0.0
        self.w_stall = 0.0
        self.r_gap = 0.0
        self.b_gap = 0.0
        self.write_error_rate = 0.0
        self.interleave = False
        for key, value in overrides.items():
            if not hasattr(self, key):
                raise KeyError(key)
            setattr(self, key, value)


# The package's sources drive X on their payload until the first transfer,
# which a two-state simulator cannot take, so they start at zero instead.
class ReadDataSource(AxiRSource):
    _init_x = False


class WriteResponseSource(AxiBSource):
    _init_x = False


class ReadBurst:
    def __init__(self, ready, arid, line, beats, resp):
        self.ready = ready
        self.arid = arid
        self.line = line
        self.beats = beats
        self.resp = resp
        self.sent = 0


class AxiMemory:
    """One AXI4 slave of the card memory on the package's channel sinks and
    sources. The AR, AW and W sinks accept addresses and data, the R and B
    sources return data and responses, and this class holds what lies
    between: any number of reads outstanding, each answered read_latency
    cycles after its address, with jitter, stalls, held transfers and
    injected errors.

    Each sink records a transfer at the clock edge that makes it, and
    sample() collects them in the read-only phase of the same cycle (a read
    address held back by pacing keeps the cycle it arrived in). Each
    source is kept one item ahead of its bus, so a read burst goes out one
    beat per cycle. An item queued in cycle c is on the bus from edge c + 1
    at the earliest and transfers at edge c + 2, so reads and responses are
    queued two cycles before their due edge. Read data is taken from the
    shared memory when the address is accepted.
    """

    def __init__(self, index, memory, num_banks, num_mshrs, config, rng, report, dut):
        self.index = index
        self.memory = memory
        self.num_banks = num_banks
        self.bank_bits = num_banks.bit_length() - 1
        self.num_mshrs = num_mshrs
        self.config = config
        self.rng = rng
        self.report = report

        # channels, held in reset by the bench until the block's reset ends
        prefix = f"m{index}_axi"
        self.ar = AxiARSink(AxiARBus.from_prefix(dut, prefix), dut.clk)
        self.r = ReadDataSource(AxiRBus.from_prefix(dut, prefix), dut.clk)
        self.aw = AxiAWSink(AxiAWBus.from_prefix(dut, prefix), dut.clk)
        self.w = AxiWSink(AxiWBus.from_prefix(dut, prefix), dut.clk)
        self.b = WriteResponseSource(AxiBBus.from_prefix(dut, prefix), dut.clk)
        self.channels = (self.ar, self.r, self.aw, self.w, self.b)
        for source in (self.r, self.b):
            for signal in source.bus._signals.values():
                if signal is not source.valid:
                    signal.setimmediatevalue(0)
        for channel in self.channels:
            channel.log.setLevel("WARNING")

        self.held_lines = set()
        self.held_reads = set()
        self.ar_closed = False
        self.error_beats = {}
        self.reset()
        self.max_reads_outstanding = 0
        self.reads_accepted = 0
        self.writes_accepted = 0
        self.read_beats = 0
        self.r_stall_cycles = 0
        self.r_busy_cycles = 0
        self.write_errors = 0
        self.watchers = []

    def reset(self):
        self.reads = deque()
        self.read_ids = {}
        self.reads_by_line = {}
        self.r_open = []
        self.r_queued = deque()
        self.aw_queue = deque()
        self.w_beats = []
        self.w_complete = deque()
        self.writes_by_line = {}
        self.b_queue = []
        self.b_queued = deque()
        for channel in self.channels:
            channel.assert_reset(True)
        self.r.clear()
        self.b.clear()
        self.ar_arrivals = deque()
        self.drive_values = self._idle()
        self.stale = True

    def release(self):
        for channel in self.channels:
            channel.assert_reset(False)

    @staticmethod
    def _idle():
        return {"awready": 0, "wready": 0, "bvalid": 0, "arready": 0, "rvalid": 0}

    # -------------------------------------------------------------------------
    # Queries for tests
    # -------------------------------------------------------------------------
    def outstanding_reads(self):
        return len(self.read_ids)

    def idle(self):
        return not (self.read_ids or self.r_open or self.ar_arrivals or self.aw_queue
                    or self.w_beats or self.writes_by_line or self.b_queue or self.b_queued)

    def line_of(self, addr):
        return addr >> 6

    def master_of(self, line):
        return (line >> self.bank_bits) & 1

    # -------------------------------------------------------------------------
    # Sample: read-only phase of every cycle out of reset
    # -------------------------------------------------------------------------
    def sample(self, cycle, sig):
        # transfers taken before the reset ended belong to no transaction
        if self.stale:
            for sink in (self.ar, self.aw, self.w):
                sink.clear()
            self.ar_arrivals.clear()
            self.stale = False

        drv = {
            "arready": self._bit(self.ar.ready),
            "awready": self._bit(self.aw.ready),
            "wready": self._bit(self.w.ready),
            "rvalid": self._bit(self.r.valid),
            "bvalid": self._bit(self.b.valid),
        }
        self.drive_values = drv

        # beats and responses that transfer at the coming edge
        if drv["rvalid"]:
            if sig["rready"]:
                self._read_beat_taken(cycle)
            else:
                self.r_stall_cycles += 1
        if self.r_queued or self.reads or self.r_open:
            self.r_busy_cycles += 1
        if drv["bvalid"] and sig["bready"]:
            self._write_response_taken(cycle)

        # transfers made at the edge that began this cycle
        while len(self.ar_arrivals) < self.ar.count():
            self.ar_arrivals.append(cycle)
        cfg = self.config
        paced = cfg.ar_interval > 1
        if not paced or cycle % cfg.ar_interval == 0:
            while not self.ar.empty():
                self._address_read(self.ar_arrivals.popleft(), self.ar.recv_nowait())
        while not self.aw.empty():
            self._address_write(cycle, self.aw.recv_nowait())
        while not self.w.empty():
            self._write_beat(cycle, self.w.recv_nowait())

        # Pacing holds at most one read address in the sink, which drops arready
        # until the address is taken out in the next cycle that is a multiple of
        # ar_interval. Pause alone cannot do this, since the sink applies a
        # pause one or two edges late, which opens arready for two cycles.
        self.ar.queue_occupancy_limit = 1 if paced else -1

        # backpressure and gaps from the next edge on
        rng = self.rng
        self.ar.pause = rng.random() < cfg.ar_stall or self.ar_closed
        self.aw.pause = rng.random() < cfg.aw_stall
        self.w.pause = rng.random() < cfg.w_stall
        self.r.pause = rng.random() < cfg.r_gap
        self.b.pause = rng.random() < cfg.b_gap

        if self.r.empty():
            self._queue_read_beat(cycle)
        if self.b.empty():
            self._queue_response(cycle)

    def _bit(self, handle):
        try:
            return int(handle.value)
        except ValueError:
            self.report(f"memory master {self.index}: {handle._name} is unknown")
            return 0

    def _field(self, transaction, name):
        try:
            return int(getattr(transaction, name))
        except ValueError:
            self.report(f"memory master {self.index}: m{self.index}_axi_{name} is unknown "
                        f"in a transfer ({getattr(transaction, name)})")
            return 0

    def _check(self, ok, message):
        if not ok:
            self.report(f"memory master {self.index}: {message}")

    # -------------------------------------------------------------------------
    # Read data
    # -------------------------------------------------------------------------
    def _queue_read_beat(self, cycle):
        burst = None
        due = self._read_due(cycle)
        # with interleave, a burst may be left after its first beat for another
        if self.r_open and not (self.config.interleave and due is not None
                                and self.rng.random() < 0.5):
            burst = self.r_open.pop(0)
        elif due is not None:
            burst = self.reads[due]
            del self.reads[due]
        elif self.r_open:
            burst = self.r_open.pop(0)
        if burst is None:
            return
        beat = burst.sent
        item = self.r._transaction_obj()
        item.rid = burst.arid
        item.rdata = burst.beats[beat]
        item.rresp = burst.resp[beat]
        item.rlast = int(beat == 1)
        self.r.send_nowait(item)
        self.r_queued.append((burst, beat))
        burst.sent += 1
        if burst.sent < 2:
            self.r_open.append(burst)

    def _read_due(self, cycle):
        # reads of lines in held_reads stay queued until the test lets them go
        for position, burst in enumerate(self.reads):
            if burst.ready - 2 > cycle:
                return None
            if burst.line not in self.held_reads:
                return position
        return None

    def _read_beat_taken(self, cycle):
        if not self.r_queued:
            self._check(False, "read data valid with no beat queued")
            return
        burst, beat = self.r_queued.popleft()
        self.read_beats += 1
        if beat == 1:
            del self.read_ids[burst.arid]
            del self.reads_by_line[burst.line]

    # -------------------------------------------------------------------------
    # Write responses
    # -------------------------------------------------------------------------
    def _queue_response(self, cycle):
        ready = [b for b in self.b_queue if b[0] - 2 <= cycle and b[3] not in self.held_lines]
        if not ready:
            return
        first = min(ready, key=lambda b: (b[0], b[4]))
        self.b_queue.remove(first)
        item = self.b._transaction_obj()
        item.bid = first[1]
        item.bresp = first[2]
        self.b.send_nowait(item)
        self.b_queued.append(first)

    def _write_response_taken(self, cycle):
        if not self.b_queued:
            self._check(False, "write response valid with no response queued")
            return
        _, _, _, line, _ = self.b_queued.popleft()
        self.writes_by_line.pop(line, None)
        for watcher in self.watchers:
            watcher("write_done", self.index, line, cycle)

    # -------------------------------------------------------------------------
    # Addresses and write data
    # -------------------------------------------------------------------------
    def _check_line_master(self, kind, line, axi_id, bank_lsb, entry_bits, entry_limit):
        bank = line & (self.num_banks - 1)
        self._check(self.master_of(line) == self.index,
                    f"{kind} of line {line:#x} arrived on master {self.index}, "
                    f"expected master {self.master_of(line)}")
        self._check((axi_id >> bank_lsb) & 0x7 == bank and axi_id >> (bank_lsb + 3) == 0,
                    f"{kind} id {axi_id:#x} of line {line:#x} does not name bank {bank}")
        self._check(axi_id & ((1 << entry_bits) - 1) < entry_limit,
                    f"{kind} id {axi_id:#x} names entry beyond {entry_limit - 1}")

    def _address_read(self, cycle, ar):
        addr, arid = self._field(ar, "araddr"), self._field(ar, "arid")
        arlen, arsize, arburst = (self._field(ar, name) for name in ("arlen", "arsize", "arburst"))
        line = self.line_of(addr)
        self._check(addr & 0x3F == 0, f"read address {addr:#x} not line aligned")
        self._check(arlen == 1 and arsize == 5 and arburst == BURST_INCR,
                    f"read of {addr:#x} is not one INCR burst of two 32-byte beats "
                    f"(len {arlen}, size {arsize}, burst {arburst})")
        self._check_line_master("read", line, arid, 4, 4, self.num_mshrs)
        self._check(arid not in self.read_ids,
                    f"read id {arid:#x} reused while outstanding (line {line:#x})")
        self._check(line not in self.reads_by_line,
                    f"two reads of line {line:#x} outstanding")
        self._check(line not in self.writes_by_line,
                    f"read of line {line:#x} while its write-back is outstanding")
        resp = [RESP_OKAY, RESP_OKAY]
        if line in self.error_beats:
            for beat in self.error_beats[line]:
                resp[beat] = RESP_SLVERR
        elif self.memory.read_fails(line):
            resp[self.rng.randrange(2)] = RESP_SLVERR
            if self.rng.random() < 0.5:
                resp = [RESP_SLVERR, RESP_SLVERR]
        beats = split_beats(self.memory.peek(line))
        jitter = self.rng.randint(0, self.config.latency_jitter) if self.config.latency_jitter else 0
        burst = ReadBurst(cycle + self.config.read_latency + jitter, arid, line, beats, resp)
        if jitter:
            position = len(self.reads)
            while position and self.reads[position - 1].ready > burst.ready:
                position -= 1
            self.reads.insert(position, burst)
        else:
            self.reads.append(burst)
        self.read_ids[arid] = line
        self.reads_by_line[line] = arid
        self.reads_accepted += 1
        self.max_reads_outstanding = max(self.max_reads_outstanding, len(self.read_ids))
        for watcher in self.watchers:
            watcher("read", self.index, line, cycle)

    def _address_write(self, cycle, aw):
        addr, awid = self._field(aw, "awaddr"), self._field(aw, "awid")
        awlen, awsize, awburst = (self._field(aw, name) for name in ("awlen", "awsize", "awburst"))
        line = self.line_of(addr)
        self._check(addr & 0x3F == 0, f"write address {addr:#x} not line aligned")
        self._check(awlen == 1 and awsize == 5 and awburst == BURST_INCR,
                    f"write of {addr:#x} is not one INCR burst of two 32-byte beats")
        self._check_line_master("write", line, awid, 3, 3, 8)
        self._check(line not in self.writes_by_line,
                    f"two writes of line {line:#x} outstanding")
        self._check(line not in self.reads_by_line,
                    f"write of line {line:#x} while its read is outstanding")
        self._check(all(awid != w[1] for w in self.writes_by_line.values()),
                    f"write id {awid:#x} reused while outstanding")
        self.aw_queue.append((line, awid))
        self.writes_by_line[line] = (cycle, awid)
        self.writes_accepted += 1
        for watcher in self.watchers:
            watcher("write", self.index, line, cycle)
        self._pair_writes(cycle)

    def _write_beat(self, cycle, w):
        wdata, wstrb, wlast, wuser = (self._field(w, name)
                                      for name in ("wdata", "wstrb", "wlast", "wuser"))
        self._check(wstrb == (1 << 32) - 1, f"write strobes {wstrb:#x} not full")
        self.w_beats.append((wdata, wuser, wlast))
        if len(self.w_beats) == 1:
            self._check(not wlast, "write beat 0 carries wlast")
        else:
            self._check(wlast, "write beat 1 lacks wlast")
            self.w_complete.append(self.w_beats)
            self.w_beats = []
        self._pair_writes(cycle)

    def _pair_writes(self, cycle):
        while self.aw_queue and self.w_complete:
            line, awid = self.aw_queue.popleft()
            beats = self.w_complete.popleft()
            poison = any(b[1] for b in beats)
            self._check(not poison or line in self.memory.error_lines
                        or line in self.memory.poison_expected,
                        f"write-back of line {line:#x} carries poison")
            self.memory.write(line, join_beats([beats[0][0], beats[1][0]]), poison)
            error = self.rng.random() < self.config.write_error_rate
            self.write_errors += int(error)
            self.b_queue.append((cycle + self.config.write_latency, awid,
                                 RESP_SLVERR if error else RESP_OKAY, line, cycle))
