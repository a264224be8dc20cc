# Hart 0 isolation from streaming partitions

import os
import sys

import cocotb

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from tb.env import NUM_SLICES, EnvConfig  # noqa: E402
from tb.hart import HartConfig  # noqa: E402
from tb.memory import MemoryConfig  # noqa: E402
from tb.mesh import MeshConfig  # noqa: E402
from tb.scenario import set_masks, start  # noqa: E402
from tb.traffic import HitTraffic  # noqa: E402
from tb.watchers import GrantWatch, ReadLatency, StreamReads  # noqa: E402

RUN_CYCLES = 12_500
HIT_TARGET = 0.99
LATENCY_TARGET = 1.2
HART0_MASK = 0x000F
STREAM_MASK = 0xFFF0
STREAM_QUOTA = 4
STREAM_READS = 8
WORKING_TAG = 0x3000
STREAM_FIRST_LINE = 1 << 24


def isolation_config(seed):
    # Credits come back at once and memory answers after 72 cycles, so neither limits the result
    mesh = MeshConfig(latency=(1, 1), stall_chance=0.0, out_depth=32, credit_delay=(0, 0),
                      first_credit_delay=(1, 1))
    hart = HartConfig(delay=(0, 0), capacity=24, max_outstanding=16, think=(0, 0), stash_accept=1.0)
    memory = MemoryConfig(rd_lat=72, wr_lat=72, backpressure="none")
    return EnvConfig(seed=seed, mesh=mesh, hart=hart, memory=memory, max_cycles=2_000_000, hang_cycles=10_000)


def working_set(env):
    """Four lines in every set of both slices, so they fit ways 0 to 3 exactly"""
    return [env.line(slice_index, set_index, WORKING_TAG + way)
            for way in range(4) for set_index in range(env.sets) for slice_index in range(NUM_SLICES)]


def axi_reads(env, lines):
    total = 0
    for line in lines:
        rec = env.model.lines.get(line)
        if rec is not None:
            total += rec.reads
    return total


async def measured_run(env, latency, lines, name):
    """Run for RUN_CYCLES and measure the middle 80%"""
    skip = RUN_CYCLES // 10
    await env.sched.cycles(skip)
    first = env.sched.now()
    start_counts = env.counters()
    start_reads = axi_reads(env, lines)
    start_requests = latency.requests[0]
    start_flits = dict(latency.req_flits)
    await env.sched.cycles(RUN_CYCLES - 2 * skip)
    last = env.sched.now()
    end_counts = env.counters()
    end_reads = axi_reads(env, lines)
    end_requests = latency.requests[0]
    await env.sched.cycles(skip)

    window = last - first
    requests = end_requests - start_requests
    misses = end_reads - start_reads
    mean, samples = latency.mean(first, last)
    cycles = end_counts["cycles"] - start_counts["cycles"]
    dato = [(end_counts["dato"][k] - start_counts["dato"][k]) / cycles for k in range(NUM_SLICES)]
    rbeat = [(end_counts["rbeat"][k] - start_counts["rbeat"][k]) / cycles for k in range(NUM_SLICES)]
    req = [(latency.req_flits[k] - start_flits.get(k, 0)) / window for k in range(NUM_SLICES)]
    env.log.info(f"{name}: window of {window} cycles, hart 0 sent {requests} reads, {misses} AXI reads of its lines, "
                 f"mean latency {mean if mean is None else round(mean, 2)} cycles over {samples} reads")
    env.log.info(f"{name}: REQ flits per cycle {[round(v, 3) for v in req]}, DAT out busy "
                 f"{[round(v, 3) for v in dato]}, AXI R busy {[round(v, 3) for v in rbeat]}")
    if requests == 0 or mean is None:
        raise AssertionError(f"{name}: hart 0 completed no read in the window")
    return requests, misses, mean, req


@cocotb.test()
async def test_isolation(dut):
    """Hart 0 keeps 99% hits and at most 1.2 times its latency while seven harts stream in other partitions"""
    env = await start(dut, "isolation", isolation_config(71))
    harts = env.agents()
    hart0 = env.harts[0]
    streamers = [agent for agent in harts if agent is not hart0]
    lines = working_set(env)
    env.preload(lines)
    latency = ReadLatency(env, [0])
    grants = GrantWatch(env)

    # Warm the working set into ways 0 to 3 with every hart on hart 0's mask
    await set_masks(env, harts, HART0_MASK)
    env.log.info(f"warming {len(lines)} lines of hart 0 into ways 0 to 3")
    for first in range(0, len(lines), 256):
        batch = lines[first:first + 256]
        txns = [harts[k % len(harts)].op_load(line) for k, line in enumerate(batch)]
        await env.done([t for t in txns if t is not None], limit=50_000)
        await env.done([t for t in (agent.op_evict(line) for agent in harts for line in list(agent.lines))
                        if t is not None])
    await env.drain()
    warm_reads = axi_reads(env, lines)
    if warm_reads != len(lines):
        raise AssertionError(f"warming read {warm_reads} lines from memory, expected {len(lines)}")

    # Give each streaming hart its own partition and quota
    await env.apb.set_partition(hart0.hart, 1)
    stream_parts = [0, 2, 3, 4, 5, 6, 7]
    for agent, part in zip(streamers, stream_parts):
        await env.apb.set_partition(agent.hart, part)
        await env.apb.set_quota(part, STREAM_QUOTA)
    await set_masks(env, streamers, STREAM_MASK)

    # Hart 0 reads its working set with a few reads in flight
    hart0.config = HartConfig(delay=(0, 0), capacity=16, max_outstanding=4, think=(0, 4), stash_accept=1.0)
    stream_config = HartConfig(delay=(0, 0), capacity=24, max_outstanding=STREAM_READS, think=(0, 0),
                               stash_accept=1.0)
    for agent in streamers:
        agent.config = stream_config
    hart0.start_traffic(HitTraffic(env, lines, 10 ** 9))
    alone = await measured_run(env, latency, lines, "without streams")

    # Start the streams and let them settle before the second run
    streams = StreamReads(env, [agent.hart for agent in streamers], 4000, STREAM_FIRST_LINE)
    for agent in streamers:
        agent.start_traffic(streams)
    await env.sched.cycles(3000)
    loaded = await measured_run(env, latency, lines, "with streams")

    for agent in harts:
        agent.stop_traffic()
    await env.drain(limit=100_000)
    worst = streams.check_latency(env)
    env.log.info(f"worst stream request latency per hart: {worst}")
    env.log.info(f"{grants.grant_count} credit grants seen, at most {grants.most_open} open at once")
    await env.finish()

    # Report both figures, then judge them
    requests, misses, mean_loaded, _ = loaded
    hit_rate = 1 - misses / requests
    ratio = mean_loaded / alone[2]
    env.log.info(f"isolation hit rate {100 * hit_rate:.2f}% (target at least {100 * HIT_TARGET:.0f}%), "
                 f"latency {mean_loaded:.2f} / {alone[2]:.2f} = {ratio:.3f} (target at most {LATENCY_TARGET})")
    missed = []
    if hit_rate < HIT_TARGET:
        missed.append(f"hit rate {100 * hit_rate:.2f}% below {100 * HIT_TARGET:.0f}%")
    if ratio > LATENCY_TARGET:
        missed.append(f"latency ratio {ratio:.3f} above {LATENCY_TARGET}")
    if missed:
        raise AssertionError("isolation target missed: " + ", ".join(missed))
