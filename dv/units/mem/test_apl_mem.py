# Memory port unit tests

import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge, SimTimeoutError, with_timeout

from mem_env import CLOCK_NS, P, Knobs, MemEnv, Traffic, pack_mjob
from mem_model import AXI_RESP_DECERR, AXI_RESP_OKAY, AXI_RESP_SLVERR, NUM_POISON, NUM_PWT, NUM_WBB

# Fixed seeds of the random streams
RANDOM_SEEDS = (11, 29, 47)

# Cycles allowed for one step of a directed test that has nothing held back
STEP_CYCLES = 500

# Reads, writes, flushes and lookups per cycle in the random streams
STREAM_RATES = {
    "read": 0.25,
    "write": 0.2,
    "flush": 0.04,
    "lookup": 0.3,
    "cancel": 0.05,
    "poison": 0.03,
}


async def start_env(dut, seed, knobs=None):
    env = MemEnv(dut, seed, knobs)
    await env.start()
    return env


async def reuse_entry(env, write, limit=3 * NUM_WBB):
    """Write new lines until the entry holding a write is claimed again"""
    for _ in range(limit):
        if env.model.entries.get(write.entry) is not write:
            return
        (line,) = env.new_lines(1)
        await env.write_line(line)
    raise AssertionError(f"entry {write.entry} was not claimed again after {limit} writes")


async def wait_write_data_taken(env, write):
    await env.until(lambda: write.w_done_cycle is not None, 500, f"write data of {write} accepted")


@cocotb.test()
async def test_read_out_of_order(dut):
    """Many reads in flight, answered out of order and interleaved across IDs"""
    env = await start_env(dut, 3, Knobs(r_latency=(4, 60), fill_ready=0.7, arready=0.8))

    async def body():
        lines = env.new_lines(160)
        for round_index in range(4):
            jobs = [cocotb.start_soon(env.read(line)) for line in lines[round_index * 40 : (round_index + 1) * 40]]
            for job in jobs:
                await job
            env.log.info("round %d done, %d beats interleaved, %d reads reordered", round_index,
                         env.shim.interleaved, env.shim.reordered)
        await env.settle()
        assert env.shim.interleaved > 0, "no R beats were interleaved"
        assert env.shim.reordered > 0, "no reads completed out of order"
        assert env.model.stats["axi_reads"] == 160

    await env.run(body(), 20000)


@cocotb.test()
async def test_read_waits_for_b(dut):
    """A read of a line held only in the pending-write table waits for the write response"""
    env = await start_env(dut, 5)

    async def body():
        (line,) = env.new_lines(1)
        env.shim.hold_lines.add(line)
        write = await env.write_line(line)
        await wait_write_data_taken(env, write)
        await reuse_entry(env, write)
        env.log.info("entry %d reused while the response for line %#x is held", write.entry, line)

        assert await env.lookup(line) == 1, "a line with a pending write must hit the lookup"
        read = cocotb.start_soon(env.read(line))
        await env.cycles(80)
        assert write.b_cycle is None
        held = list(env.model.held.values())
        assert len(held) == 1 and not env.model.reads, "the read was not told to wait for the write"
        assert held[0].ar_cycle is None, "the read was issued before the write response"

        env.shim.hold_lines.clear()
        job = await read
        assert job.path == "ar" and job.ar_cycle > write.b_cycle
        env.log.info("read issued %d cycles after the response", job.ar_cycle - write.b_cycle)
        await env.settle()

    await env.run(body(), 6000)


@cocotb.test()
async def test_write_after_write(dut):
    """A second write of a line waits for the first one's response before its address"""
    env = await start_env(dut, 7)

    async def body():
        (line,) = env.new_lines(1)
        first_data = env.random_line()
        second_data = env.random_line()
        env.shim.hold_lines.add(line)
        first = await env.write_line(line, first_data)
        second = await env.write_line(line, second_data)
        await env.cycles(80)
        assert first.aw_cycle is not None and first.b_cycle is None
        assert second.aw_cycle is None, "second write issued while the first one's response is held"

        # The newest entry forwards the second value meanwhile
        job = await env.read(line)
        assert job.path == "fwd"

        env.shim.hold_lines.clear()
        await env.wait_b(second)
        assert second.aw_cycle > first.b_cycle
        assert env.shim.line_beats(line) == second_data, "memory does not hold the newest write"

        # Once the entry is gone, memory returns the second value
        await reuse_entry(env, second)
        job = await env.read(line)
        assert job.path == "ar"
        await env.settle()

    await env.run(body(), 8000)


@cocotb.test()
async def test_forward_held(dut):
    """Reads are filled from the buffer while the write is in progress and after it ends"""
    env = await start_env(dut, 13, Knobs(b_latency=(60, 80), awready=0.5, wready=0.5))

    async def body():
        lines = env.new_lines(3)

        # Data still being written out
        write = await env.write_line(lines[0])
        job = await env.read(lines[0])
        assert job.path == "fwd" and job.ar_cycle is None
        env.log.info("forwarded while the write was at %s", "W" if write.w_done_cycle is None else "B")

        # Write finished, entry not reused
        write = await env.write_line(lines[1])
        await env.wait_b(write)
        job = await env.read(lines[1])
        assert job.path == "fwd", "a line still in the buffer must not be read from memory"

        # Poisoned data is forwarded with the error flag
        write = await env.write_line(lines[2], poison=(False, True))
        job = await env.read(lines[2])
        assert job.path == "fwd"
        await env.settle()

    await env.run(body(), 6000)


@cocotb.test()
async def test_poison_table(dut):
    """Poisoned lines enter the table, fail later reads, fill it, and leave it by line or by index"""
    env = await start_env(dut, 19, Knobs(b_latency=(10, 30)))

    async def body():
        lines = env.new_lines(NUM_POISON + 3)
        stats = env.model.stats

        # A poisoned line fails a forwarded read, and a read from memory once its entry is reused
        write = await env.write_line(lines[0], poison=(True, True))
        job = await env.read(lines[0])
        assert job.path == "fwd", "the first read of a poisoned line must come from the buffer"
        await reuse_entry(env, write)
        job = await env.read(lines[0])
        assert job.path == "ar" and job.poisoned, "a read from memory of a poisoned line must fail"

        # Fill the table, then overflow it
        for line in lines[1 : NUM_POISON + 1]:
            await env.write_line(line, poison=(False, True))
        await env.settle()
        assert stats["poison_entries"] == NUM_POISON, f"{stats['poison_entries']} entries made"
        assert stats["poison_full"] == 1, "the ninth poisoned line was not reported as a full table"

        # A Stash or MakeInvalid removes its line, and the read from memory then succeeds
        await env.kill_poison(lines[0])
        job = await env.read(lines[0])
        assert job.path == "ar" and not job.poisoned
        assert not env.model.poison_valid(env.cycle, lines[0])

        # Software frees an entry by index, and a poisoned line can take it again
        await env.clear_poison(3)
        assert env.model.poison_table(env.cycle)[3] is None
        await env.write_line(lines[NUM_POISON + 1], poison=(True, False))
        await env.settle()
        assert env.model.poison_table(env.cycle)[0] == lines[NUM_POISON + 1]
        assert stats["poison_reports"] == NUM_POISON + 2, f"{stats['poison_reports']} reports seen"
        env.log.info("poisoned reads %d, entries %d, full %d, kills %d, clears %d", stats["poisoned_reads"],
                     stats["poison_entries"], stats["poison_full"], stats["poison_kills"], stats["poison_clears"])

    await env.run(body(), 20000)


@cocotb.test()
async def test_forward_after_reuse(dut):
    """After its entry is reused a line is read from memory, after the response"""
    env = await start_env(dut, 17, Knobs(b_latency=(30, 90)))

    async def body():
        lines = env.new_lines(4)
        writes = [await env.write_line(line) for line in lines]
        for write in writes:
            await reuse_entry(env, write)
        for line in lines:
            job = await env.read(line)
            assert job.path == "ar"
        await env.settle()

    await env.run(body(), 12000)


@cocotb.test()
async def test_wbb_stale_entry(dut):
    """An older entry of a line stops forwarding when the line is claimed again"""
    env = await start_env(dut, 19)

    async def body():
        for order in ("newer entry higher", "newer entry lower"):
            await env.reset(3)
            (line,) = env.new_lines(1)
            starters = [await env.claim(dummy) for dummy in env.new_lines(4)]
            first = await env.write_line(line)
            await env.wait_b(first)
            for starter in starters:
                await env.cancel(starter)

            # Hold entries until the offered one lies on the wanted side of the first
            holds = []
            while True:
                await env.cycles(2)
                await ReadOnly()
                offered = int(dut.mem_wbb_free_id_o.value)
                if (offered > first.entry) == (order == "newer entry higher"):
                    break
                if not int(dut.mem_wbb_free_o.value):
                    raise AssertionError("no entry offered while steering the second write")
                (dummy,) = env.new_lines(1)
                holds.append(await env.claim(dummy))
            second = await env.write_line(line)
            for hold in holds:
                await env.cancel(hold)
            env.log.info("%s: first write in entry %d, second in entry %d", order, first.entry, second.entry)
            assert first.entry != second.entry

            # Only the newest entry forwards
            job = await env.read(line)
            assert job.path == "fwd" and job.source is second
            await env.wait_b(second)

            # Reuse the newest entry, then read from memory
            await reuse_entry(env, second)
            env.log.info("%s: entry %d reused, older entry %d %s", order, second.entry, first.entry,
                         "untouched" if env.model.entries.get(first.entry) is first else "reused too")
            assert await env.lookup(line) == 0
            job = await env.read(line)
            assert job.path == "ar", "the stale entry was used"
            await env.settle()

    await env.run(body(), 15000)


@cocotb.test()
async def test_wbb_pinned_source(dut):
    """An entry a read is filled from is pinned, so a claim meanwhile cannot overwrite it"""
    env = await start_env(dut, 23)

    async def body():
        for offset in range(-2, 9):
            await env.reset(3)
            env.knobs.fill_ready = 1.0
            line = env.new_lines(1)[0]
            spares = env.new_lines(3)
            source = await env.write_line(line)
            await env.wait_b(source)
            for spare in spares:
                await env.write_line(spare)

            # Claim and hold entries until the one holding the line is offered
            held = []
            while True:
                await env.cycles(2)
                await ReadOnly()
                if int(dut.mem_wbb_free_id_o.value) == source.entry:
                    break
                if not int(dut.mem_wbb_free_o.value):
                    raise AssertionError("could not make the source entry the offered one")
                (dummy,) = env.new_lines(1)
                held.append(await env.claim(dummy))

            # Stop the fill stream behind forwarded reads of the spare lines, then read the
            # line and claim with fresh data at a chosen distance from the read
            env.knobs.fill_ready = 0.0
            for spare in spares:
                env.push_job(P.MJK_READ, spare)
            start = env.cycle + 8
            (victim,) = env.new_lines(1)
            steps = {}

            def push_read():
                steps["read"] = env.push_job(P.MJK_READ, line)

            def push_claim():
                steps["claim"] = env.push_claim(victim)

            env.at(start, push_read)
            env.at(start + offset, push_claim)
            await env.until(lambda: "claim" in steps and "write" in steps["claim"], 200, "the claim")
            write = steps["claim"]["write"]
            env.push_data(write, env.random_line(), delay=1, gap=1)
            await env.until(lambda: "read" in steps and "accept" in steps["read"], 200, "the read")
            await env.cycles(20)
            env.knobs.fill_ready = 1.0
            job = steps["read"]["model"]
            await env.until(lambda: job.beats == 2, 500, "the fill")
            distance = write.claim_cycle - steps["read"]["accept"]
            env.log.info("claim %+d cycles from the read took entry %d (source entry %d), read path %s",
                         distance, write.entry, source.entry, job.path)

            # A read that found the line forwarding is filled from the buffer
            if distance >= 3:
                assert job.path == "fwd"
            for hold in held:
                env.push_data(hold, env.random_line())
            await env.settle()

    await env.run(body(), 40000)


@cocotb.test()
async def test_flush_wait(dut):
    """A flush wait completes right after the last write of its line is answered, and not before"""
    env = await start_env(dut, 29, Knobs(b_latency=(40, 60)))
    env.model.flush_bound = 12

    async def body():
        line, other = env.new_lines(2)

        # Nothing pending
        job = await env.flush(line)
        env.log.info("flush with nothing pending")

        # Claimed, data still to come
        write = await env.claim(line)
        flush = cocotb.start_soon(env.flush(line))
        await env.cycles(30)
        assert not flush.done(), "flush ended before the claimed entry got its data"
        await env.write_data(write, env.random_line())
        await flush
        env.log.info("flush after a late write, %d cycles after its response", env.cycle - write.b_cycle)

        # Two writes of the line, the second waiting for the first
        first = await env.write_line(line)
        second = await env.write_line(line)
        await env.flush(line)
        assert second.b_cycle is not None and first.b_cycle is not None

        # A pending write of another line does not hold the flush
        env.shim.hold_lines.add(other)
        await env.write_line(other)
        start = env.cycle
        await env.flush(line)
        assert env.cycle - start < 20, "flush waited for a write of another line"
        env.shim.hold_lines.clear()

        # Many flushes at once, on lines with and without writes
        lines = env.new_lines(12)
        for target in lines[:6]:
            await env.write_line(target)
        jobs = [cocotb.start_soon(env.flush(target)) for target in lines]
        for job in jobs:
            await job
        await env.settle()

    await env.run(body(), 8000)


@cocotb.test()
async def test_flush_wait_write_error(dut):
    """A flush wait completes with err when a write it waited for was answered with SLVERR or DECERR"""
    env = await start_env(dut, 67, Knobs(b_latency=(20, 30)))
    forced = env.shim.write_resp
    held = env.shim.hold_lines

    def check(job, what, failing):
        # The model gives the flag; the case must also set up the failure it is meant to show
        assert job.expected_err == failing, f"{what}: the case did not set up the intended failure"
        assert job.err == job.expected_err, f"{what}: flush err {job.err}, model expects {int(job.expected_err)}"
        env.log.info("%s: flush err %d", what, job.err)

    async def flush_at(cycle, line):
        # Present a flush wait from a chosen cycle and return the model's job once it completes
        steps = {}
        env.at(cycle, lambda: steps.update(job=env.push_job(P.MJK_FLUSH_WAIT, line)))
        await env.until(lambda: "job" in steps and "model" in steps["job"], 200, "the flush to be taken")
        job = steps["job"]["model"]
        await env.until(lambda: job.err is not None, 2000, "the flush completion")
        return job

    async def body():
        # Nothing pending
        (line,) = env.new_lines(1)
        check(await env.flush(line), "nothing pending", False)

        # Claimed entry whose data comes after the flush is taken
        (line,) = env.new_lines(1)
        forced[line] = [AXI_RESP_SLVERR]
        write = await env.claim(line)
        flush = cocotb.start_soon(env.flush(line))
        await env.cycles(10)
        await env.write_data(write, env.random_line())
        check(await flush, "claimed entry answered SLVERR", True)

        # Written-out line waiting for its response
        (line,) = env.new_lines(1)
        forced[line] = [AXI_RESP_DECERR]
        held.add(line)
        write = await env.write_line(line)
        await wait_write_data_taken(env, write)
        flush = cocotb.start_soon(env.flush(line))
        await env.cycles(20)
        held.discard(line)
        check(await flush, "pending write answered DECERR", True)

        # Two writes of the line, the second waiting for the first one's response
        for responses in ([AXI_RESP_DECERR, AXI_RESP_OKAY], [AXI_RESP_OKAY, AXI_RESP_SLVERR],
                          [AXI_RESP_OKAY, AXI_RESP_OKAY]):
            (line,) = env.new_lines(1)
            forced[line] = list(responses)
            held.add(line)
            await env.write_line(line)
            await env.write_line(line)
            flush = cocotb.start_soon(env.flush(line))
            await env.cycles(20)
            held.discard(line)
            failing = any(resp != AXI_RESP_OKAY for resp in responses)
            check(await flush, f"two writes answered {responses}", failing)

        # A failed write answered before the flush, and a failed write of another line
        line, other = env.new_lines(2)
        forced[line] = [AXI_RESP_SLVERR]
        forced[other] = [AXI_RESP_SLVERR]
        write = await env.write_line(line)
        await env.wait_b(write)
        held.add(other)
        await env.write_line(other)
        check(await env.flush(line), "failures answered earlier or on another line", False)
        held.discard(other)

        # A cancelled claim gets no response
        (line,) = env.new_lines(1)
        write = await env.claim(line)
        flush = cocotb.start_soon(env.flush(line))
        await env.cycles(4)
        await env.cancel(write)
        check(await flush, "cancelled claim", False)

        # Failing claims of the line made from the cycle the flush is taken on
        waited = {}
        for delay in range(4):
            (line,) = env.new_lines(1)
            forced[line] = [AXI_RESP_SLVERR]
            start = env.cycle + 4
            steps = {}
            env.at(start + delay, lambda line=line, steps=steps: steps.update(claim=env.push_claim(line)))
            flush = cocotb.start_soon(flush_at(start, line))
            await env.until(lambda steps=steps: "claim" in steps and "write" in steps["claim"], 200, "the claim")
            write = steps["claim"]["write"]
            env.push_data(write, env.random_line())
            job = await flush
            await env.wait_b(write)
            distance = write.claim_cycle - job.accept_cycle
            waited[distance] = write in job.waits
            check(job, f"claim {distance} cycles after the flush was taken", waited[distance])
        assert True in waited.values() and False in waited.values(), f"decide window not crossed: {waited}"

        # Flushes taken around a burst of failed responses, which queue behind each other
        # on their way to the error report
        seen = set()
        for offset in range(-2, 14):
            for target in range(4):
                lines = env.new_lines(4)
                for burst_line in lines:
                    forced[burst_line] = [AXI_RESP_SLVERR]
                held.update(lines)
                writes = [await env.write_line(burst_line) for burst_line in lines]
                for write in writes:
                    await wait_write_data_taken(env, write)
                await env.cycles(40)
                release = env.cycle + 2
                env.at(release, lambda lines=lines: held.difference_update(lines))
                job = await flush_at(release + offset, lines[target])
                write = writes[target]
                await env.wait_b(write)
                distance = write.b_cycle - job.accept_cycle
                assert job.err == job.expected_err, (
                    f"failed response {distance:+d} cycles from the flush's acceptance: flush err {job.err}, "
                    f"model expects {int(job.expected_err)}")
                seen.add(distance)
                await env.settle()
        env.log.info("burst: failed responses seen at %s cycles from the flush's acceptance", sorted(seen))
        for distance in (-3, -2, -1, 0, 1, 2):
            assert distance in seen, f"no failed response {distance:+d} cycles from a flush's acceptance"
        env.log.info("flush completions with err: %d", env.model.stats["flush_errors"])
        await env.settle()

    await env.run(body(), 40000)


@cocotb.test()
async def test_cancel(dut):
    """A cancel frees a claimed entry that gets no data, and later writes of the line do not wait for it"""
    env = await start_env(dut, 31, Knobs(b_latency=(30, 40)))

    async def body():
        line, other = env.new_lines(2)
        freed_before = env.freed_count

        write = await env.claim(line)
        assert await env.lookup(line) == 1
        await env.cancel(write)
        await env.cycles(8)
        assert env.freed_count > freed_before, "no freed pulse after a cancel"
        assert await env.lookup(line) == 0
        job = await env.flush(line)
        job = await env.read(line)
        assert job.path == "ar"

        # A cancelled claim between two writes of a line
        env.shim.hold_lines.add(line)
        first = await env.write_line(line)
        middle = await env.claim(line)
        await env.cancel(middle)
        last = await env.write_line(line)
        await env.cycles(40)
        assert last.aw_cycle is None, "write issued before the older write's response"
        env.shim.hold_lines.clear()
        await env.wait_b(last)
        assert last.aw_cycle > first.b_cycle
        job = await env.read(line)
        assert job.source is last

        # A cancel after the data while the write address waits drops the write, and one
        # after the write address lets the write finish
        env.shim.hold_lines.add(line)
        first = await env.write_line(line)
        dropped = await env.write_line(line)
        await env.cycles(10)
        assert dropped.aw_cycle is None
        await env.cancel(dropped)
        await env.cycles(2)
        assert dropped.cancelled
        env.shim.hold_lines.clear()
        await env.wait_b(first)
        job = await env.read(line)
        assert job.source is first and job.path == "ar"
        kept = await env.write_line(other)
        await env.until(lambda: kept.aw_cycle is not None, 100, "the write address")
        await env.cancel(kept)
        await env.wait_b(kept)
        assert not kept.cancelled
        job = await env.read(other)
        assert job.source is kept

        # Cancels mixed with other traffic
        for _ in range(10):
            write = await env.claim(other)
            await env.cancel(write)
            await env.write_line(other)
        await env.settle()

    await env.run(body(), 8000)


@cocotb.test()
async def test_axi_errors(dut):
    """Error responses set the error flag on fill beats and are reported with their address"""
    env = await start_env(dut, 37, Knobs(read_error=1.0, write_error=1.0, fill_ready=0.6))

    async def body():
        lines = env.new_lines(24)
        jobs = [cocotb.start_soon(env.read(line)) for line in lines[:16]]
        jobs += [cocotb.start_soon(env.write_line(line)) for line in lines[16:]]
        for job in jobs:
            await job
        await env.settle()
        assert env.model.stats["error_reports"] == 24
        assert env.model.stats["write_failures"] == 8

        # Errors and clean responses mixed under traffic
        env.knobs.read_error = 0.3
        env.knobs.write_error = 0.3
        env.traffic = Traffic(env, env.new_lines(10), STREAM_RATES, 300)
        await env.settle(20000)
        env.log.info("error reports: %d, failed-write reports: %d", env.model.stats["error_reports"],
                     env.model.stats["write_failures"])

    await env.run(body(), 30000)


@cocotb.test()
async def test_lookup(dut):
    """The lookup hits for claimed, written-out and forwarding lines, and misses otherwise"""
    env = await start_env(dut, 41, Knobs(b_latency=(50, 60)))

    async def body():
        line, absent = env.new_lines(2)
        assert await env.lookup(absent) == 0
        write = await env.claim(line)
        assert await env.lookup(line) == 1
        await env.write_data(write, env.random_line())
        assert await env.lookup(line) == 1
        await wait_write_data_taken(env, write)
        assert await env.lookup(line) == 1
        await env.wait_b(write)
        await env.cycles(4)
        assert await env.lookup(line) == 1, "a forwarding entry must hit"
        await reuse_entry(env, write)
        await env.cycles(4)
        assert await env.lookup(line) == 0
        assert await env.lookup(absent) == 0

        # Lookups beside random traffic
        env.traffic = Traffic(env, env.new_lines(8), dict(STREAM_RATES, lookup=0.8), 300)
        await env.settle(20000)
        env.log.info("lookups checked %d, skipped near a change %d", env.model.stats["lookups_checked"],
                     env.model.stats["lookups_skipped"])

    await env.run(body(), 30000)


@cocotb.test()
async def test_pending_table_full(dut):
    """Claims are refused while the pending-write table is full"""
    env = await start_env(dut, 43)

    async def body():
        lines = env.new_lines(NUM_PWT + 4)
        env.shim.hold_lines.update(lines)
        writes = []
        for line in lines[:NUM_PWT]:
            writes.append(await env.write_line(line))
        await env.cycles(20)
        assert env.model.pending_count() == NUM_PWT
        assert int(dut.mem_wbb_free_o.value) == 0, "claim offered with the pending-write table full"
        late = [cocotb.start_soon(env.write_line(line)) for line in lines[NUM_PWT:]]
        await env.cycles(50)
        assert env.model.stats["claims"] == NUM_PWT, "claim accepted with the pending-write table full"
        env.shim.hold_lines.clear()
        for task in late:
            await task
        await env.settle()

    await env.run(body(), 12000)


async def run_stream(env, seed, knobs, operations, lines, max_cycles):
    env.rng = random.Random(seed)
    env.knobs = knobs
    await env.reset(3)
    env.traffic = Traffic(env, env.new_lines(lines), STREAM_RATES, operations)
    await env.settle(max_cycles)
    env.log.info("stream seed %d: %s, %d beats interleaved, %d reads out of order", seed,
                 dict(env.model.stats), env.shim.interleaved, env.shim.reordered)
    env.traffic = None


@cocotb.test()
async def test_backpressure(dut):
    """Random traffic with back-pressure on every channel"""
    knobs = Knobs(
        awready=0.3,
        wready=0.3,
        arready=0.3,
        fill_ready=0.3,
        r_gap=0.5,
        r_latency=(4, 80),
        b_latency=(10, 120),
        job_gap=0.5,
        wbb_gap=(1, 6),
    )
    env = await start_env(dut, 53)
    await env.run(run_stream(env, 53, knobs, 2000, 12, 100000), 100000)


@cocotb.test()
async def test_random_streams(dut):
    """Random traffic on fixed seeds with errors, cancels and poison"""
    env = await start_env(dut, RANDOM_SEEDS[0])

    async def body():
        for seed in RANDOM_SEEDS:
            knobs = Knobs(
                awready=0.8,
                wready=0.8,
                arready=0.8,
                fill_ready=0.8,
                r_gap=0.2,
                r_latency=(4, 40),
                b_latency=(4, 60),
                read_error=0.02,
                write_error=0.02,
            )
            await run_stream(env, seed, knobs, 2000, 10, 60000)

    await env.run(body(), 200000)


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset in the middle of traffic, with a read presented in the first cycle after it"""
    env = await start_env(dut, 59, Knobs(fill_ready=0.7, b_latency=(10, 60)))

    async def body():
        lines = env.new_lines(10)
        for round_index in range(3):
            env.traffic = Traffic(env, lines, STREAM_RATES, 10000)
            await env.cycles(300 + 100 * round_index)
            env.traffic.left = 0
            line = lines[round_index]
            first = {"kind": P.MJK_READ, "trk": 5, "line": line, "word": pack_mjob(P.MJK_READ, 5, line)}
            await env.reset(4 + round_index, first_job=first)
            env.traffic = Traffic(env, lines, STREAM_RATES, 150)
            env.traffic.reading.add(line)
            await env.until(lambda: "model" in first, 20, "the first job after reset to be taken")
            env.log.info("round %d: job of the first cycle taken %d cycles after reset", round_index,
                         first["accept"] - env.model.reset_cycle)
            await env.settle(20000)
            assert first["model"].beats == 2

    await env.run(body(), 60000)


@cocotb.test()
async def test_aw_on_first_beat(dut):
    """A write address leaves once beat 0 of its line is in, without waiting for a late beat 1"""
    env = await start_env(dut, 61)

    async def body():
        for gap in (6, 12, 24, 40):
            (line,) = env.new_lines(1)
            write = await env.claim(line)
            await env.write_data(write, env.random_line(), gap=gap)
            assert write.aw_cycle is not None, (
                f"{write}: no write address before beat 1, written {gap} cycles after beat 0")
            assert write.aw_cycle < write.data_cycle[1], (
                f"{write}: write address in cycle {write.aw_cycle}, beat 1 written in cycle {write.data_cycle[1]}")
            env.log.info("beat gap %d: write address %d cycles after beat 0", gap,
                         write.aw_cycle - write.data_cycle[0])
            await env.wait_b(write)
        await env.settle()

    await env.run(body(), 4000)


@cocotb.test()
async def test_tracker_cancel(dut):
    """A cancel on the tracker port frees a claim as one on the eviction port does, and wakes flush waits"""
    env = await start_env(dut, 71, Knobs(b_latency=(20, 40)))
    env.model.flush_bound = 12

    async def within(awaitable, cycles, what):
        # Fail a step that hangs at once, instead of at the watchdog
        try:
            return await with_timeout(awaitable, cycles * CLOCK_NS, "ns")
        except SimTimeoutError as error:
            raise AssertionError(f"timed out waiting for {what}") from error

    async def flush(line, trk=None):
        return await within(env.flush(line, trk), STEP_CYCLES, f"the flush wait of line {line:#x}")

    async def read(line):
        return await within(env.read(line), STEP_CYCLES, f"the read of line {line:#x}")

    async def steer_offer(entry, limit=NUM_WBB):
        # Claim spare lines until the given entry is the one offered, and return those claims
        held = []
        for _ in range(limit):
            await env.cycles(2)
            await ReadOnly()
            if int(dut.mem_wbb_free_o.value) and int(dut.mem_wbb_free_id_o.value) == entry:
                return held
            (spare,) = env.new_lines(1)
            held.append(await within(env.claim(spare), STEP_CYCLES, "a spare claim"))
        raise AssertionError(f"entry {entry} was not offered after {limit} claims")

    async def body():
        # Claim, tracker cancel, then a flush wait of the same tracker after a gap
        line = env.new_lines(1)[0]
        freed_before = env.freed_count
        write = await env.claim(line)
        assert await env.lookup(line) == 1
        trk = env.free_tracker()
        await within(env.trk_cancel(write, trk), STEP_CYCLES, "the tracker cancel")
        assert write.cancelled and write.cancel_port == "trk"
        await env.cycles(8)
        assert env.freed_count > freed_before, "no freed pulse after a tracker cancel"
        assert await env.lookup(line) == 0, "a cancelled claim still hits the lookup"
        job = await flush(line, trk)
        env.log.info("flush wait after a tracker cancel completed %d cycles after it was taken",
                     env.cycle - job.accept_cycle)

        # Cancel and flush wait back to back from one tracker, as a clean of an E line
        # whose owner returned no data sends them
        for _ in range(4):
            line = env.new_lines(1)[0]
            write = await env.claim(line)
            trk = env.free_tracker()
            cancel = env.push_trk_cancel(write, trk)
            job = await flush(line, trk)
            assert write.cancelled
            assert await env.lookup(line) == 0, "a cancelled claim still hits the lookup"
            env.log.info("back to back: cancel taken in cycle %d, flush wait in %d (%s the claim), done %d "
                         "cycles later", cancel["accept"], job.accept_cycle,
                         "waiting for" if write in job.waits else "after", env.cycle - job.accept_cycle)

        # With many flush waits told to wait for a claimed line, the tracker port still takes
        # the cancel whose retirement wakes them
        line = env.new_lines(1)[0]
        write = await env.claim(line)
        waits_before = env.model.stats["waits_flush"]
        flushes = [cocotb.start_soon(env.flush(line)) for _ in range(2 * NUM_WBB)]
        await env.until(lambda: env.model.stats["waits_flush"] - waits_before >= len(flushes), 400,
                        "every flush wait to be told to wait")
        env.log.info("%d flush waits held for line %#x", len(flushes), line)
        env.push_trk_cancel(write)
        await env.until(lambda: write.cancelled, 20, "the tracker cancel behind the held flush waits")
        for task in flushes:
            await within(task, STEP_CYCLES, "a flush wait woken by the cancel")
        env.log.info("cancel taken, all %d flush waits woken and done", len(flushes))

        # Cancels presented on both ports in one cycle for two entries; an extra cancel on
        # the eviction port before every second contest gives each port a turn to win
        for round_index in range(6):
            first_line, second_line = env.new_lines(2)
            first = await env.claim(first_line)
            second = await env.claim(second_line)
            if round_index % 2:
                (spare,) = env.new_lines(1)
                await within(env.cancel(await env.claim(spare)), STEP_CYCLES, "the spare cancel")
            steps = {}
            trk = env.free_tracker()
            start = env.cycle + 2
            env.at(start, lambda steps=steps, trk=trk, first=first, second=second: steps.update(
                ev=env.push_cancel(first), trk=env.push_trk_cancel(second, trk)))
            await env.until(lambda: first.cancelled and second.cancelled, 50, "both cancels")
            ev_cycle, trk_cycle = steps["ev"]["accept"], steps["trk"]["accept"]
            assert abs(ev_cycle - trk_cycle) == 1, f"cancels taken in cycles {ev_cycle} and {trk_cycle}"
            env.log.info("round %d: both ports cancel in one cycle, %s port taken first", round_index,
                         "eviction" if ev_cycle < trk_cycle else "tracker")
            assert await env.lookup(first_line) == 0 and await env.lookup(second_line) == 0
            await flush(first_line)
            await flush(second_line, trk)
        won = {port: env.model.stats[f"cancel_contests_won_{port}"] for port in ("ev", "trk")}
        assert won["ev"] > 0 and won["trk"] > 0, f"a port never won a cancel contest: {won}"

        # A new claim of the line takes the entry that the tracker cancel freed. Every other
        # entry is given forwarding data first, so the freed entry is the one offered.
        await env.settle()
        await env.reset(3)
        spares = [await env.write_line(spare) for spare in env.new_lines(NUM_WBB - 1)]
        for spare in spares:
            await wait_write_data_taken(env, spare)
        line = env.new_lines(1)[0]
        old = await env.claim(line)
        await within(env.trk_cancel(old), STEP_CYCLES, "the tracker cancel")
        held = await steer_offer(old.entry)
        new = await within(env.write_line(line), STEP_CYCLES, "the new claim")
        assert new.entry == old.entry, f"steered to entry {old.entry}, claimed entry {new.entry}"
        env.log.info("entry %d freed by a tracker cancel and claimed again for line %#x", new.entry, line)
        job = await read(line)
        assert job.source is new, "the read did not return the data of the new claim"
        await flush(line)
        assert new.b_cycle is not None, "the flush wait completed before the new claim's write response"
        for hold in held:
            await within(env.trk_cancel(hold), STEP_CYCLES, "the cancel of a spare claim")

        # A new claim of the line at distances around the tracker cancel
        for distance in range(-2, 5):
            line = env.new_lines(1)[0]
            old = await env.claim(line)
            steps = {}
            start = env.cycle + 3
            env.at(start, lambda steps=steps, old=old: steps.update(cancel=env.push_trk_cancel(old)))
            env.at(start + distance, lambda steps=steps, line=line: steps.update(claim=env.push_claim(line)))
            await env.until(lambda steps=steps: "claim" in steps and "write" in steps["claim"], 100, "the new claim")
            new = steps["claim"]["write"]
            await within(env.write_data(new, env.random_line()), STEP_CYCLES, "the new claim's data")
            await env.until(lambda old=old: old.cancelled, 100, "the tracker cancel")
            job = await read(line)
            assert job.source is new and job.path == "fwd", "the new claim does not forward the line"
            await flush(line)
            env.log.info("new claim %+d cycles from the cancel: entry %d after entry %d, read %s", distance,
                         new.entry, old.entry, job.path)

        # Tracker and eviction cancels mixed with random traffic
        rates = dict(STREAM_RATES, cancel=0.3, trk_cancel=0.5)
        env.traffic = Traffic(env, env.new_lines(10), rates, 1500)
        await env.settle(40000)
        env.traffic = None
        env.log.info("mixed traffic: %s", dict(env.model.stats))
        assert env.model.stats["cancels_taken_trk"] > 0 and env.model.stats["cancels_taken_ev"] > 0

    await env.run(body(), 80000)


async def wait_failed_write(env, write):
    """Wait until the port has reported a write as failed"""
    await env.wait_b(write)
    await env.until(lambda: not any(item["line"] == write.line for item in env.model.expected_failures), 100,
                    f"the failed-write report of {write}")
    await env.cycles(2)


@cocotb.test()
async def test_write_error_poisons(dut):
    """A failed write puts its line in the poisoned-line table, and reads of it fail until it is removed"""
    env = await start_env(dut, 73, Knobs(b_latency=(20, 30)))
    forced = env.shim.write_resp
    held = env.shim.hold_lines
    stats = env.model.stats

    def poisoned(line):
        return env.model.poison_valid(env.cycle, line)

    async def body():
        lines = env.new_lines(NUM_POISON + 4)

        # Forwarded before the response, then failed: later forwards and memory reads get err
        line = lines[0]
        env.log.info("step: forward before and after a SLVERR response of line %#x", line)
        forced[line] = [AXI_RESP_SLVERR]
        held.add(line)
        first = await env.write_line(line)
        await wait_write_data_taken(env, first)
        job = await env.read(line)
        assert job.path == "fwd" and not job.first_err, "a forward before the response must not fail"
        held.discard(line)
        await wait_failed_write(env, first)
        assert poisoned(line), "the failed write's line is not in the table"
        job = await env.read(line)
        assert job.path == "fwd" and job.first_err, "a forward after the write error must fail"
        await reuse_entry(env, first)
        job = await env.read(line)
        assert job.path == "ar" and job.poisoned, "a memory read after the write error must fail"

        # A new eviction whose write succeeds takes the line out of the table
        env.log.info("step: rewrite line %#x with an OKAY response", line)
        second = await env.write_line(line)
        await env.wait_b(second)
        await env.cycles(8)
        assert second.b_resp == AXI_RESP_OKAY
        assert not poisoned(line), "a later good write did not clear the poison"
        job = await env.read(line)
        assert job.path == "fwd" and not job.first_err, "a forward after the good write must succeed"
        await reuse_entry(env, second)
        job = await env.read(line)
        assert job.path == "ar" and not job.poisoned

        # A Stash or MakeInvalid removes it as for any poisoned line
        env.log.info("step: fail line %#x again and remove it by line", line)
        forced[line] = [AXI_RESP_SLVERR]
        third = await env.write_line(line)
        await wait_failed_write(env, third)
        assert poisoned(line), "the failed write's line is not in the table"
        await env.kill_poison(line)
        assert not poisoned(line)
        job = await env.read(line)
        assert job.path == "fwd" and not job.first_err
        await reuse_entry(env, third)
        job = await env.read(line)
        assert job.path == "ar" and not job.poisoned

        # DECERR, removed by index, while the entry still forwards
        line = lines[1]
        env.log.info("step: DECERR on line %#x, removed by index", line)
        forced[line] = [AXI_RESP_DECERR]
        write = await env.write_line(line)
        await wait_failed_write(env, write)
        index = env.model.poison_table(env.cycle).index(line)
        await env.clear_poison(index)
        job = await env.read(line)
        assert job.path == "fwd" and not job.first_err, "a forward after the clear must succeed"

        # A write error while the table is full leaves the line out
        env.log.info("step: write error with the table full")
        for filler in lines[2 : NUM_POISON + 2]:
            await env.write_line(filler, poison=(True, False))
        await env.settle()
        assert all(entry is not None for entry in env.model.poison_table(env.cycle)), "the table is not full"
        line = lines[NUM_POISON + 2]
        forced[line] = [AXI_RESP_SLVERR]
        write = await env.write_line(line)
        await wait_failed_write(env, write)
        assert stats["poison_fail_full"] == 1 and not poisoned(line)
        job = await env.read(line)
        assert job.path == "fwd" and not job.first_err
        await reuse_entry(env, write)
        job = await env.read(line)
        assert job.path == "ar" and not job.poisoned
        await env.settle()
        env.log.info("failed-write entries %d, full %d, poisoned forwards %d, poisoned reads %d",
                     stats["poison_fail_entries"], stats["poison_fail_full"], stats["poisoned_forwards"],
                     stats["poisoned_reads"])

    await env.run(body(), 30000)


@cocotb.test()
async def test_write_error_beside_poisoned_write(dut):
    """A failed write and a poisoned buffer write enter the table in one cycle, into two entries"""
    env = await start_env(dut, 79, Knobs(b_latency=(1, 1)))
    forced = env.shim.write_resp
    held = env.shim.hold_lines
    stats = env.model.stats
    both = []

    async def body():
        for offset in range(-4, 5):
            failed_line, poisoned_line = env.new_lines(2)
            forced[failed_line] = [AXI_RESP_SLVERR]
            held.add(failed_line)
            failed = await env.write_line(failed_line)
            await wait_write_data_taken(env, failed)
            poisoned = await env.claim(poisoned_line)
            before = stats["poison_fail_with_insert"]

            # Release the response and write the poisoned beat at a chosen distance
            start = env.cycle + 4
            env.at(start, lambda line=failed_line: held.discard(line))
            env.at(start + offset, lambda write=poisoned: env.push_data(write, env.random_line(), (False, True)))
            await wait_failed_write(env, failed)
            await env.settle()
            table = env.model.poison_table(env.cycle)
            assert failed_line in table and poisoned_line in table, "one of the two lines did not enter"
            same = stats["poison_fail_with_insert"] > before
            both.append(same)
            env.log.info("poisoned write %+d cycles from the release: %s", offset,
                         "same cycle" if same else "different cycles")
            for line in (failed_line, poisoned_line):
                await env.kill_poison(line)
        assert any(both), "no offset put both lines into the table in one cycle"

    await env.run(body(), 30000)


async def steer_second_entry(env, first, higher):
    """Claim spare lines until the offered entry lies above or below a write's entry"""
    held = []
    while True:
        await env.cycles(2)
        await ReadOnly()
        offered = int(env.dut.mem_wbb_free_id_o.value)
        if offered != first.entry and (offered > first.entry) == higher:
            return held
        if not int(env.dut.mem_wbb_free_o.value):
            raise AssertionError("no entry offered while steering the second write")
        (spare,) = env.new_lines(1)
        held.append(await env.claim(spare))


@cocotb.test()
async def test_evicted_twice_pending(dut):
    """A line evicted twice while the first write waits is forwarded from the second entry only"""
    env = await start_env(dut, 83, Knobs(b_latency=(20, 30)))
    held = env.shim.hold_lines

    async def body():
        for higher in (True, False):
            for stage in ("data", "w", "b"):
                await env.reset(3)
                (line,) = env.new_lines(1)
                held.add(line)
                starters = [await env.claim(dummy) for dummy in env.new_lines(4)]
                first = await env.claim(line)
                for starter in starters:
                    await env.cancel(starter)
                if stage != "data":
                    await env.write_data(first, env.random_line())
                if stage == "b":
                    await wait_write_data_taken(env, first)
                spares = await steer_second_entry(env, first, higher)
                second = await env.claim(line)
                if stage == "data":
                    await env.write_data(first, env.random_line())
                await env.write_data(second, env.random_line())
                assert first.data != second.data
                env.log.info("second eviction with the first at %s: entries %d then %d", stage, first.entry,
                             second.entry)

                # Read while both entries hold the line and neither is reused
                job = await env.read(line)
                assert job.path == "fwd" and job.source is second, "the older entry answered"
                assert env.model.entries.get(first.entry) is first, "the older entry was reused"
                held.discard(line)
                for spare in spares:
                    await env.cancel(spare)
                await env.settle()

    await env.run(body(), 30000)


async def watch_forward_reads(env, reads, removals):
    """Record the cycle of every buffer read for a forward, with its beat, and of every removal"""
    dut = env.dut
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.u_wdp.mem_f_rd.value):
            reads.append((env.cycle, int(dut.u_wdp.mem_f_beat_q.value)))
        if int(dut.rg_pz_clear_i.value) or int(dut.tp_pz_kill_i.value):
            removals.append(env.cycle)


@cocotb.test()
async def test_forward_flag_clear_each_beat(dut):
    """A removal that lands at either buffer read of a poisoned forward leaves both beats with one flag"""
    env = await start_env(dut, 89, Knobs(b_latency=(20, 30)))
    stats = env.model.stats
    reads = []
    removals = []
    cocotb.start_soon(watch_forward_reads(env, reads, removals))
    hits = {"table": set(), "mark": set()}

    async def one_case(kind, offset):
        (line,) = env.new_lines(1)
        await env.write_line(line, poison=(True, True))
        await env.settle()
        if kind == "table":
            index = env.model.poison_table(env.cycle).index(line)
            removal = ("clear", index)
        else:
            assert line not in env.model.poison_table(env.cycle)
            removal = ("kill", line)

        # Queue the read, and the removal at a distance from it
        steps = {}
        start = env.cycle + 2
        env.at(start, lambda: steps.update(job=env.push_job(P.MJK_READ, line)))
        env.at(start + offset, lambda: env.pz_q.append(removal))
        await env.until(lambda: "job" in steps and "model" in steps["job"], 100, "the read")
        job = steps["job"]["model"]
        accept = steps["job"]["accept"]
        await env.until(lambda: job.beats == 2 and any(cycle > start for cycle in removals), 200,
                        "the forward and the removal")
        assert job.path == "fwd"

        # A removal changes the mark that the buffer reads after its cycle see
        removed = min(cycle for cycle in removals if cycle > start)
        beat_reads = [cycle for cycle, beat in reads if accept < cycle <= accept + 40]
        between = len(beat_reads) >= 2 and beat_reads[0] <= removed < beat_reads[1]
        if between:
            hits[kind].add(offset)
        env.log.info("%s removal in cycle %+d from the read (buffer reads %s): flag %d on both beats%s", kind,
                     removed - accept, [cycle - accept for cycle in beat_reads[:2]], job.first_err,
                     ", between the two reads" if between else "")
        await env.settle()

    async def body():
        for offset in range(0, 9):
            await one_case("table", offset)

        # Fill the table, so later poisoned lines carry only their entries' marks
        for filler in env.new_lines(NUM_POISON):
            await env.write_line(filler, poison=(True, False))
        await env.settle()
        for offset in range(0, 9):
            await one_case("mark", offset)
        env.log.info("removals between the two buffer reads: %s; forwards with either flag allowed: %d",
                     {kind: sorted(value) for kind, value in hits.items()}, stats["forward_flag_either"])
        assert hits["table"] and hits["mark"], "no removal landed between the two buffer reads"

    await env.run(body(), 40000)


@cocotb.test()
async def test_retire_in_wait_window(dut):
    """A retirement of the line from the job's lookup through the first cycle of the tracker's wait still wakes it"""
    env = await start_env(dut, 73, Knobs(b_latency=(4, 4)))
    env.model.flush_bound = 12
    offsets = {}

    async def body():
        for delay in range(-4, 12):
            (line,) = env.new_lines(1)
            env.shim.hold_lines.add(line)
            write = await env.write_line(line)
            await env.until(lambda write=write: write.aw_cycle is not None, 200, "the write address")
            await env.cycles(8)
            steps = {}
            start = env.cycle + 4
            env.at(start, lambda steps=steps, line=line: steps.update(job=env.push_job(P.MJK_FLUSH_WAIT, line)))
            env.at(start + delay, lambda line=line: env.shim.hold_lines.discard(line))
            await env.until(lambda steps=steps: "job" in steps, 50, "the flush wait to be sent")
            job = steps["job"]
            await env._wait_for(("job", job["trk"]))
            announced = [cycle for cycle, ret_line, _ in env.model.retirements if ret_line == line]
            assert write.b_cycle is not None and announced, f"no retirement of line {line:#x} seen"
            offset = announced[-1] - 1 - job["accept"]
            offsets[offset] = offsets.get(offset, 0) + 1
            env.log.info("hold released %d cycles after the flush was queued: write retired %d cycles after "
                         "the job was taken", delay, offset)
        await env.settle()
        env.log.info("retirement cycles after the job: %s", dict(sorted(offsets.items())))
        # The lookup is one cycle after the job is taken, and the wait is live from the fourth
        for offset in range(1, 5):
            assert offsets.get(offset, 0) > 0, f"no case retired {offset} cycles after the job was taken"

    await env.run(body(), 20000)


@cocotb.test()
async def test_two_writes_one_line(dut):
    """A flush wait woken by the older of two pending writes of its line waits again for the younger"""
    env = await start_env(dut, 79, Knobs(b_latency=(30, 40)))

    async def body():
        for round_index in range(4):
            (line,) = env.new_lines(1)
            env.shim.hold_lines.add(line)
            first = await env.write_line(line)
            second = await env.write_line(line)
            wakes_before = env.model.stats["wakes"]
            task = cocotb.start_soon(env.flush(line))
            await env.cycles(60 + 7 * round_index)
            assert not task.done(), "the flush wait ended while both writes were held"
            env.shim.hold_lines.discard(line)
            job = await task
            wakes = env.model.stats["wakes"] - wakes_before
            assert first.retired and second.retired
            assert wakes >= 2 and job.sends >= 2, f"the flush wait was woken {wakes} times for two writes of its line"
            env.log.info("round %d: flush wait woken %d times, done %d cycles after the second response",
                         round_index, wakes, env.cycle - second.b_cycle)
        await env.settle()

    await env.run(body(), 20000)


@cocotb.test()
async def test_read_beside_held_flushes(dut):
    """A read of a line with nothing pending reaches AR three cycles after it is taken, beside held flush waits"""
    env = await start_env(dut, 83, Knobs(b_latency=(2000, 2000)))

    async def body():
        lines = env.new_lines(2 * NUM_WBB)
        for line in lines[:NUM_WBB]:
            await env.write_line(line)
        flushes = [cocotb.start_soon(env.flush(line)) for line in lines[:NUM_WBB]]
        await env.until(lambda: env.model.stats["waits_flush"] >= NUM_WBB, 400, "the flush waits to be held")
        for line in lines[NUM_WBB:NUM_WBB + 8]:
            job = await env.read(line)
            assert job.path == "ar"
            assert job.ar_cycle - job.accept_cycle == 3, \
                f"read reached AR {job.ar_cycle - job.accept_cycle} cycles after it was taken"
        env.log.info("8 reads reached AR three cycles after they were taken, beside %d held flush waits",
                     len(flushes))
        for task in flushes:
            await task
        await env.settle(6000)

    await env.run(body(), 12000)


@cocotb.test()
async def test_read_around_failed_write(dut):
    """A read from memory whose AR follows a failed write response of its line gets err, at every offset"""
    env = await start_env(dut, 89, Knobs(b_latency=(4, 4)))
    forced = env.shim.write_resp
    held = env.shim.hold_lines
    seen = {}
    offsets = set()
    wrong = []

    async def body():
        for delay in range(-4, 9):
            (line,) = env.new_lines(1)
            forced[line] = [AXI_RESP_SLVERR]
            held.add(line)
            write = await env.write_line(line)
            await wait_write_data_taken(env, write)

            # Reuse the buffer entry so that the read goes to memory
            await reuse_entry(env, write)
            await env.cycles(8)

            # Queue the read, and release the response a few cycles around it
            steps = {}
            start = env.cycle + 4
            env.at(start, lambda steps=steps, line=line: steps.update(job=env.push_job(P.MJK_READ, line)))
            env.at(start + delay, lambda line=line: held.discard(line))
            await env.until(lambda steps=steps: "job" in steps, 50, "the read job to be sent")
            job = await env._wait_for(("job", steps["job"]["trk"]))
            await wait_failed_write(env, write)
            assert job.path == "ar", f"read of line {line:#x} took path {job.path}, not memory"
            assert write.b_cycle is not None and job.ar_cycle is not None

            # Expect err exactly when the AR follows the failed response
            distance = job.ar_cycle - write.b_cycle
            expected = distance > 0
            flags = job.errs
            offset = write.b_cycle - steps["job"]["accept"]
            offsets.add(offset)
            env.log.info("release %+d: failed response %+d cycles after the read was taken, AR %+d cycles after "
                         "it, fill err %s", delay, offset, distance, flags)
            seen[offset] = flags
            if len(flags) != 2 or any(flag != expected for flag in flags):
                wrong.append(f"response {offset:+d}, AR {distance:+d}: fill err {flags}, expected {int(expected)}")

            # Empty the table for the next offset
            await env.kill_poison(line)
        await env.settle()
        env.log.info("failed response offset from the read's acceptance and fill err flags: %s",
                     dict(sorted(seen.items())))
        assert not wrong, "reads with the wrong fill err flag: " + "; ".join(wrong)
        for offset in range(-2, 5):
            assert offset in offsets, f"no case answered the write {offset:+d} cycles after the read was taken"

    await env.run(body(), 40000)


async def poison_by_failed_write(env, line, resp=AXI_RESP_SLVERR):
    """Write a line with a failing response and wait until the table holds it"""
    env.shim.write_resp[line] = [resp]
    write = await env.write_line(line)
    await wait_failed_write(env, write)
    assert env.model.poison_valid(env.cycle, line), f"line {line:#x} did not enter the table"
    return write


@cocotb.test()
async def test_good_write_clears_poison(dut):
    """A write of sound data answered OKAY takes its line out of the table, and a poisoned one does not"""
    env = await start_env(dut, 97, Knobs(b_latency=(10, 30)))
    held = env.shim.hold_lines
    stats = env.model.stats

    def poisoned(line):
        return env.model.poison_valid(env.cycle, line)

    async def body():
        lines = env.new_lines(NUM_POISON + 6)

        # Failed write, then a good write of the line, then reads from the buffer and memory
        line = lines[0]
        env.log.info("step: SLVERR then OKAY on line %#x", line)
        await poison_by_failed_write(env, line)
        job = await env.read(line)
        assert job.path == "fwd" and job.first_err, "a forward of the failed line must fail"
        good = await env.write_line(line)
        await env.wait_b(good)
        await env.cycles(8)
        assert good.b_resp == AXI_RESP_OKAY and not poisoned(line), "the good write left the line poisoned"
        job = await env.read(line)
        assert job.path == "fwd" and not job.first_err, "a forward after the good write failed"
        await reuse_entry(env, good)
        job = await env.read(line)
        assert job.path == "ar" and not job.poisoned, "a memory read after the good write failed"

        # A poisoned write answered OKAY keeps the line, and a later sound write clears it
        line = lines[1]
        env.log.info("step: DECERR, then a poisoned write answered OKAY, then a sound one, on line %#x", line)
        await poison_by_failed_write(env, line, AXI_RESP_DECERR)
        damaged = await env.write_line(line, poison=(True, False))
        await env.wait_b(damaged)
        await env.settle()
        assert damaged.b_resp == AXI_RESP_OKAY and poisoned(line), "a poisoned write cleared its line"
        await reuse_entry(env, damaged)
        job = await env.read(line)
        assert job.path == "ar" and job.poisoned, "a memory read after the poisoned write succeeded"
        sound = await env.write_line(line)
        await env.wait_b(sound)
        await env.cycles(8)
        assert not poisoned(line), "the sound write after the poisoned one left the line poisoned"

        # A sound write answered while a younger poisoned write of the line waits keeps the line
        line = lines[2]
        env.log.info("step: sound write of line %#x answered while a poisoned one waits behind it", line)
        await poison_by_failed_write(env, line)
        kept = stats["poison_okay_kept"]
        held.add(line)
        older = await env.write_line(line)
        await wait_write_data_taken(env, older)
        younger = await env.write_line(line, poison=(False, True))
        await env.cycles(4)
        held.discard(line)
        await env.wait_b(younger)
        await env.settle()
        assert older.b_resp == AXI_RESP_OKAY and younger.b_resp == AXI_RESP_OKAY
        assert stats["poison_okay_kept"] == kept + 2, "the two writes were not both kept from clearing"
        assert poisoned(line), "the older sound write cleared the line of the younger poisoned one"
        job = await env.read(line)
        assert job.path == "fwd" and job.first_err
        await env.kill_poison(line)

        # A good write frees an entry of a full table, which the next failed line takes
        env.log.info("step: good write of a line in the full table")
        table_lines = lines[3 : NUM_POISON + 3]
        for filler in table_lines:
            await poison_by_failed_write(env, filler)
        assert all(entry is not None for entry in env.model.poison_table(env.cycle)), "the table is not full"
        index = env.model.poison_table(env.cycle).index(table_lines[5])
        good = await env.write_line(table_lines[5])
        await env.wait_b(good)
        await env.cycles(8)
        assert env.model.poison_table(env.cycle)[index] is None, "the good write did not free its entry"
        late = lines[NUM_POISON + 3]
        await poison_by_failed_write(env, late)
        assert env.model.poison_table(env.cycle)[index] == late, "the next failed line did not take the freed entry"
        for filler in table_lines:
            if poisoned(filler):
                await env.kill_poison(filler)
        await env.kill_poison(late)
        await env.settle()
        env.log.info("good writes %d, removals %d, kept %d, beside an insert %d", stats["poison_okay"],
                     stats["poison_okay_removals"], stats["poison_okay_kept"], stats["poison_okay_beside_insert"])

    await env.run(body(), 40000)


@cocotb.test()
async def test_read_around_good_write(dut):
    """Reads around the OKAY response of a sound write of a poisoned line, from memory and from the buffer"""
    env = await start_env(dut, 101, Knobs(b_latency=(4, 4)))
    held = env.shim.hold_lines
    wrong = []

    async def one_case(path, delay):
        (line,) = env.new_lines(1)
        await poison_by_failed_write(env, line)
        held.add(line)
        write = await env.write_line(line)
        await wait_write_data_taken(env, write)
        if path == "ar":
            await reuse_entry(env, write)
        await env.cycles(8)

        # Queue the read, and release the response a few cycles around it
        steps = {}
        start = env.cycle + 4
        env.at(start, lambda steps=steps, line=line: steps.update(job=env.push_job(P.MJK_READ, line)))
        env.at(start + delay, lambda line=line: held.discard(line))
        await env.until(lambda steps=steps: "job" in steps, 50, "the read job to be sent")
        job = await env._wait_for(("job", steps["job"]["trk"]))
        await env.wait_b(write)
        await env.settle()
        assert job.path == path, f"read of line {line:#x} took path {job.path}, not {path}"
        offset = write.b_cycle - steps["job"]["accept"]
        if path == "ar":
            # Every AR comes after the response, so none may be poisoned
            distance = job.ar_cycle - write.b_cycle
            env.log.info("release %+d: OKAY response %+d cycles after the read was taken, AR %+d cycles after "
                         "it, fill err %s", delay, offset, distance, job.errs)
            if distance <= 0 or any(job.errs):
                wrong.append(f"response {offset:+d}, AR {distance:+d}: fill err {job.errs}")
        else:
            env.log.info("release %+d: OKAY response %+d cycles after the forward was taken, fill err %s", delay,
                         offset, job.errs)
        return offset, job.errs

    async def body():
        for path in ("ar", "fwd"):
            offsets = {}
            for delay in range(-4, 9):
                offset, flags = await one_case(path, delay)
                offsets[offset] = flags
            env.log.info("%s reads: response offset from the read's acceptance and fill err flags: %s", path,
                         dict(sorted(offsets.items())))
            if path == "ar":
                for offset in range(-2, 5):
                    assert offset in offsets, f"no read was answered {offset:+d} cycles around the response"
            else:
                seen = {tuple(flags) for flags in offsets.values()}
                assert (True, True) in seen and (False, False) in seen, \
                    f"the forwards did not cross the removal: flags {seen}"
        assert not wrong, "reads from memory with the error flag after a good write: " + "; ".join(wrong)

    await env.run(body(), 60000)


@cocotb.test()
async def test_removal_beside_good_write(dut):
    """A removal by line or by index, or a failed write, in the cycles around a good write's removal"""
    env = await start_env(dut, 103, Knobs(b_latency=(4, 4)))
    held = env.shim.hold_lines
    forced = env.shim.write_resp
    together = {"kill": 0, "clear": 0, "fail": 0}

    async def one_case(kind, offset):
        (line, other) = env.new_lines(2)
        await poison_by_failed_write(env, line)
        held.add(line)
        write = await env.write_line(line)
        await wait_write_data_taken(env, write)
        if kind == "fail":
            forced[other] = [AXI_RESP_SLVERR]
            held.add(other)
            failing = await env.write_line(other)
            await wait_write_data_taken(env, failing)
        await env.cycles(4)
        index = env.model.poison_table(env.cycle).index(line)

        # Release the good response, and bring the other event in at a chosen distance
        marks = {}
        start = env.cycle + 4
        env.at(start, lambda: held.discard(line))
        if kind == "kill":
            env.at(start + offset, lambda: (marks.update(cycle=env.cycle + 1), env.pz_q.append(("kill", line))))
        elif kind == "clear":
            env.at(start + offset, lambda: (marks.update(cycle=env.cycle + 1), env.pz_q.append(("clear", index))))
        else:
            env.at(start + offset, lambda: held.discard(other))
        await env.wait_b(write)
        if kind == "fail":
            await wait_failed_write(env, failing)
        await env.settle()
        await env.cycles(2)
        assert not env.model.poison_valid(env.cycle, line), f"line {line:#x} stayed in the table"

        # Compare the cycle of the good write's removal with the other event's
        done = [cycle for cycle, retired, err in env.model.retirements if retired == line and not err]
        if kind == "fail":
            failed = [cycle for cycle, retired, err in env.model.retirements if retired == other and err]
            near = failed[-1] - done[-1]
            await env.kill_poison(other)
        else:
            near = marks["cycle"] - done[-1]
        env.log.info("%s released %+d cycles from the good response: %+d cycles from its removal", kind, offset,
                     near)
        if near == 0 or (kind == "fail" and abs(near) == 1):
            together[kind] += 1

    async def body():
        for kind in ("kill", "clear", "fail"):
            for offset in range(-3, 7):
                await one_case(kind, offset)
        env.log.info("cases in the cycle of the removal, or next to it for a failed write: %s", together)
        assert all(together.values()), f"some event never met the removal: {together}"

    await env.run(body(), 60000)
