# Stray DAT in answers

import os
import random
import sys

import cocotb

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from tb import flits  # noqa: E402
from tb.env import HARTS, NUM_SLICES  # noqa: E402
from tb.hart import HartConfig, E, I, M, unique_value  # noqa: E402
from tb.memory import MemoryConfig  # noqa: E402
from tb.mesh import MeshConfig  # noqa: E402
from tb.params import P  # noqa: E402
from tb.model_regs import PROTOCOL  # noqa: E402
from tb.reg_access import clear_log, expect_empty_log, expect_log, expect_model_log, read_log  # noqa: E402
from tb.model_stash import PortLog  # noqa: E402
from tb.scenario import States, directed_config, gate_from_hart, read_cases, set_masks, start  # noqa: E402
from tb.forge import PortTimes, line_in_memory, send_snoop_response, send_stray, unreturned_dat_credits  # noqa: E402
from tb.traffic import DEFAULT_MIX, RandomTraffic  # noqa: E402

SEEDS = {row[0]: int(row[1]) for row in read_cases("stray_answers.txt")}

# Harts of the directed cases, and the hart that forges answers without being snooped
OWNER, READER, FORGER = 4, 17, 29
DIRECTED_HARTS = (OWNER, READER, 0, 9, 14, 23, 27, 31)

# Cycles that the real answer stays in the mesh after the stray has been sent
HOLD_CYCLES = 40

# Cycle, counted from the owner's ReadShared, at which the reader sends its ReadShared
READER_START = 64

# Kinds of forged answers in the random phase
KINDS = ("SnpRespData", "WriteData", "WriteData beat")


def quiet_config(seed, harts=DIRECTED_HARTS):
    config = directed_config(seed)
    config.harts = harts
    config.mesh = MeshConfig(latency=(1, 1), stall_chance=0.0, credit_delay=(0, 0))
    config.hart = HartConfig(delay=(0, 0), capacity=64, max_outstanding=8, stash_accept=1.0,
                             operand_delay=(0, 0), operand_late=0.0)
    config.memory = MemoryConfig(rd_lat=20, wr_lat=20, backpressure="none")
    return config


def agent(env, hart):
    return env.harts[hart]


def model_trk(env, slice_index, hart, txn):
    """Tracker that the model bound to a hart's transaction at its DataPull"""
    trk = env.model.txns[(slice_index, hart, txn.txn)].trk
    if trk is None:
        raise AssertionError(f"{txn.name} of hart {hart} has no tracker in the model")
    return trk


def snooped_trk(env, slice_index, hart):
    """Tracker of the one snoop of the hart that the model still waits for"""
    keys = [key for key in env.model.snoop_index if key[0] == slice_index and key[2] == hart]
    if len(keys) != 1:
        raise AssertionError(f"expected one open snoop of hart {hart} at slice {slice_index}, the model has {keys}")
    return keys[0][1]


def forge_answer(env, slice_index, trk, line, kind, hart=FORGER, serial=1, beat=0, flags=(flits.RESP_I, 1, 0),
                 say=True):
    """Send a stray answer whose data is unlike every value that the line holds

    flags are the state, dirty and fwd fields of a SnpRespData.
    """
    value = unique_value(line, hart, 1000 + serial)
    if say:
        env.log.info(f"hart {hart} sends a stray {kind} naming tracker {trk} at slice {slice_index}")
    if kind == "SnpRespData":
        state, dirty, fwd = flags
        send_stray(env, slice_index, hart, trk, flits.SNP_RESP_DATA, value, state=state, dirty=dirty, fwd=fwd)
    elif kind == "WriteData":
        send_stray(env, slice_index, hart, trk, flits.WRITE_DATA, value)
    else:
        send_stray(env, slice_index, hart, trk, flits.WRITE_DATA, value, beats=(beat,))


async def check_quiet(env, since):
    """Every forged beat reached the slice as a stray, its credit came back, and the logs match the model"""
    await env.drain()
    unseen = env.model.stray_data.unseen()
    if unseen:
        raise AssertionError("forged beats that the model did not see dropped:\n  " + "\n  ".join(unseen))
    env.log.info(f"the model dropped {dict(env.model.stray_data.dropped)}")
    owed = unreturned_dat_credits(env)
    if owed:
        raise AssertionError(f"DAT in credits not returned after the strays, by slice: {owed}")
    for slice_index in range(NUM_SLICES):
        await expect_model_log(env, slice_index, since)
        await clear_log(env, slice_index)


async def read_back(env, lines, reader, cleaner):
    """Read every line from the slice copy, then flush it, so that data of a stray shows in a CompData or a write"""
    hits = 0
    for line in lines:
        # Drop every hart's copy, so the read is served by the slice
        for holder in env.agents():
            if holder.state(line) != I:
                await env.done(holder.op_evict(line))
        await env.drain()
        rec = env.model.lines.get(line)
        hit = rec is not None and rec.state != I
        hits += int(hit)
        await env.done(reader.op_load(line))
        await env.done(cleaner.op_clean_invalid(line))
    await env.drain()
    env.log.info(f"read back {len(lines)} lines, {hits} from the slice copy, then flushed them")
    return hits


async def expect_hits(env, lines, reader, cleaner):
    hits = await read_back(env, lines, reader, cleaner)
    if hits != len(lines):
        raise AssertionError(f"only {hits} of {len(lines)} lines were in the slice for the read back")


async def begin(dut, name, config=None):
    env = await start(dut, name, config or quiet_config(SEEDS[name]))
    for slice_index in range(NUM_SLICES):
        await clear_log(env, slice_index)
    return env


@cocotb.test()
async def test_deposit_stray(dut):
    """A stray SnpRespData from an unsnooped hart while the owner's forwarded answer is held"""
    env = await begin(dut, "deposit")
    since = env.model.now()
    owner, reader, third = agent(env, OWNER), agent(env, READER), agent(env, 0)
    slice_index = 0
    line = env.line(slice_index, 100, 1000)
    env.preload([line])

    # Fill the line in E at the owner, which then writes it
    zero = env.sched.now()
    first = await env.done(owner.op_load(line))
    owner.op_store(line)
    if owner.state(line) != M:
        raise AssertionError(f"the owner holds line {line:#x} in {owner.state(line)} after its store")
    env.log.info(f"cycle {first.finished - zero}: owner {OWNER} has line {line:#x} and wrote it")

    # Hold the owner's SnpRespData and let the reader's ReadShared be forwarded
    answer = gate_from_hart(env, OWNER, flits.DATI, flits.SNP_RESP_DATA)
    await env.sched.cycles(max(0, zero + READER_START - env.sched.now()))
    read = reader.op_load(line)
    env.log.info(f"cycle {env.sched.now() - zero}: reader {READER} sends ReadShared")
    await answer.wait_parked(2)
    trk = snooped_trk(env, slice_index, OWNER)
    env.log.info(f"cycle {env.sched.now() - zero}: owner forwarded and holds its SnpRespData to tracker {trk}")

    # The stray arrives while the tracker waits for the owner's answer
    forge_answer(env, slice_index, trk, line, "SnpRespData")
    await env.sched.cycles(HOLD_CYCLES)
    env.log.info(f"cycle {env.sched.now() - zero}: owner's SnpRespData released")
    answer.release()
    await env.done(read)
    await check_quiet(env, since)

    # Both copies go, so the next read hits the deposit and the flush writes it
    await env.done(reader.op_evict(line))
    await env.done(owner.op_evict(line))
    await expect_hits(env, [line], third, third)
    await env.finish()


async def writeback_with_stray(env, kind):
    """A WriteBack whose WriteData is held after the DataPull, and a stray naming its tracker"""
    since = env.model.now()
    owner, reader = agent(env, OWNER), agent(env, READER)
    slice_index = 1
    line = env.line(slice_index, 110, 1100)
    env.preload([line])
    await env.done(owner.op_read_unique(line, store=True))

    data = gate_from_hart(env, OWNER, flits.DATI, flits.WRITE_DATA)
    writeback = owner.op_evict(line)
    if writeback is None or writeback.op != flits.WRITE_BACK:
        raise AssertionError(f"the owner did not send a WriteBack of line {line:#x}")
    await data.wait_parked(2)
    trk = model_trk(env, slice_index, OWNER, writeback)
    env.log.info(f"WriteBack of line {line:#x} got its DataPull from tracker {trk}, WriteData held")

    forge_answer(env, slice_index, trk, line, kind)
    await env.sched.cycles(HOLD_CYCLES)
    env.raise_errors()
    if writeback.done.is_set():
        raise AssertionError(f"the WriteBack got Comp while its WriteData was still held, after a stray {kind}")
    data.release()
    await env.done(writeback)
    await check_quiet(env, since)
    await expect_hits(env, [line], reader, reader)
    await env.finish()


@cocotb.test()
async def test_writeback_stray_answer(dut):
    """A stray SnpRespData naming a WriteBack's tracker while it waits for its WriteData"""
    env = await begin(dut, "writeback_answer")
    await writeback_with_stray(env, "SnpRespData")


@cocotb.test()
async def test_writeback_stray_data(dut):
    """A WriteData from a wrong hart naming a WriteBack's tracker while it waits for its WriteData"""
    env = await begin(dut, "writeback_data")
    await writeback_with_stray(env, "WriteData")


async def stash_with_stray(env, kind):
    """A Stash whose WriteData is held after the DataPull, and a stray naming its tracker"""
    since = env.model.now()
    producer, target, reader = agent(env, OWNER), agent(env, READER), agent(env, 0)
    slice_index = 0
    line = env.line(slice_index, 120, 1200)
    env.preload([line])
    data = gate_from_hart(env, OWNER, flits.DATI, flits.WRITE_DATA)
    stash = producer.op_stash(line, READER)
    if not env.stash_en:
        # The Stash is answered at decode, so the stray names a tracker that waits for nothing
        await env.done(stash)
        data.release()
        if not stash.err:
            raise AssertionError("a Stash without the stash engine was answered without error")
        trk = 5
        env.log.info(f"Stash answered at decode, stray {kind} names idle tracker {trk}")
        forge_answer(env, slice_index, trk, line, kind)
        await check_quiet(env, since)
        await env.done(reader.op_load(line))
        await env.finish()
        return

    await data.wait_parked(2)
    trk = model_trk(env, slice_index, OWNER, stash)
    env.log.info(f"Stash of line {line:#x} to hart {READER} got its DataPull from tracker {trk}, WriteData held")
    forge_answer(env, slice_index, trk, line, kind)
    await env.sched.cycles(HOLD_CYCLES)
    env.raise_errors()
    if stash.done.is_set():
        raise AssertionError(f"the Stash got Comp while its WriteData was still held, after a stray {kind}")
    data.release()
    await env.done(stash)
    await env.wait_for(lambda: target.state(line) != I, limit=2000)
    await check_quiet(env, since)
    await expect_hits(env, [line], reader, reader)
    await env.finish()


@cocotb.test()
async def test_stash_stray_answer(dut):
    """A stray SnpRespData naming a Stash's tracker while it waits for the producer's WriteData"""
    env = await begin(dut, "stash_answer")
    await stash_with_stray(env, "SnpRespData")


@cocotb.test()
async def test_stash_stray_data(dut):
    """A WriteData from a wrong hart naming a Stash's tracker while it waits for the producer's WriteData"""
    env = await begin(dut, "stash_data")
    await stash_with_stray(env, "WriteData")


@cocotb.test()
async def test_atomic_stray_operand(dut):
    """A WriteData from a wrong hart naming an Atomic's tracker while it waits for its operand"""
    env = await begin(dut, "atomic_operand")
    since = env.model.now()
    owner, requester, reader = agent(env, OWNER), agent(env, READER), agent(env, 0)
    slice_index = 1
    line = env.line(slice_index, 130, 1300)
    env.preload([line])
    await env.done(owner.op_read_unique(line, store=True))
    await env.done(owner.op_evict(line))

    operand = gate_from_hart(env, READER, flits.DATI, flits.WRITE_DATA)
    atomic = requester.op_atomic(line, P.AMO_ADD, flits.AMO_SIZE_8, 8, 0x1234)
    if not env.amo_en:
        # Every Atomic is answered at decode, so the stray names a tracker that waits for nothing
        await env.done(atomic)
        operand.release()
        if not atomic.err:
            raise AssertionError("an Atomic without the atomic unit was answered without error")
        trk = 6
        env.log.info(f"Atomic answered at decode, stray operand names idle tracker {trk}")
        forge_answer(env, slice_index, trk, line, "WriteData beat")
        await check_quiet(env, since)
        await expect_hits(env, [line], reader, reader)
        await env.finish()
        return

    await operand.wait_parked(1)
    trk = model_trk(env, slice_index, READER, atomic)
    env.log.info(f"Atomic ADD on line {line:#x} got its DataPull from tracker {trk}, operand held")
    forge_answer(env, slice_index, trk, line, "WriteData beat")
    await env.sched.cycles(HOLD_CYCLES)
    env.raise_errors()
    if atomic.done.is_set():
        raise AssertionError("the Atomic got AtomicData while its operand was still held, after a stray WriteData")
    operand.release()
    await env.done(atomic)
    await check_quiet(env, since)
    await expect_hits(env, [line], reader, reader)
    await env.finish()


@cocotb.test()
async def test_idle_tracker_stray(dut):
    """Stray answers naming trackers that wait for nothing are dropped, and only the SnpRespData is logged"""
    env = await begin(dut, "idle_tracker")
    since = env.model.now()
    owner, reader = agent(env, OWNER), agent(env, READER)
    lines = [env.line(index, 140 + index, 1400 + index) for index in range(NUM_SLICES)]
    env.preload(lines)
    for line in lines:
        await env.done(owner.op_read_unique(line, store=True))
        await env.done(owner.op_evict(line))
    await env.drain()

    # A request tracker and an eviction tracker on slice 0, then WriteData on slice 1
    for serial, (slice_index, trk, kind) in enumerate(((0, 7, "SnpRespData"), (0, 50, "SnpRespData"),
                                                       (1, 9, "WriteData"), (1, 60, "WriteData beat"))):
        forge_answer(env, slice_index, trk, lines[slice_index], kind, serial=serial)
        await env.sched.cycles(HOLD_CYCLES)
    await check_quiet(env, since)
    await expect_hits(env, lines, reader, reader)
    await env.finish()


@cocotb.test()
async def test_random_strays(dut):
    """Random stray DAT in answers from unsnooped harts among random traffic of eight harts"""
    seed = SEEDS["random"]
    config = directed_config(seed)
    config.memory = MemoryConfig(backpressure="reorder")
    env = await begin(dut, "random", config)
    rng = random.Random(seed)
    forgers = [hart for hart in range(P.NUM_HARTS) if hart not in HARTS]
    lines = [env.line(index % NUM_SLICES, 150 + index % 6, 1500 + index) for index in range(24)]
    env.preload(lines)

    # Log one stray alone in each slice first, since the order of close errors is not specified
    since = env.model.now()
    for slice_index in range(NUM_SLICES):
        forge_answer(env, slice_index, rng.randrange(64), lines[slice_index], "SnpRespData",
                     hart=rng.choice(forgers))
    await env.drain()

    mix = dict(DEFAULT_MIX)
    if env.amo_en:
        mix["atomic"] = 4
    traffic = RandomTraffic(env, lines, 120, mix=mix)
    for hart_agent in env.agents():
        hart_agent.start_traffic(traffic)
    sent = {kind: 0 for kind in KINDS}
    serial = 0
    while not traffic.done():
        await env.sched.cycles(rng.randint(2, 24))
        env.raise_errors()
        kind = rng.choice(KINDS)
        serial += 1
        slice_index = rng.randrange(NUM_SLICES)
        flags = tuple(rng.randrange(2) for _ in range(3))
        forge_answer(env, slice_index, rng.randrange(64), lines[slice_index], kind, hart=rng.choice(forgers),
                     serial=serial, beat=rng.randrange(2), flags=flags, say=False)
        sent[kind] += 1
    env.log.info(f"traffic done after {serial} strays: {sent}")
    await check_quiet(env, since)
    agents = env.agents()
    await read_back(env, lines, agents[0], agents[1])
    await env.finish()


# Harts that hold the inbound data queue of a slice, and the hart that spends a snoop credit
PLACER, FILLER, PRODUCER, TARGET = 14, 23, 27, 31
HIT_READERS = (0, 9)
SPENDER = 9
EARLY_HARTS = (OWNER, READER, 0, 9, PLACER, FILLER, PRODUCER, TARGET)

# Hit reads sent while the DAT out credits are held, twice as many as fit in the credits
HIT_READS = 8

# Cycles that the inbound queue stays held once the snoop or the DataPull has left
QUEUE_HOLD = 200

# Eviction trackers, from the first, that the early WriteData names
EARLY_CANDIDATES = 4


def early_config(seed):
    """One SNP and one RSP out credit, so a snoop or a DataPull can be kept inside the slice"""
    config = quiet_config(seed, EARLY_HARTS)
    config.mesh.out_depths = {flits.SNP: 1, flits.RSPO: 1}
    return config


def check(condition, text):
    if not condition:
        raise AssertionError(text)


class InboundHold:
    """The slice's DAT in queue held behind a Stash's WriteData for a dirty victim's way"""

    def __init__(self, env, slice_index, set_index):
        self.env = env
        self.slice_index = slice_index
        self.set_index = set_index
        self.credits = None
        self.reads = []
        self.stash = None

    async def prepare(self):
        env, slice_index, set_index = self.env, self.slice_index, self.set_index
        states = States(env)
        placer, filler = agent(env, PLACER), agent(env, FILLER)
        await set_masks(env, [placer, agent(env, TARGET)], 0x0001)
        self.victim = env.line(slice_index, set_index, 2000)
        self.stashed = env.line(slice_index, set_index, 2001)
        self.hits = [env.line(slice_index, set_index + 1 + k, 2100 + k) for k in range(HIT_READS)]
        env.preload([self.victim, self.stashed] + self.hits)

        # Put dirty data in way 0 and the hit lines in the next sets
        await states.make(self.victim, "M{}", [placer, filler])
        for hit in self.hits:
            await states.make(hit, "M{}", [filler, placer])
        await env.drain()

    async def engage(self):
        env, slice_index = self.env, self.slice_index
        log, ports = PortLog(env), PortTimes(env, slice_index)
        readers = [agent(env, hart) for hart in HIT_READERS]

        # Hold the DAT out credits so the hit reads, and the victim's read-out behind them, wait
        self.credits = env.mesh.hold_credits(slice_index, flits.DATO)
        since = env.sched.now()
        self.reads = [readers[k % 2].op_load(hit) for k, hit in enumerate(self.hits)]
        await env.wait_for(lambda: self.credits.at_slice == 0, limit=2000)
        await env.sched.cycles(30)
        waiting = sum(1 for read in self.reads if not read.done.is_set())
        check(waiting >= 2, f"only {waiting} hit reads wait for DAT out credits")
        self.since = since

        # Send the Stash and wait for its WriteData to come in behind the victim's read-out
        self.stash = agent(env, PRODUCER).op_stash(self.stashed, TARGET)
        await env.wait_for(lambda: len(ports.ins(flits.DATI, op=flits.WRITE_DATA, hart=PRODUCER)) == 2,
                           limit=3000)
        taken = cycles_of(ports.ins(flits.DATI, op=flits.WRITE_DATA, hart=PRODUCER))
        check(log.write_count(self.victim, since) == 0,
              f"the victim {self.victim:#x} was written before the Stash's WriteData came in")
        env.log.info(f"DAT in of slice {slice_index} held: Stash WriteData taken at cycles {taken}, {waiting} hit "
                     f"reads wait for DAT out credits, victim {self.victim:#x} not read out")

    async def release(self):
        env = self.env
        env.log.info(f"cycle {env.sched.now()}: DAT out credits of slice {self.slice_index} released")
        self.credits.release()
        await env.done(self.reads + [self.stash])


async def prepare_hold(env, slice_index, set_index, hold):
    if not hold:
        return None
    if not env.stash_en:
        env.log.info("no stash engine in this build, so the DAT in queue is not held and the case runs without it")
        return None
    inbound = InboundHold(env, slice_index, set_index)
    await inbound.prepare()
    return inbound


async def bound_trk(env, slice_index, hart, txn, limit=3000):
    """Tracker of a transaction once the model has seen its DataPull"""
    key = (slice_index, hart, txn.txn)
    await env.wait_for(lambda: key in env.model.txns and env.model.txns[key].trk is not None, limit=limit)
    return env.model.txns[key].trk


def cycles_of(msgs):
    return [msg.cycle for msg in msgs]


@cocotb.test()
@cocotb.parametrize(hold=(False, True))
async def test_early_snoop_answer(dut, hold):
    """A forged SnpRespData that reaches the slice before the snoop of its hart, then the real answer"""
    env = await begin(dut, "early_answer", early_config(SEEDS["early_answer"]))
    since = env.model.now()
    owner, requester, holder, spender = (agent(env, hart) for hart in (OWNER, READER, 0, SPENDER))
    slice_index = 1
    line = env.line(slice_index, 160, 1600)
    spare = env.line(slice_index, 161, 1601)
    env.preload([line, spare])

    # Owner writes the line, and a spare line is held for the snoop that spends the SNP credit
    await env.done(owner.op_read_unique(line, store=True))
    await env.done(holder.op_read_unique(spare))
    if not env.amo_en:
        atomic = requester.op_atomic(line, P.AMO_ADD, flits.AMO_SIZE_8, 8, 0x1234)
        await env.done(atomic)
        check(atomic.err, "an Atomic without the atomic unit was answered without error")
        env.log.info("no atomic unit in this build: the Atomic was refused at decode, no tracker to forge for")
        await check_quiet(env, since)
        await env.finish()
        return
    inbound = await prepare_hold(env, slice_index, 200, hold)
    if inbound is not None:
        await inbound.engage()
    ports = PortTimes(env, slice_index)

    # Keep every further snoop of the slice inside it
    snoops = env.mesh.hold_credits(slice_index, flits.SNP)
    if snoops.at_slice:
        spender.op_read_unique(spare)
        await env.wait_for(lambda: snoops.at_slice == 0, limit=2000)
    env.log.info(f"cycle {env.sched.now()}: SNP credits of slice {slice_index} used up and held")

    # Send the Atomic and forge the owner's answer once its tracker is known from the DataPull
    atomic = requester.op_atomic(line, P.AMO_ADD, flits.AMO_SIZE_8, 8, 0x1234)
    trk = await bound_trk(env, slice_index, READER, atomic)
    forge_answer(env, slice_index, trk, line, "SnpRespData", hart=OWNER,
                 flags=(flits.RESP_I, 1, 0))
    forged = lambda: ports.ins(flits.DATI, op=flits.SNP_RESP_DATA, hart=OWNER, trk=trk)  # noqa: E731
    await env.wait_for(lambda: len(forged()) == 2, limit=2000)
    early = cycles_of(forged())
    sent = ports.outs(flits.SNP, hart=OWNER, line=line)
    check(not sent, f"the snoop of hart {OWNER} left at {cycles_of(sent)}, before the forged answer came in")
    env.log.info(f"forged SnpRespData beats naming tracker {trk} taken at cycles {early}, no snoop sent yet")

    # Let the snoop go and the owner answer for real
    snoops.release()
    await env.wait_for(lambda: ports.outs(flits.SNP, hart=OWNER, line=line), limit=2000)
    snooped = cycles_of(ports.outs(flits.SNP, hart=OWNER, line=line))
    if inbound is not None:
        await env.sched.cycles(QUEUE_HOLD)
        check(not atomic.done.is_set(), "the Atomic ended while the DAT in queue was held")
        await inbound.release()
    await env.done(atomic)
    real = cycles_of(forged())[2:]
    env.log.info(f"snoop of hart {OWNER} sent at {snooped}, forged beats in at {early}, real beats in at {real}")
    check(len(real) == 2, f"the owner's real SnpRespData came in {len(real)} beats")
    await check_quiet(env, since)

    # The line ends M{} with the owner's data and the Atomic's sum
    await States(env).expect(line, "M", set())
    await expect_hits(env, [line], holder, holder)
    await env.finish()


@cocotb.test()
@cocotb.parametrize(hold=(False, True))
async def test_early_write_data(dut, hold):
    """WriteData forged by a WriteBack's requester before the DataPull leaves the slice, then the real data"""
    env = await begin(dut, "early_write_data", early_config(SEEDS["early_write_data"]))
    since = env.model.now()
    owner, spender, reader = agent(env, OWNER), agent(env, READER), agent(env, 0)
    slice_index = 0
    lines = [env.line(slice_index, 170 + k, 1700 + k) for k in range(3)]
    env.preload(lines)
    inbound = await prepare_hold(env, slice_index, 210, hold)

    # See which eviction trackers WriteBacks of a quiet slice take
    trackers = []
    for line in lines[:2]:
        await env.done(owner.op_read_unique(line, store=True))
        writeback = owner.op_evict(line)
        await env.done(writeback)
        trackers.append(model_trk(env, slice_index, OWNER, writeback))
    candidates = sorted(set(range(48, 48 + EARLY_CANDIDATES)) | set(trackers))
    env.log.info(f"WriteBacks took trackers {trackers}, forged WriteData will name trackers {candidates}")

    line = lines[2]
    await env.done(owner.op_read_unique(line, store=True))
    if inbound is not None:
        await inbound.engage()
    ports = PortTimes(env, slice_index)

    # Keep every further RSP out message of the slice inside it
    responses = env.mesh.hold_credits(slice_index, flits.RSPO)
    if responses.at_slice:
        spender.op_mask(0xFFFF)
        await env.wait_for(lambda: responses.at_slice == 0, limit=2000)
    env.log.info(f"cycle {env.sched.now()}: RSP out credits of slice {slice_index} used up and held")

    # Send the WriteBack and forge its WriteData once the request is in the slice
    writeback = owner.op_evict(line)
    check(writeback is not None and writeback.op == flits.WRITE_BACK, "the owner did not send a WriteBack")
    await env.wait_for(lambda: ports.ins(flits.REQ, op=flits.WRITE_BACK, hart=OWNER), limit=2000)
    sent_at = env.sched.now()
    # Name every likely tracker, because the choice of a free tracker is not specified
    for serial, candidate in enumerate(candidates):
        send_stray(env, slice_index, OWNER, candidate, flits.WRITE_DATA, unique_value(line, OWNER, 1900 + serial))
    forged = lambda: [msg for msg in ports.ins(flits.DATI, op=flits.WRITE_DATA, hart=OWNER)  # noqa: E731
                      if msg.cycle >= sent_at]
    await env.wait_for(lambda: len(forged()) == 2 * len(candidates), limit=2000)
    early = cycles_of(forged())
    pulls = ports.outs(flits.RSPO, op=flits.DATA_PULL, hart=OWNER)
    check(not pulls, f"the DataPull left at {cycles_of(pulls)}, before the forged WriteData came in")
    env.log.info(f"forged WriteData naming trackers {candidates} taken at cycles {early}, no DataPull sent yet")

    # Let the DataPull go, and the owner send its real data
    responses.release()
    trk = await bound_trk(env, slice_index, OWNER, writeback)
    check(trk in candidates, f"the WriteBack took tracker {trk}, which no forged beat named")
    pulled = cycles_of(ports.outs(flits.RSPO, op=flits.DATA_PULL, hart=OWNER))
    if inbound is not None:
        await env.sched.cycles(QUEUE_HOLD)
        check(not writeback.done.is_set(), "the WriteBack ended while the DAT in queue was held")
        await inbound.release()
    await env.done(writeback)
    real = cycles_of(forged())[2 * len(candidates):]
    env.log.info(f"DataPull sent at {pulled}, forged beats in at {early}, real beats in at {real}")
    check(len(real) == 2, f"the real WriteData came in {len(real)} beats")
    await check_quiet(env, since)

    # The line ends M{} with the data sent after the DataPull
    await States(env).expect(line, "M", set())
    await expect_hits(env, [line], reader, reader)
    await env.finish()


@cocotb.test()
async def test_fanout_second_answer(dut):
    """A sharer's forged SnpRespData after its real SnpResp, interleaved with an owner's SnpRespData beats"""
    env = await begin(dut, "fanout_answer", quiet_config(SEEDS["fanout_answer"]))
    since = env.model.now()
    first, second, owner = agent(env, 0), agent(env, 9), agent(env, OWNER)
    requester, cleaner, reader = agent(env, READER), agent(env, 14), agent(env, 23)
    slice_index = 1
    line = env.line(slice_index, 180, 1800)
    other = env.line(slice_index, 181, 1801)
    states = States(env)
    await states.make(line, "O{X}", [first, second])
    await states.make(other, "E{B}dirty", [owner, reader])
    ports = PortTimes(env, slice_index)

    # Hold the second sharer's SnpResp and each beat of the owner's SnpRespData
    late = env.mesh.hold(lambda kind, msg, src, dst: kind == flits.RSPI and src == second.hart and
                         msg.op == flits.SNP_RESP, "SnpResp of the second sharer")
    beats = [env.mesh.hold(lambda kind, msg, src, dst, beat=beat: kind == flits.DATI and src == OWNER and
                           msg.op == flits.SNP_RESP_DATA and msg.beat == beat, f"owner beat {beat}")
             for beat in (0, 1)]
    read = requester.op_read_unique(line)
    clean = cleaner.op_clean_invalid(other)
    answered = lambda: ports.ins(flits.RSPI, op=flits.SNP_RESP, hart=first.hart)  # noqa: E731
    await env.wait_for(lambda: answered() and beats[0].count and beats[1].count and late.count, limit=3000)
    trk = answered()[0].trk
    env.log.info(f"cycle {env.sched.now()}: sharer {first.hart} answered tracker {trk}, sharer {second.hart} and "
                 f"owner {OWNER} held")

    # Interleave the owner's beats with a forged second answer of the first sharer
    value = unique_value(line, first.hart, 1950)
    for beat in (0, 1):
        beats[beat].release()
        send_stray(env, slice_index, first.hart, trk, flits.SNP_RESP_DATA, value, beats=(beat,),
                   state=flits.RESP_I, dirty=1)
        await env.sched.cycles(1)
    await env.wait_for(lambda: len(ports.ins(flits.DATI, op=flits.SNP_RESP_DATA)) == 4, limit=2000)
    order = [(msg.cycle, msg.hart, msg.beat) for msg in ports.ins(flits.DATI, op=flits.SNP_RESP_DATA)]
    env.log.info(f"SnpRespData beats in as (cycle, hart, beat): {order}")
    check([hart for _, hart, _ in order] != [OWNER, OWNER, first.hart, first.hart],
          "the forged beats did not interleave with the owner's")
    await env.sched.cycles(HOLD_CYCLES)
    late.release()
    await env.done([read, clean])
    await check_quiet(env, since)

    # The requester's copy goes, so the read back hits the slice copy
    await env.done(requester.op_evict(line))
    await expect_hits(env, [line], reader, reader)
    await read_back(env, [other], reader, reader)
    await env.finish()


# Harts of the doubled answers: the snooped hart, the hart that cleans and the hart that reads last
SNOOPED, CLEANER, LATE_READER = 7, 18, 24
DOUBLE_HARTS = (SNOOPED, CLEANER, LATE_READER, 0, 9, 14, 27, 31)

# Arrival of the SnpResp, in cycles after beat 0 of the SnpRespData, for the sweep
ANSWER_OFFSETS = tuple(range(-4, 5))

# Harts and idle trackers of the two drops in one log
RESPONDER, DATA_SENDER = 11, 28
RESPONSE_TRK, DATA_TRK = 5, 9

# Spacings of the two drops, in cycles from beat 0 of the SnpRespData to the SnpResp
DROP_SPACINGS = tuple(range(12, -1, -1))

# Cycles within which two errors of a slice may be logged in either order
LOG_ORDER_SLACK = 8


def schedule_at(env, cycle, action):
    """Run an action right after the rising edge of a cycle"""
    if cycle <= env.sched.now():
        raise AssertionError(f"cycle {cycle} is already past, at cycle {env.sched.now()}")
    env.sched.at(cycle, action)


def arrivals(ports, hart, trk):
    """Cycles at which the SnpResp and each SnpRespData beat of a hart naming a tracker reached the slice"""
    responses = cycles_of(ports.ins(flits.RSPI, op=flits.SNP_RESP, hart=hart, trk=trk))
    beats = {beat: cycles_of([msg for msg in ports.ins(flits.DATI, op=flits.SNP_RESP_DATA, hart=hart, trk=trk)
                              if msg.beat == beat]) for beat in (0, 1)}
    return responses, beats


def check_placed(ports, hart, trk, offset):
    """The SnpResp arrived offset cycles after beat 0, and beat 1 one cycle after beat 0"""
    responses, beats = arrivals(ports, hart, trk)
    check(len(responses) == 1 and len(beats[0]) == 1 and len(beats[1]) == 1,
          f"hart {hart} was to send one SnpResp and one SnpRespData naming tracker {trk}, the slice took "
          f"SnpResp at {responses} and beats at {beats}")
    seen = responses[0] - beats[0][0]
    check(seen == offset and beats[1][0] == beats[0][0] + 1,
          f"the answers arrived with SnpResp at {responses[0]} and beats at {beats[0][0]} and {beats[1][0]}, "
          f"not with the SnpResp {offset} cycles after beat 0 and beat 1 after it")
    return responses[0], beats[0][0], beats[1][0]


async def expect_doubled_log(env, slice_index, hart, trk, since):
    """Exactly one PROTOCOL error with the hart and the tracker, as the model also says"""
    await expect_log(env, slice_index, PROTOCOL, count=0, hart=hart, trk=trk)
    await expect_model_log(env, slice_index, since)
    await clear_log(env, slice_index)


async def answer_twice(env, slice_index, set_index, dirty, offset, serial):
    """Hart 7 answers the SnpClean of a CleanShared from hart 18 with both a SnpResp (S) and a SnpRespData
    (S, dirty), the SnpResp offset cycles after beat 0

    With dirty unset hart 7 holds the line E and clean, answers SnpResp itself, and the SnpRespData is forged
    with other data. With dirty set hart 7 holds it M, answers SnpRespData with its data itself, and the
    SnpResp is forged. The answer that arrives first is taken, the SnpResp when both arrive in one cycle.
    """
    since = env.model.now()
    snooped, cleaner, reader = agent(env, SNOOPED), agent(env, CLEANER), agent(env, LATE_READER)
    line = env.line(slice_index, set_index, 3000 + serial)
    env.preload([line])
    original = line_in_memory(env, line)

    # Fill the line at hart 7 from memory
    if dirty:
        await env.done(snooped.op_read_unique(line, store=True))
        check(snooped.state(line) == M, f"hart {SNOOPED} holds line {line:#x} in {snooped.state(line)}, not M")
    else:
        await env.done(snooped.op_load(line))
        check(snooped.state(line) == E, f"hart {SNOOPED} holds line {line:#x} in {snooped.state(line)}, not E")
    await States(env).expect(line, "E", {SNOOPED})
    own = snooped.data[line]
    forged = unique_value(line, SNOOPED, 3000 + serial)
    env.log.info(f"line {line:#x} is E{{{SNOOPED}}} at slice {slice_index}, hart {SNOOPED} holds it "
                 f"{snooped.state(line)}")

    # Hold hart 7's own answer
    own_op = flits.SNP_RESP_DATA if dirty else flits.SNP_RESP
    held = gate_from_hart(env, SNOOPED, flits.DATI if dirty else flits.RSPI, own_op)
    ports = PortTimes(env, slice_index)
    writes = len(env.model.lines[line].axi_writes)
    clean = cleaner.op_clean_shared(line)
    await held.wait_parked(2 if dirty else 1)
    snoops = ports.outs(flits.SNP, hart=SNOOPED, line=line)
    check(len(snoops) == 1 and snoops[0].op == flits.SNP_CLEAN,
          f"hart {SNOOPED} got {snoops} for the CleanShared, not one SnpClean")
    trk = snoops[0].trk
    env.log.info(f"cycle {env.sched.now()}: SnpClean to hart {SNOOPED} names tracker {trk}, its "
                 f"{'SnpRespData' if dirty else 'SnpResp'} is held")

    # Time both answers
    env.model.stray_data.expect_double(slice_index, SNOOPED, trk, snooped)
    data_at = env.sched.now() + 4 + max(0, -offset)
    response_at = data_at + offset
    if dirty:
        schedule_at(env, data_at, held.release)
        schedule_at(env, response_at, lambda: send_snoop_response(env, slice_index, SNOOPED, trk, flits.RESP_S))
    else:
        schedule_at(env, response_at, held.release)
        for beat in (0, 1):
            schedule_at(env, data_at + beat, lambda beat=beat: send_stray(
                env, slice_index, SNOOPED, trk, flits.SNP_RESP_DATA, forged, beats=(beat,), state=flits.RESP_S,
                dirty=1))
    await env.done(clean)
    await env.drain()
    response, first, second = check_placed(ports, SNOOPED, trk, offset)

    # Expect the first answer taken
    data_taken = first < response
    taken_value = own if dirty else forged
    expected = taken_value if data_taken else original
    env.log.info(f"SnpResp in at cycle {response}, SnpRespData beats in at {first} and {second}: the "
                 f"{'SnpRespData' if data_taken else 'SnpResp'} must be taken")

    # Check completion, memory and log
    check(clean.err == 0, "the CleanShared ended with err")
    written = env.model.lines[line].axi_writes[writes:]
    check(len(written) == int(data_taken),
          f"the CleanShared made {len(written)} memory writes, expected {int(data_taken)}")
    check(line_in_memory(env, line) == expected,
          f"memory holds {line_in_memory(env, line) & 0xFFFF_FFFF:08x}.. for line {line:#x}, expected "
          f"{expected & 0xFFFF_FFFF:08x}..")
    unseen = env.model.stray_data.unseen()
    check(not unseen, "answers that the model did not judge:\n  " + "\n  ".join(unseen))
    owed = unreturned_dat_credits(env)
    check(not owed, f"DAT in credits not returned after the answers, by slice: {owed}")
    await expect_doubled_log(env, slice_index, SNOOPED, trk, since)

    # Read the slice copy
    await States(env).expect(line, "S", {SNOOPED})
    read = await env.done(reader.op_load(line))
    check(read.err == 0 and reader.data.get(line) == expected,
          f"hart {LATE_READER} read {reader.data.get(line, 0) & 0xFFFF_FFFF:08x}.. from line {line:#x}, "
          f"expected {expected & 0xFFFF_FFFF:08x}..")
    env.log.info(f"hart {LATE_READER} read the data of the taken answer, memory holds it too")


@cocotb.test()
async def test_same_cycle_answers(dut):
    """A SnpResp and beat 0 of a SnpRespData of one hart in one cycle: the SnpResp is taken"""
    env = await begin(dut, "same_cycle", quiet_config(SEEDS["same_cycle"], DOUBLE_HARTS))
    await answer_twice(env, 0, 190, dirty=False, offset=0, serial=0)
    await env.finish()


@cocotb.test()
async def test_data_first_answers(dut):
    """Beat 0 of a SnpRespData one cycle before the SnpResp of the same hart: the SnpRespData is taken"""
    env = await begin(dut, "data_first", quiet_config(SEEDS["data_first"], DOUBLE_HARTS))
    await answer_twice(env, 0, 191, dirty=False, offset=1, serial=1)
    await env.finish()


@cocotb.test()
@cocotb.parametrize(dirty=(False, True), offset=ANSWER_OFFSETS)
async def test_answer_order_sweep(dut, dirty, offset):
    """The SnpResp from 4 cycles before to 4 cycles after beat 0 of the SnpRespData, on a clean and a dirty line"""
    env = await begin(dut, "answer_order", quiet_config(SEEDS["answer_order"], DOUBLE_HARTS))
    await answer_twice(env, 1, 192, dirty=dirty, offset=offset, serial=10 + offset + 20 * int(dirty))
    await env.finish()


async def two_drops(env, slice_index, spacing):
    """A SnpResp of hart 11 and a SnpRespData of hart 28, each naming an idle tracker, with beat 0 of the
    SnpRespData spacing cycles before the SnpResp, into an empty log"""
    since = env.model.now()
    await expect_empty_log(env, slice_index)
    ports = PortTimes(env, slice_index)
    line = env.line(slice_index, 193, 3100)
    value = unique_value(line, DATA_SENDER, 3100 + spacing)

    # Time both drops
    env.model.regs.expect_stray(slice_index, RESPONDER, RESPONSE_TRK)
    data_at = env.sched.now() + 4
    for beat in (0, 1):
        schedule_at(env, data_at + beat, lambda beat=beat: send_stray(
            env, slice_index, DATA_SENDER, DATA_TRK, flits.SNP_RESP_DATA, value, beats=(beat,), state=flits.RESP_I,
            dirty=1))
    schedule_at(env, data_at + spacing, lambda: send_snoop_response(env, slice_index, RESPONDER, RESPONSE_TRK,
                                                                    flits.RESP_I))
    await env.sched.cycles(spacing + 40)
    responses = cycles_of(ports.ins(flits.RSPI, op=flits.SNP_RESP, hart=RESPONDER, trk=RESPONSE_TRK))
    beats = cycles_of(ports.ins(flits.DATI, op=flits.SNP_RESP_DATA, hart=DATA_SENDER, trk=DATA_TRK))
    check(len(responses) == 1 and len(beats) == 2 and responses[0] - beats[0] == spacing and
          beats[1] == beats[0] + 1,
          f"SnpResp arrived at {responses} and the SnpRespData beats at {beats}, not {spacing} cycles apart")
    env.log.info(f"SnpRespData beats of hart {DATA_SENDER} in at {beats}, SnpResp of hart {RESPONDER} in at "
                 f"{responses[0]}")

    # Check one kept, one counted
    await env.drain()
    unseen = env.model.stray_data.unseen()
    check(not unseen, "forged beats that the model did not see dropped:\n  " + "\n  ".join(unseen))
    events = [event for event in env.model.regs.events[slice_index] if event.cycle >= since]
    check(len(events) == 2 and all(event.kind == PROTOCOL for event in events),
          f"the model saw {events}, not two PROTOCOL errors")
    first = min(event.cycle for event in events)
    kept = {(event.hart, event.trk) for event in events if event.cycle <= first + LOG_ORDER_SLACK}
    log = await read_log(env, slice_index)
    wrong = []
    if log.valid != 1 or log.kind != PROTOCOL:
        wrong.append(f"VALID {log.valid} and kind {log.kind}, expected 1 and {PROTOCOL}")
    if (log.hart, log.trk) not in kept:
        wrong.append(f"hart {log.hart} and tracker {log.trk} kept, expected one of {sorted(kept)}")
    if log.count != 1:
        wrong.append(f"ERR_COUNT {log.count}, expected 1")
    check(not wrong, f"error log of slice {slice_index} after two drops {spacing} cycles apart: "
          + "; ".join(wrong) + f"; read {log}")
    env.log.info(f"error log of slice {slice_index}: {log}")
    await clear_log(env, slice_index)


@cocotb.test()
async def test_two_drops_one_cycle(dut):
    """A dropped SnpResp and a dropped SnpRespData judged in one cycle both count in the log"""
    env = await begin(dut, "two_drops", quiet_config(SEEDS["two_drops"], DOUBLE_HARTS))
    await two_drops(env, 0, 3)
    await env.finish()


@cocotb.test()
@cocotb.parametrize(spacing=DROP_SPACINGS)
async def test_two_drops_spacing(dut, spacing):
    """Two drops into an empty log, from 12 cycles apart to the same cycle, give a kept entry and ERR_COUNT 1"""
    env = await begin(dut, "drop_spacing", quiet_config(SEEDS["drop_spacing"], DOUBLE_HARTS))
    await two_drops(env, 1, spacing)
    await env.finish()
