# Ping-pong grid with stash

import collections
import os
import sys
import time

import cocotb

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from tb.address import LINE_BYTES  # noqa: E402
from tb.env import EnvConfig  # noqa: E402
from tb.hart import HartConfig  # noqa: E402
from tb.memory import MemoryConfig  # noqa: E402
from tb.mesh import MeshConfig  # noqa: E402
from tb.model_stash import PortLog  # noqa: E402
from tb.scenario import start  # noqa: E402

# One antenna: 14 symbols of 2,048 subcarriers, 16-bit I and Q
SYMBOLS = 14
SUBCARRIERS = 2048
DATA_SUBCARRIERS = 1200
NULL_SUBCARRIERS = 848
SAMPLE_BYTES = 4
LINES_PER_SYMBOL = SUBCARRIERS * SAMPLE_BYTES // LINE_BYTES
LINES_PER_GRID = SYMBOLS * LINES_PER_SYMBOL

# The first grid fills the pipeline, and the consumer reads in every later one
MEASURED_GRIDS = 8
TARGET = 0.98
BUFFER_LINE = 0x40_0000
PRODUCER_PART = 1
CONSUMER_PART = 2
PRODUCER_MASK = 0x00FF
CONSUMER_MASK = 0xFF00


class PingPong:
    """The producer writes and stashes one half while the consumer reads the other"""

    def __init__(self, producer, consumer):
        self.producer = producer
        self.consumer = consumer
        self.grid = None
        self.to_write = collections.deque()
        self.to_read = collections.deque()
        self.reads = []

    @staticmethod
    def half(index):
        first = BUFFER_LINE + index * LINES_PER_GRID
        return range(first, first + LINES_PER_GRID)

    def start_grid(self, grid):
        self.grid = grid
        self.to_write = collections.deque(self.half(grid % 2))
        self.to_read = collections.deque(self.half(1 - grid % 2) if grid else ())
        for agent in (self.producer, self.consumer):
            agent.start_traffic(self)

    def next(self, agent):
        if agent is self.producer:
            return self._produce(agent)
        return self._consume(agent)

    def _produce(self, agent):
        # The Stash carries the whole line, so the producer writes a line by stashing it
        if not self.to_write or not agent.line_free(self.to_write[0]):
            return False
        agent.op_stash(self.to_write.popleft(), self.consumer.hart)
        return True

    def _consume(self, agent):
        if not self.to_read or not agent.line_free(self.to_read[0]):
            return False
        line = self.to_read.popleft()
        self.reads.append((self.grid, line, agent.op_load(line)))
        return True

    def grid_done(self):
        return (not self.to_write and not self.to_read
                and self.producer.idle() and self.consumer.idle())


def grid_config():
    mesh = MeshConfig(latency=(1, 4), stall_chance=0.0, credit_delay=(0, 2))
    hart = HartConfig(delay=(0, 2), capacity=16, max_outstanding=8, think=(0, 0))
    memory = MemoryConfig(rd_lat=72, wr_lat=72, backpressure="reorder")
    return EnvConfig(seed=91, mesh=mesh, hart=hart, memory=memory, max_cycles=2_000_000)


@cocotb.test()
async def test_stash_grid(dut):
    """Ping-pong grid: at least 98% of the consumer's reads of grid lines need no memory read"""
    wall = time.monotonic()
    env = await start(dut, "stash_grid", grid_config())
    if not env.stash_en:
        raise AssertionError("the grid workload needs the stash engine, which this build leaves out")
    log = PortLog(env)
    harts = env.agents()
    producer, consumer = harts[1], harts[2]

    producer.config = HartConfig(delay=(0, 2), capacity=64, max_outstanding=32, think=(0, 0))
    consumer.config = HartConfig(delay=(0, 2), capacity=256, max_outstanding=32, think=(0, 0), stash_accept=1.0)

    # Give each hart its own partition and half of the ways
    await env.apb.set_partition(producer.hart, PRODUCER_PART)
    await env.apb.set_partition(consumer.hart, CONSUMER_PART)
    await env.done(producer.op_mask(PRODUCER_MASK))
    await env.done(consumer.op_mask(CONSUMER_MASK))
    env.preload(list(PingPong.half(0)) + list(PingPong.half(1)))
    env.log.info(f"grid of {SYMBOLS} symbols x {SUBCARRIERS} subcarriers ({DATA_SUBCARRIERS} data, "
                 f"{NULL_SUBCARRIERS} null): {LINES_PER_GRID} lines a half")

    # Run the first grid and then the measured ones
    traffic = PingPong(producer, consumer)
    for grid in range(MEASURED_GRIDS + 1):
        begin = env.sched.now()
        traffic.start_grid(grid)
        await env.wait_for(traffic.grid_done, limit=400_000, step=64)
        env.raise_errors()
        env.log.info(f"grid {grid} done in {env.sched.now() - begin} cycles")
    for agent in (producer, consumer):
        agent.stop_traffic()
    await env.finish()

    # Count the consumer's reads that caused an AXI read of their line
    total = private_hits = axi = 0
    for grid, line, txn in traffic.reads:
        total += 1
        if txn is None:
            private_hits += 1
        elif log.read_between(line, txn.issued, txn.finished):
            axi += 1
    check_total = MEASURED_GRIDS * LINES_PER_GRID
    if total != check_total:
        raise AssertionError(f"the consumer made {total} reads of grid lines, expected {check_total}")
    share = (total - axi) / total
    env.log.info(f"consumer reads of grid lines: {total}, {private_hits} hits in its private cache, "
                 f"{axi} with an AXI read; {100 * share:.2f}% needed no memory read "
                 f"(target at least {100 * TARGET:.0f}%)")
    env.log.info(f"wall time {time.monotonic() - wall:.0f} s")
    if share < TARGET:
        raise AssertionError(f"only {100 * share:.2f}% of the consumer's reads of grid lines needed no memory "
                             f"read, target at least {100 * TARGET:.0f}%")
