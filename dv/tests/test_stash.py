# Stash races, way choice and memory writes

import collections
import functools
import os
import sys

import cocotb

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from tb import flits  # noqa: E402
from tb.flits import DATI, DATO, REQ, RSPI, RSPO, SNP  # noqa: E402
from tb.forge import SliceOut, send_unawaited  # noqa: E402
from tb.hart import E, I, M, S  # noqa: E402
from tb.memory import MemoryConfig  # noqa: E402
from tb.model_stash import PortLog  # noqa: E402
from tb.reg_access import expect_empty_log  # noqa: E402
from tb.scenario import States, arrived, covered, directed_config, read_cases, set_masks, start  # noqa: E402
from tb.watchers import Listener  # noqa: E402

ANSWERS = (flits.STASH_ACCEPT, flits.STASH_DECLINE)
RELOCATION_SEEDS = {row[0]: int(row[1]) for row in read_cases("stash_relocation.txt")}
VICTIM_SEEDS = {row[0]: int(row[1]) for row in read_cases("stash_victim.txt")}
UNAWAITED_SEEDS = {row[0]: int(row[1]) for row in read_cases("unawaited_answers.txt")}

LINE_BYTES = 64

# Hit reads that take the DAT out credits of the slice, and those that then wait for credits
CREDIT_READS = 4
WAITING_READS = 4

# Cycles the DAT out credits stay held once the Stash has arrived
CREDIT_HOLD = 400

# Cycles that the target's answer to an offer is held after a forged answer
ANSWER_HOLD = 300


def need(env, key, what, at_least=1):
    if covered(env, *key) < at_least:
        raise AssertionError(f"{what} did not happen (model row {key}, seen {covered(env, *key)} times)")


def check(condition, text):
    if not condition:
        raise AssertionError(text)


def park(env, name, kind, ops=None, src=None, dst=None, line=None):
    """Hold every message of one channel that matches the given opcodes, ends and line"""
    def match(channel, msg, source, destination):
        return (channel == kind and (ops is None or msg.op in ops) and (src is None or source == src)
                and (dst is None or destination == dst) and (line is None or msg.line == line))
    return env.mesh.hold(match, name)


async def disabled(env, states, harts):
    """Without the stash engine a Stash gets an error Comp and changes nothing"""
    line = env.line(1, 3, 33)
    await states.make(line, "E{B}dirty", harts)
    txn = await env.done(harts[3].op_stash(line, harts[4].hart))
    check(txn.err == 1, "a Stash with the stash engine left out was answered without error")
    await states.expect(line, "E", {harts[0].hart})
    check(harts[0].state(line) == M, "the owner lost its copy to a Stash that the slice refused")
    await env.finish()


async def held(env, txn, cycles, what):
    await env.sched.cycles(cycles)
    check(not txn.done.is_set(), what)


def stash_test(seed, memory=None, hart_delay=None):
    """Run a stash case on the default build, or check the refusal on the build without the engine"""
    def wrap(body):
        async def run(dut):
            config = directed_config(seed)
            if memory is not None:
                config.memory = memory
            if hart_delay is not None:
                config.hart.delay = hart_delay
            env = await start(dut, body.__name__.removeprefix("test_"), config)
            states, harts = States(env), env.agents()
            if not env.stash_en:
                await disabled(env, states, harts)
                return
            await body(env, states, harts, PortLog(env))
            await env.finish()

        functools.update_wrapper(run, body)
        return cocotb.test()(run)
    return wrap


@stash_test(71)
async def test_stash_exclusive_read_wait(env, states, harts, log):
    """A Stash of a line held M and another hart's ReadUnique of it, in both orders, accepted and declined"""
    producer, reader, target = harts[3], harts[4], harts[5]
    cases = [(first, accept, target) for first in ("read", "stash") for accept in (1.0, 0.0)]
    cases.append(("stash", 1.0, reader))
    for index, (first, accept, chosen) in enumerate(cases):
        line = env.line(index % 2, 40 + index, 400 + index)
        await states.make(line, "E{B}dirty", harts)
        chosen.config.stash_accept = accept
        env.log.info(f"{first} first, target hart {chosen.hart}, accept {accept}: line {line:#x}")
        since = env.sched.now()
        declined = covered(env, "StashOffer", "declined")

        if first == "read":
            # The reader's CompAck holds the line while the Stash arrives
            ack = park(env, "CompAck of the reader", RSPI, (flits.COMP_ACK,), src=reader.hart)
            read = reader.op_read_unique(line, store=True)
            await ack.wait_parked(1)
            stash = producer.op_stash(line, chosen.hart)
            await arrived(env, producer.hart, flits.STASH, line)
            await held(env, stash, 200, "the Stash completed while the ReadUnique held its line")
            ack.release()
        else:
            # The target's answer holds the stash while the ReadUnique arrives
            answer = park(env, "stash answer", RSPI, ANSWERS, src=chosen.hart)
            stash = producer.op_stash(line, chosen.hart)
            await arrived(env, producer.hart, flits.STASH, line)
            read = reader.op_read_unique(line, store=True)
            await arrived(env, reader.hart, flits.RD_UNIQUE, line)
            await answer.wait_parked(1)
            await held(env, read, 200, "the ReadUnique completed while the stash waited for its offer")
            answer.release()
        await env.done([read, stash])
        await env.drain()

        # Check the final holders and that memory was never written
        check(log.write_count(line, since) == 0, f"memory was written for line {line:#x}")
        if first == "read":
            check(reader.state(line) == I, "the Stash left the reader its copy")
            if accept:
                await states.expect(line, "O", {chosen.hart})
                check(chosen.state(line) == S, "the target did not take the accepted line in S")
            else:
                await states.expect(line, "M", set())
        else:
            await states.expect(line, "E", {reader.hart})
            check(reader.state(line) == M, "the ReadUnique after the stash did not leave the reader in M")
        if chosen is reader:
            check(covered(env, "StashOffer", "declined") > declined,
                  "the target accepted an offer while its own ReadUnique was outstanding")
    need(env, ("ReadUnique", "O{X}"), "a ReadUnique after an accepted offer")
    need(env, ("ReadUnique", "M"), "a ReadUnique after a declined offer")
    need(env, ("Stash", "E{B}"), "a Stash of the line that the reader got forwarded")


@stash_test(72, hart_delay=(0, 0))
async def test_stash_after_own_eviction(env, states, harts, log):
    """A producer stashes a line right after its own WriteBack or EvictClean of it"""
    producer, target = harts[0], harts[5]
    cases = (("E{B}dirty", flits.WRITE_BACK), ("E{B}", flits.EVICT_CLEAN), ("S{X}", flits.EVICT_CLEAN))
    for index, (state, op) in enumerate(cases * 2):
        line = env.line(index % 2, 50 + index, 500 + index)
        await states.make(line, state, harts)
        target.config.stash_accept = 1.0 if index < len(cases) else 0.0
        since = env.sched.now()
        evict = producer.op_evict(line)
        check(evict is not None and evict.op == op, f"the producer did not send {flits.OP_NAMES[REQ][op]}")

        # Send the Stash in the cycle in which the eviction's Comp arrives
        await env.wait_for(lambda: evict.done.is_set())
        stash = producer.op_stash(line, target.hart)
        await env.done(stash)
        await env.drain()
        check(log.write_count(line, since) == 0, f"memory was written for line {line:#x}")
        if index < len(cases):
            await states.expect(line, "O", {target.hart})
        else:
            await states.expect(line, "M", set())
        await env.done(harts[6].op_load(line))
    need(env, ("WriteBack", "E{R}", "pull"), "the producer's WriteBack with DataPull")


@stash_test(73)
async def test_stash_two_producers(env, states, harts, log):
    """Two producers stash one line, to two targets, to one target, and to each other"""
    first, second = harts[3], harts[4]
    cases = ((harts[5], harts[6]), (harts[5], harts[5]), (second, harts[6]))
    for index, (first_target, second_target) in enumerate(cases):
        line = env.line(index % 2, 60 + index, 600 + index)
        await states.make(line, "E{B}dirty", harts)
        since = env.sched.now()
        env.log.info(f"stashes to harts {first_target.hart} and {second_target.hart}: line {line:#x}")

        # The first stash waits for its offer answer while the second arrives
        answer = park(env, "first stash answer", RSPI, ANSWERS, src=first_target.hart)
        one = first.op_stash(line, first_target.hart)
        await arrived(env, first.hart, flits.STASH, line)
        two = second.op_stash(line, second_target.hart)
        await arrived(env, second.hart, flits.STASH, line)
        await answer.wait_parked(1)
        await held(env, two, 200, "the second Stash completed while the first waited for its offer")
        answer.release()
        await env.done([one, two])
        await env.drain()

        check(two.finished > one.finished, "the second Stash completed before the first")
        check(log.write_count(line, since) == 0, f"memory was written for line {line:#x}")
        await states.expect(line, "O", {second_target.hart})
        if first_target is second:
            check(first_target.state(line) == I or first_target is second_target,
                  "a producer with its own Stash outstanding accepted another stash of the line")
        await env.done(harts[7].op_load(line))
    need(env, ("StashOffer", "declined"), "the offer to a producer whose own Stash waits")


@stash_test(74)
async def test_stash_mask_update_in_flight(env, states, harts, log):
    """The target's mask taken at the Stash's decode decides its way, whatever MaskUpdate follows"""
    reader, producer, target, checker = harts[1], harts[3], harts[4], harts[6]
    await set_masks(env, [reader, target, checker], 0x0001)
    target.config.stash_accept = 0.0
    for index, order in enumerate(("stash first", "mask first")):
        y = env.line(index, 70, 700)
        x = env.line(index, 70, 701)
        w = env.line(index, 70, 702)
        env.preload([y, x, w])
        env.log.info(f"{order}: Y {y:#x} in way 0, stash of X {x:#x}")
        since = env.sched.now()

        # Y fills way 0 and its read holds it until the CompAck is let go
        ack = park(env, "CompAck of the reader", RSPI, (flits.COMP_ACK,), src=reader.hart)
        await env.done(reader.op_load(y))
        await ack.wait_parked(1)
        if order == "stash first":
            stash_since = env.sched.now()
            stash = producer.op_stash(x, target.hart)
            await arrived(env, producer.hart, flits.STASH, x)
            await held(env, stash, 150, "the Stash completed while the only way of its mask was busy")
            check(log.pull_count(producer.hart, stash_since) == 0, "the Stash sent DataPull before it had a way")
            await env.done(target.op_mask(0x0002))
            ack.release()
            await env.done(stash)
        else:
            await env.done(target.op_mask(0x0002))
            stash = producer.op_stash(x, target.hart)
            await env.done(stash)
            ack.release()
        await env.drain()

        # The mask of 0x0001 evicts Y for X, the mask of 0x0002 puts X in way 1
        evicted = reader.state(y) == I
        if order == "stash first":
            check(evicted, "the Stash did not use the target's mask taken at its decode (Y was not evicted)")
        else:
            check(not evicted and log.snoop_count(reader.hart, y, since=since) == 0,
                  "the Stash decoded after the MaskUpdate evicted Y from way 0")

        # A one-way fill of way 0 shows which line sits there
        fill_since = env.sched.now()
        await env.done(checker.op_load(w))
        await env.drain()
        writes = log.write_count(x, fill_since)
        check(writes == (1 if order == "stash first" else 0),
              f"a fill of way 0 wrote X {writes} times after the {order} case")
        await env.done(target.op_mask(0x0001))


@stash_test(75, memory=MemoryConfig(rd_lat=400, wr_lat=72, backpressure="reorder"))
async def test_stash_ways_busy(env, states, harts, log):
    """A stash whose target ways are all held by fills waits for a release and stays in the mask"""
    fillers, producer, target = harts[1:3], harts[3], harts[4]
    await set_masks(env, fillers + [target], 0x0003)
    for index in range(2):
        lines = [env.line(index, 80, 800 + k) for k in range(3)]
        env.preload(lines)
        since = env.sched.now()

        # Two fills take ways 0 and 1 for 400 cycles of memory latency
        reads = []
        for filler, line in zip(fillers, lines):
            reads.append(filler.op_load(line))
            await arrived(env, filler.hart, flits.RD_SHARED, line)
            await env.sched.cycles(10)
        stash_since = env.sched.now()
        stash = producer.op_stash(lines[2], target.hart)
        await arrived(env, producer.hart, flits.STASH, lines[2])
        await held(env, stash, 150, "the Stash completed while both ways of the target's mask were filling")
        check(not any(read.done.is_set() for read in reads), "a fill finished too early for this test")
        check(log.pull_count(producer.hart, stash_since) == 0, "the Stash sent DataPull before it had a way")
        await env.done(reads + [stash])
        await env.drain()

        # Exactly one of the two fills lost its way to the stash
        check(stash.finished > min(read.finished for read in reads),
              "the Stash completed before any fill of its ways")
        lost = [filler.hart for filler, line in zip(fillers, lines[:2]) if filler.state(line) == I]
        env.log.info(f"stash took the way of hart {lost}")
        check(len(lost) == 1, f"the Stash evicted {len(lost)} of the two lines in the target's ways, expected 1")
        check(log.read_count(lines[2], since) == 0, "the Stash read memory")
        await env.done(harts[6].op_load(lines[2]))


@stash_test(87, memory=MemoryConfig(rd_lat=400, wr_lat=72, backpressure="reorder"))
async def test_stash_relocation_ways_busy(env, states, harts, log):
    """A stash hit outside the target's mask waits while the target's ways are filling, then moves"""
    fillers, producer, target, outside = harts[1:3], harts[3], harts[4], harts[5]
    await set_masks(env, fillers + [target], 0x0003)
    await set_masks(env, [outside], 0x0004)
    target.config.stash_accept = 0.0
    for index in range(2):
        lines = [env.line(index, 85, 850 + k) for k in range(5)]
        env.preload(lines)
        x, w = lines[3], lines[4]

        # X sits in way 2, outside the target's mask, and two fills take ways 0 and 1
        await env.done(outside.op_load(x))
        since = env.sched.now()
        reads = []
        for filler, line in zip(fillers, lines):
            reads.append(filler.op_load(line))
            await arrived(env, filler.hart, flits.RD_SHARED, line)
            await env.sched.cycles(10)
        stash_since = env.sched.now()
        stash = producer.op_stash(x, target.hart)
        await arrived(env, producer.hart, flits.STASH, x)
        await held(env, stash, 150, "the Stash completed while both ways of the target's mask were filling")
        quiet = log.pull_count(producer.hart, stash_since) + log.snoop_count(outside.hart, x, since=stash_since)
        check(quiet == 0, "the Stash sent DataPull or snoops before it had a way")
        await env.done(reads + [stash])
        await env.drain()
        lost = [filler.hart for filler, line in zip(fillers, lines[:2]) if filler.state(line) == I]
        check(len(lost) == 1, f"the relocation evicted {len(lost)} of the two lines in the target's ways")

        # Way 2 was left free, so a fill of it writes nothing
        await env.done(outside.op_load(w))
        await env.drain()
        check(log.write_count(x, since) == 0, "the stashed line stayed in way 2, outside the target's mask")
        await env.done(harts[6].op_load(x))


@stash_test(76)
async def test_stash_dirty_victim(env, states, harts, log):
    """A stash miss evicts a dirty line from the target's only way, which is written to memory"""
    await set_masks(env, harts, 0x0001)
    producer, target, reader = harts[3], harts[4], harts[6]
    for index, (state, row) in enumerate((("M{}", "M"), ("E{B}dirty", "E{B}"), ("O{X}", "O{X}"))):
        victim = env.line(index % 2, 90 + index, 900 + index)
        line = env.line(index % 2, 90 + index, 950 + index)
        env.preload([victim, line])
        await states.make(victim, state, harts)
        since = env.sched.now()
        before = covered(env, "eviction", row)
        await env.done(producer.op_stash(line, target.hart))
        await env.drain()
        check(covered(env, "eviction", row) > before, f"the Stash did not evict the {state} line")
        check(log.write_count(victim, since) == 1, f"the {state} victim was not written to memory once")
        check(log.write_count(line, since) == 0, "the stashed line was written to memory")
        await env.done(reader.op_load(victim))
        await env.done(reader.op_load(line))


@stash_test(77)
async def test_stash_to_self(env, states, harts, log):
    """A producer stashes to itself, with the offer ahead of its Comp and behind it"""
    producer = harts[0]
    producer.config.stash_accept = 1.0
    index = 0
    for state in ("I", "E{B}dirty", "S{X}"):
        for order in ("offer first", "Comp first"):
            line = env.line(index % 2, 100 + index, 1000 + index)
            index += 1
            await states.make(line, state, harts)
            env.log.info(f"{state}, {order}: line {line:#x}")
            if order == "offer first":
                # With its own Stash still open the producer must decline
                comp = park(env, "Comp to the producer", RSPO, (flits.COMP,), dst=producer.hart)
                stash = producer.op_stash(line, producer.hart)
                declined = covered(env, "StashOffer", "declined")
                await env.wait_for(lambda: covered(env, "StashOffer", "declined") > declined)
                comp.release()
                await env.done(stash)
                await env.drain()
                await states.expect(line, "M", set())
                check(producer.state(line) == I, "the producer kept a copy after declining")
            else:
                offer = park(env, "offer to the producer", SNP, (flits.SNP_STASH_OFFER,), dst=producer.hart)
                stash = producer.op_stash(line, producer.hart)
                await env.done(stash)
                await offer.wait_parked(1)
                offer.release()
                await env.drain()
                await states.expect(line, "O", {producer.hart})
                check(producer.state(line) == S, "the producer did not take its own stashed line in S")
            await env.done(harts[6].op_load(line))


@stash_test(78)
async def test_stash_hit_in_mask(env, states, harts, log):
    """A stash hit in a way of the target's mask is written in place"""
    way0, target, way1, other0, producer = harts[0], harts[1], harts[2], harts[5], harts[3]
    await set_masks(env, [way0, other0], 0x0001)
    await set_masks(env, [target], 0x0003)
    await set_masks(env, [way1], 0x0002)
    target.config.stash_accept = 0.0
    for index in range(2):
        x, z, w = (env.line(index, 110, 1100 + k) for k in range(3))
        env.preload([x, z, w])
        await env.done(way0.op_load(x))
        since = env.sched.now()
        await env.done(producer.op_stash(x, target.hart))
        await env.drain()

        # Way 1 is still free, and way 0 still holds X
        await env.done(way1.op_load(z))
        await env.drain()
        check(log.write_count(x, since) == 0, "a fill of the free way 1 evicted the stashed line")
        await env.done(other0.op_load(w))
        await env.drain()
        check(log.write_count(x, since) == 1, "a fill of way 0 did not evict the stashed line")
        await env.done(harts[6].op_load(x))


@stash_test(79)
async def test_stash_hit_relocation(env, states, harts, log):
    """A stash hit outside the target's mask moves the line into the mask and frees its old way"""
    way0, target, way1, other0, producer = harts[0], harts[1], harts[2], harts[5], harts[3]
    await set_masks(env, [way0, other0], 0x0001)
    await set_masks(env, [target, way1], 0x0002)
    target.config.stash_accept = 0.0
    for index, occupied in enumerate((False, True, False, True)):
        slice_index = index % 2
        x, z, w, v = (env.line(slice_index, 120 + index, 1200 + k) for k in range(4))
        env.preload([x, z, w, v])
        if occupied:
            # A dirty line waits in way 1 for the relocation to evict it
            await env.done(way1.op_store(v))
            await env.done(way1.op_evict(v))
        await env.done(way0.op_load(x))
        since = env.sched.now()
        await env.done(producer.op_stash(x, target.hart))
        await env.drain()
        check(log.write_count(v, since) == (1 if occupied else 0),
              "the relocation did not evict the dirty line of way 1" if occupied else "a line was written")

        # Way 0 was left free, and X now sits in way 1
        await env.done(other0.op_load(w))
        await env.drain()
        check(log.write_count(x, since) == 0, "the stashed line stayed in way 0, outside the target's mask")
        await env.done(way1.op_load(z))
        await env.drain()
        check(log.write_count(x, since) == 1, "a fill of way 1 did not evict the relocated line")
        await env.done(harts[6].op_load(x))


@stash_test(88)
async def test_stash_rrpv(env, states, harts, log):
    """A stashed line gets RRPV 0, so the next miss of its set evicts an older fill instead"""
    target, filler, misser, producer = harts[1], harts[2], harts[5], harts[3]
    await set_masks(env, [target, filler, misser], 0x0003)
    target.config.stash_accept = 0.0
    for index, placement in enumerate(("miss", "hit in place", "miss", "hit in place")):
        x, a, b = (env.line(index % 2, 230 + index, 2300 + k) for k in range(3))
        env.preload([x, a, b])

        # X ends in way 0 with RRPV 0 and A in way 1 with RRPV 2
        if placement == "miss":
            await env.done(producer.op_stash(x, target.hart))
            await env.done(filler.op_load(a))
        else:
            await env.done(filler.op_load(x))
            await env.done(filler.op_load(a))
            await env.done(producer.op_stash(x, target.hart))
        await env.drain()
        since = env.sched.now()

        # Aging raises X to 1 and A to 3, so the miss evicts A
        await env.done(misser.op_load(b))
        await env.drain()
        check(filler.state(a) == I, f"the miss after a stash ({placement}) did not evict the older fill")
        check(log.write_count(x, since) == 0, f"the miss after a stash ({placement}) evicted the stashed line")


@stash_test(80, memory=MemoryConfig(rd_lat=72, wr_lat=400, backpressure="reorder"))
async def test_stash_pending_write(env, states, harts, log):
    """A stash of a line whose dirty eviction is in the writeback buffer and waits for its response"""
    owner, filler, producer, target, reader, way1 = harts[0], harts[5], harts[3], harts[4], harts[6], harts[7]
    await set_masks(env, [owner, filler], 0x0001)
    await set_masks(env, [target, way1], 0x0002)
    for index, accept in enumerate((1.0, 0.0, 1.0, 0.0)):
        target.config.stash_accept = accept
        x, y, z = (env.line(index % 2, 130 + index, 1300 + k) for k in range(3))
        env.preload([x, y, z])

        # X is evicted dirty and its write waits 400 cycles for a response
        await env.done(owner.op_store(x))
        await env.done(owner.op_evict(x))
        since = env.sched.now()
        await env.done(filler.op_load(y))
        await env.wait_for(lambda: log.write_count(x, since) == 1)
        await env.done(producer.op_stash(x, target.hart))
        check(log.read_count(x, since) == 0, "the Stash read memory")

        # The stashed data is read back, evicted again behind the first write, and read again
        if index >= 2:
            await env.done(reader.op_load(x))
        await env.done(way1.op_load(z))
        await env.wait_for(lambda: log.write_count(x, since) == 2, limit=3000)
        await env.done(reader.op_load(x))
        await env.drain()


@stash_test(81)
async def test_stash_quota(env, states, harts, log):
    """A Stash counts against the producer's partition, not the target's"""
    producer, target, holder = harts[3], harts[4], harts[5]
    await env.apb.set_partition(producer.hart, 1)
    await env.apb.set_partition(target.hart, 2)
    await env.apb.set_quota(1, 1)
    await env.apb.set_quota(2, 1)
    for index, busy in enumerate((target, producer)):
        held_line = env.line(0, 140 + index, 1400)
        line = env.line(0, 140 + index, 1401)
        env.preload([held_line, line])
        refused = covered(env, "RetryAck", "Stash")

        # A read whose CompAck waits holds the only tracker of one partition
        ack = park(env, "held CompAck", RSPI, (flits.COMP_ACK,), src=busy.hart)
        await env.done(busy.op_load(held_line))
        await ack.wait_parked(1)
        stash = producer.op_stash(line, target.hart)
        if busy is target:
            await env.done(stash)
            ack.release()
            check(covered(env, "RetryAck", "Stash") == refused or not env.quota_en,
                  "the Stash was refused for the target's partition")
        else:
            await held(env, stash, 200, "the Stash completed while its partition was at its quota")
            if env.quota_en:
                need(env, ("RetryAck", "Stash"), "the refusal of the Stash", refused + 1)
            ack.release()
            await env.done(stash)
        await env.drain()


@stash_test(82)
async def test_mc_stash_answer_and_data(env, states, harts, log):
    """The producer's snoop answer and its WriteData cross, each arriving last"""
    producer, target = harts[0], harts[4]
    for index, last in enumerate(("answer", "data", "answer", "data")):
        line = env.line(index % 2, 150 + index, 1500 + index)
        await states.make(line, "E{B}dirty", harts)
        if last == "answer":
            gate = park(env, "producer's snoop answer", RSPI, (flits.SNP_RESP,), src=producer.hart)
        else:
            gate = park(env, "producer's WriteData", DATI, (flits.WRITE_DATA,), src=producer.hart)
        stash = producer.op_stash(line, target.hart)
        await gate.wait_parked(1)
        await held(env, stash, 150, f"the stash got its Comp before the producer's {last} arrived")
        gate.release()
        await env.done(stash)
        await env.drain()
        await states.expect(line, "O", {target.hart})


@stash_test(83)
async def test_mc_stash_offer_to_busy_target(env, states, harts, log):
    """The target's own request waits behind the stash, so the target declines and is served after it"""
    producer, target = harts[3], harts[4]
    target.config.stash_accept = 1.0
    requests = ((flits.RD_SHARED, target.op_load, "O", S), (flits.RD_UNIQUE, target.op_read_unique, "E", E))
    for index, (op, request, home, private) in enumerate(requests):
        line = env.line(index % 2, 160 + index, 1600 + index)
        await states.make(line, "E{B}dirty", harts)
        offer = park(env, "offer to the target", SNP, (flits.SNP_STASH_OFFER,), dst=target.hart)
        stash = producer.op_stash(line, target.hart)
        await offer.wait_parked(1)
        read = request(line)
        await arrived(env, target.hart, op, line)
        declined = covered(env, "StashOffer", "declined")
        offer.release()
        await env.done([stash, read])
        await env.drain()
        check(covered(env, "StashOffer", "declined") > declined, "the busy target did not decline")
        check(read.grant == (flits.GRANT_S if op == flits.RD_SHARED else flits.GRANT_M),
              f"the target's read after the declined stash got grant {read.grant}")
        await states.expect(line, home, {target.hart})
        check(target.state(line) in (private, M), "the target's read left it without its copy")


@stash_test(84)
async def test_mc_stash_writeback_cross(env, states, harts, log):
    """The owner's WriteBack crosses the stash's SnpMakeInvalid in both orders, and memory is not written"""
    owner, producer, target = harts[0], harts[3], harts[4]
    for index, first in enumerate(("stash", "writeback", "stash", "writeback")):
        line = env.line(index % 2, 170 + index, 1700 + index)
        await states.make(line, "E{B}dirty", harts)
        since = env.sched.now()
        if first == "stash":
            gate = park(env, "owner's WriteBack", REQ, (flits.WRITE_BACK,), src=owner.hart)
            writeback = owner.op_evict(line)
            await gate.wait_parked(1)
            await env.done(producer.op_stash(line, target.hart))
            gate.release()
            await env.done(writeback)
            need(env, ("WriteBack", "O{X}", "stale"), "the WriteBack judged stale after the stash")
        else:
            await env.done(owner.op_evict(line))
            await env.done(producer.op_stash(line, target.hart))
        await env.drain()
        check(log.write_count(line, since) == 0, f"memory was written for line {line:#x}")
        await states.expect(line, "O", {target.hart})


@stash_test(85)
async def test_mc_stash_evict_clean_cross(env, states, harts, log):
    """The target's EvictClean of the line meets the stash in both orders"""
    target, producer = harts[0], harts[3]
    target.config.stash_accept = 1.0
    for index, first in enumerate(("stash", "evict", "stash", "evict")):
        line = env.line(index % 2, 180 + index, 1800 + index)
        await states.make(line, "S{X}", harts)
        if first == "stash":
            gate = park(env, "target's EvictClean", REQ, (flits.EVICT_CLEAN,), src=target.hart)
            evict = target.op_evict(line)
            await gate.wait_parked(1)
            await env.done(producer.op_stash(line, target.hart))
            await env.sched.cycles(100)
            gate.release()
            await env.done(evict)
            await env.drain()
            # The target declined with its EvictClean open, so nothing lists it
            await states.expect(line, "M", set())
        else:
            await env.done(target.op_evict(line))
            await env.done(producer.op_stash(line, target.hart))
            await env.drain()
            await states.expect(line, "O", {target.hart})
            check(target.state(line) == S, "the target did not take the stashed line after its EvictClean")
    need(env, ("EvictClean", "M", "stale"), "the EvictClean judged stale after the stash")


@stash_test(86)
async def test_mc_stash_victim_request(env, states, harts, log):
    """A request for the stash's victim waits for its back-invalidation, then misses"""
    await set_masks(env, harts, 0x0001)
    owner, producer, target, reader = harts[0], harts[3], harts[4], harts[6]
    for index in range(2):
        victim = env.line(index, 190, 1900)
        line = env.line(index, 190, 1901)
        env.preload([victim, line])
        await states.make(victim, "E{B}dirty", harts)
        since = env.sched.now()

        # The owner's answer to the back-invalidation is held while the reader asks for the victim
        answer = park(env, "owner's dirty answer", DATI, (flits.SNP_RESP_DATA,), src=owner.hart)
        stash = producer.op_stash(line, target.hart)
        await answer.wait_parked(2)
        read = reader.op_load(victim)
        await arrived(env, reader.hart, flits.RD_SHARED, victim)
        await held(env, read, 150, "the read of the victim completed before its back-invalidation")
        answer.release()
        await env.done([stash, read])
        await env.drain()
        check(owner.state(victim) == I, "the victim's owner kept its copy")
        check(log.write_count(victim, since) >= 1, "the dirty victim was not written to memory")



async def place(env, placers, lines, hold):
    """Fill each line dirty from a placer with a one-way mask, keeping the fills open when hold is set"""
    gates = []
    for placer, line in zip(placers, lines):
        if hold:
            gate = park(env, f"CompAck of hart {placer.hart}", RSPI, (flits.COMP_ACK,), src=placer.hart)
            placer.op_read_unique(line, store=True)
            await gate.wait_parked(1)
            gates.append(gate)
        else:
            await env.done(placer.op_read_unique(line, store=True))
    return gates


async def stash_ring(env, states, harts, log, placers, producers, targets, base):
    """Each line's Stash targets the one-way mask of the next line's way, so the Stashes wait on each other"""
    count = len(placers)
    reader = harts[2]
    for index, order in enumerate(("fills open", "together", "fills open", "together")):
        slice_index = index % 2
        lines = [env.line(slice_index, base + index, base * 10 + index * 8 + k) for k in range(count)]
        env.preload(lines)
        env.log.info(f"{order}: lines " + ", ".join(f"{line:#x}" for line in lines))

        # Queue every Stash behind the open fill of its line, or send them all in one cycle
        gates = await place(env, placers, lines, order == "fills open")
        since = env.sched.now()
        stashes = [producer.op_stash(line, target.hart) for producer, line, target in zip(producers, lines, targets)]
        for producer, line in zip(producers, lines):
            await arrived(env, producer.hart, flits.STASH, line)
        if gates:
            await env.sched.cycles(100)
            check(not any(stash.done.is_set() for stash in stashes), "a Stash completed while its line was filling")
            quiet = sum(log.pull_count(producer.hart, since) for producer in producers) + \
                sum(log.snoop_count(placer.hart, line, since=since) for placer, line in zip(placers, lines))
            check(quiet == 0, "a Stash sent DataPull or snoops while it waited behind a fill")
        for gate in gates:
            gate.release()

        # Check that every Stash ended and that one to count - 1 waiting lines were evicted
        await env.done(stashes)
        await env.drain()
        for line, target in zip(lines, targets):
            await states.expect(line, "O", {target.hart})
        written = [f"{line:#x}" for line in lines if log.write_count(line, since)]
        env.log.info(f"{order}: old copies written to memory: {', '.join(written) or 'none'}")
        check(1 <= len(written) <= count - 1,
              f"{len(written)} of {count} lines were evicted while their Stashes waited, expected 1 to {count - 1}")
        for line in lines:
            await env.done(reader.op_load(line))
        await env.drain()


@stash_test(RELOCATION_SEEDS["swap"])
async def test_stash_relocation_swap(env, states, harts, log):
    """Two Stashes in one set, each targeting the one way that holds the other's line"""
    placers, producers, targets = harts[0:2], (harts[3], harts[6]), (harts[4], harts[5])
    await set_masks(env, [placers[0], targets[1]], 0x0001)
    await set_masks(env, [placers[1], targets[0]], 0x0002)
    await stash_ring(env, states, harts, log, placers, producers, targets, 240)


@stash_test(RELOCATION_SEEDS["chain"])
async def test_stash_relocation_chain(env, states, harts, log):
    """Three Stashes in one set whose one-way target masks form a cycle over the ways of their lines"""
    placers, producers, targets = (harts[0], harts[1], harts[7]), (harts[3], harts[4], harts[5]), \
        (harts[4], harts[5], harts[6])
    for placer, target, way in zip(placers, targets, range(3)):
        await set_masks(env, [placer], 1 << way)
        await set_masks(env, [target], 1 << ((way + 1) % 3))
    await stash_ring(env, states, harts, log, placers, producers, targets, 250)


@stash_test(RELOCATION_SEEDS["miss"])
async def test_stash_relocation_miss(env, states, harts, log):
    """A relocating Stash waits for its target's way while a miss may use only the way of the Stash's line"""
    owner, filler, producer, target, misser, reader = harts[0], harts[1], harts[3], harts[4], harts[5], harts[2]
    await set_masks(env, [owner, misser], 0x0001)
    await set_masks(env, [filler, target], 0x0002)
    for index, order in enumerate(("miss first", "release first", "miss first", "release first")):
        slice_index = index % 2
        x, y, w = (env.line(slice_index, 204 + index, 2040 + index * 4 + k) for k in range(3))
        env.preload([x, y, w])
        env.log.info(f"{order}: X {x:#x} in way 0, Y {y:#x} filling way 1, miss of W {w:#x}")

        # X sits dirty in way 0, and the fill of Y holds way 1 while the Stash of X arrives
        await place(env, [owner], [x], False)
        gates = await place(env, [filler], [y], True)
        since = env.sched.now()
        stash = producer.op_stash(x, target.hart)
        await arrived(env, producer.hart, flits.STASH, x)
        await held(env, stash, 100, "the Stash completed while the only way of its target's mask was filling")
        check(log.pull_count(producer.hart, since) == 0, "the Stash sent DataPull before it had a way")

        # Send the miss of W while the Stash waits, or once the Stash has its way
        if order == "miss first":
            miss = misser.op_load(w)
            await env.done(miss)
            check(not stash.done.is_set(), "the Stash completed while the fill of Y was open")
            gates[0].release()
        else:
            gates[0].release()
            await env.wait_for(lambda: log.pull_count(producer.hart, since) > 0)
            miss = misser.op_load(w)
        await env.done([stash, miss])
        await env.drain()

        # The miss evicts X only while the Stash waits, and Y always leaves way 1
        await states.expect(x, "O", {target.hart})
        check(misser.state(w) != I, "the miss of W left its hart without the line")
        check(filler.state(y) == I, "the Stash of X did not evict Y from way 1")
        check(log.write_count(y, since) == 1, "the dirty line Y was not written to memory once")
        expected = 1 if order == "miss first" else 0
        check(log.write_count(x, since) == expected,
              f"X was written {log.write_count(x, since)} times in the {order} case, expected {expected}")
        await env.done(reader.op_load(x))
        await env.done(reader.op_load(y))
        await env.drain()


class InboundLog(Listener):
    """Cycles at which the slice took each WriteData flit, by hart"""

    def __init__(self, env):
        self.write_data = collections.defaultdict(list)
        env.mesh.listeners.append(self)

    def on_slice_in(self, slice_index, msg):
        if msg.ch == DATI and msg.op == flits.WRITE_DATA:
            self.write_data[msg.hart].append(msg.cycle)


def memory_value(env, line):
    data = env.memories[env.amap.slice_of(line)].ram.read(line * LINE_BYTES, LINE_BYTES)
    return int.from_bytes(data, "little")


@stash_test(VICTIM_SEEDS["readout_held"], hart_delay=(0, 0))
async def test_stash_victim_readout_held(env, states, harts, log):
    """A Stash evicts a dirty M{} victim whose read-out waits behind hit reads held by DAT out credits"""
    placer, filler, producer, target = harts[0], harts[1], harts[3], harts[4]
    readers = (harts[5], harts[6])
    await set_masks(env, [placer, target], 0x0001)
    inbound = InboundLog(env)
    for index in range(2):
        slice_index = index
        set_index = 100 + index
        victim = env.line(slice_index, set_index, 1000 + index)
        line = env.line(slice_index, set_index, 1010 + index)
        hits = [env.line(slice_index, 110 + k, 1100 + 20 * index + k) for k in range(CREDIT_READS + WAITING_READS)]
        env.preload([victim, line] + hits)

        # Put dirty data in way 0 of the Stash's set and the hit lines in other sets
        await states.make(victim, "M{}", [placer, filler])
        dirty = env.model.value_of(victim)
        for hit in hits:
            await states.make(hit, "M{}", [filler, placer])
        await env.drain()
        env.log.info(f"round {index}: victim {victim:#x} M{{}} with data {dirty & 0xFFFF_FFFF:#010x}.., "
                     f"stashed line {line:#x}, {len(hits)} hit reads in slice {slice_index}")

        # Hold the DAT out credits and send the hit reads, of which the last ones wait for credits
        hold = env.mesh.hold_credits(slice_index, flits.DATO)
        since = env.sched.now()
        reads = [readers[k % 2].op_load(hit) for k, hit in enumerate(hits)]
        await env.wait_for(lambda: hold.at_slice == 0, limit=2000)
        await env.sched.cycles(30)
        waiting = sum(1 for read in reads if not read.done.is_set())
        env.log.info(f"round {index}: DAT out credits used up at cycle {env.sched.now()}, {waiting} reads waiting")
        check(waiting >= 2, f"only {waiting} hit reads wait for DAT out credits, expected at least 2")

        # Send the Stash, whose producer answers DataPull at once
        stash_at = env.sched.now()
        stash = producer.op_stash(line, target.hart)
        await arrived(env, producer.hart, flits.STASH, line)
        await env.sched.cycles(CREDIT_HOLD)
        pulls = [cycle for cycle in log.pulls.get(producer.hart, ()) if cycle >= stash_at]
        taken = [cycle for cycle in inbound.write_data.get(producer.hart, ()) if cycle >= stash_at]
        victim_writes = [cycle for cycle in log.writes.get(victim, ()) if cycle >= since]
        release_at = env.sched.now()
        env.log.info(f"round {index}: before the release at cycle {release_at}: DataPull at {pulls}, WriteData "
                     f"taken at {taken}, victim AW at {victim_writes}")
        if taken and not victim_writes:
            env.log.info(f"round {index}: the Stash's WriteData reached the slice while the victim's read-out waited")
        hold.release()
        await env.done(reads + [stash])
        await env.drain()

        # Check the victim's memory write, the stashed line and every hit read
        check(log.write_count(victim, since) == 1, f"the victim was written {log.write_count(victim, since)} times")
        check(memory_value(env, victim) == dirty,
              f"memory holds {memory_value(env, victim):#x} for the victim, expected its dirty data {dirty:#x}")
        check(log.write_count(line, since) == 0, "the stashed line was written to memory")
        check(not any(read.err for read in reads), "a hit read got the error flag")
        await states.expect(line, "O", {target.hart})
        await env.done(readers[0].op_load(victim))
        await env.done(readers[1].op_load(line))
        await env.drain()


@cocotb.test()
@cocotb.parametrize(stray=("accept", "decline"))
async def test_unawaited_stash_answer(dut, stray):
    """A StashAccept or StashDecline from a hart that was not offered the line leaves the offer to its target"""
    config = directed_config(UNAWAITED_SEEDS["stash_answer"], harts=(12, 19, 30, 31))
    env = await start(dut, f"unawaited_stash_{stray}", config)
    if not env.stash_en:
        await env.finish()
        return
    producer, forger, target, reader = (env.harts[hart] for hart in (12, 19, 30, 31))
    slice_index = 0
    line = env.line(slice_index, 78, 7801)
    env.preload([line])
    out = SliceOut(env, line, [target.hart])

    # Hold the target's answer, which goes the other way from the forged one
    target.config.stash_accept = 1.0 if stray == "decline" else 0.0
    answer_gate = env.mesh.hold(lambda kind, msg, src, dst: kind == RSPI and src == target.hart and
                                msg.op in ANSWERS, f"answers of hart {target.hart}")
    stash = producer.op_stash(line, target.hart)
    await answer_gate.wait_parked(1)
    await env.done(stash)
    trk = env.model.txns[(slice_index, producer.hart, stash.txn)].trk
    forged = flits.STASH_ACCEPT if stray == "accept" else flits.STASH_DECLINE
    send_unawaited(env, forger.hart, forged, slice_index, trk)
    await env.sched.cycles(ANSWER_HOLD)
    sent = out.of(DATO, target.hart)
    check(not sent, f"the slice sent {sent[:1]} to hart {target.hart} before it answered the offer of tracker "
                    f"{trk}")
    env.raise_errors()

    # Let the target's own answer decide the offer
    env.log.info(f"releasing the {'StashDecline' if stray == 'accept' else 'StashAccept'} of hart {target.hart}")
    answer_gate.release()
    if stray == "accept":
        await States(env).expect(line, M, set())
        check(not out.of(DATO, target.hart), f"hart {target.hart} declined the offer but got CompData")
        check(target.state(line) == I, f"hart {target.hart} declined the offer but holds {target.state(line)}")
    else:
        released = env.sched.now()
        while target.state(line) == I:
            check(env.sched.now() - released < ANSWER_HOLD, f"hart {target.hart} accepted the offer of tracker "
                                                             f"{trk} but got no line within {ANSWER_HOLD} cycles")
            env.raise_errors()
            await env.sched.cycles(4)
        check(target.data.get(line) == stash.value, f"hart {target.hart} got other data than the stashed line")
        await env.drain()
    target.config.stash_accept = 1.0
    await env.done(reader.op_load(line))
    check(reader.data.get(line) == stash.value, f"hart {reader.hart} read other data than the stashed line")
    await expect_empty_log(env, slice_index)
    await env.finish()
