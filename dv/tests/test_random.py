# Random traffic on fixed seeds with back-pressure

import os
import sys

import cocotb

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from tb.env import EnvConfig  # noqa: E402
from tb.hart import HartConfig  # noqa: E402
from tb.memory import MemoryConfig  # noqa: E402
from tb.mesh import MeshConfig  # noqa: E402
from tb.scenario import covered, read_cases, start  # noqa: E402
from tb.traffic import DEFAULT_MIX, RandomTraffic  # noqa: E402

CASES = {row[0]: row for row in read_cases("random.txt")}
PLACEMENT_CASES = {row[0]: row for row in read_cases("placement.txt")}


# Take the runner's seed at collection, because each test runs with one mixed with its own name
RUNNER_SEED = cocotb.RANDOM_SEED


def traffic_seed(seed):
    # A seed given to the runner replaces the case's own, and the runner's default of 1 keeps it
    return RUNNER_SEED if RUNNER_SEED != 1 else int(seed)


MESH = {
    "normal": lambda: MeshConfig(latency=(1, 10), stall_chance=0.0),
    "stall": lambda: MeshConfig(latency=(1, 16), stall_chance=0.08, stall_cycles=(1, 30), out_depth=4,
                                credit_delay=(0, 8)),
}


def pool(env, kind):
    # A few contended sets in each slice, or many sets with more lines than ways
    if kind == "small":
        return [env.line(s, 5 + k % 3, 4000 + k) for s in range(2) for k in range(10)]
    return [env.line(s, 10 + k % 12, 5000 + k) for s in range(2) for k in range(48)]


@cocotb.test()
@cocotb.parametrize(case=sorted(CASES))
async def test_random(dut, case):
    """Random mix of every request type from eight harts"""
    name, seed, memory, mesh, ops, lines, quota, *atomics = CASES[case]
    mix = dict(DEFAULT_MIX, atomic=int(atomics[0])) if atomics else None
    seed = traffic_seed(seed)
    config = EnvConfig(seed=seed, mesh=MESH[mesh](),
                       hart=HartConfig(delay=(0, 6), capacity=8, max_outstanding=6, think=(0, 6)),
                       memory=MemoryConfig(backpressure=memory), max_cycles=600_000)
    env = await start(dut, f"random_{name}", config)
    harts = env.agents()
    if quota != "-":
        # Half of the harts share a partition with a small quota
        for agent in harts[::2]:
            await env.apb.set_partition(agent.hart, 1)
        await env.apb.set_quota(1, int(quota))
    lines_used = pool(env, lines)
    env.preload(lines_used)
    traffic = RandomTraffic(env, lines_used, int(ops), mix=mix)
    for agent in harts:
        agent.start_traffic(traffic)
    await env.wait_for(traffic.done, limit=500_000, step=128)
    await env.finish()
    model = env.model
    env.log.info(f"{name}: {model.completed} transactions, {len(model.coverage)} model rows seen")
    if mix is not None:
        check_atomics(env, name)
    if quota != "-" and model.coverage.get(("RetryAck", "ReadShared"), 0) + \
            model.coverage.get(("RetryAck", "ReadUnique"), 0) == 0 and env.quota_en:
        env.log.warning(f"{name}: no request was refused for quota")


def check_atomics(env, name):
    # Check the answers that the build allows
    model = env.model
    written = model.checked["atomic"]
    disabled = covered(env, "Atomic error", "AMO_EN = 0")
    at_decode = sum(count for key, count in model.coverage.items() if key[0] == "Atomic error" and
                    key[1] in ("reserved operation", "reserved size", "misaligned offset"))
    env.log.info(f"{name}: {written} AtomicData checked, {at_decode} invalid and {disabled} disabled atomics "
                 f"answered at decode")
    if env.amo_en and (written == 0 or at_decode == 0 or disabled):
        raise AssertionError(f"{name}: expected AtomicData and invalid atomics answered at decode, saw {written} "
                             f"AtomicData, {at_decode} invalid and {disabled} disabled atomics")
    if not env.amo_en and (written or disabled == 0):
        raise AssertionError(f"{name}: with atomics left out of the build every Atomic must get an error Comp, "
                             f"saw {written} AtomicData and {disabled} error Comps")


# Narrow masks, most of them disjoint, so that fills and stashes of one set compete for few ways
PLACEMENT_MASKS = (0x0003, 0x000C, 0x0030, 0x00C0, 0x0F00, 0xF000, 0x0001, 0x0100)
PLACEMENT_MIX = {"load": 28, "store": 20, "evict": 10, "read_unique": 4, "upgrade": 4, "stash": 18,
                 "make_invalid": 2, "clean_invalid": 2, "mask": 3}

# Victims and tight placements a run must reach, and the rounds of traffic it may take to reach them
PLACEMENT_MIN_CHECKS = 10
PLACEMENT_MAX_ROUNDS = 4


@cocotb.test()
async def test_random_placement(dut):
    """Stashes and fills under narrow masks: every victim lies in a way that the evicting request may fill"""
    name, seed, memory, mesh, ops, lines = PLACEMENT_CASES["placement"]
    seed = traffic_seed(seed)
    config = EnvConfig(seed=seed, mesh=MESH[mesh](),
                       hart=HartConfig(delay=(0, 6), capacity=8, max_outstanding=6, think=(0, 6),
                                       stash_accept=0.5),
                       memory=MemoryConfig(backpressure=memory), max_cycles=600_000)
    env = await start(dut, f"random_{name}", config)
    harts = env.agents()
    for agent, mask in zip(harts, PLACEMENT_MASKS):
        await env.done(agent.op_mask(mask))
    lines_used = [env.line(s, 40 + k % 4, 6000 + k) for s in range(2) for k in range(int(lines))]
    env.preload(lines_used)

    # Add rounds of traffic until enough victims were matched to the request that evicted them
    # The reduced build has no stashes and can match fewer victims than the minimum in one round.
    for round_index in range(1, PLACEMENT_MAX_ROUNDS + 1):
        traffic = RandomTraffic(env, lines_used, int(ops), mix=PLACEMENT_MIX, masks=list(PLACEMENT_MASKS))
        for agent in harts:
            agent.start_traffic(traffic)
        await env.wait_for(traffic.done, limit=500_000, step=128)
        matched = covered(env, "placement", "victim of a fill or stash")
        env.log.info(f"{name}: round {round_index} issued, {matched} victims matched so far")
        if matched >= PLACEMENT_MIN_CHECKS:
            break

    await env.finish()
    checked = covered(env, "placement", "victim of a fill or stash")
    placement = env.model.placement
    stashed = sum(count for key, count in env.model.coverage.items() if key[:1] == ("Stash",) and len(key) == 3)
    env.log.info(f"{name}: {checked} victims checked against the mask of the request that evicted them, "
                 f"{placement.checks} placements judged against the lines proven beside them, {placement.tight} "
                 f"of them with every way of a mask group proven full, {stashed} stashes served")
    # Guard against a run in which the checks never applied
    if checked < PLACEMENT_MIN_CHECKS:
        raise AssertionError(f"only {checked} victims could be matched to the request that evicted them "
                             f"in {round_index} rounds of traffic")
    if placement.tight < PLACEMENT_MIN_CHECKS:
        raise AssertionError(f"only {placement.tight} placements met a mask group whose every way was proven full")

