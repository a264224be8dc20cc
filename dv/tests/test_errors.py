# AXI read and write errors

import os
import sys

import cocotb

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from tb import flits  # noqa: E402
from tb.memory import MemoryConfig  # noqa: E402
from tb.mesh import MeshConfig  # noqa: E402
from tb.model_regs import DATA_UE  # noqa: E402
from tb.reg_access import (clear_log, data_syndrome, expect_empty_log, expect_log, expect_model_log,  # noqa: E402
                           inject_data)
from tb.scenario import States, covered, directed_config, read_cases, set_masks, start  # noqa: E402

SEEDS = {row[0]: int(row[1]) for row in read_cases("error_log.txt")}


@cocotb.test()
async def test_axi_errors(dut):
    """A failed fill leaves the requester without a copy; a clean that waited for a failed write says so"""
    env = await start(dut, "axi_errors", directed_config(71))
    states = States(env)
    harts = env.agents()
    reader = harts[3]
    for index, unique in enumerate((False, True, False)):
        line = env.line(index % 2, 400 + index, 4000 + index)
        env.preload([line])
        memory = env.memories[index % 2]
        memory.set_read_error(line)
        txn = reader.op_read_unique(line) if unique else reader.op_load(line)
        await env.done(txn)
        memory.set_read_error(line, False)
        if not txn.err or reader.state(line) != "I":
            raise AssertionError(f"the failed fill of line {line:#x} did not end with the error flag and no copy")
        await env.done(reader.op_load(line))
        if reader.state(line) == "I":
            raise AssertionError("the line could not be read after the error was removed")
    if covered(env, "CompData", "read error") != 3:
        raise AssertionError("the model did not see every failed fill")

    # A flush of a dirty line whose memory write fails
    await set_masks(env, harts, 0xFFFF)
    line = env.line(1, 410, 4100)
    await states.make(line, "M{}", harts)
    memory = env.memories[1]
    memory.set_write_error(line)
    txn = harts[4].op_clean_invalid(line)
    await env.done(txn)
    memory.set_write_error(line, False)
    if not txn.err:
        raise AssertionError("CleanInvalid after a failed write was answered without the error flag")
    await env.finish()


async def evict_dirty(env, states, harts, line, other):
    """Put the line in M{} and let a fill of the other line of its set evict it"""
    await states.make(line, "M{}", harts)
    await env.done(harts[5].op_load(other))


@cocotb.test()
async def test_write_error_waiters(dut):
    """Only a clean that waited for a failed write reports it"""
    config = directed_config(72, memory=MemoryConfig(wr_lat=160, backpressure="reorder"))
    env = await start(dut, "write_error_waiters", config)
    states = States(env)
    harts = env.agents()
    await set_masks(env, harts, 0x0001)
    cleans = (("CleanShared", lambda agent, line: agent.op_clean_shared(line)),
              ("CleanInvalid", lambda agent, line: agent.op_clean_invalid(line)),
              ("MakeInvalid", lambda agent, line: agent.op_make_invalid(line)))

    # Send each clean after the failed eviction write has its response
    for index, (name, clean) in enumerate(cleans):
        slice_index = index % 2
        line = env.line(slice_index, 420 % env.sets + index, 4200 + index)
        other = env.line(slice_index, 420 % env.sets + index, 4300 + index)
        env.preload([line, other])
        memory = env.memories[slice_index]
        memory.set_write_error(line)
        await evict_dirty(env, states, harts, line, other)
        await env.drain()
        memory.set_write_error(line, False)
        env.log.info(f"{name} of line {line:#x} after its failed write completed")
        txn = await env.done(clean(harts[4], line))
        if txn.err:
            raise AssertionError(f"{name} sent after the failed write had its response got the error flag")

    # Send each clean while the failed eviction write waits for its response
    for index, (name, clean) in enumerate(cleans):
        slice_index = index % 2
        line = env.line(slice_index, 430 % env.sets + index, 4400 + index)
        other = env.line(slice_index, 430 % env.sets + index, 4500 + index)
        env.preload([line, other])
        memory = env.memories[slice_index]
        memory.set_write_error(line)
        await evict_dirty(env, states, harts, line, other)
        await env.wait_for(lambda: env.model.lines[line].open_writes > 0, limit=2000)
        env.log.info(f"{name} of line {line:#x} while its failed write is outstanding")
        txn = await env.done(clean(harts[4], line))
        await env.drain()
        memory.set_write_error(line, False)
        if not txn.err:
            raise AssertionError(f"{name} that waited for a failed write got no error flag")

    # A clean whose own write failed, then later cleans of the same line
    line = env.line(1, 440 % env.sets, 4600)
    memory = env.memories[1]
    await states.make(line, "M{}", harts)
    memory.set_write_error(line)
    txn = await env.done(harts[4].op_clean_shared(line))
    memory.set_write_error(line, False)
    if not txn.err:
        raise AssertionError("CleanShared whose own write failed got no error flag")
    await env.done(harts[2].op_read_unique(line, store=True))
    for name, clean in cleans[1:]:
        txn = await env.done(clean(harts[4], line))
        if txn.err:
            raise AssertionError(f"a later {name} of the line got the error of an earlier write")
    if covered(env, "axi", "write error") != 7:
        raise AssertionError(f"the model saw {covered(env, 'axi', 'write error')} failed writes, expected 7")
    await env.finish()


async def hold_write_waits(env, harts, lines):
    """Write each evicted line again and clean it, so a second write of it waits behind the first and
    each CleanInvalid holds a write wait of the memory port until that second write is answered"""
    for line in lines:
        await env.done(harts[0].op_read_unique(line, store=True))
        await env.done(harts[0].op_evict(line))
    cleans = [harts[1 + k % 3].op_clean_invalid(line) for k, line in enumerate(lines)]
    await env.sched.cycles(400)
    if any(txn.done.is_set() for txn in cleans):
        raise AssertionError("a CleanInvalid completed before the writes it waits for were answered")
    return cleans


@cocotb.test()
async def test_own_write_error_behind_waiters(dut):
    """A clean whose own write fails gets the error flag also when its write wait queues behind eight others"""
    # Responses come back in write address order, a long time after the last W beat
    latency = 8000
    config = directed_config(75, memory=MemoryConfig(wr_lat=latency, backpressure="none"))
    env = await start(dut, "own_write_error_behind_waiters", config)
    states = States(env)
    harts = env.agents()
    await set_masks(env, harts, 0x0001)
    slice_index = 0
    memory = env.memories[slice_index]
    target = env.line(slice_index, 230, 5400)
    lines = [env.line(slice_index, 220 + k, 5300 + k) for k in range(8)]
    others = [env.line(slice_index, 220 + k, 5350 + k) for k in range(8)]
    env.preload([target] + lines + others)
    await states.make(target, "M{}", harts)

    # Eight dirty lines are evicted, so eight memory writes wait for their responses
    for line, other in zip(lines, others):
        await evict_dirty(env, states, harts, line, other)

    # Each line is written again and cleaned, so the eight CleanInvalids hold every write wait
    cleans = await hold_write_waits(env, harts, lines)

    # A CleanShared writes its own line, and that write fails. Its response comes back after the
    # first eight writes and before the second writes of the eight lines
    state = env.model.slices[slice_index]
    memory.set_write_error(target)
    own = harts[4].op_clean_shared(target)
    await env.wait_for(lambda: state.open_writes >= len(lines) + 1, limit=2000)
    await env.sched.cycles(50)
    memory.set_write_error(target, False)
    env.log.info(f"{state.open_writes} writes outstanding, CleanShared of line {target:#x} waits for its own")
    await env.done(cleans + [own], limit=4 * latency)
    await env.drain()
    if not own.err:
        raise AssertionError(f"CleanShared of line {target:#x}, whose own write failed, got Comp without the "
                             f"error flag")
    if any(txn.err for txn in cleans):
        raise AssertionError("a CleanInvalid whose writes succeeded got the error flag")
    await env.finish()


@cocotb.test()
async def test_eviction_error_behind_waiters(dut):
    """A MakeInvalid that waits for a failed eviction write gets the error flag also when its write wait queues behind eight others"""
    latency = 8000
    config = directed_config(76, memory=MemoryConfig(wr_lat=latency, backpressure="none"))
    env = await start(dut, "eviction_error_behind_waiters", config)
    states = States(env)
    harts = env.agents()
    await set_masks(env, harts, 0x0001)
    slice_index = 0
    memory = env.memories[slice_index]
    target = env.line(slice_index, 231, 5410)
    target_other = env.line(slice_index, 231, 5460)
    lines = [env.line(slice_index, 220 + k, 5300 + k) for k in range(8)]
    others = [env.line(slice_index, 220 + k, 5350 + k) for k in range(8)]
    env.preload([target, target_other] + lines + others)

    # Eight dirty lines are evicted, then the target line, whose write fails
    for line, other in zip(lines, others):
        await evict_dirty(env, states, harts, line, other)
    memory.set_write_error(target)
    await evict_dirty(env, states, harts, target, target_other)
    await env.wait_for(lambda: env.model.lines[target].open_writes > 0, limit=2000)

    # Eight CleanInvalids take every write wait of the memory port until their second writes
    # are answered, after the failed write
    cleans = await hold_write_waits(env, harts, lines)
    if not env.model.lines[target].open_writes:
        raise AssertionError(f"the eviction write of line {target:#x} was answered before the MakeInvalid")

    # The MakeInvalid finds the eviction write pending, and its wait is taken only after the
    # write has failed
    state = env.model.slices[slice_index]
    env.log.info(f"{state.open_writes} writes outstanding, MakeInvalid of line {target:#x} waits for its eviction")
    make = harts[4].op_make_invalid(target)
    await env.done(cleans + [make], limit=4 * latency)
    memory.set_write_error(target, False)
    await env.drain()
    if not make.err:
        raise AssertionError(f"MakeInvalid of line {target:#x}, whose eviction write failed, got Comp without the "
                             f"error flag")
    if any(txn.err for txn in cleans):
        raise AssertionError("a CleanInvalid whose writes succeeded got the error flag")
    await env.finish()


def beat_flags(txn):
    return tuple(txn.beats[beat].err for beat in range(2))


@cocotb.test()
async def test_split_read_error(dut):
    """CompData whose beats differ on the error flag, after an AXI error on one beat and a data error on beat 1"""
    env = await start(dut, "split_read_error", directed_config(73))
    harts = env.agents()
    reader = harts[3]
    cases = (((1,), False), ((1,), True), ((0,), False), ((0,), True), ((0, 1), False), ((1,), False))
    split = 0
    for slice_index in range(2):
        memory = env.memories[slice_index]
        since = env.model.now()
        for index, (beats, unique) in enumerate(cases):
            line = env.line(slice_index, 200 + index, 3000 + index)
            env.preload([line])
            memory.set_read_error(line, beats=beats)
            txn = reader.op_read_unique(line) if unique else reader.op_load(line)
            await env.done(txn)
            memory.set_read_error(line, False)
            flags = beat_flags(txn)
            env.log.info(f"{txn.name} of line {line:#x} with SLVERR on beats {beats}: CompData error flags {flags}")

            # The flag is on from the first failed beat, and beat 0 may go out clean before beat 1 fails
            if flags[1] != 1 or (0 in beats and flags[0] != 1):
                raise AssertionError(f"{txn.name} with SLVERR on beats {beats} got error flags {flags}")
            split += flags == (0, 1)
            if not txn.err or reader.state(line) != "I":
                raise AssertionError(f"the failed fill of line {line:#x} left hart {reader.hart} with a copy")

            # The line was not installed, so the next read fills it from memory
            reads = env.model.lines[line].reads
            await env.done(reader.op_load(line))
            if reader.state(line) == "I" or env.model.lines[line].reads != reads + 1:
                raise AssertionError(f"the read of line {line:#x} after its failed fill did not refill it")
        await env.sched.cycles(16)
        await expect_model_log(env, slice_index, since)
        await clear_log(env, slice_index)
    env.log.info(f"{split} of {2 * len(cases)} failed fills sent beat 0 without the error flag")

    if not env.ecc_en:
        await env.finish()
        return

    # Put a double-bit error into beat 1 of a line written back into way 0, by arming the injection
    # while the WriteBack's second beat is held in the mesh
    writer, hitter = harts[0], harts[4]
    slice_index, set_index = 0, 220
    await set_masks(env, [writer], 0x0001)
    flips = [64 + 6, 64 + 41]
    for index in range(2):
        line = env.line(slice_index, set_index + index, 3200 + index)
        env.preload([line])
        await env.done(writer.op_read_unique(line, store=True))
        gate = env.mesh.hold(lambda kind, msg, src, dst: kind == flits.DATI and src == writer.hart and
                             msg.op == flits.WRITE_DATA and msg.beat == 1, "beat 1 of WriteData")
        writeback = writer.op_evict(line)
        await gate.wait_parked(1)
        await env.sched.cycles(40)
        since = env.model.now()
        await inject_data(env, slice_index, flips)
        gate.release()
        await env.done(writeback)
        await env.drain()

        # A hit reads beat 1 damaged: the requester fails and stays listed
        env.model.regs.data_ue.add(line)
        txn = await env.done(hitter.op_read_unique(line) if index else hitter.op_load(line))
        flags = beat_flags(txn)
        env.log.info(f"{txn.name} hit on line {line:#x} with beat 1 damaged: CompData error flags {flags}")
        if flags[1] != 1 or not txn.err or hitter.state(line) != "I":
            raise AssertionError(f"{txn.name} of a line whose beat 1 is damaged got error flags {flags} and left "
                                 f"hart {hitter.hart} in {hitter.state(line)}")
        split += flags == (0, 1)
        await env.sched.cycles(16)
        await expect_log(env, slice_index, DATA_UE, set_index=set_index + index, way=0,
                         syndrome_value=data_syndrome(flips))
        if env.model.regs.events[slice_index] and env.model.regs.events[slice_index][-1].cycle >= since:
            raise AssertionError("the model saw an error reported that the test did not cause")
        await clear_log(env, slice_index)
        env.model.regs.data_ue.discard(line)
    env.log.info(f"{split} CompData in all went out with the error flag on beat 1 alone")
    await env.finish()


async def send_strays(env, slice_index, agents, count):
    """Send snoop answers that no snoop waits for, spread over harts and trackers, and wait until all are logged"""
    regs = env.model.regs
    target = len(regs.events[slice_index]) + count
    for index in range(count):
        agent = agents[index % len(agents)]
        trk = index % 48
        regs.expect_stray(slice_index, agent.hart, trk)
        message = flits.Msg(flits.RSPI, op=flits.SNP_RESP, hart=agent.hart, trk=trk, state=0, fwd=0)
        env.mesh.hart_to_slice(agent.hart, flits.RSPI, message, slice_index)
        if index % 1024 == 1023:
            await env.sched.cycles(1024)
    await env.wait_for(lambda: len(regs.events[slice_index]) >= target, limit=200_000, step=64)
    await env.sched.cycles(32)


@cocotb.test()
async def test_err_count_saturation(dut):
    """ERR_COUNT counts up to 0xFFFF errors after the first and stays there"""
    config = directed_config(SEEDS["err_count"])
    config.mesh = MeshConfig(latency=(1, 1), stall_chance=0.0, credit_delay=(0, 0))
    env = await start(dut, "err_count_saturation", config)
    harts = env.agents()
    slice_index = 1
    await clear_log(env, slice_index)
    since = env.model.now()

    # Stray answers are the cheapest error to make, at most one a cycle on RSP in
    total = 0
    for count in (0xFFFF, 1, 64):
        total += count
        env.log.info(f"sending {count} stray snoop answers to slice {slice_index}, {total} in all")
        await send_strays(env, slice_index, harts, count)
        log = await expect_model_log(env, slice_index, since)
        env.log.info(f"after {total} errors ERR_COUNT_{slice_index} reads {log.count:#x}")
    if log.count != 0xFFFF:
        raise AssertionError(f"ERR_COUNT_{slice_index} reads {log.count:#x} after {total} errors, so the test "
                             f"did not reach saturation")
    await expect_empty_log(env, 0)

    # Clearing the log zeroes the saturated count, and the next error is kept in full
    await clear_log(env, slice_index)
    await expect_empty_log(env, slice_index)
    since = env.model.now()
    await send_strays(env, slice_index, harts[2:3], 2)
    await expect_model_log(env, slice_index, since)
    await clear_log(env, slice_index)
    await env.finish()
