# Races of far atomics

import os
import sys

import cocotb
import pytest

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from tb import flits, model_amo  # noqa: E402
from tb.model import UNKNOWN, initial_value  # noqa: E402
from tb.model_regs import AXI_READ, DATA_UE  # noqa: E402
from tb.params import P  # noqa: E402
from tb.reg_access import clear_log, data_syndrome, expect_log, inject_data, poison_entries  # noqa: E402
from tb.scenario import States, directed_config, gate_from_hart, gate_req, read_cases, set_masks, start  # noqa: E402

SEEDS = {row[0]: int(row[1]) for row in read_cases("atomic_races.txt")}

LINE_BYTES = 64
REQUEST_TRACKERS = 48

# Two flips in one word of a beat, a double-bit error
DOUBLE_FLIPS = (3, 17)

# Cycles that a victim's answer or a last R beat is held back
HOLD_CYCLES = 1500

# Read latency of the Atomic's own AXI read in the poisoned case
SLOW_READ = 900

# A transaction that makes no progress for this many cycles is a hang
HANG_CYCLES = 10_000

NO_ATOMICS = "AMO_EN is 0 in this build, so no Atomic is served and the case cannot be reached"
NO_ECC = "ECC_EN is 0 in this build, so no double-bit data error can be injected"


def race_config(name):
    """Directed set-up whose operands always follow their DataPull within a few cycles"""
    config = directed_config(SEEDS[name])
    config.hart.operand_late = 0.0
    return config


def address(line):
    return line << 6


def memory_value(env, line):
    data = env.memories[env.amap.slice_of(line)].ram.read(line * LINE_BYTES, LINE_BYTES)
    return int.from_bytes(data, "little")


def record(env, line):
    return env.model.lines.get(line)


def reads_of(env, line):
    rec = record(env, line)
    return rec.reads if rec is not None else 0


def writes_of(env, line):
    rec = record(env, line)
    return len(rec.axi_writes) if rec is not None else 0


def latest(env, line):
    value = env.model.value_of(line)
    if value is UNKNOWN:
        raise AssertionError(f"line {line:#x} has no known value to check an Atomic against")
    return value


def model_txn(env, agent, txn):
    return env.model.txns.get((txn.slice, agent.hart, txn.txn))


def check_atomic(txn, answer, err, old, what):
    seen = (txn.answer, txn.err, txn.old)
    if seen != (answer, err, old):
        shown = f"{txn.old:#x}" if txn.old is not None else "none"
        wanted = f"{old:#x}" if old is not None else "none"
        raise AssertionError(f"{what}: the Atomic on line {txn.line:#x} got {txn.answer} err {txn.err} old {shown}, "
                             f"expected {answer} err {err} old {wanted}")


async def hold_trackers(env, readers, slice_index, set_base, tag_base, count):
    """Take request trackers of a slice with reads whose CompAcks are parked in the mesh"""
    gates = [gate_from_hart(env, agent.hart, flits.RSPI, flits.COMP_ACK) for agent in readers]
    lines = [env.line(slice_index, set_base + index, tag_base + index) for index in range(count)]
    env.preload(lines)
    reads = [readers[index % len(readers)].op_load(line) for index, line in enumerate(lines)]
    await env.wait_for(lambda: sum(gate.count for gate in gates) == count, limit=5000)
    env.log.info(f"slice {slice_index}: {count} request trackers held by reads at cycle {env.sched.now()}")
    return gates, reads


async def free_trackers(env, gates, reads):
    for gate in gates:
        gate.release()
    await env.done(reads)


async def read_line(env, agent, line, expected, what, err=0):
    if agent.state(line) != "I":
        await env.done(agent.op_evict(line))
    txn = await env.done(agent.op_load(line))
    if err:
        if not txn.err or agent.state(line) != "I":
            raise AssertionError(f"{what}: hart {agent.hart} read line {line:#x} with error flag {txn.err}, "
                                 f"expected the flag and no copy")
        return txn
    seen = agent.data.get(line)
    if txn.err or seen != expected:
        shown = f"{seen:#x}" if seen is not None else "no copy"
        raise AssertionError(f"{what}: hart {agent.hart} read line {line:#x} as {shown} with error flag {txn.err}, "
                             f"expected {expected:#x}")
    return txn


async def check_tracker_wait(env, agent, probe, released, what):
    """The probe read took the Atomic's tracker, and only after the event at cycle released"""
    await env.done(probe)
    request = model_txn(env, agent, probe)
    cycles = record(env, probe.line).read_cycles
    if not cycles:
        raise AssertionError(f"{what}: the read of line {probe.line:#x} made no memory read")
    if cycles[0] <= released or probe.finished <= released:
        raise AssertionError(f"{what}: the read of line {probe.line:#x} issued its AR in cycle {cycles[0]} and "
                             f"completed in cycle {probe.finished}, but the Atomic's tracker was not free before "
                             f"cycle {released}")
    if request is None or request.trk is None:
        raise AssertionError(f"{what}: the reference model has no tracker for the read of line {probe.line:#x}")
    return request


def atomic_record(env, agent, txn):
    """The reference model's record of a hart's Atomic, once the Atomic has reached its slice"""
    request = model_txn(env, agent, txn)
    if request is None or request.op != flits.ATOMIC or request.line != txn.line or request.arrival < txn.first_sent:
        return None
    return request


async def operand_in(env, agent, txn, what):
    """Wait until the Atomic's operand has reached the slice and return the cycle it came in"""
    def arrived_operand():
        request = atomic_record(env, agent, txn)
        return request is not None and request.operand_at is not None

    try:
        await env.wait_for(arrived_operand, limit=2000)
    except AssertionError as error:
        raise AssertionError(f"{what}: the operand of hart {agent.hart}'s Atomic on line {txn.line:#x} did not reach "
                             f"the slice within 2000 cycles of the Atomic, so no DataPull came at its first pass "
                             f"through the tag pipeline") from error
    return atomic_record(env, agent, txn).operand_at


def field_of(value, size, offset):
    count = 4 if size == P.AMO_SIZE_4 else 8
    return (value >> (8 * offset)) & ((1 << (8 * count)) - 1)


def same_tracker(env, requester, txn, request, what):
    atomic_request = model_txn(env, requester, txn)
    if atomic_request is None or atomic_request.trk != request.trk:
        held = atomic_request.trk if atomic_request is not None else "unknown"
        raise AssertionError(f"{what}: the read took tracker {request.trk}, not the Atomic's tracker {held}, so "
                             f"the other trackers were not all held")


async def push_out_of_buffer(env, states, harts, line, slice_index, set_base, tag_base):
    """Evict dirty lines until the writeback buffer no longer holds the line"""
    count = 0
    while env.model.buffered(line):
        victim = env.line(slice_index, set_base + count, tag_base + count)
        newcomer = env.line(slice_index, set_base + count, tag_base + 64 + count)
        env.preload([victim, newcomer])
        await states.make(victim, "M{}", harts)
        await env.done(harts[5].op_load(newcomer))
        await env.drain()
        count += 1
        if count > 40:
            raise AssertionError(f"{count} dirty evictions left line {line:#x} in the writeback buffer")
    env.log.info(f"{count} dirty evictions took the buffer entry of line {line:#x}")


@cocotb.test()
async def test_slow_victim_answer_holds_atomic_tracker(dut):
    """An Atomic filled from the writeback buffer keeps its tracker until its victim's owner answers"""
    # A design that releases the tracker once the beat is written lets the probe read take it while B's
    # SnpRespData is parked: the probe completes during the hold, B's answer then names the probe's tracker
    # and memory keeps the victim's data from before B's store.
    env = await start(dut, "slow_victim_answer_holds_atomic_tracker", race_config("slow_victim"))
    if not env.amo_en:
        pytest.skip(NO_ATOMICS)
    states = States(env)
    harts = env.agents()
    maker, owner, requester, reader = harts[0], harts[1], harts[3], harts[5]
    probe_agent = harts[7]
    readers = [harts[2], harts[4], harts[6]]
    slice_index, set_index = 0, 20
    line = env.line(slice_index, set_index, 9500)
    victim = env.line(slice_index, set_index, 9501)
    probe_line = env.line(slice_index, 200, 9502)
    env.preload([line, victim, probe_line])

    # Put the line M{} in way 0, then let the owner's dirty copy of the victim take the way
    await set_masks(env, [maker, owner, requester], 0x0001)
    await states.make(line, "M{}", harts)
    await env.done(owner.op_read_unique(victim, store=True))
    await states.expect(victim, "E", {owner.hart})
    if not env.model.buffered(line):
        raise AssertionError(f"line {line:#x} left the writeback buffer before the Atomic, so the case is not "
                             f"reached")
    owner_value = owner.data[victim]
    before = latest(env, line)
    victim_writes = writes_of(env, victim)
    line_reads = reads_of(env, line)

    # Hold every other request tracker and the owner's answer to its SnpInvalid
    gates, reads = await hold_trackers(env, readers, slice_index, 100, 9600, REQUEST_TRACKERS - 1)
    answer_gate = gate_from_hart(env, owner.hart, flits.DATI, flits.SNP_RESP_DATA)

    # Run the Atomic, then a read of another line that needs its tracker
    operand = 0x0F0F_1234_5678_9ABC
    old, after = model_amo.apply(before, P.AMO_ADD, P.AMO_SIZE_8, 16, operand)
    txn = requester.op_atomic(line, P.AMO_ADD, P.AMO_SIZE_8, 16, operand)
    await answer_gate.wait_parked(2)
    env.log.info(f"cycle {env.sched.now()}: hart {owner.hart} answers the victim's SnpInvalid, answer parked")
    probe = probe_agent.op_load(probe_line)
    await env.sched.cycles(HOLD_CYCLES)
    if probe.done.is_set():
        raise AssertionError(f"the read of line {probe_line:#x} completed in cycle {probe.finished} while the "
                             f"victim's dirty answer was parked, so the Atomic's tracker was released early")
    if not txn.done.is_set():
        raise AssertionError("the Atomic got no AtomicData while only its victim's answer was outstanding")
    check_atomic(txn, "AtomicData", 0, old, "Atomic beside a slow victim")
    if reads_of(env, line) != line_reads:
        raise AssertionError(f"the Atomic read line {line:#x} from memory, so its fill did not come from the "
                             f"writeback buffer and the case is not reached")
    env.log.info(f"cycle {env.sched.now()}: AtomicData in, read of line {probe_line:#x} still waiting")

    # Release the answer; the read then takes the tracker
    released = env.sched.now()
    answer_gate.release()
    request = await check_tracker_wait(env, probe_agent, probe, released, "slow victim answer")
    same_tracker(env, requester, txn, request, "slow victim answer")
    if probe_agent.data.get(probe_line) != initial_value(probe_line):
        raise AssertionError(f"the read of line {probe_line:#x} got another line's data")
    env.log.info(f"read of line {probe_line:#x} took tracker {request.trk} in cycle "
                 f"{record(env, probe_line).read_cycles[0]}, after the answer was released in cycle {released}")
    await free_trackers(env, gates, reads)
    await env.drain()

    # The owner's dirty data reached memory, and the Atomic's result is in the slice
    await env.wait_for(lambda: writes_of(env, victim) > victim_writes and record(env, victim).open_writes == 0,
                       limit=4000)
    if memory_value(env, victim) != owner_value:
        raise AssertionError(f"memory holds {memory_value(env, victim):#x} for the victim {victim:#x}, expected "
                             f"hart {owner.hart}'s dirty data {owner_value:#x}")
    await read_line(env, reader, line, after, "line after the Atomic")
    env.log.info("victim's dirty data in memory, Atomic's result read back")
    await env.finish()


async def slow_read_case(env, what, line, requester, readers, probe_agent, set_base, tag_base, slow_read,
                         release_beat=None):
    """Run a failing Atomic miss while every other tracker is held, then a read that needs its tracker

    slow_read starts the Atomic, and release_beat, when given, lets the held last R beat go. The cycle of the last
    R beat of the Atomic's read is returned.
    """
    slice_index = env.amap.slice_of(line)
    state = env.model.slices[slice_index]
    probe_line = env.line(slice_index, set_base + REQUEST_TRACKERS, tag_base + REQUEST_TRACKERS)
    env.preload([probe_line])
    reads = reads_of(env, line)
    gates, held = await hold_trackers(env, readers, slice_index, set_base, tag_base, REQUEST_TRACKERS - 1)

    # Start the Atomic and find its read
    txn = slow_read()
    await env.wait_for(lambda: reads_of(env, line) > reads, limit=2000)
    arid = next(key for key, value in state.reads_by_id.items() if value == line)
    env.log.info(f"{what}: cycle {env.sched.now()}: the Atomic's AR left with ARID {arid}")

    # A read of another line waits for that tracker
    await env.sched.cycles(env.config.memory.rd_lat + 40)
    probe = probe_agent.op_load(probe_line)
    if release_beat is not None:
        await env.sched.cycles(HOLD_CYCLES)
        if state.reads_by_id.get(arid) != line:
            raise AssertionError(f"{what}: the last R beat of the Atomic's read came while it was held")
        env.log.info(f"{what}: cycle {env.sched.now()}: releasing the last R beat, Atomic answered: "
                     f"{txn.done.is_set()}, read of line {probe_line:#x} answered: {probe.done.is_set()}")
        release_beat()
    await env.wait_for(lambda: state.reads_by_id.get(arid) != line, limit=SLOW_READ + HOLD_CYCLES)
    last_beat = record(env, line).fill_done
    env.log.info(f"{what}: last R beat of the Atomic's read in cycle {last_beat}")

    # The read took the Atomic's tracker only after that beat, and got its own line
    await env.done(txn)
    check_atomic(txn, "AtomicData", 1, 0, what)
    request = await check_tracker_wait(env, probe_agent, probe, last_beat, what)
    same_tracker(env, requester, txn, request, what)
    if probe_agent.data.get(probe_line) != initial_value(probe_line):
        raise AssertionError(f"{what}: the read of line {probe_line:#x} got data that is not its own line's")
    env.log.info(f"{what}: read of line {probe_line:#x} issued its AR in cycle "
                 f"{record(env, probe_line).read_cycles[0]} and got its own data")
    await free_trackers(env, gates, held)
    await env.drain()
    if reads_of(env, line) != reads + 1:
        raise AssertionError(f"{what}: the Atomic made {reads_of(env, line) - reads} memory reads, expected 1")
    return last_beat


@cocotb.test()
async def test_poisoned_miss_holds_tracker_until_last_beat(dut):
    """An Atomic that misses on a poisoned line keeps its tracker until the last R beat of its own read"""
    # A design that releases the tracker when the poisoned line is found at the AR lets the probe read issue an
    # AR with the same ARID while the Atomic's slow read is outstanding: the model reports the second read of
    # the ARID, the probe's AR comes before the last beat and the probe can be filled with the poisoned line.
    env = await start(dut, "poisoned_miss_holds_tracker_until_last_beat", race_config("poisoned_miss"))
    if not env.amo_en:
        pytest.skip(NO_ATOMICS)
    states = States(env)
    harts = env.agents()
    requester, probe_agent = harts[3], harts[7]
    readers = [harts[1], harts[2], harts[4], harts[6]]
    await set_masks(env, harts, 0x0001)
    slice_index, set_index = 1, 70
    line = env.line(slice_index, set_index, 9700)
    other = env.line(slice_index, set_index, 9701)
    memory = env.memories[slice_index]
    await clear_log(env, slice_index)

    # Poison the line with a failed write of its eviction, then take its buffer entry
    env.preload([line, other])
    memory.set_write_error(line)
    await states.make(line, "M{}", harts)
    await env.done(harts[5].op_load(other))
    await env.wait_for(lambda: record(env, line).failed_writes, limit=4000)
    memory.set_write_error(line, False)
    await env.sched.cycles(16)
    valid, entries = await poison_entries(env, slice_index)
    if address(line) not in entries.values():
        raise AssertionError(f"poisoned-line table holds {valid:#x} {entries}, line {line:#x} is not in it")
    await push_out_of_buffer(env, states, harts, line, slice_index, set_index + 1, 9720)
    await clear_log(env, slice_index)

    def slow_read():
        memory.set_read_latency(SLOW_READ)
        txn = requester.op_atomic(line, P.AMO_ADD, P.AMO_SIZE_8, 0, 1)

        async def restore():
            await env.wait_for(lambda: line in env.model.slices[slice_index].reads_by_id.values(), limit=2000)
            memory.set_read_latency(env.config.memory.rd_lat)
        cocotb.start_soon(restore())
        return txn

    await slow_read_case(env, "poisoned miss", line, requester, readers, probe_agent, 150, 9800, slow_read)
    await clear_log(env, slice_index)
    await env.finish()


@cocotb.test()
async def test_read_error_on_first_beat_late_last_beat(dut):
    """An Atomic whose read fails on beat 0 keeps its tracker until beat 1, held back in memory, arrives"""
    # A design that releases the tracker on the error of beat 0 lets the probe read take it and issue an AR with
    # the same ARID while beat 1 is held: the probe completes during the hold, the model reports the second read
    # of the ARID, and the held beat can land in the probe's fill.
    env = await start(dut, "read_error_on_first_beat_late_last_beat", race_config("first_beat_error"))
    if not env.amo_en:
        pytest.skip(NO_ATOMICS)
    harts = env.agents()
    requester, probe_agent = harts[3], harts[7]
    readers = [harts[1], harts[2], harts[4], harts[6]]
    for slice_index in range(2):
        line = env.line(slice_index, 40, 9900 + slice_index)
        env.preload([line])
        memory = env.memories[slice_index]
        await clear_log(env, slice_index)

        def slow_read(line=line, memory=memory):
            memory.set_read_error(line, beats=(0,))
            memory.hold_last_read_beat(line)
            return requester.op_atomic(line, P.AMO_SWAP, P.AMO_SIZE_4, 36, 0x5555_AAAA)

        def release_beat(memory=memory, line=line):
            memory.hold_last_read_beat(line, False)

        what = f"slice {slice_index}, error on beat 0"
        await slow_read_case(env, what, line, requester, readers, probe_agent, 150, 10_000 + 64 * slice_index,
                             slow_read, release_beat)
        memory.set_read_error(line, False)
        await env.sched.cycles(16)
        await expect_log(env, slice_index, AXI_READ, addr=address(line))
        await clear_log(env, slice_index)

        # The line was not installed, so a read misses and gets memory's copy
        reads = reads_of(env, line)
        await read_line(env, harts[5], line, initial_value(line), f"{what}: read after the failed Atomic")
        if reads_of(env, line) != reads + 1:
            raise AssertionError(f"{what}: the read after the failed Atomic did not miss")
    await env.finish()


@cocotb.test()
async def test_double_bit_error_on_owner_without_copy(dut):
    """A ReadUnique that fails on a damaged M{} line leaves it M{}, and an Atomic on it keeps it M{}"""
    # A design that leaves C listed in E{C}, or writes the line invalid when the Atomic finds the error, drops
    # B's write from the slice: the read after the Atomic misses and gets memory's copy from before B's write
    # without the error flag.
    env = await start(dut, "double_bit_error_on_owner_without_copy", race_config("owner_without_copy"))
    if not env.amo_en:
        pytest.skip(NO_ATOMICS)
    if not env.ecc_en:
        pytest.skip(NO_ECC)
    states = States(env)
    harts = env.agents()
    writer, owner, requester, reader = harts[1], harts[2], harts[3], harts[4]
    regs = env.model.regs
    slice_index, set_index = 0, 60
    line = env.line(slice_index, set_index, 10_200)
    env.preload([line])
    await clear_log(env, slice_index)
    syndrome = data_syndrome(DOUBLE_FLIPS)

    # Let the writer's WriteBack carry a double-bit error in beat 0
    # Both beats are parked and released in order, because the mesh never lets beat 1 pass beat 0, so the
    # injection armed meanwhile lands in beat 0, the next data write.
    await env.done(writer.op_read_unique(line, store=True))
    written = writer.data[line]
    gate = gate_from_hart(env, writer.hart, flits.DATI, flits.WRITE_DATA)
    write_back = writer.op_evict(line)
    await gate.wait_parked(2)
    await env.sched.cycles(40)
    await inject_data(env, slice_index, DOUBLE_FLIPS)
    gate.release()
    await env.done(write_back)
    await env.drain()
    await states.expect(line, "M", set())
    regs.data_ue.add(line)
    regs.ue_beats[line] = (0,)
    env.log.info(f"line {line:#x} is M{{}} with a double-bit error in beat 0")

    # The ReadUnique, granted M, fails and leaves the line M{} with its damaged copy
    read = await env.done(owner.op_read_unique(line))
    if not read.err or owner.state(line) != "I":
        raise AssertionError(f"the ReadUnique of the damaged line got error flag {read.err}, state "
                             f"{owner.state(line)}, expected the flag and no copy")
    await states.expect(line, "M", set())
    await env.sched.cycles(16)
    await expect_log(env, slice_index, DATA_UE, set_index=set_index, way=0, syndrome_value=syndrome)
    await clear_log(env, slice_index)
    env.log.info(f"hart {owner.hart} is not listed after its failed read, and the line is M{{}}")

    # The Atomic on beat 0 finds the error
    reads = reads_of(env, line)
    txn = await env.done(requester.op_atomic(line, P.AMO_ADD, P.AMO_SIZE_8, 8, 1))
    check_atomic(txn, "AtomicData", 1, 0, "Atomic on the damaged E line")
    await env.sched.cycles(16)
    await expect_log(env, slice_index, DATA_UE, set_index=set_index, way=0, syndrome_value=syndrome)
    await clear_log(env, slice_index)
    await env.drain()
    await states.expect(line, "M", set())

    # The slice copy is kept, so a read hits it and fails rather than taking memory's older copy
    result = await read_line(env, reader, line, None, "read after the failed Atomic", err=1)
    if reads_of(env, line) != reads:
        raise AssertionError(f"the read after the failed Atomic made {reads_of(env, line) - reads} memory read(s) "
                             f"and got error flag {result.err}, so the damaged line was dropped")
    if memory_value(env, line) == written:
        raise AssertionError("memory already holds the writer's data, so the case does not tell the outcomes apart")
    await env.sched.cycles(16)
    await expect_log(env, slice_index, DATA_UE, set_index=set_index, way=0, syndrome_value=syndrome)
    await clear_log(env, slice_index)

    # Drop the damaged line so no eviction writes it
    await env.done(harts[6].op_make_invalid(line))
    regs.data_ue.discard(line)
    regs.ue_beats.pop(line, None)
    await env.drain()
    env.log.info("the failed Atomic kept the damaged line M{}, and the read after it got the error flag")
    await env.finish()


# Reads of R before its own Atomic: case, home state, R's read
OWN_READS = (
    ("ReadShared on I", "I", "load"),
    ("ReadShared on S{X}", "S{X}", "load"),
    ("ReadUnique on M{}", "M{}", "read_unique"),
)


@cocotb.test()
async def test_operand_before_own_compack(dut):
    """The operand of R's Atomic reaches the slice before the CompAck of R's read of the line"""
    # A design that takes WriteData only for an active tracker drops the operand, so the Atomic hangs after the
    # CompAck. One that takes the waiting Atomic's operand into the read's tracker, or applies the Atomic before
    # the CompAck, answers during the hold or with an old value that is not the read's data.
    env = await start(dut, "operand_before_own_compack", race_config("own_compack"))
    if not env.amo_en:
        pytest.skip(NO_ATOMICS)
    states = States(env)
    harts = env.agents()
    requester, reader = harts[3], harts[4]

    for index, (case, state, read_kind) in enumerate(OWN_READS):
        slice_index = index % 2
        line = env.line(slice_index, 80 + index, 10_600 + index)
        await states.make(line, state, harts)

        # Read the line and park its CompAck
        ack_gate = gate_from_hart(env, requester.hart, flits.RSPI, flits.COMP_ACK)
        if read_kind == "load":
            read = requester.op_load(line)
        else:
            read = requester.op_read_unique(line)
        await env.done(read)
        before = latest(env, line)
        if requester.data.get(line) != before:
            raise AssertionError(f"{case}: hart {requester.hart} holds other data for line {line:#x} than the "
                                 f"model's {before:#x}")
        granted = requester.state(line)

        # Send the Atomic behind the parked CompAck
        operand = 0x0123_4567_0000_0000 + 0x1111 * (index + 1)
        offset = 8 * (2 + index)
        old, after = model_amo.apply(before, P.AMO_ADD, P.AMO_SIZE_8, offset, operand)
        txn = requester.op_atomic(line, P.AMO_ADD, P.AMO_SIZE_8, offset, operand)
        await ack_gate.wait_parked(1)
        operand_at = await operand_in(env, requester, txn, case)
        env.log.info(f"{case}: hart {requester.hart} holds the line in {granted}, operand in at cycle {operand_at} "
                     f"with the CompAck parked")
        await env.sched.cycles(HOLD_CYCLES)
        if txn.done.is_set():
            raise AssertionError(f"{case}: the Atomic was answered in cycle {txn.finished} while the CompAck of "
                                 f"hart {requester.hart}'s read of the line was parked")

        # Release the CompAck
        released = env.sched.now()
        ack_gate.release()
        await env.done(txn, limit=HANG_CYCLES)
        check_atomic(txn, "AtomicData", 0, old, case)
        env.log.info(f"{case}: CompAck released in cycle {released}, AtomicData in cycle {txn.finished} with old "
                     f"value {txn.old:#x}")

        # Check M{} and the new value
        await states.expect(line, "M", set())
        await read_line(env, reader, line, after, f"{case}: line after the Atomic")
    await env.finish()


# Exclusive reads of R that it writes before its Atomic: case, home state, CompAck parked
DIRTY_ROUNDS = (
    ("granted E", "I", True),
    ("granted M", "M{}", False),
)


@cocotb.test()
async def test_atomic_after_own_dirty_write(dut):
    """R writes its exclusive copy and sends an Atomic; the operand comes before R's dirty snoop answer"""
    # A design that applies the Atomic once the operand is in, before the dirty data of R's SnpRespData is
    # written, answers during the hold or with the field of the slice's older copy, and the line then reads back
    # without R's write (the model's FAULT_APPLY_BEFORE_DEPOSIT).
    env = await start(dut, "atomic_after_own_dirty_write", race_config("own_dirty_write"))
    if not env.amo_en:
        pytest.skip(NO_ATOMICS)
    states = States(env)
    harts = env.agents()
    requester, reader = harts[3], harts[4]

    for index, (case, state, park_ack) in enumerate(DIRTY_ROUNDS):
        slice_index = index % 2
        line = env.line(slice_index, 90 + index, 10_700 + index)
        await states.make(line, state, harts)
        stale = latest(env, line)

        # Read exclusive and write the copy
        ack_gate = gate_from_hart(env, requester.hart, flits.RSPI, flits.COMP_ACK) if park_ack else None
        read = await env.done(requester.op_read_unique(line, store=True))
        if requester.state(line) != "M":
            raise AssertionError(f"{case}: hart {requester.hart} holds line {line:#x} in {requester.state(line)} "
                                 f"after its write")
        dirty = requester.data[line]
        size, offset = (P.AMO_SIZE_8, 24) if index == 0 else (P.AMO_SIZE_4, 44)
        if field_of(dirty, size, offset) == field_of(stale, size, offset):
            raise AssertionError(f"{case}: the write left the addressed bytes as they were, so the case does not "
                                 f"tell the outcomes apart")
        operand = 0x7000_0000_0000_0003 + index
        old, after = model_amo.apply(dirty, P.AMO_ADD, size, offset, operand)
        stale_old, _ = model_amo.apply(stale, P.AMO_ADD, size, offset, operand)
        env.log.info(f"{case}: hart {requester.hart} got grant {flits.GRANT_NAMES.get(read.grant, read.grant)} "
                     f"and wrote line {line:#x}")

        # Send the Atomic and park R's dirty answer
        answer_gate = gate_from_hart(env, requester.hart, flits.DATI, flits.SNP_RESP_DATA)
        txn = requester.op_atomic(line, P.AMO_ADD, size, offset, operand)
        if ack_gate is not None:
            await ack_gate.wait_parked(1)
            operand_at = await operand_in(env, requester, txn, case)
            env.log.info(f"{case}: operand in at cycle {operand_at} with the CompAck parked")
            await env.sched.cycles(100)
            ack_gate.release()
        await answer_gate.wait_parked(2)
        operand_at = await operand_in(env, requester, txn, case)
        env.log.info(f"{case}: cycle {env.sched.now()}: operand in at cycle {operand_at}, dirty answer parked")
        await env.sched.cycles(HOLD_CYCLES)
        if txn.done.is_set():
            raise AssertionError(f"{case}: the Atomic was answered in cycle {txn.finished} while hart "
                                 f"{requester.hart}'s dirty answer to its SnpInvalid was parked")

        # Release the answer
        answer_gate.release()
        await env.done(txn, limit=HANG_CYCLES)
        if txn.old == stale_old and txn.old != old:
            raise AssertionError(f"{case}: the Atomic returned {txn.old:#x}, the old value of the slice's copy from "
                                 f"before hart {requester.hart}'s write, expected {old:#x}")
        check_atomic(txn, "AtomicData", 0, old, case)
        env.log.info(f"{case}: AtomicData with the dirty copy's field {txn.old:#x}")

        # Check M{} and the new value
        await states.expect(line, "M", set())
        await read_line(env, reader, line, after, f"{case}: line after the Atomic")
    await env.finish()


# Two Atomics on one word: slice, home state, size, offset, then operation and operand of each
BACK_TO_BACK = (
    (0, "I", P.AMO_SIZE_8, 16, (P.AMO_ADD, 0x0000_0100_0000_0001), (P.AMO_SWAP, 0x5A5A_5A5A_0F0F_0F0F)),
    (1, "S{X}", P.AMO_SIZE_4, 36, (P.AMO_SWAP, 0x8000_0005), (P.AMO_ADD, 0x7FFF_FFFF)),
)


@cocotb.test()
async def test_back_to_back_atomics_two_harts(dut):
    """The second of two Atomics on one word, sent while the first waits for its operand, sees the first's result"""
    # A design that answers from the beat as it was before the first Atomic's write returns the first Atomic's old
    # value again (the model's FAULT_STALE_ANSWER), and one that serves the second ahead of the first answers
    # during the hold.
    env = await start(dut, "back_to_back_atomics_two_harts", race_config("back_to_back"))
    if not env.amo_en:
        pytest.skip(NO_ATOMICS)
    states = States(env)
    harts = env.agents()
    first_agent, second_agent, reader = harts[3], harts[5], harts[6]

    for index, (slice_index, state, size, offset, first_op, second_op) in enumerate(BACK_TO_BACK):
        case = f"slice {slice_index}, {state}, {model_amo.op_name(first_op[0])} then {model_amo.op_name(second_op[0])}"
        line = env.line(slice_index, 100 + index, 10_800 + index)
        await states.make(line, state, harts)
        before = latest(env, line)
        first_old, middle = model_amo.apply(before, first_op[0], size, offset, first_op[1])
        second_old, after = model_amo.apply(middle, second_op[0], size, offset, second_op[1])
        if second_old == first_old:
            raise AssertionError(f"{case}: the first Atomic leaves its word as it was, so the case does not tell the "
                                 f"outcomes apart")

        # Park the first operand, then send the second Atomic
        gate = gate_from_hart(env, first_agent.hart, flits.DATI, flits.WRITE_DATA)
        first = first_agent.op_atomic(line, first_op[0], size, offset, first_op[1])
        await gate.wait_parked(1)
        second = second_agent.op_atomic(line, second_op[0], size, offset, second_op[1])
        operand_at = await operand_in(env, second_agent, second, case)
        env.log.info(f"{case}: first operand parked, second operand in at cycle {operand_at}")
        await env.sched.cycles(HOLD_CYCLES)
        if first.done.is_set() or second.done.is_set():
            raise AssertionError(f"{case}: with the first operand parked, the first Atomic answered "
                                 f"({first.done.is_set()}) or the second did ({second.done.is_set()})")

        # Release the first operand
        gate.release()
        await env.done([first, second], limit=HANG_CYCLES)
        check_atomic(first, "AtomicData", 0, first_old, f"{case}: first Atomic")
        if second.old == first_old and second.old != second_old:
            raise AssertionError(f"{case}: the second Atomic returned {second.old:#x}, the first one's old value, "
                                 f"expected the first one's result {second_old:#x}")
        check_atomic(second, "AtomicData", 0, second_old, f"{case}: second Atomic")
        env.log.info(f"{case}: old values {first.old:#x} then {second.old:#x}")

        # Check M{} and the second Atomic's result
        await states.expect(line, "M", set())
        await read_line(env, reader, line, after, f"{case}: line after both Atomics")
    await env.finish()


# Malformed Atomics: operation, size field, offset
MALFORMED = (
    ("reserved operation", 12, P.AMO_SIZE_8, 0),
    ("reserved size", P.AMO_ADD, 1, 0),
    ("misaligned offset", P.AMO_ADD, P.AMO_SIZE_8, 12),
)


@cocotb.test()
async def test_malformed_atomic_with_trackers_full(dut):
    """With every request tracker held, a malformed Atomic is answered at once and the EvictClean behind it served"""
    # A design that makes the malformed Atomic wait for a request tracker stalls the REQ buffer: neither the
    # Atomic nor the EvictClean behind it is answered until the held reads end.
    env = await start(dut, "malformed_atomic_with_trackers_full", race_config("malformed_full"))
    harts = env.agents()
    sender = harts[0]
    readers = harts[1:6]
    for slice_index in range(2):
        evicted = [env.line(slice_index, 30 + index, 10_300 + index) for index in range(len(MALFORMED))]
        env.preload(evicted)
        for line in evicted:
            await env.done(sender.op_load(line))
        if any(sender.state(line) == "I" for line in evicted):
            raise AssertionError("the sender could not read the lines it is to evict")
        gates, reads = await hold_trackers(env, readers, slice_index, 100, 10_400 + 64 * slice_index,
                                           REQUEST_TRACKERS)

        # Send each Atomic with an EvictClean right behind it
        for (name, op, size, offset), line in zip(MALFORMED, evicted):
            target = env.line(slice_index, 20, 10_500 + slice_index)
            reads_before = reads_of(env, target)
            hold = gate_req(env, sender.hart)
            atomic = sender.op_atomic(target, op, size, offset, 0x1234)
            evict = sender.op_evict(line)
            await hold.wait_parked(2)
            started = env.sched.now()
            hold.release()
            await env.done([atomic, evict], limit=400)
            check_atomic(atomic, "Comp", 1, None, f"slice {slice_index}, {name}")
            if atomic.refused or evict.refused or evict.err:
                raise AssertionError(f"slice {slice_index}, {name}: Atomic refused {atomic.refused}, EvictClean "
                                     f"refused {evict.refused}, EvictClean error flag {evict.err}")
            if evict.name != "EvictClean":
                raise AssertionError(f"slice {slice_index}: the eviction behind the Atomic was a {evict.name}")
            if reads_of(env, target) != reads_before:
                raise AssertionError(f"slice {slice_index}, {name}: the Atomic read line {target:#x}")
            if sum(gate.count for gate in gates) != REQUEST_TRACKERS:
                raise AssertionError(f"slice {slice_index}: a held CompAck left the mesh, so not every tracker was "
                                     f"held")
            env.log.info(f"slice {slice_index}, {name}: error Comp and EvictClean served in "
                         f"{env.sched.now() - started} cycles with every request tracker held")
        await free_trackers(env, gates, reads)
        await env.drain()
    await env.finish()
