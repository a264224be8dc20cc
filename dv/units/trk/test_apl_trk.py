# Tracker unit tests

import cocotb

from trk_env import HARTS, TrkEnv
from trk_model import AT, CI, CS, CU, E, EC, I, M, MI, O, OP_NAMES, RS, RU, S, STATE_NAMES, WB, WFAIL_LAG, P

SEED_BASE = 0x7C4


async def start(dut, salt, generate=True):
    seed = SEED_BASE + salt + cocotb.RANDOM_SEED
    env = TrkEnv(dut, seed, dut._log)
    dut._log.info("seed %d, %d sets, %d slices, quotas %s", seed, env.sets, env.num_slices,
                  "on" if env.quota_en else "off")
    await env.reset()
    env.generate = generate
    return env


def report(env, *required):
    counts = dict(env.stats)
    counts.update(env.model.stats)
    env.log.info("after %d cycles: %s", env.cycle, ", ".join(f"{k} {v}" for k, v in sorted(counts.items())))
    for key in required:
        assert counts.get(key, 0) > 0, f"the test never reached {key}"


def no_quota_effects(env):
    """With quotas off nothing is refused and no grant is sent"""
    assert env.stats.get("refusals", 0) == 0, "a request was refused with quotas off"
    assert env.model.grants == 0, "a credit grant was sent with quotas off"


@cocotb.test()
async def test_random_mixed(dut):
    """Random requests of every kind over four sets, with every responder at random delays"""
    env = await start(dut, 1)
    env.max_cycles = 16000
    await env.run(9000)
    await env.drain()
    report(env, "ACTIVE", "DONE", "WAIT_LINE", "replays", "dirupds", "fills", "fill_errors", "cancels",
           "fwd_none", "fwd_holds", "fwd_evicting", "comps", "error_comps", "cam_hits", "hold_cycles")


@cocotb.test()
async def test_line_chains(dut):
    """Many harts on a few lines, so requests queue on lines in arrival order"""
    env = await start(dut, 2)
    env.sets_used = [3, 7]
    env.tags = [1, 2, 3]
    env.p_request = 0.9
    env.delays["ack"] = (10, 60)
    env.max_cycles = 14000
    await env.run(8000)
    await env.drain()
    report(env, "WAIT_LINE", "replays", "cam_hits")
    assert env.model.stats.get("WAIT_LINE", 0) > 100, "too few requests queued on a line"


@cocotb.test()
async def test_set_waits(dut):
    """One-way and two-way masks with long transactions, so misses find every allowed way busy"""
    env = await start(dut, 3)
    env.sets_used = [2, 5]
    env.tags = list(range(1, 25))
    masks = (0x0001, 0x0003, 0x0001, 0x0006, 0x0002, 0x000C, 0x0008, 0x0003)
    env.hart_mask.update({hart: mask for hart, mask in zip(HARTS, masks)})
    env.op_weights = {RS: 40, RU: 20, CU: 4, WB: 4, EC: 6, CS: 2, CI: 2, MI: 2}
    env.delays["ack"] = (20, 120)
    env.max_cycles = 16000
    await env.run(9000)
    await env.drain()
    report(env, "WAIT_SET", "replays")


@cocotb.test()
async def test_wbb_waits(dut):
    """A writeback buffer that is often full, so misses wait for a freed entry"""
    env = await start(dut, 4)
    env.p_wbb_slow = 0.6
    env.p_freed = 0.02
    env.op_weights = {RS: 40, RU: 20, CU: 2, WB: 2, EC: 2, CS: 2, CI: 2, MI: 1}
    env.tags = list(range(1, 40))
    env.max_cycles = 14000
    await env.run(8000)
    await env.drain()
    report(env, "WAIT_WBB", "replays")


async def race_round(env, kind, offset, line):
    """One release of a wait reason placed near the lookup of the request that waits for it"""
    helper, hart = HARTS[1], HARTS[2]
    if kind != "wbb":
        env.hold_acks.add(helper)
        if kind == "set":
            # The holder keeps the only way that the request may use
            env.hart_mask[helper] = 0x0001
            env.hart_mask[hart] = 0x0001
            other = env.amap.line_of(0, env.amap.set_of(line), env.amap.tag_of(line) + 1)
        else:
            other = line
        env.request(helper, RS, line)
        await env.run_until(lambda: env.only_ack_left(helper, line), 2000, "the holder waiting only for its CompAck")
    else:
        env.p_wbb_slow = 1.0
        other = line
    # A negative offset frees the reason before the request is queued
    if offset < 0 and kind != "wbb":
        env.hold_acks.discard(helper)
        env.release_acks(helper)
        await env.run(-offset)
    env.request(hart, RS, other)
    enqueued = env.cycle
    await env.run_until(lambda: env.cycle >= enqueued + offset, 200, "the release point")
    if kind == "wbb":
        # Keep the buffer full through S3, and free an entry again later for a request that missed this one
        env.ports["freed"].push(env.cycle, 1)
        await env.run(3)
        env.p_wbb_slow = 0.0
        env.ports["freed"].push(env.cycle + 20, 1)
    elif offset >= 0:
        env.hold_acks.discard(helper)
        env.release_acks(helper)
    await env.run_until(lambda: not env.busy(), 3000, "the end of the round")
    env.hart_mask[helper] = 0xFFFF
    env.hart_mask[hart] = 0xFFFF


@cocotb.test()
async def test_release_race(dut):
    """A holder released between a request's lookup and its start: the request goes again at once"""
    env = await start(dut, 5, generate=False)
    env.p_freed = 0.0
    # Nothing else competes for the re-entry port, so a woken request must go again at once
    env.model.replay_bound = 16
    env.max_cycles = 40000
    env.delays["ack"] = (1, 2)
    found = {}
    tag = 1
    for kind in ("line", "set", "wbb"):
        before = env.model.stats.get("races", 0)
        for offset in range(-4, 12):
            set_index = 1 + (tag % 3)
            line = env.amap.line_of(0, set_index, 100 + tag)
            tag += 2
            await race_round(env, kind, offset, line)
        found[kind] = env.model.stats.get("races", 0) - before
        env.log.info("%s races: %d", kind, found[kind])
    await env.drain()
    report(env, "WAIT_LINE", "WAIT_SET", "WAIT_WBB", "replays")
    for kind, count in found.items():
        assert count > 0, f"no {kind} release fell between a lookup and its start"


@cocotb.test()
async def test_quota_refusals(dut):
    """Low quotas in three partitions: refusals, credit grants in round-robin order and granted resends"""
    env = await start(dut, 6)
    for index, hart in enumerate(HARTS):
        env.hart_part[hart] = index % 3
    env.quota[0] = 2
    env.quota[1] = 3
    env.quota[2] = 5
    env.p_request = 0.9
    env.delays["ack"] = (10, 40)
    env.tags = list(range(1, 30))
    env.max_cycles = 16000
    await env.run(4000)
    env.quota[1] = 8
    await env.run(2000)
    env.quota[1] = 1
    await env.run(2000)
    await env.drain()
    if env.quota_en:
        report(env, "refusals", "grants", "takes")
    else:
        no_quota_effects(env)
        report(env, "takes")


@cocotb.test()
async def test_grant_reservation_limit(dut):
    """Grants stop at 47 reservations, so a request blocking the resends still gets a tracker"""
    env = await start(dut, 7, generate=False)
    env.max_cycles = 30000
    env.hang_cycles = 2000
    harts = list(range(20))
    for hart in range(P.NUM_HARTS):
        env.hart_part[hart] = 0
    env.hart_part[31] = 1
    env.quota[0] = 8
    env.resend_delay = (400, 500)
    env.sets_used = list(range(env.sets))

    def line(index):
        return env.amap.line_of(0, index % env.sets, 200 + index)

    # Eight busy trackers of partition 0, held by their CompAcks
    for index in range(8):
        env.hold_acks.add(harts[index])
        env.request(harts[index], RS, line(index))
    await env.run_until(lambda: all(env.acks_held(harts[i]) for i in range(8)), 3000, "eight held trackers")

    if not env.quota_en:
        # Nothing is refused, so the same traffic must simply drain
        for index in range(8):
            env.hold_acks.discard(harts[index])
            env.release_acks(harts[index])
        serial = 8
        for round_index in range(3):
            for hart in harts:
                env.request(hart, RS, line(serial))
                serial += 1
        env.request(31, RS, line(serial))
        await env.drain(limit=20000)
        no_quota_effects(env)
        return

    # Sixty refused requests of twenty harts
    serial = 8
    for round_index in range(3):
        for hart in harts:
            env.request(hart, RS, line(serial))
            serial += 1
    await env.run_until(lambda: not env.req_fifo, 3000, "the refusals")
    assert env.stats.get("refusals", 0) == 60, f"{env.stats.get('refusals', 0)} refusals, expected 60"

    # Raise the quota and let the grants reserve every free tracker
    env.quota[0] = P.NUM_TRK
    await env.run_until(lambda: env.model.rsv == P.NUM_TRK - 8, 2000, "grants for every free tracker")

    # A first-time read of partition 1 now heads the REQ buffer with no tracker free
    env.request(31, RS, line(serial))
    await env.run(40)
    assert env.req_fifo and env.req_fifo[0].hart == 31, "the partition 1 read did not wait at the head"
    assert not env.sample_free(), "a tracker was offered while every free one was reserved"

    # Release the eight held trackers, then everything must drain
    for index in range(8):
        env.hold_acks.discard(harts[index])
        env.release_acks(harts[index])
    await env.drain(limit=20000)
    assert env.model.max_rsv == P.MAX_GRANT_RSV, (
        f"grant reservations peaked at {env.model.max_rsv}, expected the cap of {P.MAX_GRANT_RSV}")
    report(env, "refusals", "grants")


@cocotb.test()
async def test_tracker_exhaustion(dut):
    """Every tracker busy on slow fills: the REQ buffer waits, then the trackers come back"""
    env = await start(dut, 8, generate=False)
    env.max_cycles = 20000
    # Two partitions, so that neither reaches its quota of 48
    for index, hart in enumerate(HARTS):
        env.hart_part[hart] = index % 2
    env.delays["mem"] = (150, 300)
    env.sets_used = list(range(env.sets))
    for index in range(P.NUM_TRK + 20):
        hart = HARTS[index % len(HARTS)]
        env.request(hart, RS if index % 2 else RU, env.amap.line_of(0, index % env.sets, 300 + index))
    await env.run_until(lambda: env.model.free_count() == 0, 3000, "every tracker in use")
    await env.run(60)
    assert env.req_fifo, "requests did not wait with every tracker in use"
    await env.drain()
    report(env, "takes", "fills")


@cocotb.test()
async def test_clean_flows(dut):
    """Cleans, flushes and invalidations on lines in every state, with every snoop answer"""
    env = await start(dut, 9)
    env.op_weights = {RS: 20, RU: 10, CU: 4, WB: 10, EC: 4, CS: 15, CI: 15, MI: 10}
    env.p_look = 0.4
    env.max_cycles = 14000
    await env.run(8000)
    await env.drain()
    report(env, "clean_keep", "clean_keep_dirty", "clean_none", "clean_evicting", "cancels", "dirupds")


def holder_of(env, hart, line):
    for tracker in env.model.trk:
        if tracker.state != "free" and tracker.op is not None and tracker.op["hart"] == hart and \
                tracker.line == line:
            return tracker
    return None


@cocotb.test()
async def test_done_frees_way(dut):
    """A replayed request completed at S4 frees its tracker and way at once while its Comp waits,
    and one completed with the Comp queue full keeps its tracker until the Comp is sent"""
    env = await start(dut, 10, generate=False)
    env.p_fence = 0.0
    env.p_fill_err = 0.0
    env.p_look = 0.0
    owner, writer, reader = HARTS[1], HARTS[2], HARTS[3]
    fillers = HARTS[4:]
    set_index = 6
    line = env.amap.line_of(0, set_index, 400)
    other = env.amap.line_of(0, set_index, 401)
    for hart in (owner, writer, reader):
        env.hart_mask[hart] = 0x0001

    # Fill the line into way 0 and hold the owner's tracker on its CompAck
    env.log.info("owner reads line %#x into way 0", line)
    env.hold_acks.add(owner)
    env.request(owner, RS, line)
    await env.run_until(lambda: env.only_ack_left(owner, line), 2000, "the owner waiting only for its CompAck")

    # Queue a stale WriteBack on the line behind the owner
    env.log.info("stale WriteBack queues behind the owner")
    env.request(writer, WB, line)
    await env.run_until(lambda: holder_of(env, writer, line) is not None and
                        holder_of(env, writer, line).state == "waiting", 500, "the WriteBack waiting on its line")
    stale = holder_of(env, writer, line)

    # Stall RSP out behind the Comps of two EvictCleans in other sets
    env.log.info("RSP out stalled behind two Comps")
    env.ready["rspo"] = 0.0
    done = env.model.stats.get("DONE", 0)
    for index, hart in enumerate(fillers[:2]):
        env.request(hart, EC, env.amap.line_of(0, (set_index + 1 + index) % env.sets, 500 + index))
    await env.run_until(lambda: env.model.stats.get("DONE", 0) >= done + 2, 500, "the filler Comps")

    # Release the owner, so the WriteBack replays and completes at S4 with its Comp held up
    direct = env.model.stats.get("direct", 0)
    env.hold_acks.discard(owner)
    env.release_acks(owner)
    await env.run_until(lambda: stale.state in ("freeing", "free"), 500, "the WriteBack completed at S4")
    assert env.model.stats.get("direct", 0) == direct + 1, "the WriteBack kept its tracker"
    assert any(entry[0] == stale.ident for entry in env.model.orphans), "the WriteBack's Comp already left"
    env.log.info("WriteBack completed at S4 on tracker %d and freed it", stale.ident)

    # A miss in the set with the same one-way mask takes way 0 while the Comp still waits
    waits = env.model.stats.get("WAIT_SET", 0)
    active = env.model.stats.get("ACTIVE", 0)
    env.request(reader, RS, other)
    await env.run_until(lambda: env.model.stats.get("ACTIVE", 0) > active, 200, "the miss starting")
    assert env.model.stats.get("WAIT_SET", 0) == waits, "the miss waited for a way that no tracker holds"
    assert any(entry[0] == stale.ident for entry in env.model.orphans), "the WriteBack's Comp left first"
    env.log.info("the miss took way 0 while the WriteBack's Comp waits at RSP out")

    # Fill the Comp queue, so further EvictCleans completed at S4 keep their trackers
    kept = env.model.stats.get("done_kept", 0)
    for index in range(8):
        hart = fillers[index % len(fillers)]
        env.request(hart, EC, env.amap.line_of(0, (set_index + 3 + index) % env.sets, 520 + index))
    await env.run_until(lambda: env.model.stats.get("done_kept", 0) > kept, 500, "an EvictClean keeping its tracker")
    env.log.info("with the Comp queue full an EvictClean keeps its tracker until its Comp is sent")

    # Let RSP out go, then everything drains
    env.ready["rspo"] = 0.8
    await env.drain()
    report(env, "DONE", "WAIT_LINE", "replays", "direct", "done_kept")


def counts_held(env):
    return sum(env.model.count)


@cocotb.test()
async def test_evict_beside_busy_trackers(dut):
    """An EvictClean at the head of the REQ buffer takes an eviction tracker at once while every
    request tracker is busy"""
    env = await start(dut, 11, generate=False)
    env.max_cycles = 20000
    for index, hart in enumerate(HARTS):
        env.hart_part[hart] = index % 2
    env.delays["mem"] = (300, 400)
    env.sets_used = list(range(env.sets))
    for index in range(P.NUM_TRK + 4):
        hart = HARTS[index % len(HARTS)]
        env.request(hart, RS, env.amap.line_of(0, index % env.sets, 300 + index))
    await env.run_until(lambda: env.model.free_count() == 0, 3000, "every request tracker in use")
    await env.run(10)
    assert env.req_fifo and env.req_fifo[0].op == RS, "the reads did not wait with every request tracker in use"

    # Put an EvictClean and a WriteBack of lines no request holds at the head, one after the other
    held = counts_held(env)
    for op, tag in ((EC, 900), (WB, 901)):
        takes = env.stats.get("evt_takes", 0)
        env.log.info("%s at the head with %d request trackers held", "EvictClean" if op == EC else "WriteBack", held)
        env.request(HARTS[7], op, env.amap.line_of(0, 9, tag), front=True)
        await env.step()
        assert env.stats.get("evt_takes", 0) == takes + 1, "the eviction was not taken in its first cycle at the head"
        assert env.model.free_count() == 0, "a request tracker came free, so the test proves nothing"
        assert counts_held(env) == held, "an eviction changed the partition counts"
        assert env.req_fifo and env.req_fifo[0].op == RS, "the reads behind did not stay at the head"
    await env.drain()
    report(env, "evt_takes", "direct")


@cocotb.test()
async def test_evict_trackers_exhausted(dut):
    """Every eviction tracker busy on a slow WriteData stops EvictClean at the head, and requests
    still take request trackers"""
    env = await start(dut, 12, generate=False)
    env.max_cycles = 20000
    env.p_fill_err = 0.0
    env.p_fence = 0.0
    env.p_look = 0.0
    env.sets_used = list(range(env.sets))
    lines = [(HARTS[index % len(HARTS)], env.amap.line_of(0, index % env.sets, 700 + index))
             for index in range(P.NUM_EVT)]

    # Make each hart the owner of its lines
    env.log.info("owners read %d lines unique", len(lines))
    for hart, line in lines:
        env.request(hart, RU, line)
    await env.drain()

    # Hold every eviction tracker on a WriteData that comes late
    env.delays["pull"] = (500, 600)
    for hart, line in lines:
        env.request(hart, WB, line)
    await env.run_until(lambda: env.model.evt_free_count() == 0, 2000, "every eviction tracker in use")
    env.log.info("every eviction tracker waits for its WriteData")

    # A read at the head still gets a request tracker
    takes = env.model.stats.get("takes", 0)
    env.request(HARTS[1], RS, env.amap.line_of(0, 3, 800), front=True)
    await env.run(3)
    assert env.model.stats.get("takes", 0) == takes + 1, "a read waited while only eviction trackers were busy"

    # An EvictClean at the head waits, with a request tracker on offer all the while
    env.request(HARTS[2], EC, env.amap.line_of(0, 4, 801), front=True)
    waits = env.stats.get("evt_waits", 0)
    for _ in range(40):
        await env.step()
        assert env.last_reservation["free"], "no request tracker offered while the EvictClean waits"
    assert env.req_fifo and env.req_fifo[0].op == EC, "the EvictClean did not wait at the head"
    assert env.stats.get("evt_waits", 0) >= waits + 40, "the EvictClean did not wait for an eviction tracker"
    assert env.model.evt_free_count() == 0, "an eviction tracker came free during the wait"
    await env.drain(limit=3000)
    report(env, "evt_takes", "evt_waits")


@cocotb.test()
async def test_evict_counts(dut):
    """EvictClean and WriteBack of a partition at its quota are taken and never counted against it"""
    env = await start(dut, 13, generate=False)
    env.max_cycles = 20000
    env.p_fill_err = 0.0
    env.p_fence = 0.0
    quota_hart = HARTS[3]
    env.hart_part[quota_hart] = 2
    env.quota[2] = 2
    env.sets_used = list(range(env.sets))

    # Two reads hold the partition at its quota of two on their CompAcks
    env.hold_acks.add(quota_hart)
    for tag in (600, 601):
        env.request(quota_hart, RS, env.amap.line_of(0, tag % env.sets, tag))
    await env.run_until(lambda: env.model.count[2] == 2 and env.acks_held(quota_hart), 2000,
                        "partition 2 at its quota")
    refusals = env.stats.get("refusals", 0)

    # Evictions of that partition's hart are taken and leave the count alone
    for op, tag in ((EC, 610), (WB, 611), (EC, 612), (WB, 613)):
        env.request(quota_hart, op, env.amap.line_of(0, tag % env.sets, tag))
    for _ in range(30):
        await env.step()
        assert env.model.count[2] == 2, f"partition 2 count {env.model.count[2]} while its evictions run"
    assert not env.req_fifo, "an eviction of a partition at its quota waited"
    assert env.stats.get("refusals", 0) == refusals, "an eviction was refused"
    assert env.stats.get("evt_takes", 0) >= 4, "the evictions took no eviction tracker"

    # A read of the partition is refused while the count stays at the quota
    if env.quota_en:
        env.request(quota_hart, RS, env.amap.line_of(0, 5, 620))
        await env.run_until(lambda: env.stats.get("refusals", 0) > refusals, 100, "the read refused at quota")
    env.hold_acks.discard(quota_hart)
    env.release_acks(quota_hart)
    await env.drain()
    report(env, "evt_takes", "direct")


def field(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


class ReleaseWatch:
    """Times the releases of trackers freed at S4 and of eviction trackers from their last wait"""

    # Worst case of the re-entry port, S1 to S4, the Comp through the response port when the
    # Comp queue is full, and the release port, in cycles in which RSP out has a credit
    GROUPS = 8
    GROUP_SIZE = 8
    BOUND = (GROUPS * GROUP_SIZE + 2) + 4 + (1 + (GROUP_SIZE - 1) * GROUPS * 4 + 3) + (GROUPS * GROUP_SIZE * 2 + 2)

    # Landing seen, Comp loaded and recorded, release state, then the two stages of the release port
    WRITEBACK_CYCLES = 5

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.freed_pipe = [None, None]
        self.direct = 0
        self.clock = {}
        self.line_wait = set()
        self.delays = {"landed": [], "woken": []}
        original = env._watch

        def watch():
            original()
            self.sample()

        env._watch = watch

    def sample(self):
        dut = self.dut
        now = self.env.cycle

        # A tracker freed at S4 is on its free list two cycles later
        ident = self.freed_pipe.pop(0)
        self.freed_pipe.append(None)
        if ident is not None:
            if ident < P.NUM_TRK:
                free = int(dut.u_alloc.al_free_q.value) >> ident & 1
            else:
                free = int(dut.u_alloc.al_evt_free_q.value) >> (ident - P.NUM_TRK) & 1
            assert free, f"cycle {now}: tracker {ident}, completed at S4 two cycles before, is not free"
            self.direct += 1

        start_valid = int(dut.tp_start_valid_i.value)
        start = int(dut.tp_start_i.value)
        start_trk = field(start, P.STF_TRK_LSB, P.TRK_W)
        mode = field(start, P.STF_MODE_LSB, P.STM_W)
        started = start_valid and mode != P.STM_UPDATED
        done_direct = int(dut.trk_done_direct.value)
        if done_direct:
            self.freed_pipe[1] = start_trk
        rel_valid = int(dut.trk_rel_valid.value)
        rel_id = int(dut.trk_rel_id.value)
        ddone_valid = int(dut.dt_ddone_valid_i.value)
        ddone = int(dut.dt_ddone_i.value)
        wake = int(dut.trk_wake_line.value)
        op_taken = not int(dut.trk_op_valid_o.value) or int(dut.tp_trk_op_ready_i.value)
        counted = int(dut.ig_rspo_ready_i.value) and op_taken

        # Follow every eviction tracker as the checker does
        for ident in range(P.NUM_TRK, P.NUM_TRK_ALL):
            here = started and start_trk == ident
            landed = ddone_valid and field(ddone, P.DDF_TRK_LSB, P.TRK_W) == ident and \
                field(ddone, P.DDF_KIND_LSB, P.DJK_W) == P.DJK_EXP_ARRAY
            woken = ident in self.line_wait and wake >> ident & 1
            released = (rel_valid and rel_id == ident) or (done_direct and start_trk == ident)
            if here:
                if mode == P.STM_WAIT_LINE:
                    self.line_wait.add(ident)
                else:
                    self.line_wait.discard(ident)
            elif woken:
                self.line_wait.discard(ident)
            if released or (here and (mode == P.STM_WAIT_LINE or
                                      (mode == P.STM_ACTIVE and field(start, P.STF_PULL_LSB, 1)))):
                if released and ident in self.clock:
                    kind, since, count = self.clock[ident]
                    self.delays[kind].append((now - since, count))
                self.clock.pop(ident, None)
            elif landed or woken:
                self.clock[ident] = ("landed" if landed else "woken", now, int(counted))
            elif ident in self.clock:
                kind, since, count = self.clock[ident]
                self.clock[ident] = (kind, since, count + int(counted))
                assert count + int(counted) <= self.BOUND, \
                    f"cycle {now}: eviction tracker {ident} not released {self.BOUND} counted cycles after its {kind}"

    def report(self, log):
        for kind, values in self.delays.items():
            if values:
                raw = sorted(v[0] for v in values)
                log.info("%s to release: %d releases, %d to %d cycles (median %d), at most %d counted", kind,
                         len(values), raw[0], raw[-1], raw[len(raw) // 2], max(v[1] for v in values))
        log.info("%d trackers freed at S4 were free in the next cycle", self.direct)


@cocotb.test()
async def test_release_cycles(dut):
    """Trackers completed at S4 are free two cycles later, and eviction trackers are released
    within the bound after their WriteData or the line ahead of them is gone"""
    env = await start(dut, 14)
    watch = ReleaseWatch(env)
    env.sets_used = [1, 6]
    env.tags = [1, 2, 3, 4]
    env.op_weights = {RS: 20, RU: 16, CU: 4, WB: 24, EC: 24, CS: 4, CI: 4, MI: 2}
    env.delays["ack"] = (5, 40)
    env.max_cycles = 16000
    await env.run(9000)
    await env.drain()
    report(env, "evt_takes", "direct", "WAIT_LINE")
    watch.report(env.log)
    assert watch.direct > 50, f"only {watch.direct} trackers were freed at S4"
    assert len(watch.delays["landed"]) >= 10, "too few WriteBacks released after their WriteData"
    assert len(watch.delays["woken"]) > 5, "too few eviction trackers released after a line ahead of them"


@cocotb.test()
async def test_writeback_release(dut):
    """A lone WriteBack from the owner releases its eviction tracker a fixed number of cycles after
    its data is written"""
    env = await start(dut, 15, generate=False)
    watch = ReleaseWatch(env)
    env.max_cycles = 20000
    env.p_fill_err = 0.0
    env.p_fence = 0.0
    env.p_look = 0.0
    env.ready = {name: 1.0 for name in env.ready}
    env.sets_used = list(range(env.sets))
    for index in range(12):
        hart = HARTS[index % len(HARTS)]
        line = env.amap.line_of(0, index % env.sets, 500 + index)
        env.log.info("round %d: hart %d reads line %#x unique, then writes it back", index, hart, line)
        env.request(hart, RU, line)
        await env.drain()
        env.request(hart, WB, line)
        await env.drain()
    watch.report(env.log)
    raw = [v[0] for v in watch.delays["landed"]]
    assert len(raw) == 12, f"{len(raw)} WriteBacks released after their WriteData, expected 12"
    assert all(v == ReleaseWatch.WRITEBACK_CYCLES for v in raw), \
        f"WriteBack releases {raw} cycles after the data write, expected {ReleaseWatch.WRITEBACK_CYCLES}"


@cocotb.test()
async def test_mem_waits(dut):
    """Reads and cleans told to wait for a write of their line, woken from the first cycle after the answer"""
    env = await start(dut, 14)
    env.op_weights = {RS: 30, RU: 10, CU: 2, WB: 4, EC: 4, CS: 10, CI: 8, MI: 4}
    env.p_mem_wait = 0.6
    env.wake_offsets = (1, 4)
    env.p_ret_noise = 0.05
    env.max_cycles = 16000
    await env.run(9000)
    await env.drain()
    report(env, "mem_waits", "mem_wakes", "wake_after_1", "wake_after_2", "wake_after_3", "wake_after_4",
           "ret_noise", "error_comps")
    stats = env.stats
    assert stats.get("mem_wakes", 0) > 200, "too few memory jobs woken by a retirement"
    for offset in range(1, 5):
        assert stats.get(f"wake_after_{offset}", 0) > 10, f"too few wakes {offset} cycles after the answer"


# Far atomics

def seed_row(env, line, state, sharers, way):
    """Put a line into the directory stand-in, as if earlier traffic had left it there"""
    env._write(env._row(env.amap.set_of(line)), way, line, state, sharers)


def row_of(env, line):
    return env._find(line)


def atomic_trackers(env):
    return [t for t in env.model.trk if t.state != "free" and t.operand is not None]


@cocotb.test()
async def test_atomic_flows(dut):
    """Atomics among random traffic on lines in every home state, fenced misses, failed fills and
    double-bit errors in the beat"""
    env = await start(dut, 16)
    env.op_weights = {RS: 20, RU: 8, CU: 4, WB: 6, EC: 8, CS: 2, CI: 2, MI: 1, AT: 25}
    env.p_fence = 0.05
    env.max_cycles = 16000
    await env.run(9000)
    await env.drain()
    report(env, "amo_ACTIVE", "amo_WAIT_LINE", "amo_I", "amo_S", "amo_E", "amo_O", "amo_M", "amo_fenced",
           "amo_pull_not_active", "amo_dbe", "amo_failed_clean", "amo_failed_dirty", "fill_errors", "amo_releases")


@cocotb.test()
async def test_atomic_waiting(dut):
    """An atomic that starts waiting for its line, a way or a writeback entry sends its DataPull from
    that first start and never again after its replay"""
    env = await start(dut, 17, generate=False)
    env.p_fence = 0.0
    env.p_fill_err = 0.0
    env.p_look = 0.0
    env.p_freed = 0.0
    helper, hart = HARTS[1], HARTS[2]
    checked = 0
    for kind, tag in (("line", 40), ("set", 41), ("wbb", 42)):
        line = env.amap.line_of(0, 5, tag)
        if kind == "wbb":
            env.p_wbb_slow = 1.0
        else:
            env.hold_acks.add(helper)
            if kind == "set":
                env.hart_mask[helper] = 0x0001
                env.hart_mask[hart] = 0x0001
                env.request(helper, RS, env.amap.line_of(0, 5, tag + 10))
            else:
                env.request(helper, RS, line)
            await env.run_until(lambda: env.acks_held(helper), 2000, "the holder waiting for its CompAck")
        env.log.info("atomic from hart %d on line %#x waits for its %s", hart, line, kind)
        env.request(hart, AT, line)
        await env.run_until(lambda: any(t.state == "waiting" for t in atomic_trackers(env)), 500,
                            "the atomic waiting")
        tracker = atomic_trackers(env)[0]
        await env.run_until(lambda: tracker.operand["pull"] is not None, 300, "the DataPull of the waiting atomic")
        assert tracker.state in ("waiting", "pipe"), f"the DataPull came in state {tracker.state}"
        env.log.info("tracker %d sent DataPull while %s", tracker.ident, tracker.state)
        if kind == "wbb":
            env.p_wbb_slow = 0.0
            env.ports["freed"].push(env.cycle + 5, 1)
        else:
            env.hold_acks.discard(helper)
            env.release_acks(helper)
        await env.drain()
        checked += 1
        env.hart_mask[helper] = 0xFFFF
        env.hart_mask[hart] = 0xFFFF
    report(env, "amo_WAIT_LINE", "amo_WAIT_SET", "amo_WAIT_WBB", "replays", "amo_releases")
    assert env.model.stats.get("amo_pull_not_active", 0) == checked, "a waiting atomic pulled after its replay"


@cocotb.test()
async def test_atomic_late_operand(dut):
    """Operands that come long after the line is in the slice hold the atomic job and the release,
    also after a failed fill"""
    env = await start(dut, 18, generate=False)
    env.p_fence = 0.0
    env.p_fill_err = 0.0
    env.p_look = 0.0
    env.p_amo_dbe = 0.0
    env.delays["operand"] = (250, 350)
    env.delays["mem"] = (4, 20)
    harts = HARTS[1:]
    lines = []
    for index, hart in enumerate(harts):
        line = env.amap.line_of(0, index % env.sets, 60 + index)
        if index % 2:
            seed_row(env, line, M, 0, index % P.NUM_WAYS)
        lines.append(line)
        env.request(hart, AT, line)
    await env.drain()
    env.p_fill_err = 1.0
    for index, hart in enumerate(harts):
        env.request(hart, AT, env.amap.line_of(0, index % env.sets, 80 + index))
    await env.drain()
    report(env, "amo_operand_late", "amo_late_after_fill_err")
    stats = env.model.stats
    assert stats["amo_operand_late"] == 2 * len(harts), \
        f"{stats['amo_operand_late']} of {2 * len(harts)} operands came after their line"
    assert stats["amo_late_after_fill_err"] == len(harts), "an operand came before a failed fill"
    for index in range(len(harts)):
        line = env.amap.line_of(0, index % env.sets, 80 + index)
        assert row_of(env, line) is None, f"line {line:#x} of a failed fill is installed"


# Home state before the atomic, data an E owner deposits, and whether the line is written invalid.
# An E line is kept whatever its owner answers, because the row does not record whether it got E or M.
DBE_CASES = (
    ("miss", I, False, True),
    ("S", S, False, True),
    ("E clean", E, False, False),
    ("E dirty", E, True, False),
    ("O", O, False, False),
    ("M", M, False, False),
)


@cocotb.test()
async def test_atomic_double_bit_error(dut):
    """A double-bit error in the beat writes the line invalid after a miss or on S, and leaves it M
    with no sharers on E, O and M"""
    env = await start(dut, 19, generate=False)
    env.p_fence = 0.0
    env.p_fill_err = 0.0
    env.p_look = 0.0
    env.p_amo_dbe = 1.0
    owner, hart = HARTS[3], HARTS[4]
    for index, (name, state, dirty, clean) in enumerate(DBE_CASES):
        line = env.amap.line_of(0, (2 * index) % env.sets, 90 + index)
        if state != I:
            sharers = 0 if state == M else (1 << owner) | ((1 << hart) if state in (S, O) else 0)
            seed_row(env, line, state, sharers, 3)
        env.p_dirty_data = 1.0 if dirty else 0.0
        env.log.info("atomic with a double-bit error on line %#x, %s before", line, name)
        env.request(hart, AT, line)
        await env.drain()
        row = row_of(env, line)
        if clean:
            assert row is None, f"{name}: line left {row} after a failed atomic on a clean copy"
        else:
            assert row is not None and row["state"] == M and row["sharers"] == 0, \
                f"{name}: line left {row} after a failed atomic on a dirty copy, expected M with no sharers"
    report(env, "amo_dbe", "amo_failed_clean", "amo_failed_dirty")
    stats = env.model.stats
    assert stats["amo_failed_clean"] == sum(1 for case in DBE_CASES if case[3]), "clean failures miscounted"
    assert stats["amo_failed_dirty"] == sum(1 for case in DBE_CASES if not case[3]), "dirty failures miscounted"


# Double-bit errors in reads of the slice copy

# Request, home state before it, whether the owner B and the sharer X are listed, and the row
# expected after the failed read (None for invalid). B answers a forward without a copy.
READ_DBE_CASES = (
    (RS, S, "", None),
    (RS, S, "X", (S, "X")),
    (RS, O, "X", (O, "X")),
    (RS, M, "", (M, "")),
    (RS, E, "B", None),
    (RU, S, "", None),
    (RU, S, "X", None),
    (RU, O, "X", (M, "")),
    (RU, M, "", (M, "")),
    (RU, E, "B", None),
    (CU, M, "", (M, "")),
)


@cocotb.test()
async def test_read_double_bit_error(dut):
    """A double-bit error in the slice copy read for a requester drops it from the row before the
    release: the line goes invalid after grant E, stays M{} after grant M, and loses the reader
    after grant S, with the CompAck before and after the error report"""
    env = await start(dut, 20, generate=False)
    env.p_fence = 0.0
    env.p_fill_err = 0.0
    env.p_look = 0.0
    env.p_read_dbe = 1.0
    env.fwd_choice = (0.0, 0.0, 1.0)
    owner, sharer, hart = HARTS[3], HARTS[5], HARTS[4]
    names = {"B": owner, "X": sharer}
    for order, delays in (("error first", ((1, 3), (20, 30))), ("CompAck first", ((15, 20), (1, 1)))):
        env.delays["data"], env.delays["ack"] = delays
        for index, (op, state, listed, after) in enumerate(READ_DBE_CASES):
            tag = 100 + index + (20 if order == "CompAck first" else 0)
            line = env.amap.line_of(0, (3 * index) % env.sets, tag)
            sharers = sum(1 << names[name] for name in listed)
            seed_row(env, line, state, sharers, index % P.NUM_WAYS)
            env.log.info("%s, %s from hart %d on line %#x in %s{%#x}", order, OP_NAMES[op], hart, line,
                         STATE_NAMES[state], sharers)
            env.request(hart, op, line)
            await env.drain()
            row = row_of(env, line)
            if after is None:
                assert row is None or row["state"] == I, f"line {line:#x} left {row}, expected invalid"
            else:
                expected = (after[0], sum(1 << names[name] for name in after[1]))
                assert row is not None and (row["state"], row["sharers"]) == expected, \
                    f"line {line:#x} left {row}, expected {STATE_NAMES[expected[0]]}{{{expected[1]:#x}}}"
    report(env, "read_dbe", "read_failed_E", "read_failed_M", "read_failed_S", "read_failed_ack_first", "dirupds")
    stats = env.model.stats
    assert stats["read_failed_E"] == 2 * sum(1 for case in READ_DBE_CASES if case[3] is None), \
        "failed reads granted E miscounted"


@cocotb.test()
async def test_read_errors_random(dut):
    """Random traffic in which reads of the slice copy find double-bit errors, with later requests
    queued on the same lines"""
    env = await start(dut, 21)
    env.sets_used = [2, 5]
    env.tags = list(range(1, 7))
    env.p_read_dbe = 0.3
    env.max_cycles = 16000
    await env.run(8000)
    await env.drain()
    report(env, "read_dbe", "read_failed_E", "read_failed_M", "read_failed_S", "read_failed_ack_first",
           "WAIT_LINE", "replays", "dirupds")


# CompAcks that no tracker waits for

def tracker_of(env, hart, line):
    tracker = holder_of(env, hart, line)
    assert tracker is not None, f"no tracker holds line {line:#x} for hart {hart}"
    return tracker.ident


async def read_holding_ack(env, hart, line):
    """A ReadShared of a new line whose requester holds its CompAck"""
    env.hold_acks.add(hart)
    env.request(hart, RS, line)
    await env.run_until(lambda: env.only_ack_left(hart, line), 2000, f"hart {hart} holding its CompAck")
    return tracker_of(env, hart, line)


@cocotb.test()
async def test_stray_ack_wrong_hart(dut):
    """A CompAck from a hart that the tracker did not serve leaves the tracker waiting"""
    env = await start(dut, 31, generate=False)
    env.p_fence = 0.0
    env.p_fill_err = 0.0
    owner, stray = HARTS[2], HARTS[5]
    line = env.amap.line_of(0, 1, 3)
    ident = await read_holding_ack(env, owner, line)
    env.log.info("tracker %d waits for the CompAck of hart %d, hart %d sends one", ident, owner, stray)
    env.stray_ack(stray, ident, env.cycle + 1)
    await env.run(60)
    assert env.model.trk[ident].state == "active", f"tracker {ident} left its flow on a stray CompAck"
    env.log.info("tracker %d still waits, releasing the real CompAck", ident)
    env.release_acks(owner)
    env.hold_acks.discard(owner)
    await env.drain()
    report(env, "stray_acks")


@cocotb.test()
async def test_stray_ack_not_waiting(dut):
    """CompAcks naming a free tracker, a tracker that needs none or an eviction tracker are dropped"""
    env = await start(dut, 32, generate=False)
    env.p_fence = 0.0
    env.p_fill_err = 0.0
    env.p_look = 1.0
    owner, cleaner = HARTS[1], HARTS[6]
    read_line = env.amap.line_of(0, 2, 4)
    clean_line = env.amap.line_of(0, 3, 5)
    ident = await read_holding_ack(env, owner, read_line)

    # Clean held active by its flush wait, which needs no CompAck
    env.delays["mem"] = (200, 200)
    env.request(cleaner, CS, clean_line)
    await env.run_until(lambda: holder_of(env, cleaner, clean_line) is not None and
                        holder_of(env, cleaner, clean_line).state == "active", 400, "clean active")
    clean_trk = tracker_of(env, cleaner, clean_line)
    free = [t.ident for t in env.model.trk[:P.NUM_TRK] if t.state == "free"]
    strays = [(cleaner, clean_trk, "a clean's tracker"), (owner, clean_trk, "a clean's tracker"),
              (owner, free[0], "a free tracker"), (owner, P.NUM_TRK, "the first eviction tracker"),
              (owner, P.NUM_TRK_ALL - 1, "the last eviction tracker")]
    for offset, (hart, target, what) in enumerate(strays):
        env.log.info("hart %d sends a CompAck naming %s (%d)", hart, what, target)
        env.stray_ack(hart, target, env.cycle + 1 + 2 * offset)
    await env.run(40)
    assert env.model.trk[ident].state == "active", f"tracker {ident} lost its wait"
    assert env.model.trk[clean_trk].state == "active", f"clean tracker {clean_trk} ended early"
    env.release_acks(owner)
    env.hold_acks.discard(owner)
    await env.drain()
    report(env, "stray_acks")
    assert env.stats["stray_acks"] == len(strays)


# Failed writes reaching cleans queued behind another tracker of their line

async def queued_clean(dut, salt, op, ends_active):
    env = await start(dut, salt, generate=False)
    env.p_fence = 0.0
    env.p_flush_err = 0.0
    env.p_mem_wait = 0.0
    env.p_ret_noise = 0.0
    env.p_look = 1.0
    env.delays["mem"] = (120, 120)
    first, second = HARTS[3], HARTS[7]
    line = env.amap.line_of(0, 1, 7)

    env.request(first, CS, line)
    await env.run_until(lambda: holder_of(env, first, line) is not None and
                        holder_of(env, first, line).state == "active", 400, "first clean active")
    env.log.info("hart %d cleans line %#x with its flush wait pending", first, line)
    # The queued request replays into an S4 completion unless a pending write is found again
    env.p_look = 1.0 if ends_active else 0.0
    await env.run(20)
    env.request(second, op, line)
    await env.run_until(lambda: holder_of(env, second, line) is not None and
                        holder_of(env, second, line).state == "waiting", 400, "second request waiting")
    waiter = holder_of(env, second, line)
    env.log.info("hart %d's %s waits on tracker %d, failing a write of the line", second,
                 OP_NAMES[op], waiter.ident)
    await env.run(20)
    env.fail_write(line, env.cycle + 1)
    await env.run(2)
    assert waiter.state == "waiting", "the queued request stopped waiting before the failure"
    await env.drain()
    report(env)
    return env


def check_err_comps(env, expected):
    got = env.stats.get("error_comps", 0)
    assert got == expected, f"{got} Comps with err, expected {expected}"


@cocotb.test()
async def test_wfail_queued_clean_shared_active(dut):
    """A CleanShared waiting for its line keeps a failed write into its active flow"""
    check_err_comps(await queued_clean(dut, 40, CS, True), 2)


@cocotb.test()
async def test_wfail_queued_clean_shared_done(dut):
    """A CleanShared waiting for its line keeps a failed write into its Comp at S4"""
    check_err_comps(await queued_clean(dut, 41, CS, False), 2)


@cocotb.test()
async def test_wfail_queued_clean_invalid_active(dut):
    """A CleanInvalid waiting for its line keeps a failed write into its active flow"""
    check_err_comps(await queued_clean(dut, 42, CI, True), 2)


@cocotb.test()
async def test_wfail_queued_clean_invalid_done(dut):
    """A CleanInvalid waiting for its line keeps a failed write into its Comp at S4"""
    check_err_comps(await queued_clean(dut, 43, CI, False), 2)


@cocotb.test()
async def test_wfail_queued_make_invalid(dut):
    """A MakeInvalid waiting for its line gets no err from a write that failed meanwhile"""
    check_err_comps(await queued_clean(dut, 44, MI, True), 1)


# Failed writes reported between a clean's take and its first lookup

TAKE_TO_S1 = 5


@cocotb.test()
async def test_wfail_before_first_lookup(dut):
    """A CleanShared or CleanInvalid gets err from a write of its line whose failure is reported
    from the fourth cycle after its take up to its first lookup, and none from a report that
    answers a B response taken by its decode, whether it completes at S4 or starts active"""
    env = await start(dut, 45, generate=False)
    env.p_fence = 0.0
    env.p_flush_err = 0.0
    env.p_mem_wait = 0.0
    env.p_ret_noise = 0.0
    env.delays["mem"] = (10, 20)
    env.take_to_s1 = TAKE_TO_S1
    # The first lookup comes one cycle after the request is ready for S1
    window = TAKE_TO_S1 + 1
    hart = HARTS[2]
    cases = []
    tag = 1
    for op in (CS, CI):
        for active in (False, True):
            for offset in range(window + 1):
                line = env.amap.line_of(0, tag % 4, 1 + tag // 4)
                tag += 1
                cases.append((op, active, offset, line))

    # Run each case on its own line, with the failure at its offset from the take
    for op, active, offset, line in cases:
        env.p_look = 1.0 if active else 0.0
        env.fail_after_take[line] = (offset,)
        env.request(hart, op, line)
        env.log.info("%s of line %#x, %s, write fails %d cycles after the take", OP_NAMES[op], line,
                     "active" if active else "done at S4", offset)
        await env.drain()

    # Check the window and every Comp. A report more than WFAIL_LAG cycles after the take
    # answers a B response taken after the decode.
    wrong = []
    for op, active, offset, line in cases:
        takes = env.take_cycles.get(line, [])
        looks = env.look_cycles.get(line, [])
        assert len(takes) == 1 and len(looks) == 1, f"line {line:#x}: takes {takes}, first lookups {looks}"
        assert looks[0] - takes[0] == window, f"line {line:#x}: first lookup {looks[0] - takes[0]} cycles " \
                                              f"after the take, expected {window}"
        errs = env.comp_errs.get(line, [])
        assert len(errs) == 1, f"line {line:#x}: Comps with err {errs}"
        expected = int(offset > WFAIL_LAG)
        if errs[0] != expected:
            wrong.append(f"{OP_NAMES[op]} {'active' if active else 'done'} offset {offset}: err {errs[0]}")
    report(env, "comps")
    assert not wrong, f"Comps with the wrong err: {', '.join(wrong)}"
    check_err_comps(env, sum(1 for case in cases if case[2] > WFAIL_LAG))
