# -----------------------------------------------------------------------------
# components.py : pyuvm agents, sequences, scoreboard and base test
# -----------------------------------------------------------------------------

import os

import cocotb
from cocotb.triggers import Event
from pyuvm import (uvm_component, uvm_driver, uvm_env, uvm_sequence,
                   uvm_sequence_item, uvm_sequencer, uvm_test)

from . import coverage
from .bench import BuildParams, L2Bench
from .l1_bfm import L1Op

# replaces the top-level pins, for running the bench against another model
pins_factory = None


# =============================================================================
# Sequence items and sequences
# =============================================================================
class L1Item(uvm_sequence_item):
    def __init__(self, name="l1_item", kind="RS", line=0, word=0, value=0, expect_state=None):
        super().__init__(name)
        self.kind = kind
        self.line = line
        self.word = word
        self.value = value
        self.expect_state = expect_state
        self.done = Event()
        self.op = None


class L1OpSeq(uvm_sequence):
    """Sends a list of L1 items to one port in order; with wait set, each
    item is awaited before the next is sent."""

    def __init__(self, name, items, wait=False):
        super().__init__(name)
        self.items = items
        self.wait = wait

    async def body(self):
        for item in self.items:
            await self.start_item(item)
            await self.finish_item(item)
            if self.wait:
                await item.done.wait()


class RandomTrafficSeq(uvm_sequence):
    """Hands a random traffic generator to the port's L1 model and waits until
    it has issued its requests."""

    def __init__(self, name, traffic):
        super().__init__(name)
        self.traffic = traffic

    async def body(self):
        agent = self.sequencer.agent
        agent.bfm.traffic = self.traffic
        while not self.traffic.done():
            await agent.bench.cycles(64)


# =============================================================================
# Agents
# =============================================================================
class L1Sequencer(uvm_sequencer):
    pass


class L1Driver(uvm_driver):
    async def run_phase(self):
        bfm = self.parent.bfm
        while True:
            item = await self.seq_item_port.get_next_item()
            done = item.done
            item.op = L1Op(item.kind, item.line, item.word, item.value,
                           on_done=lambda op, event=done: event.set(),
                           expect_state=item.expect_state)
            bfm.enqueue(item.op)
            self.seq_item_port.item_done()


class L1Agent(uvm_component):
    def __init__(self, name, parent, bench, port):
        super().__init__(name, parent)
        self.bench = bench
        self.bfm = bench.bfms[port]

    def build_phase(self):
        self.seqr = L1Sequencer("seqr", self)
        self.seqr.agent = self
        self.driver = L1Driver("driver", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.seqr.seq_item_export)


class MemoryAgent(uvm_component):
    def __init__(self, name, parent, bench, index):
        super().__init__(name, parent)
        self.memory = bench.masters[index]


class Scoreboard(uvm_component):
    """Owns the end-of-test checks; the per-event checks run inside the bench
    as the events happen."""

    def __init__(self, name, parent, bench):
        super().__init__(name, parent)
        self.bench = bench

    def check_phase(self):
        bench = self.bench
        if bench.errors:
            raise AssertionError(bench.errors[0])
        bench.final_checks()


class L2Env(uvm_env):
    def build_phase(self):
        self.bench = self.parent.bench
        self.agents = [L1Agent(f"l1_{p}", self, self.bench, p)
                       for p in range(self.bench.params.ports)]
        self.memories = [MemoryAgent(f"mem_{m}", self, self.bench, m) for m in range(2)]
        self.scoreboard = Scoreboard("scoreboard", self, self.bench)


# =============================================================================
# Base test
# =============================================================================
class L2BaseTest(uvm_test):
    """Starts the clock and the cycle loop, resets the block, runs the
    scenario, drains every port and checks the end state."""

    max_cycles = 200_000
    drain_limit = 30_000
    host_port = False

    def build_phase(self):
        self.seed = int(os.environ.get("IVTB_SEED", "1"))
        self.params = BuildParams.from_env()
        pins = pins_factory(self.params) if pins_factory else None
        self.bench = L2Bench(cocotb.top, self.params, self.seed, pins=pins, log=self.logger,
                             host=self.host_port)
        self.bench.max_cycles = self.max_cycles
        self.configure(self.bench)
        self.env = L2Env("env", self)

    def configure(self, bench):
        pass

    async def run_phase(self):
        self.raise_objection()
        bench = self.bench
        self.logger.info(f"build: {self.params}; seed {self.seed}")
        loop = bench.start()
        if bench.coverage_on:
            coverage.sample_build(coverage.build_name(self.params))
        await bench.reset()
        await self.scenario()
        await bench.drain(self.drain_limit)
        bench.running = False
        await bench.cycles(2)
        if loop.done() and loop.exception() is not None:
            raise loop.exception()
        self.drop_objection()

    def report_phase(self):
        filename = os.environ.get("IVTB_COVERAGE_FILE")
        if filename:
            coverage.export(filename)

    async def scenario(self):
        raise NotImplementedError

    # helpers for directed scenarios
    def agent(self, port):
        return self.env.agents[port]

    async def send(self, port, kind, line, wait=True, expect=None, word=0, value=0):
        item = L1Item(f"{kind}_{port}", kind, line, word, value, expect)
        await L1OpSeq(f"seq_{kind}_{port}", [item]).start(self.agent(port).seqr)
        if wait:
            await item.done.wait()
        return item

    async def store(self, port, line, word, value):
        return await self.send(port, "STORE", line, word=word, value=value)

    def state(self, port, line):
        return self.bench.bfms[port].state(line)
