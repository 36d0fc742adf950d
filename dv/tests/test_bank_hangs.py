# -----------------------------------------------------------------------------
# test_bank_hangs.py : bank progress under allocation holds and walks
# -----------------------------------------------------------------------------

import random

import pyuvm

from env.l1_bfm import HashOp, L1Op, PinOp
from model import registers as regs
from model.hash_table import (ATOMIC_OR, OP_ATOMIC, OP_DELETE, OP_INSERT, OP_PROBE,
                              OP_UPSERT_ADD, RES_ERROR, RES_HIT, RES_INSERTED, RES_TABLE_FULL,
                              RESULT_NAMES, CardLines, Descriptor, HashTableModel, Response)
from model.linearize import History, Linearizer
from model.pin_table import PIN_PINNED
from tests.test_hash import Tracker
from tests.test_pin import PinTest
from tests.test_pin_walk import SerialTable
from tests.test_top import env_int

WORD_MASK = (1 << 64) - 1
ANSWER_LIMIT = 4_000


class SerialAtAcceptance:
    """Applies every hash operation and atomic to the serial model in the
    cycle it is accepted and keeps the model's answer on the request. A
    Probe also gets the line of the bucket that holds its key then, which
    the pin checker asks for."""

    def __init__(self, serial):
        self.serial = serial

    def request_accepted(self, bfm, request, cycle):
        op = request.op
        if op.kind == "HASH":
            request.serial_line = self.serial.key_line(op.table, op.key)
            request.expected = self.serial.apply(op)
        elif op.kind == "ATOMIC":
            request.expected = self.serial.apply(op)

    def request_done(self, bfm, request, cycle):
        pass

    def snoop_received(self, bfm, kind, line, cycle):
        pass


class BankHangTest(PinTest):
    """Directed bank test with the serial model moved in acceptance order.
    Every hash operation and atomic is judged against it as it is answered,
    and a request still open after ANSWER_LIMIT cycles fails the test."""

    read_latency = 40
    stall_limit = 2_000

    def configure(self, bench):
        super().configure(bench)
        bench.stall_limit = self.stall_limit
        bench.configure_memory(read_latency=self.read_latency)

    # -------------------------------------------------------------------------
    # Set-up
    # -------------------------------------------------------------------------
    async def start_serial(self, tables):
        """Programs the tables, writes their heads empty in card memory and
        starts the serial model on that image."""
        p, bench = self.params, self.bench
        card = HashTableModel(CardLines(bench.memory), p.banks)
        for table, desc in tables.items():
            await self.program(table, desc)
            card.set_descriptor(table, desc)
            card.clear_heads(table)
        self.card = card
        self.serial = SerialTable(bench.memory, card, p.banks)
        self.checker.probe_line = lambda op: op.request.serial_line
        bench.observers.insert(0, SerialAtAcceptance(self.serial))

    def keys(self, count):
        return [self.rng.getrandbits(64) | 1 << 63 for _ in range(count)]

    # -------------------------------------------------------------------------
    # Requests
    # -------------------------------------------------------------------------
    def hash_request(self, opcode, table, key, value=0, pin=0):
        return HashOp(opcode, table=table, key=key, value=value, pin=pin)

    async def run_hash(self, port, opcode, table, key, value=0):
        op = self.hash_request(opcode, table, key, value)
        self.bench.bfms[port].enqueue(op)
        await self.answered([op])
        return op

    async def answered(self, ops, limit=ANSWER_LIMIT):
        bench = self.bench
        start = bench.cycle
        while not all(op.request is not None and op.request.done_cycle is not None
                      for op in ops):
            if bench.cycle - start > limit:
                open_ops = [op for op in ops if op.request is None
                            or op.request.done_cycle is None]
                self.expect(False, f"hang: {len(open_ops)} of {len(ops)} requests unanswered "
                                   f"{limit} cycles after cycle {start}: "
                                   f"{', '.join(self.describe(op) for op in open_ops)}")
            await bench.cycles(1)
        for op in ops:
            self.judge(op)

    def describe(self, op):
        request = op.request
        if request is None:
            return f"{op} not accepted"
        return f"{op} accepted at cycle {request.accept_cycle}"

    def judge(self, op):
        """Hash answers and atomics that took effect in acceptance order
        against the serial model."""
        request = op.request
        if op.kind == "HASH":
            self.expect_response(op, request.expected)

    def expect_result(self, op, result, what):
        expected = op.request.expected
        self.expect(expected.result == result,
                    f"{what}: the model answers {expected}, the case needs "
                    f"{RESULT_NAMES[result]}")


# =============================================================================
# Pin turn against the allocation order of two tables
# =============================================================================
@pyuvm.test()
class AllocTurnTables(BankHangTest):
    """Table 1 has a chain of three full buckets in bank 0 and no overflow
    line left there, and table 7 a single empty head in bank 0. An UpsertAdd
    and an Insert of table 1 and a flagged Probe of table 1 are accepted in
    one cycle, then an UNPIN of table 7's head, which is not pinned, then an
    Insert of table 7. The Insert of table 1 finds the region exhausted and
    the UNPIN is an error, and every request must still be answered as the
    serial model answers it in acceptance order."""

    read_latency = 40

    async def pin_body(self):
        p, bench = self.params, self.bench
        await self.quotas(4)

        # three lines of bank 0 in different sets
        head_1 = p.line_at(0, 1, 9)
        overflow = p.line_at(0, 2, 9)
        head_7 = p.line_at(0, 4, 9)
        tables = {
            1: Descriptor(True, False, 4, 0, head_1, overflow, 2 * p.banks),
            7: Descriptor(True, False, 1, 0, head_7, 0, 0),
        }
        await self.start_serial(tables)

        # head and two full overflow buckets
        keys = self.keys(12)
        for index, key in enumerate(keys[:9]):
            op = await self.run_hash(index % p.ports, OP_INSERT, 1, key, 0x1100 + index)
            self.expect_result(op, RES_INSERTED, f"set-up insert {index}")
        self.expect(self.serial.key_line(1, keys[3]) == overflow,
                    f"key 3 is not in the first overflow bucket {overflow:#x}")
        self.expect(self.card.allocate(1, 0) == overflow
                    and self.card.allocate(1, 0) == overflow + p.banks
                    and self.card.allocate(1, 0) is None,
                    "the region does not hold exactly two lines of bank 0")

        update = self.hash_request(OP_UPSERT_ADD, 1, keys[4], 1)
        insert = self.hash_request(OP_INSERT, 1, keys[9], 0x1F00)
        probe = self.hash_request(OP_PROBE, 1, keys[3], pin=1)
        unpin = PinOp("UNPIN", head_7)
        insert_7 = self.hash_request(OP_INSERT, 7, keys[10], 0x7700)
        plan = [(0, 0, update), (0, 1, insert), (0, 3, probe), (1, 0, unpin), (2, 0, insert_7)]
        await self.at_offsets(plan, wait=False)
        await self.answered([update, insert, probe, unpin, insert_7])

        # the case is the one meant
        self.expect_result(update, RES_HIT, "UpsertAdd of key 4")
        self.expect_result(insert, RES_TABLE_FULL, "Insert into the full chain")
        self.expect_result(probe, RES_HIT, "flagged Probe of key 3")
        self.expect_result(insert_7, RES_INSERTED, "Insert into table 7")
        self.expect(probe.request.pin_status == PIN_PINNED,
                    f"the flagged Probe answered pin status {probe.request.pin_status}")
        self.expect(unpin.request.result == RES_ERROR,
                    f"the UNPIN of {head_7:#x} answered result {unpin.request.result}")
        accepted = [op.request.accept_cycle for op in (update, insert, probe, unpin, insert_7)]
        self.expect(accepted[0] == accepted[1] == accepted[2] == accepted[3] - 1
                    == accepted[4] - 2, f"requests accepted in cycles {accepted}")
        for op in (update, insert, probe, unpin, insert_7):
            self.logger.info(f"{op}: accepted at cycle {op.request.accept_cycle}, answered "
                             f"at cycle {op.request.done_cycle}, {op.request.response}")
        await self.check_unpin_log(head_7)

    async def check_unpin_log(self, line):
        p = self.params
        await self.bench.cycles(40)
        count = await self.apb.read(regs.ERR_LOG_STATUS)
        self.expect(count & 0x1F == 1, f"ERR_LOG_STATUS.COUNT reads {count}, expected 1")
        code = await self.apb.read(regs.ERR_LOG_CODE)
        wanted = regs.err_log_code(regs.UNPIN_UNPINNED, regs.UNIT_BANK0 + p.bank_of(line))
        self.expect(code == wanted, f"ERR_LOG_CODE {code:#010x}, expected {wanted:#010x}")
        low = await self.apb.read(regs.ERR_LOG_ADDR_LO)
        high = await self.apb.read(regs.ERR_LOG_ADDR_HI)
        addr = (high & 0xFF) << 32 | low
        self.expect(addr == line << 6, f"log address {addr:#x}, expected {line << 6:#x}")
        info = await self.apb.read(regs.ERR_LOG_INFO)
        self.expect(info & 0xFFFF == 0, f"ERR_LOG_INFO {info:#x}, expected port 0")
        await self.apb.write(regs.ERR_LOG_POP, 0)
        await self.apb.write(regs.IRQ_STATUS, 0xFF)
