# APB driver for the register block

import logging

from cocotb.triggers import RisingEdge
from cocotbext.apb import ApbBus, ApbMaster

ID = 0x0000
VERSION = 0x0004
CONFIG0 = 0x0008
CONFIG1 = 0x000C
OPTIONS = 0x0010
HART_PART = 0x0100
QUOTA = 0x0200

ID_VALUE = 0x41504C4C
VERSION_VALUE = 0x00010000
QUOTA_RESET = 0x30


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

    # Register helpers
    async def set_partition(self, hart, part):
        index = hart // 8
        shift = 4 * (hart % 8)
        value = await self.read(HART_PART + 4 * index)
        value = (value & ~(0x7 << shift)) | (part << shift)
        await self.write(HART_PART + 4 * index, value)

    async def set_quota(self, part, quota, error=False):
        await self.write(QUOTA + 4 * part, quota, error=error)
