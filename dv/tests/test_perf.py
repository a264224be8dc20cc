# Throughput targets

import os
import sys

import cocotb

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from tb.env import NUM_SLICES, EnvConfig  # noqa: E402
from tb.hart import HartConfig  # noqa: E402
from tb.memory import MemoryConfig  # noqa: E402
from tb.mesh import MeshConfig  # noqa: E402
from tb import steplog  # noqa: E402
from tb.scenario import set_masks, start  # noqa: E402
from tb.traffic import HitTraffic, StreamTraffic  # noqa: E402

MEASURED_CYCLES = 12_500

# Added to every test's seed, to repeat the measurements on other traffic outside CI. A runner seed
# other than its default of 1 is taken when APL_PERF_SEED is not set.
RUNNER_SEED = cocotb.RANDOM_SEED
SEED_OFFSET = int(os.environ.get("APL_PERF_SEED", RUNNER_SEED if RUNNER_SEED != 1 else 0))

# Columns of the README's table of figures per seed, filled in as the tests of this run end
README_COLUMNS = ("Data path busy (hits)", "AXI R busy, clean", "AXI R busy, dirty")
FIGURES = {}


def perf_config(seed):
    seed += SEED_OFFSET
    # Credits come back at once and memory answers after 72 cycles, so neither limits the result
    mesh = MeshConfig(latency=(1, 1), stall_chance=0.0, out_depth=32, credit_delay=(0, 0),
                      first_credit_delay=(1, 1))
    # Sixteen reads in flight per hart ask more of each slice than its 48 trackers
    hart = HartConfig(delay=(0, 0), capacity=24, max_outstanding=16, think=(0, 0), stash_accept=1.0)
    memory = MemoryConfig(rd_lat=72, wr_lat=72, backpressure="none")
    return EnvConfig(seed=seed, mesh=mesh, hart=hart, memory=memory, max_cycles=2_000_000, hang_cycles=10_000)


async def measure(env, counter, cycles=MEASURED_CYCLES):
    """Sample a harness counter over the middle 80% of a run of the given length"""
    skip = cycles // 10
    await env.sched.cycles(skip)
    start_values = env.counters()
    await env.sched.cycles(cycles - 2 * skip)
    end_values = env.counters()
    await env.sched.cycles(skip)
    window = end_values["cycles"] - start_values["cycles"]
    busy = [(end_values[counter][index] - start_values[counter][index]) / window for index in range(NUM_SLICES)]
    return window, busy


def report_latency(env):
    """Mean cycles from a read's arrival at the slice to its last data beat, and to its CompAck"""
    to_data = []
    for txn in env.model.txns.values():
        beat = txn.data_beats.get(1)
        if beat is not None and beat.cycle is not None and txn.arrival is not None:
            to_data.append(beat.cycle - txn.arrival)
    if to_data:
        env.log.info(f"reads: {len(to_data)} seen, mean {sum(to_data) / len(to_data):.1f} cycles from the REQ "
                     f"port to the second CompData beat")


def print_readme_row(env, column, busy):
    """Log the figures in the form of the README's table of seeds, with the columns measured so far"""
    FIGURES[column] = ", ".join(f"{100 * value:.1f}%" for value in busy)
    cells = [FIGURES.get(name, "not run") for name in README_COLUMNS]
    env.log.info(f"README figures, seed offset {SEED_OFFSET}, {column}: {FIGURES[column]}")
    env.log.info(f"README row: | {SEED_OFFSET} | {' | '.join(cells)} |")


def report(env, name, column, window, busy, target):
    figures = ", ".join(f"slice {index} {100 * value:.1f}%" for index, value in enumerate(busy))
    env.log.info(f"{name}: {figures} over {window} cycles (target at least {100 * target:.0f}%)")
    print_readme_row(env, column, busy)
    missed = [index for index, value in enumerate(busy) if value < target]
    if missed:
        raise AssertionError(f"{name} missed its target of {100 * target:.0f}%: {figures}")


@cocotb.test()
async def test_hit_throughput(dut):
    """Uniform random hits from eight harts keep each slice's DAT out busy at least 90% of cycles"""
    env = await start(dut, "hit_throughput", perf_config(61))
    harts = env.agents()
    # A working set of half the slices' capacity, resident after one pass
    lines = [env.line(index % NUM_SLICES, (index // NUM_SLICES) % env.sets, 7000 + index // (NUM_SLICES *
                                                                                          env.sets))
             for index in range(NUM_SLICES * env.sets * 8)]
    env.preload(lines)
    env.log.info(f"warming {len(lines)} lines")
    for first in range(0, len(lines), 256):
        batch = lines[first:first + 256]
        txns = [harts[k % len(harts)].op_load(line) for k, line in enumerate(batch)]
        await env.done([t for t in txns if t is not None], limit=50_000)
        await env.done([t for t in (agent.op_evict(line) for agent in harts for line in list(agent.lines))
                        if t is not None])
    await env.drain()
    traffic = HitTraffic(env, lines, 10 ** 9)
    for agent in harts:
        agent.start_traffic(traffic)
    steplog.start(env, "hit")
    window, busy = await measure(env, "dato")
    for agent in harts:
        agent.stop_traffic()
    await env.drain()
    misses = env.model.coverage.get(("ReadShared", "I"), 0)
    env.log.info(f"reads that missed the slices during the run: {misses - len(lines)}")
    await env.finish()
    report(env, "data path busy (DAT out flits per cycle)", README_COLUMNS[0], window, busy, 0.90)


async def stream(dut, name, column, seed, write_share, target):
    env = await start(dut, name, perf_config(seed))
    harts = env.agents()
    # Four ways per hart so that the slices evict after 1,024 lines per slice
    await set_masks(env, harts, 0x000F)
    lines_per_hart = (2 * 4 * env.sets * NUM_SLICES + 2 * MEASURED_CYCLES) // len(harts)
    traffic = StreamTraffic(env, lines_per_hart, write_share)
    env.preload(traffic.all_lines)
    for agent in harts:
        agent.start_traffic(traffic)
    # Fill the allowed ways before measuring
    warm = 4 * env.sets * NUM_SLICES
    await env.wait_for(lambda: env.model.coverage.get(("axi", "read"), 0) >= warm, limit=200_000, step=256)
    steplog.start(env, "dirty" if write_share else "clean")
    # Follow the trackers over the same window
    first = env.sched.now() + MEASURED_CYCLES // 10
    stats = steplog.tracker_stats(env, NUM_SLICES, first, first + MEASURED_CYCLES - 2 * (MEASURED_CYCLES // 10))
    window, busy = await measure(env, "rbeat")
    for item in stats:
        item.report(env.log)
    for agent in harts:
        agent.stop_traffic()
    await env.drain(limit=100_000)
    writes = env.model.coverage.get(("axi", "write"), 0)
    reads = env.model.coverage.get(("axi", "read"), 0)
    env.log.info(f"{reads} AXI reads and {writes} AXI writes of dirty victims")
    report_latency(env)
    await env.finish()
    report(env, "AXI read busy (R beats per cycle)", column, window, busy, target)


@cocotb.test()
async def test_stream(dut):
    """Streaming misses with 72-cycle memory keep AXI R busy at least 90% of cycles"""
    await stream(dut, "stream", README_COLUMNS[1], 62, 0.0, 0.90)


@cocotb.test()
async def test_stream_dirty(dut):
    """Streaming misses with half of the victims dirty keep AXI R busy at least 80% of cycles"""
    await stream(dut, "stream_dirty", README_COLUMNS[2], 63, 0.5, 0.80)
