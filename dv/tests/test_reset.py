# Reset in mid-traffic, and the first cycle after it

import os
import sys

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge, Timer

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from tb import apb  # noqa: E402
from tb.env import CLOCK_PS, NUM_SLICES  # noqa: E402
from tb.address import LINE_BYTES  # noqa: E402
from tb.memory import INTERLEAVE_R, REORDER_R, VALID_GAPS  # noqa: E402
from tb.scenario import directed_config, start  # noqa: E402
from tb.sched import read_int  # noqa: E402
from tb.traffic import RandomTraffic  # noqa: E402

# Shim gap levels: R held back except one pick at a time, and beats far apart
HOLD_GAP = 255
PROBE_GAP = 250

QUIET_IN_RESET = ("req_crd", "rspi_crd", "dati_crd", "snp_valid", "rspo_valid", "dato_valid", "link_up",
                  "axi_arvalid", "axi_awvalid", "axi_wvalid", "axi_rready", "axi_bready")


async def watch_quiet(env, errors):
    """Sample every port that must stay low while the block is in reset"""
    dut = env.dut
    while env.reset_active:
        await RisingEdge(dut.clk)
        if not env.reset_active:
            break
        for index in range(NUM_SLICES):
            for name in QUIET_IN_RESET:
                if read_int(getattr(dut, f"s{index}_{name}")) != 0:
                    errors.append(f"cycle {env.sched.now()}: s{index}_{name} is not low in reset")
        if read_int(dut.s_apb_pready) != 0:
            errors.append(f"cycle {env.sched.now()}: s_apb_pready is high in reset")


@cocotb.test()
async def test_reset_link(dut):
    """Reset asserted in mid-traffic; a request and an APB read in the first cycle after it"""
    config = directed_config(41)
    env = await start(dut, "reset_link", config)
    pool = [env.line(k % 2, 300 + k % 5, 3000 + k) for k in range(24)]
    env.preload(pool)
    errors = []
    for round_index in range(3):
        traffic = RandomTraffic(env, pool, 100_000)
        for agent in env.agents():
            agent.start_traffic(traffic)
        await env.sched.cycles(1500 + 700 * round_index)
        env.log.info(f"round {round_index}: asserting reset with traffic in flight")

        # Assert reset between clock edges, as an asynchronous reset may be
        await Timer(CLOCK_PS // 3, "ps")
        dut.rst_n.value = 0
        env.enter_reset()
        quiet = cocotb.start_soon(watch_quiet(env, errors))
        await RisingEdge(dut.clk)
        pending_read = cocotb.start_soon(env.apb.read(apb.ID))
        await env.sched.cycles(20)
        if pending_read.done():
            raise AssertionError("an APB read completed while the block was in reset")

        # First cycle with rst_n high: a request and an APB read start at once
        dut.rst_n.value = 1
        first_read = cocotb.start_soon(env.apb.read(apb.ID))
        requester = env.agents()[round_index % len(env.agents())]
        line = pool[round_index]
        first_txn = requester.op_load(line)
        await RisingEdge(dut.clk)
        await RisingEdge(dut.clk)
        env.leave_reset()
        await quiet
        for task, name in ((pending_read, "read started in reset"), (first_read, "read in the first cycle")):
            value = await task
            if value != apb.ID_VALUE:
                raise AssertionError(f"APB {name} returned {value:#x}, expected {apb.ID_VALUE:#x}")
        await env.wait_link_up()
        await env.done(first_txn)
        if errors:
            raise AssertionError("\n".join(errors[:10]))
        env.log.info(f"round {round_index}: link up again, first request served")
    traffic = RandomTraffic(env, pool, 200)
    for agent in env.agents():
        agent.start_traffic(traffic)
    await env.wait_for(traffic.done, limit=200_000, step=64)
    await env.finish()


class AxiReadLog:
    """Handshakes on one slice's AR and R channels, counted from the last reset"""

    def __init__(self, env, slice_index):
        self.env = env
        self.dut = env.dut
        self.prefix = f"s{slice_index}_axi_"
        self.ar = []
        self.r = []
        self.task = cocotb.start_soon(self._run())

    def sig(self, name):
        return getattr(self.dut, self.prefix + name)

    def clear(self):
        self.ar = []
        self.r = []

    async def _run(self):
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if self.env.reset_active:
                continue
            now = self.env.sched.now()
            if read_int(self.sig("arvalid")) == 1 and read_int(self.sig("arready")) == 1:
                self.ar.append((now, read_int(self.sig("arid")), read_int(self.sig("araddr"))))
            if read_int(self.sig("rvalid")) == 1 and read_int(self.sig("rready")) == 1:
                self.r.append((now, read_int(self.sig("rid")), read_int(self.sig("rresp")),
                               read_int(self.sig("rlast"))))


async def pulse_reset(env):
    """Assert reset between clock edges, then wait for the links"""
    dut = env.dut
    await Timer(CLOCK_PS // 3, "ps")
    dut.rst_n.value = 0
    env.enter_reset()
    await env.sched.cycles(10)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    env.leave_reset()
    await env.wait_link_up()


async def release_beat(env, gap_level):
    """Let the shim start exactly one R beat at a random pick, then hold R again"""
    await RisingEdge(env.dut.clk)
    gap_level.value = 0
    await RisingEdge(env.dut.clk)
    gap_level.value = HOLD_GAP
    await env.sched.cycles(6)


@cocotb.test()
async def test_reset_fill_error(dut):
    """A failed first beat left in the read path by a reset does not mark the first fill after it"""
    env = await start(dut, "reset_fill_error", directed_config(43))
    slice_index = 0
    memory = env.memories[slice_index]
    harts = env.agents()
    log = AxiReadLog(env, slice_index)
    gap_level = getattr(dut, f"s{slice_index}_shim_gap_level")
    getattr(dut, f"s{slice_index}_shim_mode").value = REORDER_R | INTERLEAVE_R | VALID_GAPS

    # Reset just after a failed first beat that followed an odd number of beats, then read
    # another line through the same tracker
    attempts = 16
    reached = 0
    for attempt in range(attempts):
        bad = env.line(slice_index, 20 + attempt, 5000 + attempt)
        goods = [env.line(slice_index, 60 + attempt, 5100 + 8 * attempt + k) for k in range(3)]
        probe = env.line(slice_index, 100 + attempt, 5300 + attempt)
        env.preload([bad, probe] + goods)
        memory.set_read_error(bad)
        gap_level.value = HOLD_GAP
        log.clear()

        # The failed read goes first, so it takes the tracker that a reset offers first
        harts[0].op_load(bad)
        await env.wait_for(lambda: any(addr // LINE_BYTES == bad for _, _, addr in log.ar), limit=2000)
        bad_id = next(arid for _, arid, addr in log.ar if addr // LINE_BYTES == bad)
        for k, line in enumerate(goods):
            harts[1 + k].op_load(line)
        await env.wait_for(lambda: len(log.ar) == 1 + len(goods), limit=2000)
        await env.sched.cycles(env.config.memory.rd_lat + 40)

        # Release beats one at a time until the failed first beat has gone
        index = None
        while index is None and len(log.r) < 2 * (1 + len(goods)):
            await release_beat(env, gap_level)
            index = next((k for k, (_, rid, _, last) in enumerate(log.r) if rid == bad_id and not last), None)
        placed = index is not None and index % 2 == 1 and len(log.r) == index + 1 and log.r[index][2] != 0
        env.log.info(f"attempt {attempt}: failed first beat of ID {bad_id} is beat {index} after reset, "
                     f"{'resetting with it in the read path' if placed else 'not placed, trying again'}")
        memory.set_read_error(bad, False)

        # Reseed the shim, whose random order starts again from its seed after every reset
        getattr(dut, f"s{slice_index}_shim_seed").value = 0x5EED_0000 + 977 * attempt
        await pulse_reset(env)
        if not placed:
            continue

        # The first fill after reset takes the same tracker, and its beats arrive apart
        log.clear()
        gap_level.value = PROBE_GAP
        txn = harts[4].op_load(probe)
        await env.done(txn)
        probe_id = next((arid for _, arid, addr in log.ar if addr // LINE_BYTES == probe), None)
        if probe_id != bad_id:
            env.log.info(f"attempt {attempt}: the read after reset used ID {probe_id}, not {bad_id}")
            await pulse_reset(env)
            continue
        cycles = [cycle for cycle, rid, _, _ in log.r if rid == probe_id]
        if len(cycles) != 2 or cycles[1] - cycles[0] < 2:
            env.log.info(f"attempt {attempt}: the beats after reset came back to back")
            await pulse_reset(env)
            continue
        if txn.err or harts[4].state(probe) == "I":
            raise AssertionError(f"line {probe:#x}, read without error after reset, came back with the error "
                                 f"flag of the failed read before it")
        reached += 1
        env.log.info(f"attempt {attempt}: line {probe:#x} read cleanly through ID {probe_id} after reset")
        break
    if reached == 0:
        raise AssertionError(f"no attempt of {attempts} left a failed first beat in the read path at reset")
    await env.finish()
