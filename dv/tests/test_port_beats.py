# -----------------------------------------------------------------------------
# test_port_beats.py : the second beat of a WriteBack
# -----------------------------------------------------------------------------

import random

import pyuvm

from env.l1_bfm import BfmConfig
from env.raw_port import RawBfm
from model.coherent import E
from tests.test_regs import RegisterTest

OTHER_LINE = 1 << 20


class SecondBeatBfm(RawBfm):
    """While odd_id is set, beat 1 of a WriteBack carries that ID, another
    line's address, and table, atomic operation and pin fields that a
    WriteBack does not use."""

    odd_id = None

    def _drive_request(self, cycle, out):
        second = self.second_beat
        super()._drive_request(cycle, out)
        if self.odd_id is None or second is None or self.second_beat is not None:
            return
        out.update(req_id=self.odd_id, req_addr=(second.line ^ OTHER_LINE) << 6 | 0x3F,
                   req_table=0xF, req_atomic_op=0xF, req_pin=1)
        self.odd_beats += 1


@pyuvm.test()
class WriteBackBeats(RegisterTest):
    """The port takes the opcode, ID and address of a WriteBack from its
    first beat. Beat 1 carries the ID of another request of the port that
    memory holds back, another line's address and stray fields: the
    WriteBack is acknowledged on its own ID and writes its line, the held
    request is answered once when memory lets it go, the other line is
    untouched and nothing is logged. The same with idle cycles between the
    two beats."""

    def configure(self, bench):
        super().configure(bench)
        port = 0
        bfm = SecondBeatBfm(port, bench.model, BfmConfig(),
                            random.Random(bench.rng.getrandbits(32)), bench.fail, listener=bench)
        bfm.odd_beats = 0
        bench.bfms[port] = bfm

    async def body(self):
        bench, p = self.bench, self.params
        await bench.wait_credits_home()
        writer = bench.bfms[0]
        for trial, gap in enumerate((0.0, 0.8)):
            line = p.line_at(trial % p.banks, 5, 2 + trial)
            held = p.line_at((trial + 1) % p.banks, 6, 2 + trial)
            await self.send(1, "RS", line ^ OTHER_LINE)
            await self.send(1, "EV", line ^ OTHER_LINE)

            await self.send(0, "RU", line, expect=E)
            for word in range(8):
                await self.store(0, line, word, 0xB0B0_0000 + 16 * trial + word)
            for master in bench.masters:
                master.held_reads.add(held)
            read = await self.send(0, "RS", held, wait=False)
            await bench.wait_until(lambda: read.op is not None and read.op.request is not None,
                                   500, "held ReadShared accepted")
            writer.odd_id = read.op.request.id
            writer.config.wb_gap = gap
            await self.send(0, "WB", line)
            writer.odd_id = None
            writer.config.wb_gap = 0.0
            self.expect(writer.odd_beats == trial + 1,
                        f"trial {trial}: {writer.odd_beats} altered second beats sent")
            await bench.cycles(50)
            self.expect(not read.done.is_set(), f"trial {trial}: held ReadShared answered "
                                                f"while memory held its data")
            for master in bench.masters:
                master.held_reads.discard(held)
            await read.done.wait()

            await self.send(2 % p.ports, "RS", line, expect=E)
            await self.send(2 % p.ports, "EV", line)
            await self.send(3 % p.ports, "RS", line ^ OTHER_LINE, expect=E)
            await self.send(3 % p.ports, "EV", line ^ OTHER_LINE)
            await self.send(0, "EV", held)
        await self.settle()
        await self.check_counters("WriteBacks with altered second beats")
        await self.check_log_status("WriteBacks with altered second beats")
