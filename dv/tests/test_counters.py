# Hit, miss and occupancy counters per slice and partition

import os
import sys

import cocotb
import pytest

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from tb import apb, reg_access  # noqa: E402
from tb.apb import H  # noqa: E402
from tb.hart import HartConfig  # noqa: E402
from tb.mesh import MeshConfig  # noqa: E402
from tb.reg_access import check_counters, write  # noqa: E402
from tb import flits  # noqa: E402
from tb.scenario import arrived, directed_config, read_cases, set_masks, start  # noqa: E402
from tb.traffic import RandomTraffic  # noqa: E402

SWAP_SEED = {row[0]: int(row[1]) for row in read_cases("stash_relocation.txt")}["counters"]

# Partition of each hart position: two harts each in partitions 1, 2, 5 and 0
PARTITIONS = (1, 1, 2, 2, 5, 5, 0, 0)

# Fewer lines per set than ways, so no line is ever a victim and every eviction shows at the ports.
# Stash allocation has a test of its own.
MIX = {"load": 30, "store": 20, "evict": 12, "read_unique": 6, "upgrade": 5, "clean_shared": 4,
       "clean_invalid": 5, "make_invalid": 3}


async def set_partitions(env):
    for agent, part in zip(env.agents(), PARTITIONS):
        await env.apb.set_partition(agent.hart, part)


@cocotb.test()
async def test_counters_random(dut):
    """Counters after random traffic from four partitions match the model at quiescence"""
    config = directed_config(91)
    config.mesh = MeshConfig(latency=(1, 10), stall_chance=0.02, stall_cycles=(1, 12))
    config.hart = HartConfig(delay=(0, 4), capacity=8, max_outstanding=6, think=(0, 6), stash_accept=0.6)
    env = await start(dut, "counters_random", config)
    await set_partitions(env)

    # No set holds more lines than ways, so a clean line without holders is never dropped and its reads hit
    env.model.silent_drops = False
    lines = [env.line(s, 20 + k % 6, 2000 + k) for s in range(2) for k in range(60)]
    env.preload(lines)
    traffic = RandomTraffic(env, lines, 250, mix=MIX)
    for agent in env.agents():
        agent.start_traffic(traffic)
    await env.wait_for(traffic.done, limit=400_000, step=128)
    seen = await check_counters(env)
    if sum(seen[("MISS", s, p)] for s in range(2) for p in set(PARTITIONS)) == 0:
        raise AssertionError("the traffic made no miss")

    # Clear the hit and miss counters of slice 0 by writing zero, then count again
    regs = env.model.regs
    for p in range(8):
        await write(env, apb.counter_reg(0, p, H["APL_CNT_HIT"]), 0)
        await write(env, apb.counter_reg(0, p, H["APL_CNT_MISS"]), 0)
        regs.hits[0][p] = 0
        regs.misses[0][p] = 0
        regs.undecided[(0, p)] = 0
    harts = env.agents()
    for index, agent in enumerate(harts):
        line = env.line(0, 40 + index, 4000 + index)
        env.preload([line])
        await env.done(agent.op_load(line))
        await env.done(harts[(index + 1) % 8].op_load(line))
    await check_counters(env)

    # Wrap a hit counter from all ones to zero
    agent = harts[0]
    counter = apb.counter_reg(0, PARTITIONS[0], H["APL_CNT_HIT"])
    await write(env, counter, 0xFFFF_FFFF)
    regs.hits[0][PARTITIONS[0]] = 0xFFFF_FFFF
    line = env.line(0, 40 + 3, 4000 + 3)
    if agent.state(line) != "I":
        await env.done(agent.op_evict(line))
    await env.done(agent.op_load(line))
    await check_counters(env)
    value = await reg_access.read(env, counter)
    if value != 0:
        raise AssertionError(f"HIT counter read {value:#x} after wrapping, expected 0")
    await env.finish()


@cocotb.test()
async def test_counters_stash_relocation(dut):
    """A stash moves a line into the target's ways and its occupancy into the target's partition"""
    env = await start(dut, "counters_stash_relocation", directed_config(92))
    if not env.stash_en:
        pytest.skip("STASH_EN is 0 in this build, so a Stash allocates nothing")
    await set_partitions(env)
    harts = env.agents()
    producer, target, reader = harts[0], harts[2], harts[6]
    await set_masks(env, [producer], 0x000F)
    await set_masks(env, [target], 0x00F0)
    for slice_index in range(2):
        moved = env.line(slice_index, 50, 5000 + slice_index)
        fresh = env.line(slice_index, 51, 5100 + slice_index)
        kept = env.line(slice_index, 52, 5200 + slice_index)
        env.preload([moved, fresh, kept])

        # A line allocated by the producer in its own ways, then stashed to the target
        await env.done(producer.op_load(moved))
        await env.done(producer.op_stash(moved, target.hart))
        # A stash that misses, and one that hits a line already in the target's ways
        await env.done(producer.op_stash(fresh, target.hart))
        await env.done(target.op_load(kept))
        if target.state(kept) != "I":
            await env.done(target.op_evict(kept))
        await env.done(reader.op_stash(kept, target.hart))
    await env.drain()
    await check_counters(env)

    # Read each line back, which must hit
    for slice_index in range(2):
        for tag in (5000, 5100, 5200):
            line = env.line(slice_index, 50 + (tag - 5000) // 100, tag + slice_index)
            before = env.model.lines[line].reads
            if reader.state(line) == "I":
                await env.done(reader.op_load(line))
            if env.model.lines[line].reads != before:
                raise AssertionError(f"stashed line {line:#x} was read from memory")
    await check_counters(env)
    await env.finish()


@cocotb.test()
async def test_counters_stash_swap(dut):
    """Two Stashes take each other's way, so a waiting Stash's line is evicted, and occupancy follows"""
    env = await start(dut, "counters_stash_swap", directed_config(SWAP_SEED))
    if not env.stash_en:
        pytest.skip("STASH_EN is 0 in this build, so a Stash allocates nothing")
    await set_partitions(env)
    harts = env.agents()
    placers, producers, targets = (harts[0], harts[2]), (harts[1], harts[3]), (harts[4], harts[6])
    await set_masks(env, [placers[0], targets[1]], 0x0001)
    await set_masks(env, [placers[1], targets[0]], 0x0002)
    for slice_index in range(2):
        lines = [env.line(slice_index, 60, 6000 + slice_index * 2 + k) for k in range(2)]
        env.preload(lines)

        # Hold both fills open while the Stashes queue behind them
        gates = []
        for placer, line in zip(placers, lines):
            gate = env.mesh.hold(lambda kind, msg, src, dst, hart=placer.hart:
                                 kind == flits.RSPI and msg.op == flits.COMP_ACK and src == hart,
                                 f"CompAck of hart {placer.hart}")
            placer.op_read_unique(line, store=True)
            await gate.wait_parked(1)
            gates.append(gate)
        stashes = [producer.op_stash(line, target.hart) for producer, line, target in zip(producers, lines, targets)]
        for producer, line in zip(producers, lines):
            await arrived(env, producer.hart, flits.STASH, line)
        for gate in gates:
            gate.release()
        await env.done(stashes)
        await env.drain()
        env.log.info(f"slice {slice_index}: both Stashes done")
        await check_counters(env)
    await env.finish()
