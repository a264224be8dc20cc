# AXI read and write errors

import os
import sys

import cocotb

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from tb.memory import MemoryConfig  # noqa: E402
from tb.scenario import States, covered, directed_config, set_masks, start  # noqa: E402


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
