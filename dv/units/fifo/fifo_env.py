# FIFO unit environment

import logging
import random
from collections import deque
from pathlib import Path

from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

CASES = Path(__file__).resolve().parent.parent.parent / "tests" / "cases" / "fifo.txt"
CLOCK_NS = 2
RESET_CYCLES = 4

# An entry must show at the output this many cycles after its push at most,
# and in the cycle after the pop of the entry ahead of it, so that a full
# FIFO drains at one entry a cycle
HEAD_LATENCY = 2


def parameter(dut, name):
    # Fail without the size, because capacity cannot be checked without it
    try:
        return int(getattr(dut, name).value)
    except (AttributeError, ValueError, TypeError):
        raise AssertionError(f"parameter {name} is not readable from the simulator") from None


def read_fifo_cases():
    cases = {}
    for number, text in enumerate(CASES.read_text().splitlines(), 1):
        row = text.split("#", 1)[0].split()
        if not row:
            continue
        if len(row) != 6:
            raise ValueError(f"{CASES.name}:{number}: expected 6 fields, got {' '.join(row)}")
        name, seed, push, pop, cycles, reset = row
        cases[name] = {
            "seed": int(seed),
            "push": push,
            "pop": pop,
            "cycles": int(cycles),
            "reset": None if reset == "-" else int(reset),
        }
    if not cases:
        raise ValueError(f"{CASES} lists no case")
    return cases


class Reference:
    """Entries in push order, each with the cycle of its push"""

    def __init__(self, depth):
        self.depth = depth
        self.entries = deque()
        self.last_pop = -1

    def clear(self):
        self.entries.clear()
        self.last_pop = -1

    def push(self, data, cycle):
        self.entries.append((data, cycle))

    def pop(self, cycle):
        self.last_pop = cycle
        return self.entries.popleft()[0]

    def head_due(self):
        return max(self.entries[0][1] + HEAD_LATENCY, self.last_pop)


class FifoEnv:
    def __init__(self, dut, seed):
        self.dut = dut
        self.log = logging.getLogger("cocotb.fifo")
        self.random = random.Random(seed)
        self.width = len(dut.in_data_i)
        self.depth = parameter(dut, "DEPTH")
        self.reference = Reference(self.depth)
        self.cycle = 0
        self.in_valid = 0
        self.in_data = 0
        self.stats = {"pushes": 0, "pops": 0, "full": 0, "empty": 0, "stalls": 0, "resets": 0, "lost": 0,
                      "peak": 0}
        self.log.info("FIFO of %d entries of %d bits (%d bits), seed %d", self.depth, self.width,
                      self.depth * self.width, seed)

    async def start(self):
        # Hold reset from time 0, so that no checker samples the first edge out of reset
        self.dut.rst_n.value = 0
        Clock(self.dut.clk, CLOCK_NS, unit="ns").start()
        await self.reset()

    async def reset(self, cycles=RESET_CYCLES, check_now=False):
        # Assert reset between edges, so that the outputs must clear without a clock
        dut = self.dut
        await Timer(CLOCK_NS / 4, unit="ns")
        dut.rst_n.value = 0
        dut.in_valid_i.value = 0
        dut.in_data_i.value = 0
        dut.out_ready_i.value = 0
        self.in_valid = 0
        self.stats["lost"] += len(self.reference.entries)
        self.reference.clear()
        if check_now:
            await ReadOnly()
            self.check_idle("at the reset edge")
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.check_idle("in reset")

        # Release between edges
        await RisingEdge(dut.clk)
        await Timer(CLOCK_NS / 4, unit="ns")
        dut.rst_n.value = 1
        self.stats["resets"] += 1

    def check_idle(self, when):
        assert self.read("count_o") == 0, f"count {self.read('count_o')} {when}"
        assert self.read("out_valid_o") == 0, f"output valid {when}"
        assert self.read("in_ready_o") == 1, f"input not ready {when}"

    def read(self, name):
        value = getattr(self.dut, name).value
        try:
            return int(value)
        except ValueError:
            raise AssertionError(f"cycle {self.cycle}: {name} is {value}") from None

    def choose(self, rate):
        return self.random.random() < rate

    async def step(self, push_rate, pop_rate):
        """Drive one cycle, then check the outputs against the reference"""
        dut = self.dut
        reference = self.reference

        # Drive a new entry, or hold the one not yet taken
        if not self.in_valid and self.choose(push_rate):
            self.in_valid = 1
            self.in_data = self.random.getrandbits(self.width)
        dut.in_valid_i.value = self.in_valid
        dut.in_data_i.value = self.in_data
        out_ready = int(self.choose(pop_rate))
        dut.out_ready_i.value = out_ready
        await ReadOnly()

        # Compare occupancy and handshakes
        count = self.read("count_o")
        in_ready = self.read("in_ready_o")
        out_valid = self.read("out_valid_o")
        held = len(reference.entries)
        assert count == held, f"cycle {self.cycle}: count {count}, reference holds {held}"
        assert in_ready == (held < self.depth), f"cycle {self.cycle}: ready {in_ready} with {held} entries"
        if out_valid:
            assert held, f"cycle {self.cycle}: output valid while the reference is empty"
        elif held and self.cycle >= reference.head_due():
            assert False, (f"cycle {self.cycle}: head pushed in cycle {reference.entries[0][1]} not shown, "
                           f"last pop in cycle {reference.last_pop}")

        # Take the transfers of the coming edge
        if out_valid and out_ready:
            data = self.read("out_data_o")
            expected = reference.pop(self.cycle + 1)
            assert data == expected, f"cycle {self.cycle}: popped {data:#x}, expected {expected:#x}"
            self.stats["pops"] += 1
        elif out_ready:
            self.stats["empty"] += 1
        if self.in_valid and in_ready:
            reference.push(self.in_data, self.cycle + 1)
            self.in_valid = 0
            self.stats["pushes"] += 1
        elif self.in_valid:
            self.stats["full"] += 1
        if out_valid and not out_ready:
            self.stats["stalls"] += 1
        self.stats["peak"] = max(self.stats["peak"], held)

        await RisingEdge(dut.clk)
        self.cycle += 1

    async def drain(self, limit):
        for _ in range(limit):
            if not self.reference.entries and not self.in_valid:
                return
            await self.step(0.0, 1.0)
        raise AssertionError(f"{len(self.reference.entries)} entries left after {limit} cycles of draining")

    def report(self, label):
        self.log.info("%s: cycle %d, %s", label, self.cycle,
                      ", ".join(f"{name} {value}" for name, value in self.stats.items()))
