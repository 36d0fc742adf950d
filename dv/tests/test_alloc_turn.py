# -----------------------------------------------------------------------------
# test_alloc_turn.py : allocation turns against holds and the pin turn
# -----------------------------------------------------------------------------

import pyuvm

from env.l1_bfm import HashOp, PinOp
from model import registers as regs
from model.hash_table import (OP_INSERT, OP_PROBE, OP_UPSERT_ADD, Descriptor, DictLines,
                              HashTableModel)
from model.pin_table import PIN_PINNED
from tests.test_pin import PinTest

FULL_TABLE = 1
SPARE_TABLE = 7
FIRST_KEY = 0x0A11_0C00_0000
DELTA = 1


@pyuvm.test()
class AllocTurnPinHold(PinTest):
    """Table 1 has a single chain in bank 0 whose head and two overflow
    buckets are full, with no free line of its region left in the bank.
    Port 0 sends an UpsertAdd of a stored key while port 1 inserts a new key
    into the chain and port 3 probes a key of the first overflow bucket with
    the pin flag. Port 0 then sends an UNPIN of a line that is not pinned, and
    an Insert into table 7, whose head lies in bank 0 on the UNPIN's line.
    The held Insert of table 1 and the table-7 Insert behind the UNPIN must
    take their allocation turns in acceptance order, so all five are
    answered as the serial execution in acceptance order gives."""

    read_latency = 40
    answer_limit = 5_000

    def configure(self, bench):
        super().configure(bench)
        bench.configure_memory(read_latency=self.read_latency)

    async def pin_body(self):
        p = self.params
        await self.quotas(4)

        # heads and region in bank 0, the region's two lines there in sets 8 and 9
        full_head, region, spare_head = (p.line_at(0, s, 5) for s in (1, 8, 4))
        for line in (full_head, spare_head):
            self.bench.memory.lines[line] = 0
        snapshot = dict(self.bench.memory.lines)
        serial = HashTableModel(DictLines(lambda line: snapshot.get(line, 0)), p.banks)
        full = Descriptor(enable=True, key16=False, chain_limit=4, log2_buckets=0,
                          base=full_head, ovf_base=region, ovf_lines=2 * p.banks)
        spare = Descriptor(enable=True, key16=False, chain_limit=1, log2_buckets=0,
                           base=spare_head, ovf_base=region, ovf_lines=0)
        for table, desc in ((FULL_TABLE, full), (SPARE_TABLE, spare)):
            await self.program(table, desc)
            serial.set_descriptor(table, desc)
        self.serial = serial

        # nine keys fill the head and both overflow buckets of bank 0
        keys = [FIRST_KEY + index for index in range(11)]
        stored, new_key, spare_key = keys[:9], keys[9], keys[10]
        for key in stored:
            op = await self.hash_op(0, OP_INSERT, FULL_TABLE, key, value=key)
            self.judge(op, 0, OP_INSERT, FULL_TABLE, key, key)
        chain = serial.chain_lines(FULL_TABLE, full_head)
        self.expect(len(chain) == 3 and all(p.bank_of(line) == 0 for line in chain),
                    f"model: the chain of table {FULL_TABLE} is {[hex(l) for l in chain]}")
        self.expect(serial.bump_pointer(0, FULL_TABLE) >= full.region_end(),
                    "model: bank 0 still has a free line of the region")
        first_overflow = chain[1]
        self.checker.probe_line = lambda op: first_overflow if op.key == stored[3] else None

        # the meeting, in acceptance order by cycle and then port
        upsert = HashOp(OP_UPSERT_ADD, table=FULL_TABLE, key=stored[4], value=DELTA)
        insert = HashOp(OP_INSERT, table=FULL_TABLE, key=new_key, value=new_key)
        probe = HashOp(OP_PROBE, table=FULL_TABLE, key=stored[3], pin=1)
        unpin = PinOp("UNPIN", spare_head)
        spare_insert = HashOp(OP_INSERT, table=SPARE_TABLE, key=spare_key, value=spare_key)
        plan = [(0, 0, upsert), (0, 1, insert), (0, 3 % p.ports, probe), (1, 0, unpin),
                (2, 0, spare_insert)]
        await self.at_offsets(plan, wait=False)
        for _, _, op in plan:
            await self.wait_op(op, self.answer_limit)

        hashed = [(upsert, 0, OP_UPSERT_ADD, FULL_TABLE, stored[4], DELTA),
                  (insert, 1, OP_INSERT, FULL_TABLE, new_key, new_key),
                  (probe, 3 % p.ports, OP_PROBE, FULL_TABLE, stored[3], 0),
                  (spare_insert, 0, OP_INSERT, SPARE_TABLE, spare_key, spare_key)]
        for op, port, opcode, table, key, value in sorted(
                hashed, key=lambda item: (item[0].request.accept_cycle, item[1])):
            self.judge(op, port, opcode, table, key, value)
        self.expect(probe.request.pin_status == PIN_PINNED,
                    f"the flagged Probe reported pin status {probe.request.pin_status}")
        self.expect(unpin.request.pin_expect.error == regs.UNPIN_UNPINNED,
                    f"model: the UNPIN of {spare_head:#x} gives error "
                    f"{unpin.request.pin_expect.error}")
        for op in (upsert, insert, probe, unpin, spare_insert):
            self.logger.info(f"{op} accepted at cycle {op.request.accept_cycle}, answered at "
                             f"cycle {op.request.done_cycle}")

        # later operations of the three ports still go through
        for port in (0, 1, 3 % p.ports):
            op = await self.hash_op(port, OP_PROBE, FULL_TABLE, stored[port])
            self.judge(op, port, OP_PROBE, FULL_TABLE, stored[port], 0)

    async def hash_op(self, port, opcode, table, key, value=0):
        op = HashOp(opcode, table=table, key=key, value=value)
        self.bench.bfms[port].enqueue(op)
        await self.wait_op(op, self.answer_limit)
        return op

    def judge(self, op, port, opcode, table, key, value):
        effect = self.serial.hash_effect(opcode, table, key, value)
        self.serial.commit(effect, table, key)
        self.expect_response(op, effect.response, f"port {port} ")
