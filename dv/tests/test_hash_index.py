# -----------------------------------------------------------------------------
# test_hash_index.py : bucket index widths and bump pointers written over APB
# -----------------------------------------------------------------------------

import pyuvm

from model import registers as regs
from tests import hash_expect as hx
from tests.test_hash_directed import FIRST_KEY, WIDE_KEY, HashTest

INDEX_WIDTHS = [(0, False), (1, True), (7, False), (16, True), (31, False)]


@pyuvm.test()
class HashIndexWidths(HashTest):
    """Tables with LOG2_BUCKETS of 0, 1, 7, 16 and 31, with both key widths:
    keys are inserted, upserted, probed and deleted, and each lands in the
    head bucket that zlib's CRC-32 of its key bytes selects. Two keys whose
    CRC-32 differs only above the table's index bits share a head."""

    async def body(self):
        p = self.params
        for index, (log2, key16) in enumerate(INDEX_WIDTHS):
            table = 8 + index
            base = 0x100_0000 * (index + 1)
            await self.table(table, key16=key16, limit=2, log2=log2, base=base,
                             ovf_base=0x80_0000 + 0x1000 * index, zero=False)
            first = (WIDE_KEY if key16 else FIRST_KEY) + 0x10_0000 * index
            keys = [first + k for k in range(4)]
            heads = {}
            for key in keys:
                head = self.model.head(table, key)
                self.put(head, 0)
                heads.setdefault(head, []).append(key)
            for number, key in enumerate(keys):
                await self.run(number % p.ports, hx.INSERT, table, key, 0x40 + number)
            for number, key in enumerate(keys):
                await self.run((number + 1) % p.ports, hx.UPSERT_ADD, table, key, 3)
                await self.run((number + 2) % p.ports, hx.PROBE, table, key)
            await self.run(0, hx.DELETE, table, keys[0])
            await self.run(1 % p.ports, hx.PROBE, table, keys[0])
            shared = max(len(group) for group in heads.values())
            self.bench.info(f"LOG2_BUCKETS {log2}: {len(heads)} heads for {len(keys)} keys, "
                            f"at most {shared} on one head")
        await self.check_log("index widths")


@pyuvm.test()
class BumpPointerWrite(HashTest):
    """A bank's bump pointer written over APB: the bank bits of the written
    address are ignored and read as the bank. A pointer set to the bank's
    last line of the region gives one more overflow bucket and then
    TABLE_FULL, a pointer past the region gives TABLE_FULL at once, and the
    pointer written back to the start lets chains grow again. BUMP_HI carries
    the address bits above 4 GiB."""

    async def set_bump(self, bank, table, line, what):
        written = line << 6
        await self.apb.write(regs.bump_lo(bank, table), written & 0xFFFF_FFFF)
        await self.apb.write(regs.bump_hi(bank, table), written >> 32)
        self.model.set_bump_pointer(bank, table, line)
        self.own.bump[(bank, table)] = self.model.bump[(bank, table)]
        await self.bench.cycles(40)
        await self.expect_bump(bank, table, what)

    async def full_chain(self, table, head, keys, port=0):
        """Fills the head and asks for an overflow bucket with one more key."""
        for number, key in enumerate(keys):
            await self.run((port + number) % self.params.ports, hx.INSERT, table, key,
                           0x500 + number)

    async def body(self):
        p = self.params
        table = 11
        ovf_base = 1 << 27
        lines_per_bank = 4
        desc = await self.table(table, limit=2, log2=5, ovf_base=ovf_base,
                                ovf_lines=lines_per_bank * p.banks)
        bank = 1 % p.banks
        last = desc.ovf_base + (lines_per_bank - 1) * p.banks + bank

        # bank bits of the written address are ignored
        await self.set_bump(bank, table, last - bank + (bank + 1) % p.banks,
                            "bank bits written as another bank")

        heads = [self.head_line(table, bank + p.banks * k) for k in range(4)]
        chains = [self.keys(table, head, 4) for head in heads]
        await self.full_chain(table, heads[0], chains[0])
        await self.expect_bump(bank, table, "after the last line was taken")
        await self.full_chain(table, heads[1], chains[1])

        # past the region, then back at its start
        await self.set_bump(bank, table, desc.ovf_base + lines_per_bank * p.banks + bank,
                            "pointer past the region")
        await self.full_chain(table, heads[2], chains[2])
        await self.set_bump(bank, table, desc.ovf_base + bank, "pointer at the region start")
        await self.run(2 % p.ports, hx.UPSERT_ADD, table, chains[2][3], 7)
        await self.full_chain(table, heads[3], chains[3], port=3)
        await self.expect_bump(bank, table, "after two more buckets")
        for chain in chains:
            for key in chain:
                await self.run(1 % p.ports, hx.PROBE, table, key)
        await self.check_log("bump pointers written over APB")


@pyuvm.test()
class OverflowUnalignedBase(HashTest):
    """Overflow regions whose base is not a multiple of the bank count, so
    each bank's pointer starts at its own first line at or above the base and
    the banks get different numbers of lines, none for some. Every bank grows
    chains until TABLE_FULL, and the pointers read as the model holds them
    after the descriptor write and after every allocation."""

    async def body(self):
        p = self.params
        table = 13
        for region, ovf_lines in enumerate((p.banks + 1, 1)):
            ovf_base = 0x6_0000 + 0x1000 * region + 1
            await self.table(table, limit=2, log2=6, base=0x7_0000 + 0x1000 * region,
                             ovf_base=ovf_base, ovf_lines=ovf_lines)
            for bank in range(p.banks):
                await self.expect_bump(bank, table, f"region {region} after the descriptor write")
            for bank in range(p.banks):
                for chain in range(3):
                    head = self.head_line(table, bank + p.banks * chain)
                    keys = self.keys(table, head, 4)
                    for number, key in enumerate(keys):
                        await self.run((bank + number) % p.ports, hx.INSERT, table, key,
                                       0x800 + number)
                    await self.expect_bump(bank, table,
                                           f"region {region}, bank {bank}, chain {chain}")
        await self.check_log("overflow regions with an unaligned base")
