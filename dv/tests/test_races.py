# Requests and snoops that meet on one line

import os
import sys

import cocotb

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from tb import flits  # noqa: E402
from tb.forge import SliceOut, send_unawaited  # noqa: E402
from tb.hart import E, I, M, HartConfig  # noqa: E402
from tb.mesh import MeshConfig  # noqa: E402
from tb.model import REQUEST_TRACKERS  # noqa: E402
from tb.reg_access import expect_empty_log  # noqa: E402
from tb.scenario import (States, arrived, covered, directed_config, gate_from_hart, gate_req,  # noqa: E402
                         gate_to_hart, read_cases, start)

UNAWAITED_SEEDS = {row[0]: int(row[1]) for row in read_cases("unawaited_answers.txt")}

# Cycles that the ReadUnique waits while the reader's own CompAck is held
ACK_HOLD = 300


def lines(env, first_tag, count, slice_index=0, set_index=9):
    return [env.line(slice_index, set_index, first_tag + k) for k in range(count)]


def need(env, key, what):
    if covered(env, *key) == 0:
        raise AssertionError(f"{what} did not happen (model row {key})")


@cocotb.test()
async def test_fwd_writeback_cross(dut):
    """WriteBack from the owner crossing SnpSharedFwd and SnpUniqueFwd, in both arrival orders"""
    env = await start(dut, "fwd_writeback_cross", directed_config(21))
    states = States(env)
    harts = env.agents()
    owner, reader = harts[0], harts[3]
    tag = 200
    for unique in (False, True):
        read = reader.op_read_unique if unique else reader.op_load
        name = "ReadUnique" if unique else "ReadShared"

        # Read first: the snoop reaches the owner after its WriteBack left
        tag += 1
        line = env.line(tag % 2, 20, tag)
        env.log.info(f"{name} first, then WriteBack, line {line:#x}")
        await states.make(line, "E{B}dirty", harts)
        gate = gate_to_hart(env, owner.hart, flits.SNP)
        read_txn = read(line)
        await gate.wait_parked(1)
        wb_txn = owner.op_evict(line)
        await arrived(env, owner.hart, flits.WRITE_BACK, line)
        gate.release()
        await env.done([read_txn, wb_txn])
        await env.drain()
        snoop = "SnpUniqueFwd" if unique else "SnpSharedFwd"
        branch = "forwarded" if unique else "forwarded from the writeback buffer"
        need(env, (snoop, branch), f"{snoop} answered from the writeback buffer")
        need(env, ("WriteBack", "E{B}" if unique else "O{X}", "stale"), "the stale WriteBack")

        # WriteBack first: the read arrives while the WriteData is held back
        tag += 1
        line = env.line(tag % 2, 21, tag)
        env.log.info(f"WriteBack first, then {name}, line {line:#x}")
        await states.make(line, "E{B}dirty", harts)
        gate = gate_from_hart(env, owner.hart, flits.DATI)
        wb_txn = owner.op_evict(line)
        await gate.wait_parked(1)
        read_txn = read(line)
        await arrived(env, reader.hart, flits.RD_UNIQUE if unique else flits.RD_SHARED, line)
        gate.release()
        await env.done([read_txn, wb_txn])
        await env.drain()
        need(env, ("WriteBack", "E{R}", "pull"), "the WriteBack with DataPull")
        need(env, (name, "M", "hit"), f"{name} served from M{{}}")
    await env.finish()


@cocotb.test()
async def test_evictclean_cross(dut):
    """EvictClean from the owner and a read of its E line, in both orders"""
    env = await start(dut, "evictclean_cross", directed_config(22))
    states = States(env)
    harts = env.agents()
    owner, reader = harts[0], harts[3]
    line = env.line(0, 30, 301)
    await states.make(line, "E{B}", harts)
    evict = owner.op_evict(line)
    await arrived(env, owner.hart, flits.EVICT_CLEAN, line)
    await env.done([evict, reader.op_load(line)])
    need(env, ("ReadShared", "S{}"), "a read of S{} after the EvictClean")

    line = env.line(1, 30, 302)
    await states.make(line, "E{B}", harts)
    gate = gate_to_hart(env, owner.hart, flits.SNP)
    read_txn = reader.op_load(line)
    await gate.wait_parked(1)
    evict = owner.op_evict(line)
    await arrived(env, owner.hart, flits.EVICT_CLEAN, line)
    gate.release()
    await env.done([read_txn, evict])
    await env.drain()
    need(env, ("SnpSharedFwd", "owner had no copy"), "SnpSharedFwd answered without a copy")
    need(env, ("EvictClean", "E{B}", "stale"), "the stale EvictClean")
    await env.finish()


@cocotb.test()
async def test_upgrade_lost_copy(dut):
    """CleanUnique from a sharer that was invalidated on the way is served as ReadUnique"""
    env = await start(dut, "upgrade_lost_copy", directed_config(23))
    states = States(env)
    harts = env.agents()
    a, c, d = harts[0], harts[1], harts[3]

    # C first: A loses its copy, D's read is forwarded by C, then A's upgrade needs data
    line = env.line(0, 40, 401)
    await states.make(line, "S{X}", harts)
    gate = gate_req(env, a.hart, flits.CLEAN_UNIQUE)
    upgrade_a = a.op_upgrade(line, store=True)
    await gate.wait_parked(1)
    await env.done(c.op_upgrade(line, store=True))
    await env.done(d.op_load(line))
    gate.release()
    await env.done(upgrade_a)
    await env.drain()
    need(env, ("CleanUnique", "O{X}", "as ReadUnique, hit"), "the upgrade served as ReadUnique on O{C,D}")

    # A first: A gets Comp E, and C's upgrade becomes a ReadUnique forwarded by A
    line = env.line(1, 40, 402)
    await states.make(line, "S{X}", harts)
    gate = gate_req(env, c.hart, flits.CLEAN_UNIQUE)
    upgrade_c = c.op_upgrade(line, store=True)
    await gate.wait_parked(1)
    await env.done(a.op_upgrade(line, store=True))
    gate.release()
    await env.done(upgrade_c)
    await env.drain()
    need(env, ("CleanUnique", "E{B}", "forward"), "the later upgrade served as ReadUnique forwarded by A")
    await env.finish()


@cocotb.test()
async def test_writeback_cross_snoop(dut):
    """A WriteBack in flight crosses SnpInvalid, SnpClean, SnpMakeInvalid and SnpUniqueFwd"""
    env = await start(dut, "writeback_cross_snoop", directed_config(24))
    states = States(env)
    harts = env.agents()
    owner, other = harts[0], harts[3]
    cases = (
        ("CleanInvalid", other.op_clean_invalid, ("CleanInvalid snoop", "SnpRespData(I, dirty)")),
        ("CleanShared", other.op_clean_shared, ("CleanShared on E{B}", "SnpRespData(I, dirty)")),
        ("MakeInvalid", other.op_make_invalid, ("MakeInvalid", "E{B}", "discard")),
        ("ReadUnique", other.op_read_unique, ("SnpUniqueFwd", "forwarded")),
    )
    for index, (name, request, row) in enumerate(cases):
        line = env.line(index % 2, 50 + index, 500 + index)
        env.log.info(f"WriteBack crossing the snoop of {name}, line {line:#x}")
        await states.make(line, "E{B}dirty", harts)
        gate = gate_req(env, owner.hart, flits.WRITE_BACK)
        wb_txn = owner.op_evict(line)
        await gate.wait_parked(1)
        await env.done(request(line))
        gate.release()
        await env.done(wb_txn)
        await env.drain()
        need(env, row, f"the snoop of {name} answered from the writeback buffer")
    if covered(env, "WriteBack", "I", "stale") + covered(env, "WriteBack", "S{}", "stale") + \
            covered(env, "WriteBack", "E{B}", "stale") < 3:
        raise AssertionError("the crossed WriteBacks were not all stale")
    await env.finish()


@cocotb.test()
async def test_evictclean_cross_snoop(dut):
    """An EvictClean in flight crosses the invalidation of a ReadUnique"""
    env = await start(dut, "evictclean_cross_snoop", directed_config(25))
    states = States(env)
    harts = env.agents()
    a, other = harts[0], harts[3]
    line = env.line(1, 60, 601)
    await states.make(line, "S{X}", harts)
    gate = gate_req(env, a.hart, flits.EVICT_CLEAN)
    evict = a.op_evict(line)
    await gate.wait_parked(1)
    await env.done(other.op_read_unique(line))
    gate.release()
    await env.done(evict)
    await env.drain()
    need(env, ("EvictClean", "E{B}", "stale"), "the stale EvictClean")
    await env.finish()


@cocotb.test()
async def test_s4_held_line(dut):
    """An EvictClean for a line held by a read waits until that read's CompAck"""
    env = await start(dut, "s4_held_line", directed_config(26))
    states = States(env)
    harts = env.agents()
    a, reader = harts[0], harts[3]
    line = env.line(0, 70, 701)
    await states.make(line, "S{X}", harts)
    gate = gate_from_hart(env, reader.hart, flits.RSPI, flits.COMP_ACK)
    await env.done(reader.op_load(line))
    await gate.wait_parked(1)
    evict = a.op_evict(line)
    await arrived(env, a.hart, flits.EVICT_CLEAN, line)
    await env.sched.cycles(300)
    if evict.done.is_set():
        raise AssertionError("the EvictClean completed while a read held its line")
    released = env.sched.now()
    gate.release()
    await env.done(evict)
    if evict.finished <= released:
        raise AssertionError("the EvictClean completed before the held CompAck was released")

    # A Stash to T served while T's EvictClean of the line is still on its way
    if env.stash_en:
        producer, target = harts[4], harts[0]
        line = env.line(1, 71, 711)
        await states.make(line, "S{X}", harts)
        gate = gate_req(env, target.hart, flits.EVICT_CLEAN)
        evict = target.op_evict(line)
        await gate.wait_parked(1)
        await env.done(producer.op_stash(line, target.hart))
        await env.sched.cycles(200)
        gate.release()
        await env.done(evict)
        await env.drain()
        need(env, ("StashOffer", "declined"), "the offer declined by a hart with its EvictClean outstanding")
        need(env, ("EvictClean", "M", "stale"), "the EvictClean judged stale after the stash")
    await env.finish()


@cocotb.test()
async def test_release_before_start(dut):
    """The holder's CompAck arrives in every cycle around the decode of the next request"""
    config = directed_config(27)
    config.mesh = MeshConfig(latency=(1, 1), stall_chance=0.0, credit_delay=(0, 0), first_credit_delay=(1, 1))
    config.hart = HartConfig(delay=(0, 0), capacity=64, max_outstanding=8, stash_accept=1.0)
    env = await start(dut, "release_before_start", config)
    states = States(env)
    harts = env.agents()
    holder, waiter = harts[3], harts[4]
    for offset in range(-6, 13):
        line = env.line(offset % 2, 80 + offset % 4, 800 + offset + 6)
        await states.make(line, "S{X}", harts)
        ack_gate = gate_from_hart(env, holder.hart, flits.RSPI, flits.COMP_ACK)
        await env.done(holder.op_load(line))
        await ack_gate.wait_parked(1)
        req_gate = gate_req(env, waiter.hart)
        read = waiter.op_load(line)
        await req_gate.wait_parked(1)
        # Both messages then take one cycle through the mesh
        if offset < 0:
            ack_gate.release()
            await env.sched.cycles(-offset)
            req_gate.release()
        else:
            req_gate.release()
            await env.sched.cycles(offset)
            ack_gate.release()
        await env.done(read, limit=4000)
        await env.drain()
    await env.finish()


@cocotb.test()
async def test_same_set_back_to_back(dut):
    """Back-to-back requests of eight harts on one set and on one line"""
    config = directed_config(28)
    config.mesh = MeshConfig(latency=(1, 1), stall_chance=0.0, credit_delay=(0, 0), first_credit_delay=(1, 1))
    config.hart = HartConfig(delay=(0, 0), capacity=64, max_outstanding=16, stash_accept=1.0)
    env = await start(dut, "same_set_back_to_back", config)
    harts = env.agents()
    for slice_index in range(2):
        pool = lines(env, 900 + 40 * slice_index, 24, slice_index, 111)
        env.preload(pool)
        for phase in range(4):
            txns = []
            for index, agent in enumerate(harts):
                line = pool[(index + phase * 3) % len(pool)]
                if phase % 2:
                    txns.append(agent.op_store(line))
                else:
                    txns.append(agent.op_load(line))
            await env.done([t for t in txns if t is not None])
        shared = pool[0]
        await env.done([t for t in (agent.op_load(shared) for agent in harts) if t is not None])
        await env.done([t for t in (agent.op_store(shared) for agent in harts) if t is not None])
    await env.drain()
    await env.finish()


@cocotb.test()
async def test_stash_exclusive_race(dut):
    """A Stash of a line held M by its owner and a ReadUnique of another hart, in both orders"""
    env = await start(dut, "stash_exclusive_race", directed_config(29))
    if not env.stash_en:
        await env.finish()
        return
    states = States(env)
    harts = env.agents()
    producer, reader, target = harts[3], harts[4], harts[5]
    for index, (first, accept) in enumerate((("read", 1.0), ("stash", 1.0), ("stash", 0.0))):
        line = env.line(index % 2, 95 + index, 950 + index)
        await states.make(line, "E{B}dirty", harts)
        target.config.stash_accept = accept
        if first == "read":
            read = reader.op_read_unique(line, store=True)
            await arrived(env, reader.hart, flits.RD_UNIQUE, line)
            stash = producer.op_stash(line, target.hart)
        else:
            stash = producer.op_stash(line, target.hart)
            await arrived(env, producer.hart, flits.STASH, line)
            read = reader.op_read_unique(line, store=True)
        await env.done([read, stash])
        await env.drain()
    target.config.stash_accept = 1.0
    need(env, ("Stash", "E{B}"), "a Stash of the line the reader holds")
    need(env, ("ReadUnique", "O{X}"), "the ReadUnique after an accepted offer")
    need(env, ("ReadUnique", "M"), "the ReadUnique after a declined offer")
    await env.finish()


@cocotb.test()
@cocotb.parametrize(stray=("waiting", "filling", "idle"))
async def test_unawaited_comp_ack(dut, stray):
    """A CompAck from a hart that the tracker did not ask never releases the line of a read"""
    config = directed_config(UNAWAITED_SEEDS["comp_ack"], harts=(6, 19, 25, 31))
    env = await start(dut, f"unawaited_comp_ack_{stray}", config)
    requester, forger, reader = env.harts[6], env.harts[19], env.harts[25]
    slice_index = 1
    line = env.line(slice_index, 77, 7701)
    env.preload([line])
    out = SliceOut(env, line, [reader.hart])

    # Name every request tracker while all are idle
    if stray == "idle":
        for trk in REQUEST_TRACKERS:
            send_unawaited(env, forger.hart, flits.COMP_ACK, slice_index, trk)
        await env.sched.cycles(80)

    ack_gate = gate_from_hart(env, requester.hart, flits.RSPI, flits.COMP_ACK)
    read = requester.op_load(line)

    # Name the read's tracker while it waits for memory, before any CompAck is due
    if stray == "filling":
        reads = env.model.slices[slice_index].reads_by_id
        await env.wait_for(lambda: line in reads.values(), limit=2000)
        trk = next(arid for arid, held in reads.items() if held == line)
        send_unawaited(env, forger.hart, flits.COMP_ACK, slice_index, trk)

    await env.done(read)
    await ack_gate.wait_parked(1)
    trk = env.model.txns[(slice_index, requester.hart, read.txn)].trk
    env.log.info(f"hart {requester.hart} holds its CompAck for tracker {trk}, line {line:#x}")

    # Name the read's tracker while it waits for the requester's CompAck
    if stray == "waiting":
        send_unawaited(env, forger.hart, flits.COMP_ACK, slice_index, trk)
    await env.sched.cycles(20)

    # The ReadUnique must wait for the held CompAck
    unique = reader.op_read_unique(line)
    await arrived(env, reader.hart, flits.RD_UNIQUE, line)
    await env.sched.cycles(ACK_HOLD)
    early = out.of(flits.SNP) + out.of(flits.DATO, reader.hart)
    if early or unique.done.is_set() or requester.state(line) != E:
        raise AssertionError(f"line {line:#x} was served to hart {reader.hart} while hart {requester.hart} still "
                             f"held its CompAck for tracker {trk}: {early}")
    env.raise_errors()
    held = States(env).state(line)
    if held != (E, {requester.hart}):
        raise AssertionError(f"line {line:#x} is {held[0]}{sorted(held[1])} in the model while hart "
                             f"{requester.hart} holds its CompAck")

    # The requester's own CompAck lets the ReadUnique through
    env.log.info(f"releasing the CompAck of hart {requester.hart}")
    ack_gate.release()
    await env.done(unique)
    await States(env).expect(line, E, {reader.hart})
    if reader.state(line) not in (E, M) or requester.state(line) != I:
        raise AssertionError(f"after the ReadUnique hart {reader.hart} holds {reader.state(line)} and hart "
                             f"{requester.hart} holds {requester.state(line)}")
    await expect_empty_log(env, slice_index)
    await env.finish()
