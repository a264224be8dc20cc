# Step log of one request through a slice

import os

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge

from . import flits, hitprobe
from .env import NUM_SLICES
from .params import INCLUDE_FILES, Params, load
from .sched import read_int

J = Params(load(files=INCLUDE_FILES + ("apl_job.vh",)))

KINDS = ("hit", "clean", "dirty")
READS = (flits.RD_SHARED, flits.RD_UNIQUE)
DIRTY_STATES = (J.HST_M, J.HST_O)

# Offset from the start and length of the window that the hit test of test_perf measures
HIT_WINDOW = (1_250, 10_000)

DJOB_NAMES = {J.DJK_RD_HART: "read for hart", J.DJK_RD_WBB: "victim read-out", J.DJK_EXP_ARRAY: "expect array",
              J.DJK_EXP_WBB: "expect buffer", J.DJK_EXP_FILL: "expect fill", J.DJK_DROP_WBB: "drop buffer",
              J.DJK_DROP_ARRAY: "drop array", J.DJK_EXP_AMO: "expect operand", J.DJK_AMO: "atomic"}
MJOB_NAMES = {J.MJK_READ: "read", J.MJK_FLUSH_WAIT: "flush wait", J.MJK_CANCEL: "cancel", J.MJK_POISON: "poison"}


def enabled():
    """Off unless APL_STEPLOG is set to something other than 0"""
    return os.environ.get("APL_STEPLOG", "0") not in ("", "0")


def bits(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


class Record:
    def __init__(self, hart, txn, line):
        self.hart = hart
        self.txn = txn
        self.line = line
        self.trk = None
        self.kind = None
        self.steps = []
        self.seen = set()
        self.released = False

    def add(self, cycle, name, once=False):
        if once and name in self.seen:
            return
        self.seen.add(name)
        self.steps.append((cycle, get_sim_time("ns"), name))


class StepLog:
    """Follows requests through one slice and prints the first of the wanted kind"""

    def __init__(self, env, kind, slice_index=0, limit=20_000):
        if kind not in KINDS:
            raise ValueError(f"step log kind {kind} is not one of {KINDS}")
        self.env = env
        self.kind = kind
        self.slice_index = slice_index
        self.limit = limit
        self.sl = env.dut.u_llc.g_slice[slice_index].u_slice
        self.pending = {}
        self.by_trk = {}
        self.chosen = None
        self.task = None

    def start(self):
        self.env.log.info(f"step log: following a {self.kind} request in slice {self.slice_index}")
        self.task = cocotb.start_soon(self._run())
        return self.task

    async def _run(self):
        sl = self.sl
        clk = self.env.dut.clk
        first = self.env.sched.now()
        while self.env.sched.now() - first < self.limit:
            await FallingEdge(clk)
            cycle = self.env.sched.now()
            if self._sample(sl, cycle):
                self._print()
                return
        self.env.log.warning(f"step log: no {self.kind} request finished within {self.limit} cycles")

    # Event helpers
    def _rec(self, trk):
        return self.by_trk.get(trk)

    def _note(self, trk, cycle, name, once=False):
        rec = self._rec(trk)
        if rec is not None and not rec.released:
            rec.add(cycle, name, once)

    def _sample(self, sl, cycle):
        # Read arrives at the REQ port
        if read_int(sl.req_valid_i) == 1:
            msg = flits.unpack(flits.REQ, read_int(sl.req_flit_i))
            if msg.op in READS and self.chosen is None:
                rec = Record(msg.hart, msg.txn, msg.line)
                rec.add(cycle, f"REQ flit ({msg.name})")
                self.pending[(msg.hart, msg.txn)] = rec

        # Decode and reservation
        u_req = sl.u_ingress.u_req
        if read_int(sl.ig_take) == 1:
            trk = read_int(sl.trk_free_id)
            key = (read_int(u_req.ig_hart_d1), read_int(u_req.ig_txn_d1))
            rec = self.pending.pop(key, None)
            if rec is not None:
                rec.trk = trk
                rec.add(cycle, f"decode, tracker {trk} reserved")
                self.by_trk[trk] = rec
            elif self.chosen is not None and self.chosen.released and trk == self.chosen.trk:
                self.chosen.steps.append((cycle, get_sim_time("ns"), "tracker reserved by the next request"))
                return True

        # Pipeline stages
        if read_int(sl.ig_req_valid) == 1 and read_int(sl.tp_req_ready) == 1:
            self._note(bits(read_int(sl.ig_req), J.OPF_TRK_LSB, J.TRK_W), cycle, "S0", once=True)
        tagpipe = sl.u_tagpipe
        for stage, valid, op in ((1, tagpipe.tp_valid_s1_q, tagpipe.tp_op_s1_q),
                                 (2, tagpipe.tp_valid_s2_q, tagpipe.tp_op_s2_q),
                                 (3, tagpipe.tp_valid_s3_q, tagpipe.tp_op_s3_q),
                                 (4, tagpipe.tp_valid_s4_q, tagpipe.tp_op_s4_q)):
            if read_int(valid) == 1:
                value = read_int(op)
                if bits(value, J.OPF_KIND_LSB, J.OPK_W) in (J.OPK_NEW, J.OPK_REPLAY):
                    self._note(bits(value, J.OPF_TRK_LSB, J.TRK_W), cycle, f"S{stage}", once=True)

        # S4 decision
        if read_int(sl.tp_start_valid) == 1:
            start = read_int(sl.tp_start)
            trk = bits(start, J.STF_TRK_LSB, J.TRK_W)
            rec = self._rec(trk)
            if rec is not None and not rec.released:
                mode = bits(start, J.STF_MODE_LSB, J.STM_W)
                src = bits(start, J.STF_SRC_LSB, J.SRC_W)
                victim = bits(start, J.STF_VIC_VALID_LSB, 1)
                vic_state = bits(start, J.STF_VIC_STATE_LSB, J.HST_W)
                rec.add(cycle, f"S4 start, mode {mode}, source {src}, victim {victim} state {vic_state}")
                if mode == J.STM_ACTIVE and rec.kind is None:
                    if bits(start, J.STF_HIT_LSB, 1) and src == J.SRC_ARRAY:
                        rec.kind = "hit"
                    elif src == J.SRC_MEM and victim and vic_state in DIRTY_STATES:
                        rec.kind = "dirty"
                    elif src == J.SRC_MEM and victim:
                        rec.kind = "clean"
                    else:
                        rec.kind = "other"
                    if rec.kind == self.kind and self.chosen is None:
                        self.chosen = rec

        # Jobs leaving the trackers and the eviction unit
        if read_int(sl.trk_djob_valid) == 1 and read_int(sl.dt_trk_djob_ready) == 1:
            job = read_int(sl.trk_djob)
            kind = bits(job, J.DJF_KIND_LSB, J.DJK_W)
            self._note(bits(job, J.DJF_TRK_LSB, J.TRK_W), cycle, f"data job: {DJOB_NAMES.get(kind, kind)}")
        if read_int(sl.ev_djob_valid) == 1 and read_int(sl.dt_ev_djob_ready) == 1:
            job = read_int(sl.ev_djob)
            kind = bits(job, J.DJF_KIND_LSB, J.DJK_W)
            self._note(bits(job, J.DJF_TRK_LSB, J.TRK_W), cycle,
                       f"eviction data job: {DJOB_NAMES.get(kind, kind)}")
        if read_int(sl.dt_ddone_valid) == 1:
            done = read_int(sl.dt_ddone)
            kind = bits(done, J.DDF_KIND_LSB, J.DJK_W)
            self._note(bits(done, J.DDF_TRK_LSB, J.TRK_W), cycle, f"data done: {DJOB_NAMES.get(kind, kind)}")
        if read_int(sl.ev_edone_valid) == 1:
            done = read_int(sl.ev_edone)
            kind = "victim safe" if bits(done, J.EDF_KIND_LSB, J.EDK_W) == J.EDK_SAFE else "victim done"
            self._note(bits(done, J.EDF_TRK_LSB, J.TRK_W), cycle, kind)
        if read_int(sl.trk_mjob_valid) == 1 and read_int(sl.mem_trk_mjob_ready) == 1:
            job = read_int(sl.trk_mjob)
            kind = bits(job, J.MJF_KIND_LSB, J.MJK_W)
            self._note(bits(job, J.MJF_TRK_LSB, J.TRK_W), cycle, f"memory job: {MJOB_NAMES.get(kind, kind)}")

        # AXI read
        if read_int(sl.m_axi_arvalid) == 1 and read_int(sl.m_axi_arready) == 1:
            self._note(read_int(sl.m_axi_arid), cycle, "AR")
        if read_int(sl.m_axi_rvalid) == 1 and read_int(sl.m_axi_rready) == 1:
            last = read_int(sl.m_axi_rlast)
            self._note(read_int(sl.m_axi_rid), cycle, "last R beat" if last else "first R beat")
        data = sl.u_data
        if read_int(data.dt_f_go) == 1:
            self._note(read_int(data.dt_f_trk), cycle, f"fill beat {read_int(data.dt_f_last)} moved")
        if read_int(data.dt_rd_valid_s2_q) == 1 and read_int(data.dt_rd_hart_s2_q) == 1:
            job = read_int(data.dt_rd_job_s2_q)
            self._note(bits(job, J.DJF_TRK_LSB, J.TRK_W), cycle,
                       f"array beat {read_int(data.dt_rd_last_s2_q)} read")

        # Mesh outputs and the CompAck
        if read_int(sl.dato_valid_o) == 1:
            msg = flits.unpack(flits.DATO, read_int(sl.dato_flit_o))
            self._note(msg.trk, cycle, f"DAT out beat {msg.beat}")
        if read_int(sl.rspi_valid_i) == 1:
            msg = flits.unpack(flits.RSPI, read_int(sl.rspi_flit_i))
            if msg.op == flits.COMP_ACK:
                self._note(msg.trk, cycle, "CompAck flit")
        if read_int(sl.ig_rsp_valid) == 1:
            event = read_int(sl.ig_rsp)
            if bits(event, J.REF_OP_LSB, J.RSPI_OP_W) == flits.COMP_ACK:
                self._note(bits(event, J.REF_TRK_LSB, J.TRK_W), cycle, "CompAck decoded")

        # Release through the port or when S4 decides the end
        trk_unit = sl.u_trk
        for valid, index, name in ((trk_unit.trk_rel_valid, trk_unit.trk_rel_id, "release"),
                                   (trk_unit.trk_drel_valid_q, trk_unit.trk_drel_id_q, "release at its S4 decision")):
            if read_int(valid) != 1:
                continue
            trk = read_int(index)
            rec = self._rec(trk)
            if rec is not None and not rec.released:
                rec.add(cycle, name)
                rec.released = True
                del self.by_trk[trk]
        return False

    def _print(self):
        rec = self.chosen
        origin = rec.steps[0][0]
        self.env.log.info(f"step log: {self.kind} request of hart {rec.hart}, txn {rec.txn}, line {rec.line:#x}, "
                          f"tracker {rec.trk}, slice {self.slice_index}")
        for cycle, time_ns, name in rec.steps:
            self.env.log.info(f"step log: {time_ns:10.2f} ns  cycle {cycle}  +{cycle - origin:3d}  {name}")


def start(env, kind, slice_index=0):
    """Start the step log when it is switched on; returns the task or None

    For hit traffic, the cycle use of every slice is also counted over the window that the hit
    test measures next.
    """
    if not enabled():
        return None
    if kind == "hit":
        first = env.sched.now() + HIT_WINDOW[0]
        hitprobe.start(env, NUM_SLICES, first, first + HIT_WINDOW[1])
    return StepLog(env, kind, slice_index).start()


PHASES = (("decode to S4", "take", "s4"), ("S4 to AR", "s4", "ar"), ("AR to first R beat", "ar", "r0"),
          ("first R beat to DAT out beat 0", "r0", "dat0"), ("DAT out beat 0 to CompAck decoded", "dat0", "ack"),
          ("CompAck decoded to reservable", "ack", "free"))
REQUEST_KINDS = ("read", "EvictClean", "WriteBack", "other", "grant")
EVICTION_KINDS = ("EvictClean", "WriteBack", "other")
EVICTIONS = (flits.EVICT_CLEAN, flits.WRITE_BACK)
NUM_REQUEST_TRACKERS = 48


class TrackerStats:
    """Mean trackers held per class and request kind, and mean phases of streaming reads in one slice

    A tracker counts from its take at decode (or by the walk) until the cycle after its release,
    the first cycle in which it can be offered again. A release comes through the release port or,
    for a transaction that ends when S4 decides it, through the tracker's own release register.
    A grant reservation counts while the reservation is unused. Phases are taken from reads decoded
    in the window that missed.
    """

    def __init__(self, env, slice_index):
        self.env = env
        self.slice_index = slice_index
        self.sl = env.dut.u_llc.g_slice[slice_index].u_slice
        self.kind = {}
        self.held = {"request": dict.fromkeys(REQUEST_KINDS, 0), "eviction": dict.fromkeys(EVICTION_KINDS, 0)}
        self.reads = {}
        self.done = []
        self.cycles = 0
        self.req_flits = 0
        self.decodes = 0
        self.eviction_decodes = 0
        self.head_waits = {"request": 0, "eviction": 0}
        self.head_other = 0
        self.s0_stall = 0
        self.freeing = []

    async def run(self, first, last):
        clk = self.env.dut.clk
        while self.env.sched.now() < first:
            await FallingEdge(clk)
        while self.env.sched.now() < last:
            await FallingEdge(clk)
            self._sample(self.env.sched.now())

    @staticmethod
    def _class(trk):
        return "request" if trk < NUM_REQUEST_TRACKERS else "eviction"

    def _kind(self, op):
        if op in READS:
            return "read"
        if op == flits.EVICT_CLEAN:
            return "EvictClean"
        if op == flits.WRITE_BACK:
            return "WriteBack"
        return "other"

    def _take(self, trk, kind):
        self.kind[trk] = kind if kind in self.held[self._class(trk)] else "other"

    def _release(self, trk, cycle):
        self.freeing.append(trk)
        rec = self.reads.pop(trk, None)
        if rec is not None:
            rec["free"] = cycle + 1
            self.done.append(rec)

    def _sample(self, cycle):
        sl = self.sl
        trk_unit = sl.u_trk
        ingress = sl.u_ingress
        u_req = ingress.u_req
        self.cycles += 1

        # Count held trackers, then apply the releases of the last cycle
        for trk, kind in self.kind.items():
            self.held[self._class(trk)][kind] += 1
        self.held["request"]["grant"] += read_int(trk_unit.u_alloc.al_rsv_q)
        for trk in self.freeing:
            self.kind.pop(trk, None)
        self.freeing = []

        # Follow the REQ channel and the decode stage
        self.req_flits += read_int(sl.req_valid_i)
        head_op = read_int(u_req.ig_op_d1)
        take = read_int(ingress.ig_take_o) == 1
        eviction_take = read_int(ingress.ig_evt_take_o) == 1
        decided = take or eviction_take or read_int(ingress.ig_refuse_o) == 1 or read_int(ingress.ig_req_decode) == 1
        if read_int(u_req.ig_valid_d1) == 1 and not decided:
            if head_op in EVICTIONS and read_int(ingress.evt_free_i) == 0:
                self.head_waits["eviction"] += 1
            elif head_op not in EVICTIONS and head_op != flits.MASK_UPDATE and read_int(ingress.trk_free_i) == 0:
                self.head_waits["request"] += 1
            else:
                self.head_other += 1
        if read_int(sl.ig_req_valid) == 1 and read_int(sl.tp_req_ready) == 0:
            self.s0_stall += 1

        # Takes at decode and by the walk
        if take:
            self.decodes += 1
            trk = read_int(ingress.trk_free_id_i)
            kind = self._kind(head_op)
            self._take(trk, kind)
            if kind == "read":
                self.reads[trk] = {"take": cycle}
        elif read_int(sl.trk_mt_take) == 1:
            self._take(read_int(sl.trk_free_id), "other")
        if eviction_take:
            self.eviction_decodes += 1
            self._take(read_int(ingress.evt_free_id_i), self._kind(head_op))

        # Steps of reads
        if read_int(sl.tp_start_valid) == 1:
            start = read_int(sl.tp_start)
            rec = self.reads.get(bits(start, J.STF_TRK_LSB, J.TRK_W))
            if rec is not None and bits(start, J.STF_MODE_LSB, J.STM_W) == J.STM_ACTIVE:
                rec.setdefault("s4", cycle)
        if read_int(sl.m_axi_arvalid) == 1 and read_int(sl.m_axi_arready) == 1:
            rec = self.reads.get(read_int(sl.m_axi_arid))
            if rec is not None:
                rec.setdefault("ar", cycle)
        if read_int(sl.m_axi_rvalid) == 1 and read_int(sl.m_axi_rready) == 1:
            rec = self.reads.get(read_int(sl.m_axi_rid))
            if rec is not None:
                rec.setdefault("r0", cycle)
        if read_int(sl.dato_valid_o) == 1:
            msg = flits.unpack(flits.DATO, read_int(sl.dato_flit_o))
            rec = self.reads.get(msg.trk)
            if rec is not None and msg.beat == 0:
                rec.setdefault("dat0", cycle)
        if read_int(sl.ig_rsp_valid) == 1:
            event = read_int(sl.ig_rsp)
            if bits(event, J.REF_OP_LSB, J.RSPI_OP_W) == flits.COMP_ACK:
                rec = self.reads.get(bits(event, J.REF_TRK_LSB, J.TRK_W))
                if rec is not None:
                    rec.setdefault("ack", cycle)

        # Note releases of either path, reservable from the next cycle
        if read_int(trk_unit.trk_rel_valid) == 1:
            self._release(read_int(trk_unit.trk_rel_id), cycle)
        if read_int(trk_unit.trk_drel_valid_q) == 1:
            self._release(read_int(trk_unit.trk_drel_id_q), cycle)

    def figures(self):
        """Mean trackers held per class and kind, and the head's waits as fractions of the window"""
        cycles = max(self.cycles, 1)
        held = {name: {kind: count / cycles for kind, count in kinds.items()} for name, kinds in self.held.items()}
        waits = {name: count / cycles for name, count in self.head_waits.items()}
        return held, waits

    def report(self, log):
        name = f"tracker use, slice {self.slice_index}"
        if not self.cycles:
            raise AssertionError(f"{name}: nothing was sampled")
        held, waits = self.figures()
        for tracker_class, kinds in held.items():
            text = ", ".join(f"{kind} {value:.1f}" for kind, value in kinds.items())
            log.info(f"{name}: mean {tracker_class} trackers held over {self.cycles} cycles: {text}")
        log.info(f"{name}: REQ flits {self.req_flits / self.cycles:.3f} a cycle, "
                 f"request tracker takes {self.decodes / self.cycles:.3f} a cycle, "
                 f"eviction tracker takes {self.eviction_decodes / self.cycles:.3f} a cycle")
        log.info(f"{name}: head waiting for a request tracker {100 * waits['request']:.1f}% of cycles, "
                 f"for an eviction tracker {100 * waits['eviction']:.1f}%, held with a tracker of its class "
                 f"free {100 * self.head_other / self.cycles:.1f}%, "
                 f"S0 refusing a new request {100 * self.s0_stall / self.cycles:.1f}% of cycles")
        misses = [rec for rec in self.done if all(step in rec for step in ("take", "s4", "ar", "r0", "dat0", "ack"))]
        if not misses:
            log.info(f"{name}: no read miss finished in the window")
            return
        total = 0.0
        for label, begin, end in PHASES:
            mean = sum(rec[end] - rec[begin] for rec in misses) / len(misses)
            total += mean
            log.info(f"{name}: {len(misses)} read misses, {label}: mean {mean:.1f} cycles")
        log.info(f"{name}: read miss from decode to reservable: mean {total:.1f} cycles")


def tracker_stats(env, slices, first, last):
    """Start tracker statistics of the given number of slices between two cycles; returns the collectors"""
    stats = [TrackerStats(env, index) for index in range(slices)]
    for item in stats:
        cocotb.start_soon(item.run(first, last))
    return stats
