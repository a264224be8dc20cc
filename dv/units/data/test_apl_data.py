# Data array unit tests

import cocotb

from data_env import DataEnv, Early, P, field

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


async def stall_hit_reads(env, hit_set, hit_way):
    """Stall DAT out and send six hit reads, which fill its queue and both read slots"""
    env.dato_ready = 0
    hits = list(range(10, 16))
    for trk in hits:
        env.trk_jobs.append(env.djob(P.DJK_RD_HART, trk, env.line(hit_set), hit_way, hart=2, txn=trk, to_hart=1))
    await env.until(lambda: not env.trk_jobs, 40, "hit read jobs taken")
    await env.cycles(4)
    return hits


@cocotb.test()
async def test_inbound_waits_for_readout(dut):
    """Stash data into a dirty victim's way waits for a read-out that hit reads hold back on a stalled DAT out"""
    env = await setup(dut)
    set_index, way, wbb = 7, 9, 3
    hit_set, hit_way = 8, 2
    old = [pattern(0x50), pattern(0x51)]
    new = [pattern(0x58), pattern(0x59)]
    hit_line = [pattern(0x5A), pattern(0x5B)]
    await env.write_line(1, set_index, way, old)
    await env.write_line(4, hit_set, hit_way, hit_line)
    vic_line = env.line(set_index, tag=1)
    env.start(2, vic_line, way, P.HST_M)
    await env.cycles(1)

    # Stall DAT out so that hit reads fill its queue and both read slots
    hits = await stall_hit_reads(env, hit_set, hit_way)

    # Queue the read-out, then the expectation and both data beats at once, and a later write behind them
    env.ev_jobs.append(env.djob(P.DJK_RD_WBB, 2, vic_line, way, wbb=wbb))
    env.trk_jobs.append(env.djob(P.DJK_EXP_ARRAY, 2, env.line(set_index, tag=2), way, hart=6, to_array=1,
                                 pull=1))
    env.trk_jobs.append(env.djob(P.DJK_EXP_ARRAY, 3, env.line(11), 1, hart=7, to_array=1, pull=1))
    await env.cycles(1)
    for beat in range(BEATS):
        env.dats.append(env.write_data(2, beat, new[beat], hart=6))
    for beat in range(BEATS):
        env.dats.append(env.write_data(3, beat, pattern(0x5C + beat), hart=7))
    await env.cycles(40)
    env.log.info("cycle %d: DAT out stalled for 40 cycles with the data queued, %d inbound writes, %d read-out "
                 "beats", env.cycle, len(env.second_writes), len(env.wbb_writes))
    assert not env.wbb_writes, "the read-out went ahead of hit reads that held both slots"
    assert not env.second_writes, "inbound data was written while its victim's read-out waited"
    assert not env.done(P.DJK_EXP_ARRAY, 2), "the data completed before its victim was read out"

    # Let DAT out drain, then everything must finish
    env.dato_ready = 1
    await env.until(lambda: env.done(P.DJK_RD_WBB, 2) and env.done(P.DJK_EXP_ARRAY, 2)
                    and env.done(P.DJK_EXP_ARRAY, 3) and all(env.done(P.DJK_RD_HART, t) for t in hits), 300,
                    "read-out, inbound data and hit reads")
    env.log.info("cycle %d: read-out, inbound data and hit reads done", env.cycle)

    # The buffer got the old line, each beat read before the inbound beat was written
    written = {beat: data for _, entry, beat, data in env.wbb_writes if entry == wbb}
    assert written == {0: old[0], 1: old[1]}, "the read-out did not return the victim's data"
    writes = [c for c, amo, _, _ in env.second_writes if not amo]
    for beat in range(BEATS):
        read_at = [c for c, kind, trk, last in env.read_issues if kind == P.DJK_RD_WBB and trk == 2 and
                   last == beat]
        assert read_at and read_at[0] < min(writes), f"beat {beat} was overwritten before the read-out read it"
    got = {(t, beat): data for _, t, beat, data, _ in env.dato_flits}
    for trk in hits:
        assert [got[(trk, 0)], got[(trk, 1)]] == hit_line, f"hit read of tracker {trk}"
    assert await env.read_line(20, set_index, way) == new, "the array does not hold the inbound data"
    assert await env.read_line(21, 11, 1) == [pattern(0x5C), pattern(0x5D)], "the later write was lost"
    env.log.info("cycle %d: victim went to entry %d, the array holds the inbound line", env.cycle, wbb)


# Atomics

AMO_OPS = {
    "swap": P.AMO_SWAP, "add": P.AMO_ADD, "and": P.AMO_AND, "or": P.AMO_OR, "xor": P.AMO_XOR,
    "min": P.AMO_MIN, "max": P.AMO_MAX, "minu": P.AMO_MINU, "maxu": P.AMO_MAXU,
}
AMO_SIZES = {4: P.AMO_SIZE_4, 8: P.AMO_SIZE_8}

# Cycles from an atomic's bank read to its write
AMO_WRITE_DELAY = 5


def signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) else value


def atomic_new(op, size, old, operand):
    bits = 8 * size
    mask = (1 << bits) - 1
    old &= mask
    operand &= mask
    results = {
        "swap": operand,
        "add": (old + operand) & mask,
        "and": old & operand,
        "or": old | operand,
        "xor": old ^ operand,
        "min": old if signed(old, bits) <= signed(operand, bits) else operand,
        "max": old if signed(old, bits) >= signed(operand, bits) else operand,
        "minu": min(old, operand),
        "maxu": max(old, operand),
    }
    return results[op]


class Atomic:
    """One atomic on a line whose two beats the test knows, and what it must leave behind"""

    def __init__(self, trk, set_index, way, op, size, offset, operand, beats, hart=3, txn=9):
        self.trk = trk
        self.set_index = set_index
        self.way = way
        self.op = op
        self.size = size
        self.offset = offset
        self.operand = operand
        self.hart = hart
        self.txn = txn
        self.beat = offset >> 5
        bits = 8 * size
        shift = 8 * (offset % 32)
        old = (beats[self.beat] >> shift) & ((1 << bits) - 1)
        self.old = signed(old, bits) & ((1 << 64) - 1)
        new = atomic_new(op, size, old, operand)
        self.after = list(beats)
        self.after[self.beat] = (beats[self.beat] & ~(((1 << bits) - 1) << shift)) | (new << shift)
        self.started = None

    def attr(self):
        return ((AMO_OPS[self.op] << P.AMF_OP_LSB) | (AMO_SIZES[self.size] << P.AMF_SIZE_LSB)
                | (self.offset << P.AMF_OFFSET_LSB))

    def name(self):
        return f"tracker {self.trk} {self.op}.{self.size} at offset {self.offset}"


def done_since(env, kind, trk, cycle):
    return [(c, e) for c, k, t, e in env.ddone_errs if k == kind and t == trk and c >= cycle]


async def send_operand(env, atomic):
    """Decode's attributes, the operand expectation and the hart's WriteData, with junk above the operand"""
    writes_before = len(env.second_writes)
    env.attr_next = (atomic.trk, atomic.attr())
    env.trk_jobs.append(env.djob(P.DJK_EXP_AMO, atomic.trk, 0, 0, hart=atomic.hart))
    await env.cycles(3)
    junk = env_rng(atomic).getrandbits(P.DATA_W) & ~((1 << (8 * atomic.size)) - 1)
    started = env.cycle
    env.dats.append(env.write_data(atomic.trk, 0, atomic.operand | junk, hart=atomic.hart))
    await env.until(lambda: done_since(env, P.DJK_EXP_AMO, atomic.trk, started), 50,
                    f"operand of {atomic.name()}")
    assert len(env.second_writes) == writes_before, f"operand of {atomic.name()} was written into the array"


def env_rng(atomic):
    import random
    return random.Random(atomic.trk * 1000 + atomic.offset)


def start_atomic(env, atomic, err=0):
    atomic.started = env.cycle
    env.trk_jobs.append(env.djob(P.DJK_AMO, atomic.trk, env.line(atomic.set_index), atomic.way, hart=atomic.hart,
                                 txn=atomic.txn, err=err))


async def finish_atomic(env, atomic):
    await env.until(lambda: done_since(env, P.DJK_AMO, atomic.trk, atomic.started), 100, atomic.name())
    await env.cycles(4)


def check_atomic(env, atomic, err=False, write=True):
    """One read of the right beat, one AtomicData, the write in the slot of the read, the completion after it"""
    reads = [(c, last) for c, kind, t, last in env.read_issues
             if kind == P.DJK_AMO and t == atomic.trk and c >= atomic.started]
    assert len(reads) == 1, f"{atomic.name()}: {len(reads)} reads"
    read_cycle, beat = reads[0]
    assert beat == atomic.beat, f"{atomic.name()}: read beat {beat}"
    claim = [c for cycle, t, c in env.read_claims if cycle == read_cycle][0]
    flits = [f for f in env.atomic_flits if f.trk == atomic.trk and f.cycle >= atomic.started]
    assert len(flits) == 1, f"{atomic.name()}: {len(flits)} AtomicData flits"
    flit = flits[0]
    assert (flit.hart, flit.txn, flit.beat, flit.grant) == (atomic.hart, atomic.txn, atomic.beat, P.GRANT_NONE), \
        f"{atomic.name()}: AtomicData fields {(flit.hart, flit.txn, flit.beat, flit.grant)}"
    assert flit.err == int(err), f"{atomic.name()}: AtomicData error flag {flit.err}"
    expected_data = 0 if err else atomic.old
    assert flit.data == expected_data, f"{atomic.name()}: AtomicData {flit.data:#x}, expected {expected_data:#x}"
    dones = done_since(env, P.DJK_AMO, atomic.trk, atomic.started)
    assert len(dones) == 1 and dones[0][1] == int(err), f"{atomic.name()}: completions {dones}"
    # Other atomics write in their own slots, so only the slot of this read is looked at
    slot = read_cycle + AMO_WRITE_DELAY
    writes = [(c, cl) for c, amo, cl, _ in env.second_writes if amo and c == slot]
    if write:
        assert claim != 0, f"{atomic.name()}: the read claimed no bank"
        assert writes == [(slot, claim)], f"{atomic.name()}: read at {read_cycle} on banks {claim:#x}, writes {writes}"
        assert dones[0][0] > slot, f"{atomic.name()}: completed before its write"
    else:
        assert not writes, f"{atomic.name()}: wrote {writes}"
    env.log.info("%s: job at cycle %d, read +%d, AtomicData +%d, write +%s, completion +%d", atomic.name(),
                 atomic.started, read_cycle - atomic.started, flit.cycle - atomic.started,
                 slot - atomic.started if write else "none", dones[0][0] - atomic.started)
    return read_cycle, claim


class Readers:
    """Tracker numbers for fills and read-backs, clear of the atomics and victims"""

    def __init__(self):
        self.next = 42

    def take(self):
        self.next = 42 + (self.next - 42 + 1) % 6
        return self.next


@cocotb.test()
async def test_atomic_jobs(dut):
    """Operands go to the store, and an atomic reads, updates and writes back its beat"""
    env = await setup(dut)
    readers = Readers()
    cases = [("add", 8, 0), ("swap", 4, 36), ("min", 4, 4), ("maxu", 8, 56), ("xor", 8, 40), ("max", 4, 28),
             ("minu", 4, 60), ("and", 8, 16), ("or", 4, 8)]
    for index, (op, size, offset) in enumerate(cases):
        set_index, way = 1 + index % 8, index % 16
        beats = [pattern(0x40 + 2 * index) | (1 << 255), pattern(0x41 + 2 * index) | (1 << 127)]
        await env.write_line(readers.take(), set_index, way, beats)
        operand = (0xFFFF_FFF0_8000_0003 * (index + 1)) & ((1 << 64) - 1)
        atomic = Atomic(index, set_index, way, op, size, offset, operand, beats)
        await send_operand(env, atomic)
        start_atomic(env, atomic)
        await finish_atomic(env, atomic)
        check_atomic(env, atomic)
        got = await env.read_line(readers.take(), set_index, way)
        assert got == atomic.after, f"{atomic.name()}: line after the atomic differs"
        env.log.info("cycle %d: %s returned %#x and wrote its beat", env.cycle, atomic.name(), atomic.old)


@cocotb.test()
async def test_atomic_error_job(dut):
    """An atomic job that comes with an error sends AtomicData with the flag and touches no bank"""
    env = await setup(dut)
    readers = Readers()
    beats = [pattern(0x60), pattern(0x61)]
    await env.write_line(readers.take(), 2, 5, beats)
    atomic = Atomic(7, 2, 5, "add", 8, 40, 11, beats)
    await send_operand(env, atomic)
    start_atomic(env, atomic, err=1)
    await finish_atomic(env, atomic)
    _, claim = check_atomic(env, atomic, err=True, write=False)
    assert claim == 0, f"the error job read banks {claim:#x}"
    assert not env.ecc_events, "the error job logged an error"
    assert await env.read_line(readers.take(), 2, 5) == beats, "the error job changed the line"
    env.log.info("cycle %d: error job answered without a read or a write", env.cycle)


async def inject(env, positions):
    dut = env.dut
    dut.rg_inject_pos0_i.value = positions[0]
    dut.rg_inject_pos1_i.value = positions[1] if len(positions) > 1 else positions[0]
    dut.rg_inject_two_i.value = int(len(positions) > 1)
    dut.rg_inject_pos2_i.value = positions[2] if len(positions) > 2 else 0
    dut.rg_inject_three_i.value = int(len(positions) > 2)
    dut.rg_inject_valid_i.value = 1
    await env.cycles(1)
    dut.rg_inject_valid_i.value = 0
    await env.cycles(1)


@cocotb.test()
async def test_atomic_bit_errors(dut):
    """A single flip is corrected into the written beat, a double flip leaves the beat alone"""
    env = await setup(dut)
    readers = Readers()

    # Two flips in the addressed word of beat 0
    beats = [pattern(0x70), pattern(0x71)]
    await inject(env, [64 * 1 + 3, 64 * 1 + 40])
    await env.write_line(readers.take(), 3, 2, beats)
    atomic = Atomic(4, 3, 2, "add", 8, 8, 5, beats)
    await send_operand(env, atomic)
    start_atomic(env, atomic)
    await finish_atomic(env, atomic)
    check_atomic(env, atomic, err=True, write=False)
    events = [e for e in env.ecc_events if e[0] >= atomic.started]
    assert events and all(e[1:] == (1, 3, 2) for e in events), f"uncorrectable error events {events}"
    env.log.info("cycle %d: double flip answered with the error flag and no write", env.cycle)

    # One flip in beat 0, in a check bit of another word or in the addressed word, then the beat reads clean
    for trk, (position, offset) in enumerate([(P.DATA_W + 8 * 3 + 6, 4), (64 * 0 + 17, 4), (64 * 2 + 63, 20)], 20):
        set_index, way = 4 + trk % 3, 7
        beats = [pattern(0x72 + trk), pattern(0x73 + trk)]
        await inject(env, [position])
        await env.write_line(readers.take(), set_index, way, beats)
        atomic = Atomic(trk, set_index, way, "swap", 4, offset, 0x1234_5678, beats)
        await send_operand(env, atomic)
        start_atomic(env, atomic)
        await finish_atomic(env, atomic)
        check_atomic(env, atomic)
        events = [e for e in env.ecc_events if e[0] >= atomic.started]
        assert events and all(e[1] == 0 for e in events), f"{atomic.name()}: error events {events}"
        logged = len(env.ecc_events)
        got = await env.read_line(readers.take(), set_index, way)
        assert got == atomic.after, f"{atomic.name()}: line after the corrected atomic differs"
        assert len(env.ecc_events) == logged, f"{atomic.name()}: the written beat still reads with an error"
        env.log.info("cycle %d: flip at row bit %d corrected and written with the new bytes", env.cycle, position)


@cocotb.test()
async def test_atomics_beside_reads(dut):
    """Atomics of several trackers share the read path with hit reads and victim read-outs"""
    env = await setup(dut)
    readers = Readers()
    lines = {}
    for index in range(6):
        beats = [pattern(0x80 + 2 * index), pattern(0x81 + 2 * index)]
        lines[index] = beats
        await env.write_line(readers.take(), index, 6, beats)
    atomics = [Atomic(30 + n, n, 6, op, size, offset, 0x0102_0304_0506_0708 * (n + 3), lines[n], hart=n)
               for n, (op, size, offset) in enumerate([("add", 8, 32), ("maxu", 4, 12), ("xor", 8, 0),
                                                       ("min", 8, 48)])]
    for atomic in atomics:
        await send_operand(env, atomic)

    # Dirty victims in sets 4 and 5, read out beside the atomics and hit reads of sets 0 to 3
    victims = [40, 41]
    for index, trk in enumerate(victims):
        env.start(trk, env.line(4 + index), 6, P.HST_M)
        await env.cycles(1)
    hits = list(range(10, 18))
    for atomic in atomics:
        start_atomic(env, atomic)
        env.trk_jobs.append(env.djob(P.DJK_RD_HART, hits[atomic.set_index], env.line((atomic.set_index + 1) % 4), 6,
                                     hart=1, txn=hits[atomic.set_index], to_hart=1))
    for index, trk in enumerate(victims):
        env.ev_jobs.append(env.djob(P.DJK_RD_WBB, trk, env.line(4 + index), 6, wbb=index))
    for n in range(4, 8):
        env.trk_jobs.append(env.djob(P.DJK_RD_HART, hits[n], env.line(n % 4), 6, hart=2, txn=n, to_hart=1))
    began = env.cycle
    await env.until(lambda: all(done_since(env, P.DJK_AMO, a.trk, a.started) for a in atomics)
                    and all(env.done(P.DJK_RD_HART, t) for t in hits)
                    and all(env.done(P.DJK_RD_WBB, t) for t in victims), 300, "atomics, reads and read-outs")
    env.log.info("cycle %d: 4 atomics, 8 hit reads and 2 read-outs done in %d cycles", env.cycle, env.cycle - began)
    await env.cycles(4)

    # Hit reads of sets that an atomic also changed may see either version, but only whole lines
    for n, trk in enumerate(hits):
        set_index = (n + 1) % 4 if n < 4 else n % 4
        got = [[d for _, t, b, d, _ in env.dato_flits if t == trk and b == beat] for beat in range(2)]
        assert all(len(g) == 1 for g in got), f"hit read of tracker {trk}: beats {got}"
        versions = [lines[set_index]] + [a.after for a in atomics if a.set_index == set_index]
        assert [got[0][0], got[1][0]] in versions, f"hit read of tracker {trk} returned a mixed line"
    for atomic in atomics:
        check_atomic(env, atomic)
        assert await env.read_line(readers.take(), atomic.set_index, 6) == atomic.after, atomic.name()
    for index, trk in enumerate(victims):
        written = {beat: data for _, entry, beat, data in env.wbb_writes if entry == index}
        assert written == {0: lines[4 + index][0], 1: lines[4 + index][1]}, f"read-out of tracker {trk}"


async def read_beats(env, readers, set_index, way):
    """A hit read, returning its flits by beat as (data, error flag) and the error events it caused"""
    trk = readers.take()
    first = len(env.dato_flits)
    started = env.cycle
    env.trk_jobs.append(env.djob(P.DJK_RD_HART, trk, env.line(set_index), way, hart=1, txn=2, to_hart=1))
    await env.until(lambda: env.done_since(P.DJK_RD_HART, trk, started), 100, f"read of tracker {trk}")
    await env.cycles(6)
    flits = {beat: (data, err) for _, t, beat, data, err in env.dato_flits[first:] if t == trk}
    events = [e for e in env.ecc_events if e[0] >= started]
    return flits, events


@cocotb.test()
async def test_double_beside_single_not_written_back(dut):
    """A beat with a double-bit error in one word and a single-bit error in another is never written back"""
    env = await setup(dut)
    readers = Readers()
    set_index, way = 9, 11
    beats = [pattern(0x90), pattern(0x91)]

    # BIT0 and BIT1 in word 0 and BIT2 in word 1 of beat 0
    await inject(env, [5, 60, 64 * 1 + 33])
    await env.write_line(readers.take(), set_index, way, beats)
    for attempt in range(2):
        flits, events = await read_beats(env, readers, set_index, way)
        env.log.info("cycle %d: read %d of the damaged line, flags %s, events %s", env.cycle, attempt,
                     {beat: err for beat, (_, err) in flits.items()}, events)
        assert sorted(flits) == [0, 1], f"read returned beats {sorted(flits)}"
        assert flits[0][1] == 1, "the uncorrectable beat went out without the error flag"
        assert events and all(e[1:] == (1, set_index, way) for e in events), f"error events {events}"
        assert not env.scrub_writes, f"the beat was written back at {env.scrub_writes}"

    # An Atomic on the word with the single-bit error fails and leaves the beat alone
    atomic = Atomic(24, set_index, way, "add", 8, 8, 0x55, beats)
    await send_operand(env, atomic)
    start_atomic(env, atomic)
    await finish_atomic(env, atomic)
    check_atomic(env, atomic, err=True, write=False)
    assert not env.scrub_writes, f"the beat was written back at {env.scrub_writes}"
    flits, events = await read_beats(env, readers, set_index, way)
    assert flits[0][1] == 1 and events and all(e[1] == 1 for e in events), "the damage changed after the Atomic"
    env.log.info("cycle %d: the Atomic answered with the error flag, no write-back in %d cycles", env.cycle,
                 env.cycle)

    # Three single-bit errors in three words of one beat are corrected and written back at once
    set_index, way = 10, 12
    beats = [pattern(0x92), pattern(0x93)]
    await inject(env, [64 * 0 + 9, 64 * 2 + 50, P.DATA_W + 8 * 3 + 2])
    await env.write_line(readers.take(), set_index, way, beats)
    flits, events = await read_beats(env, readers, set_index, way)
    assert {beat: flit for beat, flit in flits.items()} == {0: (beats[0], 0), 1: (beats[1], 0)}, \
        "three single-bit errors were not corrected"
    assert events and all(e[1:] == (0, set_index, way) for e in events), f"error events {events}"
    await env.until(lambda: env.scrub_writes, 20, "write-back of the corrected beat")
    flits, events = await read_beats(env, readers, set_index, way)
    assert flits == {0: (beats[0], 0), 1: (beats[1], 0)} and not events, f"after the write-back: events {events}"
    env.log.info("cycle %d: three single-bit errors corrected and written back", env.cycle)


# Answers that no tracker waits for

def dones(env, kind, trk):
    return [c for c, k, t in env.ddones if k == kind and t == trk]


async def expect_line(env, trk, set_index, way, beats, what):
    got = await env.read_line(trk, set_index, way)
    assert got == beats, f"{what}: the array holds {[hex(b)[:12] for b in got]}"


@cocotb.test()
async def test_deposit_ignores_stray_answers(dut):
    """Snoop data from a hart that was not snooped, WriteData with no DataPull and a repeated answer do not land"""
    env = await setup(dut)
    set_index, way, trk = 3, 4, 5
    await env.write_line(1, set_index, way, [pattern(0x10), pattern(0x11)])

    # Deposit of a read by hart 17, with hart 4 snooped
    env.trk_jobs.append(env.djob(P.DJK_EXP_ARRAY, trk, env.line(set_index), way, hart=17, to_array=1))
    await env.until(lambda: not env.trk_jobs, 20, "expectation taken")
    env.snp_waiting.add((trk, 4))

    # Hart 29 answers unasked, hart 17 writes without a DataPull, then hart 4 answers twice
    real = [pattern(0x40), pattern(0x41)]
    for beat in range(BEATS):
        env.dats.append(env.snoop_data(trk, beat, pattern(0x29 + beat), hart=29))
    for beat in range(BEATS):
        env.dats.append(env.write_data(trk, beat, pattern(0x17 + beat), hart=17))
    for beat in range(BEATS):
        env.dats.append(env.snoop_data(trk, beat, real[beat], hart=4, state=1, fwd=1))
    for beat in range(BEATS):
        env.dats.append(env.snoop_data(trk, beat, pattern(0x44 + beat), hart=4, state=1, fwd=1))
    await env.until(lambda: not env.dats, 100, "inbound beats taken")
    await env.cycles(20)
    env.log.info("cycle %d: answers %s, strays %s, dones %s", env.cycle, env.snp_answers, env.snp_strays,
                 dones(env, P.DJK_EXP_ARRAY, trk))

    assert [(t, h) for _, t, h in env.snp_answers] == [(trk, 4)], "hart 4's answer was not counted once"
    assert sorted((t, h) for _, t, h in env.snp_strays) == [(trk, 4), (trk, 29)], \
        "the stray and the repeated answer must each reach the collector once"
    assert len(dones(env, P.DJK_EXP_ARRAY, trk)) == 1, "the deposit must complete exactly once"
    await expect_line(env, 20, set_index, way, real, "deposit")


@cocotb.test()
async def test_writeback_ignores_stray_answers(dut):
    """An eviction tracker's WriteBack completes only on WriteData from its own hart"""
    env = await setup(dut)
    set_index, way, trk = 4, 6, 50
    await env.write_line(1, set_index, way, [pattern(0x20), pattern(0x21)])
    env.trk_jobs.append(env.djob(P.DJK_EXP_ARRAY, trk, env.line(set_index), way, hart=8, to_array=1, pull=1))
    await env.until(lambda: not env.trk_jobs, 20, "expectation taken")

    # Snoop data that names the tracker, and WriteData of another hart
    for beat in range(BEATS):
        env.dats.append(env.snoop_data(trk, beat, pattern(0x29 + beat), hart=29))
    for beat in range(BEATS):
        env.dats.append(env.write_data(trk, beat, pattern(0x09 + beat), hart=9))
    await env.until(lambda: not env.dats, 100, "stray beats taken")
    await env.cycles(30)
    env.log.info("cycle %d: stray beats passed, %d array writes", env.cycle, len(env.second_writes))
    assert not dones(env, P.DJK_EXP_ARRAY, trk), "the WriteBack completed on data of another hart"
    assert not env.second_writes, "stray data was written into the array"

    # The hart's own data lands
    data = [pattern(0x80), pattern(0x81)]
    for beat in range(BEATS):
        env.dats.append(env.write_data(trk, beat, data[beat], hart=8))
    await env.until(lambda: dones(env, P.DJK_EXP_ARRAY, trk), 100, "WriteBack data")
    await env.cycles(10)
    assert len(dones(env, P.DJK_EXP_ARRAY, trk)) == 1, "the WriteBack must complete exactly once"
    assert [(t, h) for _, t, h in env.snp_strays] == [(trk, 29)], "the stray snoop data must be reported once"
    await expect_line(env, 21, set_index, way, data, "WriteBack")


@cocotb.test()
async def test_stash_ignores_second_copies(dut):
    """A second copy of WriteData after its last beat does not land in the tracker's next destination"""
    env = await setup(dut)
    trk = 6
    stash_set, stash_way = 9, 1
    next_set, next_way = 10, 2
    await env.write_line(1, next_set, next_way, [pattern(0x30), pattern(0x31)])

    # The producer's data lands once
    stash = [pattern(0x60), pattern(0x61)]
    env.trk_jobs.append(env.djob(P.DJK_EXP_ARRAY, trk, env.line(stash_set), stash_way, hart=3, to_array=1,
                                 pull=1))
    await env.until(lambda: not env.trk_jobs, 20, "stash expectation taken")
    for beat in range(BEATS):
        env.dats.append(env.write_data(trk, beat, stash[beat], hart=3))
    await env.until(lambda: dones(env, P.DJK_EXP_ARRAY, trk), 100, "stash data")

    # The tracker's next flow deposits hart 12's answer, and the producer repeats its data first
    env.trk_jobs.append(env.djob(P.DJK_EXP_ARRAY, trk, env.line(next_set), next_way, hart=14, to_array=1))
    await env.until(lambda: not env.trk_jobs, 20, "deposit expectation taken")
    env.snp_waiting.add((trk, 12))
    for beat in range(BEATS):
        env.dats.append(env.write_data(trk, beat, pattern(0x66 + beat), hart=3))
    deposit = [pattern(0x70), pattern(0x71)]
    for beat in range(BEATS):
        env.dats.append(env.snoop_data(trk, beat, deposit[beat], hart=12))
    await env.until(lambda: len(dones(env, P.DJK_EXP_ARRAY, trk)) >= 2, 100, "deposit data")
    await env.cycles(20)
    env.log.info("cycle %d: dones %s, answers %s", env.cycle, dones(env, P.DJK_EXP_ARRAY, trk), env.snp_answers)
    assert len(dones(env, P.DJK_EXP_ARRAY, trk)) == 2, "each expectation must complete exactly once"
    assert [(t, h) for _, t, h in env.snp_answers] == [(trk, 12)], "hart 12's answer was not counted"
    await expect_line(env, 22, stash_set, stash_way, stash, "stash")
    await expect_line(env, 23, next_set, next_way, deposit, "deposit")


@cocotb.test()
async def test_operand_waits_for_its_hart(dut):
    """An atomic's operand store takes only the first WriteData of the pulled hart"""
    env = await setup(dut)
    set_index, way = 11, 5
    beats = [pattern(0x90), pattern(0x91)]
    await env.write_line(1, set_index, way, beats)
    atomic = Atomic(7, set_index, way, "add", 8, 8, 0x1234, beats, hart=3)

    # A wrong hart and a snoop answer come first, then the real operand and a second copy
    env.attr_next = (atomic.trk, atomic.attr())
    env.trk_jobs.append(env.djob(P.DJK_EXP_AMO, atomic.trk, 0, 0, hart=atomic.hart))
    await env.cycles(3)
    env.dats.append(env.write_data(atomic.trk, 0, 0x5555, hart=9))
    env.dats.append(env.snoop_data(atomic.trk, 0, 0x6666, hart=atomic.hart))
    env.dats.append(env.snoop_data(atomic.trk, 1, 0x6666, hart=atomic.hart))
    await env.until(lambda: not env.dats, 50, "stray beats taken")
    await env.cycles(20)
    assert not done_since(env, P.DJK_EXP_AMO, atomic.trk, 0), "the operand store took a stray beat"
    env.dats.append(env.write_data(atomic.trk, 0, atomic.operand, hart=atomic.hart))
    env.dats.append(env.write_data(atomic.trk, 0, 0x7777, hart=atomic.hart))
    await env.until(lambda: done_since(env, P.DJK_EXP_AMO, atomic.trk, 0), 50, "operand")
    await env.cycles(20)
    assert len(done_since(env, P.DJK_EXP_AMO, atomic.trk, 0)) == 1, "the operand must complete exactly once"
    start_atomic(env, atomic)
    await finish_atomic(env, atomic)
    check_atomic(env, atomic)


@cocotb.test()
async def test_waiting_beat_hold_bit_falls(dut):
    """A beat waiting at the queue input keeps its entry while its victim beat's read-out clears its hold bit"""
    env = await setup(dut)
    set_index, way, wbb = 12, 7, 2
    hit_set, hit_way = 13, 3
    old = [pattern(0xE0), pattern(0xE1)]
    new = [pattern(0xE8), pattern(0xE9)]
    await env.write_line(1, set_index, way, old)
    await env.write_line(4, hit_set, hit_way, [pattern(0xEA), pattern(0xEB)])
    vic_line = env.line(set_index, tag=1)
    env.start(2, vic_line, way, P.HST_M)
    await env.cycles(1)

    # Hold the read-out behind hit reads on a stalled DAT out
    await stall_hit_reads(env, hit_set, hit_way)

    # Queue the victim's first beat and another write, so that its second beat waits at the input
    env.ev_jobs.append(env.djob(P.DJK_RD_WBB, 2, vic_line, way, wbb=wbb))
    env.trk_jobs.append(env.djob(P.DJK_EXP_ARRAY, 2, env.line(set_index, tag=2), way, hart=6, to_array=1,
                                 pull=1))
    env.trk_jobs.append(env.djob(P.DJK_EXP_ARRAY, 3, env.line(14), 1, hart=7, to_array=1, pull=1))
    await env.cycles(1)
    env.dats.append(env.write_data(2, 0, new[0], hart=6))
    env.dats.append(env.write_data(3, 0, pattern(0xEC), hart=7))
    env.dats.append(env.write_data(2, 1, new[1], hart=6))
    env.dats.append(env.write_data(3, 1, pattern(0xED), hart=7))
    await env.cycles(20)
    env.dato_ready = 1
    await env.until(lambda: env.done(P.DJK_RD_WBB, 2) and env.done(P.DJK_EXP_ARRAY, 2)
                    and env.done(P.DJK_EXP_ARRAY, 3), 300, "read-out and inbound data")
    env.log.info("cycle %d: hold bit fell %d times under a waiting beat", env.cycle, env.in_hold_fell)
    assert env.in_hold_fell >= 1, "no beat waited at the input while its victim beat was read out"
    written = {beat: data for _, entry, beat, data in env.wbb_writes if entry == wbb}
    assert written == {0: old[0], 1: old[1]}, "the read-out did not return the victim's data"
    await expect_line(env, 20, set_index, way, new, "inbound line")
    await expect_line(env, 21, 14, 1, [pattern(0xEC), pattern(0xED)], "later write")


@cocotb.test()
async def test_stray_snoop_data_report_dropped(dut):
    """Snoop data dropped before its hart is snooped stays a stray when the snoop goes out while it waits"""
    env = await setup(dut)
    set_index, way, wbb = 15, 8, 1
    hit_set, hit_way = 16, 2
    deposit_set, deposit_way, trk = 17, 6, 3
    await env.write_line(1, set_index, way, [pattern(0xA0), pattern(0xA1)])
    await env.write_line(4, hit_set, hit_way, [pattern(0xA2), pattern(0xA3)])
    await env.write_line(5, deposit_set, deposit_way, [pattern(0xA4), pattern(0xA5)])
    vic_line = env.line(set_index, tag=1)
    env.start(2, vic_line, way, P.HST_M)
    await env.cycles(1)

    # Hold the queue head behind a victim read-out that hit reads keep on a stalled DAT out
    await stall_hit_reads(env, hit_set, hit_way)
    env.ev_jobs.append(env.djob(P.DJK_RD_WBB, 2, vic_line, way, wbb=wbb))
    env.trk_jobs.append(env.djob(P.DJK_EXP_ARRAY, 2, env.line(set_index, tag=2), way, hart=6, to_array=1,
                                 pull=1))
    env.trk_jobs.append(env.djob(P.DJK_EXP_ARRAY, trk, env.line(deposit_set), deposit_way, hart=20,
                                 to_array=1))
    await env.until(lambda: not env.trk_jobs, 40, "expectations taken")
    for beat in range(BEATS):
        env.dats.append(env.write_data(2, beat, pattern(0xA8 + beat), hart=6))

    # Hart 9 answers tracker 3 before its snoop goes out, then the snoop goes out while the answer waits
    for beat in range(BEATS):
        env.dats.append(env.snoop_data(trk, beat, pattern(0xB0 + beat), hart=9, state=1, fwd=1))
    await env.until(lambda: len(env.dats) == BEATS, 60, "WriteData queued")
    await env.cycles(3)
    assert len(env.dats) == BEATS, "the queue was not held"
    env.snp_waiting.add((trk, 9))
    env.log.info("cycle %d: snoop to hart 9 out with the stray still queued", env.cycle)
    await env.cycles(5)
    assert not env.snp_strays and not env.snp_answers, "the stray was reported before the snoop went out"

    # Drain, then the real answer follows
    env.dato_ready = 1
    await env.until(lambda: env.snp_strays or env.snp_answers, 300, "report of the stray")
    await env.cycles(5)
    env.log.info("cycle %d: answers %s, strays %s", env.cycle, env.snp_answers, env.snp_strays)
    assert [(t, h) for _, t, h in env.snp_strays] == [(trk, 9)], "the dropped answer was not reported as a stray"
    assert not env.snp_answers, "the dropped answer was counted as hart 9's answer"
    real = [pattern(0xC0), pattern(0xC1)]
    for beat in range(BEATS):
        env.dats.append(env.snoop_data(trk, beat, real[beat], hart=9, state=0, fwd=0))
    await env.until(lambda: env.snp_answers, 100, "hart 9's answer")
    await env.cycles(10)
    assert [(t, h) for _, t, h in env.snp_answers] == [(trk, 9)], "hart 9's answer was not counted once"
    await expect_line(env, 22, deposit_set, deposit_way, real, "deposit")


@cocotb.test()
async def test_second_hart_snoop_data_dropped(dut):
    """Beats of two harts' snoop data to one tracker interleave, and only the first hart's line lands"""
    env = await setup(dut)
    set_index, way, trk = 18, 3, 7
    await env.write_line(1, set_index, way, [pattern(0xD0), pattern(0xD1)])
    env.trk_jobs.append(env.djob(P.DJK_EXP_ARRAY, trk, env.line(set_index), way, hart=20, to_array=1))
    await env.until(lambda: not env.trk_jobs, 20, "expectation taken")
    env.snp_waiting.update({(trk, 4), (trk, 12)})

    # Interleave the beats of hart 4 and hart 12, with hart 4's beat 0 repeated
    first = [pattern(0xD4), pattern(0xD5)]
    second = [pattern(0xDC), pattern(0xDD)]
    env.dats.append(env.snoop_data(trk, 0, first[0], hart=4))
    env.dats.append(env.snoop_data(trk, 0, second[0], hart=12))
    env.dats.append(env.snoop_data(trk, 0, pattern(0xD6), hart=4))
    env.dats.append(env.snoop_data(trk, 1, first[1], hart=4))
    env.dats.append(env.snoop_data(trk, 1, second[1], hart=12))
    await env.until(lambda: not env.dats, 60, "inbound beats taken")
    await env.cycles(20)
    env.log.info("cycle %d: answers %s, strays %s, dones %s", env.cycle, env.snp_answers, env.snp_strays,
                 dones(env, P.DJK_EXP_ARRAY, trk))
    assert [(t, h) for _, t, h in env.snp_answers] == [(trk, 4)], "hart 4's answer was not counted once"
    assert [(t, h) for _, t, h in env.snp_strays] == [(trk, 12)], "hart 12's data was not reported as a stray"
    assert len(dones(env, P.DJK_EXP_ARRAY, trk)) == 1, "the deposit must complete exactly once"
    await expect_line(env, 23, set_index, way, first, "deposit")


@cocotb.test()
async def test_write_data_waits_for_data_pull(dut):
    """WriteData that arrives after the expectation but before its DataPull is dropped"""
    env = await setup(dut)
    set_index, way, trk, hart = 19, 5, 8, 6
    await env.write_line(1, set_index, way, [pattern(0xF0), pattern(0xF1)])
    env.auto_pull = False
    env.trk_jobs.append(env.djob(P.DJK_EXP_ARRAY, trk, env.line(set_index), way, hart=hart, to_array=1, pull=1))
    await env.until(lambda: not env.trk_jobs, 20, "expectation taken")

    # Early data from the right hart
    for beat in range(BEATS):
        env.dats.append(env.write_data(trk, beat, pattern(0xF4 + beat), hart=hart))
    await env.until(lambda: not env.dats, 40, "early beats taken")
    await env.cycles(20)
    env.log.info("cycle %d: early WriteData passed, %d array writes", env.cycle, len(env.second_writes))
    assert not dones(env, P.DJK_EXP_ARRAY, trk), "WriteData before the DataPull completed the expectation"
    assert not env.second_writes, "WriteData before the DataPull was written"

    # The DataPull leaves, then the data lands once
    env.data_pull(trk, hart)
    data = [pattern(0xF8), pattern(0xF9)]
    for beat in range(BEATS):
        env.dats.append(env.write_data(trk, beat, data[beat], hart=hart))
    await env.until(lambda: dones(env, P.DJK_EXP_ARRAY, trk), 100, "WriteData after the DataPull")
    await env.cycles(10)
    assert len(dones(env, P.DJK_EXP_ARRAY, trk)) == 1, "the expectation must complete exactly once"
    await expect_line(env, 24, set_index, way, data, "WriteBack")


@cocotb.test()
async def test_answers_early_at_arrival_dropped(dut):
    """Beats that reached the slice before their DataPull or snoop left are dropped at the queue input"""
    env = await setup(dut)
    set_index, way, trk, hart = 20, 4, 9, 5
    snp_set, snp_way, snp_trk, snp_hart = 21, 7, 10, 13
    await env.write_line(1, set_index, way, [pattern(0x60), pattern(0x61)])
    await env.write_line(2, snp_set, snp_way, [pattern(0x62), pattern(0x63)])
    env.auto_pull = False
    env.trk_jobs.append(env.djob(P.DJK_EXP_ARRAY, trk, env.line(set_index), way, hart=hart, to_array=1, pull=1))
    env.trk_jobs.append(env.djob(P.DJK_EXP_ARRAY, snp_trk, env.line(snp_set), snp_way, hart=20, to_array=1))
    await env.until(lambda: not env.trk_jobs, 20, "expectations taken")

    # Forged WriteData waits until the DataPull has left, then meets a record that wants it
    for beat in range(BEATS):
        env.dats.append(Early(env.write_data(trk, beat, pattern(0x64 + beat), hart=hart)))
    await env.cycles(3)
    env.data_pull(trk, hart)
    await env.until(lambda: not env.dats, 40, "early WriteData passed")
    await env.cycles(10)
    env.log.info("cycle %d: early WriteData passed, %d array writes", env.cycle, len(env.second_writes))
    assert not dones(env, P.DJK_EXP_ARRAY, trk), "WriteData from before the DataPull completed the expectation"
    assert not env.second_writes, "WriteData from before the DataPull was written"

    # Forged snoop data meets a snoop that has gone out since
    env.snp_waiting.add((snp_trk, snp_hart))
    for beat in range(BEATS):
        env.dats.append(Early(env.snoop_data(snp_trk, beat, pattern(0x68 + beat), hart=snp_hart)))
    await env.until(lambda: env.snp_strays or env.snp_answers, 60, "report of the early snoop data")
    await env.cycles(5)
    env.log.info("cycle %d: answers %s, strays %s", env.cycle, env.snp_answers, env.snp_strays)
    assert not env.snp_answers, "snoop data from before the snoop was taken as the answer"
    assert [(t, h) for _, t, h in env.snp_strays] == [(snp_trk, snp_hart)], "the early snoop data was not a stray"
    assert not dones(env, P.DJK_EXP_ARRAY, snp_trk), "snoop data from before the snoop completed the deposit"

    # The real answers land once
    data = [pattern(0x6A), pattern(0x6B)]
    answer = [pattern(0x6C), pattern(0x6D)]
    for beat in range(BEATS):
        env.dats.append(env.write_data(trk, beat, data[beat], hart=hart))
    for beat in range(BEATS):
        env.dats.append(env.snoop_data(snp_trk, beat, answer[beat], hart=snp_hart))
    await env.until(lambda: dones(env, P.DJK_EXP_ARRAY, trk) and env.snp_answers, 100, "the real answers")
    await env.cycles(10)
    assert len(dones(env, P.DJK_EXP_ARRAY, trk)) == 1, "the WriteBack must complete exactly once"
    assert [(t, h) for _, t, h in env.snp_answers] == [(snp_trk, snp_hart)], "the snoop answer was not counted once"
    await expect_line(env, 25, set_index, way, data, "WriteBack")
    await expect_line(env, 26, snp_set, snp_way, answer, "deposit")
