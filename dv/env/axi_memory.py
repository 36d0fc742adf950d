# -----------------------------------------------------------------------------
# axi_memory.py : AXI4 memory slave with latency pipeline
# -----------------------------------------------------------------------------

from collections import deque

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


class AxiMemory:
    """One AXI4 slave of the card memory, cycle by cycle.

    The package's RAM model serves one burst at a time, so reads are kept in
    a pipeline of their own: every read is answered read_latency cycles after
    its address is accepted, with any number outstanding. Read data is taken
    from the shared memory when the address is accepted.
    """

    def __init__(self, index, memory, num_banks, num_mshrs, config, rng, report):
        self.index = index
        self.memory = memory
        self.num_banks = num_banks
        self.bank_bits = num_banks.bit_length() - 1
        self.num_mshrs = num_mshrs
        self.config = config
        self.rng = rng
        self.report = report
        self.held_lines = set()
        self.held_reads = set()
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
        self.r_current = None
        self.r_parked = []
        self.aw_queue = deque()
        self.w_beats = []
        self.w_complete = deque()
        self.writes_by_line = {}
        self.b_queue = []
        self.drive_values = self._idle()
        self.r_hold = False
        self.b_hold = False

    @staticmethod
    def _idle():
        return {"awready": 0, "wready": 0, "bvalid": 0, "bid": 0, "bresp": 0,
                "arready": 0, "rvalid": 0, "rid": 0, "rdata": 0, "rresp": 0,
                "rlast": 0}

    # -------------------------------------------------------------------------
    # Queries for tests
    # -------------------------------------------------------------------------
    def outstanding_reads(self):
        return len(self.read_ids)

    def idle(self):
        return not (self.read_ids or self.r_parked or self.aw_queue or self.w_beats
                    or self.writes_by_line or self.b_queue)

    def line_of(self, addr):
        return addr >> 6

    def master_of(self, line):
        return (line >> self.bank_bits) & 1

    # -------------------------------------------------------------------------
    # Drive
    # -------------------------------------------------------------------------
    def drive(self, cycle, in_reset):
        if in_reset:
            self.drive_values = self._idle()
            return self.drive_values
        cfg, rng = self.config, self.rng
        out = self._idle()
        out["arready"] = int(rng.random() >= cfg.ar_stall)
        out["awready"] = int(rng.random() >= cfg.aw_stall)
        out["wready"] = int(rng.random() >= cfg.w_stall)

        # a presented beat or response stays until taken
        previous = self.drive_values
        if self.r_hold:
            out.update({k: previous[k] for k in ("rvalid", "rid", "rdata", "rresp", "rlast")})
        if self.b_hold:
            out.update({k: previous[k] for k in ("bvalid", "bid", "bresp")})
        if not self.r_hold:
            self._pick_read(cycle, out)
        if not self.b_hold:
            ready = [b for b in self.b_queue if b[0] <= cycle and b[3] not in self.held_lines]
            if ready and rng.random() >= cfg.b_gap:
                first = min(ready, key=lambda b: (b[0], b[4]))
                out.update(bvalid=1, bid=first[1], bresp=first[2])
        self.drive_values = out
        return out

    def _pick_read(self, cycle, out):
        cfg, rng = self.config, self.rng
        # with interleave, a burst may be left after its first beat for another
        if self.r_current is not None and cfg.interleave and self.r_current[4] == 1 \
                and self._read_due(cycle) is not None and rng.random() < 0.5:
            self.r_parked.append(self.r_current)
            self.r_current = None
        if self.r_current is None and self.r_parked and rng.random() < 0.5:
            self.r_current = self.r_parked.pop(0)
        position = self._read_due(cycle) if self.r_current is None else None
        if position is not None:
            _, arid, line, beats, resp = self.reads[position]
            del self.reads[position]
            self.r_current = [arid, line, beats, resp, 0]
        if self.r_current is None and self.r_parked:
            self.r_current = self.r_parked.pop(0)
        if self.r_current is not None and rng.random() >= cfg.r_gap:
            arid, _, beats, resp, beat = self.r_current
            out.update(rvalid=1, rid=arid, rdata=beats[beat], rresp=resp[beat],
                       rlast=int(beat == 1))

    def _read_due(self, cycle):
        # reads of lines in held_reads stay queued until the test lets them go
        for position, entry in enumerate(self.reads):
            if entry[0] > cycle:
                return None
            if entry[2] not in self.held_reads:
                return position
        return None

    # -------------------------------------------------------------------------
    # Sample: the transfers that the coming clock edge makes
    # -------------------------------------------------------------------------
    def sample(self, cycle, sig):
        drv = self.drive_values
        self.r_hold = bool(drv["rvalid"] and not sig["rready"])
        self.b_hold = bool(drv["bvalid"] and not sig["bready"])
        if drv["rvalid"]:
            if sig["rready"]:
                self._read_beat_taken(cycle)
            else:
                self.r_stall_cycles += 1
        if self.r_current is not None or self.reads or self.r_parked:
            self.r_busy_cycles += 1
        if drv["bvalid"] and sig["bready"]:
            self._write_response_taken(cycle, drv["bid"])
        if sig["arvalid"] and drv["arready"]:
            self._address_read(cycle, sig)
        if sig["awvalid"] and drv["awready"]:
            self._address_write(cycle, sig)
        if sig["wvalid"] and drv["wready"]:
            self._write_beat(cycle, sig)

    def _check(self, ok, message):
        if not ok:
            self.report(f"memory master {self.index}: {message}")

    def _check_line_master(self, kind, line, axi_id, bank_lsb, entry_bits, entry_limit):
        bank = line & (self.num_banks - 1)
        self._check(self.master_of(line) == self.index,
                    f"{kind} of line {line:#x} arrived on master {self.index}, "
                    f"expected master {self.master_of(line)}")
        self._check((axi_id >> bank_lsb) & 0x7 == bank and axi_id >> (bank_lsb + 3) == 0,
                    f"{kind} id {axi_id:#x} of line {line:#x} does not name bank {bank}")
        self._check(axi_id & ((1 << entry_bits) - 1) < entry_limit,
                    f"{kind} id {axi_id:#x} names entry beyond {entry_limit - 1}")

    def _address_read(self, cycle, sig):
        addr, arid = sig["araddr"], sig["arid"]
        line = self.line_of(addr)
        self._check(addr & 0x3F == 0, f"read address {addr:#x} not line aligned")
        self._check(sig["arlen"] == 1 and sig["arsize"] == 5 and sig["arburst"] == BURST_INCR,
                    f"read of {addr:#x} is not one INCR burst of two 32-byte beats "
                    f"(len {sig['arlen']}, size {sig['arsize']}, burst {sig['arburst']})")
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
        ready = cycle + self.config.read_latency + jitter
        entry = (ready, arid, line, beats, resp)
        if jitter:
            position = len(self.reads)
            while position and self.reads[position - 1][0] > ready:
                position -= 1
            self.reads.insert(position, entry)
        else:
            self.reads.append(entry)
        self.read_ids[arid] = line
        self.reads_by_line[line] = arid
        self.reads_accepted += 1
        self.max_reads_outstanding = max(self.max_reads_outstanding, len(self.read_ids))
        for watcher in self.watchers:
            watcher("read", self.index, line, cycle)

    def _read_beat_taken(self, cycle):
        arid, line, _, _, beat = self.r_current
        self.read_beats += 1
        if beat == 1:
            self.r_current = None
            del self.read_ids[arid]
            del self.reads_by_line[line]
        else:
            self.r_current[4] = 1

    def _address_write(self, cycle, sig):
        addr, awid = sig["awaddr"], sig["awid"]
        line = self.line_of(addr)
        self._check(addr & 0x3F == 0, f"write address {addr:#x} not line aligned")
        self._check(sig["awlen"] == 1 and sig["awsize"] == 5 and sig["awburst"] == BURST_INCR,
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

    def _write_beat(self, cycle, sig):
        self._check(sig["wstrb"] == (1 << 32) - 1, f"write strobes {sig['wstrb']:#x} not full")
        self.w_beats.append((sig["wdata"], sig["wuser"], sig["wlast"]))
        if len(self.w_beats) == 1:
            self._check(not sig["wlast"], "write beat 0 carries wlast")
        else:
            self._check(sig["wlast"], "write beat 1 lacks wlast")
            self.w_complete.append(self.w_beats)
            self.w_beats = []
        self._pair_writes(cycle)

    def _pair_writes(self, cycle):
        while self.aw_queue and self.w_complete:
            line, awid = self.aw_queue.popleft()
            beats = self.w_complete.popleft()
            poison = any(b[1] for b in beats)
            self._check(not poison or line in self.memory.error_lines,
                        f"write-back of line {line:#x} carries poison")
            self.memory.write(line, join_beats([beats[0][0], beats[1][0]]), poison)
            error = self.rng.random() < self.config.write_error_rate
            self.write_errors += int(error)
            self.b_queue.append((cycle + self.config.write_latency, awid,
                                 RESP_SLVERR if error else RESP_OKAY, line, cycle))

    def _write_response_taken(self, cycle, bid):
        for position, entry in enumerate(self.b_queue):
            if entry[1] == bid:
                del self.b_queue[position]
                self.writes_by_line.pop(entry[3], None)
                for watcher in self.watchers:
                    watcher("write_done", self.index, entry[3], cycle)
                return
        self._check(False, f"write response {bid:#x} has no write")
