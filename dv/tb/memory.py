# Memory models behind the latency shims, and AXI monitors at the slice ports

import logging

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge
from cocotbext.axi import AxiBus, AxiRam

from .address import LINE_BYTES
from .sched import read_int

# Shim mode bits, as in apl_tb_mem_shim
READY_GAPS = 1 << 0
VALID_GAPS = 1 << 1
REORDER_R = 1 << 2
INTERLEAVE_R = 1 << 3
REORDER_B = 1 << 4
BURSTY = 1 << 5

BACKPRESSURE_MODES = {
    "none": (0, 0),
    "reorder": (REORDER_R | INTERLEAVE_R | REORDER_B, 0),
    "ready": (READY_GAPS | REORDER_R | INTERLEAVE_R | REORDER_B, 64),
    "valid": (VALID_GAPS | REORDER_R | REORDER_B, 64),
    "both": (READY_GAPS | VALID_GAPS | REORDER_R | INTERLEAVE_R | REORDER_B, 48),
    "bursty": (BURSTY | READY_GAPS | VALID_GAPS | REORDER_R | INTERLEAVE_R | REORDER_B, 96),
}


class MemoryConfig:
    def __init__(self, rd_lat=72, wr_lat=72, backpressure="reorder"):
        self.rd_lat = rd_lat
        self.wr_lat = wr_lat
        self.backpressure = backpressure


class HandshakeMonitor:
    """Reports each valid-and-ready transfer; sleeps while valid is low"""

    def __init__(self, sched, valid, ready, fields, callback, in_reset):
        self.sched = sched
        self.valid = valid
        self.ready = ready
        self.fields = fields
        self.callback = callback
        self.in_reset = in_reset
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await ReadOnly()
            valid = read_int(self.valid)
            if valid == 1:
                if read_int(self.ready) == 1 and not self.in_reset():
                    self.callback({name: read_int(signal) for name, signal in self.fields.items()})
                await RisingEdge(self.sched.clk)
            else:
                await RisingEdge(self.valid)


class SliceMemory:
    """AxiRam behind the shim of one slice, with monitors on the slice side"""

    def __init__(self, env, index, config, seed):
        self.env = env
        self.index = index
        self.config = config
        dut = env.dut
        prefix = f"s{index}"
        self.ram = AxiRam(AxiBus.from_prefix(dut, f"{prefix}_ram"), dut.clk, dut.rst_n,
                          reset_active_level=False, size=2 ** 48)
        for name in ("cocotb.axi", f"cocotb.{dut._name}.{prefix}_ram"):
            logging.getLogger(name).setLevel(logging.WARNING)
        self.ram.write_if.log.setLevel(logging.WARNING)
        self.ram.read_if.log.setLevel(logging.WARNING)
        mode, gap = BACKPRESSURE_MODES[config.backpressure]
        getattr(dut, f"{prefix}_shim_rd_lat").value = config.rd_lat
        getattr(dut, f"{prefix}_shim_wr_lat").value = config.wr_lat
        getattr(dut, f"{prefix}_shim_mode").value = mode
        getattr(dut, f"{prefix}_shim_gap_level").value = gap
        getattr(dut, f"{prefix}_shim_seed").value = seed & 0xFFFF_FFFF
        getattr(dut, f"{prefix}_shim_err_addr").value = 0
        getattr(dut, f"{prefix}_shim_err_rd_en").value = 0
        getattr(dut, f"{prefix}_shim_err_rd_beats").value = 0b11
        getattr(dut, f"{prefix}_shim_err_wr_en").value = 0
        getattr(dut, f"{prefix}_shim_b_hold").value = 0
        getattr(dut, f"{prefix}_shim_rd_hold_last").value = 0
        self.monitors = []
        model = env.model
        in_reset = env.in_reset

        def sig(name):
            return getattr(dut, f"{prefix}_axi_{name}")

        observed = env.observed

        def on_ar(values):
            observed.push("ar", model.on_axi_ar, index, values["arid"], values["araddr"], values["arlen"],
                          values["arsize"], values["arburst"])

        def on_r(values):
            observed.push("r", model.on_axi_r, index, values["rid"], values["rresp"], values["rlast"])

        def on_aw(values):
            observed.push("aw", model.on_axi_aw, index, values["awid"], values["awaddr"], values["awlen"],
                          values["awsize"], values["awburst"])

        def on_w(values):
            observed.push("w", model.on_axi_w, index, values["wdata"], values["wstrb"], values["wlast"])

        def on_b(values):
            observed.push("b", model.on_axi_b, index, values["bid"], values["bresp"])

        specs = [
            ("arvalid", "arready", ("arid", "araddr", "arlen", "arsize", "arburst"), on_ar),
            ("rvalid", "rready", ("rid", "rresp", "rlast"), on_r),
            ("awvalid", "awready", ("awid", "awaddr", "awlen", "awsize", "awburst"), on_aw),
            ("wvalid", "wready", ("wdata", "wstrb", "wlast"), on_w),
            ("bvalid", "bready", ("bid", "bresp"), on_b),
        ]
        for valid, ready, names, callback in specs:
            fields = {name: sig(name) for name in names}
            self.monitors.append(HandshakeMonitor(env.sched, sig(valid), sig(ready), fields, callback, in_reset))

    def start(self):
        for monitor in self.monitors:
            monitor.start()

    def preload(self, line, value):
        self.ram.write(line * LINE_BYTES, value.to_bytes(LINE_BYTES, "little"))

    def set_read_error(self, line, enable=True, beats=(0, 1)):
        """Answer reads of the line with SLVERR on the given beats"""
        getattr(self.env.dut, f"s{self.index}_shim_err_addr").value = line * LINE_BYTES
        getattr(self.env.dut, f"s{self.index}_shim_err_rd_beats").value = sum(1 << beat for beat in beats)
        getattr(self.env.dut, f"s{self.index}_shim_err_rd_en").value = int(enable)

    def set_write_error(self, line, enable=True):
        getattr(self.env.dut, f"s{self.index}_shim_err_addr").value = line * LINE_BYTES
        getattr(self.env.dut, f"s{self.index}_shim_err_wr_en").value = int(enable)

    def set_read_latency(self, cycles):
        """Answer reads whose AR comes from now on after the given number of cycles"""
        getattr(self.env.dut, f"s{self.index}_shim_rd_lat").value = cycles

    def hold_write_responses(self, hold=True):
        """Keep every B response back until released (one already on the bus still goes out)"""
        getattr(self.env.dut, f"s{self.index}_shim_b_hold").value = int(hold)

    def hold_last_read_beat(self, line, hold=True):
        """Keep beat 1 of every read of the line back until released, after its beat 0 has gone out

        The line shares the address register of the error set-up, so set_read_error on another line moves the
        hold too. Without interleaving of R beats the hold stalls every read behind it.
        """
        getattr(self.env.dut, f"s{self.index}_shim_err_addr").value = line * LINE_BYTES
        getattr(self.env.dut, f"s{self.index}_shim_rd_hold_last").value = int(hold)
