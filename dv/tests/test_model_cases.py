# Counterexamples of the model checks, driven at the ports

import os
import sys

import cocotb

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from tb import flits  # noqa: E402
from tb.hart import HartConfig  # noqa: E402
from tb.memory import MemoryConfig  # noqa: E402
from tb.mesh import MeshConfig  # noqa: E402
from tb.scenario import States, directed_config, gate_from_hart, gate_req, set_masks, start  # noqa: E402
from tb.watchers import GrantWatch, WriteBeats, hold_memory_ready  # noqa: E402

SEEDS = (501, 502, 503)


def exact_config(seed, **memory):
    """Fixed one-cycle mesh and no hart delay, so that a sweep steps the arrival by whole cycles"""
    config = directed_config(seed)
    config.mesh = MeshConfig(latency=(1, 1), stall_chance=0.0, credit_delay=(0, 0), first_credit_delay=(1, 1))
    config.hart = HartConfig(delay=(0, 0), capacity=96, max_outstanding=8, stash_accept=1.0)
    if memory:
        config.memory = MemoryConfig(**memory)
    return config


async def release_around(env, first_gate, second_gate, offset):
    """Open first_gate, then second_gate offset cycles later; a negative offset swaps them"""
    if offset < 0:
        second_gate.release()
        await env.sched.cycles(-offset)
        first_gate.release()
    else:
        first_gate.release()
        await env.sched.cycles(offset)
        second_gate.release()


@cocotb.test()
async def test_mc_grant_reserve_all(dut):
    """Credit grants never reserve the tracker that the request at the head of the REQ buffer needs

    Six harts of partition 1 (quota 1) are owed 50 refused reads while one
    of them holds a tracker. Two harts of partition 2 then take every other
    tracker and keep 33 more reads queued at the head of the REQ buffer,
    with their CompAcks held back. Software raises the quota of partition 1
    to 48 and the trackers are freed one every three cycles, so for each of
    them the slice chooses between a grant, whose resend queues behind the
    reads, and the read at the head. How many grants pile up depends on how
    the slice orders the two, which the ports cannot force, so the test
    logs the most grants that were open at once.
    """
    env = await start(dut, "mc_grant_reserve_all", exact_config(511, rd_lat=72, wr_lat=72, backpressure="none"))
    grants = GrantWatch(env)
    harts = env.agents()
    blockers, crowd = [harts[0], harts[7]], harts[1:7]
    holder = crowd[0]
    if not env.quota_en:
        env.log.info("quotas are not built, so only the tracker exhaustion part runs")
    for agent in crowd:
        await env.apb.set_partition(agent.hart, 1)
    for agent in blockers:
        await env.apb.set_partition(agent.hart, 2)
    await env.apb.set_quota(1, 1)
    pool = [env.line(0, k % env.sets, 9000 + k // env.sets) for k in range(144)]
    env.preload(pool)

    # The holder keeps one tracker of partition 1 until its CompAck
    holder_ack = gate_from_hart(env, holder.hart, flits.RSPI, flits.COMP_ACK)
    first = holder.op_load(pool[0])
    await holder_ack.wait_parked(1)

    # Every other read of the partition is refused
    refused = [agent.op_load(pool[1 + index * 10 + k]) for index, agent in enumerate(crowd[1:]) for k in range(10)]
    if env.quota_en:
        await env.wait_for(lambda: sum(len(agent.refused[0]) for agent in crowd) == len(refused), limit=4000)
        env.log.info(f"{len(refused)} reads refused and owed")
    else:
        await env.done(refused)

    # The blockers take the free trackers and more reads wait at the head
    blocker_acks = [gate_from_hart(env, agent.hart, flits.RSPI, flits.COMP_ACK) for agent in blockers]
    blocked = [agent.op_load(pool[60 + index * 40 + k]) for index, agent in enumerate(blockers) for k in range(40)]
    await env.wait_for(lambda: sum(gate.count for gate in blocker_acks) == 47, limit=4000)
    await env.sched.cycles(200)
    if sum(txn.done.is_set() for txn in blocked) != 47:
        raise AssertionError("more than 47 blocker reads completed while the holder held a tracker")

    # Raise the quota, then free the trackers one at a time
    await env.apb.set_quota(1, 48)
    await env.sched.cycles(20)
    gates = [holder_ack] + blocker_acks
    while not all(txn.done.is_set() for txn in blocked) or any(gate.parked for gate in gates):
        gate = next((gate for gate in gates if gate.parked), None)
        if gate is not None:
            gate.parked.pop(0)()
        await env.sched.cycles(3)
        env.raise_errors()
        if env.sched.now() > 200_000:
            raise AssertionError("the blocked reads did not complete")
    for gate in gates:
        gate.release()
    await env.done([first] + refused + blocked, limit=20_000)
    env.log.info(f"{grants.grant_count} credit grants, at most {grants.most_open} open at once")
    await env.finish()


@cocotb.test()
@cocotb.parametrize(seed=SEEDS)
async def test_mc_stale_directory_row(dut, seed):
    """A request of the same set decoded right behind a fill sees the row that the fill wrote

    The counterexample needs the directory write queue to write the row in
    the one cycle between the younger request's read at S1 and its use at
    S3, which the ports cannot force. The test sends the second request
    0 to 7 cycles behind the first, in three shapes, on each seed.
    """
    env = await start(dut, f"mc_stale_directory_row_{seed}", exact_config(seed))
    harts = env.agents()
    first, second, checker = harts[1], harts[2], harts[3]
    await set_masks(env, harts, 0x0001)
    tag = 9100 + (seed % 10) * 100
    for gap in range(8):
        for shape in ("same line", "other line", "evict then read"):
            slice_index = (gap + len(shape)) % 2
            set_index = 20 + gap * 3 + ("same line", "other line", "evict then read").index(shape)
            x = env.line(slice_index, set_index, tag)
            y = env.line(slice_index, set_index, tag + 1)
            tag += 2
            env.preload([x, y])
            gate = gate_req(env, second.hart)
            if shape == "same line":
                # A miss of X, then a read of X that must not miss again
                later = second.op_load(x)
                await gate.wait_parked(1)
                earlier = first.op_load(x)
            elif shape == "other line":
                # A miss of X, then a miss of Y that may only use X's way
                later = second.op_load(y)
                await gate.wait_parked(1)
                earlier = first.op_load(x)
            else:
                # X held in S by the first hart, which evicts it as the second reads it
                await env.done(first.op_load(x))
                await env.drain()
                later = second.op_read_unique(x)
                await gate.wait_parked(1)
                earlier = first.op_evict(x)
            await env.sched.cycles(gap)
            gate.release()
            await env.done([earlier, later], limit=5000)

            # The line is still where the model has it
            await env.done(checker.op_load(x))
            await env.drain()
    await env.finish()


@cocotb.test()
@cocotb.parametrize(seed=SEEDS)
async def test_mc_release_before_chain(dut, seed):
    """A read of a line whose tracker is freed by its CompAck around the read's lookup is served

    The tag pipeline steps between S1 and S4 are not visible at the ports,
    so the CompAck is released from 6 cycles before to 14 cycles after the
    read enters the REQ port, on each seed.
    """
    env = await start(dut, f"mc_release_before_chain_{seed}", exact_config(seed))
    harts = env.agents()
    states = States(env)
    reader, follower = harts[4], harts[5]
    tag = 9500 + (seed % 10) * 100
    for offset in range(-6, 15):
        index = offset + 6
        x = env.line(index % 2, 60 + index, tag + index)
        await states.make(x, "S{}" if index % 3 else "I", harts)
        ack_gate = gate_from_hart(env, reader.hart, flits.RSPI, flits.COMP_ACK)
        await env.done(reader.op_load(x))
        await ack_gate.wait_parked(1)
        req_gate = gate_req(env, follower.hart)
        read = follower.op_read_unique(x) if offset % 2 else follower.op_load(x)
        await req_gate.wait_parked(1)
        await release_around(env, req_gate, ack_gate, offset)
        await env.done(read, limit=4000)
        await env.drain()
    await env.finish()


@cocotb.test()
@cocotb.parametrize(seed=SEEDS)
async def test_mc_release_before_set_wait(dut, seed):
    """A miss whose only way is freed around its lookup is woken and fills

    Every hart has a one-way mask, so a miss of Y2 can only take the way of
    Y1, which a read holds until its CompAck. The CompAck is released from
    6 cycles before to 14 cycles after the miss enters the REQ port, with Y1
    filled from memory or hit in the slice, on each seed.
    """
    env = await start(dut, f"mc_release_before_set_wait_{seed}", exact_config(seed))
    harts = env.agents()
    states = States(env)
    await set_masks(env, harts, 0x0001)
    reader, misser = harts[6], harts[7]
    tag = 9800 + (seed % 10) * 100
    for offset in range(-6, 15):
        index = offset + 6
        y1 = env.line(index % 2, 100 + index, tag + 2 * index)
        y2 = env.line(index % 2, 100 + index, tag + 2 * index + 1)
        env.preload([y1, y2])
        if index % 2:
            await states.make(y1, "S{}", harts)
        ack_gate = gate_from_hart(env, reader.hart, flits.RSPI, flits.COMP_ACK)
        await env.done(reader.op_load(y1))
        await ack_gate.wait_parked(1)
        req_gate = gate_req(env, misser.hart)
        miss = misser.op_load(y2)
        await req_gate.wait_parked(1)
        await release_around(env, req_gate, ack_gate, offset)
        await env.done(miss, limit=4000)
        await env.drain()
        if reader.state(y1) != "I":
            raise AssertionError(f"line {y1:#x} was not evicted by the one-way fill of {y2:#x}")
    await env.finish()


async def dirty_lines(env, harts, slice_index, sets, tag):
    """Make one M{} line in way 0 of each listed set"""
    lines = [env.line(slice_index, set_index, tag) for set_index in sets]
    env.preload(lines)
    for first in range(0, len(lines), 64):
        batch = lines[first:first + 64]
        await env.done([harts[k % len(harts)].op_store(line) for k, line in enumerate(batch)], limit=20_000)
        await env.done([harts[k % len(harts)].op_evict(line) for k, line in enumerate(batch)], limit=20_000)
    return lines


async def fill_buffer(env, harts, writes, slice_index, sets, tag, occupied):
    """Evict the M{} lines of the listed sets until occupied entries hold unwritten victims

    Memory ready is held low, so victims stay in the writeback buffer until
    their W beats are taken. Returns the fills started and the sets used.
    """
    started = []
    used = 0
    claimed = 0
    written = writes.lines(slice_index)
    while claimed - (writes.lines(slice_index) - written) < occupied:
        need = occupied - (claimed - (writes.lines(slice_index) - written))
        for _ in range(need):
            set_index = sets[used]
            used += 1
            line = env.line(slice_index, set_index, tag)
            env.preload([line])
            started.append(harts[len(started) % len(harts)].op_load(line))
            claimed += 1
        # Leave time for every miss to reach its decision
        await env.sched.cycles(60)
    return started, used


@cocotb.test()
@cocotb.parametrize(seed=SEEDS)
async def test_mc_entry_double_claim(dut, seed):
    """Two misses with dirty victims that meet one free writeback buffer entry never share it

    Memory ready is held low so that victims stay in the writeback buffer,
    15 entries are filled, and two misses of different sets, both with M{}
    victims, arrive 0 to 5 cycles apart. Which entry each claims and the
    S3 and S4 cycles are not visible at the ports, and W beats still leave
    about one cycle in 256, so the count of filled entries is an estimate.
    The model checks the data of every victim's memory write.
    """
    env = await start(dut, f"mc_entry_double_claim_{seed}",
                      exact_config(seed, rd_lat=40, wr_lat=40, backpressure="none"))
    harts = env.agents()
    writes = WriteBeats(env)
    await set_masks(env, harts, 0x0001)
    slice_index = seed % 2
    tag = 10_000 + seed
    rounds = 6
    per_round = 22
    dirty = await dirty_lines(env, harts, slice_index, range(8, 8 + rounds * per_round), tag)
    env.log.info(f"{len(dirty)} M{{}} lines made")
    await env.drain()
    for round_index in range(rounds):
        sets = list(range(8 + round_index * per_round, 8 + (round_index + 1) * per_round))
        written = writes.lines(slice_index)
        hold_memory_ready(env, slice_index, True)
        fills, used = await fill_buffer(env, harts[:6], writes, slice_index, sets, tag + 1, 15)
        env.log.info(f"round {round_index}: {used} victims claimed, {writes.lines(slice_index) - written} written")

        # Two misses with dirty victims, round_index cycles apart
        first_gate = gate_req(env, harts[6].hart)
        second_gate = gate_req(env, harts[7].hart)
        first = harts[6].op_load(env.line(slice_index, sets[used], tag + 1))
        second = harts[7].op_load(env.line(slice_index, sets[used + 1], tag + 1))
        await first_gate.wait_parked(1)
        await second_gate.wait_parked(1)
        await release_around(env, first_gate, second_gate, round_index)
        await env.sched.cycles(200)
        hold_memory_ready(env, slice_index, False)
        await env.done(fills + [first, second], limit=10_000)
        await env.drain()

    # Read every victim back, from memory or the buffer
    readers = harts[:8]
    await env.done([readers[k % 8].op_load(line) for k, line in enumerate(dirty)], limit=20_000)
    await env.finish()


@cocotb.test()
@cocotb.parametrize(seed=SEEDS)
async def test_mc_entry_freed_before_wait(dut, seed):
    """A miss that finds the writeback buffer full is woken by an entry freed around its check

    Memory ready is held low until all 16 entries hold victims, a further
    miss with an M{} victim is sent, and ready is restored from 4 cycles
    before to 12 cycles after that miss enters the REQ port. The S3 check
    is not visible at the ports, and a W beat can still leave about one
    cycle in 256 while ready is held, so each seed gives a slightly
    different sequence.
    """
    env = await start(dut, f"mc_entry_freed_before_wait_{seed}",
                      exact_config(seed, rd_lat=40, wr_lat=40, backpressure="none"))
    harts = env.agents()
    writes = WriteBeats(env)
    await set_masks(env, harts, 0x0001)
    slice_index = (seed + 1) % 2
    tag = 11_000 + seed
    offsets = list(range(-4, 13, 2))
    per_round = 22
    await dirty_lines(env, harts, slice_index, range(8, 8 + len(offsets) * per_round), tag)
    await env.drain()
    for round_index, offset in enumerate(offsets):
        sets = list(range(8 + round_index * per_round, 8 + (round_index + 1) * per_round))
        written = writes.lines(slice_index)
        hold_memory_ready(env, slice_index, True)
        fills, used = await fill_buffer(env, harts[:7], writes, slice_index, sets, tag + 1, 16)

        # One more miss with a dirty victim, and ready restored around its arrival
        gate = gate_req(env, harts[7].hart)
        waiting = harts[7].op_load(env.line(slice_index, sets[used], tag + 1))
        await gate.wait_parked(1)
        if offset < 0:
            hold_memory_ready(env, slice_index, False)
            await env.sched.cycles(-offset)
            gate.release()
        else:
            gate.release()
            await env.sched.cycles(offset)
            hold_memory_ready(env, slice_index, False)
        env.log.info(f"offset {offset}: {used} victims claimed before, {writes.lines(slice_index) - written} written")
        await env.done(fills + [waiting], limit=10_000)
        await env.drain()
    await env.finish()
