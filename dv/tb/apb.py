# APB driver for the register block

import logging

from cocotb.triggers import ReadOnly, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster

from .reg_header import load

H = load()

ID = H["APL_ID"]
VERSION = H["APL_VERSION"]
CONFIG0 = H["APL_CONFIG0"]
CONFIG1 = H["APL_CONFIG1"]
OPTIONS = H["APL_OPTIONS"]
HART_PART = H["APL_HART_PART"]
QUOTA = H["APL_QUOTA"]
IRQ_STATUS = H["APL_IRQ_STATUS"]
IRQ_ENABLE = H["APL_IRQ_ENABLE"]
INJ_CTRL = H["APL_INJ_CTRL"]
INJ_BITS = H["APL_INJ_BITS"]
INJ_WAYS = H["APL_INJ_WAYS"]

ID_VALUE = H["APL_ID_VALUE"]
VERSION_VALUE = H["APL_VERSION_VALUE"]
QUOTA_RESET = H["APL_QUOTA_RESET"]


def err_reg(slice_index, offset):
    return H["APL_ERR_BASE"] + H["APL_ERR_STRIDE"] * slice_index + offset


def fence_reg(slice_index, offset):
    return H["APL_FENCE_BASE"] + H["APL_FENCE_STRIDE"] * slice_index + offset


def fence_entry(slice_index, entry):
    return fence_reg(slice_index, H["APL_FENCE_ENTRY"] + H["APL_FENCE_ENTRY_STRIDE"] * entry)


def flush_reg(slice_index, offset):
    return H["APL_FLUSH_BASE"] + H["APL_FLUSH_STRIDE"] * slice_index + offset


def poison_reg(slice_index, offset):
    return H["APL_POISON_BASE"] + H["APL_POISON_STRIDE"] * slice_index + offset


def poison_addr(slice_index, entry, high=False):
    offset = H["APL_POISON_ADDR_HI"] if high else H["APL_POISON_ADDR_LO"]
    return poison_reg(slice_index, offset + H["APL_POISON_ADDR_STRIDE"] * entry)


def counter_reg(slice_index, part, offset):
    return H["APL_CNT_BASE"] + H["APL_CNT_SLICE_STRIDE"] * slice_index + H["APL_CNT_PART_STRIDE"] * part + offset


def field(value, name):
    """Field NAME of a register value, by the header's shift and mask"""
    return (value >> H.get(f"APL_{name}_SHIFT", 0)) & H[f"APL_{name}_MASK"]


def place(name, value):
    """A field value shifted into its register position"""
    mask = H[f"APL_{name}_MASK"]
    if value & ~mask:
        raise ValueError(f"{value:#x} does not fit field {name}")
    return value << H.get(f"APL_{name}_SHIFT", 0)


class ApbDriver:
    """cocotbext-apb master that runs only while a transfer is queued"""

    def __init__(self, dut, sched):
        self.sched = sched
        self.master = ApbMaster(ApbBus.from_prefix(dut, "s_apb"), dut.clk, timeout_max=20000)
        self.master.exception_enabled = False
        self.master.log.setLevel(logging.WARNING)
        self.master.return_int = True
        self._stop()
        self.busy = 0
        self.on_write = None
        self.shadow = {}

    def _stop(self):
        if self.master._run_coroutine_obj is not None:
            self.master._run_coroutine_obj.cancel()
            self.master._run_coroutine_obj = None

    def _start(self):
        if self.master._run_coroutine_obj is None:
            self.master._restart()

    async def _finish(self):
        self.busy -= 1
        if self.busy == 0:
            # Let the master return its signals to idle before it sleeps
            await RisingEdge(self.sched.clk)
            await RisingEdge(self.sched.clk)
            if self.busy == 0:
                self._stop()

    async def read(self, addr, error=False):
        self.busy += 1
        self._start()
        try:
            value = await self.master.read(addr, error_expected=error)
        finally:
            await self._finish()
        return value

    async def write(self, addr, data, strb=-1, error=False):
        self.busy += 1
        self._start()
        try:
            await self.master.write(addr, data, strb=strb, error_expected=error)
        finally:
            await self._finish()
        if not error and self.on_write is not None:
            merged = data
            if strb != -1:
                old = self.shadow.get(addr, 0)
                merged = 0
                for lane in range(4):
                    source = data if strb >> lane & 1 else old
                    merged |= source & (0xFF << (8 * lane))
            self.shadow[addr] = merged
            self.on_write(addr, merged)

    def reset(self):
        self.shadow = {}
        self.master.clear()
        self._stop()
        self.busy = 0
        bus = self.master.bus
        bus.psel.value = 0
        bus.penable.value = 0
        bus.pwrite.value = 0
        bus.paddr.value = 0
        bus.pwdata.value = 0
        bus.pstrb.value = 0
        bus.pprot.value = 0

    async def transfer(self, addr, write=False, data=0, strb=0xF, limit=1000):
        """One APB transfer driven here, returning (PRDATA, PSLVERR) whatever they are"""
        while self.busy:
            await RisingEdge(self.sched.clk)
        self.busy += 1
        bus = self.master.bus
        try:
            await self.sched.align()
            bus.psel.value = 1
            bus.penable.value = 0
            bus.pwrite.value = int(write)
            bus.paddr.value = addr
            bus.pwdata.value = data & 0xFFFF_FFFF
            bus.pstrb.value = strb if write else 0
            bus.pprot.value = 0
            await RisingEdge(self.sched.clk)
            bus.penable.value = 1

            # Sample the completion before its edge, so that PENABLE drops right after it
            for _ in range(limit):
                await ReadOnly()
                if int(bus.pready.value) == 1:
                    rdata = int(bus.prdata.value)
                    slverr = int(bus.pslverr.value)
                    await RisingEdge(self.sched.clk)
                    break
                await RisingEdge(self.sched.clk)
            else:
                raise AssertionError(f"APB access to {addr:#06x} got no PREADY within {limit} cycles")
            bus.psel.value = 0
            bus.penable.value = 0
            bus.pwrite.value = 0
            bus.pstrb.value = 0
        finally:
            self.busy -= 1
        if write and not slverr and self.on_write is not None:
            old = self.shadow.get(addr, 0)
            merged = 0
            for lane in range(4):
                source = data if strb >> lane & 1 else old
                merged |= source & (0xFF << (8 * lane))
            self.shadow[addr] = merged
            self.on_write(addr, merged)
        return rdata, slverr

    # Register helpers
    async def set_partition(self, hart, part):
        index = hart // 8
        shift = 4 * (hart % 8)
        value = await self.read(HART_PART + 4 * index)
        value = (value & ~(0x7 << shift)) | (part << shift)
        await self.write(HART_PART + 4 * index, value)

    async def set_quota(self, part, quota, error=False):
        await self.write(QUOTA + 4 * part, quota, error=error)
