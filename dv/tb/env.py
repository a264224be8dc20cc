# Top-level testbench environment

import logging
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import RisingEdge

from . import coverage, flits
from .address import AddressMap
from .apb import ApbDriver
from .hart import HartAgent, HartConfig
from .memory import MemoryConfig, SliceMemory
from .mesh import Mesh, MeshConfig
from .model import HomeModel, initial_value
from .sched import Scheduler, read_int
from .watchdog import Watchdog

HARTS = (0, 5, 9, 14, 18, 23, 27, 31)
CLOCK_PS = 2000
NUM_SLICES = 2


def build_option(dut, name, default):
    # Parameters come from the harness when the simulator exposes them
    value = os.environ.get(f"APL_{name}")
    if value is not None:
        return int(value)
    handle = getattr(dut, name, None)
    if handle is not None:
        try:
            return int(handle.value)
        except (TypeError, ValueError):
            pass
    return default


class EnvConfig:
    def __init__(self, seed=1, mesh=None, hart=None, memory=None, harts=HARTS, max_cycles=200_000,
                 hang_cycles=10_000):
        self.seed = seed
        self.mesh = mesh or MeshConfig()
        self.hart = hart or HartConfig()
        self.memory = memory or MemoryConfig()
        self.harts = tuple(harts)
        self.max_cycles = max_cycles
        self.hang_cycles = hang_cycles


# Order of same-cycle observations: outputs of the slice first, since none of
# them can depend on an input of the same cycle
ORDER = {"rspo": 0, "dato": 1, "snp": 2, "aw": 3, "w": 4, "ar": 5, "b": 6, "r": 7, "fwd": 8, "rspi": 9,
         "dati": 10, "req": 11}


class Observations:
    """Feeds the model each cycle's port events in a fixed order"""

    def __init__(self, env):
        self.env = env
        self.cycle = None
        self.events = []
        self.sequence = 0

    def push(self, kind, callback, *args):
        now = self.env.sched.now()
        if self.cycle is not None and now != self.cycle:
            self.flush()
        if self.cycle is None:
            self.cycle = now
            self.env.sched.after(1, self.flush)
        self.sequence += 1
        self.events.append((ORDER[kind], self.sequence, callback, args))

    def flush(self):
        events, self.events = self.events, []
        model = self.env.model
        model.event_cycle, self.cycle = self.cycle, None
        try:
            for _, _, callback, args in sorted(events, key=lambda item: item[:2]):
                callback(*args)
        finally:
            model.event_cycle = None

    def clear(self):
        self.events = []
        self.cycle = None


class ModelPort:
    """Passes mesh observations to the model and the credit checks"""

    def __init__(self, env):
        self.env = env

    def on_slice_in(self, slice_index, msg):
        self.env.observed.push(msg.ch, self.env.model.on_slice_in, slice_index, msg)

    def on_slice_out(self, slice_index, msg):
        self.env.observed.push(msg.ch, self.env.model.on_slice_out, slice_index, msg)
        self.env.traffic_out[slice_index] += 1

    def on_forward(self, src, dst, msg):
        self.env.observed.push("fwd", self.env.model.on_forward, src, dst, msg)

    def on_error(self, message):
        self.env.model.on_error(message)

    def on_credit(self, slice_index, ch):
        self.env.on_inbound_credit(slice_index, ch)


class Env:
    def __init__(self, dut, config=None, name="test"):
        self.dut = dut
        self.config = config or EnvConfig()
        self.name = name
        self.log = logging.getLogger(f"cocotb.tb.{name}")
        self.log.setLevel(logging.INFO)
        seed = self.config.seed
        self.rng = random.Random(seed)
        self.sets = build_option(dut, "SETS", 256)
        self.stash_en = build_option(dut, "STASH_EN", 1)
        self.quota_en = build_option(dut, "QUOTA_EN", 1)
        self.ecc_en = build_option(dut, "ECC_EN", 1)
        self.amo_en = build_option(dut, "AMO_EN", 1)
        self.sched = Scheduler(dut.clk, CLOCK_PS)
        self.amap = AddressMap(NUM_SLICES, self.sets)
        self.preloaded = set()
        self.model = HomeModel(self.amap, self.sched, self.stash_en, self.quota_en, self.log, self.initial_memory,
                               amo_en=self.amo_en)
        self.observed = Observations(self)
        self.mesh = Mesh(dut, self.sched, self.amap, random.Random(seed * 7 + 1), self.config.mesh, NUM_SLICES)
        self.port = ModelPort(self)
        self.mesh.listeners.append(self.port)
        self.harts = {}
        for index, hart in enumerate(self.config.harts):
            agent = HartAgent(self, hart, random.Random(seed * 101 + hart), self.config.hart)
            self.harts[hart] = agent
            self.mesh.attach_hart(agent)
        self.model.agents = self.harts
        self.memories = [SliceMemory(self, index, self.config.memory, seed * 13 + index)
                         for index in range(NUM_SLICES)]
        self.apb = ApbDriver(dut, self.sched)
        self.apb.on_write = self.model.apb_write
        self.watchdog = Watchdog(self)
        self.reset_active = True
        self.traffic_out = [0] * NUM_SLICES
        self.link_cycle = [None] * NUM_SLICES
        self.first_credit = [{} for _ in range(NUM_SLICES)]
        self.started = False

    def in_reset(self):
        return self.reset_active

    # Start-up
    async def start(self, reset_cycles=10):
        """Start the clock, reset the block and wait for every link"""
        if not self.started:
            # Hold reset before the first edge. Verilator starts the ports at
            # random values and evaluates the first edge before a scheduled
            # write lands, so the checkers would sample random state.
            self.dut.rst_n.value = Immediate(0)
            Clock(self.dut.clk, CLOCK_PS, unit="ps").start()
            self.sched.start()
            self.mesh.start()
            for memory in self.memories:
                memory.start()
            for index in range(NUM_SLICES):
                cocotb.start_soon(self._watch_link(index))
            self.watchdog.start()
            self.started = True
        await self.reset(reset_cycles)
        await self.wait_link_up()

    async def reset(self, cycles=10):
        dut = self.dut
        dut.rst_n.value = 0
        self.enter_reset()
        for _ in range(cycles):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        # The block leaves reset at the second rising edge with rst_n high
        await RisingEdge(dut.clk)
        self.leave_reset()

    def enter_reset(self):
        self.reset_active = True
        self.mesh.enter_reset()
        self.observed.clear()
        for agent in self.harts.values():
            agent.reset()
        self.model.reset()
        self.apb.reset()
        self.link_cycle = [None] * NUM_SLICES
        self.first_credit = [{} for _ in range(NUM_SLICES)]
        self.watchdog.note_reset()

    def leave_reset(self):
        self.reset_active = False
        self.block_out_of_reset = self.sched.now()
        self.mesh.leave_reset()

    async def wait_link_up(self):
        limit = 2 * self.sets + 64 + 8
        start = self.sched.now()
        while None in self.link_cycle:
            if self.sched.now() - start > limit:
                raise AssertionError(f"link_up did not rise within {limit} cycles of reset")
            await self.sched.cycles(16)
        self.log.info(f"links up at cycles {self.link_cycle}")

    async def _watch_link(self, index):
        signal = getattr(self.dut, f"s{index}_link_up")
        while True:
            await RisingEdge(signal)
            if self.reset_active:
                self.model.on_error(f"cycle {self.sched.now()}: slice {index} link_up rose in reset")
                continue
            self.link_cycle[index] = self.sched.now()
            self.model.slices[index].link_cycle = self.sched.now()
            out = self.block_out_of_reset
            bound = 2 * self.sets + 64
            if self.sched.now() - out > bound:
                self.model.on_error(f"slice {index} link_up rose {self.sched.now() - out} cycles after reset, "
                                    f"more than {bound}")

    def on_inbound_credit(self, slice_index, ch):
        now = self.sched.now()
        first = self.first_credit[slice_index]
        if ch not in first:
            first[ch] = now
            up = self.link_cycle[slice_index]
            if up is not None and up != now:
                self.model.on_error(f"cycle {now}: slice {slice_index} first {ch} credit is not in the "
                                    f"link_up cycle {up}")
            if len(first) == 3 and len(set(first.values())) != 1:
                self.model.on_error(f"slice {slice_index} link-up credits start in different cycles: {first}")
        if ch == flits.REQ:
            self.observed.push("req", self.model.on_req_credit, slice_index)

    # Memory
    def initial_memory(self, line):
        # Lines never loaded by the testbench read as zeros from the memory model
        return initial_value(line) if line in self.preloaded else 0

    def preload(self, lines):
        for line in lines:
            if line in self.preloaded:
                continue
            self.preloaded.add(line)
            self.memories[self.amap.slice_of(line)].preload(line, initial_value(line))

    # Addresses
    def line(self, slice_index, set_index, tag):
        return self.amap.line_of(slice_index, set_index, tag)

    # Running
    def agents(self):
        return list(self.harts.values())

    def idle(self):
        if not self.mesh.idle():
            return False
        return all(agent.idle() for agent in self.harts.values())

    async def drain(self, limit=50_000):
        """Wait for every transaction and message to finish"""
        start = self.sched.now()
        while not self.idle():
            if self.sched.now() - start > limit:
                raise AssertionError(f"not idle {limit} cycles after traffic stopped:\n" + self.watchdog.dump())
            self.raise_errors()
            await self.sched.cycles(32)
        await self.sched.cycles(200)
        self.raise_errors()

    def raise_errors(self):
        errors = self.model.errors + self.mesh.errors
        for agent in self.harts.values():
            errors += agent.errors
        if errors:
            text = "\n".join(errors[:12])
            if len(errors) > 12:
                text += f"\n... and {len(errors) - 12} more"
            raise AssertionError(f"{len(errors)} check(s) failed:\n{text}")

    async def finish(self):
        await self.drain()
        self.model.final_check()
        self.raise_errors()
        self.log.info(f"model checked {self.model.summary()}")
        coverage.sample(self.model)
        coverage.export(self.name)
        self.watchdog.stop()

    async def wait_for(self, predicate, limit=20_000, step=1):
        start = self.sched.now()
        while not predicate():
            if self.sched.now() - start > limit:
                raise AssertionError(f"condition not met within {limit} cycles:\n" + self.watchdog.dump())
            self.raise_errors()
            await self.sched.cycles(step)

    async def done(self, txn, limit=20_000):
        """Wait for a hart transaction to complete"""
        if txn is None:
            return None
        if isinstance(txn, list):
            for item in txn:
                await self.done(item, limit)
            return txn
        start = self.sched.now()
        while not txn.done.is_set():
            if self.sched.now() - start > limit:
                raise AssertionError(f"{txn.name} of line {txn.line:#x} did not complete within {limit} cycles:\n"
                                     + self.watchdog.dump())
            self.raise_errors()
            await self.sched.cycles(4)
        return txn

    def counters(self):
        dut = self.dut
        return {
            "cycles": read_int(dut.meas_cycles),
            "dato": [read_int(getattr(dut, f"s{index}_meas_dato")) for index in range(NUM_SLICES)],
            "rbeat": [read_int(getattr(dut, f"s{index}_meas_rbeat")) for index in range(NUM_SLICES)],
        }
