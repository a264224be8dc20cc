# Cycle use of the slices under hit traffic

from collections import Counter

import cocotb
from cocotb.triggers import FallingEdge

from . import flits
from .params import INCLUDE_FILES, Params, load
from .sched import read_int

J = Params(load(files=INCLUDE_FILES + ("apl_job.vh",)))
READS = (flits.RD_SHARED, flits.RD_UNIQUE)
NUM_REQUEST_TRACKERS = 48
SOURCES = {J.SRC_NONE: "active without data", J.SRC_ARRAY: "served from the array", J.SRC_MEM: "read from memory",
           J.SRC_FWD: "forwarded"}
MODES = {J.STM_WAIT_LINE: "waiting for the line", J.STM_WAIT_SET: "waiting for a way",
         J.STM_WAIT_WBB: "waiting for an entry", J.STM_DONE: "done at S4", J.STM_UPDATED: "updated at S4"}

# Uses of a cycle at S0, as counted for the idle DAT out cycles
S0_USES = ("new read", "new eviction", "tracker operation", "walk", "S1 held on its set", "write queue full",
           "nothing offered")


def bits(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def request_tracker(op):
    return bits(op, J.OPF_TRK_LSB, J.TRK_W) < NUM_REQUEST_TRACKERS


class HitUse:
    """Counts how one slice spends its cycles from the REQ port to DAT out

    Every new read and eviction takes one S0 cycle and every read served from the array two DAT
    out cycles, so the idle DAT out cycles of the window split into the S0 cycles not spent on a
    new read and the DAT out beats that the reads taken did not need.
    """

    def __init__(self, env, slice_index, first, last):
        self.env = env
        self.slice_index = slice_index
        self.first = first
        self.last = last
        self.sl = env.dut.u_llc.g_slice[slice_index].u_slice
        self.cycles = 0
        self.dato = 0
        self.s0 = Counter()
        self.starts = Counter()
        self.req = Counter()
        self.issue = Counter()
        self.homed = 0

    async def run(self):
        clk = self.env.dut.clk
        while self.env.sched.now() < self.first:
            await FallingEdge(clk)
        while self.env.sched.now() < self.last:
            await FallingEdge(clk)
            self._sample()
        self.report(self.env.log)

    def _sample(self):
        sl = self.sl
        self.cycles += 1
        self.dato += read_int(sl.dato_valid_o)
        self.homed += sum(txn.slice == self.slice_index for agent in self.env.agents() for txn in agent.txns.values())
        self._sample_req()
        self._sample_s0()
        self._sample_starts()
        self._sample_issue()

    def _sample_req(self):
        sl = self.sl
        ingress = sl.u_ingress
        if read_int(sl.req_valid_i):
            op = flits.unpack(flits.REQ, read_int(sl.req_flit_i)).op
            self.req["read" if op in READS else "EvictClean" if op == flits.EVICT_CLEAN else "other"] += 1
        self.req["refused"] += read_int(ingress.ig_refuse_o)
        self.req["buffered"] += read_int(ingress.ig_req_buf_count)
        if read_int(ingress.u_req.ig_valid_d1) and not read_int(ingress.ig_req_decode):
            if not read_int(ingress.u_req.ig_out_space):
                self.req["head held by a full S0 queue"] += 1
            else:
                self.req["head held otherwise"] += 1

    def _sample_s0(self):
        sl = self.sl
        tagpipe = sl.u_tagpipe
        if read_int(tagpipe.tp_fire_s0):
            if read_int(sl.tp_req_ready):
                use = "new read" if request_tracker(read_int(sl.ig_req)) else "new eviction"
            elif read_int(tagpipe.u_s0.tp_mt_op_ready_o):
                use = "walk"
            else:
                use = "tracker operation"
        elif read_int(tagpipe.tp_hold_s1):
            use = "S1 held on its set"
        elif not read_int(tagpipe.tp_take):
            use = "write queue full"
        else:
            use = "nothing offered"
        self.s0[use] += 1

    def _sample_starts(self):
        sl = self.sl
        if not read_int(sl.tp_start_valid):
            return
        start = read_int(sl.tp_start)
        if bits(start, J.STF_TRK_LSB, J.TRK_W) >= NUM_REQUEST_TRACKERS:
            return
        mode = bits(start, J.STF_MODE_LSB, J.STM_W)
        if mode == J.STM_ACTIVE:
            self.starts[SOURCES[bits(start, J.STF_SRC_LSB, J.SRC_W)]] += 1
        else:
            self.starts[MODES.get(mode, "other")] += 1

    def _sample_issue(self):
        # Say why the array's read path issued no beat for a hart in this cycle
        data = self.sl.u_data
        rdq = data.u_rdq
        if read_int(data.dt_rd_issue):
            if not read_int(data.dt_rd_hart):
                self.issue["victim read-out issued"] += 1
            return
        valid = read_int(rdq.dt_slot_valid_q)
        hart_slots = valid & read_int(rdq.dt_slot_hart)
        if hart_slots & read_int(data.dt_slot_ready):
            reason = "read ready, its bank taken by a write"
        elif hart_slots:
            reason = "read held for DAT out or completion space"
        elif valid:
            reason = "victim read-out not ready"
        elif read_int(rdq.dt_trk_rdq_count) or read_int(data.dt_trk_rd_valid):
            reason = "read job entering a slot"
        else:
            reason = "no read job"
        self.issue[reason] += 1

    def report(self, log):
        name = f"hit use, slice {self.slice_index}"
        cycles = max(self.cycles, 1)

        def share(count):
            return f"{count} ({100 * count / cycles:.1f}%)"

        log.info(f"{name}: DAT out busy {share(self.dato)} of {self.cycles} cycles")
        log.info(f"{name}: S0 cycles: " + ", ".join(f"{use} {share(self.s0[use])}" for use in S0_USES))
        log.info(f"{name}: read starts at S4: " +
                 ", ".join(f"{kind} {count}" for kind, count in self.starts.most_common()))

        # Split the idle DAT out cycles
        idle = self.cycles - self.dato
        reads = self.s0["new read"]
        unused = 2 * reads - self.dato
        parts = [("beats of reads answered without DAT out", unused),
                 ("evictions beyond reads", self.s0["new eviction"] - reads)]
        parts += [(use, self.s0[use]) for use in S0_USES[2:]]
        log.info(f"{name}: idle DAT out cycles {idle}: " + ", ".join(f"{label} {count}" for label, count in parts))

        log.info(f"{name}: REQ flits: read {self.req['read']}, EvictClean {self.req['EvictClean']}, "
                 f"other {self.req['other']}, refused at decode {self.req['refused']}, "
                 f"mean buffered {self.req['buffered'] / cycles:.1f}, "
                 f"head held by a full S0 queue {share(self.req['head held by a full S0 queue'])}, "
                 f"held otherwise {share(self.req['head held otherwise'])}")
        log.info(f"{name}: mean hart transactions homed here {self.homed / cycles:.1f}")
        log.info(f"{name}: cycles without a hart beat issued from the array: " +
                 ", ".join(f"{reason} {share(count)}" for reason, count in self.issue.most_common()))


def start(env, slices, first, last):
    """Count the cycle use of every slice between two cycles and report it at the end"""
    probes = [HitUse(env, index, first, last) for index in range(slices)]
    for probe in probes:
        cocotb.start_soon(probe.run())
    return probes
