# FIFO unit tests

import cocotb

from fifo_env import FifoEnv, read_fifo_cases

CASES = read_fifo_cases()

# Rates that a burst phase draws from, and its length in cycles
BURST_RATES = (0.0, 0.2, 0.5, 0.8, 1.0)
BURST_CYCLES = (32, 400)

# Cycles allowed to drain a full FIFO at one pop a cycle
DRAIN_SLACK = 16


async def start_env(dut, seed):
    env = FifoEnv(dut, seed)
    await env.start()
    return env


@cocotb.test()
async def test_fill_drain(dut):
    """Fill to capacity and drain, three times over so that both pointers wrap"""
    env = await start_env(dut, 2100)
    for round_index in range(3):
        for _ in range(env.depth + 8):
            await env.step(1.0, 0.0)
        held = len(env.reference.entries)
        assert held == env.depth, f"round {round_index}: {held} entries taken, capacity is {env.depth}"

        # Hold a full FIFO against a waiting writer and a stalled reader
        for _ in range(20):
            await env.step(1.0, 0.0)
        await env.drain(env.depth + DRAIN_SLACK)
        env.report(f"round {round_index}")
    assert env.stats["pops"] == 3 * env.depth + 3, f"{env.stats['pops']} pops"


@cocotb.test()
@cocotb.parametrize(case=tuple(CASES))
async def test_random(dut, case):
    """Random pushes and pops with backpressure, checked against the reference"""
    row = CASES[case]
    env = await start_env(dut, row["seed"])
    push_rate = pop_rate = 0.0
    phase_left = 0
    reset_pending = row["reset"] is not None

    for cycle in range(row["cycles"]):
        # Redraw the burst rates at the end of each phase
        if phase_left == 0:
            push_rate = env.random.choice(BURST_RATES) if row["push"] == "burst" else float(row["push"])
            pop_rate = env.random.choice(BURST_RATES) if row["pop"] == "burst" else float(row["pop"])
            phase_left = env.random.randint(*BURST_CYCLES)
        phase_left -= 1

        # Reset in mid-traffic once entries sit behind the output stage
        if reset_pending and cycle >= row["reset"] and len(env.reference.entries) > env.depth // 4:
            env.report(f"{case} before reset")
            await env.reset(check_now=True)
            reset_pending = False

        await env.step(push_rate, pop_rate)
        if cycle % 2000 == 1999:
            env.report(case)

    assert not reset_pending, f"the FIFO never held {env.depth // 4 + 1} entries after cycle {row['reset']}"
    await env.drain(env.depth + DRAIN_SLACK)
    env.report(f"{case} drained")
    assert env.stats["pushes"] > env.depth, f"only {env.stats['pushes']} pushes"
    stats = env.stats
    assert stats["pops"] + stats["lost"] == stats["pushes"], "pushes and pops do not balance"
