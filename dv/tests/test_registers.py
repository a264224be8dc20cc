# APB register tests

import os
import sys

import cocotb

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from tb import apb  # noqa: E402
from tb.apb import H  # noqa: E402
from tb.scenario import directed_config, start  # noqa: E402

MAX_SLICES = 8
PARTS = 8

# Offsets, fields and values as the register tables of the specification give them
SPEC = {
    "APL_ID": 0x0000, "APL_ID_VALUE": 0x41504C4C, "APL_VERSION": 0x0004, "APL_VERSION_VALUE": 0x00010000,
    "APL_CONFIG0": 0x0008, "APL_CONFIG0_SLICES_SHIFT": 0, "APL_CONFIG0_SLICES_MASK": 0xFF,
    "APL_CONFIG0_WAYS_SHIFT": 8, "APL_CONFIG0_WAYS_MASK": 0xFF, "APL_CONFIG0_TRACKERS_SHIFT": 16,
    "APL_CONFIG0_TRACKERS_MASK": 0xFF, "APL_CONFIG0_WBB_SHIFT": 24, "APL_CONFIG0_WBB_MASK": 0xFF,
    "APL_CONFIG1": 0x000C, "APL_CONFIG1_SETS_SHIFT": 0, "APL_CONFIG1_SETS_MASK": 0xFFFF,
    "APL_CONFIG1_HARTS_SHIFT": 16, "APL_CONFIG1_HARTS_MASK": 0xFF, "APL_CONFIG1_PARTS_SHIFT": 24,
    "APL_CONFIG1_PARTS_MASK": 0xFF,
    "APL_OPTIONS": 0x0010, "APL_OPTIONS_STASH_SHIFT": 0, "APL_OPTIONS_STASH_MASK": 1, "APL_OPTIONS_ECC_SHIFT": 1,
    "APL_OPTIONS_ECC_MASK": 1, "APL_OPTIONS_QUOTA_SHIFT": 2, "APL_OPTIONS_QUOTA_MASK": 1, "APL_OPTIONS_AMO_SHIFT": 3,
    "APL_OPTIONS_AMO_MASK": 1,
    "APL_HART_PART": 0x0100, "APL_HART_PART_STRIDE": 4, "APL_HART_PART_COUNT": 4, "APL_HART_PART_FIELD_STRIDE": 4,
    "APL_HART_PART_FIELD_MASK": 0x7,
    "APL_QUOTA": 0x0200, "APL_QUOTA_STRIDE": 4, "APL_QUOTA_COUNT": 8, "APL_QUOTA_RESET": 0x30,
    "APL_QUOTA_VALUE_SHIFT": 0, "APL_QUOTA_VALUE_MASK": 0x3F, "APL_QUOTA_MIN": 1, "APL_QUOTA_MAX": 48,
    "APL_IRQ_STATUS": 0x0300, "APL_IRQ_ENABLE": 0x0304,
    "APL_ERR_BASE": 0x0400, "APL_ERR_STRIDE": 0x80, "APL_ERR_STATUS": 0x00, "APL_ERR_STATUS_VALID_SHIFT": 0,
    "APL_ERR_STATUS_VALID_MASK": 1, "APL_ERR_STATUS_KIND_SHIFT": 4, "APL_ERR_STATUS_KIND_MASK": 0xF,
    "APL_ERR_COUNT": 0x04, "APL_ERR_COUNT_VALUE_SHIFT": 0, "APL_ERR_COUNT_VALUE_MASK": 0xFFFF,
    "APL_ERR_LOC": 0x08, "APL_ERR_LOC_SET_SHIFT": 0, "APL_ERR_LOC_SET_MASK": 0xFFFF, "APL_ERR_LOC_WAY_SHIFT": 16,
    "APL_ERR_LOC_WAY_MASK": 0xF, "APL_ERR_LOC_HART_SHIFT": 20, "APL_ERR_LOC_HART_MASK": 0x1F,
    "APL_ERR_LOC_TRK_SHIFT": 25, "APL_ERR_LOC_TRK_MASK": 0x3F,
    "APL_ERR_ADDR_LO": 0x0C, "APL_ERR_ADDR_HI": 0x10, "APL_ERR_ADDR_HI_MASK": 0xFFFF,
    "APL_ERR_SYNDROME": 0x14, "APL_ERR_SYNDROME_SHIFT": 0, "APL_ERR_SYNDROME_MASK": 0xFF,
    "APL_ERR_CLEAR": 0x18, "APL_ERR_CLEAR_SHIFT": 0, "APL_ERR_CLEAR_MASK": 1,
    "APL_ERR_KIND_NONE": 0, "APL_ERR_KIND_DATA_CE": 1, "APL_ERR_KIND_DATA_UE": 2, "APL_ERR_KIND_DIR_CE": 3,
    "APL_ERR_KIND_DIR_UE": 4, "APL_ERR_KIND_DIR_UE_UNFENCED": 5, "APL_ERR_KIND_POISON": 6,
    "APL_ERR_KIND_POISON_FULL": 7, "APL_ERR_KIND_AXI_READ": 8, "APL_ERR_KIND_AXI_WRITE": 9,
    "APL_ERR_KIND_PROTOCOL": 10,
    "APL_INJ_CTRL": 0x0800, "APL_INJ_CTRL_SLICE_SHIFT": 0, "APL_INJ_CTRL_SLICE_MASK": 0x7,
    "APL_INJ_CTRL_TARGET_SHIFT": 4, "APL_INJ_CTRL_TARGET_MASK": 1, "APL_INJ_CTRL_TWO_SHIFT": 5,
    "APL_INJ_CTRL_TWO_MASK": 1, "APL_INJ_CTRL_WAY_SHIFT": 8, "APL_INJ_CTRL_WAY_MASK": 0xF,
    "APL_INJ_CTRL_THREE_SHIFT": 6, "APL_INJ_CTRL_THREE_MASK": 1, "APL_INJ_CTRL_ARM_SHIFT": 16,
    "APL_INJ_CTRL_ARM_MASK": 1, "APL_INJ_TARGET_DIR": 0, "APL_INJ_TARGET_DATA": 1,
    "APL_INJ_BITS": 0x0804, "APL_INJ_BITS_BIT0_SHIFT": 0, "APL_INJ_BITS_BIT0_MASK": 0x1FF,
    "APL_INJ_BITS_BIT1_SHIFT": 16, "APL_INJ_BITS_BIT1_MASK": 0x1FF,
    "APL_INJ_WAYS": 0x0808, "APL_INJ_WAYS_WAYS_SHIFT": 0, "APL_INJ_WAYS_WAYS_MASK": 0xFFFF,
    "APL_INJ_BIT2": 0x080C, "APL_INJ_BIT2_BIT2_SHIFT": 0, "APL_INJ_BIT2_BIT2_MASK": 0x1FF,
    "APL_FENCE_BASE": 0x0900, "APL_FENCE_STRIDE": 0x20, "APL_FENCE_ENTRIES": 4, "APL_FENCE_VALID": 0x00,
    "APL_FENCE_VALID_MASK": 0xF, "APL_FENCE_CLEAR": 0x04, "APL_FENCE_CLEAR_INDEX_SHIFT": 0,
    "APL_FENCE_CLEAR_INDEX_MASK": 0x3, "APL_FENCE_CLEAR_CLEAR_SHIFT": 31, "APL_FENCE_CLEAR_CLEAR_MASK": 1,
    "APL_FENCE_ENTRY": 0x10, "APL_FENCE_ENTRY_STRIDE": 4, "APL_FENCE_ENTRY_SET_SHIFT": 0,
    "APL_FENCE_ENTRY_SET_MASK": 0xFFFF, "APL_FENCE_ENTRY_WAY_SHIFT": 16, "APL_FENCE_ENTRY_WAY_MASK": 0xF,
    "APL_FENCE_ENTRY_VALID_SHIFT": 31, "APL_FENCE_ENTRY_VALID_MASK": 1,
    "APL_FLUSH_BASE": 0x0A00, "APL_FLUSH_STRIDE": 0x20, "APL_FLUSH_CTRL": 0x00, "APL_FLUSH_CTRL_WAYS_SHIFT": 0,
    "APL_FLUSH_CTRL_WAYS_MASK": 0xFFFF, "APL_FLUSH_CTRL_PART_SHIFT": 16, "APL_FLUSH_CTRL_PART_MASK": 0x7,
    "APL_FLUSH_CTRL_BY_PART_SHIFT": 20, "APL_FLUSH_CTRL_BY_PART_MASK": 1, "APL_FLUSH_CTRL_FLUSH_SHIFT": 21,
    "APL_FLUSH_CTRL_FLUSH_MASK": 1, "APL_FLUSH_CTRL_START_SHIFT": 31, "APL_FLUSH_CTRL_START_MASK": 1,
    "APL_FLUSH_STATUS": 0x04, "APL_FLUSH_STATUS_BUSY_SHIFT": 0, "APL_FLUSH_STATUS_BUSY_MASK": 1,
    "APL_FLUSH_STATUS_DONE_SHIFT": 1, "APL_FLUSH_STATUS_DONE_MASK": 1,
    "APL_POISON_BASE": 0x0B00, "APL_POISON_STRIDE": 0x80, "APL_POISON_ENTRIES": 8, "APL_POISON_VALID": 0x00,
    "APL_POISON_VALID_MASK": 0xFF, "APL_POISON_CLEAR": 0x04, "APL_POISON_CLEAR_INDEX_SHIFT": 0,
    "APL_POISON_CLEAR_INDEX_MASK": 0x7, "APL_POISON_CLEAR_CLEAR_SHIFT": 31, "APL_POISON_CLEAR_CLEAR_MASK": 1,
    "APL_POISON_ADDR_LO": 0x40, "APL_POISON_ADDR_HI": 0x44, "APL_POISON_ADDR_STRIDE": 8,
    "APL_POISON_ADDR_HI_MASK": 0xFFFF,
    "APL_CNT_BASE": 0x1000, "APL_CNT_SLICE_STRIDE": 0x200, "APL_CNT_PART_STRIDE": 0x40, "APL_CNT_HIT": 0x00,
    "APL_CNT_MISS": 0x04, "APL_CNT_OCC": 0x08,
}


def check(seen, expected, what):
    if seen != expected:
        raise AssertionError(f"{what}: read {seen:#010x}, expected {expected:#010x}")


class Reg:
    """One register address with its access and the bits a write keeps"""

    def __init__(self, name, addr, access, reset=0, keep=0xFFFF_FFFF, ecc=False):
        self.name = name
        self.addr = addr
        self.access = access
        self.reset = reset
        self.keep = keep
        self.ecc = ecc


def slice_regs(s, num_slices):
    """Every register of slice s, from the register table"""
    err = [("STATUS", "RO"), ("COUNT", "RO"), ("LOC", "RO"), ("ADDR_LO", "RO"), ("ADDR_HI", "RO"),
           ("SYNDROME", "RO"), ("CLEAR", "W")]
    regs = [Reg(f"ERR_{name}_{s}", apb.err_reg(s, H[f"APL_ERR_{name}"]), access) for name, access in err]
    regs += [Reg(f"FENCE_VALID_{s}", apb.fence_reg(s, H["APL_FENCE_VALID"]), "RO", ecc=True),
             Reg(f"FENCE_CLEAR_{s}", apb.fence_reg(s, H["APL_FENCE_CLEAR"]), "W", ecc=True)]
    regs += [Reg(f"FENCE_ENTRY_{s}_{e}", apb.fence_entry(s, e), "RO", ecc=True) for e in range(4)]
    regs += [Reg(f"FLUSH_CTRL_{s}", apb.flush_reg(s, H["APL_FLUSH_CTRL"]), "RW", keep=0x0037_FFFF),
             Reg(f"FLUSH_STATUS_{s}", apb.flush_reg(s, H["APL_FLUSH_STATUS"]), "RO")]
    regs += [Reg(f"POISON_VALID_{s}", apb.poison_reg(s, H["APL_POISON_VALID"]), "RO"),
             Reg(f"POISON_CLEAR_{s}", apb.poison_reg(s, H["APL_POISON_CLEAR"]), "W")]
    for e in range(8):
        regs += [Reg(f"POISON_ADDR_LO_{s}_{e}", apb.poison_addr(s, e), "RO"),
                 Reg(f"POISON_ADDR_HI_{s}_{e}", apb.poison_addr(s, e, high=True), "RO")]
    for p in range(PARTS):
        regs += [Reg(f"HIT_{s}_{p}", apb.counter_reg(s, p, H["APL_CNT_HIT"]), "RW"),
                 Reg(f"MISS_{s}_{p}", apb.counter_reg(s, p, H["APL_CNT_MISS"]), "RW"),
                 Reg(f"OCC_{s}_{p}", apb.counter_reg(s, p, H["APL_CNT_OCC"]), "RO")]
    return regs


def block_regs(num_slices):
    regs = [Reg("IRQ_STATUS", apb.IRQ_STATUS, "RO"),
            Reg("IRQ_ENABLE", apb.IRQ_ENABLE, "RW", keep=(1 << num_slices) - 1),
            Reg("INJ_CTRL", apb.INJ_CTRL, "RW", keep=0x0000_0F77, ecc=True),
            Reg("INJ_BITS", apb.INJ_BITS, "RW", keep=0x01FF_01FF, ecc=True),
            Reg("INJ_WAYS", apb.INJ_WAYS, "RW", keep=0x0000_FFFF, ecc=True),
            Reg("INJ_BIT2", H["APL_INJ_BIT2"], "RW", keep=0x0000_01FF, ecc=True)]
    for s in range(num_slices):
        regs += slice_regs(s, num_slices)
    return regs


def holes(num_slices):
    """Addresses inside the listed ranges that the register table leaves out"""
    addrs = [0x0014, 0x00FC, 0x0110, 0x01FC, 0x0220, 0x02FC, 0x0308, 0x03FC, 0x0810, 0x08FC, 0x0F00, 0x0FFC,
             0x2000, 0x8000, 0xFFFC]
    for s in range(num_slices):
        addrs += [apb.err_reg(s, offset) for offset in (0x1C, 0x40, 0x7C)]
        addrs += [apb.fence_reg(s, offset) for offset in (0x08, 0x0C)]
        addrs += [apb.flush_reg(s, offset) for offset in (0x08, 0x1C)]
        addrs += [apb.poison_reg(s, offset) for offset in (0x08, 0x3C)]
        addrs += [apb.counter_reg(s, p, offset) for p in (0, 7) for offset in (0x0C, 0x3C)]
    return addrs


async def access(regs, addr, write=False, data=0, strb=0xF):
    return await regs.transfer(addr, write=write, data=data, strb=strb)


@cocotb.test()
async def test_registers(dut):
    """Reset values, read-only and unmapped addresses, strobes and quota limits"""
    env = await start(dut, "registers", directed_config(51))
    regs = env.apb
    options = env.stash_en | env.ecc_en << 1 | env.quota_en << 2 | env.amo_en << 3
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


@cocotb.test()
async def test_register_header(dut):
    """The register header gives the offsets, fields and values of the specification"""
    mismatches = []
    for name, value in SPEC.items():
        if name not in H.values:
            mismatches.append(f"{name} is missing")
        elif H[name] != value:
            mismatches.append(f"{name} is {H[name]:#x}, the specification gives {value:#x}")
    for name in sorted(set(H.values) - set(SPEC)):
        mismatches.append(f"{name} = {H[name]:#x} is not in the specification")
    cocotb.log.info(f"register header: {len(H.values)} values compared, {len(mismatches)} mismatches")
    if mismatches:
        raise AssertionError(f"{H.path} disagrees with the specification:\n  " + "\n  ".join(mismatches))


@cocotb.test()
async def test_register_access(dut):
    """Reset values, read-only, write-only and reserved bits, strobes and unmapped slices"""
    env = await start(dut, "register_access", directed_config(52))
    regs = env.apb
    num_slices = 2
    listed = block_regs(num_slices)
    problems = []

    def expect(seen, expected, what):
        if seen != expected:
            problems.append(f"{what}: read {seen:#010x}, expected {expected:#010x}")

    # Read every register at its reset value
    env.log.info(f"reading {len(listed)} registers after reset")
    for reg in listed:
        data, slverr = await access(regs, reg.addr)
        expect(slverr, 0, f"PSLVERR of a read of {reg.name}")
        expect(data, 0 if reg.access == "W" else reg.reset, f"{reg.name} after reset")

    # Refuse writes to read-only registers, whatever the strobes
    env.log.info("writing the read-only registers")
    for reg in listed:
        if reg.access != "RO":
            continue
        for strb in (0xF, 0x0):
            _, slverr = await access(regs, reg.addr, write=True, data=0xFFFF_FFFF, strb=strb)
            expect(slverr, 1, f"PSLVERR of a write to read-only {reg.name} with PSTRB {strb:#x}")
        data, _ = await access(regs, reg.addr)
        expect(data, reg.reset, f"{reg.name} after refused writes")

    # Keep only the defined bits of writable registers
    env.log.info("writing the writable registers")
    ecc_off = not env.ecc_en
    for reg in listed:
        if reg.access != "RW":
            continue
        keep = 0 if reg.ecc and ecc_off else reg.keep
        # Leave START and ARM out, which would start a walk or an injection
        written = 0x7FFE_FFFF if reg.name.startswith(("FLUSH", "INJ_CTRL")) else 0xFFFF_FFFF
        _, slverr = await access(regs, reg.addr, write=True, data=written)
        expect(slverr, 0, f"PSLVERR of a write to {reg.name}")
        data, _ = await access(regs, reg.addr)
        expect(data, written & keep, f"{reg.name} after writing ones")

        # Replace one byte lane and keep the others
        _, slverr = await access(regs, reg.addr, write=True, data=0x0000_0000, strb=0x2)
        expect(slverr, 0, f"PSLVERR of a one-byte write to {reg.name}")
        data, _ = await access(regs, reg.addr)
        expect(data, written & keep & 0xFFFF_00FF, f"{reg.name} after clearing byte 1")
        _, slverr = await access(regs, reg.addr, write=True, data=0x1234_5678, strb=0x0)
        expect(slverr, 0, f"PSLVERR of a write to {reg.name} with no strobe")
        data, _ = await access(regs, reg.addr)
        expect(data, written & keep & 0xFFFF_00FF, f"{reg.name} after a write with no strobe")
        await access(regs, reg.addr, write=True, data=reg.reset)

    # Start no walk from a write whose START byte is not strobed
    control = apb.flush_reg(0, H["APL_FLUSH_CTRL"])
    await access(regs, control, write=True, data=apb.place("FLUSH_CTRL_START", 1) | 0x1, strb=0x7)
    data, _ = await access(regs, apb.flush_reg(0, H["APL_FLUSH_STATUS"]))
    expect(data, 0, "FLUSH_STATUS_0 after a write with START outside the strobes")
    data, _ = await access(regs, control)
    expect(data, 0x1, "FLUSH_CTRL_0 after a write with START outside the strobes")
    await access(regs, control, write=True, data=0)

    # Read write-only registers as zero and accept writes that have nothing to act on
    for reg in listed:
        if reg.access == "W":
            _, slverr = await access(regs, reg.addr, write=True, data=0, strb=0xF)
            expect(slverr, 0, f"PSLVERR of a write of zero to {reg.name}")
            data, _ = await access(regs, reg.addr)
            expect(data, 0, f"{reg.name} after a write")

    # Answer every address of slices at or above NUM_SLICES, and holes, as unmapped
    unmapped = holes(num_slices)
    for s in range(num_slices, MAX_SLICES):
        unmapped += [reg.addr for reg in slice_regs(s, MAX_SLICES)]
    unmapped += [apb.IRQ_STATUS + 1, apb.err_reg(0, 2), apb.counter_reg(1, 3, 3)]
    env.log.info(f"probing {len(unmapped)} unmapped addresses")
    for addr in unmapped:
        data, slverr = await access(regs, addr)
        if (data, slverr) != (0, 1):
            problems.append(f"read of unmapped {addr:#06x} gave data {data:#x} and PSLVERR {slverr}")
        _, slverr = await access(regs, addr, write=True, data=0xFFFF_FFFF)
        if slverr != 1:
            problems.append(f"write of unmapped {addr:#06x} gave PSLVERR {slverr}")

    # Find every writable register still at its reset value
    for reg in listed:
        data, _ = await access(regs, reg.addr)
        expect(data, 0 if reg.access == "W" else reg.reset, f"{reg.name} at the end")
    if problems:
        raise AssertionError(f"{len(problems)} register access problem(s):\n  " + "\n  ".join(problems[:40]))
    await env.finish()
