# Every row of the home transition tables

import os
import sys

import cocotb

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from tb import flits  # noqa: E402
from tb.scenario import States, covered, directed_config, start  # noqa: E402

OP = flits.OP_NAMES[flits.REQ]


class Rows:
    """Runs one request per row on a fresh line and checks that the model saw that row"""

    def __init__(self, env):
        self.env = env
        self.states = States(env)
        self.harts = env.agents()
        self.tag = 100

    def line(self):
        # Spread rows over both slices and many sets
        self.tag += 1
        return self.env.line(self.tag % 2, (self.tag * 7) % self.env.sets, self.tag)

    async def row(self, op, state, request, state_class):
        env = self.env
        line = self.line()
        before = covered(env, OP[op], state_class)
        env.log.info(f"row: {OP[op]} in {state} (line {line:#x})")
        await self.states.make(line, state, self.harts)
        txn = request(line)
        await env.done(txn)
        await env.drain()
        if covered(env, OP[op], state_class) <= before:
            raise AssertionError(f"{OP[op]} in {state}: the model did not see the row {state_class}")
        return line, txn


@cocotb.test()
async def test_read_shared_rows(dut):
    """ReadShared in I, S{}, S{X}, E{B} clean and dirty, O{X} and M{}"""
    env = await start(dut, "read_shared_rows", directed_config(11))
    rows = Rows(env)
    reader = rows.harts[3]
    for state, cls in (("I", "I"), ("S{}", "S{}"), ("S{X}", "S{X}"), ("E{B}", "E{B}"), ("E{B}dirty", "E{B}"),
                       ("O{X}", "O{X}"), ("M{}", "M")):
        await rows.row(flits.RD_SHARED, state, reader.op_load, cls)
    await env.finish()


@cocotb.test()
async def test_read_unique_rows(dut):
    """ReadUnique in every state, and from a sharer of S{X}"""
    env = await start(dut, "read_unique_rows", directed_config(12))
    rows = Rows(env)
    reader = rows.harts[3]
    for state, cls in (("I", "I"), ("S{}", "S{}"), ("S{X}", "S{X}"), ("E{B}", "E{B}"), ("E{B}dirty", "E{B}"),
                       ("O{X}", "O{X}"), ("M{}", "M")):
        await rows.row(flits.RD_UNIQUE, state, reader.op_read_unique, cls)
    sharer = rows.harts[0]
    await rows.row(flits.RD_UNIQUE, "S{X}", sharer.op_read_unique, "S{X} with R")
    await env.finish()


@cocotb.test()
async def test_clean_unique_rows(dut):
    """CleanUnique from a listed sharer of S{X} and of O{X}"""
    env = await start(dut, "clean_unique_rows", directed_config(13))
    rows = Rows(env)
    a, b = rows.harts[0], rows.harts[1]
    line, txn = await rows.row(flits.CLEAN_UNIQUE, "S{X}", lambda line: a.op_upgrade(line, store=True),
                               "S{X} with R")
    line, txn = await rows.row(flits.CLEAN_UNIQUE, "O{X}", lambda line: b.op_upgrade(line, store=True),
                               "O{X} with R")
    await env.finish()


@cocotb.test()
async def test_hart_eviction_rows(dut):
    """WriteBack from E{R}, and EvictClean from E{R}, S{X}, O{R} and O{X}"""
    env = await start(dut, "hart_eviction_rows", directed_config(14))
    rows = Rows(env)
    a, b = rows.harts[0], rows.harts[1]
    await rows.row(flits.WRITE_BACK, "E{B}dirty", a.op_evict, "E{R}")
    await rows.row(flits.EVICT_CLEAN, "E{B}", a.op_evict, "E{R}")
    await rows.row(flits.EVICT_CLEAN, "S{X}", a.op_evict, "S{X} with R")
    await rows.row(flits.EVICT_CLEAN, "O{R}", a.op_evict, "O{X} with R")
    await rows.row(flits.EVICT_CLEAN, "O{X}", b.op_evict, "O{X} with R")
    await env.finish()


@cocotb.test()
async def test_clean_rows(dut):
    """CleanShared, CleanInvalid and MakeInvalid in every state"""
    env = await start(dut, "clean_rows", directed_config(15))
    rows = Rows(env)
    other = rows.harts[3]
    holder = rows.harts[0]
    for state, cls in (("I", "I"), ("S{X}", "S{X}"), ("E{B}", "E{B}"), ("E{B}dirty", "E{B}"), ("O{X}", "O{X}"),
                       ("M{}", "M")):
        await rows.row(flits.CLEAN_SHARED, state, other.op_clean_shared, cls)
    for state, cls in (("I", "I"), ("S{}", "S{}"), ("S{X}", "S{X}"), ("E{B}", "E{B}"), ("E{B}dirty", "E{B}"),
                       ("O{X}", "O{X}"), ("M{}", "M")):
        await rows.row(flits.CLEAN_INVALID, state, other.op_clean_invalid, cls)
    for state, cls in (("I", "I"), ("S{X}", "S{X}"), ("E{B}dirty", "E{B}"), ("O{X}", "O{X}"), ("M{}", "M")):
        await rows.row(flits.MAKE_INVALID, state, other.op_make_invalid, cls)
    # The requester is snooped like any other holder
    await rows.row(flits.CLEAN_INVALID, "E{B}dirty", holder.op_clean_invalid, "E{R}")
    await rows.row(flits.CLEAN_SHARED, "E{B}dirty", holder.op_clean_shared, "E{R}")
    await env.finish()


@cocotb.test()
async def test_stash_rows(dut):
    """Stash in every state, accepted and declined, and to the producer itself"""
    env = await start(dut, "stash_rows", directed_config(16))
    rows = Rows(env)
    producer, target = rows.harts[3], rows.harts[4]
    if not env.stash_en:
        line = rows.line()
        await env.done(producer.op_stash(line, target.hart))
        if covered(env, "Stash", "I", "disabled") == 0:
            raise AssertionError("a Stash with the stash engine left out was not answered as specified")
        await env.finish()
        return
    for state, cls in (("I", "I"), ("S{X}", "S{X}"), ("E{B}dirty", "E{B}"), ("O{X}", "O{X}"), ("M{}", "M")):
        await rows.row(flits.STASH, state, lambda line: producer.op_stash(line, target.hart), cls)
    accepted = covered(env, "StashOffer", "accepted")
    if accepted < 5:
        raise AssertionError(f"only {accepted} stash offers were accepted")
    target.config.stash_accept = 0.0
    await rows.row(flits.STASH, "E{B}dirty", lambda line: producer.op_stash(line, target.hart), "E{B}")
    if covered(env, "StashOffer", "declined") == 0:
        raise AssertionError("the declined offer was not seen")
    target.config.stash_accept = 1.0
    await rows.row(flits.STASH, "I", lambda line: producer.op_stash(line, producer.hart), "I")
    await env.finish()


@cocotb.test()
async def test_mask_update(dut):
    """MaskUpdate with a non-zero mask is applied and a zero mask is refused with an error"""
    env = await start(dut, "mask_update", directed_config(17))
    agent = env.agents()[2]
    for mask in (0x00F0, 0x0000, 0xFFFF):
        txns = agent.op_mask(mask)
        await env.done(txns)
        for txn in txns:
            if txn.err != int(mask == 0):
                raise AssertionError(f"MaskUpdate {mask:#06x} answered with error flag {txn.err}")
    if covered(env, "MaskUpdate", "zero") != 2 or covered(env, "MaskUpdate", "applied") != 4:
        raise AssertionError("MaskUpdate rows were not all seen in both slices")
    await env.finish()
