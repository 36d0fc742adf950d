# -----------------------------------------------------------------------------
# test_pin_order_cases.py : reduced pin-order stress cases
# -----------------------------------------------------------------------------

import random
from pathlib import Path

import pyuvm

from env.l1_bfm import HashOp, L1Op, PinOp
from model.hash_table import (ATOMIC_ADD, OP_ATOMIC, OP_DELETE, OP_INSERT, OP_PROBE,
                              OP_UPSERT_ADD, RES_HIT, RES_MISS)
from model.linearize import READ
from tests.test_pin_order_stress import PinOrderStress

CASES = Path(__file__).resolve().parent / "cases"
HASH_OPCODES = {"PROBE": OP_PROBE, "INSERT": OP_INSERT, "UPSERT": OP_UPSERT_ADD,
                "DELETE": OP_DELETE}
LINE_OPCODES = ("RS", "RU", "WB", "EV")
STORED_VALUE = 0x5EED_0000_0000_0185
ADDED_VALUE = 0x1_0000_0003


def read_case(name):
    """Chains (name, table, bank) and steps (name, when, port, request,
    target) of a case file."""
    chains, steps = {}, []
    for raw in (CASES / name).read_text().splitlines():
        fields = raw.split("#")[0].split()
        if not fields:
            continue
        if fields[0] == "chain":
            _, chain, table, bank = fields
            chains[chain] = (int(table), int(bank))
        else:
            step, when, port, request, target = fields
            steps.append((step, when, int(port), request, target))
    return chains, steps


class PinOrderCase(PinOrderStress):
    """Runs the steps of one case file on the chains of PinOrderStress and
    judges the history as PinOrderStress does. A step starts at once (now),
    some cycles after the step before it (+N), or once a named step has
    been answered (done:NAME). A target is a key in bucket D of a chain
    (X.D), the line of that bucket for a line request, the key's payload
    word for an atomic add, a missing line of the chain's bank (far), line K
    of no table in the set of the chain's head (X.sK), or, for a store, the
    payload word of the key that a named step used."""

    random_traffic = False
    case = None

    async def pin_body(self):
        bench = self.bench
        rng = random.Random(self.seed * 6151 + 11)
        keys, chain_lines, later, far, serial, history, tracker, done = \
            await self.set_up(rng)
        self.history = history
        chains, steps = read_case(self.case)
        found = self.find_chains(chains)
        self.ops, self.keys_used, self.store_cycles, self.step_ports = {}, {}, {}, {}

        for step, when, port, request, target in steps:
            if when.startswith("done:"):
                await self.wait_op(self.ops[when[5:]], 20_000)
            elif when.startswith("+"):
                until = bench.cycle + int(when[1:])
                await bench.wait_until(lambda: bench.cycle >= until, int(when[1:]) + 10,
                                       f"start of step {step}")
            op = self.make(step, port, request, target, found, far, done)
            self.ops[step] = op
            self.step_ports[step] = port
            bench.bfms[port].enqueue(op)

        for step, op in self.ops.items():
            if not (isinstance(op, L1Op) and op.kind == "STORE"):
                await self.wait_op(op, 20_000)
        # a store is made only while its port still owns the line, and is
        # dropped otherwise
        for step, op in self.ops.items():
            if isinstance(op, L1Op) and op.kind == "STORE":
                queue = bench.bfms[self.step_ports[step]].queue
                await bench.wait_until(lambda op=op, queue=queue: op not in queue, 20_000,
                                       f"store of step {step}")
        for step, op in self.ops.items():
            request = op.request
            if request is None:
                self.logger.info(f"{step}: {op} made at cycle {self.store_cycles.get(step)}")
            else:
                self.logger.info(f"{step}: {op} accepted at cycle {request.accept_cycle}, "
                                 f"answered at cycle {request.done_cycle}, "
                                 f"{getattr(request, 'response', '')}")
        self.check_reached()
        await bench.drain(self.drain_limit)
        await self.judge(history, tracker, chain_lines, serial)

    def find_chains(self, chains):
        """Heads, in address order, of the chains of each table and bank that
        hold a key in their head and in their second bucket."""
        model = self.checker.model
        by_head = {}
        for (table, key), (line, depth, slot) in sorted(self.stored_at.items()):
            by_head.setdefault((table, self.head_of[line]), {}).setdefault(depth, []).append(
                (key, line, slot))
        found, taken = {}, set()
        for name, (table, bank) in chains.items():
            choice = next((head for (t, head), depths in sorted(by_head.items())
                           if t == table and model.bank_of(head) == bank and head not in taken
                           and 0 in depths and 1 in depths), None)
            self.expect(choice is not None, f"no chain of table {table} in bank {bank} for {name}")
            taken.add(choice)
            found[name] = (table, bank, by_head[(table, choice)])
        return found

    def make(self, step, port, request, target, found, far, done):
        model = self.checker.model
        if request == "STORE":
            table, key, line, slot = self.keys_used[target]
            word = 3 + 2 * slot
            return L1Op("STORE", line, word, STORED_VALUE, optional=True,
                        on_done=lambda op: self.store_cycles.setdefault(step, self.bench.cycle))
        if target == "far":
            bank = next(iter(found.values()))[1]
            line = next(line for line in far if model.bank_of(line) == bank)
        else:
            name, depth = target.split(".")
            table, bank, depths = found[name]
            if depth.startswith("s"):
                # a line of no table in the set of the chain's head, clear of the far lines
                self.expect(request not in HASH_OPCODES and request != "ATOMIC",
                            f"step {step}: {request} of a line of no table")
                p, head = self.params, depths[0][0][1]
                line = p.line_at(bank, p.set_of(head), 4 * p.ways + 64 + int(depth[1:]))
            else:
                key, line, slot = depths[int(depth)][0]
        if request in HASH_OPCODES:
            self.keys_used[step] = (table, key, line, slot)
            value = ADDED_VALUE if request == "UPSERT" else 0
            return HashOp(HASH_OPCODES[request], table=table, key=key, value=value,
                          on_done=lambda op, port=port: done(port, op))
        if request == "ATOMIC":
            self.keys_used[step] = (table, key, line, slot)
            return HashOp(OP_ATOMIC, addr=(line << 6) + 8 * (3 + 2 * slot), atomic_op=ATOMIC_ADD,
                          value=ADDED_VALUE << 16, on_done=lambda op, port=port: done(port, op))
        if request == "PIN":
            return PinOp("PIN", line)
        flagged = request.endswith("*")
        kind = request.rstrip("*")
        self.expect(kind in LINE_OPCODES, f"step {step}: unknown request {request}")
        return L1Op(kind, line, pin=int(flagged))

    def check_reached(self):
        raise NotImplementedError


@pyuvm.test()
class PinOrderCaseS183(PinOrderCase):
    """The flagged ReadShared is answered with the bucket as the Delete left
    it, although the plain Probe that its port issued after it was answered
    before the Delete was accepted. The read and the Probe meet on a bucket
    other than the head while both are in flight, so their order is free."""

    case = "pin_order_s183.txt"

    def check_reached(self):
        read, probe, delete = (self.ops[name].request for name in ("read", "probe", "delete"))
        self.expect(probe.done_cycle < delete.accept_cycle < read.done_cycle,
                    f"the Probe was answered at cycle {probe.done_cycle}, the Delete accepted "
                    f"at {delete.accept_cycle}, the read answered at {read.done_cycle}")
        self.expect(delete.response.result == RES_HIT, f"the Delete answered {delete.response}")
        table, key, line, slot = self.keys_used["delete"]
        seen = next((op.observed[0] for op in self.history.ops if op.kind == READ
                     and op.port == 1 and op.accept == read.accept_cycle), None)
        occupancy = None if seen is None else seen >> 96 & 0xFFFF_FFFF
        self.expect(occupancy is not None and not occupancy >> slot & 1,
                    f"the read of {line:#x} shows occupancy {occupancy}, slot {slot} of the "
                    f"deleted key")


@pyuvm.test()
class PinOrderCaseS185(PinOrderCase):
    """Port 3 probes a key in a later bucket of one chain, then a key of
    another chain, and port 1, which owned the first key's bucket, stores to
    that key once the second Probe is answered. Hash answers of one port leave
    in issue order, so the second Probe is answered after the first. A store
    made then comes after the first Probe's answer and is not seen by it, and
    no store is made when the first Probe's recall has already taken the line
    from port 1."""

    case = "pin_order_s185.txt"

    def check_reached(self):
        first, second = self.ops["first"].request, self.ops["second"].request
        stored = self.store_cycles.get("store")
        self.expect(first.done_cycle < second.done_cycle,
                    f"the first Probe was answered at cycle {first.done_cycle}, after the second "
                    f"at {second.done_cycle}")
        if stored is None:
            self.logger.info("port 1 no longer owned the line when the second Probe was "
                             "answered, so no store was made")
        else:
            self.expect(first.done_cycle < stored,
                        f"the first Probe was answered at cycle {first.done_cycle}, the store "
                        f"made at {stored}")
        self.expect(first.response.value != STORED_VALUE,
                    f"the first Probe answered {first.response}, the value of a later store")


@pyuvm.test()
class PinOrderCaseUpdateRead(PinOrderCase):
    """Port 3 probes a key in a later bucket of chain X in one bank and then
    deletes a key of chain Y in the other, whose buckets are all resident.
    Port 2 probes the deleted key, and port 1 stores to the first key once
    port 2 is answered, if it still owns the bucket. If port 2 is answered
    MISS and the first Probe returns the store, the Delete took effect
    before port 2's answer and the first Probe after the store, which breaks
    port 3's issue order. The linearizability check judges each bank on its
    own, so the test checks that order itself."""

    case = "pin_order_update_read.txt"

    def check_reached(self):
        first, second, read = (self.ops[name].request for name in ("first", "second", "read"))
        stored = self.store_cycles.get("store")
        self.expect(second.response.result == RES_HIT,
                    f"port 3's Delete answered {second.response}")
        self.expect(stored is None or read.done_cycle < stored,
                    f"port 2's Probe was answered at cycle {read.done_cycle}, the store made at "
                    f"{stored}")
        self.expect(not (read.response.result == RES_MISS
                         and first.response.value == STORED_VALUE),
                    f"port 2's Probe answered MISS at cycle {read.done_cycle}, so port 3's "
                    f"Delete took effect by then, and port 3's older Probe returned the store "
                    f"made at cycle {stored}, so it took effect after the Delete")


@pyuvm.test()
class PinOrderCaseHandBack(PinOrderCase):
    """A Probe waits at a chain's second bucket behind an atomic, which
    waits behind a flagged ReadShared held back by the bank's pin turn. The
    same port's UpsertAdd of the Probe's key, accepted a cycle later, walks
    to that bucket and must hand it back, so the Probe answers with the
    bucket as it was before the UpsertAdd."""

    case = "pin_order_hand_back.txt"

    def check_reached(self):
        probe, update = self.ops["probe"].request, self.ops["update"].request
        self.expect(update.accept_cycle < probe.done_cycle,
                    f"the UpsertAdd was accepted at cycle {update.accept_cycle}, after the "
                    f"Probe was answered at {probe.done_cycle}")


@pyuvm.test()
class PinOrderCaseVictimFollower(PinOrderCase):
    """A Probe of a chain's missing head evicts a line of its set. A
    ReadShared of that line waits for the eviction on the fill's entry, and a
    Delete of the chain waits there behind it, to take the entry over for its
    walk. A second ReadShared of the evicted line, accepted after the Delete,
    must not wait behind the walk on the entry's list, and a third one,
    accepted while the walk goes on, must not join that list either."""

    case = "pin_order_victim_follower.txt"

    def check_reached(self):
        victim, walk, follow, late = (self.ops[name].request
                                      for name in ("victim", "walk", "follow", "late"))
        self.expect(victim.accept_cycle < walk.accept_cycle < follow.accept_cycle,
                    f"the first read was accepted at cycle {victim.accept_cycle}, the Delete at "
                    f"{walk.accept_cycle}, the second read at {follow.accept_cycle}")
        self.expect(late.accept_cycle < walk.done_cycle,
                    f"the third read was accepted at cycle {late.accept_cycle}, after the Delete "
                    f"was answered at {walk.done_cycle}")
