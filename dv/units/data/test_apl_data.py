# Data array unit tests

import cocotb

from data_env import DataEnv, P, field

READ_SLOTS = 2
OUT_DEPTH = 4
BEATS = 2


def pattern(tag):
    """A beat whose eight 32-bit words all differ and name the tag"""
    return sum(((tag << 8) | word) << (32 * word) for word in range(P.DATA_W // 32))


async def setup(dut):
    env = DataEnv(dut, dut._log)
    await env.begin()
    return env


@cocotb.test()
async def test_fill_waits_for_readout(dut):
    """A fill that arrives before its dirty victim's read-out job waits with RREADY low"""
    env = await setup(dut)
    set_index, way, wbb = 5, 3, 5
    old = [pattern(0xA0), pattern(0xA1)]
    new = [pattern(0xB0), pattern(0xB1)]
    await env.write_line(1, set_index, way, old)

    # Start the miss with an M victim, then send its expectation and fill at once
    vic_line = env.line(set_index, tag=1)
    env.start(2, vic_line, way, P.HST_M)
    await env.cycles(1)
    env.trk_jobs.append(env.djob(P.DJK_EXP_FILL, 2, env.line(set_index, tag=2), way, hart=4, txn=7,
                                 to_hart=1, to_array=1))
    env.trk_jobs.append(env.djob(P.DJK_EXP_FILL, 3, env.line(9), 0, to_array=1))
    for beat in range(BEATS):
        env.fills.append(env.fill(2, beat, new[beat]))
    env.fills.append(env.fill(3, 0, pattern(0xC0)))
    env.fills.append(env.fill(3, 1, pattern(0xC1)))

    # Nothing of the fill may move while the read-out job is missing
    await env.cycles(40)
    env.log.info("cycle %d: read-out held back for 40 cycles, fill ready low for %d", env.cycle,
                 env.fill_ready_low)
    assert not env.done(P.DJK_EXP_FILL, 2), "the fill completed before its victim was read out"
    assert not [f for f in env.dato_flits if f[1] == 2], "fill data left before the victim was read out"
    assert not env.wbb_writes, "a writeback buffer write without a read-out job"
    assert env.fill_ready_low >= 30, f"fill ready was low for only {env.fill_ready_low} cycles"
    assert not [f for f in env.fills_taken if f[1] == 3], "a later fill passed the held one"

    # Send the read-out and let everything finish
    env.ev_jobs.append(env.djob(P.DJK_RD_WBB, 2, vic_line, way, wbb=wbb))
    await env.until(lambda: env.done(P.DJK_EXP_FILL, 2) and env.done(P.DJK_RD_WBB, 2)
                    and env.done(P.DJK_EXP_FILL, 3), 200, "read-out and fills")
    env.log.info("cycle %d: read-out and fills done", env.cycle)

    # The buffer got the old line and the requester the new one, each beat read before it was filled
    written = {beat: data for _, entry, beat, data in env.wbb_writes if entry == wbb}
    assert written == {0: old[0], 1: old[1]}, "the read-out did not return the victim's data"
    sent = {beat: (cycle, data) for cycle, trk, beat, data, _ in env.dato_flits if trk == 2}
    assert {beat: data for beat, (_, data) in sent.items()} == {0: new[0], 1: new[1]}, "wrong fill data"
    for beat in range(BEATS):
        read_at = [c for c, kind, trk, last in env.read_issues if kind == P.DJK_RD_WBB and trk == 2 and
                   last == beat]
        assert read_at and read_at[0] < sent[beat][0], f"beat {beat} was filled before the read-out read it"

    got = await env.read_line(4, set_index, way)
    assert got == new, "the array does not hold the fill"
    env.log.info("cycle %d: array holds the fill, victim went to entry %d", env.cycle, wbb)


@cocotb.test()
async def test_clean_victim_fill_not_held(dut):
    """A fill beside a clean victim moves at once, with no read-out"""
    env = await setup(dut)
    set_index, way = 6, 2
    await env.write_line(1, set_index, way, [pattern(0xD0), pattern(0xD1)])
    env.start(2, env.line(set_index, tag=1), way, P.HST_E)
    await env.cycles(1)
    env.trk_jobs.append(env.djob(P.DJK_EXP_FILL, 2, env.line(set_index, tag=2), way, hart=1, txn=1,
                                 to_hart=1, to_array=1))
    env.fills.append(env.fill(2, 0, pattern(0xE0)))
    env.fills.append(env.fill(2, 1, pattern(0xE1)))
    started = env.cycle
    await env.until(lambda: env.done(P.DJK_EXP_FILL, 2), 20, "fill beside a clean victim")
    env.log.info("fill beside a clean victim took %d cycles", env.cycle - started)
    assert not env.wbb_writes
    got = await env.read_line(3, set_index, way)
    assert got == [pattern(0xE0), pattern(0xE1)]


@cocotb.test()
async def test_readout_ahead_of_hit_reads(dut):
    """Victim read-outs pass hit reads that wait in the read queue behind a stalled DAT out"""
    env = await setup(dut)
    victims = [20, 21, 22]
    hits = list(range(10, 16))
    for index, trk in enumerate(victims):
        await env.write_line(1 + index, 1 + index, 4, [pattern(0x10 + 2 * index), pattern(0x11 + 2 * index)])
    for index, trk in enumerate(victims):
        env.start(trk, env.line(1 + index), 4, P.HST_O)
        await env.cycles(1)

    # Stall DAT out so that hit reads fill its queue and both read slots, then queue the read-outs
    env.dato_ready = 0
    for trk in hits:
        env.trk_jobs.append(env.djob(P.DJK_RD_HART, trk, env.line(1), 4, hart=2, txn=trk, to_hart=1))
    await env.cycles(12)
    for index, trk in enumerate(victims):
        env.ev_jobs.append(env.djob(P.DJK_RD_WBB, trk, env.line(1 + index), 4, wbb=index))
    await env.cycles(12)
    stalled = len(env.wbb_writes)
    env.log.info("cycle %d: %d read-out beats written while DAT out was stalled", env.cycle, stalled)
    env.dato_ready = 1
    await env.until(lambda: all(env.done(P.DJK_RD_WBB, t) for t in victims) and
                    all(env.done(P.DJK_RD_HART, t) for t in hits), 300, "reads")

    # Reads that fit DAT out's queue and the slots went before the read-outs came, the rest after
    ahead = (OUT_DEPTH + READ_SLOTS * BEATS) // BEATS
    last_readout = max(c for c, kind, _, _ in env.read_issues if kind == P.DJK_RD_WBB)
    for trk in hits[ahead:]:
        first = min(c for c, kind, t, _ in env.read_issues if kind == P.DJK_RD_HART and t == trk)
        env.log.info("hit read of tracker %d issued at cycle %d, read-outs ended at cycle %d", trk, first,
                     last_readout)
        assert first > last_readout, f"hit read of tracker {trk} went ahead of a queued read-out"
    for index, trk in enumerate(victims):
        written = {beat: data for _, entry, beat, data in env.wbb_writes if entry == index}
        assert written == {0: pattern(0x10 + 2 * index), 1: pattern(0x11 + 2 * index)}
    got = {(t, beat): data for _, t, beat, data, _ in env.dato_flits}
    for trk in hits:
        assert [got[(trk, 0)], got[(trk, 1)]] == [pattern(0x10), pattern(0x11)], f"hit read of tracker {trk}"
    env.log.info("cycle %d: %d read beats issued", env.cycle, len(env.read_issues))
