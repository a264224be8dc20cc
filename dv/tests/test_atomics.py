# Far atomics

import os
import statistics
import sys

import cocotb
from cocotb.triggers import RisingEdge, Timer

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from tb import flits  # noqa: E402
from tb.env import CLOCK_PS  # noqa: E402
from tb.hart import HartConfig  # noqa: E402
from tb.model import UNKNOWN, initial_value  # noqa: E402
from tb.model_regs import DATA_CE, DATA_UE, POISON  # noqa: E402
from tb.params import P  # noqa: E402
from tb.reg_access import (check_counters, clear_fence, clear_log, clear_poison, data_syndrome,  # noqa: E402
                           expect_log, fence_entries, flip_beat, inject_data, inject_dir, poison_entries,
                           start_walk, wait_walk)
from tb.scenario import States, arrived, directed_config, gate_from_hart, read_cases, set_masks, start  # noqa: E402
from tb.traffic import RandomTraffic  # noqa: E402
from tb.watchers import Listener  # noqa: E402

# A runner seed other than its default of 1 is added to every test's seed, to run the tests on other traffic
SEED_OFFSET = cocotb.RANDOM_SEED if cocotb.RANDOM_SEED != 1 else 0
SEEDS = {row[0]: int(row[1]) + SEED_OFFSET for row in read_cases("atomics.txt")}

OPS = {
    "SWAP": P.AMO_SWAP,
    "ADD": P.AMO_ADD,
    "AND": P.AMO_AND,
    "OR": P.AMO_OR,
    "XOR": P.AMO_XOR,
    "MIN": P.AMO_MIN,
    "MAX": P.AMO_MAX,
    "MINU": P.AMO_MINU,
    "MAXU": P.AMO_MAXU,
}
OP_NAMES = {value: name for name, value in OPS.items()}

# Size field by byte count
SIZE_FIELD = {4: P.AMO_SIZE_4, 8: P.AMO_SIZE_8}

LINE_BYTES = 64
BEAT_BYTES = 32
REQUEST_TRACKERS = 48

# Two flips in one word, and one flip, as beat bit positions
DOUBLE_FLIPS = (3, 17)
SINGLE_FLIP = (29,)

# Two flips in word 0 and one in word 1 of a beat
DOUBLE_AND_SINGLE = (3, 17, 64 + 9)

# Two tag bits of a directory entry, which leave its state and partition intact
TAG_FLIPS = (3 + 4, 3 + 9)

# Cycles an operand is held in the mesh after the line is ready
OPERAND_HOLD = 1500

# Write response latency that keeps a write open while later evictions take every buffer entry
SLOW_WRITE = 12_000

# Cycles of the contended counter, so that the middle 80% is at least 10,000
RUN_CYCLES = 12_600


# Arithmetic of the testbench
def word(value, offset, size):
    return (value >> (8 * offset)) & ((1 << (8 * size)) - 1)


def signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) else value


def amo_result(line_value, op, size, offset, operand):
    """Old value field of AtomicData and the line after the operation, both sizes little-endian"""
    bits = 8 * size
    mask = (1 << bits) - 1
    old = word(line_value, offset, size)
    arg = operand & mask
    if op == P.AMO_SWAP:
        new = arg
    elif op == P.AMO_ADD:
        new = (old + arg) & mask
    elif op == P.AMO_AND:
        new = old & arg
    elif op == P.AMO_OR:
        new = old | arg
    elif op == P.AMO_XOR:
        new = old ^ arg
    elif op == P.AMO_MIN:
        new = old if signed(old, bits) <= signed(arg, bits) else arg
    elif op == P.AMO_MAX:
        new = old if signed(old, bits) >= signed(arg, bits) else arg
    elif op == P.AMO_MINU:
        new = min(old, arg)
    elif op == P.AMO_MAXU:
        new = max(old, arg)
    else:
        raise ValueError(f"operation {op} is reserved")
    after = (line_value & ~(mask << (8 * offset))) | (new << (8 * offset))
    field = signed(old, bits) & ((1 << 64) - 1)
    return field, after


def describe(op, size, offset, operand):
    name = OP_NAMES.get(op, f"operation {op}")
    width = f"{size} bytes" if size in SIZE_FIELD else f"size field {size}"
    return f"{name}, {width}, offset {offset}, operand {operand:#x}"


def memory_value(env, line):
    data = env.memories[env.amap.slice_of(line)].ram.read(line * LINE_BYTES, LINE_BYTES)
    return int.from_bytes(data, "little")


def reads_of(env, line):
    rec = env.model.lines.get(line)
    return rec.reads if rec is not None else 0


def writes_of(env, line):
    rec = env.model.lines.get(line)
    return len(rec.axi_writes) if rec is not None else 0


def holders(env, line):
    return [agent.hart for agent in env.agents() if agent.state(line) != "I"]


class Atomics:
    """Sends Atomics and judges every answer by the testbench's own arithmetic"""

    def __init__(self, env):
        self.env = env
        self.enabled = env.amo_en
        self.count = 0

    def latest(self, line):
        value = self.env.model.value_of(line)
        if value is UNKNOWN:
            raise AssertionError(f"line {line:#x} has no known value to check an Atomic against")
        return value

    def send(self, agent, line, op, size, offset, operand):
        self.count += 1
        return agent.op_atomic(line, op, SIZE_FIELD.get(size, size), offset, operand)

    def check(self, txn, answer, err, old=None, what="Atomic"):
        seen = (txn.answer, txn.err, txn.old if old is not None else None)
        want = (answer, err, old)
        if seen != want:
            shown = f"{txn.old:#x}" if txn.old is not None else "none"
            raise AssertionError(f"{what} on line {txn.line:#x} answered {txn.answer} err {txn.err} old {shown}, "
                                 f"expected {answer} err {err}" + (f" old {old:#x}" if old is not None else ""))

    async def apply(self, agent, line, op, size, offset, operand, before=None, what=None):
        """Run one Atomic that must succeed, and return its transaction and the line's new value"""
        if before is None:
            before = self.latest(line)
        old, after = amo_result(before, op, size, offset, operand)
        what = what or f"{describe(op, size, offset, operand)} from hart {agent.hart}"
        txn = await self.env.done(self.send(agent, line, op, size, offset, operand))
        self.check(txn, "AtomicData", 0, old, what)
        return txn, after

    async def failed(self, agent, line, op, size, offset, operand, what):
        """Run one Atomic that must get AtomicData with the error flag and a zero old value"""
        txn = await self.env.done(self.send(agent, line, op, size, offset, operand))
        self.check(txn, "AtomicData", 1, 0, what)
        return txn

    async def refused(self, agent, line, op, size, offset, operand, what):
        """Run one Atomic that must be answered at decode with an error Comp"""
        txn = await self.env.done(self.send(agent, line, op, size, offset, operand))
        self.check(txn, "Comp", 1, None, what)
        return txn


async def read_back(env, agent, line, expected, what):
    """Read the line from a hart that holds no copy and compare the whole line"""
    if agent.state(line) != "I":
        await env.done(agent.op_evict(line))
    txn = await env.done(agent.op_load(line))
    if txn is None or txn.err or agent.data.get(line) != expected:
        seen = agent.data.get(line)
        shown = f"{seen:#x}" if seen is not None else "no copy"
        raise AssertionError(f"{what}: hart {agent.hart} read line {line:#x} as {shown}, expected {expected:#x}")
    return txn


async def evict_and_check(env, evictor, line, other, expected, what):
    """Evict the line from way 0 with a fill of another line of its set, and find its value in memory"""
    writes = writes_of(env, line)
    env.preload([other])
    await env.done(evictor.op_load(other))
    await env.drain()
    await env.wait_for(lambda: writes_of(env, line) > writes and env.model.lines[line].open_writes == 0,
                       limit=4000)
    if memory_value(env, line) != expected:
        raise AssertionError(f"{what}: the eviction of line {line:#x} wrote {memory_value(env, line):#x}, expected "
                             f"{expected:#x}")


async def without_ecc(env):
    """On a build without ECC, say that no data error can be injected and end the test"""
    if env.ecc_en:
        return False
    env.log.info("ECC_EN is 0 in this build, so no data error can be injected and the test is left out")
    await env.finish()
    return True


async def disabled(env, atomics, name):
    """On a build without atomics, check that a valid Atomic gets an error Comp and changes nothing"""
    if atomics.enabled:
        return False
    harts = env.agents()
    states = States(env)
    line = env.line(1, 7, 7000)
    await states.make(line, "E{B}dirty", harts)
    owner = harts[0]
    value = owner.data[line]
    await atomics.refused(harts[3], line, P.AMO_ADD, 8, 0, 1, "Atomic without atomics in the build")
    await env.drain()
    if owner.state(line) != "M" or owner.data[line] != value or states.state(line) != ("E", {owner.hart}):
        raise AssertionError("an Atomic without atomics in the build changed the line")
    env.log.info(f"{name}: AMO_EN is 0 in this build, so the test only checked that an Atomic gets an error Comp "
                 f"and leaves the line as it was")
    await env.finish()
    return True


# Home states of a line before an Atomic: case, States name, requester position
STATE_CASES = (
    ("I", "I", 3),
    ("S{}", "S{}", 3),
    ("S{X}", "S{X}", 3),
    ("S{X} with R", "S{X}", 0),
    ("E{B}", "E{B}", 3),
    ("E{B} dirty", "E{B}dirty", 3),
    ("E{R}", "E{B}", 0),
    ("E{R} dirty", "E{B}dirty", 0),
    ("O{X}", "O{X}", 3),
    ("O{X} with R", "O{X}", 0),
    ("M{}", "M{}", 3),
)


@cocotb.test()
async def test_every_state(dut):
    """An Atomic from every home state and from the writeback buffer, read back and evicted"""
    env = await start(dut, "every_state", directed_config(SEEDS["every_state"]))
    atomics = Atomics(env)
    if await disabled(env, atomics, "every_state"):
        return
    states = States(env)
    harts = env.agents()
    reader, evictor = harts[4], harts[5]
    rng = env.rng

    # Keep every line in way 0, so one fill evicts it
    await set_masks(env, harts, 0x0001)

    for index, (case, name, position) in enumerate(STATE_CASES):
        slice_index = index % 2
        set_index = 20 + index
        line = env.line(slice_index, set_index, 7100 + index)
        other = env.line(slice_index, set_index, 7200 + index)
        requester = harts[position]
        await states.make(line, name, harts)
        before = atomics.latest(line)
        op = list(OPS.values())[index % len(OPS)]
        size = 8 if index % 3 else 4
        offset = (size * (3 + 5 * index)) % LINE_BYTES
        operand = rng.getrandbits(64)
        env.log.info(f"{case}: {describe(op, size, offset, operand)} from hart {requester.hart} on line {line:#x}")
        txn, after = await atomics.apply(requester, line, op, size, offset, operand, before=before, what=case)

        # Check M{} and no private copy
        await env.drain()
        if holders(env, line):
            raise AssertionError(f"{case}: harts {holders(env, line)} still hold line {line:#x} after the Atomic")
        await states.expect(line, "M", set())
        await read_back(env, reader, line, after, case)
        await evict_and_check(env, evictor, line, other, after, case)

    # Send Atomics behind a dirty eviction
    for index, hold in enumerate((False, True)):
        case = "pending write, response held" if hold else "pending write"
        slice_index = index
        set_index = 40 + index
        line = env.line(slice_index, set_index, 7300 + index)
        other = env.line(slice_index, set_index, 7400 + index)
        env.preload([line, other])
        memory = env.memories[slice_index]
        await states.make(line, "M{}", harts)
        before = atomics.latest(line)
        if hold:
            memory.hold_write_responses()
        fill = evictor.op_load(other)
        await env.wait_for(lambda: env.model.lines[line].open_writes > 0, limit=2000)
        operand = rng.getrandbits(64)
        env.log.info(f"{case}: ADD {operand:#x} on line {line:#x} while its eviction write is open")
        pending = atomics.send(harts[3], line, P.AMO_ADD, 8, 16, operand)
        if hold:
            await env.sched.cycles(300)
            env.log.info(f"{case}: releasing the write responses, Atomic answered before: {pending.done.is_set()}")
            memory.hold_write_responses(False)
        await env.done(fill)
        txn = await env.done(pending)
        old, after = amo_result(before, P.AMO_ADD, 8, 16, operand)
        atomics.check(txn, "AtomicData", 0, old, case)
        await read_back(env, reader, line, after, case)
        await evict_and_check(env, evictor, line, env.line(slice_index, set_index, 7500 + index), after, case)

    # Take the buffer entry of an open write
    case = "pending write without a buffer entry"
    slice_index, set_index = 0, 44
    line = env.line(slice_index, set_index, 7600)
    other = env.line(slice_index, set_index, 7601)
    env.preload([line, other])
    latency = getattr(dut, f"s{slice_index}_shim_wr_lat")
    latency.value = SLOW_WRITE
    await states.make(line, "M{}", harts)
    before = atomics.latest(line)
    await env.done(evictor.op_load(other))
    count = 0
    while env.model.buffered(line):
        if count >= 40:
            raise AssertionError(f"{case}: {count} dirty evictions left line {line:#x} in a writeback buffer entry")
        victim = env.line(slice_index, 120 + count, 7700 + count)
        newcomer = env.line(slice_index, 120 + count, 7800 + count)
        env.preload([victim, newcomer])
        await states.make(victim, "M{}", harts)
        await env.done(evictor.op_load(newcomer))
        count += 1
    latency.value = env.config.memory.wr_lat
    if not env.model.lines[line].open_writes:
        raise AssertionError(f"{case}: the write of line {line:#x} was answered before {count} dirty evictions took "
                             f"its buffer entry")
    env.log.info(f"{case}: {count} dirty evictions took the buffer entry of line {line:#x}, whose write is open")

    # Wait for the write response
    operand = rng.getrandbits(64)
    pending = atomics.send(harts[3], line, P.AMO_ADD, 8, 16, operand)
    while env.model.lines[line].open_writes:
        if pending.done.is_set():
            raise AssertionError(f"{case}: the Atomic was answered while the write of its line was open")
        await env.sched.cycles(4)
    txn = await env.done(pending)
    old, after = amo_result(before, P.AMO_ADD, 8, 16, operand)
    atomics.check(txn, "AtomicData", 0, old, case)
    await read_back(env, reader, line, after, case)
    await env.wait_for(lambda: env.model.slices[slice_index].open_writes == 0, limit=2 * SLOW_WRITE, step=64)
    await evict_and_check(env, evictor, line, env.line(slice_index, set_index, 7602), after, case)

    await check_counters(env)
    env.log.info(f"{atomics.count} Atomics checked over {len(STATE_CASES) + 2} cases")
    await env.finish()


def edge_values(size):
    bits = 8 * size
    mask = (1 << bits) - 1
    top = 1 << (bits - 1)
    return (
        (0, 0),
        (0, mask),
        (mask, 0),
        (top, mask),
        (mask, top),
        (top - 1, top),
        (top, top - 1),
        (1, mask),
        (mask, 1),
        (top, top),
        (0x5A5A_5A5A_5A5A_5A5A & mask, 0x0FF0_F00F_3CC3_A55A & mask),
    )


# Offsets that reach both beats and both ends of each beat, by size
OFFSETS = {4: (0, 28, 32, 60, 12, 44), 8: (0, 24, 32, 56, 8, 40)}


async def run_operation(env, atomics, agent, line, op, size, log):
    """Put each edge pair into a word by SWAP, apply the operation, and follow the line's value"""
    value = atomics.latest(line)
    for index, (first, second) in enumerate(edge_values(size)):
        offset = OFFSETS[size][index % len(OFFSETS[size])]
        _, value = await atomics.apply(agent, line, P.AMO_SWAP, size, offset, first, before=value)
        _, value = await atomics.apply(agent, line, op, size, offset, second, before=value)
    log.append((OP_NAMES[op], size, line, value))
    return value


@cocotb.test()
async def test_operations(dut):
    """Every operation at both sizes, at offsets in both beats and at the line's edges, with edge values"""
    env = await start(dut, "operations", directed_config(SEEDS["operations"]))
    atomics = Atomics(env)
    if await disabled(env, atomics, "operations"):
        return
    harts = env.agents()
    reader = harts[7]
    cases = [(op, size) for op in OPS.values() for size in (4, 8)]
    lines = [env.line(index % 2, 60 + index, 7600 + index) for index in range(len(cases))]
    env.preload(lines)
    log = []

    # Run every operation and size
    tasks = []
    for index, ((op, size), line) in enumerate(zip(cases, lines)):
        agent = harts[index % 7]
        tasks.append(cocotb.start_soon(run_operation(env, atomics, agent, line, op, size, log)))
    for task in tasks:
        await task
    await env.drain()

    # Carry out of a 4-byte ADD
    line = env.line(0, 90, 7700)
    env.preload([line])
    value = atomics.latest(line)
    for offset in (0, 28, 32, 60):
        _, value = await atomics.apply(harts[2], line, P.AMO_SWAP, 4, offset, 0xFFFF_FFFF, before=value)
        _, value = await atomics.apply(harts[2], line, P.AMO_ADD, 4, offset, 0x0000_0001, before=value)
        _, value = await atomics.apply(harts[2], line, P.AMO_ADD, 4, offset, 0x8000_0000, before=value)
        _, value = await atomics.apply(harts[2], line, P.AMO_ADD, 4, offset, 0x8000_0000, before=value)
    log.append(("ADD carry", 4, line, value))

    # Read every line back
    for name, size, line, value in log:
        await read_back(env, reader, line, value, f"{name} size {size}")
    env.log.info(f"{atomics.count} Atomics over {len(cases)} operations and sizes, every line read back")
    await env.finish()


# Reserved fields and misaligned offsets: operation, size, offset
INVALID = tuple((op, 8, 0) for op in range(P.AMO_MAXU + 1, 16)) + (
    (P.AMO_ADD, 0, 0),
    (P.AMO_ADD, 1, 0),
    (P.AMO_SWAP, 0, 5),
    (P.AMO_ADD, 8, 4),
    (P.AMO_ADD, 8, 1),
    (P.AMO_MAX, 8, 60),
    (P.AMO_ADD, 4, 2),
    (P.AMO_XOR, 4, 1),
    (P.AMO_MINU, 4, 63),
    (P.AMO_OR, 4, 30),
)


async def hold_request_trackers(env, readers, slice_index, set_base, tag_base):
    """Fill every request tracker of a slice with reads whose CompAcks are parked"""
    gates = [gate_from_hart(env, agent.hart, flits.RSPI, flits.COMP_ACK) for agent in readers]
    lines = [env.line(slice_index, set_base + index, tag_base + index) for index in range(REQUEST_TRACKERS)]
    env.preload(lines)
    reads = [readers[index % len(readers)].op_load(line) for index, line in enumerate(lines)]
    await env.wait_for(lambda: sum(gate.count for gate in gates) == REQUEST_TRACKERS, limit=5000)
    return gates, reads


async def send_invalid(env, atomics, agent, lines, what, limit):
    """Send every invalid Atomic on the given lines and require an error Comp within limit cycles each"""
    for index, (op, size, offset) in enumerate(INVALID):
        line = lines[index % len(lines)]
        reads = reads_of(env, line)
        started = env.sched.now()
        operand = 0x1234_5678_9ABC_DEF0
        name = describe(op, size, offset, operand)
        txn = atomics.send(agent, line, op, size, offset, operand)
        await env.done(txn, limit=limit)
        atomics.check(txn, "Comp", 1, None, f"{what}: {name}")
        if txn.refused:
            raise AssertionError(f"{what}: {name} was refused with RetryAck")
        if reads_of(env, line) != reads:
            raise AssertionError(f"{what}: {name} read line {line:#x} from memory")
        env.log.info(f"{what}: {name} answered with an error Comp after {env.sched.now() - started} cycles")


@cocotb.test()
async def test_invalid_requests(dut):
    """Reserved operations and sizes and misaligned offsets get an error Comp without a tracker and change
    nothing; without atomics in the build every Atomic does"""
    env = await start(dut, "invalid_requests", directed_config(SEEDS["invalid_requests"]))
    atomics = Atomics(env)
    states = States(env)
    harts = env.agents()
    sender, owner = harts[6], harts[0]

    # Place a held, a resident and a missing line
    lines = []
    for slice_index in range(2):
        held = env.line(slice_index, 10, 7800 + slice_index)
        resident = env.line(slice_index, 11, 7810 + slice_index)
        missing = env.line(slice_index, 12, 7820 + slice_index)
        await states.make(held, "E{B}dirty", harts)
        await states.make(resident, "M{}", harts[1:])
        env.preload([missing])
        lines.append((held, resident, missing))
    snapshot = {line: (states.state(line), atomics.latest(line)) for group in lines for line in group}
    owner_value = {group[0]: owner.data[group[0]] for group in lines}

    # Refuse valid Atomics without AMO_EN
    if not atomics.enabled:
        env.log.info("AMO_EN is 0 in this build, so every valid Atomic must get an error Comp as well")
        for held, resident, missing in lines:
            for line, op, size, offset in ((held, P.AMO_ADD, 8, 8), (resident, P.AMO_SWAP, 4, 36),
                                           (missing, P.AMO_MAXU, 8, 56)):
                reads = reads_of(env, line)
                await atomics.refused(sender, line, op, size, offset, 99, f"valid {describe(op, size, offset, 99)}")
                if reads_of(env, line) != reads:
                    raise AssertionError(f"an Atomic without atomics in the build read line {line:#x} from memory")

    # Send them to a quiet slice
    for slice_index, group in enumerate(lines):
        await send_invalid(env, atomics, sender, group, f"slice {slice_index}, quiet", 400)

    # Send them with partition 1 at its quota
    if env.quota_en:
        await env.apb.set_partition(sender.hart, 1)
        await env.apb.set_partition(harts[5].hart, 1)
        await env.apb.set_quota(1, 1)
        held_line = env.line(0, 13, 7830)
        env.preload([held_line])
        ack_gate = gate_from_hart(env, harts[5].hart, flits.RSPI, flits.COMP_ACK)
        held_read = harts[5].op_load(held_line)
        await ack_gate.wait_parked(1)
        await send_invalid(env, atomics, sender, lines[0], "partition 1 at its quota", 400)

        # Send them while a refused read is owed
        owed_line = env.line(0, 14, 7831)
        env.preload([owed_line])
        owed = sender.op_load(owed_line)
        await env.wait_for(lambda: owed.refused > 0, limit=2000)
        await send_invalid(env, atomics, sender, lines[0], "refused read owed", 400)
        if owed.done.is_set():
            raise AssertionError("the refused read completed while its partition was held at its quota")
        ack_gate.release()
        await env.done([held_read, owed])
        await env.apb.set_quota(1, 48)
        await env.apb.set_partition(sender.hart, 0)
        await env.apb.set_partition(harts[5].hart, 0)
    else:
        env.log.info("QUOTA_EN is 0 in this build, so the case of a partition at its quota is left out")

    # Send them with every tracker held
    for slice_index, group in enumerate(lines):
        readers = harts[1:6]
        gates, reads = await hold_request_trackers(env, readers, slice_index, 100, 7900 + 64 * slice_index)
        env.log.info(f"slice {slice_index}: every request tracker is held at cycle {env.sched.now()}")
        await send_invalid(env, atomics, sender, group, f"slice {slice_index}, every tracker held", 400)
        for gate in gates:
            gate.release()
        await env.done(reads)
        await env.drain()

    # Check that nothing changed
    await env.drain()
    for line, (state, value) in snapshot.items():
        if states.state(line) != state or atomics.latest(line) != value:
            raise AssertionError(f"line {line:#x} changed from {state} to {states.state(line)} after invalid "
                                 f"Atomics")
    for line, value in owner_value.items():
        if owner.state(line) != "M" or owner.data[line] != value:
            raise AssertionError(f"hart {owner.hart} lost its dirty copy of line {line:#x} to invalid Atomics")
    for held, resident, missing in lines:
        await read_back(env, harts[7], resident, snapshot[resident][1], "resident line after invalid Atomics")
    env.log.info(f"{atomics.count} invalid Atomics answered with an error Comp")
    await env.finish()


@cocotb.test()
async def test_quota_retry(dut):
    """An Atomic refused at its partition's quota is resent with the granted flag after CreditGrant and served"""
    env = await start(dut, "quota_retry", directed_config(SEEDS["quota_retry"]))
    atomics = Atomics(env)
    if await disabled(env, atomics, "quota_retry"):
        return
    harts = env.agents()
    states = States(env)
    requester, holder = harts[3], harts[4]
    if not env.quota_en:
        env.log.info("QUOTA_EN is 0 in this build, so no Atomic can be refused and the test is left out")
        await env.finish()
        return
    await env.apb.set_partition(requester.hart, 1)
    await env.apb.set_partition(holder.hart, 1)
    await env.apb.set_quota(1, 1)
    refusals = 0

    for index, name in enumerate(("I", "M{}", "S{X}")):
        slice_index = index % 2
        line = env.line(slice_index, 30 + index, 8000 + index)
        held_line = env.line(slice_index, 33 + index, 8010 + index)
        env.preload([line, held_line])
        await states.make(line, name, harts)
        before = atomics.latest(line)

        # Hold partition 1 at its quota
        ack_gate = gate_from_hart(env, holder.hart, flits.RSPI, flits.COMP_ACK)
        held = holder.op_load(held_line)
        await ack_gate.wait_parked(1)

        operand = 0x0123_4567_89AB_CDEF + index
        txn = atomics.send(requester, line, P.AMO_XOR, 8, 48, operand)
        await env.wait_for(lambda: txn.refused > 0, limit=2000)
        await env.sched.cycles(200)
        if txn.done.is_set():
            raise AssertionError(f"{name}: the refused Atomic completed before its grant")
        ack_gate.release()
        await env.done([held, txn])
        old, after = amo_result(before, P.AMO_XOR, 8, 48, operand)
        atomics.check(txn, "AtomicData", 0, old, f"{name}: granted resend")
        if not txn.granted:
            raise AssertionError(f"{name}: the refused Atomic was not resent with the granted flag")
        refusals += txn.refused
        env.log.info(f"{name}: Atomic refused {txn.refused} time(s), resent with the granted flag and served")
        await read_back(env, harts[6], line, after, f"{name} after the granted resend")
    env.log.info(f"{refusals} refusals of Atomics, each served after its grant")
    await env.apb.set_quota(1, 48)
    await env.finish()


async def late_operand_reuse(env, atomics, requester, line, others_slice, set_base, tag_base, what):
    """Hold the operand of a failing Atomic, fill the other trackers with Atomics whose operands are held too,
    then release the first operand ahead of the others"""
    harts = env.agents()
    others = [agent for agent in harts if agent is not requester][:7]
    reads = reads_of(env, line)

    # Park the operand while the miss fails
    first_gate = gate_from_hart(env, requester.hart, flits.DATI, flits.WRITE_DATA)
    txn = atomics.send(requester, line, P.AMO_ADD, 8, 8, 5)
    await first_gate.wait_parked(1)
    await env.sched.cycles(env.config.memory.rd_lat + 200)
    if txn.done.is_set():
        raise AssertionError(f"{what}: the Atomic was answered while its operand was held")

    # Take every other tracker
    other_gates = [gate_from_hart(env, agent.hart, flits.DATI, flits.WRITE_DATA) for agent in others]
    count = REQUEST_TRACKERS - 1
    lines = [env.line(others_slice, set_base + index, tag_base + index) for index in range(count)]
    env.preload(lines)
    expected = {}
    pending = []
    for index, other_line in enumerate(lines):
        agent = others[index % len(others)]
        operand = 0x1111_0000 * (index + 1) + index
        _, expected[other_line] = amo_result(atomics.latest(other_line), P.AMO_ADD, 8, 8, operand)
        old = word(atomics.latest(other_line), 8, 8)
        pending.append((atomics.send(agent, other_line, P.AMO_ADD, 8, 8, operand), old, other_line))
    await env.wait_for(lambda: sum(gate.count for gate in other_gates) == count, limit=5000)
    env.log.info(f"{what}: {count} more Atomics hold their trackers with their operands parked")

    # Send a read that must wait
    probe_line = env.line(others_slice, set_base + count, tag_base + count)
    env.preload([probe_line])
    probe = others[0].op_load(probe_line)
    await env.sched.cycles(OPERAND_HOLD)
    if txn.done.is_set() or probe.done.is_set():
        raise AssertionError(f"{what}: with every operand held, the first Atomic answered ({txn.done.is_set()}) or "
                             f"a read got a tracker ({probe.done.is_set()})")

    # Release the late operand first
    first_gate.release()
    await env.done(txn)
    atomics.check(txn, "AtomicData", 1, 0, what)
    await env.sched.cycles(40)
    for gate in other_gates:
        gate.release()
    for other_txn, old, other_line in pending:
        await env.done(other_txn)
        atomics.check(other_txn, "AtomicData", 0, old, f"{what}: Atomic on line {other_line:#x} after the reuse")
    await env.done(probe)
    await env.drain()
    reader = harts[7] if harts[7] is not requester else harts[6]
    for other_line in lines:
        await read_back(env, reader, other_line, expected[other_line], f"{what}: line after the reuse")
    env.log.info(f"{what}: {count} Atomics after the late operand got their own values")
    return reads


@cocotb.test()
async def test_operand_late_after_read_error(dut):
    """The AXI read of an Atomic's miss fails while its operand is held; its tracker waits for the operand"""
    env = await start(dut, "operand_late_after_read_error", directed_config(SEEDS["late_read_error"]))
    atomics = Atomics(env)
    if await disabled(env, atomics, "operand_late_after_read_error"):
        return
    harts = env.agents()
    requester = harts[0]
    for slice_index in range(2):
        line = env.line(slice_index, 5, 8100 + slice_index)
        env.preload([line])
        memory = env.memories[slice_index]
        memory.set_read_error(line)
        what = f"slice {slice_index}, failed fill"
        reads = await late_operand_reuse(env, atomics, requester, line, slice_index, 150, 8200 + 64 * slice_index,
                                         what)
        memory.set_read_error(line, False)
        if reads_of(env, line) != reads + 1:
            raise AssertionError(f"{what}: the Atomic made {reads_of(env, line) - reads} memory reads, expected 1")

        # Miss on the failed line
        await read_back(env, harts[5], line, initial_value(line), f"{what}: read after the failed Atomic")
        if reads_of(env, line) != reads + 2:
            raise AssertionError(f"{what}: the read after the failed Atomic did not miss")
        await clear_log(env, slice_index)
    await env.finish()


@cocotb.test()
async def test_operand_late_on_fenced_set(dut):
    """An Atomic missing every good way of a fenced set while its operand is held; its tracker waits for it"""
    env = await start(dut, "operand_late_on_fenced_set", directed_config(SEEDS["late_fenced"]))
    atomics = Atomics(env)
    if await disabled(env, atomics, "operand_late_on_fenced_set"):
        return
    if not env.ecc_en:
        env.log.info("ECC_EN is 0 in this build, so no directory way can be fenced and the test is left out")
        await env.finish()
        return
    harts = env.agents()
    owner, holder, reader, other, requester = harts[1], harts[2], harts[3], harts[4], harts[0]
    slice_index, set_index = 0, 30
    damaged = env.line(slice_index, set_index, 8300)
    good = env.line(slice_index, set_index, 8301)
    missing = env.line(slice_index, set_index, 8302)
    env.preload([damaged, good, missing])

    # Damage way 3 beside a good way 5
    await set_masks(env, [owner], 1 << 3)
    await env.done(owner.op_read_unique(damaged, store=True))
    await set_masks(env, [holder], 1 << 5)
    await env.done(holder.op_read_unique(good, store=True))
    await set_masks(env, [owner, holder], 0xFFFF)
    await env.drain()
    await inject_dir(env, slice_index, 3, TAG_FLIPS)
    await env.done(reader.op_load(good))
    await env.drain()
    await env.done(other.op_load(good))
    await env.drain()
    env.model.regs.fence(slice_index, set_index, 3, line=damaged)
    valid, entries = await fence_entries(env, slice_index)
    if list(entries.values()) != [(set_index, 3, 1)]:
        raise AssertionError(f"fence table holds {valid:#x} {entries}, expected set {set_index} way 3")

    # Fail a miss in the fenced set
    reads = await late_operand_reuse(env, atomics, requester, missing, slice_index, 150, 8400, "fenced miss")
    if reads_of(env, missing) != reads:
        raise AssertionError("the Atomic that missed in the fenced set read memory")

    # Serve a hit on the good way
    _, after = await atomics.apply(requester, good, P.AMO_OR, 8, 0, 0xF0, what="Atomic hit in the fenced set")
    await read_back(env, harts[6], good, after, "good line of the fenced set")

    # Clear the fence and miss again
    await clear_fence(env, slice_index, next(iter(entries)))
    env.model.regs.unfence(slice_index, set_index, 3)
    await atomics.apply(requester, missing, P.AMO_ADD, 8, 0, 1, what="Atomic after the fence was cleared")
    await clear_log(env, slice_index)
    await env.finish()


async def damage_beat(env, agent, line, beat, flips, channel_op, start):
    """Put the flips into one beat of the hart's data for the line as the slice writes it"""
    slice_index = env.amap.slice_of(line)
    if beat == 0:
        await inject_data(env, slice_index, flips)
        return start()

    # Arm the injection while beat 1 is held in the mesh. Beat 0 cannot be held instead, because the mesh
    # keeps the two beats of a line in order.
    gate = env.mesh.hold(lambda kind, msg, src, dst: kind == flits.DATI and src == agent.hart and
                         msg.op == channel_op and msg.beat == 1, f"beat 1 from hart {agent.hart}")
    txn = start()
    await gate.wait_parked(1)
    await env.sched.cycles(40)
    await inject_data(env, slice_index, flips)
    gate.release()
    return txn


async def clean_line_error(env, atomics, harts, name, index):
    """Damage beat 0 of a clean line through a fill, fail an Atomic on it and find the line written invalid"""
    filler, requester, reader = harts[1], harts[3], harts[4]
    regs = env.model.regs
    slice_index = index % 2
    set_index = 50 + index
    line = env.line(slice_index, set_index, 8500 + index)
    env.preload([line])
    await clear_log(env, slice_index)
    await inject_data(env, slice_index, DOUBLE_FLIPS)
    if name != "I":
        await env.done(filler.op_load(line))
        if filler.state(line) == "I":
            raise AssertionError(f"clean {name}: the fill that took the damaged beat failed")
    if name == "S{}":
        await env.done(filler.op_evict(line))
    await env.drain()
    before = atomics.latest(line)
    reads = reads_of(env, line) + (name == "I")
    regs.data_ue.add(line)
    env.log.info(f"clean {name}: Atomic on beat 0 of line {line:#x}, damaged by the fill")
    await atomics.failed(requester, line, P.AMO_ADD, 8, 16, 7, f"clean {name} with a double-bit error")
    await env.sched.cycles(16)
    await expect_log(env, slice_index, DATA_UE, set_index=set_index, way=0, syndrome_value=data_syndrome(DOUBLE_FLIPS))
    regs.data_ue.discard(line)
    await env.drain()
    if holders(env, line):
        raise AssertionError(f"clean {name}: harts {holders(env, line)} hold the line after the Atomic")

    # Miss and read memory's copy
    await read_back(env, reader, line, before, f"clean {name}: read after the failed Atomic")
    if reads_of(env, line) != reads + 1:
        raise AssertionError(f"clean {name}: the read after the failed Atomic did not miss")
    await clear_log(env, slice_index)


async def kept_line_error(env, states, reader, dropper, line, slice_index, what):
    """Find a line kept M{} after a failed Atomic, hit it with a read that fails, and drop its damaged data"""
    await states.expect(line, "M", set())

    # Hit the kept line and fail
    reads = reads_of(env, line)
    read = await env.done(reader.op_load(line))
    if not read.err or reader.state(line) != "I" or reads_of(env, line) != reads:
        raise AssertionError(f"{what}: the read after the failed Atomic got error flag {read.err} with "
                             f"{reads_of(env, line) - reads} memory reads, expected a hit with the error flag")
    await env.sched.cycles(16)
    await clear_log(env, slice_index)

    # Drop the damaged data
    await env.done(dropper.op_make_invalid(line))
    env.model.regs.data_ue.discard(line)
    await env.drain()


async def owner_line_error(env, atomics, harts, states, index):
    """Damage beat 0 of an E{B} line through its fill, fail an Atomic on it while B answers without data, and find
    the line kept M{}, because an owner granted M may hold no copy while the slice copy is the newest"""
    filler, requester, reader = harts[1], harts[3], harts[4]
    regs = env.model.regs
    slice_index = index % 2
    set_index = 50 + index
    line = env.line(slice_index, set_index, 8500 + index)
    env.preload([line])
    await clear_log(env, slice_index)
    await inject_data(env, slice_index, DOUBLE_FLIPS)
    await env.done(filler.op_load(line))
    if filler.state(line) == "I":
        raise AssertionError("E{B}: the fill that took the damaged beat failed")
    await env.drain()
    regs.data_ue.add(line)
    env.log.info(f"E{{B}}: Atomic on beat 0 of line {line:#x}, damaged by the fill, owner answering without data")
    await atomics.failed(requester, line, P.AMO_ADD, 8, 16, 7, "E{B} with a double-bit error")
    await env.sched.cycles(16)
    await expect_log(env, slice_index, DATA_UE, set_index=set_index, way=0, syndrome_value=data_syndrome(DOUBLE_FLIPS))
    await clear_log(env, slice_index)
    await env.drain()
    await kept_line_error(env, states, reader, harts[6], line, slice_index, "E{B}")


@cocotb.test()
async def test_double_bit_error_clean_and_dirty(dut):
    """A double-bit error in the Atomic's beat invalidates a line that was I or S and keeps one that was E, O or M;
    a single-bit error is corrected and the new value written"""
    env = await start(dut, "double_bit_error_clean_and_dirty", directed_config(SEEDS["data_errors"]))
    atomics = Atomics(env)
    if await disabled(env, atomics, "double_bit_error_clean_and_dirty"):
        return
    if await without_ecc(env):
        return
    states = States(env)
    harts = env.agents()
    requester, reader, evictor = harts[3], harts[4], harts[5]
    await set_masks(env, harts, 0x0001)
    regs = env.model.regs

    # Damage beat 0 of clean lines through their fills
    for index, name in enumerate(("I", "S{}")):
        await clean_line_error(env, atomics, harts, name, index)

    # Damage dirty lines through a WriteBack and a deposit
    for index, name in enumerate(("M{}", "E{B} dirty deposit")):
        slice_index = index % 2
        set_index = 55 + index
        beat = index
        offset = BEAT_BYTES * beat + 8
        line = env.line(slice_index, set_index, 8600 + index)
        env.preload([line])
        await clear_log(env, slice_index)
        owner = harts[0]
        await env.done(owner.op_read_unique(line, store=True))
        value = owner.data[line]
        if name == "M{}":
            await damage_beat(env, owner, line, beat, DOUBLE_FLIPS, flits.WRITE_DATA, lambda: owner.op_evict(line))
            await env.drain()
            regs.data_ue.add(line)
            txn = await atomics.failed(requester, line, P.AMO_SWAP, 8, offset, 1, f"dirty {name}")
        else:
            regs.data_ue.add(line)
            txn = await damage_beat(env, owner, line, beat, DOUBLE_FLIPS, flits.SNP_RESP_DATA,
                                    lambda: atomics.send(requester, line, P.AMO_SWAP, 8, offset, 1))
            await env.done(txn)
            atomics.check(txn, "AtomicData", 1, 0, f"dirty {name}")
        await env.sched.cycles(16)
        await expect_log(env, slice_index, DATA_UE, set_index=set_index, way=0,
                         syndrome_value=data_syndrome(DOUBLE_FLIPS))
        await clear_log(env, slice_index)
        await env.drain()
        await kept_line_error(env, states, reader, harts[6], line, slice_index, f"dirty {name}")
        env.log.info(f"dirty {name}: the failed Atomic kept the line, whose old data {value & 0xFFFF:04x}.. "
                     f"was dropped by MakeInvalid")

    # Correct a single-bit error
    slice_index, set_index = 1, 58
    line = env.line(slice_index, set_index, 8700)
    other = env.line(slice_index, set_index, 8701)
    env.preload([line])
    await clear_log(env, slice_index)
    owner = harts[0]
    await env.done(owner.op_read_unique(line, store=True))
    await damage_beat(env, owner, line, 0, SINGLE_FLIP, flits.WRITE_DATA, lambda: owner.op_evict(line))
    await env.drain()
    _, after = await atomics.apply(requester, line, P.AMO_ADD, 4, 0, 0x8000_0001, what="single-bit error")
    await env.sched.cycles(16)
    await expect_log(env, slice_index, DATA_CE, set_index=set_index, way=0, syndrome_value=data_syndrome(SINGLE_FLIP))
    await read_back(env, reader, line, after, "single-bit error")
    await evict_and_check(env, evictor, line, other, after, "single-bit error")
    await clear_log(env, slice_index)

    # Damage a line in E{B}, whose owner answers without data
    await owner_line_error(env, atomics, harts, states, 2)
    await env.finish()


async def poisoned_eviction(env, evictor, reader, line, other, written, what):
    """Evict a damaged M{} line, find memory written as read and the line poisoned, then clear the poison"""
    regs = env.model.regs
    slice_index = env.amap.slice_of(line)
    regs.poison(line, written)
    writes = writes_of(env, line)
    await env.done(evictor.op_load(other))
    await env.drain()
    await env.wait_for(lambda: writes_of(env, line) > writes and env.model.lines[line].open_writes == 0,
                       limit=4000)
    if memory_value(env, line) not in written:
        raise AssertionError(f"{what}: the eviction of line {line:#x} wrote {memory_value(env, line):#x}, expected "
                             + " or ".join(f"{value:#x}" for value in written))
    await env.sched.cycles(16)
    await expect_log(env, slice_index, POISON, addr=line << 6)
    valid, entries = await poison_entries(env, slice_index)
    if entries != {0: line << 6}:
        raise AssertionError(f"{what}: poisoned-line table holds {valid:#x} {entries}, expected line {line:#x}")

    # Read the poisoned line, which must fail
    txn = await env.done(reader.op_load(line))
    if not txn.err or reader.state(line) != "I":
        raise AssertionError(f"{what}: the read after the poisoned eviction got error flag {txn.err}")
    env.log.info(f"{what}: eviction wrote candidate {written.index(memory_value(env, line)) + 1} of {len(written)} "
                 f"for the data as read, the line entered the poisoned-line table and a read failed")

    # Clear the poison and the log
    await clear_poison(env, slice_index, 0)
    regs.unpoison(line)
    regs.data_ue.discard(line)
    regs.ue_beats.pop(line, None)
    await clear_log(env, slice_index)
    await env.drain()


@cocotb.test()
async def test_atomic_error_after_deposit(dut):
    """An owner granted E dirties its copy silently, and the deposit of its data for an Atomic takes a double-bit
    error in the Atomic's word. The Atomic fails, the line stays M{} and its eviction poisons it"""
    env = await start(dut, "atomic_error_after_deposit", directed_config(SEEDS["deposit_error"]))
    atomics = Atomics(env)
    if await disabled(env, atomics, "atomic_error_after_deposit"):
        return
    if await without_ecc(env):
        return
    states = States(env)
    harts = env.agents()
    owner, placer, requester, reader, evictor = harts[0], harts[1], harts[3], harts[4], harts[5]
    await set_masks(env, harts, 0x0001)
    regs = env.model.regs
    for index, granted_from in enumerate(("miss", "S{}")):
        slice_index = index % 2
        set_index = 60 + index
        line = env.line(slice_index, set_index, 8900 + index)
        other = env.line(slice_index, set_index, 8910 + index)
        what = f"E granted from {granted_from}"
        env.preload([line, other])
        await clear_log(env, slice_index)

        # Grant the owner E and let it store without telling the slice
        if granted_from == "S{}":
            await states.make(line, "S{}", [placer, harts[2]])
        await env.done(owner.op_load(line))
        await states.expect(line, "E", {owner.hart})
        if owner.state(line) != "E" or owner.op_store(line) is not None or owner.state(line) != "M":
            raise AssertionError(f"{what}: the owner did not move from E to M silently")
        dirty = owner.data[line]

        # Arm the flips for the deposit, the next data write, in the word that the Atomic reads
        regs.data_ue.add(line)
        regs.ue_beats[line] = (0,)
        await inject_data(env, slice_index, DOUBLE_FLIPS)
        env.log.info(f"{what}: Atomic on word 0 of line {line:#x}, owner's dirty data {dirty & 0xFFFF_FFFF:#010x}..")
        await atomics.failed(requester, line, P.AMO_ADD, 8, 0, 5, f"{what}: Atomic after a damaged deposit")
        await env.sched.cycles(16)
        await expect_log(env, slice_index, DATA_UE, set_index=set_index, way=0,
                         syndrome_value=data_syndrome(DOUBLE_FLIPS))
        await clear_log(env, slice_index)

        # The line stays M{} with the owner's data, as the slice holds the only copy of the store
        await states.expect(line, "M", set())
        if owner.state(line) != "I":
            raise AssertionError(f"{what}: the owner kept its copy after the Atomic's snoop")
        if env.model.value_of(line) != dirty:
            raise AssertionError(f"{what}: the model lost the owner's store")
        await poisoned_eviction(env, evictor, reader, line, other, [flip_beat(dirty, 0, DOUBLE_FLIPS)], what)
    await env.finish()


@cocotb.test()
async def test_atomic_double_and_single_error(dut):
    """A beat with a double-bit error in one word and a single-bit error in another is never written back
    corrected: reads fail each time, an Atomic on the single-bit word fails, and the eviction poisons the line"""
    env = await start(dut, "atomic_double_and_single_error", directed_config(SEEDS["double_single"]))
    atomics = Atomics(env)
    if await disabled(env, atomics, "atomic_double_and_single_error"):
        return
    if await without_ecc(env):
        return
    harts = env.agents()
    owner, requester, evictor = harts[0], harts[3], harts[5]
    readers = (harts[4], harts[6])
    await set_masks(env, harts, 0x0001)
    regs = env.model.regs
    states = States(env)
    slice_index, set_index = 1, 64
    line = env.line(slice_index, set_index, 8950)
    other = env.line(slice_index, set_index, 8951)
    env.preload([line, other])
    await clear_log(env, slice_index)

    # Write the line back with three flips in beat 0
    await env.done(owner.op_read_unique(line, store=True))
    value = owner.data[line]
    await damage_beat(env, owner, line, 0, DOUBLE_AND_SINGLE, flits.WRITE_DATA, lambda: owner.op_evict(line))
    await env.drain()
    await states.expect(line, "M", set())
    regs.data_ue.add(line)
    regs.ue_beats[line] = (0,)

    # Read twice, and find the double-bit error each time
    for count, reader in enumerate(readers):
        txn = await env.done(reader.op_load(line))
        env.log.info(f"read {count + 1} of line {line:#x} from hart {reader.hart}: error flag {txn.err}")
        if not txn.err or reader.state(line) != "I":
            raise AssertionError(f"read {count + 1} of the damaged beat got error flag {txn.err}, so the beat was "
                                 f"written back with fresh check bits")
        await env.sched.cycles(16)
        await expect_log(env, slice_index, DATA_UE, set_index=set_index, way=0,
                         syndrome_value=data_syndrome(DOUBLE_AND_SINGLE), count_at_least=True)
        await clear_log(env, slice_index)

    # Fail an Atomic on the word with the single-bit error
    await atomics.failed(requester, line, P.AMO_ADD, 8, 8, 3, "Atomic on the word with a single-bit error")
    await env.sched.cycles(16)
    await expect_log(env, slice_index, DATA_UE, set_index=set_index, way=0,
                     syndrome_value=data_syndrome(DOUBLE_AND_SINGLE), count_at_least=True)
    await clear_log(env, slice_index)
    await states.expect(line, "M", set())
    if env.model.value_of(line) != value:
        raise AssertionError("the failed Atomic changed the model's value of the line")

    # Evict the line, which memory takes as read, the single-bit word corrected or not
    written = [flip_beat(value, 0, DOUBLE_AND_SINGLE[:2]), flip_beat(value, 0, DOUBLE_AND_SINGLE)]
    await poisoned_eviction(env, evictor, readers[0], line, other, written, "double and single-bit error")
    await env.finish()


async def evict_dirty(env, states, harts, line, other):
    """Put the line in M{} and let a fill of the other line of its set evict it"""
    await states.make(line, "M{}", harts)
    await env.done(harts[5].op_load(other))


async def poison_by_write_error(env, states, harts, line, other):
    memory = env.memories[env.amap.slice_of(line)]
    env.preload([line, other])
    memory.set_write_error(line)
    await evict_dirty(env, states, harts, line, other)
    await env.wait_for(lambda: env.model.lines[line].failed_writes, limit=4000)
    memory.set_write_error(line, False)
    await env.sched.cycles(16)


@cocotb.test()
async def test_poisoned_line_not_installed(dut):
    """An Atomic on a line in the poisoned-line table gets AtomicData with the error flag and does not install it"""
    env = await start(dut, "poisoned_line_not_installed", directed_config(SEEDS["poisoned"]))
    atomics = Atomics(env)
    if await disabled(env, atomics, "poisoned_line_not_installed"):
        return
    states = States(env)
    harts = env.agents()
    requester, reader = harts[3], harts[4]
    await set_masks(env, harts, 0x0001)
    slice_index, set_index = 1, 70
    line = env.line(slice_index, set_index, 8800)
    other = env.line(slice_index, set_index, 8801)
    await clear_log(env, slice_index)
    await poison_by_write_error(env, states, harts, line, other)
    valid, entries = await poison_entries(env, slice_index)
    if entries != {0: line << 6}:
        raise AssertionError(f"poisoned-line table holds {valid:#x} {entries}, expected line {line:#x}")

    # Fail from the buffer entry, then from memory
    for round_index in range(2):
        what = "from the writeback buffer" if round_index == 0 else "from memory"
        if round_index:
            count = 0
            while env.model.buffered(line):
                victim = env.line(slice_index, set_index + 1 + count, 8810 + count)
                newcomer = env.line(slice_index, set_index + 1 + count, 8840 + count)
                env.preload([victim, newcomer])
                await evict_dirty(env, states, harts, victim, newcomer)
                await env.drain()
                count += 1
                if count > 40:
                    raise AssertionError(f"{count} dirty evictions left line {line:#x} in the writeback buffer")
            env.log.info(f"{count} dirty evictions took the buffer entry of line {line:#x}")
        reads = reads_of(env, line)
        await atomics.failed(requester, line, P.AMO_ADD, 8, 0, 1, f"Atomic on a poisoned line {what}")
        env.log.info(f"Atomic {what}: {reads_of(env, line) - reads} memory reads, AtomicData with the error flag")

        # Read the line, which must still fail
        txn = await env.done(reader.op_load(line))
        if not txn.err or reader.state(line) != "I":
            raise AssertionError(f"the read after the Atomic {what} got error flag {txn.err}, so the Atomic "
                                 f"installed the poisoned line")
    if holders(env, line):
        raise AssertionError(f"harts {holders(env, line)} hold the poisoned line")

    # Clear the entry and succeed
    await clear_poison(env, slice_index, 0)
    env.model.regs.unpoison(line)
    txn = await env.done(atomics.send(requester, line, P.AMO_ADD, 8, 0, 1))
    atomics.check(txn, "AtomicData", 0, None, "Atomic after the entry was cleared")
    await clear_log(env, slice_index)
    await env.finish()


class AtomicDataLog(Listener):
    """Cycles of every AtomicData at the slice ports"""

    def __init__(self, env):
        self.cycles = []
        env.mesh.listeners.append(self)

    def on_slice_out(self, slice_index, msg):
        if msg.ch == flits.DATO and msg.op == P.DATO_ATOMIC_DATA:
            self.cycles.append(msg.cycle)


@cocotb.test()
async def test_contended_counter(dut):
    """Every hart adds 1 to one 8-byte word over and over; every old value is seen exactly once"""
    config = directed_config(SEEDS["contended"])
    # Send every operand at once, so that only the slice sets the pace
    config.hart = HartConfig(delay=(0, 1), capacity=64, max_outstanding=8, stash_accept=1.0, operand_delay=(0, 1),
                             operand_late=0.0)
    env = await start(dut, "contended_counter", config)
    atomics = Atomics(env)
    if await disabled(env, atomics, "contended_counter"):
        return
    harts = env.agents()
    offset = 40
    line = env.line(0, 77, 8900)
    env.preload([line])
    _, start_value = await atomics.apply(harts[0], line, P.AMO_SWAP, 8, offset, 0)
    log = AtomicDataLog(env)
    olds = []
    started = env.sched.now()

    async def count(agent):
        while env.sched.now() - started < RUN_CYCLES:
            txn = await env.done(atomics.send(agent, line, P.AMO_ADD, 8, offset, 1))
            if txn.answer != "AtomicData" or txn.err:
                raise AssertionError(f"hart {agent.hart}: ADD answered {txn.answer} err {txn.err}")
            olds.append(txn.old)

    # Add from every hart
    tasks = [cocotb.start_soon(count(agent)) for agent in harts]
    for task in tasks:
        await task
    ended = log.cycles[-1]
    total = len(olds)
    if sorted(olds) != list(range(total)):
        repeated = total - len(set(olds))
        raise AssertionError(f"{total} ADDs returned {len(set(olds))} distinct old values ({repeated} repeated), "
                             f"from {min(olds)} to {max(olds)}, expected 0 to {total - 1}")
    expected = (start_value & ~(((1 << 64) - 1) << (8 * offset))) | (total << (8 * offset))
    await read_back(env, harts[7], line, expected, "counter")
    env.log.info(f"{total} ADDs from {len(harts)} harts on one word in {ended - started} cycles, old values 0 to "
                 f"{total - 1} each seen once")

    # Measure the middle 80% of the run
    length = ended - started
    first, last = started + length // 10, ended - length // 10
    inside = [cycle for cycle in log.cycles if first < cycle <= last]
    if last - first < 10_000:
        raise AssertionError(f"the measuring window is {last - first} cycles, shorter than 10,000")
    gaps = [later - earlier for earlier, later in zip(inside, inside[1:])]
    env.log.info(f"Atomic spacing: {(last - first) / len(inside):.2f} cycles per Atomic ({len(inside)} AtomicData "
                 f"flits in cycles {first} to {last}); gaps median {statistics.median(gaps)}, least {min(gaps)}, "
                 f"most {max(gaps)}")
    await env.finish()


@cocotb.test()
async def test_reset_mid_atomics(dut):
    """Reset while Atomics are in flight, and an Atomic in the first cycle after reset ends"""
    env = await start(dut, "reset_mid_atomics", directed_config(SEEDS["reset"]))
    atomics = Atomics(env)
    if await disabled(env, atomics, "reset_mid_atomics"):
        return
    pool = [env.line(index % 2, 300 + index % 5, 9000 + index) for index in range(24)]
    env.preload(pool)
    mix = {"load": 20, "store": 15, "evict": 10, "atomic": 40, "clean_invalid": 5}
    for round_index in range(3):
        traffic = RandomTraffic(env, pool, 100_000, mix=mix)
        for agent in env.agents():
            agent.start_traffic(traffic)
        await env.sched.cycles(1200 + 500 * round_index)
        open_atomics = sum(1 for agent in env.agents() for txn in agent.txns.values() if txn.op == P.REQ_ATOMIC)
        env.log.info(f"round {round_index}: asserting reset with {open_atomics} Atomics open at the harts")

        # Assert reset between clock edges
        await Timer(CLOCK_PS // 3, "ps")
        dut.rst_n.value = 0
        env.enter_reset()
        await env.sched.cycles(20)

        # Send an Atomic as reset ends
        fresh = env.line(round_index % 2, 320 + round_index, 9100 + round_index)
        env.preload([fresh])
        dut.rst_n.value = 1
        requester = env.agents()[round_index]
        operand = 0x7FFF_FFFF + round_index
        first = atomics.send(requester, fresh, P.AMO_MAX, 4, 4 * round_index, operand)
        await RisingEdge(dut.clk)
        await RisingEdge(dut.clk)
        env.leave_reset()
        await env.wait_link_up()
        await env.done(first)
        old, after = amo_result(initial_value(fresh), P.AMO_MAX, 4, 4 * round_index, operand)
        atomics.check(first, "AtomicData", 0, old, f"round {round_index}: first Atomic after reset")
        await read_back(env, env.agents()[7 - round_index], fresh, after, "first Atomic after reset")
        env.log.info(f"round {round_index}: link up again, first Atomic served")

    # Run traffic after the resets
    traffic = RandomTraffic(env, pool, 150, mix=mix)
    for agent in env.agents():
        agent.start_traffic(traffic)
    await env.wait_for(traffic.done, limit=200_000, step=64)
    await env.finish()


@cocotb.test()
async def test_atomics_beside_stash_and_walk(dut):
    """An Atomic with a Stash of its line queued ahead of it and behind it, and Atomics during a flush walk"""
    env = await start(dut, "atomics_beside_stash_and_walk", directed_config(SEEDS["stash_walk"]))
    atomics = Atomics(env)
    if await disabled(env, atomics, "atomics_beside_stash_and_walk"):
        return
    states = States(env)
    harts = env.agents()
    producer, target, requester, reader = harts[0], harts[1], harts[3], harts[4]

    if env.stash_en:
        # Queue an Atomic behind a Stash
        line = env.line(0, 110, 9200)
        await states.make(line, "E{B}dirty", harts)
        gate = gate_from_hart(env, producer.hart, flits.DATI, flits.WRITE_DATA)
        stash = producer.op_stash(line, target.hart)
        await gate.wait_parked(1)
        txn = atomics.send(requester, line, P.AMO_ADD, 8, 24, 3)
        await arrived(env, requester.hart, P.REQ_ATOMIC, line)
        await env.sched.cycles(100)
        if txn.done.is_set():
            raise AssertionError("the Atomic behind a Stash was answered before the Stash had its data")
        gate.release()
        await env.done([stash, txn])
        old, after = amo_result(stash.value, P.AMO_ADD, 8, 24, 3)
        atomics.check(txn, "AtomicData", 0, old, "Atomic behind a Stash")
        await env.drain()
        await read_back(env, reader, line, after, "Atomic behind a Stash")
        env.log.info("Atomic behind a Stash saw the stashed data")

        # Queue a Stash behind an Atomic
        line = env.line(1, 111, 9201)
        await states.make(line, "O{X}", harts)
        before = atomics.latest(line)
        gate = gate_from_hart(env, requester.hart, flits.DATI, flits.WRITE_DATA)
        txn = atomics.send(requester, line, P.AMO_MINU, 4, 52, 1)
        await gate.wait_parked(1)
        stash = producer.op_stash(line, target.hart)
        await arrived(env, producer.hart, flits.STASH, line)
        await env.sched.cycles(100)
        if stash.done.is_set():
            raise AssertionError("the Stash behind an Atomic completed while the Atomic's operand was held")
        gate.release()
        await env.done([txn, stash])
        old, _ = amo_result(before, P.AMO_MINU, 4, 52, 1)
        atomics.check(txn, "AtomicData", 0, old, "Atomic ahead of a Stash")
        await env.drain()
        await read_back(env, reader, line, stash.value, "Stash behind an Atomic")
        env.log.info("Stash behind an Atomic wrote its own data over the Atomic's")
    else:
        env.log.info("STASH_EN is 0 in this build, so the Stash cases are left out")

    # Place lines of partition 0 in slice 0
    kinds = ("M{}", "E{B}dirty", "S{}", "O{X}", "I")
    lines = [env.line(0, 8 * index + 3, 9300 + index) for index in range(20)]
    for index, line in enumerate(lines):
        await states.make(line, kinds[index % len(kinds)], harts)
    await env.drain()
    values = {line: atomics.latest(line) for line in lines}
    walking = True
    served = [0]

    async def keep_adding(agent, line):
        offset = 8 * (line % 8)
        while walking:
            _, values[line] = await atomics.apply(agent, line, P.AMO_ADD, 8, offset, 0x101, before=values[line],
                                                  what=f"Atomic during the walk on line {line:#x}")
            served[0] += 1

    # Add to every line during the walk
    await start_walk(env, 0, flush=True, by_part=True, part=0)
    tasks = [cocotb.start_soon(keep_adding(harts[index % 8], line)) for index, line in enumerate(lines)]
    left = await wait_walk(env, 0, limit=60_000)
    walking = False
    for task in tasks:
        await task
    await env.drain()
    if left:
        raise AssertionError(f"the flush walk left {len(left)} selected line(s):\n  " + "\n  ".join(left[:10]))
    env.log.info(f"{served[0]} Atomics served during the flush walk")
    for line in lines:
        await read_back(env, reader, line, values[line], "line after the walk")
    await env.finish()
