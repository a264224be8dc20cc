# Injected ECC errors, the fence and poisoned-line tables, and the error log

import os
import sys

import cocotb
import pytest

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from tb import apb, flits, reg_access  # noqa: E402
from tb.hart import HartConfig  # noqa: E402
from tb.memory import MemoryConfig  # noqa: E402
from tb.mesh import MeshConfig  # noqa: E402
from tb.model_regs import AXI_READ, AXI_WRITE, DATA_CE, DATA_UE, DIR_CE, DIR_UE, DIR_UE_UNFENCED, FENCE_ENTRIES, \
    POISON, POISON_FULL, PROTOCOL  # noqa: E402
from tb.reg_access import (clear_fence, clear_log, clear_poison, data_syndrome, dir_syndrome, expect_empty_log,  # noqa: E402
                           expect_irq, expect_log, expect_model_log, fence_entries, inject_data, inject_dir,
                           poison_entries, read_log, write)
from tb.scenario import directed_config, read_cases, set_masks, start  # noqa: E402
from tb.traffic import RandomTraffic  # noqa: E402

NO_ECC = "ECC_EN is 0 in this build, so no ECC error can be injected"

SEEDS = {row[0]: int(row[1]) for row in read_cases("error_log.txt")}

# Two tag bits of a directory entry, which leave its state and partition intact
TAG_FLIPS = (reg_access.DIR_TAG + 4, reg_access.DIR_TAG + 9)

INJ_WAYS = apb.H["APL_INJ_WAYS"]

# Set, damaged ways, and fence entries freed before the row is damaged
ROW_CASES = (
    (36, (2, 5, 9), ()),
    (37, (4, 11), ()),
    (38, (0, 6, 13), (1,)),
    (39, (3, 8), tuple(range(FENCE_ENTRIES))),
)
ROW_GOOD_WAY = 15


def need_ecc(env):
    if not env.ecc_en:
        pytest.skip(NO_ECC)


def address(line):
    return line << 6


async def fill_in_way(env, agent, line, way, store=True):
    """Allocate the line through a hart whose mask holds one way"""
    await set_masks(env, [agent], 1 << way)
    env.preload([line])
    return await env.done(agent.op_read_unique(line, store=store))


async def fail_read(env, agent, line, what, unique=False):
    txn = await env.done(agent.op_read_unique(line) if unique or agent.state(line) != "I" else agent.op_load(line))
    if not txn.err:
        raise AssertionError(f"{what}: the read of line {line:#x} got no error flag")
    if agent.state(line) != "I":
        raise AssertionError(f"{what}: hart {agent.hart} kept line {line:#x} after an error")
    return txn


async def good_read(env, agent, line, what):
    txn = await env.done(agent.op_load(line))
    if txn is not None and txn.err:
        raise AssertionError(f"{what}: the read of line {line:#x} got the error flag")
    return txn


def reads_of(env, line):
    rec = env.model.lines.get(line)
    return rec.reads if rec is not None else 0


async def inject_dir_ways(env, slice_index, ways, flips):
    """Arm the same flips in several ways of the next directory row written"""
    extra = sum(1 << way for way in ways[1:])
    await write(env, INJ_WAYS, apb.place("INJ_WAYS_WAYS", extra))
    await inject_dir(env, slice_index, ways[0], flips)


async def damage_directory(env, slice_index, set_index, way, flips, trigger, finder):
    """Put flips into a way through the next row write of its set, then let a request find them"""
    await inject_dir(env, slice_index, way, flips)
    await env.done(trigger())
    await env.drain()
    await env.done(finder())
    await env.drain()


@cocotb.test()
async def test_dir_double_error(dut):
    """A double-bit error in a directory way fences the way, serves hits and fails misses of its set"""
    env = await start(dut, "dir_double_error", directed_config(81))
    need_ecc(env)
    harts = env.agents()
    owner, holder, reader, prober, other = harts[0], harts[2], harts[3], harts[4], harts[5]
    slice_index, set_index = 0, 30
    damaged = env.line(slice_index, set_index, 3000)
    good = env.line(slice_index, set_index, 3001)
    missing = env.line(slice_index, set_index, 3002)
    env.preload([damaged, good, missing])

    # Hold the damaged line dirty in way 3 and a good line in way 5
    await fill_in_way(env, owner, damaged, 3)
    await fill_in_way(env, holder, good, 5)
    await set_masks(env, [owner, holder], 0xFFFF)
    await env.drain()
    hits_before = reads_of(env, damaged)

    # Damage way 3 through the row write of a read of the good line, then read the good line again
    await damage_directory(env, slice_index, set_index, 3, TAG_FLIPS, lambda: reader.op_load(good),
                           lambda: other.op_load(good))
    env.model.regs.fence(slice_index, set_index, 3, line=damaged)
    if reader.state(good) == "I" or other.state(good) == "I":
        raise AssertionError("a read that hits a good way of the damaged set was not served")
    await expect_log(env, slice_index, DIR_UE, set_index=set_index, way=3, syndrome_value=dir_syndrome(TAG_FLIPS),
                     count_at_least=True)
    valid, entries = await fence_entries(env, slice_index)
    if bin(valid).count("1") != 1 or list(entries.values()) != [(set_index, 3, 1)]:
        raise AssertionError(f"fence table holds {valid:#x} {entries}, expected one entry for set {set_index} way 3")
    env.log.info(f"fence table: {entries}")

    # Fail a read of the damaged line and of a line that was never there, with no memory read
    await fail_read(env, prober, damaged, "ReadUnique of the line in the fenced way", unique=True)
    await fail_read(env, prober, missing, "ReadShared of a missing line in the fenced set")
    if reads_of(env, damaged) != hits_before or reads_of(env, missing) != 0:
        raise AssertionError("a miss in the fenced set read memory")
    txn = await env.done(prober.op_clean_invalid(missing))
    if not txn.err:
        raise AssertionError("CleanInvalid of a missing line in the fenced set got no error flag")
    await reg_access.check_counters(env)

    # Raise the interrupt only when it is enabled
    status = await reg_access.read(env, apb.IRQ_STATUS)
    if status != 1 << slice_index:
        raise AssertionError(f"IRQ_STATUS is {status:#x}, expected {1 << slice_index:#x}")
    await expect_irq(env, 0)
    await write(env, apb.IRQ_ENABLE, 1 << slice_index)
    await expect_irq(env, 1)

    # Clear the fence, then serve misses of the set again
    entry = next(iter(entries))
    await clear_fence(env, slice_index, entry)
    env.model.regs.unfence(slice_index, set_index, 3)
    valid, entries = await fence_entries(env, slice_index)
    if valid or entries:
        raise AssertionError(f"fence table holds {valid:#x} {entries} after its entry was cleared")
    await good_read(env, prober, missing, "ReadShared after the fence was cleared")
    await clear_log(env, slice_index)
    await expect_irq(env, 0)
    await expect_empty_log(env, slice_index)
    await reg_access.check_counters(env)
    await env.finish()



@cocotb.test()
async def test_dir_double_error_two_ways(dut):
    """Double-bit errors in two ways of one directory row take both lines off the occupancy count"""
    env = await start(dut, "dir_double_error_two_ways", directed_config(SEEDS["dir_two_ways"]))
    need_ecc(env)
    harts = env.agents()
    first_owner, second_owner, holder = harts[0], harts[1], harts[2]
    readers = harts[3:6]
    slice_index, set_index = 0, 34
    ways = (3, 6)
    damaged = [env.line(slice_index, set_index, 3400 + index) for index in range(2)]
    good = env.line(slice_index, set_index, 3410)

    # Hold a line in each damaged way, the second in M{} and in partition 1, and a good line in way 5
    await env.apb.set_partition(second_owner.hart, 1)
    await fill_in_way(env, first_owner, damaged[0], ways[0])
    await fill_in_way(env, second_owner, damaged[1], ways[1])
    await env.done(second_owner.op_evict(damaged[1]))
    await fill_in_way(env, holder, good, 5, store=False)
    await set_masks(env, [first_owner, second_owner, holder], 0xFFFF)
    await reg_access.check_counters(env)

    # Damage the first way through a read of the good line, then the second through the row write of the
    # read that finds the first, and let a third read find the second
    await inject_dir(env, slice_index, ways[0], TAG_FLIPS)
    await env.done(readers[0].op_load(good))
    await env.drain()
    await inject_dir(env, slice_index, ways[1], TAG_FLIPS)
    await good_read(env, readers[1], good, "read that finds the first damaged way")
    await env.drain()
    env.model.regs.fence(slice_index, set_index, ways[0], line=damaged[0])
    await good_read(env, readers[2], good, "read that finds the second damaged way")
    await env.drain()
    env.model.regs.fence(slice_index, set_index, ways[1], line=damaged[1])

    # Both ways are fenced and logged, and the count holds the good line alone
    await expect_log(env, slice_index, DIR_UE, count=1, set_index=set_index, way=ways[0],
                     syndrome_value=dir_syndrome(TAG_FLIPS), count_at_least=True)
    valid, entries = await fence_entries(env, slice_index)
    found = sorted(entries.values())
    if found != [(set_index, way, 1) for way in ways]:
        raise AssertionError(f"fence table holds {valid:#x} {entries}, expected set {set_index} ways {ways}")
    env.log.info(f"fence table: {entries}")
    await reg_access.check_counters(env)
    for entry in entries:
        await clear_fence(env, slice_index, entry)
    for way in ways:
        env.model.regs.unfence(slice_index, set_index, way)
    await clear_log(env, slice_index)
    await env.finish()


@cocotb.test()
async def test_dir_double_error_row(dut):
    """Double-bit errors in several ways of one row are fenced in way order while the table has room"""
    env = await start(dut, "dir_double_error_row", directed_config(SEEDS["dir_row"]))
    need_ecc(env)
    harts = env.agents()
    owner, holder, reader, finder, prober = harts[:5]
    slice_index = 0
    regs = env.model.regs
    syndrome_value = dir_syndrome(TAG_FLIPS)
    reached = set()

    for case, (set_index, ways, freed) in enumerate(ROW_CASES):
        # Free the chosen fence entries
        for entry in freed:
            await clear_fence(env, slice_index, entry)
            regs.clear_fence_entry(slice_index, entry)
        valid, entries = await fence_entries(env, slice_index)
        if entries != regs.fence_table(slice_index):
            raise AssertionError(f"fence table holds {valid:#x} {entries} before set {set_index} is damaged, "
                                 f"expected {regs.fence_table(slice_index)}")
        free = FENCE_ENTRIES - len(entries)
        env.log.info(f"set {set_index}: damaging ways {ways} with {free} free fence entries")

        # Hold a dirty line in M{} in each damaged way, and a good line in the last way
        damaged = {way: env.line(slice_index, set_index, 3600 + 16 * case + way) for way in ways}
        good = env.line(slice_index, set_index, 3700 + case)
        env.preload(list(damaged.values()) + [good])
        for way, line in damaged.items():
            await fill_in_way(env, owner, line, way)
            await env.done(owner.op_evict(line))
        await fill_in_way(env, holder, good, ROW_GOOD_WAY, store=False)
        await set_masks(env, [owner, holder], 0xFFFF)
        await reg_access.check_counters(env)
        reads = {line: reads_of(env, line) for line in damaged.values()}

        # Damage every chosen way in one row write, then let one read of the good line find them all
        await clear_log(env, slice_index)
        since = env.model.now()
        await inject_dir_ways(env, slice_index, ways, TAG_FLIPS)
        await env.done(reader.op_load(good))
        await env.drain()
        await write(env, INJ_WAYS, 0)
        await good_read(env, finder, good, f"read that finds the damaged ways of set {set_index}")
        await env.drain()
        kinds = regs.damage_row(slice_index, set_index, damaged, syndrome_value)
        fenced = [way for way in ways if kinds[way] == DIR_UE]
        reached.add((len(ways), free))
        env.log.info(f"set {set_index}: ways {fenced} fenced, ways {[way for way in ways if way not in fenced]} "
                     f"left unfenced")

        # Check the fence entries, the log and the occupancy counters against the model
        valid, entries = await fence_entries(env, slice_index)
        expected = regs.fence_table(slice_index)
        if entries != expected or valid != sum(1 << entry for entry in expected):
            raise AssertionError(f"fence table holds {valid:#x} {entries} after set {set_index} ways {ways} were "
                                 f"damaged, expected {expected}")
        env.log.info(f"fence table: {entries}")
        log = await expect_model_log(env, slice_index, since)
        if log is None or log.count != len(ways) - 1:
            raise AssertionError(f"the error log of slice {slice_index} did not count {len(ways)} damaged ways")
        await reg_access.check_counters(env)

        # Fail a read of every damaged line, with no memory read
        for index, (way, line) in enumerate(damaged.items()):
            await fail_read(env, prober, line, f"read of the line in damaged way {way} of set {set_index}",
                            unique=index % 2 == 1)
            if reads_of(env, line) != reads[line]:
                raise AssertionError(f"the read of line {line:#x} in damaged way {way} read memory")

    # Two and three ways, with the table empty and with one entry left
    wanted = {(count, free) for count in (2, 3) for free in (1, FENCE_ENTRIES)}
    if reached != wanted:
        raise AssertionError(f"the cases reached {sorted(reached)}, expected {sorted(wanted)}")
    for entry in range(FENCE_ENTRIES):
        await clear_fence(env, slice_index, entry)
        regs.clear_fence_entry(slice_index, entry)
    await clear_log(env, slice_index)
    await reg_access.check_counters(env)
    await env.finish()


@cocotb.test()
async def test_dirty_victim_double_error(dut):
    """A dirty victim with a double-bit data error is poisoned, before and after its write completes"""
    config = directed_config(82, memory=MemoryConfig(wr_lat=400, backpressure="reorder"))
    env = await start(dut, "dirty_victim_double_error", config)
    need_ecc(env)
    harts = env.agents()
    owner, evictor, early, late = harts[0], harts[1], harts[2], harts[3]
    await set_masks(env, harts, 0x0001)
    slice_index = 1
    flips = (3, 17)
    regs = env.model.regs

    for round_index, clearing in enumerate(("register", "MakeInvalid")):
        set_index = 40 + round_index
        victim = env.line(slice_index, set_index, 4000 + round_index)
        newcomer = env.line(slice_index, set_index, 4100 + round_index)
        env.preload([victim, newcomer])

        # Write the victim back into way 0 with two flips in one word of its first beat
        await env.done(owner.op_read_unique(victim, store=True))
        value = owner.data[victim]
        await inject_data(env, slice_index, flips)
        await env.done(owner.op_evict(victim))
        await env.drain()
        regs.poison(victim, [reg_access.flip_beat(value, beat, flips) for beat in (0, 1)])

        # Evict it, and read it while its write waits for the response
        await env.done(evictor.op_load(newcomer))
        await env.wait_for(lambda: env.model.lines[victim].open_writes > 0, limit=2000)
        await fail_read(env, early, victim, "read while the poisoned write is outstanding")
        await env.drain()
        await env.wait_for(lambda: env.model.lines[victim].open_writes == 0, limit=2000, step=8)
        await fail_read(env, late, victim, "read after the poisoned write completed")

        # Check the log and the poisoned-line table
        await expect_log(env, slice_index, POISON, addr=address(victim))
        valid, entries = await poison_entries(env, slice_index)
        if valid != 0x01 or entries != {0: address(victim)}:
            raise AssertionError(f"poisoned-line table holds {valid:#x} {entries}, expected {address(victim):#x} "
                                 f"in entry 0")

        # Clear the entry and read what memory holds
        if clearing == "register":
            await clear_poison(env, slice_index, 0)
            regs.unpoison(victim)
        else:
            txn = await env.done(early.op_make_invalid(victim))
            if txn.err:
                raise AssertionError("MakeInvalid of a poisoned line got the error flag")
        valid, entries = await poison_entries(env, slice_index)
        if valid or entries:
            raise AssertionError(f"poisoned-line table holds {valid:#x} {entries} after the {clearing} cleared it")
        await good_read(env, late, victim, f"read after the {clearing} cleared the poison")
        await clear_log(env, slice_index)
    await env.finish()


@cocotb.test()
async def test_single_bit_random(dut):
    """Single-bit data and directory errors under random traffic are corrected inline"""
    config = directed_config(83)
    config.mesh = MeshConfig(latency=(1, 8), stall_chance=0.0)
    config.hart = HartConfig(delay=(0, 4), capacity=8, max_outstanding=6, think=(0, 6))
    env = await start(dut, "single_bit_random", config)
    need_ecc(env)
    lines = [env.line(s, 60 + k % 6, 6000 + k) for s in range(2) for k in range(24)]
    env.preload(lines)
    mix = {"load": 35, "store": 25, "evict": 15, "read_unique": 5, "upgrade": 5, "clean_shared": 5,
           "clean_invalid": 4, "make_invalid": 2}
    traffic = RandomTraffic(env, lines, 150, mix=mix)
    for agent in env.agents():
        agent.start_traffic(traffic)

    # Arm flips in turn in each structure of each slice, so no injection is armed twice before it writes
    rng = env.rng
    armed = 0
    while not traffic.done():
        slice_index, structure = divmod(armed % 4, 2)
        if structure == 0:
            bit = rng.randrange(reg_access.DIR_DATA_W + 8)
            await inject_dir(env, slice_index, rng.randrange(16), [bit])
        else:
            await inject_data(env, slice_index, [rng.randrange(288)])
        armed += 1
        await env.sched.cycles(rng.randint(300, 500))
    await env.drain()

    # Every report must be correctable
    reported = 0
    for slice_index in range(2):
        log = await read_log(env, slice_index)
        if log.valid:
            if log.kind not in (DATA_CE, DIR_CE):
                raise AssertionError(f"slice {slice_index} logged kind {log.kind} for single-bit errors: {log}")
            reported += 1 + log.count
    env.log.info(f"{armed} single-bit injections armed, {reported} correctable errors reported")
    if reported == 0:
        raise AssertionError("no injected error was reported")
    await env.finish()


@cocotb.test()
@cocotb.parametrize(slice_index=(0, 1))
async def test_error_log(dut, slice_index):
    """The log keeps the first error of each kind in full, counts the rest, and drives the interrupt"""
    env = await start(dut, f"error_log_{slice_index}", directed_config(SEEDS[f"error_log_{slice_index}"]))
    harts = env.agents()
    await set_masks(env, harts, 0x0001)
    other = 1 - slice_index
    await write(env, apb.IRQ_ENABLE, 0x3)
    await expect_irq(env, 0)

    # AXI read error, then two more counted behind it
    memory = env.memories[slice_index]
    lines = [env.line(slice_index, 70 + k, 7000 + k) for k in range(3)]
    env.preload(lines)
    for index, line in enumerate(lines):
        memory.set_read_error(line)
        await fail_read(env, harts[index], line, "fill with an AXI read error")
        memory.set_read_error(line, False)
        if index == 0:
            await expect_irq(env, 1, within=8)
    await expect_log(env, slice_index, AXI_READ, count=2, addr=address(lines[0]))
    await expect_empty_log(env, other)
    status = await reg_access.read(env, apb.IRQ_STATUS)
    if status != 1 << slice_index:
        raise AssertionError(f"IRQ_STATUS is {status:#x} with only slice {slice_index} logged")
    await clear_log(env, slice_index)
    await expect_irq(env, 0)
    await expect_empty_log(env, slice_index)

    # AXI write error of a clean
    line = env.line(slice_index, 74, 7400)
    env.preload([line])
    await env.done(harts[0].op_read_unique(line, store=True))
    memory.set_write_error(line)
    txn = await env.done(harts[1].op_clean_shared(line))
    memory.set_write_error(line, False)
    if not txn.err:
        raise AssertionError("CleanShared whose write failed got no error flag")
    await expect_log(env, slice_index, AXI_WRITE, addr=address(line))
    await clear_log(env, slice_index)

    # Requests refused at decode are not logged
    txns = await env.done(harts[5].op_mask(0))
    if not all(txn.err for txn in txns):
        raise AssertionError("a MaskUpdate with a zero mask was not refused")
    if not env.stash_en:
        line = env.line(slice_index, 73, 7300)
        txn = await env.done(harts[6].op_stash(line, harts[7].hart))
        if not txn.err:
            raise AssertionError("a Stash without the stash engine got no error flag")
    for index in range(2):
        await expect_empty_log(env, index)

    # A CompAck that no tracker waits for is dropped and not logged
    hart, trk = harts[2].hart, 47
    env.model.regs.expect_stray(slice_index, hart, trk, logged=False)
    message = flits.Msg(flits.RSPI, op=flits.COMP_ACK, hart=hart, trk=trk)
    env.mesh.hart_to_slice(hart, flits.RSPI, message, slice_index)
    await env.sched.cycles(40)
    await expect_empty_log(env, slice_index)

    # Snoop answers that no snoop waits for are logged with their hart and tracker
    for _ in range(2):
        env.model.regs.expect_stray(slice_index, hart, trk)
        message = flits.Msg(flits.RSPI, op=flits.SNP_RESP, hart=hart, trk=trk, state=0, fwd=0)
        env.mesh.hart_to_slice(hart, flits.RSPI, message, slice_index)
        await env.sched.cycles(40)
    await expect_log(env, slice_index, PROTOCOL, count=1, hart=hart, trk=trk)
    await clear_log(env, slice_index)

    if not env.ecc_en:
        # Injection does nothing without ECC
        line = env.line(slice_index, 75, 7500)
        env.preload([line])
        await inject_data(env, slice_index, [1])
        await env.done(harts[3].op_load(line))
        await good_read(env, harts[4], line, "read after an injection without ECC")
        await expect_empty_log(env, slice_index)
        await env.finish()
        return

    # Correctable data error: the filling reader gets memory's data, the next hit is corrected
    line = env.line(slice_index, 76, 7600)
    env.preload([line])
    flip = [100]
    await inject_data(env, slice_index, flip)
    await good_read(env, harts[3], line, "fill whose beat was damaged")
    await env.done(harts[3].op_evict(line))
    await good_read(env, harts[4], line, "hit on a beat with one flip")
    await expect_log(env, slice_index, DATA_CE, set_index=76, way=0, syndrome_value=data_syndrome(flip),
                     count_at_least=True)
    await clear_log(env, slice_index)

    # Uncorrectable data error on a hit: error flag, and the clean line goes invalid
    line = env.line(slice_index, 77, 7700)
    env.preload([line])
    flips = [256 + 8 * 2 + 1, 130]
    await inject_data(env, slice_index, flips)
    await good_read(env, harts[3], line, "fill whose beat was damaged twice")
    await env.done(harts[3].op_evict(line))
    env.model.regs.data_ue.add(line)
    await fail_read(env, harts[4], line, "hit on a word with two flips")
    await expect_log(env, slice_index, DATA_UE, set_index=77, way=0, syndrome_value=data_syndrome(flips),
                     count_at_least=True)
    env.model.regs.data_ue.discard(line)
    await clear_log(env, slice_index)

    # Correctable directory error: the request is served with the corrected way
    line = env.line(slice_index, 78, 7800)
    env.preload([line])
    await env.done(harts[3].op_load(line))
    flip = [reg_access.DIR_SHARERS + 7]
    await damage_directory(env, slice_index, 78, 0, flip, lambda: harts[4].op_load(line),
                           lambda: harts[5].op_load(line))
    await expect_log(env, slice_index, DIR_CE, set_index=78, way=0, syndrome_value=dir_syndrome(flip),
                     count_at_least=True)
    await clear_log(env, slice_index)
    await expect_irq(env, 0)
    await env.finish()


@cocotb.test()
async def test_fence_table_full(dut):
    """Four fenced ways fill the table, and a fifth double-bit error is written invalid without a fence"""
    env = await start(dut, "fence_table_full", directed_config(85))
    need_ecc(env)
    harts = env.agents()
    owner, holder, reader, finder, prober = harts[0], harts[1], harts[2], harts[3], harts[4]
    await set_masks(env, [owner], 0x0001)
    await set_masks(env, [holder], 0x0002)
    slice_index = 1
    regs = env.model.regs
    sets = [90 + k for k in range(5)]
    fenced = []
    for index, set_index in enumerate(sets):
        damaged = env.line(slice_index, set_index, 9000 + index)
        good = env.line(slice_index, set_index, 9100 + index)
        env.preload([damaged, good])
        await env.done(owner.op_read_unique(damaged, store=True))
        await env.done(holder.op_load(good))
        await env.drain()
        if index == 4:
            await clear_log(env, slice_index)
        await damage_directory(env, slice_index, set_index, 0, TAG_FLIPS, lambda: reader.op_load(good),
                               lambda: finder.op_load(good))
        if index < 4:
            regs.fence(slice_index, set_index, 0, line=damaged)
            fenced.append(set_index)
        else:
            regs.lose(damaged)
    await expect_log(env, slice_index, DIR_UE_UNFENCED, set_index=sets[4], way=0,
                     syndrome_value=dir_syndrome(TAG_FLIPS), count_at_least=True)
    valid, entries = await fence_entries(env, slice_index)
    if valid != 0xF or sorted(entry[0] for entry in entries.values()) != fenced:
        raise AssertionError(f"fence table holds {valid:#x} {entries}, expected sets {fenced}")

    # Miss in a fenced set with an error, and allocate the unfenced way again
    missing = [env.line(slice_index, set_index, 9200 + index) for index, set_index in enumerate(sets)]
    env.preload(missing)
    await fail_read(env, prober, missing[1], "miss in a fenced set")
    await set_masks(env, [prober], 0x0001)
    await good_read(env, prober, missing[4], "fill of the way written invalid without a fence")

    # Free the entry of the second set and fill there again
    entry = next(index for index, value in entries.items() if value[0] == sets[1])
    await clear_fence(env, slice_index, entry)
    regs.unfence(slice_index, sets[1], 0)
    valid, _ = await fence_entries(env, slice_index)
    if valid != 0xF & ~(1 << entry):
        raise AssertionError(f"FENCE_VALID is {valid:#x} after entry {entry} was cleared")
    await good_read(env, harts[5], missing[1], "miss after its fence was cleared")
    await reg_access.check_counters(env)
    await env.finish()


@cocotb.test()
async def test_fence_holder_update(dut):
    """A stash that holds its line when the way is fenced completes, and its update leaves the way invalid"""
    env = await start(dut, "fence_holder_update", directed_config(87))
    need_ecc(env)
    if not env.stash_en:
        pytest.skip("STASH_EN is 0 in this build, so no stash can hold a line")
    harts = env.agents()
    producer, target, holder, finder, prober = harts[0], harts[1], harts[2], harts[3], harts[4]
    slice_index, set_index, way = 0, 50, 3
    stashed = env.line(slice_index, set_index, 5000)
    good = env.line(slice_index, set_index, 5001)
    # A way emptied by the error holds tag 0, so a valid way left behind would match this line
    zero_tag = env.line(slice_index, set_index, 0)
    env.preload([stashed, good, zero_tag])
    regs = env.model.regs

    # Keep a good line in way 5, and give the target way 3 alone
    await fill_in_way(env, holder, good, 5, store=False)
    await set_masks(env, [holder], 0xFFFF)
    await set_masks(env, [target], 1 << way)
    await env.drain()

    # Stash into way 3 with two flips in its entry, and hold the target's answer to the offer
    answer = env.mesh.hold(lambda channel, msg, source, destination: channel == flits.RSPI and
                           msg.op in (flits.STASH_ACCEPT, flits.STASH_DECLINE) and source == target.hart,
                           "stash answer")
    await inject_dir(env, slice_index, way, TAG_FLIPS)
    await env.done(producer.op_stash(stashed, target.hart))
    await answer.wait_parked(1)

    # Find the damage with a hit on the good way while the stash still holds its line
    await good_read(env, finder, good, "read of a good way while a stash holds the damaged one")
    regs.fence(slice_index, set_index, way, line=stashed)
    await expect_log(env, slice_index, DIR_UE, set_index=set_index, way=way,
                     syndrome_value=dir_syndrome(TAG_FLIPS), count_at_least=True)

    # Let the target accept, so the stash sends its data and then updates the fenced way
    answer.release()
    await env.drain()
    if target.state(stashed) != "S":
        raise AssertionError(f"the target holds the stashed line in {target.state(stashed)} after accepting, "
                             f"expected S")
    valid, entries = await fence_entries(env, slice_index)
    if list(entries.values()) != [(set_index, way, 1)]:
        raise AssertionError(f"fence table holds {valid:#x} {entries}, expected one entry for set {set_index} "
                             f"way {way}")
    env.log.info(f"fence table after the stash's update: {entries}")
    await reg_access.check_counters(env)

    # Clear the fence, and read the line with tag 0 from memory
    await clear_fence(env, slice_index, next(iter(entries)))
    regs.unfence(slice_index, set_index, way)
    await good_read(env, prober, zero_tag, "read of the line with tag 0 after the fence was cleared")
    if reads_of(env, zero_tag) != 1:
        raise AssertionError(f"the read of line {zero_tag:#x} made {reads_of(env, zero_tag)} memory reads, "
                             f"expected 1, so it hit the way that the error emptied")
    await reg_access.check_counters(env)
    await clear_log(env, slice_index)
    await env.finish()


@cocotb.test()
@cocotb.parametrize(slice_index=(0, 1))
async def test_poison_table_full(dut, slice_index):
    """Eight poisoned lines fill the table, and a ninth is written as read without an entry"""
    config = directed_config(SEEDS[f"poison_full_{slice_index}"],
                             memory=MemoryConfig(wr_lat=72, backpressure="reorder"))
    env = await start(dut, f"poison_table_full_{slice_index}", config)
    need_ecc(env)
    harts = env.agents()
    owner, evictor, reader = harts[0], harts[1], harts[2]
    await set_masks(env, harts, 0x0001)
    regs = env.model.regs
    flips = (64 + 5, 64 + 40)
    victims = []
    for index in range(9):
        set_index = 100 + index
        victim = env.line(slice_index, set_index, 10000 + index)
        newcomer = env.line(slice_index, set_index, 10100 + index)
        env.preload([victim, newcomer])
        await env.done(owner.op_read_unique(victim, store=True))
        value = owner.data[victim]
        await inject_data(env, slice_index, flips)
        await env.done(owner.op_evict(victim))
        await env.drain()
        corrupt = [reg_access.flip_beat(value, beat, flips) for beat in (0, 1)]
        if index < 8:
            regs.poison(victim, corrupt)
        else:
            # Without an entry only a read filled from the poisoned writeback buffer entry fails
            regs.corrupt[victim] = corrupt
            regs.maybe_poisoned.add(victim)
            await clear_log(env, slice_index)
        await env.done(evictor.op_load(newcomer))
        await env.drain()
        victims.append(victim)
    await expect_log(env, slice_index, POISON_FULL, addr=address(victims[8]))
    valid, entries = await poison_entries(env, slice_index)
    expected = {index: address(line) for index, line in enumerate(victims[:8])}
    if valid != 0xFF or entries != expected:
        raise AssertionError(f"poisoned-line table holds {valid:#x} {entries}, expected {expected}")

    # The ninth line fails only when filled from its poisoned buffer entry, the others until their entry is freed
    before = reads_of(env, victims[8])
    txn = await env.done(reader.op_load(victims[8]))
    from_memory = reads_of(env, victims[8]) != before
    env.log.info(f"read of the line that did not enter the full table: error flag {txn.err}, "
                 f"{'from memory' if from_memory else 'from the writeback buffer'}")
    if txn.err == from_memory:
        source = "from memory" if from_memory else "from its poisoned writeback buffer entry"
        raise AssertionError(f"a read of the line outside the full table {source} got error flag {txn.err}")
    await fail_read(env, reader, victims[2], "read of a poisoned line")
    await clear_poison(env, slice_index, 2)
    regs.unpoison(victims[2])
    await good_read(env, harts[3], victims[2], "read after its entry was cleared")

    # A new poisoned line takes the lowest free entry
    victim = env.line(slice_index, 120, 12000)
    newcomer = env.line(slice_index, 120, 12100)
    env.preload([victim, newcomer])
    await env.done(owner.op_read_unique(victim, store=True))
    value = owner.data[victim]
    await inject_data(env, slice_index, flips)
    await env.done(owner.op_evict(victim))
    await env.drain()
    regs.poison(victim, [reg_access.flip_beat(value, beat, flips) for beat in (0, 1)])
    await env.done(evictor.op_load(newcomer))
    await env.drain()
    valid, entries = await poison_entries(env, slice_index)
    if valid != 0xFF or entries.get(2) != address(victim):
        raise AssertionError(f"poisoned-line table holds {valid:#x} {entries}, expected line {victim:#x} in entry 2")
    await env.finish()
