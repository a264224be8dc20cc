# Tag pipeline unit tests

import cocotb
import pytest

from tagpipe_env import HARTS, TagpipeEnv
from tagpipe_model import AM, CI, CS, CU, EC, E, I, M, O, RS, RU, S, WB, P

SEED_BASE = 0x7A6


async def start(dut, salt, generate=True):
    seed = SEED_BASE + salt + cocotb.RANDOM_SEED
    env = TagpipeEnv(dut, seed, dut._log)
    dut._log.info("seed %d, %d sets, %d slices, slice %d, ECC %d", seed, env.sets, env.num_slices,
                  env.slice_id, env.ecc_en)
    await env.reset()
    await env.wait_init()
    env.generate = generate
    return env


def report(env, *required):
    env.log.info("after %d cycles: %s", env.cycle, ", ".join(f"{k} {v}" for k, v in sorted(env.stats.items())))
    env.log.info("plan rows checked (opcode, state or -1 for a miss, listed, err): %s", sorted(env.rows_seen))
    for key in required:
        assert env.stats.get(key, 0) > 0, f"the test never reached {key}"


def resident(env, set_index):
    return [e for e in env.model.row(set_index) if e.state != I]


@cocotb.test()
async def test_init_walk(dut):
    """Every row is written invalid after reset, then every first read misses"""
    env = await start(dut, 1, generate=False)
    assert env.cycle <= 2 * env.sets + 48
    for set_index in range(env.sets):
        line = env.amap.line_of(env.slice_id, set_index, 3 + set_index)
        env.queue(HARTS[set_index % len(HARTS)], line, RS)
    await env.drain()
    assert env.stats.get("allocs", 0) == env.sets, "a read after initialization did not miss"
    assert env.stats.get("evictions", 0) == 0, "an initialized row held a valid line"
    report(env, "ACTIVE")


@cocotb.test()
async def test_random_mixed(dut):
    """Random requests over every set with tracker waits, updates and writebacks"""
    env = await start(dut, 2)
    env.max_cycles = 12000
    await env.run(8000)
    await env.drain()
    report(env, "ACTIVE", "DONE", "WAIT_LINE", "hits", "allocs", "evictions", "claims", "dirupds", "UPDATED")
    assert len(env.rows_seen) >= 40, f"only {len(env.rows_seen)} rows of the plan table were checked"


@cocotb.test()
async def test_same_set_neighbours(dut):
    """Back-to-back operations on two sets, so every operation meets a neighbour"""
    env = await start(dut, 3)
    env.sets_used = [5, 9]
    env.tags = list(range(1, 22))
    env.active_time = (1, 12)
    env.p_request = 1.0
    env.max_cycles = 10000
    await env.run(6000)
    await env.drain()
    report(env, "hold_cycles", "bypasses", "WAIT_LINE", "evictions", "hits")


@cocotb.test()
async def test_busy_ways(dut):
    """Small way masks and long trackers, so misses find their ways busy"""
    env = await start(dut, 4)
    env.sets_used = [2, 3, 11]
    masks = (0x0001, 0x0003, 0x000C, 0x00F0, 0x0100, 0x0F00, 0xF000, 0x8001)
    env.hart_mask = {hart: mask for hart, mask in zip(HARTS, masks)}
    env.active_time = (20, 120)
    env.max_cycles = 16000
    await env.run(9000)
    await env.drain()
    report(env, "WAIT_SET", "replays", "evictions")


@cocotb.test()
async def test_all_ways_busy(dut):
    """Sixteen held lines fill a set, a miss waits and takes the way released"""
    env = await start(dut, 5, generate=False)
    set_index = 7
    held = []
    for way in range(P.NUM_WAYS):
        line = env.amap.line_of(env.slice_id, set_index, 100 + way)
        held.append(env.request(HARTS[way % len(HARTS)], line, RU, hold=True))
    await env.run_until(env.idle, 400, "sixteen fills")
    assert all(t.mode == P.STM_ACTIVE for t in held), "a fill of the empty set did not start"
    assert len(resident(env, set_index)) == P.NUM_WAYS

    # A seventeenth line finds every allowed way busy
    line = env.amap.line_of(env.slice_id, set_index, 200)
    waiter = env.request(HARTS[1], line, RS, hold=True)
    await env.run_until(env.idle, 200, "the waiting miss")
    assert env.stats.get("WAIT_SET", 0) >= 1, "the miss did not wait for its set"
    await env.run(30)
    assert waiter.mode == P.STM_WAIT_SET, "the miss went ahead while every way was busy"

    # Release one holder and the miss takes that way
    freed = held[9]
    env.release(freed)
    await env.run_until(lambda: waiter.mode == P.STM_ACTIVE, 200, "the miss going ahead")
    assert waiter.way == freed.way, f"the miss took way {waiter.way}, not the released way {freed.way}"
    for tracker in held:
        if tracker.ident in env.trackers:
            env.release(tracker)
    env.release(waiter)
    await env.drain()
    report(env, "WAIT_SET", "replays", "evictions")


@cocotb.test()
async def test_wbb_not_free(dut):
    """Dirty victims and cleans wait while no writeback buffer entry is free"""
    env = await start(dut, 6)
    env.sets_used = [1, 4]
    env.tags = list(range(1, 40))
    env.op_weights = {RS: 10, RU: 30, WB: 25, EC: 5, CI: 5, P.REQ_CLEAN_SHARED: 5}
    env.max_cycles = 16000
    for _ in range(6):
        env.force_wbb_free = 0
        await env.run(700)
        env.force_wbb_free = None
        await env.run(500)
    await env.drain()
    report(env, "WAIT_WBB", "claims", "replays")


@cocotb.test()
async def test_directory_updates(dut):
    """Trackers rewrite their ways often, and later requests see the new rows"""
    env = await start(dut, 7)
    env.p_dirupd = 0.9
    env.sets_used = [0, 6, 13]
    env.max_cycles = 12000
    await env.run(7000)
    await env.drain()
    report(env, "UPDATED", "dirupds", "hits")


@cocotb.test()
async def test_walk_starvation(dut):
    """Initialization goes on while new requests keep S0 busy"""
    env = TagpipeEnv(dut, SEED_BASE + 8 + cocotb.RANDOM_SEED, dut._log)
    await env.reset()
    env.p_request = 1.0
    env.op_weights = {RS: 10, RU: 4, EC: 2}
    last_ack = 0
    acked = 0
    longest = 0
    while env.sample["mt_init_done_o"] != 1:
        await env.step()
        # Requests go only to rows already written
        env.sets_used = list(range(env.inits_acked)) or [0]
        env.generate = env.inits_acked > 0
        if env.inits_acked != acked:
            longest = max(longest, env.cycle - last_ack)
            last_ack, acked = env.cycle, env.inits_acked
        assert env.cycle - last_ack <= 40, "the initialization walk starved"
    env.log.info("longest gap between initialized rows: %d cycles", longest)
    await env.run(500)
    await env.drain()
    assert env.stats.get("requests", 0) > env.sets, "requests did not compete with the walk"
    report(env, "ACTIVE")


@cocotb.test()
async def test_back_to_back_rate(dut):
    """One operation per cycle while neighbouring operations use different sets"""
    env = await start(dut, 10, generate=False)
    env.p_look_extra = 0.0
    env.p_dirupd = 0.0
    lines = [env.amap.line_of(env.slice_id, set_index, 50 + set_index) for set_index in range(env.sets)]
    for line in lines:
        env.queue(HARTS[0], line, RS)
    await env.drain()
    for line in lines:
        env.queue(HARTS[0], line, EC)
    await env.drain()

    # Cleans of clean lines finish at S4 and still write their rows
    count = 32 * env.sets
    first = len(env.accepted_at)
    done_before = env.stats.get("DONE", 0)
    for index in range(count):
        env.queue(HARTS[1 + index % 7], lines[index % env.sets], P.REQ_CLEAN_SHARED)
    await env.drain()
    cycles = env.accepted_at[-1] - env.accepted_at[first] + 1
    rate = count / cycles
    env.log.info("%d operations in %d cycles, %.3f a cycle", count, cycles, rate)
    assert env.stats.get("DONE", 0) - done_before == count, "a clean of a clean line did not finish at S4"
    assert rate >= 0.95, f"the pipeline took {rate:.3f} operations a cycle"
    report(env, "DONE")


async def quiet_write(env, set_index, hart):
    # One read hit of a resident line writes the row, promoting its RRPV
    await env.drain()
    for entry in env.model.row(set_index):
        if entry.state in (P.HST_S, O, M) and not entry.sharers >> hart & 1:
            line = env.amap.line_of(env.slice_id, set_index, entry.tag)
            env.request(hart, line, RS)
            await env.drain()
            return line
    raise AssertionError(f"set {set_index} has no line that a read from hart {hart} would hit")


async def fill_set(env, set_index, count):
    # Bring lines into a set and leave them shared
    for index in range(count):
        line = env.amap.line_of(env.slice_id, set_index, 300 + index)
        env.request(HARTS[index % 4], line, RS)
        env.request(HARTS[4 + index % 4], line, RS)
    await env.drain()


async def inject(env, way, bit_a, bit_b, ways=()):
    # Arm one injection while the write queue is empty
    mask = 1 << way
    for other in ways:
        mask |= 1 << other
    env.poke(tp_inject_i=1, tp_inject_ways_i=mask, tp_inject_bit_a_i=bit_a, tp_inject_bit_b_i=bit_b)
    await env.step()
    env.poke(tp_inject_i=0)
    await env.step()


@cocotb.test()
async def test_directory_ecc(dut):
    """Injected single and double errors: correction, fencing, error plans and clears"""
    env = await start(dut, 9, generate=False)
    # An update would read the damaged row before the test expects it
    env.p_dirupd = 0.0
    way_bits = 3 + env.amap.tag_w + P.NUM_HARTS + P.RRPV_W + P.PART_W + (P.ECC_CHECK_W if env.ecc_en else 0)
    reader = HARTS[7]

    # Single error in a resident way: corrected and reported once
    await fill_set(env, 3, 6)
    way = 2
    await inject(env, way, 5, 5)
    await quiet_write(env, 3, reader)
    if env.ecc_en:
        env.model.damage_way(3, way, double=False, bits=(5,))
    env.request(HARTS[6], env.amap.line_of(env.slice_id, 3, 300 + way), RS)
    await env.drain()
    if env.ecc_en:
        assert env.stats.get("ecc_single", 0) == 1, "the single error was not reported"
    env.request(HARTS[5], env.amap.line_of(env.slice_id, 3, 300 + way), RU)
    await env.drain()

    # Double error: the way is fenced and a miss in that set gets an error
    await fill_set(env, 8, 5)
    way = 1
    await inject(env, way, 0, way_bits - 1)
    await quiet_write(env, 8, reader)
    if env.ecc_en:
        env.model.damage_way(8, way, double=True, bits=(0, way_bits - 1))
    env.request(HARTS[2], env.amap.line_of(env.slice_id, 8, 300 + way), RS)
    env.request(HARTS[3], env.amap.line_of(env.slice_id, 8, 300 + 3), RS)
    env.request(HARTS[3], env.amap.line_of(env.slice_id, 8, 999), RU)
    await env.drain()
    fences = env.sample["tp_fence_valid_o"]
    if env.ecc_en:
        assert env.stats.get("ecc_double", 0) == 1, "the double error was not reported"
        assert env.stats.get("errors", 0) >= 2, "misses in the fenced set were served"
        assert fences == 0b0001, f"fence table {fences:#x} after one double error"
    else:
        assert fences == 0 and not env.stats.get("errors"), "errors without ECC"

    # Fill the table, then one more double error finds it full
    for index, set_index in enumerate((10, 12, 14, 15)):
        await fill_set(env, set_index, 3)
        await inject(env, index, 1, 2)
        await quiet_write(env, set_index, reader)
        if env.ecc_en:
            env.model.damage_way(set_index, index, double=True, bits=(1, 2))
        env.request(HARTS[0], env.amap.line_of(env.slice_id, set_index, 777), RS)
        await env.drain()
    if env.ecc_en:
        assert env.stats.get("ecc_double", 0) == 5
        assert env.sample["tp_fence_valid_o"] == 0b1111, "the fence table is not full"
        assert env.model.fences.count(None) == 0

    # Clear the first fence, and misses in its set are served again
    env.poke(tp_fence_clear_i=1, tp_fence_clear_index_i=0)
    await env.step()
    env.poke(tp_fence_clear_i=0)
    await env.step()
    if env.ecc_en:
        env.model.clear_fence(0)
    errors = env.stats.get("errors", 0)
    env.request(HARTS[1], env.amap.line_of(env.slice_id, 8, 1234), RS)
    await env.drain()
    assert env.stats.get("errors", 0) == errors, "a miss after the fence clear got an error"
    if env.ecc_en:
        assert env.sample["tp_fence_valid_o"] == 0b1110
    report(env, "ACTIVE")


def check_fence_table(env):
    # Each entry's set and way against the model's table
    valid = int(env.dut.tp_fence_valid_o.value)
    sets = int(env.dut.tp_fence_set_o.value)
    ways = int(env.dut.tp_fence_way_o.value)
    for index, expected in enumerate(env.model.fences):
        got = None
        if valid >> index & 1:
            got = ((sets >> (index * env.amap.set_w)) & ((1 << env.amap.set_w) - 1),
                   (ways >> (index * P.WAY_W)) & ((1 << P.WAY_W) - 1))
        assert got == expected, f"fence entry {index} holds {got}, expected {expected}"


@cocotb.test()
async def test_fence_exact_way(dut):
    """A fenced way is never matched, while every good way of its full set still hits"""
    env = await start(dut, 11, generate=False)
    env.p_dirupd = 0.0
    way_bits = 3 + env.amap.tag_w + P.NUM_HARTS + P.RRPV_W + P.PART_W + (P.ECC_CHECK_W if env.ecc_en else 0)
    set_index = 5
    reader = HARTS[7]

    # Fill every way of the set, then damage two ways in turn
    await fill_set(env, set_index, P.NUM_WAYS)
    assert len(resident(env, set_index)) == P.NUM_WAYS, "the set did not fill"
    lines = {way: env.amap.line_of(env.slice_id, set_index, entry.tag)
             for way, entry in enumerate(env.model.row(set_index))}
    for damaged in (2, 11):
        await inject(env, damaged, 0, way_bits - 1)
        await quiet_write(env, set_index, reader)
        if env.ecc_en:
            env.model.damage_way(set_index, damaged, double=True, bits=(0, way_bits - 1))

        # Every line in a good way hits, the damaged line misses with an error
        for way, line in lines.items():
            env.request(HARTS[way % 6], line, RS)
            await env.drain()
        check_fence_table(env)
    if env.ecc_en:
        assert env.model.fenced_ways(set_index) == {2, 11}
        assert env.stats.get("ecc_double", 0) == 2
        assert env.stats.get("errors", 0) >= 2, "the damaged lines were served"
    report(env, "hits")


async def damage_in_ram(env, set_index, ways, bits):
    # Flip the same two bits of several ways of one stored row, as a fault in the RAM would
    await env.drain()
    for way in ways:
        env.flip_stored(set_index, way, bits)
        env.model.damage_way(set_index, way, double=True, bits=bits)
    await env.step()


async def clear_fences(env, entries):
    # Free fence entries one write at a time
    for index in entries:
        env.poke(tp_fence_clear_i=1, tp_fence_clear_index_i=index)
        await env.step()
        env.poke(tp_fence_clear_i=0)
        await env.step()
        env.model.clear_fence(index)
    check_fence_table(env)


@cocotb.test()
async def test_double_errors_one_row(dut):
    """Double errors in two or three ways of one row: fences in way order, lost lines and the report"""
    env = await start(dut, 15, generate=False)
    if not env.ecc_en:
        pytest.skip("ECC_EN is 0 in this build, so a flipped directory bit is not detected")
    env.p_dirupd = 0.0
    layout = env.model.layout

    # Flip two sharer bits, so the state and partition read from each way are exact
    bits = (layout.WYF_SHARERS_LSB + 1, layout.WYF_SHARERS_LSB + 4)

    # Set, damaged ways, fence entries freed before the case, free entries expected then
    cases = (
        ("two ways, table empty", 6, (1, 5), (), 4),
        ("three ways, table empty", 7, (2, 4, 7), (0, 1), 4),
        ("two ways, one entry left", 9, (3, 6), (), 1),
        ("three ways, one entry left", 11, (1, 2, 6), (1,), 1),
        ("two ways, table full", 13, (0, 4), (), 0),
    )
    for name, set_index, ways, freed, free in cases:
        count = len(ways)
        await clear_fences(env, freed)
        assert env.model.fences.count(None) == free, f"{name}: {env.model.fences.count(None)} free entries"
        await fill_set(env, set_index, 8)
        row = env.model.row(set_index)
        assert all(row[way].state != I for way in ways), f"{name}: a chosen way holds no line"
        lines = [env.amap.line_of(env.slice_id, set_index, row[way].tag) for way in ways]
        env.log.info("%s: set %d, ways %s of partitions %s, %d free fence entries", name, set_index, ways,
                     [row[way].apart for way in ways], free)
        lost_before = env.stats.get("lost_lines", 0)
        reports_before = env.stats.get("ecc_double", 0)
        await damage_in_ram(env, set_index, ways, bits)

        # A miss reads the row, every damaged way leaves in that cycle, and the report counts them
        env.request(HARTS[1], env.amap.line_of(env.slice_id, set_index, 900 + set_index), RS)
        await env.drain()
        lost = env.stats.get("lost_lines", 0) - lost_before
        assert lost == count, f"{name}: {lost} lost lines reported, expected {count}"
        assert env.stats.get("ecc_double", 0) == reports_before + 1, f"{name}: the row was not reported once"
        assert all(env.model.row(set_index)[way].state == I for way in ways), f"{name}: a damaged way stayed valid"

        # The lowest ways took the free entries, in entry order
        check_fence_table(env)
        fenced = sorted(env.model.fenced_ways(set_index))
        assert fenced == list(ways[:free]), f"{name}: ways {fenced} fenced, expected {list(ways[:free])}"
        env.log.info("%s: ways %s fenced, fence table %#x", name, fenced, env.sample["tp_fence_valid_o"])

        # The lost lines miss, with an error while the set holds a fenced way
        errors_before = env.stats.get("errors", 0)
        for line in lines:
            env.request(HARTS[2], line, RS)
            await env.drain()
        if fenced:
            assert env.stats.get("errors", 0) - errors_before == count, f"{name}: a lost line was served"
    assert env.sample["tp_fence_valid_o"] == 0b1111
    report(env, "lost_lines", "allocs", "errors")


@cocotb.test()
async def test_injected_ways(dut):
    """One injection damages three ways of a row, and all three are fenced"""
    env = await start(dut, 16, generate=False)
    if not env.ecc_en:
        pytest.skip("ECC_EN is 0 in this build, so an injection is not detected")
    env.p_dirupd = 0.0
    layout = env.model.layout
    set_index = 4
    bits = (layout.WYF_SHARERS_LSB + 2, layout.WYF_SHARERS_LSB + 7)

    # Damage ways 9, 1 and 4 through the port, way 9 named on its own and the others by mask
    await fill_set(env, set_index, 10)
    ways = (1, 4, 9)
    await inject(env, 9, bits[0], bits[1], ways=(1, 4))
    await quiet_write(env, set_index, HARTS[7])
    for way in ways:
        env.model.damage_way(set_index, way, double=True, bits=bits)
    env.request(HARTS[3], env.amap.line_of(env.slice_id, set_index, 950), RS)
    await env.drain()
    check_fence_table(env)
    assert sorted(env.model.fenced_ways(set_index)) == list(ways), "the injected ways were not all fenced"
    assert env.sample["tp_fence_valid_o"] == 0b0111
    report(env, "lost_lines", "ecc_double")


def walk_lines(env, chosen):
    # Lines of the model directory that a walk with this choice would select
    found = []
    for set_index in range(env.sets):
        for way, entry in enumerate(env.model.row(set_index)):
            if entry.state != I and chosen(way, entry):
                found.append((set_index, way, entry.state))
    return found


@cocotb.test()
async def test_flush_walk(dut):
    """A flush by partition while requests go on, then a quiet one that leaves the partition empty"""
    env = await start(dut, 12)
    env.max_cycles = 30000
    env.p_walk_take = 0.5
    await env.run(3000)
    part = env.hart_part[HARTS[2]]
    env.log.info("partition %d holds %d lines before the walk", part,
                 len(walk_lines(env, lambda way, entry: entry.apart == part)))

    # Flush under traffic
    env.start_walk(flush=1, by_part=1, part=part, ways=0)
    await env.wait_walk(6000)
    await env.drain()

    # Flush again with no traffic, so nothing can refill the partition
    left = walk_lines(env, lambda way, entry: entry.apart == part)
    env.log.info("partition %d holds %d lines after the first walk", part, len(left))
    env.p_walk_take = 1.0
    env.start_walk(flush=1, by_part=1, part=part, ways=0)
    await env.wait_walk(6000)
    await env.drain()
    left = walk_lines(env, lambda way, entry: entry.apart == part)
    assert not left, f"partition {part} still holds {left}"
    report(env, "walk_lines", "ACTIVE", "hits")


@cocotb.test()
async def test_clean_walk(dut):
    """A clean by ways while requests go on, then a quiet one that leaves no owned or dirty line"""
    env = await start(dut, 13)
    env.max_cycles = 30000
    ways = 0x0F0F
    await env.run(3000)

    def dirty(way, entry):
        return bool(ways >> way & 1) and entry.state in (E, O, M)

    # Clean under traffic, with the walk held off trackers at random
    env.p_walk_take = 0.3
    env.start_walk(flush=0, by_part=0, part=0, ways=ways)
    await env.wait_walk(6000)
    await env.drain()

    # Clean with no traffic, so no line can be dirtied again. The stand-in trackers must not
    # invalidate lines on their own here, because the count of resident lines is checked.
    env.p_walk_take = 1.0
    env.p_dirupd = 0.0
    before = len(walk_lines(env, lambda way, entry: bool(ways >> way & 1)))
    env.start_walk(flush=0, by_part=0, part=0, ways=ways)
    await env.wait_walk(6000)
    await env.drain()
    assert not walk_lines(env, dirty), "a selected line is still owned or dirty after a quiet clean"
    after = len(walk_lines(env, lambda way, entry: bool(ways >> way & 1)))
    assert after == before, f"a clean changed the number of resident lines from {before} to {after}"
    report(env, "walk_lines")


@cocotb.test()
async def test_empty_walk_time(dut):
    """A walk that selects nothing ends within the stated bound"""
    env = await start(dut, 14, generate=False)
    env.start_walk(flush=1, by_part=0, part=0, ways=0)
    cycles = await env.wait_walk(8 * env.sets + 64)
    assert cycles <= 8 * env.sets + 64, f"an empty walk took {cycles} cycles"


@cocotb.test()
async def test_atomics(dut):
    """Atomics from listed and unlisted harts against every home state, among reads and evictions"""
    env = await start(dut, 17)
    env.sets_used = [3, 6, 10]
    env.tags = list(range(1, 24))
    env.op_weights = {RS: 20, RU: 6, CU: 4, WB: 6, EC: 10, CS: 6, AM: 20}
    env.max_cycles = 14000
    await env.run(7000)
    await env.drain()

    # Every atomic row of the plan table was met, missing or hitting in each state
    seen = {(state, listed) for op, state, listed, err in env.rows_seen if op == AM and not err}
    env.log.info("atomic rows checked (state or -1 for a miss, listed): %s", sorted(seen))
    wanted = {(-1, 0), (S, 0), (S, 1), (E, 0), (E, 1), (O, 0), (O, 1), (M, 0)}
    missing = wanted - seen
    assert not missing, f"no atomic met the rows {sorted(missing)}"
    report(env, "ACTIVE", "hits", "allocs", "evictions", "WAIT_LINE")


@cocotb.test()
async def test_atomic_fenced_miss(dut):
    """An atomic that misses in a set with a fenced way gets the error plan, and one that hits is served"""
    env = await start(dut, 18, generate=False)
    if not env.ecc_en:
        pytest.skip("ECC_EN is 0 in this build, so no way is fenced")
    env.p_dirupd = 0.0
    layout = env.model.layout
    set_index = 9
    bits = (layout.WYF_SHARERS_LSB + 1, layout.WYF_SHARERS_LSB + 4)

    # Damage one way, and two atomics to absent lines of the set miss
    await fill_set(env, set_index, 6)
    resident_line = env.amap.line_of(env.slice_id, set_index, env.model.row(set_index)[4].tag)
    await damage_in_ram(env, set_index, (2,), bits)
    errors = env.stats.get("errors", 0)
    for tag in (901, 902):
        env.request(HARTS[3], env.amap.line_of(env.slice_id, set_index, tag), AM)
        await env.drain()
    assert env.stats.get("errors", 0) - errors == 2, "an atomic miss in the fenced set was served"
    assert env.model.fenced_ways(set_index) == {2}
    assert (AM, -1, 0, 1) in env.rows_seen

    # An atomic to a line in a good way hits, and a later read finds the line M with no sharers
    assert (RS, M, 0, 0) not in env.rows_seen
    env.request(HARTS[5], resident_line, AM)
    await env.drain()
    env.request(HARTS[6], resident_line, RS)
    await env.drain()
    assert (RS, M, 0, 0) in env.rows_seen, "the read after the atomic did not find the line M{}"
    assert env.stats.get("errors", 0) - errors == 2, "an atomic hit in the fenced set got an error"
    report(env, "errors", "hits")
