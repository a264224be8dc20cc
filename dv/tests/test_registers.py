# APB registers: identification, configuration, partitions and quotas

import os
import sys

import cocotb

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from tb import apb  # noqa: E402
from tb.scenario import directed_config, start  # noqa: E402


def check(seen, expected, what):
    if seen != expected:
        raise AssertionError(f"{what}: read {seen:#010x}, expected {expected:#010x}")


@cocotb.test()
async def test_registers(dut):
    """Reset values, read-only and unmapped addresses, strobes and quota limits"""
    env = await start(dut, "registers", directed_config(51))
    regs = env.apb
    options = env.stash_en | env.ecc_en << 1 | env.quota_en << 2
    check(await regs.read(apb.ID), apb.ID_VALUE, "ID")
    check(await regs.read(apb.VERSION), apb.VERSION_VALUE, "VERSION")
    check(await regs.read(apb.CONFIG0), 0x10301000 | 2, "CONFIG0")
    check(await regs.read(apb.CONFIG1), 0x08200000 | env.sets, "CONFIG1")
    check(await regs.read(apb.OPTIONS), options, "OPTIONS")
    for index in range(4):
        check(await regs.read(apb.HART_PART + 4 * index), 0, f"HART_PART_{index}")
    for part in range(8):
        check(await regs.read(apb.QUOTA + 4 * part), apb.QUOTA_RESET, f"QUOTA_{part}")

    # Read-only registers refuse writes and keep their value
    await regs.write(apb.ID, 0x12345678, error=True)
    check(await regs.read(apb.ID), apb.ID_VALUE, "ID after a refused write")

    # Unmapped and misaligned addresses answer with an error and zero data
    for addr in (0x0014, 0x0002, 0x0110, 0x0220, 0x0400 + 0x80 * 2, 0x2000, 0xFFFC):
        check(await regs.read(addr, error=True), 0, f"unmapped {addr:#06x}")
        await regs.write(addr, 0xFFFFFFFF, error=True)

    # Partition map: reserved bits read as zero
    await regs.write(apb.HART_PART + 4, 0xFFFFFFFF)
    check(await regs.read(apb.HART_PART + 4), 0x77777777, "HART_PART_1 with reserved bits written")
    await regs.write(apb.HART_PART + 4, 0x00000000, strb=0x2)
    check(await regs.read(apb.HART_PART + 4), 0x77770077, "HART_PART_1 after a one-byte write")
    await regs.write(apb.HART_PART + 4, 0x12345678, strb=0x0)
    check(await regs.read(apb.HART_PART + 4), 0x77770077, "HART_PART_1 after a write with no strobe")
    await regs.write(apb.HART_PART + 4, 0)

    # Quotas accept 1 to 48 and refuse the rest
    for value in (1, 48, 17):
        await regs.write(apb.QUOTA + 4 * 3, value)
        check(await regs.read(apb.QUOTA + 4 * 3), value, f"QUOTA_3 = {value}")
    for value in (0, 49, 0x40, 0x80000011):
        await regs.write(apb.QUOTA + 4 * 3, value, error=True)
        check(await regs.read(apb.QUOTA + 4 * 3), 17, f"QUOTA_3 after refusing {value:#x}")
    # A strobed byte that makes the merged word zero is refused as a whole
    await regs.write(apb.QUOTA + 4 * 3, 0x00000000, strb=0x1, error=True)
    check(await regs.read(apb.QUOTA + 4 * 3), 17, "QUOTA_3 after a refused byte write")
    await regs.write(apb.QUOTA + 4 * 3, 0x30)
    await env.finish()
