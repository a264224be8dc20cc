# Random traffic with AXI errors and resets

import os
import random
import sys

import cocotb
from cocotb.triggers import RisingEdge, Timer

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from tb.env import CLOCK_PS, NUM_SLICES, EnvConfig  # noqa: E402
from tb.hart import I, M, HartConfig  # noqa: E402
from tb.memory import MemoryConfig  # noqa: E402
from tb.mesh import MeshConfig  # noqa: E402
from tb.model import O  # noqa: E402
from tb.reg_access import clear_log, expect_empty_log, read_log  # noqa: E402
from tb.scenario import covered, read_cases, start  # noqa: E402
from tb.traffic import RandomTraffic  # noqa: E402

CASES = {row[0]: row for row in read_cases("random_faults.txt")}

MESH = {
    "normal": lambda: MeshConfig(latency=(1, 10), stall_chance=0.0),
    "stall": lambda: MeshConfig(latency=(1, 16), stall_chance=0.08, stall_cycles=(1, 30), out_depth=4,
                                credit_delay=(0, 8)),
}

# Cycles within which two errors of a slice may be logged in either order
LOG_ORDER_SLACK = 8

BEAT_CHOICES = ((0, 1), (0,), (1,))

# Rounds of traffic that may follow the last one until both a read and a write have failed
EXTRA_ROUNDS = 4


# Take the runner's seed at collection, because each test runs with one mixed with its own name
RUNNER_SEED = cocotb.RANDOM_SEED


def traffic_seed(seed):
    # A seed given to the runner replaces the case's own, and the runner's default of 1 keeps it
    return RUNNER_SEED if RUNNER_SEED != 1 else int(seed)


def pool(env, kind):
    # Pick a few contended sets, or many sets with more lines than ways
    if kind == "small":
        return [env.line(s, 5 + k % 3, 4000 + k) for s in range(2) for k in range(10)]
    return [env.line(s, 10 + k % 12, 5000 + k) for s in range(2) for k in range(48)]


class ErrorInjector:
    """Moves the error address of each shim over the pool, with reads and writes failing at random"""

    def __init__(self, env, lines, share, seed):
        self.env = env
        self.share = share
        self.rng = random.Random(seed)
        self.by_slice = [[line for line in lines if env.amap.slice_of(line) == index] for index in range(NUM_SLICES)]
        self.running = False
        self.task = None
        self.moves = 0

    def start(self):
        self.running = True
        self.task = cocotb.start_soon(self._run())

    async def stop(self):
        self.running = False
        if self.task is not None:
            await self.task
            self.task = None
        for memory in self.env.memories:
            memory.set_read_error(0, False)
            memory.set_write_error(0, False)

    async def _run(self):
        # The shim decides a read error when the memory model returns the data, a few cycles after
        # the AR, and a write error at the AW handshake. Targets come from the model's view of the
        # traffic, so a change of the model can move what a seed does.
        while self.running:
            for index, memory in enumerate(self.env.memories):
                if self.rng.random() < 0.5:
                    line = self.rng.choice(self.reading(index))
                    memory.set_write_error(line, False)
                    memory.set_read_error(line, self.rng.random() < self.share, beats=self.rng.choice(BEAT_CHOICES))
                else:
                    line = self.rng.choice(self.writing(index))
                    memory.set_read_error(line, False)
                    memory.set_write_error(line, self.rng.random() < self.share)
            self.moves += 1
            await self.env.sched.cycles(self.rng.randint(40, 120))

    def reading(self, slice_index):
        # Take lines with a read in flight, or lines the slice does not hold, which the next reader fetches
        # A read in flight has mostly got its data back from memory already, and a small pool can stay in
        # its slices for a whole round, so these alone gave runs without a failed read.
        lines = self.env.model.lines
        found = set(self.env.model.slices[slice_index].reads_by_id.values())
        found.update(line for line in self.by_slice[slice_index] if line not in lines or lines[line].state == I)
        return sorted(found) or self.by_slice[slice_index]

    def writing(self, slice_index):
        # Take lines with a write expected or held dirty in the slice
        found = []
        for line, rec in self.env.model.lines.items():
            if self.env.amap.slice_of(line) != slice_index:
                continue
            if any(entry[2] is None for entry in rec.writes) or rec.state in (M, O):
                found.append(line)
        return sorted(found) or self.by_slice[slice_index]


async def pulse_reset(env, cycles):
    """Assert reset between clock edges with traffic in flight, then wait for the links"""
    dut = env.dut
    await Timer(CLOCK_PS // 3, "ps")
    dut.rst_n.value = 0
    env.enter_reset()
    await env.sched.cycles(cycles)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    env.leave_reset()
    await env.wait_link_up()


async def check_log(env, slice_index):
    """Compare the log with the errors the model saw, taking any of the first few as the kept one"""
    events = env.model.regs.events[slice_index]
    if not events:
        await expect_empty_log(env, slice_index)
        return 0
    log = await read_log(env, slice_index)
    first = min(event.cycle for event in events)
    candidates = [event for event in events if event.cycle <= first + LOG_ORDER_SLACK]
    fields = ("kind", "set", "way", "hart", "trk", "addr", "syndrome")
    seen = tuple(getattr(log, name) for name in fields)
    matched = any(seen == tuple(getattr(event, name) for name in fields) for event in candidates)
    wrong = []
    if log.valid != 1:
        wrong.append("VALID is not set")
    if not matched:
        wrong.append("the kept error is none of " + ", ".join(repr(event) for event in candidates))
    if log.count != min(len(events) - 1, 0xFFFF):
        wrong.append(f"count {log.count}, expected {min(len(events) - 1, 0xFFFF)}")
    if wrong:
        raise AssertionError(f"error log of slice {slice_index}: " + "; ".join(wrong) + f"; read {log}")
    env.log.info(f"error log of slice {slice_index}: {log}, {len(events)} errors seen by the model")
    return len(events)


@cocotb.test()
@cocotb.parametrize(case=sorted(CASES))
async def test_random_faults(dut, case):
    """Random traffic while memory answers a share of reads and writes with SLVERR, across resets"""
    name, seed, memory, mesh, ops, lines, resets, share = CASES[case]
    seed = traffic_seed(seed)
    config = EnvConfig(seed=seed, mesh=MESH[mesh](),
                       hart=HartConfig(delay=(0, 6), capacity=8, max_outstanding=6, think=(0, 6)),
                       memory=MemoryConfig(backpressure=memory), max_cycles=600_000)
    env = await start(dut, f"random_faults_{name}", config)
    rng = random.Random(seed * 17 + 3)
    lines_used = pool(env, lines)
    env.preload(lines_used)
    injector = ErrorInjector(env, lines_used, int(share) / 100, seed * 29 + 5)
    injector.start()

    # Run traffic, cut short by a reset in every round but the last
    for round_index in range(int(resets) + 1):
        traffic = RandomTraffic(env, lines_used, int(ops))
        for agent in env.agents():
            agent.start_traffic(traffic)
        if round_index == int(resets):
            break
        issued = rng.randint(len(env.agents()) * int(ops) // 5, len(env.agents()) * int(ops) * 4 // 5)
        await env.wait_for(lambda: sum(traffic.issued.values()) >= issued, limit=200_000, step=8)
        await env.sched.cycles(rng.randint(0, 64))
        env.raise_errors()
        env.log.info(f"round {round_index}: {env.model.completed} transactions done, resetting with "
                     f"{sum(agent.outstanding for agent in env.agents())} outstanding")
        await pulse_reset(env, rng.randint(2, 20))
        for slice_index in range(NUM_SLICES):
            await expect_empty_log(env, slice_index)

    # Finish the last round, adding rounds while a kind of error is missing
    # A small pool can stay in its slices for a whole round, so that few reads reach memory to fail.
    await env.wait_for(traffic.done, limit=500_000, step=128)
    extra = 0
    while extra < EXTRA_ROUNDS and not (covered(env, "axi", "read error") and covered(env, "axi", "write error")):
        extra += 1
        env.log.info(f"extra round {extra}: {covered(env, 'axi', 'read error')} failed read beats and "
                     f"{covered(env, 'axi', 'write error')} failed writes so far")
        traffic = RandomTraffic(env, lines_used, int(ops))
        for agent in env.agents():
            agent.start_traffic(traffic)
        await env.wait_for(traffic.done, limit=500_000, step=128)

    # Compare the logs
    await injector.stop()
    await env.drain()
    read_errors = covered(env, "axi", "read error")
    write_errors = covered(env, "axi", "write error")
    logged = [await check_log(env, slice_index) for slice_index in range(NUM_SLICES)]
    for slice_index in range(NUM_SLICES):
        await clear_log(env, slice_index)
    await env.finish()
    env.log.info(f"{name}: {read_errors} failed read beats and {write_errors} failed writes over "
                 f"{int(resets)} resets and {extra} extra rounds, {logged} errors logged in the last round, "
                 f"{injector.moves} error moves")
    if read_errors == 0 or write_errors == 0:
        raise AssertionError(f"the run saw {read_errors} failed reads and {write_errors} failed writes in "
                             f"{extra} extra rounds, so it did not test both")
