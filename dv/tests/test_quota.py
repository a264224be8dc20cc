# Tracker quotas, refusals, credit grants and granted resends

import os
import sys

import cocotb

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from tb import flits  # noqa: E402
from tb.hart import HartConfig  # noqa: E402
from tb.memory import MemoryConfig  # noqa: E402
from tb.scenario import covered, directed_config, gate_from_hart, set_masks, start  # noqa: E402
from tb.watchers import GrantWatch, StreamReads  # noqa: E402


@cocotb.test()
async def test_quota_grants(dut):
    """A partition at its quota is refused and granted back; raising the quota with a blocked head still ends"""
    env = await start(dut, "quota_grants", directed_config(81))
    harts = env.agents()
    crowd, outsider = harts[:7], harts[7]
    for agent in crowd:
        await env.apb.set_partition(agent.hart, 1)
    await env.apb.set_partition(outsider.hart, 2)
    await env.apb.set_quota(1, 2)
    lines = [env.line(k % 2, 500 + k % 40, 5000 + k) for k in range(7 * 12 + 16)]
    env.preload(lines)

    # Twelve reads from each hart of the partition, and a mask update in the middle
    txns = []
    for round_index in range(12):
        for index, agent in enumerate(crowd):
            txns.append(agent.op_load(lines[round_index * 7 + index]))
        if round_index == 4:
            for agent in crowd[:3]:
                txns.extend(agent.op_mask(0x0FFF))
    await env.sched.cycles(400)

    # Open the quota while requests of another partition arrive
    await env.apb.set_quota(1, 48)
    txns.extend(outsider.op_load(line) for line in lines[-16:])
    await env.done([t for t in txns if t is not None], limit=100_000)
    await env.drain()
    if env.quota_en:
        refused = sum(count for key, count in env.model.coverage.items() if key[0] == "RetryAck")
        if refused == 0 or covered(env, "CreditGrant") == 0:
            raise AssertionError(f"no refusal and grant were seen ({refused} refusals)")
        env.log.info(f"{refused} refusals, {covered(env, 'CreditGrant')} credit grants")
    await env.apb.set_quota(1, 48)
    await env.finish()


@cocotb.test()
async def test_mask_update_owed(dut):
    """A MaskUpdate sent behind a refused read is refused, resent after the granted resend, and the read fills
    under the old mask"""
    env = await start(dut, "mask_update_owed", directed_config(83))
    harts = env.agents()
    hart, holder, first_owner, second_owner = harts[0], harts[1], harts[2], harts[3]
    await env.apb.set_partition(hart.hart, 1)
    await env.apb.set_partition(holder.hart, 1)
    await env.apb.set_quota(1, 1)
    await set_masks(env, [first_owner], 0x0001)
    await set_masks(env, [second_owner], 0x0002)
    for slice_index in range(2):
        await set_masks(env, [hart], 0x0001)
        set_index = 40 + slice_index
        in_way0, in_way1, refused_line, later_line = (env.line(slice_index, set_index, 8300 + k) for k in range(4))
        held_line = env.line(slice_index, 90, 8310)
        env.preload([in_way0, in_way1, refused_line, later_line, held_line])

        # Ways 0 and 1 of the set hold lines of two other harts
        await env.done(first_owner.op_load(in_way0))
        await env.done(second_owner.op_load(in_way1))

        # The holder keeps partition 1 at its quota
        ack_gate = gate_from_hart(env, holder.hart, flits.RSPI, flits.COMP_ACK)
        held = holder.op_load(held_line)
        await ack_gate.wait_parked(1)

        # The read and the MaskUpdate leave together, before the RetryAck is back
        retries_before = covered(env, "RetryAck", "MaskUpdate")
        read = hart.op_load(refused_line)
        masks = hart.op_mask(0x0002)
        await env.sched.cycles(300)
        if env.quota_en:
            if read.refused == 0:
                raise AssertionError("the read of a partition at its quota was not refused")
            if covered(env, "RetryAck", "MaskUpdate") == retries_before:
                raise AssertionError("the MaskUpdate from a hart that owes a refused request was not refused")
            if read.done.is_set() or masks[slice_index].done.is_set():
                raise AssertionError("the refused read or the refused MaskUpdate completed before the grant")
        ack_gate.release()
        await env.done([held, read] + masks)
        await env.drain()

        # The old mask allows way 0 only
        if first_owner.state(in_way0) != "I" or second_owner.state(in_way1) == "I":
            raise AssertionError(f"the refused read did not fill under the old mask: way 0 line held "
                                 f"{first_owner.state(in_way0)}, way 1 line held {second_owner.state(in_way1)}")

        # A read decoded after the MaskUpdate takes way 1
        await env.done(hart.op_load(later_line))
        await env.drain()
        if second_owner.state(in_way1) != "I":
            raise AssertionError("a read decoded after the MaskUpdate did not use the new mask")
    await env.finish()


@cocotb.test()
async def test_stream_quota(dut):
    """Streams asking for more than 48 trackers a slice, with every partition at its quota, all progress"""
    config = directed_config(84)
    config.hart = HartConfig(delay=(0, 2), capacity=24, max_outstanding=16, think=(0, 0), stash_accept=1.0)
    config.memory = MemoryConfig(rd_lat=72, wr_lat=72, backpressure="reorder")
    env = await start(dut, "stream_quota", config)
    grants = GrantWatch(env)
    harts = env.agents()

    # Four partitions of two harts; the quotas add up to more than 48
    quotas = {1: 6, 2: 10, 3: 14, 4: 24}
    for index, agent in enumerate(harts):
        await env.apb.set_partition(agent.hart, 1 + index // 2)
    for part, quota in quotas.items():
        await env.apb.set_quota(part, quota)

    # Each hart streams its own lines, a quarter of them written
    lines_per_hart = 300
    streams = StreamReads(env, [agent.hart for agent in harts], lines_per_hart, 1 << 22, write_share=0.25)
    started = env.sched.now()
    for agent in harts:
        agent.start_traffic(streams)
    finished = {}
    while len(finished) < len(harts):
        await env.sched.cycles(64)
        env.raise_errors()
        for agent in harts:
            if agent.hart not in finished and agent.outstanding == 0 and \
                    len(streams.txns[agent.hart]) == lines_per_hart:
                finished[agent.hart] = env.sched.now() - started
        if env.sched.now() - started > 200_000:
            raise AssertionError(f"streams did not finish, finished so far {finished}")
    await env.drain()
    worst = streams.check_latency(env)
    env.log.info(f"stream end cycle per hart {finished}")
    env.log.info(f"worst request latency per hart {worst}")
    refused = sum(count for key, count in env.model.coverage.items() if key[0] == "RetryAck")
    env.log.info(f"{refused} refusals, {grants.grant_count} credit grants, {grants.round_robin_checked} grants "
                 f"checked for order, at most {grants.most_open} open at once")
    if env.quota_en and (refused == 0 or grants.grant_count == 0):
        raise AssertionError(f"the partitions never reached their quotas ({refused} refusals)")
    if env.quota_en:
        check_planted_grant(env, grants, 1, quotas[1])
    else:
        env.log.info("quotas are not built, so no grant was recorded and the planted grant check is skipped")
    await env.finish()


def check_planted_grant(env, grants, part, quota):
    """Replay the recorded port events into a fresh grant check, then again with extra grants planted"""
    events = list(grants.events)
    slices = env.amap.num_slices

    # Replay the run as recorded, noting where the partition's counted trackers peak
    replay = GrantWatch.offline(slices, env.model.hart_part, env.model.quota_log)
    peak, peak_index, peak_msg = -1, None, None
    for index, event in enumerate(events):
        replay.replay([event])
        direction, slice_index, msg = event
        if direction == "out" and msg.ch == flits.RSPO and msg.op == flits.CREDIT_GRANT and \
                replay.part_of(msg.hart) == part:
            open_grants, held = replay.counted(slice_index, part)
            if len(open_grants) + len(held) > peak:
                peak, peak_index, peak_msg = len(open_grants) + len(held), index, msg
    if replay.failures:
        raise AssertionError(f"the replayed run failed the grant check: {replay.failures[0]}")
    if replay.grant_count != grants.grant_count:
        raise AssertionError(f"the replay saw {replay.grant_count} credit grants, the run {grants.grant_count}")
    if peak_msg is None:
        raise AssertionError(f"no credit grant of partition {part} was recorded")
    env.log.info(f"replayed {len(events)} port events, partition {part} peaked at {peak} of its quota of {quota} "
                 f"trackers at cycle {peak_msg.cycle} in slice {events[peak_index][1]}")

    # Plant just enough extra grants beside the peak to pass the quota
    extra = quota - peak + 1
    planted = []
    for _ in range(extra):
        msg = flits.Msg(flits.RSPO, op=flits.CREDIT_GRANT, hart=peak_msg.hart)
        msg.cycle = peak_msg.cycle
        planted.append(("out", events[peak_index][1], msg))
    mutant = GrantWatch.offline(slices, env.model.hart_part, env.model.quota_log)
    mutant.replay(events[:peak_index + 1] + planted + events[peak_index + 1:])
    over = [text for text in mutant.failures if f"partition {part} reserved or held, above its quota" in text]
    if not over:
        raise AssertionError(f"{extra} planted credit grants of partition {part} at cycle {peak_msg.cycle} were "
                             f"not caught; failures {mutant.failures[:2]}")
    env.log.info(f"{extra} planted credit grants were caught: {over[0]}")
