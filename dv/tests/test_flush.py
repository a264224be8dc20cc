# Partition flush and clean walks started over APB

import collections
import os
import random
import sys

import cocotb
from cocotb.triggers import Timer

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from tb import apb, flits  # noqa: E402
from tb.apb import H  # noqa: E402
from tb.env import CLOCK_PS  # noqa: E402
from tb.hart import HartConfig  # noqa: E402
from tb.memory import MemoryConfig  # noqa: E402
from tb.mesh import MeshConfig  # noqa: E402
from tb.reg_access import (check_counters, flush_control, read, start_walk, wait_walk, walk_status,  # noqa: E402
                           write)
from tb.scenario import directed_config, gate_from_hart, read_cases, set_masks, start  # noqa: E402
from tb.traffic import RandomTraffic  # noqa: E402
from tb.watchers import GrantWatch  # noqa: E402

# Partition of each hart position
PARTITIONS = (1, 1, 2, 2, 0, 0, 0, 0)

# Home states that the population gives its lines, in turn
KINDS = ("E dirty", "E clean", "O", "M", "S{}", "S")

# Traffic during a walk without the harts' own cleans, so that the counters can be settled afterwards
WALK_MIX = {"load": 32, "store": 25, "evict": 14, "read_unique": 6, "upgrade": 6, "make_invalid": 3}


async def set_partitions(env):
    for agent, part in zip(env.agents(), PARTITIONS):
        await env.apb.set_partition(agent.hart, part)


def pair(env, part):
    """The two harts of a partition"""
    return [agent for agent, value in zip(env.agents(), PARTITIONS) if value == part][:2]


async def make(env, kind, line, first, second):
    """Bring one line into a home state through requests of the first hart, which allocates it"""
    done = env.done
    if kind == "E dirty":
        await done(first.op_read_unique(line, store=True))
    elif kind == "E clean":
        await done(first.op_read_unique(line))
    elif kind == "O":
        await done(first.op_read_unique(line, store=True))
        await done(second.op_load(line))
    elif kind == "M":
        await done(first.op_read_unique(line, store=True))
        await done(first.op_evict(line))
    elif kind == "S{}":
        await done(first.op_load(line))
        await done(first.op_evict(line))
    elif kind == "S":
        await done(first.op_read_unique(line, store=True))
        await done(second.op_load(line))
        await done(second.op_clean_shared(line))


async def populate(env, lines_by_part):
    """Lines in every home state, allocated by each partition's first hart, all at once"""
    tasks = []
    for part, lines in lines_by_part.items():
        first, second = pair(env, part)
        env.preload(lines)
        for index, line in enumerate(lines):
            tasks.append(cocotb.start_soon(make(env, KINDS[index % len(KINDS)], line, first, second)))
    for task in tasks:
        await task
    await env.drain()


def memory_value(env, line):
    slice_index = env.amap.slice_of(line)
    data = env.memories[slice_index].ram.read(line * 64, 64)
    return int.from_bytes(data, "little")


def writes_of(env, line):
    return env.model.regs.write_count[line]


def memory_reads(env, line):
    rec = env.model.lines.get(line)
    return rec.reads if rec is not None else 0


async def expect_flushed(env, lines, reader):
    """Memory holds every line, no hart holds it, and a later read misses"""
    for line in lines:
        if memory_value(env, line) != env.model.value_of(line):
            raise AssertionError(f"memory does not hold the latest data of flushed line {line:#x}")
        holders = [agent.hart for agent in env.agents() if agent.state(line) != "I"]
        if holders:
            raise AssertionError(f"harts {holders} still hold flushed line {line:#x}")

    # A miss reads memory unless the line's write went through a buffer entry that no later write has used, so
    # only such lines are left to the MISS counter, which must match the model's miss
    buffered = 0
    for line in lines:
        before = memory_reads(env, line)
        may_fill = env.model.buffered(line)
        buffered += may_fill
        await env.done(reader.op_load(line))
        reads = memory_reads(env, line) - before
        if reads > 1 or (reads == 0 and not may_fill):
            raise AssertionError(f"a read of flushed line {line:#x} made {reads} memory reads, expected 1")
    env.log.info(f"{len(lines) - buffered} flushed lines read from memory, {buffered} may be filled from the "
                 f"writeback buffer")
    await check_counters(env)


async def expect_kept(env, lines, reader, writes_before):
    """Lines the walk did not select: no memory write, and a read hits"""
    for line in lines:
        if writes_of(env, line) != writes_before[line]:
            raise AssertionError(f"line {line:#x}, which the walk did not select, was written to memory")
        before = env.model.lines[line].reads
        if reader.state(line) == "I":
            await env.done(reader.op_load(line))
        if env.model.lines[line].reads != before:
            raise AssertionError(f"line {line:#x}, which the walk did not select, was read from memory")


def check_left(left, what):
    if left:
        raise AssertionError(f"{what} left {len(left)} selected line(s) behind:\n  " + "\n  ".join(left[:10]))


async def check_walk_status(env, slice_index, busy, done):
    seen = await walk_status(env, slice_index)
    if seen != (busy, done):
        raise AssertionError(f"FLUSH_STATUS_{slice_index} shows BUSY {seen[0]} DONE {seen[1]}, "
                             f"expected {busy} and {done}")


@cocotb.test()
async def test_flush_partition(dut):
    """A flush of one partition in one slice writes back and invalidates its lines and no others"""
    env = await start(dut, "flush_partition", directed_config(101))
    await set_partitions(env)
    lines = {part: [env.line(s, 60 + k % 4, 6000 + 100 * part + 10 * s + k) for s in range(2) for k in range(12)]
             for part in (1, 2, 0)}
    await populate(env, lines)
    await check_counters(env)
    slice_index, part = 0, 1
    selected = [line for line in lines[part] if env.amap.slice_of(line) == slice_index]
    others = [line for group in lines.values() for line in group if line not in selected]
    writes_before = {line: writes_of(env, line) for line in others}

    # Start the walk, and refuse a second start while it runs
    await check_walk_status(env, slice_index, 0, 0)
    await start_walk(env, slice_index, flush=True, by_part=True, part=part)
    control = apb.flush_reg(slice_index, H["APL_FLUSH_CTRL"])
    await check_walk_status(env, slice_index, 1, 0)
    await write(env, control, flush_control(True, True, part=2), error=True)
    value = await read(env, control)
    if value != flush_control(True, True, part=part, start=False):
        raise AssertionError(f"FLUSH_CTRL_{slice_index} reads {value:#x} after a refused second start")
    check_left(await wait_walk(env, slice_index), "the flush walk")
    await check_walk_status(env, slice_index, 0, 1)
    await check_counters(env)

    # Read everything back through the ports
    reader = env.agents()[7]
    await expect_flushed(env, selected, reader)
    await expect_kept(env, others, env.agents()[6], writes_before)
    await check_walk_status(env, slice_index, 0, 1)
    await env.finish()


@cocotb.test()
async def test_clean_partition(dut):
    """A clean of one partition writes its dirty lines back and keeps every line valid"""
    env = await start(dut, "clean_partition", directed_config(102))
    await set_partitions(env)
    lines = {part: [env.line(s, 64 + k % 4, 6500 + 100 * part + 10 * s + k) for s in range(2) for k in range(12)]
             for part in (1, 2)}
    await populate(env, lines)
    slice_index, part = 1, 2
    selected = [line for line in lines[part] if env.amap.slice_of(line) == slice_index]
    await start_walk(env, slice_index, flush=False, by_part=True, part=part)
    check_left(await wait_walk(env, slice_index), "the clean walk")
    await check_counters(env)

    # Memory holds every selected line, and reads still hit
    for line in selected:
        if memory_value(env, line) != env.model.value_of(line):
            raise AssertionError(f"memory does not hold the latest data of cleaned line {line:#x}")
    reader = env.agents()[7]
    for line in selected:
        before = env.model.lines[line].reads
        if reader.state(line) == "I":
            await env.done(reader.op_load(line))
        if env.model.lines[line].reads != before:
            raise AssertionError(f"cleaned line {line:#x} was read from memory")
    await env.finish()


@cocotb.test()
async def test_flush_ways(dut):
    """A flush by ways takes the lines in the chosen ways, whatever their partition"""
    env = await start(dut, "flush_ways", directed_config(103))
    await set_partitions(env)
    harts = env.agents()
    low, high = harts[0], harts[2]
    await set_masks(env, [low], 0x0003)
    await set_masks(env, [high], 0x000C)
    slice_index = 1
    chosen = [env.line(slice_index, 70 + k, 7000 + k) for k in range(4)]
    kept = [env.line(slice_index, 70 + k, 7100 + k) for k in range(4)]
    env.preload(chosen + kept)
    for line in chosen:
        await env.done(low.op_read_unique(line, store=True))
    for line in kept:
        await env.done(high.op_read_unique(line, store=True))
    await env.drain()
    writes_before = {line: writes_of(env, line) for line in kept}
    await start_walk(env, slice_index, flush=True, by_part=False, ways=0x0003, lines=set(chosen))
    check_left(await wait_walk(env, slice_index), "the flush walk by ways")
    await expect_flushed(env, chosen, harts[7])
    await expect_kept(env, kept, harts[6], writes_before)
    await check_counters(env)
    await env.finish()


@cocotb.test()
async def test_flush_under_traffic(dut):
    """A flush walk in each slice while every hart runs random traffic"""
    config = directed_config(104)
    config.mesh = MeshConfig(latency=(1, 8), stall_chance=0.02, stall_cycles=(1, 10))
    config.hart = HartConfig(delay=(0, 4), capacity=8, max_outstanding=6, think=(0, 8), stash_accept=0.6)
    env = await start(dut, "flush_under_traffic", config)
    await set_partitions(env)

    # Quiet lines that no traffic touches, and a shared pool for the traffic
    quiet = {part: [env.line(s, 80 + k % 4, 8000 + 100 * part + 10 * s + k) for s in range(2) for k in range(6)]
             for part in (1, 2)}
    await populate(env, quiet)
    pool = [env.line(s, 80 + k % 4, 8500 + k) for s in range(2) for k in range(24)]
    env.preload(pool)
    traffic = RandomTraffic(env, pool, 100_000, mix=WALK_MIX)
    for agent in env.agents():
        agent.start_traffic(traffic)
    await env.sched.cycles(400)

    # Flush partition 1 in slice 0 and clean partition 2 in slice 1 at once
    await start_walk(env, 0, flush=True, by_part=True, part=1)
    await start_walk(env, 1, flush=False, by_part=True, part=2)
    await write(env, apb.flush_reg(0, H["APL_FLUSH_CTRL"]), flush_control(False, True, part=0), error=True)
    check_left(await wait_walk(env, 0, limit=60_000), "the flush walk under traffic")
    check_left(await wait_walk(env, 1, limit=60_000), "the clean walk under traffic")
    for agent in env.agents():
        agent.stop_traffic()
    await env.drain()

    # A flush drops a clean line without holders with no message at the ports, so the model learns of
    # it only from the AXI read of a later miss. Read every clean line without holders that is left in
    # slice 0 before the counters are compared.
    regs = env.model.regs
    started = regs.walks[0].started
    untouched = [line for line in quiet[1] if env.amap.slice_of(line) == 0 and
                 regs.last_request.get(line, -1) < started]
    silent = [line for line, rec in env.model.lines.items() if rec.slice == 0 and rec.state == "S" and
              not rec.sharers and line not in untouched]
    env.log.info(f"reading {len(silent)} clean lines without holders that the walk may have dropped")
    reader = env.agents()[7]
    dropped = 0
    for line in silent:
        before = memory_reads(env, line)
        await env.done(reader.op_load(line))
        dropped += memory_reads(env, line) != before
    coverage = env.model.coverage
    env.log.info(f"{dropped} of them had left the slice, as their AXI reads show. In the whole run "
                 f"{coverage[('S{} read', 'hit shown by no AXI read')]} reads of such lines hit, "
                 f"{coverage[('eviction', 'S{} seen by a later miss')]} missed, and "
                 f"{coverage[('S{} read', 'hit or buffer fill')]} could not be settled from the ports")
    await check_counters(env)

    # Quiet lines evicted by their hart for room during the walk are checked by the model alone
    env.log.info(f"{len(untouched)} quiet lines of partition 1 saw no request during the walk")
    await expect_flushed(env, untouched, env.agents()[7])
    for line in quiet[2]:
        if env.amap.slice_of(line) == 1 and memory_value(env, line) != env.model.value_of(line):
            raise AssertionError(f"memory does not hold the latest data of cleaned line {line:#x}")
    await env.finish()


@cocotb.test()
async def test_walk_beside_grants(dut):
    """A read that owes nothing gets a tracker during a walk while grants reserve 47 trackers"""
    config = directed_config(106)
    config.hart = HartConfig(delay=(0, 2), capacity=128, max_outstanding=16, think=(0, 0), stash_accept=1.0)
    config.memory = MemoryConfig(rd_lat=400, wr_lat=400, backpressure="reorder")
    config.max_cycles = 600_000
    hang = config.hang_cycles
    env = await start(dut, "walk_beside_grants", config)
    grants = GrantWatch(env)
    harts = env.agents()
    holder, refused_harts, owner, outsider = harts[0], harts[1:6], harts[6], harts[7]

    # Set partitions and a quota of one tracker for partition 1
    for agent in [holder] + refused_harts:
        await env.apb.set_partition(agent.hart, 1)
    await env.apb.set_partition(owner.hart, 4)
    await env.apb.set_partition(outsider.hart, 5)
    await env.apb.set_quota(1, 1)

    # Build dirty lines of partition 4 in slice 0 for the walk
    walked = [env.line(0, k % 24, 30_000 + k) for k in range(96)]
    env.preload(walked)
    await env.done([owner.op_read_unique(line, store=True) for line in walked], limit=hang)
    await env.drain()

    # Hold the one tracker of partition 1 by its CompAck
    ack_gate = gate_from_hart(env, holder.hart, flits.RSPI, flits.COMP_ACK)
    held_line = env.line(0, 40, 31_000)
    env.preload([held_line])
    held = holder.op_load(held_line)
    await ack_gate.wait_parked(1)

    # Refuse twelve reads from each of five harts
    loads = [env.line(0, 48 + k % 64, 32_000 + k) for k in range(60)]
    env.preload(loads)
    txns = [agent.op_load(line) for index, agent in enumerate(refused_harts) for line in loads[index::5]]
    await env.sched.cycles(600)
    refused = sum(txn.refused for txn in txns)
    env.log.info(f"{refused} of {len(txns)} reads of partition 1 refused")

    # Park the resends, and open the quota so that grants reserve every free tracker
    resend_gates = [gate_from_hart(env, agent.hart, flits.REQ, flits.RD_SHARED) for agent in refused_harts]
    await env.apb.set_quota(1, 48)
    await env.sched.cycles(400)
    env.log.info(f"{grants.grant_count} credit grants, at most {grants.most_open[0]} open at once in slice 0")

    # Start the walk, put the outsider's read at the head, then free the held tracker
    await start_walk(env, 0, flush=True, by_part=True, part=4)
    await env.sched.cycles(100)
    outside_line = env.line(0, 200, 33_000)
    env.preload([outside_line])
    read = outsider.op_load(outside_line)
    await env.sched.cycles(100)
    ack_gate.release()
    await env.done(held, limit=hang)
    await env.done(read, limit=200_000)
    wait = read.finished - read.first_sent
    busy, _ = await walk_status(env, 0)
    env.log.info(f"the outsider's read took {wait} cycles, walk {'still running' if busy else 'done'}")

    # Let the resends in and finish
    for gate in resend_gates:
        gate.release()
    check_left(await wait_walk(env, 0, limit=200_000), "the flush walk beside grants")
    await env.done(txns, limit=hang)
    await env.drain()
    if env.quota_en and (refused < len(txns) or grants.most_open[0] < 47):
        raise AssertionError(f"the case was not reached: {refused} refusals, at most {grants.most_open[0]} "
                             f"grants open")
    if wait >= hang:
        raise AssertionError(f"the outsider's read waited {wait} cycles during the walk, at or past the "
                             f"{hang} cycles of the no-hang rule")
    await env.finish()


@cocotb.test()
async def test_flush_reset(dut):
    """A reset during a walk ends it, and a walk after the reset runs normally"""
    env = await start(dut, "flush_reset", directed_config(105))
    await set_partitions(env)
    lines = {1: [env.line(0, 90 + k % 4, 9000 + k) for k in range(24)]}
    await populate(env, lines)
    await start_walk(env, 0, flush=True, by_part=True, part=1)
    await env.sched.cycles(150)
    busy, _ = await walk_status(env, 0)
    if not busy:
        raise AssertionError("the walk ended within 150 cycles, before the reset could meet it")

    # Reset between clock edges while the walk runs
    await Timer(CLOCK_PS // 3, "ps")
    env.log.info("asserting reset during the walk")
    await env.reset()
    await env.wait_link_up()
    await check_walk_status(env, 0, 0, 0)
    await env.sched.cycles(2 * env.sets)
    await check_walk_status(env, 0, 0, 0)

    # Fill the partition again and flush it to the end
    await set_partitions(env)
    lines = {1: [env.line(0, 90 + k % 4, 9100 + k) for k in range(12)]}
    await populate(env, lines)
    await start_walk(env, 0, flush=True, by_part=True, part=1)
    check_left(await wait_walk(env, 0), "the walk after reset")
    await expect_flushed(env, lines[1], env.agents()[7])
    await check_counters(env)
    await env.finish()


@cocotb.test()
async def test_clean_after_line_taken_during_flush(dut):
    """A line that a hart takes during a flush walk, ahead of the walk, is flushed all the same

    The hart's request ends before the walk reaches the line's set, so the walk's SnpInvalid is the only
    operation on the line afterwards, and a clean walk of the same partition finds nothing left to clean.
    """
    env = await start(dut, "clean_after_line_taken_during_flush", directed_config(106))
    await set_partitions(env)
    slice_index, part = 1, 2
    first, second = pair(env, part)
    line = env.line(slice_index, env.sets - 4, 9400)
    env.preload([line])
    await env.done(first.op_read_unique(line, store=True))
    await env.drain()

    # Take the line into the second hart while the walk is still in the low sets
    await start_walk(env, slice_index, flush=True, by_part=True, part=part)
    await env.done(second.op_read_unique(line, store=True))
    busy, _ = await walk_status(env, slice_index)
    if not busy:
        raise AssertionError("the flush walk ended before the request on a line of its last sets was answered")
    env.log.info(f"hart {second.hart} took line {line:#x} while the flush walk ran")
    check_left(await wait_walk(env, slice_index), "the flush walk")
    if second.state(line) != "I":
        raise AssertionError(f"hart {second.hart} still holds line {line:#x} after the flush walk")

    # A clean walk of the partition leaves nothing behind, and the line is read from memory
    await start_walk(env, slice_index, flush=False, by_part=True, part=part)
    check_left(await wait_walk(env, slice_index), "the clean walk after the flush")
    await expect_flushed(env, [line], env.agents()[7])
    await check_counters(env)
    await env.finish()


# Traffic during a walk with the harts' own cleans, flushes and invalidates
CLEAN_MIX = {"load": 28, "store": 22, "evict": 12, "read_unique": 5, "upgrade": 5, "make_invalid": 3,
             "clean_shared": 10, "clean_invalid": 10}

WALK_CASES = {row[0]: int(row[1]) for row in read_cases("walk_cleans.txt")}


@cocotb.test()
@cocotb.parametrize(case=sorted(WALK_CASES))
async def test_walk_with_cleans(dut, case):
    """Clean and flush walks while the harts clean and flush the same lines themselves"""
    config = directed_config(WALK_CASES[case])
    config.mesh = MeshConfig(latency=(1, 8), stall_chance=0.02, stall_cycles=(1, 10))
    config.hart = HartConfig(delay=(0, 4), capacity=8, max_outstanding=6, think=(0, 8), stash_accept=0.6)
    env = await start(dut, f"walk_with_cleans_{case}", config)
    await set_partitions(env)

    # Quiet lines that no traffic touches, and a pool that the traffic shares
    quiet = {part: [env.line(s, 84 + k % 4, 8400 + 100 * part + 10 * s + k) for s in range(2) for k in range(4)]
             for part in (1, 2)}
    pool = {part: [env.line(s, 84 + k % 4, 8600 + 100 * part + 10 * s + k) for s in range(2) for k in range(8)]
            for part in (1, 2)}
    await populate(env, {part: quiet[part] + pool[part] for part in (1, 2)})
    lines = [line for group in pool.values() for line in group]
    traffic = RandomTraffic(env, lines, 100_000, mix=CLEAN_MIX)
    for agent in env.agents():
        agent.start_traffic(traffic)
    await env.sched.cycles(300)

    # Each slice runs a clean walk and then a flush walk of one partition, the other slice the other kind
    for flush_first in (False, True):
        await start_walk(env, 0, flush=flush_first, by_part=True, part=1)
        await start_walk(env, 1, flush=not flush_first, by_part=True, part=2)
        for slice_index in range(2):
            check_left(await wait_walk(env, slice_index, limit=60_000), f"the walk of slice {slice_index}")
        await env.sched.cycles(200)
    for agent in env.agents():
        agent.stop_traffic()
    await env.drain()
    await env.finish()

    # The harts' own cleans met both kinds of walk on the lines that the walks selected
    rows = {key[1]: count for key, count in env.model.coverage.items() if key[0] == "partition walk"}
    env.log.info("partition walk rows: " + ", ".join(f"{name} {count}" for name, count in sorted(rows.items())))
    for name in ("CleanShared", "CleanInvalid"):
        for kind in ("clean", "flush"):
            if not rows.get(f"{name} of a selected line during a {kind} walk"):
                raise AssertionError(f"no {name} of a hart met a {kind} walk on a selected line")


# Stash-heavy traffic under narrow masks, with walks started one after another and low quotas
STASH_MIX = {"load": 24, "store": 18, "evict": 10, "read_unique": 4, "upgrade": 4, "clean_shared": 3,
             "clean_invalid": 3, "make_invalid": 2, "stash": 24, "mask": 4}
NARROW_MASKS = [0x0003, 0x000C, 0x0030, 0x00C0, 0x0F00, 0xF000, 0x0001, 0x0100, 0x0006, 0x8001]

STASH_WALK_CASES = {row[0]: row for row in read_cases("walk_stash.txt")}


# Take the runner's seed at collection, because each test runs with one mixed with its own name
RUNNER_SEED = cocotb.RANDOM_SEED


def traffic_seed(seed):
    # A seed given to the runner replaces the case's own, and the runner's default of 1 keeps it
    return RUNNER_SEED if RUNNER_SEED != 1 else int(seed)


async def settle_silent_drops(env, reader):
    """Read every clean line without holders, so that the counters can be compared

    A flush drops such a line with no message at the ports, and a line requested during the walk may or
    may not have been taken, so only the AXI read of a later miss tells the model which.
    """
    silent = [line for line, rec in env.model.lines.items() if rec.state == "S" and not rec.sharers]
    dropped = 0
    for line in silent:
        before = memory_reads(env, line)
        await env.done(reader.op_load(line))
        dropped += memory_reads(env, line) != before
    env.log.info(f"{dropped} of {len(silent)} clean lines without holders had left their slice")


@cocotb.test()
@cocotb.parametrize(case=sorted(STASH_WALK_CASES))
async def test_walks_stashes_quotas(dut, case):
    """Repeated partition walks beside stashes to harts with narrow, changing masks and low quotas"""
    name, seed, stash, walks, quota, ops = STASH_WALK_CASES[case]
    seed = traffic_seed(seed)
    walks, ops = int(walks), int(ops)
    mix = dict(STASH_MIX, stash=int(stash))
    config = directed_config(seed)
    config.mesh = MeshConfig(latency=(1, 10), stall_chance=0.04, stall_cycles=(1, 20), credit_delay=(0, 6))
    config.hart = HartConfig(delay=(0, 4), capacity=8, max_outstanding=6, think=(0, 6), stash_accept=0.5)
    config.max_cycles = 800_000
    env = await start(dut, f"walks_stashes_quotas_{case}", config)
    rng = random.Random(seed * 7 + 3)
    await set_partitions(env)

    # Quiet lines for the first walks, and a pool of few sets per slice
    quiet = {part: [env.line(s, 100 + k % 4, 9600 + 100 * part + 10 * s + k) for s in range(2) for k in range(4)]
             for part in (0, 1, 2)}
    await populate(env, quiet)
    pool = [env.line(s, 104 + k % 3, 9900 + k) for s in range(2) for k in range(24)]
    env.preload(pool)

    # Narrow masks for every hart, and low quotas
    harts = env.agents()
    for agent, mask in zip(harts, NARROW_MASKS):
        await env.done(agent.op_mask(mask))
    if quota != "-":
        for part in (1, 2):
            await env.apb.set_quota(part, int(quota))

    traffic = RandomTraffic(env, pool, ops, mix=mix, masks=NARROW_MASKS)
    for agent in harts:
        agent.start_traffic(traffic)
    await env.sched.cycles(300)

    # Start walks in both slices, round after round, with new quotas between rounds
    kinds = collections.Counter()
    for round_index in range(walks):
        for slice_index in range(2):
            flush = rng.random() < 0.6
            part = rng.choice((0, 1, 2))
            kinds["flush" if flush else "clean"] += 1
            await start_walk(env, slice_index, flush=flush, by_part=True, part=part)
        for slice_index in range(2):
            check_left(await wait_walk(env, slice_index, limit=80_000),
                       f"walk {round_index} of slice {slice_index}")
        if quota != "-":
            for part in (1, 2):
                await env.apb.set_quota(part, rng.randint(1, int(quota)))
        await env.sched.cycles(rng.randint(0, 400))
    env.log.info(f"{walks} rounds of walks done ({kinds['flush']} flushes, {kinds['clean']} cleans), "
                 f"{sum(traffic.issued.values())} requests issued so far")

    await env.wait_for(traffic.done, limit=600_000, step=128)
    await env.drain()

    # Settle evictions and silent drops with a wide mask, then compare the counters
    env.model.settle_snoops()
    reader = harts[7]
    await env.done(reader.op_mask(0xFFFF))
    await settle_silent_drops(env, reader)
    await check_counters(env)
    await env.finish()

    coverage = env.model.coverage
    stashed = sum(count for key, count in coverage.items() if key[:1] == ("Stash",) and len(key) == 3)
    refused = sum(count for key, count in coverage.items() if key[0] == "RetryAck")
    walk_rows = sum(count for key, count in coverage.items() if key[0] == "partition walk")
    env.log.info(f"{name}: {env.model.completed} transactions, {stashed} stashes served, {refused} refusals, "
                 f"{walk_rows} walk events, {env.model.placement.checks} placements judged")
    if env.stash_en and stashed < ops * int(stash) // 100:
        raise AssertionError(f"only {stashed} stashes were served")
    if quota != "-" and env.quota_en and refused == 0:
        raise AssertionError("no request was refused for quota")
