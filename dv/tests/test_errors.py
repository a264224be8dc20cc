# AXI read and write errors

import os
import sys

import cocotb

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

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
