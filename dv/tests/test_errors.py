# AXI read and write errors

import collections
import os
import sys

import cocotb
import pytest

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from tb import flits  # noqa: E402
from tb.hart import HartConfig  # noqa: E402
from tb.memory import MemoryConfig  # noqa: E402
from tb.mesh import MeshConfig  # noqa: E402
from tb.model_regs import AXI_WRITE, DATA_UE, POISON_ENTRIES  # noqa: E402
from tb.reg_access import (clear_log, clear_poison, data_syndrome, expect_empty_log, expect_log,  # noqa: E402
                           expect_model_log, flip_beat, inject_data, poison_entries)
from tb.scenario import States, covered, directed_config, read_cases, set_masks, start  # noqa: E402
from tb.watchers import Listener  # noqa: E402

SEEDS = {row[0]: int(row[1]) for row in read_cases("error_log.txt")}
QUEUED_SEEDS = {row[0]: int(row[1]) for row in read_cases("queued_cleans.txt")}

# Writeback buffer entries per slice
BUFFER_ENTRIES = 16

# Cycles from the read to the start of the POISON_CLEAR write, negative for the write first
CLEAR_DELAYS = range(-6, 41)

# Two flips in one word of the first beat, a double-bit error
DATA_FLIPS = (3, 17)

# Cycles that beat 0 of the swept read is held in the mesh, which keeps beat 1 back as long
BEAT_GAP = 12

# What follows a hit on a damaged line, by the short names of the test cases
FOLLOWUPS = {"eviction": "eviction", "flush": "CleanInvalid", "clean": "CleanShared"}

# Cleans queued behind the first one, by hart, for each case
QUEUED_CLEANS = {
    "CleanShared": ((26, "op_clean_shared"),),
    "CleanInvalid": ((26, "op_clean_invalid"),),
    "both": ((26, "op_clean_shared"), (31, "op_clean_invalid")),
    "MakeInvalid": ((26, "op_make_invalid"),),
}

# Cycles from the failed write to the first clean, from it to the queued ones, and from their decode to the
# write's response
FIRST_CLEAN_DELAY = 5
QUEUED_DELAY = 20
RESPONSE_DELAY = 56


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
        env.log.info("ECC_EN is 0 in this build, so the hits on a beat with a double-bit error are left out")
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

        # A hit reads beat 1 damaged: the requester fails and leaves the line M{}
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


def address(line):
    return line << 6


def reads_of(env, line):
    rec = env.model.lines.get(line)
    return rec.reads if rec is not None else 0


async def poison_by_write_error(env, states, harts, line, other):
    """Evict the line dirty with its memory write failing, and wait for the B response"""
    memory = env.memories[env.amap.slice_of(line)]
    env.preload([line, other])
    memory.set_write_error(line)
    await evict_dirty(env, states, harts, line, other)
    await env.wait_for(lambda: env.model.lines[line].failed_writes, limit=4000)
    memory.set_write_error(line, False)

    # The table takes the line up to 7 cycles after the response
    await env.sched.cycles(16)


async def poison_by_data_error(env, harts, line, other):
    """Write the line back with a double-bit error in its first beat, and evict it dirty"""
    owner, evictor = harts[0], harts[5]
    env.preload([line, other])
    await env.done(owner.op_read_unique(line, store=True))
    value = owner.data[line]
    await inject_data(env, env.amap.slice_of(line), DATA_FLIPS)
    await env.done(owner.op_evict(line))
    await env.drain()
    env.model.regs.poison(line, [flip_beat(value, beat, DATA_FLIPS) for beat in (0, 1)])
    await env.done(evictor.op_load(other))
    await env.wait_for(lambda: env.model.lines[line].open_writes == 0 and env.model.lines[line].writes == [],
                       limit=4000)


async def expect_poison_table(env, slice_index, lines):
    """The poisoned-line table must hold exactly these lines, in entries from 0 up"""
    valid, entries = await poison_entries(env, slice_index)
    expected = {index: address(line) for index, line in enumerate(lines)}
    if valid != (1 << len(lines)) - 1 or entries != expected:
        raise AssertionError(f"poisoned-line table of slice {slice_index} holds {valid:#x} {entries}, expected "
                             f"{expected}")
    return entries


async def read_poisoned(env, agent, line, what):
    """A fill of a line in the table must fail on both beats and leave no copy"""
    reads = reads_of(env, line)
    txn = await env.done(agent.op_load(line))
    flags = beat_flags(txn)
    source = "memory" if reads_of(env, line) != reads else "the writeback buffer"
    env.log.info(f"{what}: filled from {source}, error flags {flags}")
    if flags != (1, 1) or agent.state(line) != "I":
        raise AssertionError(f"{what}: the read of line {line:#x} from {source} got error flags {flags} and left "
                             f"hart {agent.hart} in {agent.state(line)}, expected the flag on both beats and no copy")
    return source


async def good_line(env, agent, line, what):
    txn = await env.done(agent.op_load(line))
    env.log.info(f"{what}: error flags {beat_flags(txn)}")
    if txn.err or agent.state(line) == "I":
        raise AssertionError(f"{what}: the read of line {line:#x} got error flags {beat_flags(txn)}")
    return txn


async def reuse_entries(env, states, harts, line, set_index, tag):
    """Evict dirty lines of another set until later writes have taken every buffer entry that held the line"""
    slice_index = env.amap.slice_of(line)
    count = 0
    while env.model.buffered(line):
        if count >= 2 * BUFFER_ENTRIES:
            raise AssertionError(f"{count} dirty evictions left line {line:#x} in a writeback buffer entry")
        victim = env.line(slice_index, set_index, tag + 2 * count)
        newcomer = env.line(slice_index, set_index, tag + 2 * count + 1)
        env.preload([victim, newcomer])
        await evict_dirty(env, states, harts, victim, newcomer)
        await env.drain()
        count += 1
    env.log.info(f"{count} dirty evictions took the buffer entry of line {line:#x}")
    return count


@cocotb.test()
async def test_write_error_poison(dut):
    """An AXI write error of a victim poisons its line until a register write, a Stash or a MakeInvalid clears it"""
    config = directed_config(SEEDS["write_poison"], memory=MemoryConfig(wr_lat=400, backpressure="reorder"))
    env = await start(dut, "write_error_poison", config)
    states = States(env)
    harts = env.agents()
    await set_masks(env, harts, 0x0001)
    reader, late_reader, cleaner, producer, target = harts[2], harts[3], harts[4], harts[6], harts[7]
    regs = env.model.regs
    sources = set()
    clearings = ("register", "Stash", "MakeInvalid", "waiting MakeInvalid")

    for index, clearing in enumerate(clearings):
        slice_index = index % 2
        set_index = 60 + index
        line = env.line(slice_index, set_index, 6000 + index)
        other = env.line(slice_index, set_index, 6100 + index)
        if clearing == "Stash" and not env.stash_en:
            env.log.info("STASH_EN is 0 in this build, so no Stash can clear a poisoned line")
            continue
        await clear_log(env, slice_index)

        if clearing == "waiting MakeInvalid":
            # Send the MakeInvalid while the failed write waits for its response
            memory = env.memories[slice_index]
            env.preload([line, other])
            memory.set_write_error(line)
            await evict_dirty(env, states, harts, line, other)
            await env.wait_for(lambda: env.model.lines[line].open_writes > 0, limit=2000)
            txn = await env.done(cleaner.op_make_invalid(line))
            memory.set_write_error(line, False)
            await env.sched.cycles(16)
            if not txn.err:
                raise AssertionError("MakeInvalid that waited for a failed write got Comp without the error flag")
            await expect_log(env, slice_index, AXI_WRITE, addr=address(line))
            await expect_poison_table(env, slice_index, [line])
            await read_poisoned(env, reader, line, "read after a MakeInvalid that waited for the failed write")
            await clear_poison(env, slice_index, 0)
            regs.unpoison(line)
            await expect_poison_table(env, slice_index, [])
            await good_line(env, late_reader, line, "read after the entry was cleared")
            continue

        # Fail the eviction write, and find the line in the table and the log
        await poison_by_write_error(env, states, harts, line, other)
        await expect_log(env, slice_index, AXI_WRITE, addr=address(line))
        await expect_poison_table(env, slice_index, [line])

        # Read it from its buffer entry, then from memory once a later write has taken the entry
        sources.add(await read_poisoned(env, reader, line, "read before the buffer entry is reused"))
        await reuse_entries(env, states, harts, line, set_index + 20, 6200 + 100 * index)
        sources.add(await read_poisoned(env, reader, line, "read after the buffer entry was reused"))
        await expect_poison_table(env, slice_index, [line])

        # Clear the entry and read the line normally
        if clearing == "register":
            await clear_poison(env, slice_index, 0)
            regs.unpoison(line)
        elif clearing == "Stash":
            txn = await env.done(producer.op_stash(line, target.hart))
            if txn.err:
                raise AssertionError("Stash of a poisoned line got the error flag")
        else:
            txn = await env.done(cleaner.op_make_invalid(line))
            if txn.err:
                raise AssertionError("MakeInvalid of a line poisoned by an earlier write error got the error flag")
        await env.drain()
        await expect_poison_table(env, slice_index, [])
        await good_line(env, late_reader, line, f"read after the {clearing} cleared the poison")
    if sources != {"memory", "the writeback buffer"}:
        raise AssertionError(f"the poisoned reads were filled only from {sources}, so a case was not reached")
    await env.finish()


@cocotb.test()
async def test_write_error_table_full(dut):
    """Failed writes fill the poisoned-line table, and a line whose write fails after that stays out and reads normally"""
    env = await start(dut, "write_error_table_full", directed_config(SEEDS["write_poison_full"]))
    states = States(env)
    harts = env.agents()
    await set_masks(env, harts, 0x0001)
    reader = harts[2]
    regs = env.model.regs
    slice_index = 1
    await clear_log(env, slice_index)
    since = env.model.now()

    # Fail the eviction writes of one line more than the table holds
    lines = []
    for index in range(POISON_ENTRIES + 1):
        line = env.line(slice_index, 100 + index, 9000 + index)
        other = env.line(slice_index, 100 + index, 9100 + index)
        await poison_by_write_error(env, states, harts, line, other)
        lines.append(line)
    table = lines[:POISON_ENTRIES]
    await expect_poison_table(env, slice_index, table)
    await expect_model_log(env, slice_index, since)

    # Serve the line left out normally from its buffer entry, and fail a line in the table
    outside = lines[-1]
    reads = reads_of(env, outside)
    await good_line(env, reader, outside, "read of the line whose write failed with the table full")
    if reads_of(env, outside) != reads:
        raise AssertionError(f"the read of line {outside:#x} was filled from memory, not from its buffer entry")
    await read_poisoned(env, reader, table[3], "read of a line in the full table")

    # Free entry 3, and let the next failed write take it
    await clear_poison(env, slice_index, 3)
    regs.unpoison(table[3])
    line = env.line(slice_index, 100 + POISON_ENTRIES + 1, 9200)
    other = env.line(slice_index, 100 + POISON_ENTRIES + 1, 9300)
    await poison_by_write_error(env, states, harts, line, other)
    table[3] = line
    await expect_poison_table(env, slice_index, table)
    await read_poisoned(env, reader, line, "read of the line that took the freed entry")
    await expect_model_log(env, slice_index, since)
    await clear_log(env, slice_index)
    await env.finish()


@cocotb.test()
@cocotb.parametrize(cause=("write", "data"), gap=(0, BEAT_GAP))
async def test_poison_clear_during_read(dut, cause, gap):
    """A read filled from a poisoned buffer entry carries one error flag whenever POISON_CLEAR lands"""
    config = directed_config(SEEDS[f"clear_sweep_{cause}"] + gap)
    # One DAT out credit, so holding beat 0 in the mesh keeps beat 1 in the slice
    config.mesh = MeshConfig(latency=(1, 1), stall_chance=0.0, credit_delay=(0, 0), first_credit_delay=(1, 1),
                             out_depth=1 if gap else 8)
    config.hart = HartConfig(delay=(0, 0), capacity=64, max_outstanding=8, stash_accept=1.0)
    env = await start(dut, f"poison_clear_during_read_{cause}_{gap}", config)
    if cause == "data" and not env.ecc_en:
        pytest.skip("ECC_EN is 0 in this build, so no double-bit data error can poison a line")
    states = States(env)
    harts = env.agents()
    await set_masks(env, harts, 0x0001)
    reader = harts[3]
    regs = env.model.regs
    slice_index = 0
    landed = collections.Counter()
    offsets = set()

    for index, delay in enumerate(CLEAR_DELAYS):
        line = env.line(slice_index, 10 + index, 8000 + index)
        other = env.line(slice_index, 10 + index, 8100 + index)
        if cause == "write":
            await poison_by_write_error(env, states, harts, line, other)
        else:
            await poison_by_data_error(env, harts, line, other)
        await env.drain()
        reads = reads_of(env, line)

        async def clear_after(wait):
            await env.sched.cycles(wait)
            regs.will_clear(line)
            await clear_poison(env, slice_index, 0)
            completed = env.sched.now() - 1
            regs.unpoison(line, completed)
            return completed

        async def hold_first_beat():
            gate = env.mesh.hold(lambda kind, msg, source, destination: kind == flits.DATO and
                                 destination == reader.hart and msg.beat == 0, "beat 0 of CompData")
            await gate.wait_parked(1)
            await env.sched.cycles(gap)
            gate.release()

        if gap:
            holder = cocotb.start_soon(hold_first_beat())

        # Send the read and the register write that clears the line's entry, the write first for a negative delay
        if delay < 0:
            clear = cocotb.start_soon(clear_after(0))
            await env.sched.cycles(-delay)
            txn = reader.op_load(line)
        else:
            txn = reader.op_load(line)
            clear = cocotb.start_soon(clear_after(delay))
        cleared = await clear
        await env.done(txn)
        if gap:
            await holder
        await env.drain()
        if reads_of(env, line) != reads:
            raise AssertionError(f"the read of line {line:#x} was filled from memory, not from its buffer entry")

        # Place the clear against the decode and the two DAT out beats seen at the ports
        request = env.model.txns[(slice_index, reader.hart, txn.txn)]
        first, second = (request.data_beats[beat].cycle for beat in range(2))
        if cleared < request.decode:
            where = "before the decode"
        elif cleared < first:
            where = "before beat 0"
        elif cleared < second:
            where = "between the beats"
        else:
            where = "after beat 1"
        landed[where] += 1
        offsets.add(cleared - first)
        flags = beat_flags(txn)
        env.log.info(f"delay {delay}: clear completed in cycle {cleared}, decode {request.decode}, beats out in "
                     f"cycles {first} and {second} ({where}), error flags {flags}")

        # Both beats carry one flag, which is on for a clear after beat 0 and off for a read decoded after the
        # clear. A cycle of margin is left at both ends because the port cycles are stamped at the clock edges.
        if flags[0] != flags[1]:
            raise AssertionError(f"delay {delay}: the beats carry error flags {flags} with the clear {where}")
        if cleared > first and flags != (1, 1):
            raise AssertionError(f"delay {delay}: the clear completed after beat 0 left, and the read got flags "
                                 f"{flags}")
        if cleared < request.decode - 1 and flags != (0, 0):
            raise AssertionError(f"delay {delay}: the read was decoded after the clear and got flags {flags}")
        if (reader.state(line) == "I") != bool(flags[0]):
            raise AssertionError(f"delay {delay}: hart {reader.hart} holds the line in {reader.state(line)} after "
                                 f"error flags {flags}")

    # Every cycle from before the decode to after beat 1 must have been reached
    env.log.info(f"clears landed: {dict(landed)}, {landed['between the beats']} of {len(CLEAR_DELAYS)} between the "
                 f"beats, offsets from beat 0 {min(offsets)} to {max(offsets)}")
    missing = [where for where in ("before the decode", "before beat 0", "between the beats", "after beat 1")
               if not landed[where]]
    if missing:
        raise AssertionError(f"no clear landed {', '.join(missing)}, so the sweep did not reach every case")
    if set(range(min(offsets), max(offsets) + 1)) != offsets:
        raise AssertionError(f"the sweep skipped offsets from beat 0: reached {sorted(offsets)}")
    await expect_poison_table(env, slice_index, [])
    await env.finish()


class SnoopLog(Listener):
    """Snoops that the slices send for one line"""

    def __init__(self, env, line):
        self.line = line
        self.seen = []
        env.mesh.listeners.append(self)

    def on_slice_out(self, slice_index, msg):
        if msg.ch == flits.SNP and msg.line == self.line:
            self.seen.append((flits.OP_NAMES[flits.SNP].get(msg.op, msg.op), msg.hart))


def table_lines(env, slice_index):
    """Lines that the model has surely in the poisoned-line table of a slice, in the order they entered"""
    spans = [span for spans in env.model.regs.spans.values() for span in spans
             if span.slice == slice_index and span.left is None and span.certain]
    return [span.line for span in sorted(spans, key=lambda span: span.entered)]


def expected_snoops(state, sharers, followup):
    """Snoops that an eviction or a clean sends from a home state"""
    if followup == "CleanShared":
        return {("SnpClean", hart) for hart in sharers} if state == "E" else set()
    return {("SnpInvalid", hart) for hart in sharers}


async def damaged_hit_state(env, states, harts, line, grant):
    """Put the line in the home state that gives the grant to a hit, with a double-bit error in its slice copy"""
    owner, cleaner = harts[0], harts[2]
    slice_index = env.amap.slice_of(line)
    if grant == "M":
        # The WriteBack writes the damaged beat, and the line is M{}
        await env.done(owner.op_read_unique(line, store=True))
        value = owner.data[line]
        await inject_data(env, slice_index, DATA_FLIPS)
        await env.done(owner.op_evict(line))
        await states.expect(line, "M", set())
    else:
        # The fill writes the damaged beat, and its requester gets memory's data
        await inject_data(env, slice_index, DATA_FLIPS)
        await env.done(owner.op_load(line))
        value = owner.data[line]
        if grant == "E":
            await env.done(owner.op_evict(line))
            await states.expect(line, "S", set())
        else:
            await env.done(cleaner.op_clean_shared(line))
            await states.expect(line, "S", {owner.hart})
    env.model.damage_copy(line, [flip_beat(value, beat, DATA_FLIPS) for beat in (0, 1)])


@cocotb.test()
@cocotb.parametrize(grant=("E", "M", "S"), followup=tuple(FOLLOWUPS))
async def test_read_error_followups(dut, grant, followup):
    """After a hit on a double-bit data error the failed requester is never snooped, and a dirty copy is poisoned"""
    index = "EMS".index(grant) * 3 + list(FOLLOWUPS).index(followup)
    followup = FOLLOWUPS[followup]
    env = await start(dut, f"read_error_followups_{grant}_{followup}",
                      directed_config(SEEDS["read_followup"] + index))
    if not env.ecc_en:
        pytest.skip("ECC_EN is 0 in this build, so no double-bit data error can be injected")
    states = States(env)
    harts = env.agents()
    await set_masks(env, harts, 0x0001)
    requester, cleaner, evictor, reader = harts[3], harts[4], harts[5], harts[6]
    slice_index = index % 2
    set_index = 140 + index
    line = env.line(slice_index, set_index, 9700 + index)
    other = env.line(slice_index, set_index, 9800 + index)
    env.preload([line, other])
    model = env.model
    lines = model.lines
    await damaged_hit_state(env, states, harts, line, grant)
    await clear_log(env, slice_index)

    # A hit reads the damaged beat
    txn = requester.op_read_unique(line) if grant == "M" else requester.op_load(line)
    await env.done(txn)
    await env.drain()
    flags = beat_flags(txn)
    granted = flits.GRANT_NAMES.get(txn.grant)
    state, sharers = states.state(line)
    env.log.info(f"{txn.name} hit on line {line:#x}: grant {granted}, error flags {flags}, the model leaves "
                 f"{state}{sorted(sharers)}")
    if flags[1] != 1 or granted != grant or requester.state(line) != "I":
        raise AssertionError(f"{txn.name} of a line with a damaged beat got grant {granted} and error flags "
                             f"{flags}, and left hart {requester.hart} in {requester.state(line)}, expected grant "
                             f"{grant}, the flag from the damaged beat on and no copy")
    await expect_log(env, slice_index, DATA_UE, set_index=set_index, way=0, syndrome_value=data_syndrome(DATA_FLIPS))
    await clear_log(env, slice_index)

    # The eviction or the clean, after which every write of the line has its response
    snoops = SnoopLog(env, line)
    writes = len(lines[line].axi_writes)
    expected = expected_snoops(state, sharers, followup)
    dirty = state in ("O", "M")
    if followup == "eviction":
        clean = None
        await env.done(evictor.op_load(other))
    elif followup == "CleanInvalid":
        clean = await env.done(cleaner.op_clean_invalid(line))
    else:
        clean = await env.done(cleaner.op_clean_shared(line))
    await env.drain()
    await env.wait_for(lambda: lines[line].open_writes == 0, limit=4000, step=8)
    new_writes = lines[line].axi_writes[writes:]
    env.log.info(f"{followup}: snoops {sorted(snoops.seen)}, {len(new_writes)} memory write(s)"
                 + "".join(f", {write.value & 0xFFFF_FFFF:08x}.. poisoned {int(write.poisoned)}"
                           for write in new_writes))
    wrong = []
    if set(snoops.seen) != expected or len(snoops.seen) != len(expected):
        wrong.append(f"{followup} of line {line:#x} from {state}{sorted(sharers)} sent {snoops.seen}, expected "
                     f"{sorted(expected)}")
    if any(hart == requester.hart for _, hart in snoops.seen):
        wrong.append(f"hart {requester.hart}, whose read failed, was snooped for line {line:#x}")
    if len(new_writes) != int(dirty):
        wrong.append(f"{followup} of line {line:#x} from {state}{sorted(sharers)} made {len(new_writes)} memory "
                     f"write(s), expected {int(dirty)}")
    elif dirty and not new_writes[0].poisoned:
        wrong.append(f"the memory write of line {line:#x} did not carry the damaged copy")
    if clean is not None and clean.err:
        wrong.append(f"{followup} of line {line:#x} got Comp with the error flag")

    # The poisoned-line table holds a dirty copy that was written
    await env.sched.cycles(16)
    table = table_lines(env, slice_index)
    valid, entries = await poison_entries(env, slice_index)
    env.log.info(f"poisoned-line table of slice {slice_index}: {valid:#x} {entries}")
    if entries != {entry: address(held) for entry, held in enumerate(table)} or valid != (1 << len(table)) - 1:
        wrong.append(f"the poisoned-line table holds {valid:#x} {entries}, expected "
                     f"{[hex(address(held)) for held in table]}")

    # A fill of a poisoned line fails, and so does a hit on the damaged copy kept by a CleanShared
    state, _ = states.state(line)
    fails = line in model.regs.poisoned if state == "I" else line in model.regs.data_ue
    reads = reads_of(env, line)
    txn = await env.done(reader.op_load(line))
    flags = beat_flags(txn)
    source = "memory" if reads_of(env, line) != reads else "the slice or the writeback buffer"
    env.log.info(f"next read of line {line:#x} from {state}: filled from {source}, error flags {flags}, expected "
                 f"{int(fails)}, data {flits.join_beats(txn.beats[0].data, txn.beats[1].data) & 0xFFFF_FFFF:08x}..")
    if bool(txn.err) != fails or (reader.state(line) == "I") != fails:
        wrong.append(f"the read of line {line:#x} after the {followup} got error flags {flags} and left hart "
                     f"{reader.hart} in {reader.state(line)}, expected error flag {int(fails)}")
    if wrong:
        raise AssertionError("\n".join(wrong))
    await env.finish()


@cocotb.test()
async def test_stash_offer_read_error(dut):
    """The target of a stash offer that read a double-bit error installs nothing, and the dirty copy is poisoned"""
    env = await start(dut, "stash_offer_read_error", directed_config(SEEDS["stash_offer_error"]))
    if not env.ecc_en or not env.stash_en:
        pytest.skip("ECC_EN or STASH_EN is 0 in this build, so no stash offer can read an injected error")
    harts = env.agents()
    await set_masks(env, harts, 0x0001)
    producer, evictor, reader, target = harts[0], harts[5], harts[6], harts[7]
    model = env.model
    slice_index, set_index = 1, 150
    line = env.line(slice_index, set_index, 9600)
    other = env.line(slice_index, set_index, 9650)
    env.preload([line, other])

    # The Stash's WriteData writes the damaged beat, and the offer reads it
    await env.done(producer.op_read_unique(line, store=True))
    await inject_data(env, slice_index, DATA_FLIPS)
    stash = producer.op_stash(line, target.hart)
    model.damage_copy(line, [flip_beat(stash.value, beat, DATA_FLIPS) for beat in (0, 1)])
    await env.done(stash)
    await env.drain()
    offer = model.txns[(slice_index, producer.hart, stash.txn)].offer_beats
    flags = tuple(offer[beat].err for beat in range(2)) if len(offer) == 2 else None
    state = States(env).state(line)
    env.log.info(f"stash offer of line {line:#x} to hart {target.hart}: CompData error flags {flags}, hart "
                 f"{target.hart} in {target.state(line)}, the model leaves {state[0]}{sorted(state[1])}")
    if flags is None or flags[1] != 1 or target.state(line) != "I":
        raise AssertionError(f"the stash offer that read a damaged beat got CompData error flags {flags} and left "
                             f"hart {target.hart} in {target.state(line)}")

    # The eviction writes the damaged copy without snooping the target, and a read then fails
    snoops = SnoopLog(env, line)
    await env.done(evictor.op_load(other))
    await env.drain()
    await env.wait_for(lambda: model.lines[line].open_writes == 0, limit=4000, step=8)
    writes = [write for write in model.lines[line].axi_writes if write.poisoned]
    env.log.info(f"eviction: snoops {snoops.seen}, {len(writes)} poisoned memory write(s)")
    if snoops.seen or len(writes) != 1:
        raise AssertionError(f"the eviction of line {line:#x} sent {snoops.seen} and made {len(writes)} poisoned "
                             f"memory write(s), expected no snoop and one")
    await env.sched.cycles(16)
    await expect_poison_table(env, slice_index, table_lines(env, slice_index))
    await read_poisoned(env, reader, line, "read after the eviction of the damaged stashed line")
    await env.finish()


@cocotb.test()
@cocotb.parametrize(rewrite=("eviction", "flush", "clean", "poisoned"))
async def test_poison_cleared_by_good_write(dut, rewrite):
    """A line poisoned by a failed write leaves the table when a later write of it succeeds, unless that write is poisoned"""
    index = ("eviction", "flush", "clean", "poisoned").index(rewrite)
    config = directed_config(SEEDS["good_write"] + index, memory=MemoryConfig(wr_lat=400, backpressure="reorder"))
    env = await start(dut, f"poison_cleared_by_good_write_{rewrite}", config)
    if rewrite == "poisoned" and not env.ecc_en:
        pytest.skip("ECC_EN is 0 in this build, so no dirty copy can be damaged to make a poisoned write")
    states = States(env)
    harts = env.agents()
    await set_masks(env, harts, 0x0001)
    writer, early, late, cleaner, evictor = harts[1], harts[2], harts[3], harts[4], harts[5]
    model = env.model
    regs = model.regs
    slice_index = index % 2
    set_index = 160 + index
    line = env.line(slice_index, set_index, 9900 + index)
    others = [env.line(slice_index, set_index, 9950 + 10 * index + k) for k in range(2)]
    env.preload([line] + others)
    memory = env.memories[slice_index]

    # A CleanShared whose write fails puts the line in the table and keeps its copy in the slice
    await states.make(line, "M{}", harts)
    memory.set_write_error(line)
    txn = await env.done(cleaner.op_clean_shared(line))
    memory.set_write_error(line, False)
    await env.sched.cycles(16)
    if not txn.err:
        raise AssertionError(f"CleanShared of line {line:#x}, whose own write failed, got Comp without the error flag")
    await expect_poison_table(env, slice_index, table_lines(env, slice_index))
    env.log.info(f"line {line:#x} entered the poisoned-line table of slice {slice_index} by a failed write")

    # The kept copy is served normally, and the writer makes it dirty again
    txn = await env.done(writer.op_read_unique(line, store=True))
    if txn.err or writer.state(line) != "M":
        raise AssertionError(f"the hit on the copy kept by the CleanShared got error flags {beat_flags(txn)} and "
                             f"left hart {writer.hart} in {writer.state(line)}")

    # Write the line again, and read it while an eviction's write waits for its response. A clean holds the
    # line until its write is answered, so no read can come between.
    writes = len(model.lines[line].axi_writes)
    if rewrite == "poisoned":
        value = writer.data[line]
        await inject_data(env, slice_index, DATA_FLIPS)
        await env.done(writer.op_evict(line))
        await env.drain()
        regs.poison(line, [flip_beat(value, beat, DATA_FLIPS) for beat in (0, 1)])
    elif rewrite == "eviction":
        await env.done(writer.op_evict(line))
    if rewrite in ("eviction", "poisoned"):
        rewriting = evictor.op_load(others[0])
    elif rewrite == "flush":
        rewriting = cleaner.op_clean_invalid(line)
    else:
        rewriting = cleaner.op_clean_shared(line)
    await env.wait_for(lambda: len(model.lines[line].axi_writes) > writes and
                       model.lines[line].axi_writes[-1].seen is not None, limit=4000)
    write = model.lines[line].axi_writes[-1]
    if rewrite in ("eviction", "poisoned"):
        state, _ = states.state(line)
        fails = state == "I" and line in regs.poisoned
        txn = await env.done(early.op_load(line))
        if write.done:
            raise AssertionError(f"the write of line {line:#x} was answered before the read that was to come first")
        env.log.info(f"read of line {line:#x} in {state} while its {rewrite} write waits: error flags "
                     f"{beat_flags(txn)}, expected {int(fails)}")
        if bool(txn.err) != fails:
            raise AssertionError(f"the read of line {line:#x} before the response of its {rewrite} write got error "
                                 f"flags {beat_flags(txn)}, expected {int(fails)}")

    # Send a read as soon as the response is seen, so it is decoded within the cycles in which the line leaves
    # the table. It must fail only after the poisoned write.
    await env.wait_for(lambda: write.done, limit=4000)
    state, _ = states.state(line)
    txn = await env.done(early.op_load(line))
    request = model.txns[(slice_index, early.hart, txn.txn)]
    env.log.info(f"read of line {line:#x} in {state} decoded {request.decode - write.done_at} cycles after the "
                 f"response of its {rewrite} write: error flags {beat_flags(txn)}")
    if bool(txn.err) != (rewrite == "poisoned" and state == "I"):
        raise AssertionError(f"the read of line {line:#x} decoded after the response of its {rewrite} write got "
                             f"error flags {beat_flags(txn)}")

    # After the response the table holds the line only if the write was poisoned
    await env.done(rewriting, limit=4000)
    await env.wait_for(lambda: model.lines[line].open_writes == 0, limit=4000, step=8)
    await env.sched.cycles(16)
    table = table_lines(env, slice_index)
    env.log.info(f"{rewrite} write of line {line:#x} answered OKAY, poisoned {int(write.poisoned)}, the model's "
                 f"table {[hex(held) for held in table]}")
    await expect_poison_table(env, slice_index, table)

    # A fill of the line from memory then fails only after a poisoned write
    if states.state(line)[0] != "I":
        await env.done(evictor.op_load(others[1]))
        await env.drain()
    if rewrite == "poisoned":
        await read_poisoned(env, late, line, "read after the poisoned write")
    else:
        await good_line(env, late, line, f"read after the {rewrite} write")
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


@cocotb.test()
@cocotb.parametrize(queued=tuple(QUEUED_CLEANS))
async def test_queued_clean_write_error(dut, queued):
    """A clean queued behind another clean of its line gets err from a failed write answered while it waits"""
    config = directed_config(QUEUED_SEEDS["queued_clean"], harts=(5, 13, 26, 31, 0))
    env = await start(dut, f"queued_clean_write_error_{queued}", config)
    owner, first, reader = env.harts[5], env.harts[13], env.harts[0]
    slice_index = 1
    set_index = 150 % env.sets
    line, other = env.line(slice_index, set_index, 1501), env.line(slice_index, set_index, 1502)
    env.preload([line, other])
    memory = env.memories[slice_index]
    await env.done(owner.op_mask(0x0001))

    # Leave the line M{} in way 0
    await env.done(owner.op_read_unique(line, store=True))
    await env.done(owner.op_evict(line))
    await States(env).expect(line, "M", set())

    # Evict it by a fill of its set, with its write failing and the response held
    memory.set_write_error(line)
    memory.hold_write_responses()
    fill = owner.op_load(other)
    await env.wait_for(lambda: env.model.lines[line].open_writes > 0, limit=2000)
    await env.sched.cycles(FIRST_CLEAN_DELAY)
    first_clean = first.op_clean_shared(line)
    await env.sched.cycles(QUEUED_DELAY)
    cleans = []
    for hart, op in QUEUED_CLEANS[queued]:
        cleans.append(getattr(env.harts[hart], op)(line))
        await env.sched.cycles(2)

    # Answer the write once every queued clean is decoded
    keys = [(slice_index, txn_hart, txn.txn) for txn_hart, txn in
            zip((hart for hart, _ in QUEUED_CLEANS[queued]), cleans)]
    models = env.model.txns
    await env.wait_for(lambda: all(key in models and models[key].decode is not None for key in keys), limit=2000)
    await env.sched.cycles(RESPONSE_DELAY)
    env.log.info(f"answering the failed write of line {line:#x}")
    memory.hold_write_responses(False)
    await env.done([fill, first_clean] + cleans)
    memory.set_write_error(line, False)

    # The case needs every queued clean decoded before the response and answered after it
    failed = env.model.lines[line].failed_writes
    if not failed:
        raise AssertionError(f"the write of line {line:#x} did not fail")
    response = failed[-1].done_at
    for key in keys:
        txn = models[key]
        if not txn.decode < response < txn.comp_seen:
            raise AssertionError(f"{txn.describe()} was decoded at cycle {txn.decode} and answered at cycle "
                                 f"{txn.comp_seen}, so it does not straddle the failed response at {response}")
    if not first_clean.err:
        raise AssertionError(f"the CleanShared of hart {first.hart} waited for the failed write and got no err")
    for key, clean in zip(keys, cleans):
        expect = 0 if clean.op == flits.MAKE_INVALID else 1
        if clean.err != expect:
            raise AssertionError(f"{clean.name} of hart {key[1]} decoded at cycle {models[key].decode}, before the "
                                 f"failed response at {response}, got Comp at cycle {models[key].comp_seen} with "
                                 f"err {clean.err}, expected {expect}")
    await env.drain()

    # A MakeInvalid decided after the response takes the line out of the table
    if queued == "MakeInvalid":
        valid, entries = await poison_entries(env, slice_index)
        if any(held == address(line) and valid >> entry & 1 for entry, held in entries.items()):
            raise AssertionError(f"line {line:#x} stayed in the poisoned-line table after the queued MakeInvalid")
        read = await env.done(reader.op_load(line))
        if read.err:
            raise AssertionError(f"a read of line {line:#x} after the queued MakeInvalid got err")
    await env.finish()
