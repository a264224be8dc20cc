# Slice evictions, busy ways, the writeback buffer and pending writes

import collections
import os
import sys

import cocotb

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from tb import flits  # noqa: E402
from tb.hart import HartConfig  # noqa: E402
from tb.memory import MemoryConfig  # noqa: E402
from tb.mesh import MeshConfig  # noqa: E402
from tb.params import P  # noqa: E402
from tb.traffic import HitTraffic  # noqa: E402
from tb.scenario import (States, arrived, covered, directed_config, gate_from_hart, gate_req,  # noqa: E402
                         read_cases, set_masks, start)

BURST_SEED = int(read_cases("dat_in_burst.txt")[0][1])
TWICE_SEED = int(read_cases("evict_twice.txt")[0][1])

# Dirty evictions sent beside the first and the second eviction of the line, cycles from the fill that
# evicts it the second time to its read (None to read it once all is quiet), and whether the B responses
# are held until after the read, one round each
TWICE_ROUNDS = ((0, 0, None, False), (2, 0, None, False), (4, 0, None, False), (0, 2, None, False),
                (0, 4, None, False), (3, 3, None, False), (0, 0, 2, False), (0, 0, 6, False), (0, 0, 12, False),
                (0, 0, 24, False), (3, 0, 6, False), (3, 0, 24, False), (0, 0, None, True), (3, 0, None, True),
                (0, 0, 6, True), (0, 3, 12, True))


def need(env, key, what, at_least=1):
    if covered(env, *key) < at_least:
        raise AssertionError(f"{what} did not happen (model row {key}, seen {covered(env, *key)} times)")


@cocotb.test()
async def test_evict_back_invalidate(dut):
    """A one-way mask makes each fill evict the line of its set in every victim state"""
    env = await start(dut, "evict_back_invalidate", directed_config(31))
    states = States(env)
    harts = env.agents()
    await set_masks(env, harts, 0x0001)
    filler = harts[5]
    cases = (("S{X}", "S{X}"), ("E{B}", "E{B}"), ("E{B}dirty", "E{B}"), ("O{X}", "O{X}"), ("M{}", "M"),
             ("S{}", None))
    for index, (state, row) in enumerate(cases):
        slice_index = index % 2
        set_index = 120 + index
        victim = env.line(slice_index, set_index, 1200 + index)
        newcomer = env.line(slice_index, set_index, 1300 + index)
        env.preload([victim, newcomer])
        before = covered(env, "eviction", row) if row else 0
        env.log.info(f"victim in {state}: line {victim:#x}, fill of line {newcomer:#x}")
        await states.make(victim, state, harts)
        await env.done(filler.op_load(newcomer))
        await env.drain()
        if row and covered(env, "eviction", row) <= before:
            raise AssertionError(f"the fill did not evict the {state} line")
        # The victim reads back with its latest data
        await env.done(harts[6].op_load(victim))
    need(env, ("eviction", "dirty data returned"), "an owner returning dirty data to the eviction")
    await env.finish()


@cocotb.test()
async def test_writeback_cross_eviction(dut):
    """A WriteBack in flight when its line is chosen as a victim"""
    env = await start(dut, "writeback_cross_eviction", directed_config(32))
    harts = env.agents()
    await set_masks(env, harts, 0x0001)
    owner, filler = harts[0], harts[5]
    for index in range(4):
        line = env.line(index % 2, 140 + index, 1400 + index)
        other = env.line(index % 2, 140 + index, 1500 + index)
        env.preload([line, other])
        await env.done(owner.op_store(line))
        gate = gate_req(env, owner.hart, flits.WRITE_BACK)
        wb_txn = owner.op_evict(line)
        await gate.wait_parked(1)
        await env.done(filler.op_load(other))
        gate.release()
        await env.done(wb_txn)
        await env.done(harts[6].op_load(line))
    need(env, ("eviction", "dirty data returned"), "dirty data returned from the writeback buffer", 4)
    await env.finish()


@cocotb.test()
async def test_busy_way_wait(dut):
    """A miss whose only way holds a line in use waits for its release, at every release timing"""
    config = directed_config(33)
    config.mesh = MeshConfig(latency=(1, 1), stall_chance=0.0, credit_delay=(0, 0), first_credit_delay=(1, 1))
    config.hart = HartConfig(delay=(0, 0), capacity=64, max_outstanding=8, stash_accept=1.0)
    env = await start(dut, "busy_way_wait", config)
    states = States(env)
    harts = env.agents()
    await set_masks(env, harts, 0x0001)
    reader, misser = harts[3], harts[4]

    # The miss must not evict a line whose read is still waiting for its CompAck
    line = env.line(0, 160, 1600)
    other = env.line(0, 160, 1601)
    env.preload([line, other])
    await states.make(line, "S{}", harts)
    gate = gate_from_hart(env, reader.hart, flits.RSPI, flits.COMP_ACK)
    await env.done(reader.op_load(line))
    await gate.wait_parked(1)
    miss = misser.op_load(other)
    await arrived(env, misser.hart, flits.RD_SHARED, other)
    await env.sched.cycles(300)
    if miss.done.is_set():
        raise AssertionError("the miss completed while its only way was busy")
    gate.release()
    await env.done(miss)
    await env.drain()

    # Release the busy line in every cycle around the decode of the waiting miss
    for offset in range(-6, 13):
        index = offset + 6
        line = env.line(index % 2, 170 + index, 1700 + index)
        other = env.line(index % 2, 170 + index, 1750 + index)
        env.preload([line, other])
        await states.make(line, "S{}", harts)
        ack_gate = gate_from_hart(env, reader.hart, flits.RSPI, flits.COMP_ACK)
        await env.done(reader.op_load(line))
        await ack_gate.wait_parked(1)
        req_gate = gate_req(env, misser.hart)
        miss = misser.op_load(other)
        await req_gate.wait_parked(1)
        if offset < 0:
            ack_gate.release()
            await env.sched.cycles(-offset)
            req_gate.release()
        else:
            req_gate.release()
            await env.sched.cycles(offset)
            ack_gate.release()
        await env.done(miss, limit=4000)
        await env.drain()

    # Every allowed way held by fills in flight
    await set_masks(env, harts, 0x0003)
    pool = [env.line(1, 190, 1900 + k) for k in range(8)]
    env.preload(pool)
    await env.done([agent.op_load(line) for agent, line in zip(harts, pool)])
    await env.done([agent.op_load(line) for agent, line in zip(harts, reversed(pool))])
    await env.finish()


@cocotb.test()
async def test_wbb_reuse_forward(dut):
    """Dirty lines evicted again and again: a later read never gets an older eviction's data"""
    config = directed_config(34)
    config.memory = MemoryConfig(rd_lat=72, wr_lat=72, backpressure="reorder")
    env = await start(dut, "wbb_reuse_forward", config)
    harts = env.agents()
    await set_masks(env, harts, 0x0001)
    a, b = harts[0], harts[1]
    churners = harts[2:8]
    for slice_index in range(2):
        x = env.line(slice_index, 200, 2000)
        y = env.line(slice_index, 200, 2001)
        churn = [(env.line(slice_index, 201 + k, 2100), env.line(slice_index, 201 + k, 2101))
                 for k in range(len(churners))]
        env.preload([x, y] + [line for pair in churn for line in pair])
        for round_index in range(12):
            # X and Y evict each other dirty while other sets churn the writeback buffer
            await env.done(a.op_store(x))
            await env.done(a.op_evict(x))
            await env.done(b.op_store(y))
            await env.done(b.op_evict(y))
            current = [pair[round_index % 2] for pair in churn]
            following = [pair[1 - round_index % 2] for pair in churn]
            await env.done([t for t in (c.op_store(line) for c, line in zip(churners, current)) if t])
            await env.done([t for t in (c.op_evict(line) for c, line in zip(churners, current)) if t])
            await env.done(a.op_load(x))
            await env.done([t for t in (c.op_load(line) for c, line in zip(churners, following)) if t])
            await env.done([t for t in (c.op_evict(line) for c, line in zip(churners, following)) if t])
            await env.done(a.op_evict(x))
            await env.done(b.op_load(y))
            await env.done(b.op_evict(y))
    await env.drain()
    need(env, ("eviction", "M"), "dirty evictions", 20)
    await env.finish()


@cocotb.test()
async def test_clean_pending_write(dut):
    """Cleans, reads and writes of a line whose eviction write waits for a slow response"""
    config = directed_config(35)
    config.memory = MemoryConfig(rd_lat=72, wr_lat=400, backpressure="reorder")
    env = await start(dut, "clean_pending_write", config)
    harts = env.agents()
    await set_masks(env, harts, 0x0001)
    owner, filler, cleaner = harts[0], harts[5], harts[3]
    for index, clean in enumerate((cleaner.op_clean_invalid, cleaner.op_clean_shared, cleaner.op_make_invalid,
                                   None)):
        x = env.line(index % 2, 220 + index, 2200 + index)
        y = env.line(index % 2, 220 + index, 2300 + index)
        env.preload([x, y])
        await env.done(owner.op_store(x))
        await env.done(owner.op_evict(x))
        # The fill of Y evicts X dirty, and its write waits 400 cycles for a response
        await env.done(filler.op_load(y))
        if clean is not None:
            await env.done(clean(x))
        else:
            # Read X back, dirty it and evict it again while the first write is outstanding
            await env.done(owner.op_store(x))
            await env.done(owner.op_evict(x))
            await env.done(filler.op_evict(y))
            await env.done(filler.op_load(env.line(index % 2, 220 + index, 2400)))
        await env.done(harts[6].op_load(x))
        await env.drain()
    await env.finish()


@cocotb.test()
async def test_mask_change_in_flight(dut):
    """A fill in flight keeps the mask of its decode when the hart's MaskUpdate follows it"""
    config = directed_config(36)
    config.memory = MemoryConfig(rd_lat=300, wr_lat=72, backpressure="reorder")
    env = await start(dut, "mask_change_in_flight", config)
    harts = env.agents()
    hart, other = harts[0], harts[6]
    await set_masks(env, [hart, other], 0x0001)
    for index in range(2):
        x = env.line(index, 240, 2400)
        y = env.line(index, 240, 2401)
        z = env.line(index, 240, 2402)
        env.preload([x, y, z])
        fill = hart.op_load(x)
        masks = hart.op_mask(0x0002)
        await env.done([fill] + masks)
        before = covered(env, "eviction", "E{B}")
        # Way 1 is free for the new mask, so this fill evicts nothing
        await env.done(hart.op_load(y))
        await env.drain()
        if covered(env, "eviction", "E{B}") != before:
            raise AssertionError("a fill under the new mask evicted the line filled under the old one")
        # The other hart's one-way mask finds the first line in way 0
        await env.done(other.op_load(z))
        await env.drain()
        if covered(env, "eviction", "E{B}") != before + 1 or hart.state(x) != "I":
            raise AssertionError("the line filled under the old mask was not in way 0")
        await env.done(hart.op_mask(0x0001))
    await env.finish()


@cocotb.test()
async def test_stash_target_ways(dut):
    """A stash hit outside the target's mask moves the line into the target's ways"""
    env = await start(dut, "stash_target_ways", directed_config(37))
    if not env.stash_en:
        await env.finish()
        return
    harts = env.agents()
    producer, target, filler = harts[0], harts[1], harts[2]
    await set_masks(env, [producer, filler], 0x0001)
    await set_masks(env, [target], 0x0002)
    target.config.stash_accept = 0.0
    for index in range(2):
        x = env.line(index, 250, 2500)
        z = env.line(index, 250, 2501)
        env.preload([x, z])
        # The producer's own fill puts X in way 0, then X is stashed to the target
        await env.done(producer.op_store(x))
        await env.done(producer.op_stash(x, target.hart))
        await env.drain()
        before = covered(env, "eviction", "M")
        # A one-way fill of way 0 must find it empty, since X now lives in the target's way 1
        await env.done(filler.op_load(z))
        await env.drain()
        if covered(env, "eviction", "M") != before:
            raise AssertionError(f"the stashed line {x:#x} stayed in the producer's way")
        await env.done(target.op_load(x))
    target.config.stash_accept = 1.0
    await env.finish()


@cocotb.test()
async def test_partition_ways_in_flight(dut):
    """A miss whose four allowed ways all hold fills in flight waits for the first release and stays in its mask"""
    config = directed_config(39)
    config.memory = MemoryConfig(rd_lat=600, wr_lat=72, backpressure="reorder")
    env = await start(dut, "partition_ways_in_flight", config)
    harts = env.agents()
    group, others = harts[:5], harts[5:]
    for agent in group:
        await env.apb.set_partition(agent.hart, 1)
    for agent in others:
        await env.apb.set_partition(agent.hart, 2)
    await set_masks(env, group, 0x000F)
    await set_masks(env, others, 0xFFF0)
    for slice_index in range(2):
        set_index = 77 + slice_index
        fills = [env.line(slice_index, set_index, 7700 + k) for k in range(5)]
        strangers = [env.line(slice_index, set_index, 7800 + k) for k in range(13)]
        env.preload(fills + strangers)

        # Four fills take ways 0 to 3; all but the first keep their CompAck back
        ack_gates = [gate_from_hart(env, agent.hart, flits.RSPI, flits.COMP_ACK) for agent in group[1:4]]
        first = group[0].op_store(fills[0])
        held = [agent.op_load(line) for agent, line in zip(group[1:4], fills[1:4])]
        await env.sched.cycles(60)

        # A fifth miss of the partition has no way left and other partitions' ways are free
        waiting = group[4].op_load(fills[4])
        await env.done(first)
        await env.done(waiting, limit=5000)
        if waiting.finished - first.finished < config.memory.rd_lat:
            raise AssertionError(f"the fifth miss finished {waiting.finished - first.finished} cycles after the "
                                 f"first fill, sooner than a memory read takes, so it did not wait for a release")
        if group[0].state(fills[0]) != "I":
            raise AssertionError("the fifth miss did not take the way released by the first fill")
        if not all(txn.done.is_set() for txn in held):
            raise AssertionError("the held fills did not complete")
        for gate in ack_gates:
            gate.release()
        await env.drain()

        # Twelve misses of the other partition fill ways 4 to 15 and evict nothing
        before = sum(count for key, count in env.model.coverage.items() if key[0] == "eviction")
        await env.done([others[k % 3].op_load(line) for k, line in enumerate(strangers[:12])])
        await env.drain()
        after = sum(count for key, count in env.model.coverage.items() if key[0] == "eviction")
        kept = [agent.state(line) for agent, line in zip(group[1:5], fills[1:5])]
        if after != before or "I" in kept:
            raise AssertionError(f"the other partition's fills evicted {after - before} lines (partition 1 copies "
                                 f"{kept}), so a way outside mask 0x000F was taken")

        # One more misses and must evict a line of its own ways
        await env.done(others[0].op_load(strangers[12]))
        await env.drain()
        kept = [agent.state(line) for agent, line in zip(group[1:5], fills[1:5])]
        lost = [line for k, line in enumerate(strangers[:12]) if others[k % 3].state(line) == "I"]
        if "I" in kept or len(lost) != 1:
            raise AssertionError(f"the thirteenth fill of mask 0xFFF0 evicted {len(lost)} of its own lines and left "
                                 f"partition 1 copies {kept}")
    await env.finish()


@cocotb.test()
async def test_owned_victim_burst(dut):
    """A burst of one-way misses whose victims are E lines of other harts, far more than the writeback buffer holds"""
    env = await start(dut, "owned_victim_burst", directed_config(40))
    harts = env.agents()
    await set_masks(env, harts, 0x0001)
    for dirty in (False, True):
        owned = [env.line(k % 2, k // 2, 4100 + int(dirty)) for k in range(256)]
        newcomers = [env.line(k % 2, k // 2, 4200 + int(dirty)) for k in range(256)]
        env.preload(owned + newcomers)

        # Every set of both slices holds an E line in way 0, written in the second pass
        owners = [harts[k % len(harts)] for k in range(len(owned))]
        if dirty:
            await env.done([agent.op_store(line) for agent, line in zip(owners, owned)], limit=20_000)
        else:
            await env.done([agent.op_load(line) for agent, line in zip(owners, owned)], limit=20_000)
        await env.drain()

        # Misses from the next hart over evict all of them at once
        burst = [harts[(k + 1) % len(harts)].op_load(line) for k, line in enumerate(newcomers)]
        await env.done(burst, limit=20_000)
        await env.drain()
        kept = sum(agent.state(line) != "I" for agent, line in zip(owners, owned))
        if kept:
            raise AssertionError(f"{kept} owners still hold lines that one-way misses must have evicted")
    await env.finish()


def entries_holding(env, line):
    """AWIDs of the writeback buffer entries whose last write was of the line"""
    state = env.model.slices[env.amap.slice_of(line)]
    return {awid for awid, held in state.buffer.items() if held == line}


async def evict_in_burst(env, states, harts, line, newcomer, filler, count, set_index, tag, reader=None,
                         read_after=None):
    """Evict the line dirty through a fill of the newcomer, beside count other dirty evictions sent at once,
    and let the reader read the line a number of cycles after the fill is sent"""
    slice_index = env.amap.slice_of(line)
    pairs = [(env.line(slice_index, set_index + k, tag + k), env.line(slice_index, set_index + k, tag + 50 + k))
             for k in range(count)]
    env.preload([newcomer] + [value for pair in pairs for value in pair])
    for victim, _ in pairs:
        await states.make(victim, "M{}", harts)
    fills = [harts[1 + k].op_load(other) for k, (_, other) in enumerate(pairs)]
    fills.append(filler.op_load(newcomer))
    read = None
    if read_after is not None:
        await env.sched.cycles(read_after)
        read = reader.op_load(line)
    await env.done(fills)
    await env.drain()
    return read


@cocotb.test()
async def test_evict_twice_forward(dut):
    """A line evicted dirty twice, with both buffer entries still holding it, reads back with its newest data"""
    env = await start(dut, "evict_twice_forward", directed_config(TWICE_SEED))
    states = States(env)
    harts = env.agents()
    await set_masks(env, harts, 0x0001)
    owner, filler, reader = harts[0], harts[5], harts[6]
    reached = collections.Counter()

    for round_index, (first_burst, second_burst, read_after, hold) in enumerate(TWICE_ROUNDS):
        slice_index = round_index % 2
        set_index = 40 + round_index
        line = env.line(slice_index, set_index, 3000 + round_index)
        newcomers = [env.line(slice_index, set_index, 3100 + k * 100 + round_index) for k in range(2)]
        env.preload([line])
        await env.drain()
        reads = reads_of(env, line)
        memory = env.memories[slice_index]

        # Read, write and evict the line dirty
        await env.done(owner.op_read_unique(line, store=True))
        await env.done(owner.op_evict(line))
        memory.hold_write_responses(hold)
        await evict_in_burst(env, states, harts, line, newcomers[0], filler, first_burst, 100 + 10 * round_index,
                             5000 + 100 * round_index)
        older = entries_holding(env, line)

        # Read it again, write it and evict it dirty again
        await env.done(owner.op_read_unique(line, store=True))
        newest = owner.data[line]
        await env.done(owner.op_evict(line))
        before = reads_of(env, line)
        txn = await evict_in_burst(env, states, harts, line, newcomers[1], filler, second_burst,
                                   170 + 10 * round_index, 5050 + 100 * round_index, reader, read_after)

        # Read it back, which must give the second write's data, then let the held responses go
        if txn is None:
            txn = await env.done(reader.op_load(line))
        memory.hold_write_responses(False)
        await env.drain()
        holding = entries_holding(env, line)
        kept = older & holding
        fresh = holding - older
        request = env.model.txns[(slice_index, reader.hart, txn.txn)]
        from_buffer = reads_of(env, line) == before and "miss" in (request.branch or "")
        timing = "once all was quiet" if read_after is None else f"{read_after} cycles after the fill"
        if hold:
            timing += " with the first write's response held"
        env.log.info(f"round {round_index}: bursts of {first_burst} and {second_burst}, read {timing} "
                     f"({request.branch}), first write in entries "
                     f"{sorted(older)}, entries {sorted(kept)} still hold it beside the newest {sorted(fresh)}, "
                     f"read back from {'the writeback buffer' if from_buffer else 'memory'}, "
                     f"{reads_of(env, line) - reads} AXI reads of the line in the round")
        received = flits.join_beats(txn.beats[0].data, txn.beats[1].data)
        if txn.err or received != newest:
            raise AssertionError(f"round {round_index}: the read of line {line:#x} got error flags "
                                 f"{tuple(txn.beats[beat].err for beat in range(2))} and data that is not the "
                                 f"second write's")
        if kept and fresh and from_buffer:
            reached["newer entry higher" if min(fresh) > max(kept) else "newer entry lower"] += 1
        await env.done(reader.op_evict(line))

    # At least one round must have left two entries holding the line when it was read from the buffer
    env.log.info(f"rounds that read the line from the buffer with an older entry still holding it: {dict(reached)}")
    if not reached:
        raise AssertionError("no round left an older buffer entry holding the line at the read, so the case "
                             "was not reached")
    await env.finish()


def reads_of(env, line):
    rec = env.model.lines.get(line)
    return rec.reads if rec is not None else 0


@cocotb.test()
async def test_pending_write_table_full(dut):
    """Dirty victims with their write responses held until every pending-write record is taken"""
    config = directed_config(41)
    config.memory = MemoryConfig(rd_lat=72, wr_lat=72, backpressure="reorder")
    env = await start(dut, "pending_write_table_full", config)
    harts = env.agents()
    narrow, side = harts[:6], harts[6:]
    await set_masks(env, narrow, 0x0001)
    await set_masks(env, side, 0x0002)
    records = 32
    for slice_index in range(2):
        memory = env.memories[slice_index]
        count = records + 8
        sets = [20 + 100 * slice_index + k for k in range(count)]
        dirty = [env.line(slice_index, s, 4600) for s in sets]
        newcomers = [env.line(slice_index, s, 4700) for s in sets]
        spare = env.line(slice_index, sets[0], 4800)
        cleaned = env.line(slice_index, sets[-1] + 1, 4900)
        env.preload(dirty + newcomers + [spare, cleaned])

        # Every set holds an M{} line in way 0
        owners = [narrow[k % len(narrow)] for k in range(count)]
        await env.done([agent.op_store(line) for agent, line in zip(owners, dirty)])
        await env.done([agent.op_evict(line) for agent, line in zip(owners, dirty)])

        # And one more M{} line, in a set of its own, for a clean to write
        await env.done(side[1].op_store(cleaned))
        await env.done(side[1].op_evict(cleaned))
        await env.drain()
        writes_before = {line: env.model.regs.write_count[line] for line in dirty}

        # One-way misses evict them all while no write response comes back
        memory.hold_write_responses()
        env.log.info(f"slice {slice_index}: {count} misses with dirty victims, write responses held")
        fillers = [narrow[(k + 1) % len(narrow)] for k in range(count)]
        misses = [agent.op_load(line) for agent, line in zip(fillers, newcomers)]
        state = env.model.slices[slice_index]
        await env.wait_for(lambda: state.open_writes >= records, limit=5000)
        await env.sched.cycles(1500)
        finished = sum(txn.done.is_set() for txn in misses)
        env.log.info(f"slice {slice_index}: {state.open_writes} writes outstanding, {finished} misses served")
        if state.open_writes != records or finished != records:
            raise AssertionError(f"with every write response held, slice {slice_index} has {state.open_writes} "
                                 f"writes outstanding and served {finished} of {count} misses, expected "
                                 f"{records} of each")

        # Requests that need no write still go on: a miss into a free way and a hit
        free_miss = await env.done(side[0].op_load(spare), limit=2000)
        hit = await env.done(side[1].op_load(spare), limit=2000)
        if free_miss.err or hit.err:
            raise AssertionError("a request that needs no write failed while the records were full")

        # A clean needs a record for its write, so it waits too
        clean = narrow[0].op_clean_shared(cleaned)
        await env.sched.cycles(300)
        if clean.done.is_set() or state.open_writes != records:
            raise AssertionError(f"a CleanShared of a dirty line completed or wrote while every record was in use "
                                 f"({state.open_writes} writes outstanding)")

        # A read of a victim whose write waits for its response gets the victim's data
        held_victim = next(line for line, txn in zip(dirty, misses) if txn.done.is_set())
        reread = side[0].op_load(held_victim)
        await env.sched.cycles(300)
        env.log.info(f"slice {slice_index}: read of a victim with a held write "
                     f"{'done' if reread.done.is_set() else 'waiting'}")

        # Let the responses flow; every waiting miss goes on, and each victim is written exactly once
        memory.hold_write_responses(False)
        await env.done(misses + [reread, clean], limit=5000)
        await env.drain()
        if state.open_writes:
            raise AssertionError(f"slice {slice_index} still has {state.open_writes} writes outstanding")
        repeated = [line for line in dirty if env.model.regs.write_count[line] != writes_before[line] + 1]
        if repeated:
            raise AssertionError(f"{len(repeated)} victims were not written exactly once, "
                                 f"for example line {repeated[0]:#x}")

        # Every victim reads back with its latest data
        await env.done([side[k % len(side)].op_load(line) for k, line in enumerate(dirty) if line != held_victim])
        await env.drain()
    await env.finish()


class DatInDepth:
    """Largest count of DAT in flits that a slice took and had not yet returned the credit of

    The slice returns a DAT in credit as it consumes the flit, so this bounds from above the flits
    waiting in its DAT in buffer, one cycle of credit return included.
    """

    def __init__(self, env, slice_index):
        self.env = env
        self.channel = env.mesh.links[slice_index].inbound[flits.DATI]
        self.largest = 0
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await self.env.sched.cycles(1)
            held = P.DAT_BUF_DEPTH - self.channel.credits
            self.largest = max(self.largest, held)

    def stop(self):
        self.task.cancel()
        return self.largest


@cocotb.test()
async def test_dat_in_burst(dut):
    """Bursts of WriteData and SnpRespData reach one slice back to back while it fills and serves hits

    The mesh parks the data flits, then sends them one a cycle, so the slice's DAT in buffer fills
    whenever the slice takes them more slowly than that. The test logs the most flits that the slice
    held without a credit returned in each round, and the model checks every line.
    """
    config = directed_config(BURST_SEED)
    config.mesh = MeshConfig(latency=(1, 1), stall_chance=0.0, credit_delay=(0, 0))
    config.hart = HartConfig(delay=(0, 0), capacity=64, max_outstanding=8, stash_accept=1.0)
    config.memory = MemoryConfig(rd_lat=8, wr_lat=8, backpressure="none")
    env = await start(dut, "dat_in_burst", config)
    harts = env.agents()
    slice_index = 0
    per_hart = 2
    seen = {}

    def hold_dat_in(op):
        return env.mesh.hold(lambda kind, msg, src, dst: kind == flits.DATI and msg.op == op
                             and dst == ("slice", slice_index), f"DAT in {op}")

    for round_index, busy in enumerate(("alone", "hits", "fills", "held hits", "held fills")):
        base = 50 * round_index
        owned = [[env.line(slice_index, base + per_hart * h + k, 5000 + round_index) for k in range(per_hart)]
                 for h in range(len(harts))]
        shared = [env.line(slice_index, base + 20 + k, 5100 + round_index) for k in range(len(harts))]
        missing = [env.line(slice_index, base + 30 + k, 5200 + round_index) for k in range(len(harts))]
        env.preload([line for lines in owned for line in lines] + shared + missing)
        await env.done([agent.op_store(line) for agent, lines in zip(harts, owned) for line in lines])
        await env.done([agent.op_load(line) for agent, line in zip(harts, shared)])
        await env.done([agent.op_evict(line) for agent, line in zip(harts, shared)])
        await env.drain()

        # Park the WriteData of a WriteBack of every dirty line
        gate = hold_dat_in(flits.WRITE_DATA)
        writebacks = [agent.op_evict(line) for agent, lines in zip(harts, owned) for line in lines]
        await gate.wait_parked(2 * len(writebacks))
        await env.sched.cycles(8)

        # Release them all, with reads that hit or fill in the same slice, and in the held rounds with
        # the slice's CompData parked in the mesh until it has no DAT out credit left
        depth = DatInDepth(env, slice_index)
        held = None
        if busy.startswith("held"):
            held = env.mesh.hold(lambda kind, msg, src, dst: kind == flits.DATO and src == ("slice", slice_index),
                                 "DAT out")
        if busy.endswith("hits"):
            reads = [harts[(k + 1) % len(harts)].op_load(line) for k, line in enumerate(shared)]
        elif busy.endswith("fills"):
            reads = [harts[(k + 1) % len(harts)].op_load(line) for k, line in enumerate(missing)]
        else:
            reads = []
        if held is not None:
            await held.wait_parked(8)
            await env.sched.cycles(20)
        await env.sched.cycles(2 if reads else 0)
        gate.release()
        if held is not None:
            await env.sched.cycles(100)
            held.release()
        await env.done(writebacks + reads)
        await env.drain()
        seen[f"WriteData, {busy}"] = depth.stop()

    # Snoop a dirty line of every hart at once through reads of the others
    base = 200
    owned = [env.line(slice_index, base + k, 5300) for k in range(len(harts))]
    env.preload(owned)
    await env.done([agent.op_store(line) for agent, line in zip(harts, owned)])
    await env.drain()
    gate = hold_dat_in(flits.SNP_RESP_DATA)
    reads = [harts[(k + 1) % len(harts)].op_load(line) for k, line in enumerate(owned)]
    await gate.wait_parked(2 * len(reads))
    await env.sched.cycles(8)
    depth = DatInDepth(env, slice_index)
    gate.release()
    await env.done(reads)
    await env.drain()
    seen["SnpRespData"] = depth.stop()

    # Clean dirty lines while the writeback buffer is full of writes without a response
    memory = env.memories[slice_index]
    first = [env.line(slice_index, 210 + k, 5400) for k in range(16)]
    second = [env.line(slice_index, 230 + k, 5400) for k in range(16)]
    env.preload(first + second)
    await env.done([harts[k % 8].op_store(line) for k, line in enumerate(first + second)])
    await env.drain()
    memory.hold_write_responses()
    cleans = [harts[(k + 1) % 8].op_clean_shared(line) for k, line in enumerate(first)]
    await env.sched.cycles(300)
    gate = hold_dat_in(flits.SNP_RESP_DATA)
    cleans2 = [harts[(k + 2) % 8].op_clean_invalid(line) for k, line in enumerate(second)]
    await env.sched.cycles(300)
    env.log.info(f"parked {gate.count} SnpRespData flits with write responses held")
    depth = DatInDepth(env, slice_index)
    gate.release()
    await env.sched.cycles(300)
    memory.hold_write_responses(False)
    await env.done(cleans + cleans2)
    await env.drain()
    seen["SnpRespData, buffer full"] = depth.stop()

    # Stash lines with the slice's snoops and CompData parked
    if env.stash_en:
        lines = [env.line(slice_index, 10 + k, 5500) for k in range(16)]
        env.preload(lines)
        gate = hold_dat_in(flits.WRITE_DATA)
        stashes = [harts[k % 8].op_stash(line, harts[(k + 1) % 8].hart) for k, line in enumerate(lines)]
        await gate.wait_parked(2 * len(stashes))
        await env.sched.cycles(8)
        held = env.mesh.hold(lambda kind, msg, src, dst: kind in (flits.DATO, flits.SNP)
                             and src == ("slice", slice_index), "SNP and DAT out")
        depth = DatInDepth(env, slice_index)
        gate.release()
        await env.sched.cycles(200)
        held.release()
        await env.done(stashes)
        await env.drain()
        seen["Stash WriteData, held"] = depth.stop()

    # Evict dirty victims through one-way misses while WriteBacks send their data
    await set_masks(env, harts, 0x0001)
    victims = [env.line(slice_index, 60 + k, 5600) for k in range(16)]
    newcomers = [env.line(slice_index, 60 + k, 5700) for k in range(16)]
    dirty = [env.line(slice_index, 100 + k, 5800) for k in range(8)]
    env.preload(victims + newcomers + dirty)
    await env.done([harts[k % 8].op_store(line) for k, line in enumerate(victims + dirty)])
    await env.drain()
    snoop_gate = hold_dat_in(flits.SNP_RESP_DATA)
    write_gate = hold_dat_in(flits.WRITE_DATA)
    fills = [harts[(k + 1) % 8].op_load(line) for k, line in enumerate(newcomers)]
    writebacks = [harts[k % 8].op_evict(line) for k, line in enumerate(dirty)]
    await env.sched.cycles(600)
    env.log.info(f"parked {snoop_gate.count} SnpRespData and {write_gate.count} WriteData flits")
    depth = DatInDepth(env, slice_index)
    snoop_gate.release()
    write_gate.release()
    await env.done(fills + writebacks)
    await env.drain()
    seen["victim SnpRespData and WriteData"] = depth.stop()

    env.log.info(f"largest DAT in flits unreturned at slice {slice_index}: {seen}")
    await env.finish()


WAIT_SEEDS = {row[0]: int(row[1]) for row in read_cases("write_waits.txt")}

# Cycles within which a read of a line with no write pending must complete while other lines' cleans wait
# for slow writes: the specification's 16 cycles from decode to AR (Waits for writes), the testbench's
# read latency of 72 cycles and the return of both beats, with room for the three reads sent together
# and the link's own cycles
READ_BESIDE_WAITS_BOUND = 300


def dato_busy(env, slice_index, start_values):
    values = env.counters()
    cycles = values["cycles"] - start_values["cycles"]
    return (values["dato"][slice_index] - start_values["dato"][slice_index]) / max(cycles, 1)


async def start_hits(env, agents, slice_index, count, tag):
    """Make count lines resident in the slice and have the agents read them over and over"""
    lines = [env.line(slice_index, index % 64, tag + index // 64) for index in range(count)]
    env.preload(lines)
    for first in range(0, count, 32):
        batch = lines[first:first + 32]
        await env.done([txn for txn in (agents[k % len(agents)].op_load(line) for k, line in enumerate(batch))
                        if txn is not None])
    for agent in agents:
        await env.done([txn for txn in (agent.op_evict(line) for line in list(agent.lines)) if txn is not None])
    await env.drain()
    traffic = HitTraffic(env, lines, 10 ** 9)
    for agent in agents:
        agent.start_traffic(traffic)


async def stop_hits(env, agents):
    for agent in agents:
        agent.stop_traffic()
    await env.drain()


def line_writes(env, line):
    rec = env.model.lines.get(line)
    return list(rec.axi_writes) if rec else []


def check_victim_write(env, line, value, what):
    written = [write.value for write in line_writes(env, line) if write.value is not None]
    if not written or written[-1] != value:
        seen = f"{written[-1] & 0xFFFF_FFFF:08x}.." if written else "no write"
        raise AssertionError(f"{what}: memory write of victim {line:#x} carries {seen}, expected "
                             f"{value & 0xFFFF_FFFF:08x}..")


def check_fill(txn, value, what):
    received = flits.join_beats(txn.beats[0].data, txn.beats[1].data)
    if txn.err or received != value:
        raise AssertionError(f"{what}: fill of line {txn.line:#x} carries {received & 0xFFFF_FFFF:08x}.. with "
                             f"error flags {tuple(txn.beats[beat].err for beat in range(2))}, expected "
                             f"{value & 0xFFFF_FFFF:08x}..")


@cocotb.test()
async def test_victim_behind_busy_read_path(dut):
    """A dirty victim's read-out waits behind hits from other harts on the data array's read path while the
    fill of its miss comes back early, from the writeback buffer and from memory with a short latency"""
    env = await start(dut, "victim_behind_busy_read_path", directed_config(WAIT_SEEDS["victim_busy_read_path"]))
    harts = env.agents()
    dirtier, mover, misser, hitters = harts[0], harts[1], harts[2], harts[3:]
    slice_index = 0
    memory = env.memories[slice_index]
    await env.done(dirtier.op_mask(0x0001))
    await env.done(mover.op_mask(0x0002))
    await env.done(misser.op_mask(0x0001))

    # Keep the read path busy with hits from five harts
    await start_hits(env, hitters, slice_index, 256, 7000)
    await env.sched.cycles(200)
    start_values = env.counters()
    from_buffer = 0

    # Fill from the writeback buffer, the miss sent at several gaps after the miss that evicts its line
    for round_index, gap in enumerate((None, 0, 2, 4, 6, 8, 12, 16, 24, 40)):
        set_index = 200 + round_index
        victim, line, other = (env.line(slice_index, set_index, 8000 + 100 * k + round_index) for k in range(3))
        env.preload([victim, line, other])
        await env.done(dirtier.op_read_unique(victim, store=True))
        victim_value = dirtier.data[victim]
        await env.done(dirtier.op_evict(victim))
        await env.done(mover.op_read_unique(line, store=True))
        line_value = mover.data[line]
        await env.done(mover.op_evict(line))
        reads = reads_of(env, line)

        # Evict the line dirty by the mover's miss, then miss it from the misser against the victim
        evicting = mover.op_load(other)
        if gap is None:
            await env.done(evicting)
        else:
            await env.sched.cycles(gap)
        fill = misser.op_load(line)
        await env.done([evicting, fill], limit=5000)
        await env.sched.cycles(300)
        buffered = reads_of(env, line) == reads
        from_buffer += buffered
        env.log.info(f"buffer round {round_index}: miss sent {'after' if gap is None else f'{gap} cycles after'} "
                     f"the evicting miss, line {line:#x} filled from "
                     f"{'the writeback buffer' if buffered else 'memory'}, victim {victim:#x}")
        check_fill(fill, line_value, f"buffer round {round_index}")
        check_victim_write(env, victim, victim_value, f"buffer round {round_index}")
        await env.done(misser.op_evict(line))
        await env.done(mover.op_evict(other))

    # Fill from memory with a short read latency
    early = 0
    for round_index, latency in enumerate((1, 2, 3, 4, 6, 8, 12, 16)):
        set_index = 220 + round_index
        victim, line = (env.line(slice_index, set_index, 8500 + 100 * k + round_index) for k in range(2))
        env.preload([victim, line])
        await env.done(dirtier.op_read_unique(victim, store=True))
        victim_value = dirtier.data[victim]
        await env.done(dirtier.op_evict(victim))
        reads = reads_of(env, line)
        memory.set_read_latency(latency)
        fill = await env.done(misser.op_load(line), limit=5000)
        await env.sched.cycles(300)
        memory.set_read_latency(env.config.memory.rd_lat)
        victim_aw = line_writes(env, victim)[-1].cycle if line_writes(env, victim) else None
        fill_ar = env.model.lines[line].read_cycles[-1] if reads_of(env, line) > reads else None
        early += fill_ar is not None and victim_aw is not None and fill_ar < victim_aw
        env.log.info(f"memory round {round_index}: read latency {latency}, line {line:#x}, "
                     f"{reads_of(env, line) - reads} AXI read(s) (AR at cycle {fill_ar}), victim {victim:#x} "
                     f"written from cycle {victim_aw}")
        if reads_of(env, line) != reads + 1:
            raise AssertionError(f"memory round {round_index}: line {line:#x} was read {reads_of(env, line) - reads} "
                                 f"times from memory, expected once")
        check_fill(fill, env.initial_memory(line), f"memory round {round_index}")
        check_victim_write(env, victim, victim_value, f"memory round {round_index}")
        await env.done(misser.op_evict(line))

    # Check that the hits kept the read path busy
    busy = dato_busy(env, slice_index, start_values)
    await stop_hits(env, hitters)
    env.log.info(f"DAT out busy {100 * busy:.1f}% of cycles over the rounds, {from_buffer} of 10 buffer rounds "
                 f"filled from the writeback buffer, {early} of 8 memory rounds with the fill's AR ahead of the "
                 f"victim's AW")
    if busy < 0.7:
        raise AssertionError(f"the hits kept DAT out busy only {100 * busy:.1f}% of cycles, so the read path "
                             f"was not saturated")
    if not from_buffer:
        raise AssertionError("no buffer round was filled from the writeback buffer, so that case was not reached")
    await env.finish()


async def make_written(env, agent, lines):
    """Dirty each line in the agent and write it back, leaving it M{}"""
    await env.done([agent.op_read_unique(line, store=True) for line in lines])
    await env.done([agent.op_evict(line) for line in lines])


@cocotb.test()
async def test_read_beside_slow_write_waits(dut):
    """Reads of lines with no write pending complete within a bound while cleans of nine other lines wait for
    writes whose responses take thousands of cycles"""
    latency = 8000
    # Allow the hang watchdog four write latencies, so that a stalled read reaches the bound check below
    config = directed_config(WAIT_SEEDS["read_beside_waits"], hang_cycles=4 * latency,
                             memory=MemoryConfig(wr_lat=latency, backpressure="none"))
    env = await start(dut, "read_beside_slow_write_waits", config)
    harts = env.agents()
    await set_masks(env, harts, 0x0001)
    slice_index = 0
    lines = [env.line(slice_index, 60 + k, 5300 + k) for k in range(9)]
    others = [env.line(slice_index, 60 + k, 5350 + k) for k in range(9)]
    env.preload(lines + others)

    # Place a resident clean line and a dirty victim for the reads
    empty_line = env.line(slice_index, 90, 5400)
    victim = env.line(slice_index, 91, 5401)
    dirty_miss = env.line(slice_index, 91, 5402)
    resident = env.line(slice_index, 92, 5403)
    env.preload([empty_line, victim, dirty_miss, resident])
    await env.done(harts[6].op_load(resident))
    await env.done(harts[6].op_evict(resident))
    await make_written(env, harts[7], [victim])

    # Evict nine dirty lines, so nine writes wait for their responses
    await make_written(env, harts[0], lines)
    await env.done([harts[5].op_load(other) for other in others])
    state = env.model.slices[slice_index]
    await env.wait_for(lambda: state.open_writes >= len(lines), limit=2000)

    # Dirty each line again and clean it, so its second write and the clean wait behind the first
    await make_written(env, harts[0], lines)
    cleans = [harts[1 + k % 3].op_clean_invalid(line) for k, line in enumerate(lines)]
    await env.sched.cycles(400)
    if any(txn.done.is_set() for txn in cleans):
        raise AssertionError("a CleanInvalid completed before the writes of its line were answered")
    env.log.info(f"{state.open_writes} writes outstanding and {len(cleans)} CleanInvalids waiting at cycle "
                 f"{env.sched.now()}")

    # Send a miss into an empty way, a miss with a dirty victim and a hit together
    sent = env.sched.now()
    reads = (("miss into an empty way", harts[4].op_load(empty_line)),
             ("miss with a dirty victim", harts[4].op_load(dirty_miss)),
             ("hit", harts[6].op_load(resident)))
    failures = []
    for name, txn in reads:
        await env.done(txn, limit=4 * latency)
        took = txn.finished - sent
        waiting = sum(1 for clean in cleans if clean.finished is None or clean.finished > txn.finished)
        env.log.info(f"{name} of line {txn.line:#x} completed in {took} cycles (bound "
                     f"{READ_BESIDE_WAITS_BOUND}), with {waiting} CleanInvalids still waiting")
        if took > READ_BESIDE_WAITS_BOUND:
            failures.append(f"{name} of line {txn.line:#x} took {took} cycles")

    # Let every clean end after its second write
    await env.done(cleans, limit=4 * latency)
    await env.drain()
    if failures:
        raise AssertionError(f"reads beside {len(lines)} waiting cleans exceeded {READ_BESIDE_WAITS_BOUND} "
                             f"cycles: {'; '.join(failures)}")
    await env.finish()


# Cycles after the read's decode that the B responses of the sweep must cover, each at least once
LOOKUP_WINDOW = range(0, 20)


@cocotb.test()
async def test_write_response_beside_read_lookup(dut):
    """The B response of a line's eviction write comes one cycle later in each round, from before a read of the
    line is decoded to past the start of its wait. The read's AR must follow the B, and its data must be the
    written data"""
    config = directed_config(WAIT_SEEDS["b_against_lookup"], memory=MemoryConfig(backpressure="none"))
    config.mesh = MeshConfig(latency=(1, 1), stall_chance=0.0, credit_delay=(0, 0), first_credit_delay=(1, 1))
    config.hart = HartConfig(delay=(0, 0), capacity=64, max_outstanding=8, stash_accept=1.0)
    env = await start(dut, "write_response_beside_read_lookup", config)
    states = States(env)
    harts = env.agents()
    await set_masks(env, harts, 0x0001)
    filler, churner, churn_filler, reader = harts[5], harts[2], harts[3], harts[6]
    slice_index = 0
    memory = env.memories[slice_index]

    # Pairs of lines in sixteen other sets, one of each dirtied and evicted by a fill of the other in every
    # round. Their writes take the line's buffer entry, so the read cannot be filled from it. They are
    # victims rather than cleans, so that no clean waits for a write beside the read.
    churn = [[env.line(slice_index, 100 + k, 6000 + k), env.line(slice_index, 100 + k, 6050 + k)]
             for k in range(16)]
    env.preload([line for pair in churn for line in pair])
    distances = set()

    for delay in range(26):
        line = env.line(slice_index, 130 + delay, 6100 + delay)
        other = env.line(slice_index, 130 + delay, 6200 + delay)
        env.preload([line, other])
        await states.make(line, "M{}", harts)
        value = env.model.value_of(line)

        # Evict the line dirty with its write response held
        memory.hold_write_responses()
        await env.done(filler.op_load(other))
        await env.wait_for(lambda: any(write.value is not None and not write.done
                                       for write in line_writes(env, line)), limit=2000)
        write = line_writes(env, line)[-1]

        # Evict sixteen other lines dirty, so the line's entry is taken again
        dirtied = [pair[delay % 2] for pair in churn]
        await make_written(env, churner, dirtied)
        await env.done([churn_filler.op_load(pair[1 - delay % 2]) for pair in churn])
        await env.wait_for(lambda: all(any(item.value is not None for item in line_writes(env, churned)
                                           if item.cycle > write.cycle) for churned in dirtied), limit=3000)
        if env.model.buffered(line):
            raise AssertionError(f"round {delay}: the buffer entry of line {line:#x} was not taken by the "
                                 f"sixteen later writes")

        # Send the read and let the B response go the chosen number of cycles later
        read = reader.op_load(line)
        await env.sched.cycles(delay)
        memory.hold_write_responses(False)
        await env.done(read, limit=3000)
        await env.drain()

        # Check that the read's own AR follows the B response of the write
        request = env.model.txns[(slice_index, reader.hart, read.txn)]
        ars = [cycle for cycle in env.model.lines[line].read_cycles if cycle >= request.arrival]
        distance = write.done_at - request.decode
        distances.add(distance)
        env.log.info(f"round {delay}: read of line {line:#x} decoded at cycle {request.decode}, B at "
                     f"{write.done_at} (decode {distance:+d}), AR at {ars} ({request.branch})")
        if len(ars) != 1:
            raise AssertionError(f"round {delay}: the read of line {line:#x} made {len(ars)} AXI reads, "
                                 f"expected one")
        if ars[0] <= write.done_at:
            raise AssertionError(f"round {delay}: the AR of line {line:#x} at cycle {ars[0]} does not follow "
                                 f"the B response of its write at cycle {write.done_at}")
        check_fill(read, value, f"round {delay}")
        await env.done(reader.op_evict(line))

    # Check that the sweep put a B response in every cycle of the window
    missing = [distance for distance in LOOKUP_WINDOW if distance not in distances]
    env.log.info(f"B responses came {min(distances):+d} to {max(distances):+d} cycles from the read's decode")
    if missing:
        raise AssertionError(f"no B response came {missing} cycles after the read's decode")
    await env.finish()


@cocotb.test()
async def test_clean_behind_two_writes(dut):
    """A CleanInvalid of a line with an eviction write outstanding and a second one waiting behind it
    completes only after the second write's response"""
    latency = 600
    config = directed_config(WAIT_SEEDS["clean_two_writes"], memory=MemoryConfig(wr_lat=latency,
                                                                                 backpressure="reorder"))
    env = await start(dut, "clean_behind_two_writes", config)
    states = States(env)
    harts = env.agents()
    await set_masks(env, harts, 0x0001)
    owner, filler, cleaner = harts[0], harts[5], harts[3]
    reached = 0
    for index in range(4):
        slice_index = index % 2
        line = env.line(slice_index, 160 + index, 6300 + index)
        fills = [env.line(slice_index, 160 + index, 6400 + 100 * k + index) for k in range(2)]
        env.preload([line] + fills)

        # Evict the line dirty, read it back, dirty it and evict it again
        await states.make(line, "M{}", harts)
        await env.done(filler.op_load(fills[0]))
        await env.done(owner.op_read_unique(line, store=True))
        await env.done(owner.op_evict(line))
        await env.done(filler.op_load(fills[1]))
        newest = env.model.value_of(line)

        # Clean it while both writes are outstanding
        clean = cleaner.op_clean_invalid(line)
        await env.done(clean, limit=4 * latency)
        await env.drain()
        writes = line_writes(env, line)
        request = env.model.txns[(slice_index, cleaner.hart, clean.txn)]
        env.log.info(f"round {index}: clean of line {line:#x} arrived at cycle {request.arrival}, writes issued at "
                     f"{[write.cycle for write in writes]} and answered at {[write.done_at for write in writes]}, "
                     f"Comp at cycle {request.comp_seen}")
        if len(writes) < 2 or writes[-1].value != newest:
            raise AssertionError(f"round {index}: the last write of line {line:#x} is not the second eviction's")

        # Count the round when the first write was still outstanding at the clean's arrival
        if writes[-2].done_at > request.arrival:
            reached += 1
        if request.comp_seen is None or request.comp_seen <= writes[-1].done_at:
            raise AssertionError(f"round {index}: the CleanInvalid's Comp at cycle {request.comp_seen} does not "
                                 f"follow the response of the younger write at {writes[-1].done_at}")
        await env.done(filler.op_evict(fills[1]))
    if not reached:
        raise AssertionError("no round had two writes of the line pending when the clean was sent")
    await env.finish()
