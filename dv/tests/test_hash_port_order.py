# -----------------------------------------------------------------------------
# test_hash_port_order.py : one port's hash operations across banks
# -----------------------------------------------------------------------------

import pyuvm

from model.coherent import E, M
from tests import hash_expect as hx
from tests.test_hash_directed import HashTest

HIT = hx.RESULT_NAMES.index("HIT")
MISS = hx.RESULT_NAMES.index("MISS")
STORED_FIRST = 2
STORED_LATE = 3
SNOOP_DELAY = 300
DELETE_GAP = 30
READ_GAP = 40


@pyuvm.test()
class HashPortOrderRecall(HashTest):
    """Two tables of chain limit 1, key A in a head of bank 0 and key B in a
    head of bank 1. Port 2 owns A's bucket Modified, with payload 2 stored,
    and answers snoops late. Port 0 probes A, which must downgrade port 2,
    and 30 cycles later deletes B. Port 1 probes B 40 cycles after that.
    Once port 1 is answered, port 2 stores payload 3 for A if it still owns
    the bucket. Port 0's Probe was issued before its Delete, so if port 1
    saw the Delete (MISS), port 0's Probe must not return the later store."""

    async def body(self):
        p = self.params
        first, second = 1, 2
        await self.table(first, limit=1, log2=4, base=0x10000)
        await self.table(second, limit=1, log2=4, base=0x20000)
        head_a = next(line for line in (self.head_line(first, i) for i in range(16))
                      if p.bank_of(line) == 0)
        head_b = next(line for line in (self.head_line(second, i) for i in range(16))
                      if p.bank_of(line) == 1 % p.banks)
        key_a = self.keys(first, head_a, 1)[0]
        key_b = self.keys(second, head_b, 1)[0]
        await self.run(3, hx.INSERT, first, key_a, 1)
        await self.run(3, hx.INSERT, second, key_b, 0x4B)
        word = self.bucket_words(first, False, 0)

        await self.send(2, "RU", head_a, expect=E)
        await self.store(2, head_a, word, STORED_FIRST)
        owner = self.bench.bfms[2]
        owner.config.snoop_delay = (SNOOP_DELAY, SNOOP_DELAY)

        probe = self.hash(0, hx.PROBE, first, key_a)
        await self.bench.cycles(DELETE_GAP)
        delete = self.hash(0, hx.DELETE, second, key_b)
        await self.bench.cycles(READ_GAP)
        read = self.hash(1, hx.PROBE, second, key_b)
        await self.done([read])
        read_done = self.bench.cycle
        late_store = self.state(2, head_a) in (E, M)
        if late_store:
            await self.store(2, head_a, word, STORED_LATE)
        await self.done([probe, delete])
        owner.config.snoop_delay = (0, 0)

        self.logger.info(f"Probe of A answered {probe.result} payload {probe.rsp_data:#x}, "
                         f"Delete of B {delete.result}, port 1's Probe of B {read.result} by "
                         f"cycle {read_done}, late store {'made' if late_store else 'not made'}")
        self.expect(delete.result == HIT, f"the Delete of B answered {delete.result}")
        payload = probe.rsp_data & (1 << 64) - 1
        self.expect(not (read.result == MISS and payload == STORED_LATE),
                    f"port 1's Probe of B answered MISS by cycle {read_done}, so port 0's "
                    f"Delete had taken effect, and port 0's older Probe of A returned payload "
                    f"{STORED_LATE}, stored after that answer")
        self.expect(probe.result == HIT and payload in (STORED_FIRST, STORED_LATE),
                    f"the Probe of A answered {probe.result} payload {payload:#x}")
