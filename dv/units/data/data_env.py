# Data array testbench

from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from tb import params

P = params.Params(params.load(files=params.INCLUDE_FILES + ("apl_job.vh",)))

CLOCK_NS = 2
DATA_MASK = (1 << P.DATA_W) - 1


class Early(int):
    """A DAT in beat that nothing waited for when it reached the slice"""


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


class AtomicFlit:
    """The fields of one AtomicData flit"""

    def __init__(self, cycle, flit):
        self.cycle = cycle
        self.hart = field(flit, P.DATOF_HART_LSB, P.HART_W)
        self.txn = field(flit, P.DATOF_TXN_LSB, P.TXN_W)
        self.trk = field(flit, P.DATOF_TRK_LSB, P.TRK_W)
        self.beat = field(flit, P.DATOF_BEAT_LSB, 1)
        self.grant = field(flit, P.DATOF_GRANT_LSB, P.GRANT_W)
        self.err = field(flit, P.DATOF_ERR_LSB, 1)
        self.data = field(flit, P.DATOF_DATA_LSB, P.DATA_W)


class DataEnv:
    """Drives the job, fill and start ports of apl_data and records what leaves it"""

    def __init__(self, dut, log):
        self.dut = dut
        self.log = log
        self.num_slices = int(dut.NUM_SLICES.value)
        self.sets = int(dut.SETS.value)
        self.slice_w = (self.num_slices - 1).bit_length()
        self.cycle = 0
        self.trk_jobs = deque()
        self.ev_jobs = deque()
        self.fills = deque()
        self.start_next = None
        self.dato_ready = 1
        self.wbb_writes = []
        self.dato_flits = []
        self.ddones = []
        self.fills_taken = []
        self.ev_taken = []
        self.read_issues = []
        self.fill_ready_low = 0
        self.dats = deque()
        self.attr_next = None
        self.atomic_flits = []
        self.ddone_errs = []
        self.second_writes = []
        self.read_claims = []
        self.ecc_events = []
        self.scrub_writes = []
        self.snp_waiting = set()
        self.snp_answers = []
        self.snp_strays = []
        self.auto_pull = True
        self.pulls = deque()
        self.pull_due = set()
        self.pulls_sent = []
        self.in_hold_fell = 0
        self._in_hold_prev = None
        self._took = {"trk": False, "ev": False, "fill": False, "dat": False, "pull": False}

    def line(self, set_index, tag=1):
        return (tag << (self.slice_w + (self.sets - 1).bit_length())) | (set_index << self.slice_w)

    @staticmethod
    def djob(kind, trk, line, way, wbb=0, hart=0, txn=0, to_hart=0, to_array=0, err=0, pull=0):
        pull_lsb = getattr(P, "DJF_PULL_LSB", None)
        return ((pull << pull_lsb if pull_lsb is not None else 0) | (err << P.DJF_ERR_LSB) | (kind << P.DJF_KIND_LSB) | (trk << P.DJF_TRK_LSB) | (line << P.DJF_LINE_LSB)
                | (way << P.DJF_WAY_LSB) | (hart << P.DJF_HART_LSB) | (txn << P.DJF_TXN_LSB)
                | (wbb << P.DJF_WBB_LSB) | (to_hart << P.DJF_TO_HART_LSB)
                | (to_array << P.DJF_TO_ARRAY_LSB))

    @staticmethod
    def write_data(trk, beat, data, hart=0):
        return ((P.DATI_WRITE_DATA << P.DATIF_OP_LSB) | (hart << P.DATIF_HART_LSB) | (trk << P.DATIF_TRK_LSB)
                | (beat << P.DATIF_BEAT_LSB) | ((data & DATA_MASK) << P.DATIF_DATA_LSB))

    @staticmethod
    def snoop_data(trk, beat, data, hart, state=0, dirty=1, fwd=0):
        return ((P.DATI_SNP_RESP_DATA << P.DATIF_OP_LSB) | (hart << P.DATIF_HART_LSB) | (trk << P.DATIF_TRK_LSB)
                | (beat << P.DATIF_BEAT_LSB) | (state << P.DATIF_STATE_LSB) | (dirty << P.DATIF_DIRTY_LSB)
                | (fwd << P.DATIF_FWD_LSB) | ((data & DATA_MASK) << P.DATIF_DATA_LSB))

    def data_pull(self, trk, hart):
        """Send a DataPull naming the tracker on RSP out, as the slice does once the expectation is taken"""
        self.pulls.append((trk, hart))
        self.pull_due.add(trk)

    def _write_data_waits(self):
        """True while the head beat is WriteData for a tracker whose DataPull has not left yet"""
        if not self.dats:
            return False
        flit = self.dats[0]
        return (field(flit, P.DATIF_OP_LSB, P.DATI_OP_W) == P.DATI_WRITE_DATA
                and field(flit, P.DATIF_TRK_LSB, P.TRK_W) in self.pull_due)

    def snoop_exp(self):
        return sum(1 << (trk * P.NUM_HARTS + hart) for trk, hart in self.snp_waiting)

    @staticmethod
    def fill(trk, beat, data):
        return (trk << P.FLF_TRK_LSB) | (beat << P.FLF_BEAT_LSB) | ((data & DATA_MASK) << P.FLF_DATA_LSB)

    def start(self, trk, vic_line, way, vic_state):
        """A tracker start that evicts vic_line from way"""
        self.start_next = ((trk << P.STF_TRK_LSB) | (P.STM_ACTIVE << P.STF_MODE_LSB)
                           | (1 << P.STF_VIC_VALID_LSB) | (vic_line << P.STF_VIC_LINE_LSB)
                           | (vic_state << P.STF_VIC_STATE_LSB) | (way << P.STF_WAY_LSB))

    async def begin(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        dut.rst_n.value = 0
        for name in ("tp_start_valid_i", "tp_start_i", "ig_amo_attr_valid_i", "ig_amo_attr_trk_i", "ig_amo_attr_i",
                     "trk_djob_valid_i", "trk_djob_i", "ev_djob_valid_i",
                     "ev_djob_i", "ig_dat_valid_i", "ig_dat_i", "mem_fill_valid_i", "mem_fill_i",
                     "rg_inject_valid_i", "rg_inject_pos0_i", "rg_inject_pos1_i", "rg_inject_two_i",
                     "rg_inject_pos2_i", "rg_inject_three_i"):
            getattr(dut, name).value = 0
        if hasattr(dut, "rspo_valid_i"):
            dut.rspo_valid_i.value = 0
            dut.rspo_op_i.value = 0
            dut.rspo_trk_i.value = 0
        dut.ig_dato_ready_i.value = 1
        for _ in range(5):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self._loop())
        self.log.info("reset released, %d sets, %d slices", self.sets, self.num_slices)

    async def _loop(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1

            # Retire what the edge took
            if self._took["trk"]:
                job = self.trk_jobs.popleft()
                kind = field(job, P.DJF_KIND_LSB, P.DJK_W)
                pull_lsb = getattr(P, "DJF_PULL_LSB", None)
                pulls = kind == P.DJK_EXP_AMO or (kind == P.DJK_EXP_ARRAY and pull_lsb is not None
                                                   and field(job, pull_lsb, 1))
                if pulls and self.auto_pull:
                    self.data_pull(field(job, P.DJF_TRK_LSB, P.TRK_W), field(job, P.DJF_HART_LSB, P.HART_W))
            if self._took["pull"]:
                trk, hart = self.pulls.popleft()
                self.pull_due.discard(trk)
                self.pulls_sent.append((self.cycle, trk, hart))
            if self._took["ev"]:
                self.ev_taken.append((self.cycle, self.ev_jobs.popleft()))
            if self._took["dat"]:
                self.dats.popleft()
            if self._took["fill"]:
                taken = self.fills.popleft()
                self.fills_taken.append((self.cycle, field(taken, P.FLF_TRK_LSB, P.TRK_W),
                                         field(taken, P.FLF_BEAT_LSB, 1)))

            # Drive the next cycle
            dut.trk_djob_valid_i.value = int(bool(self.trk_jobs))
            dut.trk_djob_i.value = self.trk_jobs[0] if self.trk_jobs else 0
            dut.ev_djob_valid_i.value = int(bool(self.ev_jobs))
            dut.ev_djob_i.value = self.ev_jobs[0] if self.ev_jobs else 0
            dut.mem_fill_valid_i.value = int(bool(self.fills))
            dut.mem_fill_i.value = self.fills[0] if self.fills else 0
            # Hold WriteData back until its DataPull has left, one cycle at least
            dat_valid = bool(self.dats) and not self._write_data_waits()
            dut.ig_dat_valid_i.value = int(dat_valid)
            dut.ig_dat_i.value = int(self.dats[0]) if self.dats else 0
            if hasattr(dut, "ig_dat_elig_i"):
                dut.ig_dat_elig_i.value = int(bool(self.dats) and not isinstance(self.dats[0], Early))
            if hasattr(dut, "rspo_valid_i"):
                dut.rspo_valid_i.value = int(bool(self.pulls))
                dut.rspo_op_i.value = P.RSPO_DATA_PULL
                dut.rspo_trk_i.value = self.pulls[0][0] if self.pulls else 0
            dut.ig_amo_attr_valid_i.value = int(self.attr_next is not None)
            dut.ig_amo_attr_trk_i.value = self.attr_next[0] if self.attr_next else 0
            dut.ig_amo_attr_i.value = self.attr_next[1] if self.attr_next else 0
            self.attr_next = None
            dut.tp_start_valid_i.value = int(self.start_next is not None)
            dut.tp_start_i.value = self.start_next or 0
            self.start_next = None
            dut.ig_dato_ready_i.value = self.dato_ready
            if hasattr(dut, "hm_snp_exp_i"):
                dut.hm_snp_exp_i.value = self.snoop_exp()

            await ReadOnly()
            self._took["trk"] = bool(self.trk_jobs) and bool(dut.dt_trk_djob_ready_o.value)
            self._took["ev"] = bool(self.ev_jobs) and bool(dut.dt_ev_djob_ready_o.value)
            self._took["fill"] = bool(self.fills) and bool(dut.dt_fill_ready_o.value)
            self._took["dat"] = dat_valid and bool(dut.dt_dat_ready_o.value)
            self._took["pull"] = bool(self.pulls)
            if self.fills and not int(dut.dt_fill_ready_o.value):
                self.fill_ready_low += 1
            if int(dut.dt_rd_issue.value):
                job = int(dut.dt_rd_job.value)
                self.read_issues.append((self.cycle, field(job, P.DJF_KIND_LSB, P.DJK_W),
                                         field(job, P.DJF_TRK_LSB, P.TRK_W), int(dut.dt_rd_last.value)))
                self.read_claims.append((self.cycle, field(job, P.DJF_TRK_LSB, P.TRK_W),
                                         int(dut.dt_rd_claim.value)))
            if int(dut.dt_i_write.value) or int(dut.dt_amo_write.value):
                self.second_writes.append((self.cycle, int(dut.dt_amo_write.value), int(dut.dt_in_claim.value),
                                           int(dut.dt_second_row.value)))
            if int(dut.dt_scrub_claim.value):
                self.scrub_writes.append((self.cycle, int(dut.dt_scrub_claim.value)))
            if int(dut.dt_ecc_valid_o.value):
                self.ecc_events.append((self.cycle, int(dut.dt_ecc_double_o.value), int(dut.dt_ecc_set_o.value),
                                        int(dut.dt_ecc_way_o.value)))
            if int(dut.dt_wbb_valid_o.value):
                value = int(dut.dt_wbb_o.value)
                self.wbb_writes.append((self.cycle, field(value, P.WBF_WBB_LSB, P.WBB_W),
                                        field(value, P.WBF_BEAT_LSB, 1),
                                        field(value, P.WBF_DATA_LSB, P.DATA_W)))
            if int(dut.dt_dato_valid_o.value) and self.dato_ready:
                flit = int(dut.dt_dato_flit_o.value)
                if field(flit, P.DATOF_OP_LSB, P.DATO_OP_W) == P.DATO_ATOMIC_DATA:
                    self.atomic_flits.append(AtomicFlit(self.cycle, flit))
                else:
                    self.dato_flits.append((self.cycle, field(flit, P.DATOF_TRK_LSB, P.TRK_W),
                                            field(flit, P.DATOF_BEAT_LSB, 1),
                                            field(flit, P.DATOF_DATA_LSB, P.DATA_W),
                                            field(flit, P.DATOF_ERR_LSB, 1)))
            # Count snoop data answers as the collector does, from the snoops still waiting and the
            # array's own decision
            if int(dut.dt_drsp_valid_o.value):
                report = int(dut.dt_drsp_o.value)
                answer = (field(report, P.DRF_TRK_LSB, P.TRK_W), field(report, P.DRF_HART_LSB, P.HART_W))
                take_lsb = getattr(P, "DRF_TAKE_LSB", None)
                taken = take_lsb is None or field(report, take_lsb, 1)
                if taken and answer in self.snp_waiting:
                    self.snp_waiting.discard(answer)
                    self.snp_answers.append((self.cycle, *answer))
                else:
                    self.snp_strays.append((self.cycle, *answer))

            # Note a beat waiting at the queue input whose hold bit falls
            waiting = int(dut.ig_dat_valid_i.value) and not int(dut.dt_dat_ready_o.value)
            hold = int(str(dut.u_in.dt_in_entry.value)[0] == "1") if waiting else 0
            if waiting and self._in_hold_prev is not None and self._in_hold_prev[0] == self.dats[0] and \
                    self._in_hold_prev[1] == 1 and hold == 0:
                self.in_hold_fell += 1
            self._in_hold_prev = (self.dats[0], hold) if waiting else None

            if int(dut.dt_ddone_valid_o.value):
                done = int(dut.dt_ddone_o.value)
                self.ddones.append((self.cycle, field(done, P.DDF_KIND_LSB, P.DJK_W),
                                    field(done, P.DDF_TRK_LSB, P.TRK_W)))
                self.ddone_errs.append((self.cycle, field(done, P.DDF_KIND_LSB, P.DJK_W),
                                        field(done, P.DDF_TRK_LSB, P.TRK_W), field(done, P.DDF_ERR_LSB, 1)))

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def until(self, condition, max_cycles, what):
        for _ in range(max_cycles):
            if condition():
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"cycle {self.cycle}: {what} did not happen within {max_cycles} cycles")

    def done(self, kind, trk):
        return any(k == kind and t == trk for _, k, t in self.ddones)

    def done_since(self, kind, trk, cycle):
        return any(k == kind and t == trk and c >= cycle for c, k, t in self.ddones)

    async def write_line(self, trk, set_index, way, beats):
        """Fill a line into the array alone, with no victim and no requester"""
        started = self.cycle
        self.trk_jobs.append(self.djob(P.DJK_EXP_FILL, trk, self.line(set_index), way, to_array=1))
        for beat, data in enumerate(beats):
            self.fills.append(self.fill(trk, beat, data))
        await self.until(lambda: self.done_since(P.DJK_EXP_FILL, trk, started), 200, f"fill of tracker {trk}")
        self.log.info("cycle %d: set %d way %d written by tracker %d", self.cycle, set_index, way, trk)

    async def read_line(self, trk, set_index, way, hart=1, txn=3):
        """Read a line to a hart and return its two beats"""
        first = len(self.dato_flits)
        started = self.cycle
        self.trk_jobs.append(self.djob(P.DJK_RD_HART, trk, self.line(set_index), way, hart=hart, txn=txn,
                                       to_hart=1))
        await self.until(lambda: self.done_since(P.DJK_RD_HART, trk, started), 200, f"read of tracker {trk}")
        await self.cycles(4)
        beats = {beat: data for _, t, beat, data, _ in self.dato_flits[first:] if t == trk}
        assert sorted(beats) == [0, 1], f"tracker {trk} read returned beats {sorted(beats)}"
        return [beats[0], beats[1]]
