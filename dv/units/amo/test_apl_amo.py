# Atomic unit tests

import cocotb

from amo_env import OPS, P, AmoEnv, Job

EDGES = {
    4: [0, 1, 2, 0x7FFFFFFE, 0x7FFFFFFF, 0x80000000, 0x80000001, 0xFFFFFFFE, 0xFFFFFFFF],
    8: [0, 1, 0xFFFFFFFF, 0x100000000, 0x7FFFFFFFFFFFFFFF, 0x8000000000000000, 0x80000000FFFFFFFF,
        0xFFFFFFFF00000000, 0xFFFFFFFFFFFFFFFF],
}


async def setup(dut):
    env = AmoEnv(dut, dut._log)
    await env.begin()
    return env


def batches(jobs, size=P.NUM_TRK):
    for first in range(0, len(jobs), size):
        yield jobs[first:first + size]


def place(beat, offset, size, value):
    shift = 8 * (offset % 32)
    mask = ((1 << (8 * size)) - 1) << shift
    return (beat & ~mask) | ((value << shift) & mask)


@cocotb.test()
async def test_every_operation(dut):
    """Every operation at both sizes and every aligned offset, one job a cycle"""
    env = await setup(dut)
    jobs = []
    for op in OPS:
        for size in (4, 8):
            for offset in range(0, 64, size):
                trk = len(jobs) % P.NUM_TRK
                jobs.append(Job(trk, op, size, offset, env.rng.getrandbits(64), env.rng.getrandbits(P.DATA_W)))
    for index, batch in enumerate(batches(jobs)):
        await env.run(batch, f"operation batch {index}")

    # The read slots see offset bit 5 of every tracker's atomic
    last = {job.trk: job for job in jobs}
    for trk in sorted(last):
        env.looks.append(trk)
    await env.cycles(len(last) + 2)
    for trk, beat in env.look_results:
        assert beat == last[trk].offset >> 5, f"tracker {trk}: beat {beat} for offset {last[trk].offset}"
    env.log.info("cycle %d: %d jobs and %d beat look-ups checked", env.cycle, len(jobs), len(env.look_results))


@cocotb.test()
async def test_signed_unsigned_edges(dut):
    """Every pair of edge values through add, the compares and swap at both sizes"""
    env = await setup(dut)
    jobs = []
    for size, values in EDGES.items():
        for op in ("add", "min", "max", "minu", "maxu", "swap"):
            for old in values:
                for operand in values:
                    offset = env.rng.randrange(0, 64, size)
                    beat = place(env.rng.getrandbits(P.DATA_W), offset, size, old)
                    # Let the operand's unused high half differ from its sign
                    high = env.rng.getrandbits(32) << 32 if size == 4 else 0
                    jobs.append(Job(len(jobs) % P.NUM_TRK, op, size, offset, operand | high, beat))
    for index, batch in enumerate(batches(jobs)):
        await env.run(batch, f"edge batch {index}")
    env.log.info("cycle %d: %d edge jobs checked", env.cycle, len(jobs))


@cocotb.test()
async def test_bit_errors(dut):
    """Single flips are corrected into the written beat, two flips in a word flag the job"""
    env = await setup(dut)
    if not env.ecc:
        # Without check bits the row is the beat alone and nothing is flagged
        assert env.row_w == P.DATA_W
        job = Job(0, "add", 8, 8, 5, env.rng.getrandbits(P.DATA_W))
        await env.run([job], "job without check bits")
        return
    row_w = env.row_w
    jobs = []
    for case in range(192):
        size = (4, 8)[case % 2]
        offset = env.rng.randrange(0, 64, size)
        target = (offset % 32) // 8
        kind = case % 6
        if kind == 0:
            flips = [64 * target + env.rng.randrange(64)]
        elif kind == 1:
            flips = [P.DATA_W + 8 * target + env.rng.randrange(8)]
        elif kind == 2:
            other = (target + 1 + env.rng.randrange(3)) % 4
            flips = [64 * other + env.rng.randrange(64), P.DATA_W + 8 * target + env.rng.randrange(8)]
        elif kind == 3:
            flips = [64 * target + b for b in env.rng.sample(range(64), 2)]
        elif kind == 4:
            flips = [64 * target + env.rng.randrange(64), P.DATA_W + 8 * target + env.rng.randrange(8)]
        else:
            word = env.rng.randrange(4)
            flips = [P.DATA_W + 8 * word + b for b in env.rng.sample(range(8), 2)]
        assert all(position < row_w for position in flips)
        op = list(OPS)[case % len(OPS)]
        jobs.append(Job(case % P.NUM_TRK, op, size, offset, env.rng.getrandbits(64),
                        env.rng.getrandbits(P.DATA_W), flips))
    doubles = sum(job.double() for job in jobs)
    for index, batch in enumerate(batches(jobs)):
        await env.run(batch, f"error batch {index}")
    env.log.info("cycle %d: %d jobs with flips, %d of them uncorrectable", env.cycle, len(jobs), doubles)
    assert 0 < doubles < len(jobs)


@cocotb.test()
async def test_store_beside_jobs(dut):
    """Jobs of different trackers back to back while the store is written beside them"""
    env = await setup(dut)
    first = [Job(trk, "add", 8, 0, trk + 1, env.rng.getrandbits(P.DATA_W)) for trk in range(24)]
    for job in first:
        env.store(job)
    await env.cycles(len(first) + 2)

    # Overwrite each running tracker's entry in the cycle its job reads it, and store
    # the other half's operands at the same time
    second = [Job(24 + n, list(OPS)[n % len(OPS)], (4, 8)[n % 2], 8 * n % 64, env.rng.getrandbits(64),
                  env.rng.getrandbits(P.DATA_W)) for n in range(24)]
    for job in first:
        env.jobs.append(job)
        env.attrs.append((job.trk, Job(job.trk, "swap", 4, 4, 0, 0).attr()))
    for job in second:
        env.operands.append((job.trk, job.operand))
    await env.cycles(len(first) + 8)
    assert not env.errors, "\n".join(env.errors[:10])
    assert env.checked == len(first), f"{env.checked} of {len(first)} jobs came out"
    env.log.info("cycle %d: %d jobs read their entries in the cycle they were overwritten", env.cycle, len(first))

    # Run the other half on what was stored beside the first
    for job in second:
        env.attrs.append((job.trk, job.attr()))
    await env.cycles(len(second) + 2)
    await env.run(second, "second half", store=False)

    # Jobs with gaps between them, in random order of trackers
    mixed = []
    for trk in env.rng.sample(range(P.NUM_TRK), 20):
        size = (4, 8)[trk % 2]
        mixed.append(Job(trk, list(OPS)[env.rng.randrange(len(OPS))], size, env.rng.randrange(0, 64, size),
                         env.rng.getrandbits(64), env.rng.getrandbits(P.DATA_W)))
    await env.run(mixed, "jobs with gaps", gap=1)
