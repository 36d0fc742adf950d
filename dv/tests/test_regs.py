# -----------------------------------------------------------------------------
# test_regs.py : register, error log and interrupt tests at the top level
# -----------------------------------------------------------------------------

import random

import pyuvm

from env.apb import ApbRegisters
from env.l1_bfm import BfmConfig
from env.raw_port import (OP_ATOMIC, OP_DELETE, OP_INSERT, OP_PIN, OP_PROBE, OP_UPSERT_ADD,
                          PIN_STATUS_REFUSED, RES_ERROR, RES_PIN_REFUSED, RawBeat, RawBfm)
from model import registers as regs
from model.hash_table import (RES_HIT, CardLines, Descriptor, DictLines, HashTableModel,
                              Response)
from model.coherent import I
from model.registers import RegisterMap as MapModel
from tests.test_top import DirectedTest, set_lines

OP_READ_SHARED = 0
OP_EVICT = 4
ATOMIC_ADD = 0


class RegisterTest(DirectedTest):
    """Directed test with the APB master, ports that can send malformed
    beats and a model of the error counters and log."""

    max_cycles = 150_000

    def configure(self, bench):
        bench.bfms = [RawBfm(p, bench.model, BfmConfig(), random.Random(bench.rng.getrandbits(32)),
                             bench.fail, listener=bench) for p in range(bench.params.ports)]
        self.map = MapModel(self.params)
        self.counts = [0] * (regs.NUM_CODES + 1)
        self.log_entries = []
        self.overflow = 0
        self.irq_status = 0
        self.irq_trace = {}
        bench.cycle_hooks.append(lambda cycle: self.irq_trace.__setitem__(cycle, bench.irq))
        self.next_id = [0] * self.params.ports

    async def scenario(self):
        self.apb = ApbRegisters(self.bench.dut, self.bench)
        await self.body()
        for bfm in self.bench.bfms:
            await self.bench.wait_until(bfm.idle, 20_000, f"port {bfm.port} idle")
            self.expect(bfm.credits_home(), f"port {bfm.port} holds {bfm.credits} credits "
                                            f"when idle, expected {regs.REQ_CREDITS}")
        self.apb.stop()

    async def body(self):
        raise NotImplementedError

    # -------------------------------------------------------------------------
    # Register helpers
    # -------------------------------------------------------------------------
    async def read(self, offset, error=False):
        return await self.apb.read(offset, error=error)

    async def write(self, offset, value, strobe=0xF, error=False):
        return await self.apb.write(offset, value, strobe=strobe, error=error)

    async def expect_reg(self, offset, expected, what=None):
        value = await self.read(offset)
        name = what or self.map.registers.get(offset, f"{offset:#06x}")
        self.expect(value == expected, f"{name} reads {value:#010x}, expected {expected:#010x}")
        return value

    # -------------------------------------------------------------------------
    # Error model
    # -------------------------------------------------------------------------
    def raise_events(self, events):
        """Events of one cycle as (unit, code, addr, info); info None when the
        specification leaves it diagnostic."""
        for unit, code, addr, info in sorted(events, key=lambda e: e[0]):
            self.counts[code] = min(self.counts[code] + 1, 0xFFFF_FFFF)
            if code in (regs.PART_WIDENED, regs.PINNED_IN_SWEEP):
                continue
            self.irq_status |= regs.STATUS_BIT[code]
            if len(self.log_entries) < regs.LOG_DEPTH:
                self.log_entries.append((unit, code, addr, info))
            else:
                self.overflow = min(self.overflow + 1, 0xFFFF_FFFF)
                self.irq_status |= regs.IRQ_LOG_OVERFLOW

    async def check_counters(self, what):
        for code in range(1, regs.NUM_CODES + 1):
            value = await self.read(regs.err_count(code))
            self.expect(value == self.counts[code],
                        f"{what}: ERR_COUNT({code}) reads {value}, expected {self.counts[code]}")

    async def check_log_head(self, what, addr_any=None):
        entry = self.log_entries[0]
        unit, code, addr, info = entry
        value = await self.read(regs.ERR_LOG_CODE)
        expected = regs.err_log_code(code, unit)
        self.expect(value == expected, f"{what}: ERR_LOG_CODE reads {value:#010x}, expected "
                                       f"{expected:#010x} (code {code}, unit {unit})")
        if info is not None:
            value = await self.read(regs.ERR_LOG_INFO)
            self.expect(value & 0xFFFF == info, f"{what}: ERR_LOG_INFO reads {value:#06x}, "
                                                f"expected {info:#06x}")
        low = await self.read(regs.ERR_LOG_ADDR_LO)
        high = await self.read(regs.ERR_LOG_ADDR_HI)
        logged = (high & 0xFF) << 32 | low
        self.expect(high >> 8 == 0, f"{what}: ERR_LOG_ADDR_HI reserved bits set ({high:#x})")
        if addr_any is not None:
            self.expect(logged in addr_any, f"{what}: logged address {logged:#012x}, expected "
                                            f"one of {[hex(a) for a in addr_any]}")
        else:
            self.expect(logged == addr, f"{what}: logged address {logged:#012x}, expected "
                                        f"{addr:#012x}")
        return logged

    async def check_log_status(self, what):
        count = await self.read(regs.ERR_LOG_STATUS)
        self.expect(count == len(self.log_entries),
                    f"{what}: ERR_LOG_STATUS.COUNT reads {count}, expected {len(self.log_entries)}")
        overflow = await self.read(regs.ERR_LOG_OVERFLOW)
        self.expect(overflow == self.overflow,
                    f"{what}: ERR_LOG_OVERFLOW reads {overflow}, expected {self.overflow}")
        status = await self.read(regs.IRQ_STATUS)
        self.expect(status == self.irq_status,
                    f"{what}: IRQ_STATUS reads {status:#04x}, expected {self.irq_status:#04x}")
        if not self.log_entries:
            code = await self.read(regs.ERR_LOG_CODE)
            self.expect(not code & regs.LOG_CODE_VALID,
                        f"{what}: ERR_LOG_CODE.VALID set with the log empty ({code:#010x})")

    async def take_fill_poison_reads(self, lines, what):
        """Whether answering the requesters of a fill whose memory read failed
        also counts as DATA_UNCORR is not specified. Such events are taken
        into the model when they come from the line's bank with its address;
        they are reported, and the MEM_READ entry is still checked in full."""
        extra = await self.read(regs.err_count(regs.DATA_UNCORR)) - self.counts[regs.DATA_UNCORR]
        if extra <= 0:
            return False
        self.bench.info(f"{what}: {extra} DATA_UNCORR events besides MEM_READ")
        self.counts[regs.DATA_UNCORR] += extra
        self.irq_status |= regs.IRQ_UNCORRECTED
        entries = []
        for _ in range(await self.read(regs.ERR_LOG_STATUS) - len(self.log_entries)):
            code = await self.read(regs.ERR_LOG_CODE)
            low = await self.read(regs.ERR_LOG_ADDR_LO)
            high = await self.read(regs.ERR_LOG_ADDR_HI)
            entries.append((code, high << 32 | low))
            await self.write(regs.ERR_LOG_POP, 0)
        banks = {regs.UNIT_BANK0 + self.params.bank_of(line): line << 6 for line in lines}
        mem = [e for e in entries if e[0] == regs.err_log_code(regs.MEM_READ, regs.UNIT_MEMORY)]
        other = [e for e in entries if e not in mem]
        self.expect(all(e[0] & 0x1F == regs.DATA_UNCORR and (e[0] >> 8 & 0x1F) in banks
                        and e[1] & ~0x3F == banks[e[0] >> 8 & 0x1F] for e in other),
                    f"{what}: unexpected log entries {[(hex(c), hex(a)) for c, a in other]}")
        self.expect(len(other) == extra, f"{what}: {extra} DATA_UNCORR counted, "
                                         f"{len(other)} logged")
        # the MEM_READ entries were removed with the rest; they are checked here
        addresses = sorted(a for _, a in mem)
        self.expect(addresses == sorted(line << 6 for line in lines),
                    f"{what}: MEM_READ entries {[hex(a) for a in addresses]}, expected "
                    f"{[hex(line << 6) for line in lines]}")
        for line in lines:
            self.counts[regs.MEM_READ] += 1
        self.irq_status |= regs.IRQ_MEMORY
        await self.check_counters(what)
        await self.check_log_status(what)
        return True

    async def pop(self):
        await self.write(regs.ERR_LOG_POP, 0)
        if self.log_entries:
            self.log_entries.pop(0)

    async def drain_log(self, what):
        """Checks every entry in order and removes it."""
        index = 0
        while self.log_entries:
            await self.check_log_head(f"{what}, entry {index}")
            await self.pop()
            index += 1
        await self.check_log_status(f"{what}, log drained")

    # -------------------------------------------------------------------------
    # Port helpers
    # -------------------------------------------------------------------------
    def raw(self, port):
        return self.bench.bfms[port]

    def fresh_id(self, port):
        bfm = self.raw(port)
        free = bfm.free_ids()
        req_id = free[self.next_id[port] % len(free)]
        self.next_id[port] += 7
        return req_id

    async def wait_raw(self, beats, limit=5000):
        await self.bench.wait_until(lambda: all(b.sent_cycle is not None for b in beats),
                                    limit, "raw beats sent")
        answered = [b for b in beats if b.respond]
        await self.bench.wait_until(lambda: all(b.done for b in answered), limit,
                                    "raw beats answered")

    async def settle(self, cycles=40):
        # the specification gives no latency from an event to the log, so the
        # registers are read only after the port has gone quiet
        await self.bench.cycles(cycles)

    def memory_writes(self):
        return sum(m.writes_accepted for m in self.bench.masters)


# =============================================================================
# Register map
# =============================================================================
@pyuvm.test()
class RegisterMap(RegisterTest):
    """Reset values, read-write fields, read-only registers, PSLVERR cases,
    bump pointer rules, STATUS.READY and APB behaviour across a reset."""

    async def body(self):
        await self.check_ready_after_release("first reset")
        await self.check_reset_values("after reset")
        await self.check_walking_ones()
        await self.check_unique_patterns()
        await self.check_read_only()
        await self.check_errors()
        await self.check_bump_pointers()
        await self.check_reset_mid_access()

    async def check_ready_after_release(self, what, time_first=True):
        bench = self.bench
        release = bench.release_cycle
        limit = release + self.params.sets + 16
        reads = []
        while True:
            value = await self.read(regs.STATUS)
            reads.append((self.apb.transfers[-1].cycle, value))
            if value & 1 or bench.cycle > limit + 20:
                break
        first_cycle = reads[0][0]
        self.expect(not time_first or first_cycle - release <= 4 + 2,
                    f"{what}: first APB transfer completed {first_cycle - release} cycles "
                    f"after rst_n rose, the internal reset must end within 4")
        early = [(c, v) for c, v in reads[:-1] if v != 0]
        self.expect(not early, f"{what}: STATUS reads {early} during initialization, expected 0")
        cycle, value = reads[-1]
        self.expect(value == 1, f"{what}: STATUS.READY still 0 at cycle {cycle}, "
                                f"{cycle - release} cycles after release (limit "
                                f"NUM_SETS + 16 = {self.params.sets + 16})")
        self.expect(len(reads) > 1, f"{what}: STATUS.READY was already 1 on the first read "
                                    f"{first_cycle - release} cycles after release")
        await bench.cycles(4)
        credits = [c for b in bench.bfms for c in b.credit_cycles if c >= release]
        self.expect(credits, f"{what}: STATUS.READY read 1 at cycle {cycle}, but no port has "
                             f"returned its first credit")
        self.expect(cycle >= min(credits) - 2,
                    f"{what}: STATUS.READY read 1 at cycle {cycle}, before initialization "
                    f"ended (first credit at cycle {min(credits)})")
        for _ in range(3):
            await self.expect_reg(regs.STATUS, 1, f"{what}: STATUS after READY")

    async def check_reset_values(self, what):
        for register in self.map:
            await self.expect_reg(register.offset, register.reset, f"{what}: {register}")

    def representatives(self):
        """Every non-indexed read-write register, and the first and last
        instance of each indexed one."""
        chosen, seen = [], {}
        for register in self.map.by_access(regs.RW):
            kind = register.name.split("(")[0]
            seen.setdefault(kind, []).append(register)
        for group in seen.values():
            chosen.append(group[0])
            if len(group) > 1:
                chosen.append(group[-1])
        return chosen

    def legal(self, register, value):
        # START and ARM stay clear, so the map checks run no sweep and corrupt
        # no array. RAS_INJECT.BANK keeps to banks of the build: whether a
        # write naming a missing bank there is refused is not specified.
        value = register.quiet(value)
        if register.offset != regs.RAS_INJECT:
            return value
        bank = (value >> 12 & 0x7) % self.params.banks
        return (value & ~0x7000) | bank << 12

    async def check_walking_ones(self):
        for register in self.representatives():
            for bit in range(32):
                value = self.legal(register, 1 << bit)
                await self.write(register.offset, value)
                await self.expect_reg(register.offset, register.read_back(value),
                                      f"{register} after writing {value:#010x}")
            for value in (0xFFFF_FFFF, 0x5555_5555, 0xAAAA_AAAA, 0):
                value = self.legal(register, value)
                await self.write(register.offset, value)
                await self.expect_reg(register.offset, register.read_back(value),
                                      f"{register} after writing {value:#010x}")
            await self.write(register.offset, register.reset)

    def pattern(self, register):
        return self.legal(register, (register.offset * 0x9E37_79B1 + 0x1234_5678) & 0xFFFF_FFFF)

    async def check_unique_patterns(self):
        rw = self.map.by_access(regs.RW)
        for register in rw:
            await self.write(register.offset, self.pattern(register))
        for register in rw:
            await self.expect_reg(register.offset, register.read_back(self.pattern(register)),
                                  f"{register} after every register was written")
        for register in rw:
            await self.write(register.offset, register.reset)
        await self.check_reset_values("after restoring")

    async def check_read_only(self):
        for register in self.map:
            if register.access in (regs.RW, regs.W1C):
                continue
            await self.write(register.offset, 0xFFFF_FFFF)
            await self.expect_reg(register.offset, register.reset,
                                  f"{register} ({register.access}) after writing ones")
        await self.write(regs.IRQ_STATUS, 0xFFFF_FFFF)
        await self.expect_reg(regs.IRQ_STATUS, 0)
        await self.write(regs.MAINT_STATUS, 0xFFFF_FFFF)
        await self.expect_reg(regs.MAINT_STATUS, 0)

        # every field of MAINT_CTRL and RAS_INJECT written, START and ARM never
        await self.write(regs.MAINT_CTRL, 0xFFFF_FFFE)
        await self.write(regs.RAS_INJECT, self.legal(self.map[regs.RAS_INJECT], 0xFFFF_FFFF))
        await self.bench.cycles(20)
        await self.expect_reg(regs.MAINT_STATUS, 0, "MAINT_STATUS with START never written")
        await self.expect_reg(regs.MAINT_PINNED_ADDR_HI, 0,
                              "MAINT_PINNED_ADDR_HI with START never written")
        await self.expect_reg(regs.IRQ_STATUS, 0, "IRQ_STATUS with START never written")
        await self.write(regs.MAINT_CTRL, 0)
        await self.write(regs.RAS_INJECT, 0)

    async def check_errors(self):
        for offset in self.map.unmapped():
            await self.read(offset, error=True)
            await self.write(offset, 0xFFFF_FFFF, error=True)
        for offset in self.map.absent_instances():
            await self.read(offset, error=True)
            await self.write(offset, 0xFFFF_FFFF, error=True)
        targets = [regs.IRQ_ENABLE, regs.part_mask(1), regs.desc(3, "BASE_LO"), regs.quota(0),
                   regs.bump_lo(self.params.banks - 1, 15)]
        for offset in targets:
            for low in (1, 2, 3):
                await self.read(offset + low, error=True)
                await self.write(offset + low, 0xFFFF_FFFF, error=True)
            for strobe in (0x0, 0x1, 0x7, 0xE, 0x8):
                await self.write(offset, 0xFFFF_FFFF, strobe=strobe, error=True)
        await self.check_reset_values("after refused transfers")

    async def check_bump_pointers(self):
        banks = self.params.banks
        for table in (0, 9, 15):
            for bank in range(banks):
                await self.write(regs.bump_lo(bank, table), 0x1234_5FC0)
                await self.write(regs.bump_hi(bank, table), 0x5A)
            for field in ("DESC_CTRL", "BASE_LO", "BASE_HI"):
                await self.write(regs.desc(table, field), 0x0000_0101 if field == "DESC_CTRL"
                                 else 0x0000_0240)
            for bank in range(banks):
                register = self.map[regs.bump_lo(bank, table)]
                await self.expect_reg(register.offset, register.read_back(0x1234_5FC0),
                                      f"{register} after a write of DESC_CTRL and BASE")
                await self.expect_reg(regs.bump_hi(bank, table), 0x5A)
            base = {"OVF_BASE_LO": 0, "OVF_BASE_HI": 0}
            for field, value in (("OVF_BASE_LO", 0x0001_2345 << 6), ("OVF_BASE_HI", 0x3C),
                                 ("OVF_LINES_LO", 0x100), ("OVF_LINES_HI", 0x1)):
                for bank in range(banks):
                    await self.write(regs.bump_lo(bank, table), 0xFFFF_FFC0)
                    await self.write(regs.bump_hi(bank, table), 0x11)
                await self.write(regs.desc(table, field), value)
                if field in base:
                    base[field] = self.map[regs.desc(table, field)].read_back(value)
                base_line = (base["OVF_BASE_HI"] << 32 | base["OVF_BASE_LO"]) >> 6
                for bank in range(banks):
                    start = MapModel.bump_start(base_line, bank, banks)
                    await self.expect_reg(regs.bump_lo(bank, table), start & 0xFFFF_FFFF,
                                          f"BUMP_LO({bank},{table}) after a write of {field}")
                    await self.expect_reg(regs.bump_hi(bank, table), start >> 32,
                                          f"BUMP_HI({bank},{table}) after a write of {field}")
            for field in regs.DESC_FIELDS:
                await self.write(regs.desc(table, field), 0)
            for bank in range(banks):
                await self.write(regs.bump_lo(bank, table), 0x40 * bank)
                await self.write(regs.bump_hi(bank, table), 0)
        await self.check_reset_values("after the bump pointer checks")

    async def check_reset_mid_access(self):
        bench = self.bench
        for register in self.representatives():
            await self.write(register.offset, self.pattern(register))

        # the read is started a few cycles into the reset so that its completion
        # after release can be timed; pready with rst_n low is checked at the end
        bench.assert_reset()
        start = bench.cycle
        await bench.cycles(4)
        count = len(self.apb.transfers)
        self.apb.master.read_nowait(regs.ID)
        await bench.cycles(10)
        done_in_reset = self.apb.transfers[count:]
        self.expect(not done_in_reset,
                    f"APB transfer {done_in_reset} completed in cycle "
                    f"{[t.cycle for t in done_in_reset]} while rst_n was low (reset asserted "
                    f"in cycle {start})")
        bench.release_reset()
        await bench.wait_until(lambda: len(self.apb.transfers) > count, 40,
                               "the APB read held in reset to complete")
        transfer = self.apb.transfers[count]
        rise = self.apb.reset_rise_cycle
        self.expect(rise is not None and rise > start, "rst_n rise not seen by the APB monitor")
        self.expect(transfer.cycle - rise <= 4,
                    f"APB read held in reset completed {transfer.cycle - rise} cycles after "
                    f"rst_n rose, the internal reset must end within 4")
        self.expect(transfer.rdata == 0x49564C32 and not transfer.error,
                    f"first APB read after reset: {transfer}, expected ID 0x49564c32")
        await self.apb.master.wait()
        self.apb.master.clear()
        await self.check_ready_after_release("second reset", time_first=False)
        await self.check_reset_values("after a reset in mid-test")
        self.expect(not self.apb.ready_in_reset,
                    f"apb_pready high with rst_n low in cycles {self.apb.ready_in_reset[:8]} "
                    f"(rst_n driven low from cycle {start + 1})")


# =============================================================================
# Error events, one at a time
# =============================================================================
@pyuvm.test()
class ErrorCodes(RegisterTest):
    """Every error event that the engine ports and memory masters can raise in
    this release, each checked in the log, the counters and IRQ_STATUS; then
    the interrupt enable rule, W1C and WC."""

    async def body(self):
        p, bench = self.params, self.bench
        await bench.wait_credits_home()
        await self.check_counters("after reset")
        await self.check_log_status("after reset")

        port_a, port_b, port_c = 1 % p.ports, 2 % p.ports, 3 % p.ports

        # unknown opcode, unknown atomic operation
        await self.event_raw(port_a, RawBeat(13, self.fresh_id(port_a), addr=0x12_3456_789A),
                             regs.BAD_OPCODE, "opcode 13")
        await self.event_raw(port_a, RawBeat(OP_ATOMIC, self.fresh_id(port_a),
                                             addr=0x40_0000_1008, atomic_op=12),
                             regs.BAD_OPCODE, "atomic operation 12")

        # hash operation on a disabled table
        await self.event_raw(port_b, RawBeat(OP_PROBE, self.fresh_id(port_b), addr=0x55_0000_0040,
                                             table=5, data=0x0123_4567_89AB_CDEF),
                             regs.TABLE_DISABLED, "Probe of disabled table 5")

        # misaligned atomic
        await self.event_raw(port_c, RawBeat(OP_ATOMIC, self.fresh_id(port_c),
                                             addr=0x10_0000_0044, atomic_op=ATOMIC_ADD, data=1),
                             regs.MISALIGNED, "Atomic at 0x1000000044")

        await self.duplicate_id(0)
        await self.beat_without_credit(port_a)
        await self.memory_read_error()
        await self.memory_write_error()
        await self.interrupt_rule()

    async def event_raw(self, port, beat, code, what):
        self.raw(port).send_raw(beat)
        await self.wait_raw([beat])
        self.raise_events([(port, code, beat.addr, regs.engine_info(beat.id, beat.opcode, beat.atomic_op))])
        await self.check_event(what)

    async def check_event(self, what, addr_any=None):
        await self.settle()
        await self.check_counters(what)
        await self.check_log_status(what)
        await self.check_log_head(what, addr_any)
        await self.pop()
        await self.check_log_status(f"{what}, after ERR_LOG_POP")

    async def duplicate_id(self, port):
        bench, p = self.bench, self.params
        line = p.line_at(0, 3, 7)
        for master in bench.masters:
            master.held_reads.add(line)
        item = await self.send(port, "RS", line, wait=False)
        await bench.wait_until(lambda: item.op is not None and item.op.request is not None, 500,
                               "ReadShared accepted")
        held_id = item.op.request.id
        beat = RawBeat(OP_EVICT, held_id, addr=0x03_0000_1240, respond=False)
        self.raw(port).send_raw(beat)
        await self.wait_raw([beat])
        await bench.cycles(50)
        self.expect(not item.done.is_set(), "ReadShared finished while memory held its data")
        self.raise_events([(port, regs.DUP_ID, beat.addr, regs.engine_info(held_id, OP_EVICT))])
        await self.check_event(f"Evict reusing id {held_id}")
        for master in bench.masters:
            master.held_reads.discard(line)
        await item.done.wait()

    async def beat_without_credit(self, port):
        """Responses are held back until the port stops returning credits;
        then one ReadShared is sent with no credit."""
        bench = self.bench
        bfm = self.raw(port)
        bfm.config.rsp_stall = 1.0
        filler = []
        for _ in range(12):
            beat = RawBeat(14, self.fresh_id(port), addr=0x20_0000_0000 + 64 * len(filler))
            filler.append(beat)
            bfm.send_raw(beat)
            self.next_id[port] += 1
        stuck = lambda: bfm.credits == 0 and any(b.sent_cycle is None for b in filler)
        await bench.wait_until(lambda: stuck() or all(b.sent_cycle is not None for b in filler),
                               3000, "credits used up")
        self.expect(stuck(), "the port kept returning credits with its responses stalled, so "
                             "no beat could be sent without a credit")
        used = [b for b in bfm.raw_sent if b in filler]
        orphan = RawBeat(OP_READ_SHARED, bfm.free_ids()[0], addr=0x0A_BCDE_F000, credit=False,
                         respond=False)
        bfm.raw_queue.appendleft(orphan)
        await bench.wait_until(lambda: orphan.sent_cycle is not None, 200, "beat without credit")
        await bench.cycles(5)
        bfm.config.rsp_stall = 0.0
        await self.wait_raw(filler)
        events = [(port, regs.BAD_OPCODE, b.addr, regs.engine_info(b.id, 14, b.atomic_op)) for b in filler]
        events.append((port, regs.NO_CREDIT, orphan.addr, regs.engine_info(orphan.id,
                                                                           OP_READ_SHARED)))
        self.bench.info(f"{len(used)} beats sent before credits ran out")
        for unit, code, addr, info in events:
            self.counts[code] += 1
            self.irq_status |= regs.STATUS_BIT[code]
        await self.settle()
        await self.check_counters("BAD_OPCODE beats and one beat without credit")
        # the beat without credit sits between the BAD_OPCODE beats in time, so
        # its entry is looked for by code
        seen = []
        for _ in range(len(filler) + 1):
            code = await self.read(regs.ERR_LOG_CODE)
            info = await self.read(regs.ERR_LOG_INFO)
            low = await self.read(regs.ERR_LOG_ADDR_LO)
            high = await self.read(regs.ERR_LOG_ADDR_HI)
            seen.append((code, info & 0xFFFF, high << 32 | low))
            await self.write(regs.ERR_LOG_POP, 0)
        expected = {(regs.err_log_code(c, u), i, a) for u, c, a, i in events}
        self.expect(set(seen) == expected and len(seen) == len(expected),
                    f"log after the beat without credit: {[(hex(c), hex(i), hex(a)) for c, i, a in seen]}"
                    f", expected {[(hex(c), hex(i), hex(a)) for c, i, a in sorted(expected)]}")
        bad = [s for s in seen if s[0] == regs.err_log_code(regs.BAD_OPCODE, port)]
        order = [s[2] for s in bad]
        self.expect(order == [b.addr for b in filler], "BAD_OPCODE entries of one port are not "
                                                       "in the order of their beats")
        await self.check_counters("after the beat without credit")
        await self.check_log_status("after the beat without credit")

    async def memory_read_error(self):
        bench, p = self.bench, self.params
        line = p.line_at(1 % p.banks, 5, 3)
        bench.memory.error_lines.add(line)
        for master in bench.masters:
            master.error_beats[line] = (1,)
        item = await self.send(0, "RS", line)
        self.expect(item.op.request.poison == 0xFF, "fill with a read error was not poisoned")
        await self.settle()
        if await self.take_fill_poison_reads([line], f"read error on line {line:#x}"):
            return
        self.raise_events([(regs.UNIT_MEMORY, regs.MEM_READ, line << 6, None)])
        await self.check_event(f"read error on line {line:#x}")

    async def memory_write_error(self):
        bench, p = self.bench, self.params
        bank, set_index = 0, 9
        line = p.line_at(bank, set_index, 1)
        await self.send(0, "RU", line)
        await self.store(0, line, 4, 0xE0E0)
        await self.send(0, "WB", line)
        writes = self.memory_writes()
        bench.configure_memory(write_error_rate=1.0)
        for index, filler in enumerate(set_lines(p, bank, set_index, 2 * p.ways, first_tag=2)):
            await self.send(1 + index % (p.ports - 1), "RS", filler)
            await self.send(1 + index % (p.ports - 1), "EV", filler)
            if self.memory_writes() > writes:
                break
        await bench.cycles(100)
        bench.configure_memory(write_error_rate=0.0)
        self.expect(self.memory_writes() == writes + 1,
                    f"{self.memory_writes() - writes} write-backs, expected the one dirty line")
        self.raise_events([(regs.UNIT_MEMORY, regs.MEM_WRITE, line << 6, None)])
        await self.check_event(f"write error on line {line:#x}")

    async def interrupt_rule(self):
        bench = self.bench
        bench.irq_allowed = True
        await self.expect_reg(regs.IRQ_STATUS, self.irq_status)
        self.expect(bench.irq == 0, "irq high with IRQ_ENABLE zero")
        if self.irq_status & regs.IRQ_UNCORRECTED:
            await self.write(regs.IRQ_STATUS, regs.IRQ_UNCORRECTED)
            self.irq_status &= ~regs.IRQ_UNCORRECTED
        await self.expect_reg(regs.IRQ_STATUS, regs.IRQ_PROTOCOL | regs.IRQ_MEMORY)

        async def set_and_check(offset, value, level, what):
            transfer = await self.write(offset, value)
            await bench.cycles(4)
            cycle = transfer.cycle
            trace = [self.irq_trace.get(c) for c in (cycle, cycle + 1, cycle + 2, cycle + 3)]
            before = trace[0]
            self.expect(trace[1] == before and trace[2] == level and trace[3] == level,
                        f"{what}: irq over the write cycle and the three after is {trace}, "
                        f"expected {before}, {before}, {level}, {level} (registered, high in the "
                        f"cycle after the enabled status bit is set)")

        await set_and_check(regs.IRQ_ENABLE, regs.IRQ_PROTOCOL, 1, "enable PROTOCOL")
        await set_and_check(regs.IRQ_ENABLE, regs.IRQ_HOST | regs.IRQ_TABLE, 0,
                            "enable only bits not set")
        await set_and_check(regs.IRQ_ENABLE, 0xFF, 1, "enable every bit")
        await set_and_check(regs.IRQ_STATUS, regs.IRQ_PROTOCOL, 1, "clear PROTOCOL, MEMORY left")
        await self.expect_reg(regs.IRQ_STATUS, regs.IRQ_MEMORY, "IRQ_STATUS after W1C of PROTOCOL")
        await set_and_check(regs.IRQ_STATUS, regs.IRQ_MEMORY | regs.IRQ_CORRECTED, 0,
                            "clear MEMORY")
        self.irq_status = 0
        await self.expect_reg(regs.IRQ_STATUS, 0, "IRQ_STATUS after W1C")

        # a new event with the enable set raises irq
        port = 1 % self.params.ports
        beat = RawBeat(12, self.fresh_id(port), addr=0x7F_FFFF_FFF8)
        self.raw(port).send_raw(beat)
        await self.wait_raw([beat])
        self.raise_events([(port, regs.BAD_OPCODE, beat.addr, regs.engine_info(beat.id, 12, beat.atomic_op))])
        await self.settle()
        self.expect(bench.irq == 1, "irq low after a PROTOCOL event with the bit enabled")
        await self.check_log_status("event with the interrupt enabled")
        await set_and_check(regs.IRQ_ENABLE, 0, 0, "disable every bit")
        await set_and_check(regs.IRQ_ENABLE, regs.IRQ_PROTOCOL, 1, "enable PROTOCOL again")
        await set_and_check(regs.IRQ_STATUS, 0xFF, 0, "clear every bit")
        self.irq_status = 0

        # WC counters and the overflow count
        await self.write(regs.err_count(regs.BAD_OPCODE), 0x1234)
        self.counts[regs.BAD_OPCODE] = 0
        await self.write(regs.err_count(regs.MEM_READ), 0)
        self.counts[regs.MEM_READ] = 0
        await self.check_counters("after WC writes")
        await self.drain_log("final log")
        await self.write(regs.ERR_LOG_POP, 0)
        await self.check_log_status("ERR_LOG_POP with the log empty")
        await self.write(regs.IRQ_ENABLE, 0)


# =============================================================================
# Same fault on every port in one cycle, and a full log
# =============================================================================
@pyuvm.test()
class ErrorBurst(RegisterTest):
    """Rounds of one fault on every port in the same cycle. The log fills in
    the middle of a round, so the lower ports of that round are logged and
    the rest counted in ERR_LOG_OVERFLOW."""

    async def body(self):
        p, bench = self.params, self.bench
        await bench.wait_credits_home()
        await self.round([0], 13, "single event")
        kinds = [(15, 0, 0, "opcode 15"), (OP_PROBE, 0, 0, "Probe of a disabled table"),
                 (OP_ATOMIC, 3, ATOMIC_ADD, "misaligned Atomic"),
                 (OP_ATOMIC, 0, 15, "atomic operation 15")]
        index = 0
        while len(self.log_entries) < regs.LOG_DEPTH or self.overflow < p.ports:
            opcode, offset, atomic_op, what = kinds[index % len(kinds)]
            await self.round(range(p.ports), opcode, what, offset, atomic_op)
            index += 1
        await self.check_counters("after the rounds")
        await self.check_log_status("after the rounds")
        self.expect(self.overflow > 0, "no event overflowed the log")

        # one entry removed, one more event logged
        await self.pop()
        await self.round([p.ports - 1], 12, "event after a pop")
        await self.check_counters("after a pop")
        await self.drain_log("burst log")
        await self.write(regs.ERR_LOG_OVERFLOW, 0xFFFF_FFFF)
        self.overflow = 0
        await self.write(regs.IRQ_STATUS, 0xFF)
        self.irq_status = 0
        await self.check_log_status("after clearing the overflow count")
        await self.memory_reads_together()

    async def round(self, ports, opcode, what, addr_low=0, atomic_op=0):
        bench = self.bench
        at = bench.cycle + 6
        beats, events = [], []
        for port in ports:
            req_id = self.fresh_id(port)
            addr = (0x31_0000_0000 + (port << 12) + (len(self.log_entries) << 6)
                    + self.overflow * 0x40_0000) | addr_low
            beat = RawBeat(opcode, req_id, addr=addr, table=(port + 1) % 16,
                           atomic_op=atomic_op, data=port, at_cycle=at)
            beats.append(beat)
            self.raw(port).send_raw(beat)
        await self.wait_raw(beats)
        for beat in beats:
            self.expect(beat.sent_cycle == at, f"{what}: beat {beat} sent in cycle "
                                               f"{beat.sent_cycle}, not {at}")
        code = {13: regs.BAD_OPCODE, 15: regs.BAD_OPCODE, 12: regs.BAD_OPCODE,
                OP_PROBE: regs.TABLE_DISABLED}.get(opcode)
        if opcode == OP_ATOMIC:
            code = regs.BAD_OPCODE if atomic_op >= 10 else regs.MISALIGNED
        for port, beat in zip(ports, beats):
            events.append((port, code, beat.addr, regs.engine_info(beat.id, opcode, beat.atomic_op)))
        self.raise_events(events)
        await self.settle()
        self.bench.info(f"{what} on ports {list(ports)}: log {len(self.log_entries)}, "
                  f"overflow {self.overflow}")

    async def memory_reads_together(self):
        """Two fills that fail on both masters, requested in the same cycle."""
        bench, p = self.bench, self.params
        # master line[BANK_BITS] is bit 0 of the set, so sets 6 and 7 use both masters
        lines = [p.line_at(0, 6, 11), p.line_at(1 % p.banks, 7, 11)]
        for line in lines:
            bench.memory.error_lines.add(line)
            for master in bench.masters:
                master.error_beats[line] = (0, 1)
        items = await self.send_together([(0, "RS", lines[0]), (1 % p.ports, "RS", lines[1])])
        for item in items:
            self.expect(item.op.request.poison == 0xFF, "fill with a read error not poisoned")
        await self.settle()
        if await self.take_fill_poison_reads(lines, "two read errors"):
            return
        events = [(regs.UNIT_MEMORY, regs.MEM_READ, line << 6, None) for line in lines]
        self.raise_events(events)
        await self.check_counters("two read errors")
        await self.check_log_status("two read errors")
        addresses = {line << 6 for line in lines}
        first = await self.check_log_head("read errors, first", addr_any=addresses)
        await self.pop()
        await self.check_log_head("read errors, second", addr_any=addresses - {first})
        await self.pop()
        await self.check_log_status("read errors popped")


# =============================================================================
# Descriptors and the hash operations of this release
# =============================================================================
@pyuvm.test()
class DescriptorEnable(RegisterTest):
    """A hash operation to a disabled table is refused by the port with
    TABLE_DISABLED. Once the table is enabled through its descriptor, every
    hash operation is answered by the bank as the hash-table model gives, one
    at a time, also after the key width is changed. A PIN under the reset
    quota of zero is refused, and an aligned Atomic answers its old value.
    Disabling the table again makes the port refuse it."""

    async def body(self):
        p, bench = self.params, self.bench
        await bench.wait_credits_home()
        table, port = 6, 1 % p.ports

        beat = await self.hash_op(port, OP_PROBE, table, 0x1111, expect=Response(RES_ERROR))
        self.raise_events([(port, regs.TABLE_DISABLED, beat.addr,
                            regs.engine_info(beat.id, OP_PROBE, beat.atomic_op))])
        await self.settle()
        await self.check_counters("Probe of a disabled table")
        await self.drain_log("Probe of a disabled table")

        # empty head buckets in card memory, which the cache holds none of yet
        desc = Descriptor(enable=True, key16=False, chain_limit=2, log2_buckets=6,
                          base=0x0040_0000 >> 6, ovf_base=0x0080_0000 >> 6, ovf_lines=0x400)
        self.model = HashTableModel(DictLines(default=bench.memory.peek), p.banks)
        self.model.set_descriptor(table, desc)
        card = HashTableModel(CardLines(bench.memory), p.banks)
        card.set_descriptor(table, desc)
        card.clear_heads(table)
        self.model.clear_heads(table)
        for field, value in desc.register_writes():
            await self.write(regs.desc(table, field), value)
        await self.expect_reg(regs.desc(table, "DESC_CTRL"), desc.ctrl())

        for key in range(8):
            for opcode in (OP_PROBE, OP_INSERT, OP_UPSERT_ADD, OP_PROBE, OP_DELETE, OP_INSERT):
                await self.hash_op((port + key) % p.ports, opcode, table, 0xABCD_0000 + key,
                                   value=key + 1)
        await self.hash_op(port, OP_PROBE, table, 0xABCD_0003, pin=1)

        desc16 = desc.copy()
        desc16.key16 = True
        self.model.set_descriptor(table, desc16, reset_bump=False)
        await self.write(regs.desc(table, "DESC_CTRL"), desc16.ctrl())
        await self.hash_op(port, OP_INSERT, table, (1 << 127) | 5, value=9)
        await self.hash_op(port, OP_PROBE, table, (1 << 127) | 5)
        await self.settle(100)
        await self.check_counters("hash operations on an enabled table")
        await self.check_log_status("hash operations on an enabled table")

        # PIN is refused, an aligned Atomic returns the word's old value
        pin = RawBeat(OP_PIN, self.fresh_id(port), addr=0x12_0000_0000, data=1,
                      expect_result=RES_PIN_REFUSED, expect_pin_status=PIN_STATUS_REFUSED)
        self.raw(port).send_raw(pin)
        await self.wait_raw([pin])
        old = self.model.atomic(0x12_0000_0048, ATOMIC_ADD, 1)
        atomic = RawBeat(OP_ATOMIC, self.fresh_id(port), addr=0x12_0000_0048,
                         atomic_op=ATOMIC_ADD, data=1, expect_result=old.result,
                         expect_data=old.data(atomic=True))
        self.raw(port).send_raw(atomic)
        await self.wait_raw([atomic])
        await self.settle(100)
        await self.check_counters("PIN and aligned Atomic")
        await self.check_log_status("PIN and aligned Atomic")

        # disabled again: refused by the port
        await self.write(regs.desc(table, "DESC_CTRL"), desc16.ctrl() & ~regs.DESC_ENABLE)
        beat = await self.hash_op(port, OP_DELETE, table, 0x42, expect=Response(RES_ERROR))
        other = await self.hash_op(port, OP_PROBE, (table + 1) % 16, 0x43,
                                   expect=Response(RES_ERROR))
        self.raise_events([(port, regs.TABLE_DISABLED, beat.addr,
                            regs.engine_info(beat.id, OP_DELETE, beat.atomic_op))])
        self.raise_events([(port, regs.TABLE_DISABLED, other.addr,
                            regs.engine_info(other.id, OP_PROBE, other.atomic_op))])
        await self.settle()
        await self.check_counters("table disabled again")
        await self.drain_log("table disabled again")
        await self.write(regs.IRQ_STATUS, 0xFF)

    async def hash_op(self, port, opcode, table, key, value=0, pin=0, expect=None):
        """Sends one hash operation and waits for its answer, which must equal
        expect, or the model's outcome when expect is None."""
        if expect is None:
            expect = self.model.hash_op(opcode, table, key, value)
        # no quota is written here, so every pin of a flagged Probe that hits is refused
        pin_status = PIN_STATUS_REFUSED if pin and expect.result == RES_HIT else 0
        beat = RawBeat(opcode, self.fresh_id(port), addr=0x2A_0000_0000 | (key & 0xFFF) << 6,
                       table=table, pin=pin, data=(value << 128) | key,
                       expect_result=expect.result, expect_data=expect.data(),
                       expect_pin_status=pin_status)
        self.raw(port).send_raw(beat)
        await self.wait_raw([beat])
        return beat


# =============================================================================
# Partition masks and requester classes
# =============================================================================
@pyuvm.test()
class PartitionClasses(RegisterTest):
    """Class and mask read-back per field; with an empty class mask every
    victim choice widens and is counted as PART_WIDENED only; with a one-way
    mask a second miss to the set must evict the first line."""

    async def body(self):
        p, bench = self.params, self.bench
        ways_mask = (1 << p.ways) - 1
        for cls in range(regs.NUM_CLASSES):
            for value in (0, 1 << (p.ways - 1), 0x5555_5555, ways_mask):
                await self.write(regs.part_mask(cls), value)
                await self.expect_reg(regs.part_mask(cls), value & ways_mask)
        classes = 0
        for port in range(p.ports):
            classes |= ((port * 3 + 1) % 4) << (2 * port)
        await self.write(regs.REQ_CLASS0, classes | 0xFFFF_FFFF << (2 * p.ports))
        await self.expect_reg(regs.REQ_CLASS0, classes)
        await self.write(regs.REQ_CLASS1, 0x2 | 0x3 << 2 | 0xF0)
        await self.expect_reg(regs.REQ_CLASS1, 0xE)
        await self.write(regs.REQ_CLASS1, 0)
        for cls in range(regs.NUM_CLASSES):
            await self.write(regs.part_mask(cls), ways_mask)

        # port 1 in class 1 with no ways: every miss widens
        port_widen, port_one = 1 % p.ports, 2 % p.ports
        await self.write(regs.REQ_CLASS0, 1 << (2 * port_widen) | 2 << (2 * port_one))
        await self.write(regs.part_mask(1), 0)
        lines = [p.line_at(b % p.banks, 12, 1 + b) for b in range(6)]
        for line in lines:
            await self.send(port_widen, "RS", line)
            await bench.cycles(20)
        self.counts[regs.PART_WIDENED] += len(lines)
        await self.send(0, "RS", p.line_at(0, 13, 1))
        await self.settle()
        await self.check_counters("misses of a class with an empty mask")
        await self.check_log_status("misses of a class with an empty mask")

        # port 2 in class 2 with one way: the second miss evicts the first line
        self.start_memory_log()
        await self.write(regs.part_mask(2), 1 << (p.ways - 1))
        first, second = p.line_at(0, 14, 1), p.line_at(0, 14, 2)
        await self.send(port_one, "RS", first)
        await bench.cycles(50)
        await self.send(port_one, "RS", second)
        await bench.wait_until(lambda: self.state(port_one, first) == I, 2000,
                               f"line {first:#x} back-invalidated from port {port_one}")
        await self.settle()
        await self.check_counters("one-way class mask")
        reads = self.reads_of(first)
        await self.send(0, "RS", first)
        self.expect(self.reads_of(first) == reads + 1,
                    f"line {first:#x} still cached after a miss of a one-way class to its set")
        await self.write(regs.REQ_CLASS0, 0)
        for cls in range(regs.NUM_CLASSES):
            await self.write(regs.part_mask(cls), ways_mask)
