# -----------------------------------------------------------------------------
# test_hash_holders.py : hash operations on buckets held by L1s
# -----------------------------------------------------------------------------

import pyuvm

from model.coherent import E, I, M, S, STATE_NAMES
from tests import hash_expect as hx
from tests.test_hash_directed import HashTest

KINDS = ("shared", "exclusive", "modified")


@pyuvm.test()
class HashBucketHolders(HashTest):
    """A chain of three buckets. Before each operation every bucket that its
    walk reads is held by L1s: shared by two ports, exclusive in one, or
    Modified in one with a new payload stored in the bucket. Probe, UpsertAdd
    and Delete then run on a key of the head, the second and the third
    bucket, from a port that holds nothing and from one of the holders.
    A Probe leaves shared copies alone and downgrades an exclusive or
    Modified holder to S, the requester included, and answers from the
    Modified data. An update invalidates every copy of every bucket it
    reads, the requester's included. A deleted key is inserted again into
    its slot."""

    async def body(self):
        p = self.params
        table = 7
        desc = await self.table(table, limit=3, log2=4, ovf_lines=8 * p.banks)
        head = self.head_line(table, 3)
        bank = p.bank_of(head)
        chain = [head, desc.ovf_base + 5 * p.banks + bank, desc.ovf_base + 6 * p.banks + bank]
        keys = self.keys(table, head, 7)
        payloads = [0x3000 + k for k in range(7)]
        self.put(chain[0], hx.make_bucket(False, [(s, keys[s], payloads[s]) for s in range(3)],
                                          next_addr=chain[1] << 6, version=1))
        self.put(chain[1], hx.make_bucket(False, [(s, keys[3 + s], payloads[3 + s])
                                                  for s in range(3)],
                                          next_addr=chain[2] << 6, version=2))
        self.put(chain[2], hx.make_bucket(False, [(0, keys[6], payloads[6])], version=3))
        targets = [keys[1], keys[4], keys[6]]
        payload_word = hx.Layout(False).payload_at(0) // 8
        store = 0

        for depth, key in enumerate(targets):
            walk = chain[:depth + 1]
            for kind in KINDS:
                for opcode in (hx.PROBE, hx.UPSERT_ADD, hx.DELETE):
                    for requester_holds in (False, True):
                        owner = 0
                        requester = owner if requester_holds else 2 % p.ports
                        store += 1
                        await self.hold(walk, kind, owner, payload_word, 0xAB00 + store)
                        await self.run(requester, opcode, table, key, 5)
                        self.check_states(walk, kind, opcode, owner,
                                          f"{hx.OP_NAMES[opcode]} of bucket {depth} held "
                                          f"{kind}, requester "
                                          f"{'a holder' if requester_holds else 'not a holder'}")
                        if opcode == hx.DELETE:
                            await self.run(1 % p.ports, hx.INSERT, table, key, 0x77)
        await self.release(chain)
        await self.check_log("operations on held buckets")

    async def release(self, lines):
        for line in lines:
            for bfm in self.bench.bfms:
                state = bfm.state(line)
                if state == M:
                    await self.send(bfm.port, "WB", line)
                elif state != I:
                    await self.send(bfm.port, "EV", line)

    async def hold(self, lines, kind, owner, word, value):
        p = self.params
        await self.release(lines)
        for line in lines:
            if kind == "shared":
                await self.send(owner, "RS", line)
                await self.send(1 % p.ports, "RS", line, expect=S)
            elif kind == "exclusive":
                await self.send(owner, "RS", line, expect=E)
            else:
                await self.send(owner, "RU", line, expect=E)
                await self.store(owner, line, word, value)

    def check_states(self, lines, kind, opcode, owner, what):
        p = self.params
        holders = (owner, 1 % p.ports) if kind == "shared" else (owner,)
        for line in lines:
            for port in holders:
                held = self.state(port, line)
                expected = S if opcode == hx.PROBE else I
                self.expect(held == expected,
                            f"{what}: port {port} holds bucket {line:#x} {STATE_NAMES[held]}, "
                            f"expected {STATE_NAMES[expected]}")
