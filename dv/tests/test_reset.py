# Reset in mid-traffic, and the first cycle after it

import os
import sys

import cocotb
from cocotb.triggers import RisingEdge, Timer

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from tb import apb  # noqa: E402
from tb.env import CLOCK_PS, NUM_SLICES  # noqa: E402
from tb.scenario import directed_config, start  # noqa: E402
from tb.sched import read_int  # noqa: E402
from tb.traffic import RandomTraffic  # noqa: E402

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
