# Tracker quotas, refusals, credit grants and granted resends

import os
import sys

import cocotb

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from tb.scenario import covered, directed_config, start  # noqa: E402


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
