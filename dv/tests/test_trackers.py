# Request and eviction trackers

import copy
import os
import sys

import cocotb

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from tb import flits  # noqa: E402
from tb.scenario import arrived, directed_config, gate_from_hart, gate_req, read_cases, start  # noqa: E402
from tb.watchers import GrantWatch  # noqa: E402

SEEDS = {row[0]: int(row[1]) for row in read_cases("trackers.txt")}

REQUEST_TRACKERS = 48
EVICTION_TRACKERS = 16


async def wait_done(env, txns, limit, what):
    """Wait up to limit cycles for every transaction, failing with what when one is still open"""
    start_cycle = env.sched.now()
    while not all(txn.done.is_set() for txn in txns):
        if env.sched.now() - start_cycle > limit:
            open_txns = [f"{txn.name} {txn.line:#x}" for txn in txns if not txn.done.is_set()]
            raise AssertionError(f"{what}: not answered within {limit} cycles: {open_txns}")
        env.raise_errors()
        await env.sched.cycles(4)
    return env.sched.now() - start_cycle


async def hold_request_trackers(env, readers, slice_index, set_base, tag_base):
    """Fill every request tracker of a slice with reads whose CompAcks are parked"""
    gates = [gate_from_hart(env, agent.hart, flits.RSPI, flits.COMP_ACK) for agent in readers]
    lines = [env.line(slice_index, set_base + index, tag_base + index) for index in range(REQUEST_TRACKERS)]
    env.preload(lines)
    reads = [readers[index % len(readers)].op_load(line) for index, line in enumerate(lines)]
    await env.wait_for(lambda: sum(gate.count for gate in gates) == REQUEST_TRACKERS, limit=5000)
    return gates, reads


async def read_beside_quota(env, hart, holder, slice_index, set_base, tag_base, held_set):
    """Give the hart a clean and a dirty line, keep partition 1 at its quota of one with the holder's read,
    whose CompAck is parked, and send a read of the hart that the quota refuses"""
    clean_line, dirty_line, refused_line = (env.line(slice_index, set_base + k, tag_base + k) for k in range(3))
    held_line = env.line(slice_index, held_set, tag_base + 10)
    env.preload([clean_line, dirty_line, refused_line, held_line])

    # Give the hart one clean and one dirty line
    await env.done(hart.op_load(clean_line))
    await env.done(hart.op_read_unique(dirty_line, store=True))
    await env.drain()

    # Keep partition 1 at its quota of one with the holder's read
    ack_gate = gate_from_hart(env, holder.hart, flits.RSPI, flits.COMP_ACK)
    held = holder.op_load(held_line)
    await ack_gate.wait_parked(1)

    # Send the hart's read, which the quota refuses
    read = hart.op_load(refused_line)
    return clean_line, dirty_line, read, held, ack_gate


@cocotb.test()
async def test_eviction_beside_busy_request_trackers(dut):
    """An EvictClean and a WriteBack at the REQ head are answered while every request tracker is held"""
    env = await start(dut, "eviction_beside_busy", directed_config(SEEDS["eviction_beside_busy"]))
    harts = env.agents()
    evictor, readers = harts[0], harts[1:]

    for slice_index in range(env.amap.num_slices):
        clean_line = env.line(slice_index, 20, 9000)
        dirty_line = env.line(slice_index, 21, 9001)
        env.preload([clean_line, dirty_line])

        # Give the evictor one clean and one dirty line
        await env.done(evictor.op_load(clean_line))
        await env.done(evictor.op_read_unique(dirty_line, store=True))
        await env.drain()

        # Hold all 48 request trackers with reads waiting for their CompAcks
        gates, reads = await hold_request_trackers(env, readers, slice_index, 100, 9100 + slice_index * 64)
        env.log.info(f"slice {slice_index}: {REQUEST_TRACKERS} reads hold their trackers at cycle "
                     f"{env.sched.now()}")

        # Evict both lines while no request tracker can free
        evictions = [evictor.op_evict(clean_line), evictor.op_evict(dirty_line)]
        took = await wait_done(env, evictions, 400,
                               f"slice {slice_index}, evictions while every request tracker was held")
        env.log.info(f"slice {slice_index}: EvictClean and WriteBack answered within {took} cycles")

        # Let the reads finish
        for gate in gates:
            gate.release()
        await env.done(reads)
        await env.drain()
    await env.finish()


@cocotb.test()
async def test_evictions_while_resend_owed(dut):
    """A hart that owes a granted resend sends a WriteBack and an EvictClean, and both are answered before it"""
    env = await start(dut, "evictions_resend_owed", directed_config(SEEDS["evictions_resend_owed"]))
    harts = env.agents()
    hart, holder = harts[0], harts[1]
    await env.apb.set_partition(hart.hart, 1)
    await env.apb.set_partition(holder.hart, 1)
    await env.apb.set_quota(1, 1)

    for slice_index in range(env.amap.num_slices):
        # A read of the hart is refused and stays owed
        clean_line, dirty_line, read, held, ack_gate = await read_beside_quota(
            env, hart, holder, slice_index, 30, 9400, 40)
        if env.quota_en:
            await env.wait_for(lambda: read.refused > 0, limit=2000)
            env.log.info(f"slice {slice_index}: read refused at cycle {env.sched.now()}")
        else:
            env.log.info(f"slice {slice_index}: quotas are not built, so the read is not refused and only the "
                         f"evictions beside it are checked")

        # Both evictions go out and are answered while the resend is owed
        evictions = [hart.op_evict(dirty_line), hart.op_evict(clean_line)]
        took = await wait_done(env, evictions, 400, f"slice {slice_index}, evictions from a hart owing a resend")
        if env.quota_en:
            if read.done.is_set() or not hart.refused[slice_index]:
                raise AssertionError(f"slice {slice_index}: the refused read was resent or answered while the "
                                     f"holder kept its partition at quota")
            env.log.info(f"slice {slice_index}: WriteBack and EvictClean answered within {took} cycles while "
                         f"the read was still owed")

        # The grant follows once the holder's tracker is released
        ack_gate.release()
        await env.done([held, read])
        await env.drain()
    await env.finish()


@cocotb.test()
async def test_evictions_while_granted_resend_owed(dut):
    """The slice has granted a hart's refused read, and while the grant is parked in the mesh the hart sends a
    WriteBack and an EvictClean, which are answered before the resend"""
    env = await start(dut, "evictions_grant_owed", directed_config(SEEDS["evictions_grant_owed"]))
    harts = env.agents()
    hart, holder = harts[0], harts[1]
    if not env.quota_en:
        env.log.info("quotas are not built, so nothing is refused or granted and only the evictions are checked")
    await env.apb.set_partition(hart.hart, 1)
    await env.apb.set_partition(holder.hart, 1)
    await env.apb.set_quota(1, 1)

    for slice_index in range(env.amap.num_slices):
        # Have the hart's read refused, and without quotas check only the evictions beside it
        clean_line, dirty_line, read, held, ack_gate = await read_beside_quota(
            env, hart, holder, slice_index, 50, 9500, 56)
        if not env.quota_en:
            evictions = [hart.op_evict(dirty_line), hart.op_evict(clean_line)]
            took = await wait_done(env, evictions, 400, f"slice {slice_index}, evictions beside a read")
            env.log.info(f"slice {slice_index}: WriteBack and EvictClean answered within {took} cycles")
            ack_gate.release()
            await env.done([held, read])
            await env.drain()
            continue
        await env.wait_for(lambda: read.refused > 0, limit=2000)

        # Free the holder's tracker, so the slice reserves it and grants it to the hart. The grant is parked
        # rather than the resend, because a parked request would hold back the hart's later requests.
        grant_gate = env.mesh.hold(lambda kind, msg, src, dst: kind == flits.RSPO and dst == hart.hart
                                   and msg.op == flits.CREDIT_GRANT, f"CreditGrant to hart {hart.hart}")
        ack_gate.release()
        await env.done(held)
        await grant_gate.wait_parked(1)
        env.log.info(f"slice {slice_index}: CreditGrant sent and parked at cycle {env.sched.now()}")

        # Evict both lines while the granted resend is owed
        evictions = [hart.op_evict(dirty_line), hart.op_evict(clean_line)]
        took = await wait_done(env, evictions, 400,
                               f"slice {slice_index}, evictions from a hart owing a granted resend")
        if read.done.is_set() or not hart.refused[slice_index]:
            raise AssertionError(f"slice {slice_index}: the read was resent or answered while its grant was "
                                 f"parked")
        env.log.info(f"slice {slice_index}: WriteBack and EvictClean answered within {took} cycles while the "
                     f"granted resend was owed")

        # Let the resend take its reserved tracker
        grant_gate.release()
        await env.done(read, limit=2000)
        if not read.granted:
            raise AssertionError(f"slice {slice_index}: the read completed without a granted resend")
        await env.drain()
    await env.finish()


@cocotb.test()
async def test_slow_writebacks_hold_eviction_trackers(dut):
    """Sixteen WriteBacks with slow data hold every eviction tracker, reads are still served, and a further
    eviction waits for one of them with the REQ buffer stopped behind it"""
    env = await start(dut, "slow_writebacks", directed_config(SEEDS["slow_writebacks"]))
    harts = env.agents()
    writers, readers = harts[:4], harts[4:]
    delay = 2500
    slice_index = 0

    # Each writer dirties four lines
    dirty_lines = [env.line(slice_index, 60 + index, 9600 + index) for index in range(EVICTION_TRACKERS)]
    env.preload(dirty_lines)
    for index, line in enumerate(dirty_lines):
        await env.done(writers[index % len(writers)].op_read_unique(line, store=True))
    await env.drain()

    # Write all sixteen back with the WriteData held back by the writers
    for agent in writers:
        agent.config = copy.copy(agent.config)
        agent.config.write_back_delay = delay
    pulled_at = env.sched.now()
    write_backs = [writers[index % len(writers)].op_evict(line) for index, line in enumerate(dirty_lines)]
    await env.sched.cycles(200)
    if any(txn.done.is_set() for txn in write_backs):
        raise AssertionError("a WriteBack was answered before its delayed WriteData was sent")

    # Reads of other lines are decoded and served meanwhile
    read_lines = [env.line(slice_index, 120 + index, 9700 + index) for index in range(24)]
    env.preload(read_lines)
    reads = [readers[index % len(readers)].op_load(line) for index, line in enumerate(read_lines)]
    took = await wait_done(env, reads, 1200, "reads while every eviction tracker was held")
    env.log.info(f"24 reads served within {took} cycles while 16 WriteBacks waited for their data")

    # A further eviction waits, and a read that arrives behind it waits with it
    evict_clean = readers[0].op_evict(read_lines[0])
    await arrived(env, readers[0].hart, flits.EVICT_CLEAN, read_lines[0])
    behind_line = env.line(slice_index, 150, 9800)
    env.preload([behind_line])
    read_behind = readers[1].op_load(behind_line)
    await env.sched.cycles(300)
    if env.sched.now() - pulled_at >= delay:
        raise AssertionError("the test took too long to check the eviction while the WriteBacks still waited")
    if evict_clean.done.is_set() or read_behind.done.is_set():
        raise AssertionError(f"the EvictClean (done {evict_clean.done.is_set()}) or the read behind it (done "
                             f"{read_behind.done.is_set()}) was answered while every eviction tracker was held")
    env.log.info(f"EvictClean and the read behind it still waiting at cycle {env.sched.now()}")

    # Everything ends once the data arrives
    await env.done(write_backs + [evict_clean, read_behind], limit=3 * delay)
    for agent in writers:
        agent.config.write_back_delay = 0
    await env.finish()


@cocotb.test()
async def test_grant_limit_quotas_past_48(dut):
    """Quotas of four partitions add up to 49 and every one of them owes refused reads. Grants reserve at most
    47 request trackers, and a read from a hart that owes nothing is served while they are held"""
    env = await start(dut, "grant_limit_past_48", directed_config(SEEDS["grant_limit_past_48"]))
    grants = GrantWatch(env)
    harts = env.agents()
    flooders, quiet = harts[:4], harts[4]
    quotas = {1: 12, 2: 12, 3: 12, 4: 13}
    slice_index = 0
    for part, agent in enumerate(flooders, start=1):
        await env.apb.set_partition(agent.hart, part)

    # Partition 4 starts at 12, so every partition reaches its quota
    for part, quota in quotas.items():
        await env.apb.set_quota(part, min(quota, 12))

    # Each flooder sends three times its quota, most of it before its first RetryAck is back
    ack_gates = [gate_from_hart(env, agent.hart, flits.RSPI, flits.COMP_ACK) for agent in flooders]
    reads = []
    for part, agent in enumerate(flooders, start=1):
        lines = [env.line(slice_index, part * 48 + index, 10_000 + part * 100 + index)
                 for index in range(3 * quotas[part])]
        env.preload(lines)
        reads += [agent.op_load(line) for line in lines]
    await env.wait_for(lambda: sum(gate.count for gate in ack_gates) == REQUEST_TRACKERS, limit=5000)
    await env.sched.cycles(300)

    if env.quota_en:
        owed = {part: len(agent.refused[slice_index]) for part, agent in enumerate(flooders, start=1)}
        env.log.info(f"{REQUEST_TRACKERS} reads hold their trackers, refused reads owed per partition {owed}")
        short = [part for part in quotas if owed[part] < quotas[part]]
        if short:
            raise AssertionError(f"partitions {short} owe fewer refused reads than their quotas {owed}")

        # Park the resends, raise partition 4 past the total and free every tracker
        req_gates = [gate_req(env, agent.hart) for agent in flooders]
        await env.apb.set_quota(4, quotas[4])
        for gate in ack_gates:
            gate.release()
        await env.wait_for(lambda: grants.most_open[slice_index] >= REQUEST_TRACKERS - 1, limit=2000)
        await env.sched.cycles(100)
        if grants.most_open[slice_index] != REQUEST_TRACKERS - 1:
            raise AssertionError(f"{grants.most_open[slice_index]} grants were open at once, expected "
                                 f"{REQUEST_TRACKERS - 1} with quotas adding up to 49")
        env.log.info(f"{grants.most_open[slice_index]} grants reserved with every partition owing")

        # A read that owes nothing takes the last tracker while the resends are parked
        free_line = env.line(slice_index, 250, 10_900)
        env.preload([free_line])
        free_read = quiet.op_load(free_line)
        took = await wait_done(env, [free_read], 600, "read of a hart that owes nothing beside 47 grants")
        env.log.info(f"read of hart {quiet.hart} served within {took} cycles")
        for gate in req_gates:
            gate.release()
    else:
        env.log.info("quotas are not built, so nothing is refused and the grant limit is not checked here")
        for gate in ack_gates:
            gate.release()

    # Every read and resend ends
    await env.done(reads, limit=20_000)
    for part in quotas:
        await env.apb.set_quota(part, 48)
    await env.finish()
