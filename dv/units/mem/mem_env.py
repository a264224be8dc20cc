# Memory port testbench

import logging
import random
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, First, ReadOnly, RisingEdge
from cocotbext.axi.memory import Memory

from mem_model import AXI_RESP_DECERR, AXI_RESP_OKAY, AXI_RESP_SLVERR, BEATS, LINE_SHIFT, NUM_POISON, MemModel
from tb import params

P = params.Params(params.load(files=params.INCLUDE_FILES + ("apl_job.vh",)))

CLOCK_NS = 2
BEAT_BYTES = P.DATA_W // 8
LINE_MASK = (1 << P.LINE_W) - 1
DATA_MASK = (1 << P.DATA_W) - 1


@dataclass
class Knobs:
    """Probabilities per cycle and latency ranges of the testbench agents"""

    awready: float = 1.0
    wready: float = 1.0
    arready: float = 1.0
    fill_ready: float = 1.0
    r_gap: float = 0.0
    r_latency: tuple = (8, 24)
    b_latency: tuple = (8, 24)
    read_error: float = 0.0
    write_error: float = 0.0
    job_gap: float = 0.0
    wbb_gap: tuple = (1, 3)


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def pack_mjob(kind, trk=0, line=0, wbb=0):
    return (
        (kind << P.MJF_KIND_LSB)
        | (trk << P.MJF_TRK_LSB)
        | ((line & LINE_MASK) << P.MJF_LINE_LSB)
        | (wbb << P.MJF_WBB_LSB)
    )


def pack_wbb(entry, beat, poison, data):
    return (
        (entry << P.WBF_WBB_LSB)
        | (beat << P.WBF_BEAT_LSB)
        | (int(poison) << P.WBF_POISON_LSB)
        | ((data & DATA_MASK) << P.WBF_DATA_LSB)
    )


def read_int(signal):
    try:
        return int(signal.value)
    except ValueError:
        return None


class AxiMemoryShim:
    """AXI4 slave in front of cocotbext-axi's Memory, with reordering and delays

    AxiRam serves one burst at a time in arrival order, so this shim keeps the
    bursts itself and uses the Memory class that AxiRam is built on as the
    store. Read bursts become ready after a random latency, and each R beat is
    taken from a random ready burst, so beats of different IDs interleave. A
    write is stored once its address and both beats are in, and its response
    follows after a random latency, in order per ID. Lines in hold_lines get no
    response until they leave it, and a list in write_resp gives the responses
    of the next writes of its line in order.
    """

    def __init__(self, env):
        self.env = env
        self.memory = Memory(size=2**P.ADDR_W)
        self.hold_lines = set()
        self.write_resp = {}
        self.interleaved = 0
        self.reordered = 0
        self.reset()

    def reset(self):
        self.reads = []
        self.ar_order = []
        self.r_current = None
        self.writes = []
        self.w_early = []
        self.responses = []
        self.b_current = None
        self.aw_presented = False
        self.ar_presented = False

    def line_beats(self, line):
        data = self.memory.read(line << LINE_SHIFT, BEAT_BYTES * BEATS)
        return [int.from_bytes(data[b * BEAT_BYTES : (b + 1) * BEAT_BYTES], "little") for b in range(BEATS)]

    def store_line(self, line, beats):
        data = b"".join(beat.to_bytes(BEAT_BYTES, "little") for beat in beats)
        self.memory.write(line << LINE_SHIFT, data)

    # Handshakes seen in this cycle

    def sample(self, cycle, s):
        env = self.env
        model = env.model
        rng = env.rng
        knobs = env.knobs

        # Write address; data beats follow the order in which addresses were presented
        if s["awvalid"]:
            if not self.aw_presented:
                self.aw_presented = True
                record = {"id": s["awid"], "write": model.aw(cycle, s["awid"], s["awaddr"]), "beats": [],
                          "accepted": False}
                self.aw_record = record
                self.writes.append(record)
                while self.w_early and len(record["beats"]) < BEATS:
                    data, last = self.w_early.pop(0)
                    self._w_beat(cycle, record, data, last)
            if env.drive["m_axi_awready"]:
                self.aw_presented = False
                self.aw_record["accepted"] = True
                self._complete(cycle, self.aw_record)
        else:
            self.aw_presented = False

        # Write data
        if s["wvalid"] and env.drive["m_axi_wready"]:
            target = next((w for w in self.writes if len(w["beats"]) < BEATS), None)
            if target is None:
                self.w_early.append((s["wdata"], s["wlast"]))
            else:
                self._w_beat(cycle, target, s["wdata"], s["wlast"])
                self._complete(cycle, target)

        # Write response
        if self.b_current is not None and s["bready"]:
            response = self.b_current
            self.b_current = None
            self.responses.remove(response)
            if response["write"] is not None:
                model.b(cycle, response["write"], response["resp"])
            env.on_b(response)

        # Read address
        if s["arvalid"]:
            if not self.ar_presented:
                self.ar_presented = True
                model.ar(cycle, s["arid"], s["araddr"])
            if env.drive["m_axi_arready"]:
                self.ar_presented = False
                line = s["araddr"] >> LINE_SHIFT
                responses = [AXI_RESP_OKAY] * BEATS
                if rng.random() < knobs.read_error:
                    kind = rng.choice([AXI_RESP_SLVERR, AXI_RESP_DECERR])
                    which = rng.choice([[0], [1], [0, 1]])
                    for beat in which:
                        responses[beat] = kind
                self.ar_order.append(s["arid"])
                model.ar_accept(cycle, s["arid"], responses)
                self.reads.append(
                    {
                        "id": s["arid"],
                        "line": line,
                        "ready": cycle + rng.randint(*knobs.r_latency),
                        "beat": 0,
                        "resp": responses,
                    }
                )
        else:
            self.ar_presented = False

        # Read data
        if self.r_current is not None and s["rready"]:
            read, beat = self.r_current
            self.r_current = None
            if any(other is not read and other["beat"] == 1 for other in self.reads):
                self.interleaved += 1
            read["beat"] += 1
            if read["beat"] == BEATS:
                if self.ar_order and self.ar_order[0] != read["id"]:
                    self.reordered += 1
                self.ar_order.remove(read["id"])
                self.reads.remove(read)
                model.r_last(cycle, read["id"], read["resp"])

    def _w_beat(self, cycle, record, data, last):
        beat = len(record["beats"])
        if record["write"] is not None:
            self.env.model.w_beat(cycle, record["write"], beat, data, last)
        record["beats"].append(data)

    def _complete(self, cycle, record):
        # Store the line once address and both beats are in, and schedule the response
        if not record["accepted"] or len(record["beats"]) < BEATS or record not in self.writes:
            return
        self.writes.remove(record)
        write = record["write"]
        if write is not None:
            self.store_line(write.line, record["beats"])
        resp = AXI_RESP_SLVERR if self.env.rng.random() < self.env.knobs.write_error else AXI_RESP_OKAY
        forced = self.write_resp.get(write.line) if write is not None else None
        if forced:
            resp = forced.pop(0)
        self.responses.append(
            {
                "id": record["id"],
                "write": write,
                "resp": resp,
                "ready": cycle + self.env.rng.randint(*self.env.knobs.b_latency),
            }
        )

    # Drives for the next cycle

    def decide(self, cycle):
        env = self.env
        rng = env.rng
        knobs = env.knobs
        drive = env.drive
        drive["m_axi_awready"] = int(rng.random() < knobs.awready)
        drive["m_axi_wready"] = int(rng.random() < knobs.wready)
        drive["m_axi_arready"] = int(rng.random() < knobs.arready)

        # Oldest response of each ID, once its latency has passed
        if self.b_current is None:
            seen = set()
            ready = []
            for response in self.responses:
                if response["id"] in seen:
                    continue
                seen.add(response["id"])
                held = response["write"] is not None and response["write"].line in self.hold_lines
                if response["ready"] <= cycle and not held:
                    ready.append(response)
            if ready:
                self.b_current = rng.choice(ready)
        if self.b_current is not None:
            drive["m_axi_bvalid"] = 1
            drive["m_axi_bid"] = self.b_current["id"]
            drive["m_axi_bresp"] = self.b_current["resp"]
        else:
            drive["m_axi_bvalid"] = 0

        # Any ready burst may send its next beat
        if self.r_current is None and rng.random() >= knobs.r_gap:
            ready = [read for read in self.reads if read["ready"] <= cycle]
            if ready:
                read = rng.choice(ready)
                self.r_current = (read, read["beat"])
        if self.r_current is not None:
            read, beat = self.r_current
            drive["m_axi_rvalid"] = 1
            drive["m_axi_rid"] = read["id"]
            drive["m_axi_rdata"] = self.line_beats(read["line"])[beat]
            drive["m_axi_rresp"] = read["resp"][beat]
            drive["m_axi_rlast"] = int(beat == BEATS - 1)
        else:
            drive["m_axi_rvalid"] = 0


class MemEnv:
    """Clock, reset, port drivers, the AXI shim and the reference model"""

    OUTPUTS = {
        "trk_ready": "mem_trk_mjob_ready_o",
        "ev_ready": "mem_ev_mjob_ready_o",
        "mdone_valid": "mem_mdone_valid_o",
        "mdone": "mem_mdone_o",
        "look_hit": "mem_wbb_look_hit_s2_o",
        "free": "mem_wbb_free_o",
        "free2": "mem_wbb_free2_o",
        "free_id": "mem_wbb_free_id_o",
        "freed": "mem_wbb_freed_o",
        "fill_valid": "mem_fill_valid_o",
        "fill": "mem_fill_o",
        "err_valid": "mem_err_valid_o",
        "err_write": "mem_err_write_o",
        "err_addr": "mem_err_addr_o",
        "wfail_valid": "mem_wfail_valid_o",
        "wfail_line": "mem_wfail_line_o",
        "ret_valid": "mem_ret_valid_o",
        "ret_line": "mem_ret_line_o",
        "ret_err": "mem_ret_err_o",
        "pz_evt_valid": "mem_pz_evt_valid_o",
        "pz_evt_full": "mem_pz_evt_full_o",
        "pz_evt_line": "mem_pz_evt_line_o",
        "pz_valid": "mem_pz_valid_o",
        "pz_line": "mem_pz_line_o",
        "awid": "m_axi_awid",
        "awaddr": "m_axi_awaddr",
        "awvalid": "m_axi_awvalid",
        "wdata": "m_axi_wdata",
        "wlast": "m_axi_wlast",
        "wvalid": "m_axi_wvalid",
        "bready": "m_axi_bready",
        "arid": "m_axi_arid",
        "araddr": "m_axi_araddr",
        "arvalid": "m_axi_arvalid",
        "rready": "m_axi_rready",
    }

    # Outputs that must be known after reset, and the payloads that must be
    # known while each valid is high
    CONTROLS = ("trk_ready", "ev_ready", "awvalid", "wvalid", "arvalid", "fill_valid", "bready", "rready",
                "mdone_valid", "err_valid", "wfail_valid", "ret_valid", "free", "free2", "freed", "pz_evt_valid",
                "pz_valid")
    PAYLOADS = {
        "pz_evt_valid": ("pz_evt_full", "pz_evt_line"),
        "mdone_valid": ("mdone",),
        "fill_valid": ("fill",),
        "err_valid": ("err_write", "err_addr"),
        "wfail_valid": ("wfail_line",),
        "ret_valid": ("ret_line", "ret_err"),
        "free": ("free_id",),
        "awvalid": ("awid", "awaddr"),
        "wvalid": ("wdata", "wlast"),
        "arvalid": ("arid", "araddr"),
    }

    INPUTS = (
        "trk_mjob_valid_i",
        "trk_mjob_i",
        "ev_mjob_valid_i",
        "ev_mjob_i",
        "tp_wbb_look_valid_s1_i",
        "tp_wbb_look_line_s1_i",
        "tp_wbb_claim_i",
        "tp_wbb_claim_line_i",
        "dt_wbb_valid_i",
        "dt_wbb_i",
        "dt_fill_ready_i",
        "m_axi_awready",
        "m_axi_wready",
        "m_axi_bid",
        "m_axi_bresp",
        "m_axi_bvalid",
        "m_axi_arready",
        "m_axi_rid",
        "m_axi_rdata",
        "m_axi_rresp",
        "m_axi_rlast",
        "m_axi_rvalid",
        "tp_pz_kill_i",
        "tp_pz_kill_line_i",
        "rg_pz_clear_i",
        "rg_pz_clear_index_i",
    )

    def __init__(self, dut, seed, knobs=None, name="mem"):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.knobs = knobs or Knobs()
        self.log = logging.getLogger(f"cocotb.tb.{name}")
        self.log.setLevel(logging.INFO)
        self.shim = AxiMemoryShim(self)
        self.model = MemModel(self.shim.line_beats, self.log)
        self.cycle = 0
        self.in_reset = True
        self.watchdog_limit = None
        self.abort = Event()
        self.drive = {name: 0 for name in self.INPUTS}
        self._driven = {}
        self._outputs = {key: getattr(dut, name) for key, name in self.OUTPUTS.items()}
        self._inputs = {name: getattr(dut, name) for name in self.INPUTS}
        self.traffic = None
        self.scheduled = []
        self.reset_queues()
        self.freed_count = 0
        self.reset_first_job = None
        self.reset_request = 0
        self.reset_done = Event()

    def reset_queues(self):
        self.job_q = []
        self.job_current = None
        self.ev_q = []
        self.ev_current = None
        self.claim_q = []
        self.claim_now = None
        self.wbb_q = []
        self.look_q = []
        self.look_now = None
        self.look_pending = None
        self.waiters = {}
        self.pz_q = []
        # Jobs told to wait for a write of their line, as a tracker holds them, with the cycle of
        # the answer
        self.held = {}
        self.sent = {}

    # Start and reset

    async def start(self, reset_cycles=5):
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_NS, unit="ns").start())
        self.dut.rst_n.value = 0
        for name, handle in self._inputs.items():
            handle.value = 0
            self._driven[name] = 0
        self._loop_task = cocotb.start_soon(self._loop())
        await self.reset(reset_cycles)

    async def reset(self, cycles=5, first_job=None):
        """Assert reset for some cycles; a job given here is presented in the first cycle after it"""
        self.log.info("cycle %d: reset requested for %d cycles", self.cycle, cycles)
        self.reset_request = cycles
        self.reset_first_job = first_job
        self.reset_done = Event()
        await self.reset_done.wait()
        self.log.info("cycle %d: reset released", self.cycle)

    def _enter_reset(self):
        self.model.reset(self.cycle)
        self.shim.reset()
        for waiter in self.waiters.values():
            waiter.set()
        self.reset_queues()
        if self.traffic is not None:
            self.traffic.on_reset()

    # Cycle loop

    def _apply(self):
        for name, value in self.drive.items():
            if self._driven.get(name) != value:
                self._inputs[name].value = value
                self._driven[name] = value

    async def _loop(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            self._apply_reset()
            self._apply()
            await ReadOnly()
            try:
                self._sample()
            except Exception as error:
                self.model.fail(self.cycle, f"testbench error: {error!r}")
                self.abort.set()
                raise

    def _apply_reset(self):
        if self.reset_request > 0:
            self.dut.rst_n.value = 0
            self.in_reset = True
            self.reset_request -= 1
        elif self.in_reset:
            self.dut.rst_n.value = 1
            self.in_reset = False
            self.reset_done.set()

    def _read_outputs(self):
        s = {}
        for key, handle in self._outputs.items():
            s[key] = read_int(handle)
        return s

    def _sample(self):
        cycle = self.cycle
        s = self._read_outputs()
        if self.watchdog_limit is not None and cycle > self.watchdog_limit:
            self.model.fail(cycle, "watchdog: the test did not finish in time")
            self.abort.set()
            self.watchdog_limit = None
        if self.in_reset:
            self._check_quiet(cycle, s)
            self._enter_reset()
            self._drive_reset(busy=self.reset_request > 0)
            return
        for key in self.CONTROLS:
            if s[key] is None:
                self.model.fail(cycle, f"{self.OUTPUTS[key]} is unknown (X or Z)")
                s[key] = 0
        if not self._payloads_known(cycle, s):
            self.abort.set()
            return
        self._observe(cycle, s)
        self.shim.sample(cycle, s)
        for write in self.model.resolve_cancels(cycle):
            if self.traffic is not None:
                self.traffic.on_cancel(write)
            self._wake(("cancel", write.entry))
        self.model.check_deadlines(cycle)
        for item in [item for item in self.scheduled if item[0] <= cycle]:
            self.scheduled.remove(item)
            item[1]()
        if self.traffic is not None:
            self.traffic.step(cycle)
        self._decide(cycle, s)
        self.shim.decide(cycle + 1)
        if self.model.errors:
            self.abort.set()

    def _payloads_known(self, cycle, s):
        # Stop before an unknown payload reaches the model or the shim
        known = True
        for valid, payloads in self.PAYLOADS.items():
            unknown = [self.OUTPUTS[key] for key in payloads if s[valid] and s[key] is None]
            if unknown:
                self.model.fail(cycle, f"{', '.join(unknown)} unknown (X or Z) while {self.OUTPUTS[valid]} is high")
                known = False
        return known

    def _check_quiet(self, cycle, s):
        # Nothing may be accepted or sent while reset is asserted
        for key in ("trk_ready", "ev_ready", "bready", "rready", "awvalid", "wvalid", "arvalid", "fill_valid",
                    "mdone_valid", "err_valid", "wfail_valid", "ret_valid", "free", "free2", "freed"):
            if s[key] != 0:
                value = "unknown (X or Z)" if s[key] is None else s[key]
                self.model.fail(cycle, f"{self.OUTPUTS[key]} is {value} during reset")

    def _drive_reset(self, busy):
        # Offer transfers on every port during reset, so that a port taking one shows
        drive = self.drive
        for name in self.INPUTS:
            drive[name] = 0
        for name in ("trk_mjob_valid_i", "ev_mjob_valid_i", "m_axi_bvalid", "m_axi_rvalid", "m_axi_awready",
                     "m_axi_wready", "m_axi_arready", "dt_fill_ready_i"):
            drive[name] = int(busy)
        drive["trk_mjob_i"] = pack_mjob(P.MJK_READ, 0, 0)
        drive["ev_mjob_i"] = pack_mjob(P.MJK_CANCEL, 0, 0, 0)

        # The job given to the reset is presented in the first cycle after it
        if not busy and self.reset_first_job is not None:
            self.job_current = self.reset_first_job
            self.reset_first_job = None
            drive["trk_mjob_valid_i"] = 1
            drive["trk_mjob_i"] = self.job_current["word"]

    # Handshakes of this cycle

    def _observe(self, cycle, s):
        drive = self.drive
        model = self.model

        # Cancels first, so the arbitration is checked on what was presented
        offered = {
            "ev": bool(drive["ev_mjob_valid_i"]),
            "trk": bool(drive["trk_mjob_valid_i"]) and self.job_current["kind"] == P.MJK_CANCEL,
        }
        taken = {"ev": offered["ev"] and bool(s["ev_ready"]), "trk": offered["trk"] and bool(s["trk_ready"])}
        model.cancel_offers(cycle, offered, taken)

        if drive["trk_mjob_valid_i"] and s["trk_ready"]:
            job = self.job_current
            self.job_current = None
            self.sent[job["trk"]] = job
            if job["kind"] == P.MJK_READ:
                job["model"] = model.read_job(cycle, job["trk"], job["line"])
            elif job["kind"] == P.MJK_FLUSH_WAIT:
                job["model"] = model.flush_job(cycle, job["trk"], job["line"])
            else:
                model.cancel(cycle, job["wbb"], "trk")
                job["model"] = model.entries.get(job["wbb"])
            job["accept"] = cycle

        if drive["ev_mjob_valid_i"] and s["ev_ready"]:
            cancel = self.ev_current
            self.ev_current = None
            model.cancel(cycle, cancel["entry"], "ev")
            cancel["accept"] = cycle

        if self.claim_now is not None:
            request = self.claim_now
            if s["free_id"] is None:
                model.fail(cycle, "claimed entry ID is unknown")
            else:
                request["write"] = model.claim(cycle, s["free_id"], request["line"])
                if self.traffic is not None:
                    self.traffic.on_claim(cycle, request["write"])
                self._wake(("claim", id(request)))

        if drive["dt_wbb_valid_i"]:
            item = self.wbb_now
            model.wbb_write(cycle, item["entry"], item["beat"], item["data"], item["poison"])
            write = model.entries.get(item["entry"])
            if write is not None and all(d is not None for d in write.data):
                if self.traffic is not None:
                    self.traffic.on_data(write)
                self._wake(("data", write.seq))

        if self.look_pending is not None:
            s1_cycle, request = self.look_pending
            self.look_pending = None
            if s["look_hit"] is None:
                model.fail(cycle, "lookup answer is unknown")
            else:
                model.lookup(s1_cycle, request["line"], s["look_hit"])
                self._wake(("look", id(request)), s["look_hit"])
        if self.look_now is not None:
            self.look_pending = (cycle, self.look_now)

        if s["fill_valid"] and drive["dt_fill_ready_i"]:
            fill = s["fill"]
            trk = field(fill, P.FLF_TRK_LSB, P.TRK_W)
            beat = field(fill, P.FLF_BEAT_LSB, P.BEAT_W)
            err = field(fill, P.FLF_ERR_LSB, 1)
            data = field(fill, P.FLF_DATA_LSB, P.DATA_W)
            job = model.fill(cycle, trk, beat, err, data)
            if job is not None and job.beats == BEATS:
                if self.traffic is not None:
                    self.traffic.on_read_done(job)
                self._wake(("job", trk), job)

        # Send a held job again after a retirement of its line announced after its answer
        if s["ret_valid"]:
            model.retired(cycle, s["ret_line"], s["ret_err"])
            for trk, (job, answered) in list(self.held.items()):
                if job["line"] == s["ret_line"] and answered < cycle:
                    del self.held[trk]
                    model.woken(cycle, trk, s["ret_err"])
                    self.job_q.insert(0, dict(job))

        if s["mdone_valid"] and field(s["mdone"], P.MDF_WAIT_LSB, 1):
            done = s["mdone"]
            trk = field(done, P.MDF_TRK_LSB, P.TRK_W)
            is_read = field(done, P.MDF_KIND_LSB, P.MJK_W) == P.MJK_READ
            if model.mem_wait(cycle, trk, is_read, field(done, P.MDF_ERR_LSB, 1)) is not None:
                self.held[trk] = (self.sent[trk], cycle)
        elif s["mdone_valid"]:
            done = s["mdone"]
            trk = field(done, P.MDF_TRK_LSB, P.TRK_W)
            job = model.mdone(
                cycle,
                trk,
                field(done, P.MDF_KIND_LSB, P.MJK_W),
                field(done, P.MDF_ERR_LSB, 1),
                P.MJK_FLUSH_WAIT,
            )
            if job is not None:
                if self.traffic is not None:
                    self.traffic.on_flush_done(job)
                self._wake(("job", trk), job)

        if s["err_valid"]:
            model.mem_err(cycle, s["err_write"], s["err_addr"])
        if s["wfail_valid"]:
            model.write_failed(cycle, s["wfail_line"])

        # Poisoned-line removals, then the table and its reports
        if drive["tp_pz_kill_i"]:
            model.poison_kill(cycle, drive["tp_pz_kill_line_i"])
        if drive["rg_pz_clear_i"]:
            model.poison_clear(cycle, drive["rg_pz_clear_index_i"])
        lines = [field(s["pz_line"] or 0, index * P.LINE_W, P.LINE_W) for index in range(NUM_POISON)]
        model.poison_check(cycle, s["pz_evt_valid"], s["pz_evt_full"], s["pz_evt_line"], s["pz_valid"], lines)

        if s["freed"]:
            self.freed_count += 1
            model.freed(cycle)

    def on_b(self, response):
        if response["write"] is not None:
            self._wake(("b", response["write"].seq))

    # Drives of the next cycle

    def _offer_next(self):
        claimed = read_int(self.dut.u_wbb.mem_claimed_d)
        pinned = read_int(self.dut.u_wbb.mem_pin_d)
        records = read_int(self.dut.u_pwt.mem_free_any)
        enabled = read_int(self.dut.mem_en_q)
        if claimed is None or pinned is None or records is None or enabled is None:
            raise AssertionError("next writeback buffer offer is unknown (X or Z)")
        entries = ~(claimed | pinned) & ((1 << P.NUM_WBB) - 1)
        return bool(enabled) and bin(entries).count("1") >= 2 and bool(records)

    def _decide(self, cycle, s):
        drive = self.drive
        rng = self.rng
        knobs = self.knobs

        # Tracker jobs, held until taken
        if self.job_current is None and self.job_q and rng.random() >= knobs.job_gap:
            self.job_current = self.job_q.pop(0)
        drive["trk_mjob_valid_i"] = int(self.job_current is not None)
        if self.job_current is not None:
            drive["trk_mjob_i"] = self.job_current["word"]

        # Cancels
        if self.ev_current is None and self.ev_q:
            self.ev_current = self.ev_q.pop(0)
        drive["ev_mjob_valid_i"] = int(self.ev_current is not None)
        if self.ev_current is not None:
            drive["ev_mjob_i"] = pack_mjob(P.MJK_CANCEL, 0, self.ev_current["line"], self.ev_current["entry"])

        # Claim only what the next cycle offers, as S4 of the tag pipeline does. The offer is
        # registered, so its next value is read from the flags that load it.
        self.claim_now = None
        if self.claim_q and self._offer_next():
            self.claim_now = self.claim_q.pop(0)
        drive["tp_wbb_claim_i"] = int(self.claim_now is not None)
        if self.claim_now is not None:
            drive["tp_wbb_claim_line_i"] = self.claim_now["line"]

        # Buffer data, one beat per cycle
        self.wbb_now = None
        due = [item for item in self.wbb_q if item["due"] <= cycle + 1]
        if due:
            self.wbb_now = due[0]
            self.wbb_q.remove(self.wbb_now)
        drive["dt_wbb_valid_i"] = int(self.wbb_now is not None)
        if self.wbb_now is not None:
            item = self.wbb_now
            drive["dt_wbb_i"] = pack_wbb(item["entry"], item["beat"], item["poison"], item["data"])

        # Lookups
        self.look_now = self.look_q.pop(0) if self.look_q else None
        drive["tp_wbb_look_valid_s1_i"] = int(self.look_now is not None)
        if self.look_now is not None:
            drive["tp_wbb_look_line_s1_i"] = self.look_now["line"]

        drive["dt_fill_ready_i"] = int(rng.random() < knobs.fill_ready)

        # Poisoned-line removals, one pulse per cycle
        drive["tp_pz_kill_i"] = 0
        drive["rg_pz_clear_i"] = 0
        if self.pz_q:
            kind, value = self.pz_q.pop(0)
            if kind == "kill":
                drive["tp_pz_kill_i"] = 1
                drive["tp_pz_kill_line_i"] = value
            else:
                drive["rg_pz_clear_i"] = 1
                drive["rg_pz_clear_index_i"] = value

    # Waiting for events

    def _wake(self, key, value=None):
        event = self.waiters.pop(key, None)
        if event is not None:
            event.value = value
            event.set()

    async def _wait_for(self, key):
        event = Event()
        event.value = None
        self.waiters[key] = event
        await event.wait()
        return event.value

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    def at(self, cycle, callback):
        """Run a callback in the sample step of a cycle, before that cycle's drives are chosen"""
        self.scheduled.append((cycle, callback))

    async def until(self, condition, max_cycles, what):
        for _ in range(max_cycles):
            if condition():
                return
            await RisingEdge(self.dut.clk)
        if not condition():
            self.model.fail(self.cycle, f"timed out waiting for {what}")
            raise AssertionError(f"timed out waiting for {what}")

    # Requests used by the tests

    def push_claim(self, line):
        request = {"line": line}
        self.claim_q.append(request)
        return request

    async def claim(self, line):
        """Claim an entry for a line, and return the model's write record"""
        request = self.push_claim(line)
        await self._wait_for(("claim", id(request)))
        return request.get("write")

    def push_data(self, write, beats, poison=(False, False), delay=1, gap=1, order=(0, 1)):
        first = self.cycle + delay
        for index, beat in enumerate(order):
            self.wbb_q.append(
                {"entry": write.entry, "beat": beat, "data": beats[beat], "poison": poison[beat],
                 "due": first + index * gap}
            )

    async def write_data(self, write, beats, poison=(False, False), delay=1, gap=1):
        self.push_data(write, beats, poison, delay, gap)
        await self._wait_for(("data", write.seq))

    async def write_line(self, line, beats=None, poison=(False, False)):
        beats = beats or self.random_line()
        write = await self.claim(line)
        await self.write_data(write, beats, poison)
        return write

    def push_cancel(self, write):
        """Cancel a claim on the eviction port"""
        request = {"entry": write.entry, "line": write.line}
        self.ev_q.append(request)
        return request

    async def cancel(self, write):
        self.push_cancel(write)
        await self._wait_for(("cancel", write.entry))

    def push_trk_cancel(self, write, trk=None):
        """Cancel a claim on the tracker port, in order with that port's other jobs"""
        return self.push_job(P.MJK_CANCEL, write.line, trk, write.entry)

    async def trk_cancel(self, write, trk=None):
        self.push_trk_cancel(write, trk)
        await self._wait_for(("cancel", write.entry))

    def free_tracker(self):
        busy = self.model.busy_trackers() | {job["trk"] for job in self.job_q} | set(self.held)
        if self.job_current is not None:
            busy.add(self.job_current["trk"])
        free = [trk for trk in range(P.NUM_TRK) if trk not in busy]
        return self.rng.choice(free) if free else None

    def push_job(self, kind, line, trk=None, wbb=0):
        trk = self.free_tracker() if trk is None else trk
        job = {"kind": kind, "trk": trk, "line": line, "wbb": wbb, "word": pack_mjob(kind, trk, line, wbb)}
        self.job_q.append(job)
        return job

    async def read(self, line, trk=None):
        """Read a line through a tracker job and return the model's job after beat 1"""
        job = self.push_job(P.MJK_READ, line, trk)
        return await self._wait_for(("job", job["trk"]))

    async def flush(self, line, trk=None):
        job = self.push_job(P.MJK_FLUSH_WAIT, line, trk)
        return await self._wait_for(("job", job["trk"]))

    async def wait_b(self, write):
        if write.b_cycle is None:
            await self._wait_for(("b", write.seq))

    async def lookup(self, line):
        """Look a line up as the tag pipeline does at S1, and return the answer at S2"""
        request = {"line": line}
        self.look_q.append(request)
        return await self._wait_for(("look", id(request)))

    async def kill_poison(self, line):
        """Drop a line from the poisoned-line table as a Stash or MakeInvalid does"""
        self.pz_q.append(("kill", line))
        await self.until(lambda: not self.pz_q, 50, "the poisoned-line removal to be driven")
        await self.cycles(3)

    async def clear_poison(self, index):
        """Free one entry of the poisoned-line table as a register write does"""
        self.pz_q.append(("clear", index))
        await self.until(lambda: not self.pz_q, 50, "the poisoned-line clear to be driven")
        await self.cycles(3)

    def random_line(self):
        return [self.rng.getrandbits(P.DATA_W) for _ in range(BEATS)]

    def fill_memory(self, lines):
        for line in lines:
            self.shim.store_line(line, self.random_line())

    def new_lines(self, count):
        """Distinct lines never used before in this test, with random memory contents"""
        if not hasattr(self, "_used_lines"):
            self._used_lines = set()
        lines = []
        while len(lines) < count:
            line = self.rng.getrandbits(P.LINE_W)
            if line not in self._used_lines:
                self._used_lines.add(line)
                lines.append(line)
        self.fill_memory(lines)
        return lines

    async def settle(self, max_cycles=2000):
        """Wait until every job, write and response has finished"""
        for _ in range(max_cycles):
            await RisingEdge(self.dut.clk)
            busy = (
                self.job_q or self.job_current or self.ev_q or self.ev_current or self.claim_q
                or self.wbb_q or not self.model.idle() or self.shim.reads or self.shim.writes
                or self.shim.responses or self.model.freed_expected or self.model.pending_cancels
                or self.model.expected_failures
                or any(item["until"] is not None or item.get("trk") is not None
                       for item in self.model.expected_errors)
            )
            if self.traffic is not None:
                busy = busy or self.traffic.busy()
            if not busy:
                return
        self.model.fail(self.cycle, "testbench did not settle")

    async def run(self, body, max_cycles):
        """Run a test body under a cycle watchdog, then fail on any recorded error"""
        self.watchdog_limit = self.cycle + max_cycles
        task = cocotb.start_soon(body)
        await First(task.complete, self.abort.wait())
        if not task.done():
            task.cancel()
        else:
            task.result()
        self.watchdog_limit = None
        self.log.info("model counts: %s", dict(self.model.stats))
        assert not self.model.errors, f"{len(self.model.errors)} errors, first: {self.model.errors[0]}"


class Traffic:
    """Random reads, writes, flushes, cancels and lookups over a small set of lines

    A line never has a read and a claim in progress together, and is read only
    once its newest write has both beats, as the trackers' per-line order
    guarantees in the slice. For the same reason a line is not flushed while
    a tracker cancel of its claim waits on the tracker port, because the flush
    wait would hold a waiter that the cancel queued behind it may need.
    """

    def __init__(self, env, lines, rates, total_ops):
        self.env = env
        self.lines = lines
        self.rates = rates
        self.left = total_ops
        self.reading = set()
        self.writing = set()
        self.flushing = 0
        self.pending_data = {}
        self.trk_cancelling = set()

    def on_reset(self):
        self.reading.clear()
        self.writing.clear()
        self.flushing = 0
        self.pending_data.clear()
        self.trk_cancelling.clear()

    def busy(self):
        return self.left > 0 or self.reading or self.writing or self.flushing

    def step(self, cycle):
        env = self.env
        rng = env.rng
        rates = self.rates
        if self.left <= 0:
            return
        if rng.random() < rates.get("lookup", 0.0):
            env.look_q.append({"line": rng.choice(self.lines)})
        if rng.random() < rates.get("write", 0.0) and len(env.claim_q) < 2:
            free = [line for line in self.lines if line not in self.reading and line not in self.writing]
            if free:
                line = rng.choice(free)
                self.writing.add(line)
                env.push_claim(line)
                self.left -= 1
        if rng.random() < rates.get("read", 0.0) and env.free_tracker() is not None:
            free = [line for line in self.lines if line not in self.reading and line not in self.writing]
            if free:
                line = rng.choice(free)
                self.reading.add(line)
                env.push_job(P.MJK_READ, line)
                self.left -= 1
        if rng.random() < rates.get("flush", 0.0) and env.free_tracker() is not None:
            free = [line for line in self.lines if line not in self.trk_cancelling]
            if free:
                line = rng.choice(free)
                self.flushing += 1
                env.push_job(P.MJK_FLUSH_WAIT, line)
                self.left -= 1

    def on_claim(self, cycle, write):
        env = self.env
        rng = env.rng
        if rng.random() < self.rates.get("cancel", 0.0):
            # The tracker port's share is drawn only where a rate for it is given
            trk_share = self.rates.get("trk_cancel")
            if trk_share and rng.random() < trk_share and env.free_tracker() is not None:
                self.trk_cancelling.add(write.line)
                env.push_trk_cancel(write)
            else:
                env.push_cancel(write)
            return
        poison = (rng.random() < self.rates.get("poison", 0.0), rng.random() < self.rates.get("poison", 0.0))
        env.push_data(write, env.random_line(), poison, delay=rng.randint(*env.knobs.wbb_gap),
                      gap=rng.randint(*env.knobs.wbb_gap))

    def on_data(self, write):
        self.writing.discard(write.line)

    def on_cancel(self, write):
        self.writing.discard(write.line)
        self.trk_cancelling.discard(write.line)

    def on_read_done(self, job):
        self.reading.discard(job.line)

    def on_flush_done(self, job):
        self.flushing -= 1
