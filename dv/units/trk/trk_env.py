# Tracker unit testbench

import heapq
import os
import random
from collections import deque

from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, ReadWrite, RisingEdge

from tb.address import AddressMap
from trk_model import (AT, CI, CS, CU, DDONE_FIELDS, DJOB_FIELDS, E, EC, EDONE_FIELDS, EVICTIONS, I, M, MDONE_FIELDS,
                       MI, MJOB_FIELDS, MODE_NAMES, O, OP_FIELDS, RS, RSPO_FIELDS, RU, REVT_FIELDS,
                       S, SDONE_FIELDS, SJOB_FIELDS, START_FIELDS, WB, ModelError, P, TrackerModel, bits,
                       pack, plan, unpack)

CLOCK_NS = 2

# Harts of the test configuration, spread over the ID space
HARTS = (0, 5, 9, 14, 18, 23, 27, 31)

INPUT_ZERO = (
    "ig_take_i", "ig_take_granted_i", "ig_take_part_i", "ig_take_hart_i", "ig_take_line_i", "ig_evt_take_i",
    "ig_refuse_i", "ig_refuse_hart_i",
    "ig_refuse_part_i", "tp_cam_valid_s1_i", "tp_cam_line_s1_i", "tp_cam_trk_s1_i", "tp_cam_replay_s1_i",
    "tp_start_valid_i", "tp_start_i", "tp_trk_op_ready_i", "ig_rspo_ready_i", "ig_rsp_valid_i", "ig_rsp_i",
    "hm_trk_snp_ready_i", "hm_sdone_valid_i", "hm_sdone_i", "dt_trk_djob_ready_i", "dt_ddone_valid_i",
    "dt_ddone_i", "mem_trk_mjob_ready_i", "mem_rd_ready_i", "mem_mdone_valid_i", "mem_mdone_i", "ev_edone_valid_i",
    "ev_edone_i", "mem_wbb_freed_i", "mt_rsv_req_i", "mt_rsv_part_i", "mem_wfail_valid_i", "mem_wfail_line_i",
    "mem_ret_valid_i", "mem_ret_line_i", "mem_ret_err_i",
)


def parameter(dut, name, default):
    # Parameters come from the simulator, else from the environment
    try:
        return int(getattr(dut, name).value)
    except (AttributeError, ValueError, TypeError):
        return int(os.environ.get(f"TRK_{name}", default))


class Stats(dict):
    def add(self, key, amount=1):
        self[key] = self.get(key, 0) + amount


class Request:
    def __init__(self, hart, op, line, txn, mask, part):
        self.hart = hart
        self.op = op
        self.line = line
        self.txn = txn
        self.mask = mask
        self.part = part
        self.granted = 0
        self.refused = 0

    def describe(self):
        return f"hart {self.hart} op {self.op} line {self.line:#x} txn {self.txn}"


class Port:
    """An event input that takes one event per cycle, in due order"""

    def __init__(self):
        self.heap = []
        self.seq = 0

    def push(self, due, payload):
        self.seq += 1
        heapq.heappush(self.heap, (due, self.seq, payload))

    def pop(self, now):
        if self.heap and self.heap[0][0] <= now:
            return heapq.heappop(self.heap)[2]
        return None

    def __len__(self):
        return len(self.heap)


class TrkEnv:
    """Drives apl_trk from every side and checks it against the reference model"""

    def __init__(self, dut, seed, log):
        self.dut = dut
        self.log = log
        self.rng = random.Random(seed)
        self.sets = parameter(dut, "SETS", 16)
        self.num_slices = parameter(dut, "NUM_SLICES", 2)
        self.quota_en = parameter(dut, "QUOTA_EN", 1)
        self.amap = AddressMap(self.num_slices, self.sets)
        self.model = TrackerModel(self.amap, self.quota_en, log)
        self.stats = Stats()
        self.cycle = 0
        self.max_cycles = 30000
        self.hang_cycles = 3000
        self.last_progress = 0

        # Traffic knobs, changed by the tests
        self.generate = False
        self.p_request = 0.5
        self.harts = list(HARTS)
        self.sets_used = list(range(4))
        self.tags = list(range(1, 13))
        self.op_weights = {RS: 30, RU: 12, CU: 8, WB: 8, EC: 12, CS: 5, CI: 5, MI: 3}
        self.hart_mask = {h: 0xFFFF for h in range(P.NUM_HARTS)}
        self.hart_part = {h: 0 for h in range(P.NUM_HARTS)}
        self.quota = [P.NUM_TRK] * P.NUM_PARTS
        self.p_look = 0.2
        self.p_fence = 0.02
        self.p_fill_err = 0.1
        self.p_flush_err = 0.1
        # Memory jobs told to wait for a write of their line, the cycles from that answer to the
        # retirement that wakes them, and retirements of held lines that wake nothing planned
        self.p_mem_wait = 0.2
        self.wake_offsets = (1, 12)
        self.p_ret_err = 0.2
        self.p_ret_noise = 0.02
        self.p_dirty_data = 0.5
        # Double-bit errors found by atomic jobs that went without the error flag
        self.p_amo_dbe = 0.1
        # Double-bit errors found by reads of the slice copy for a requester
        self.p_read_dbe = 0.0
        self.fwd_choice = (0.5, 0.25, 0.25)
        self.p_wbb_slow = 0.0
        self.p_freed = 0.05
        self.delays = {"snoop": (2, 30), "data": (1, 12), "mem": (4, 60), "ack": (1, 20), "evict": (1, 40),
                       "pull": (3, 25), "wbb": (5, 60), "operand": (3, 40)}
        self.ready = {"op": 0.8, "rspo": 0.8, "snp": 0.8, "djob": 0.8, "mjob": 0.8}
        self.max_outstanding = 64
        self.resend_delay = (1, 12)
        self.hold_acks = set()
        self.held_acks = {}
        # Cycles from a take until its request may enter S1, and failed writes of a line planned
        # at offsets from the take of a request on it
        self.take_to_s1 = 1
        self.fail_after_take = {}
        # Cycles of the take and the first lookup, and the err of each Comp, by line
        self.txn_lines = {}
        self.take_cycles = {}
        self.look_cycles = {}
        self.comp_errs = {}

        # Ingress stand-in
        self.req_fifo = deque()
        self.refused = {h: deque() for h in range(P.NUM_HARTS)}
        self.resends_due = []
        self.outstanding = set()
        self.txn_next = {h: 0 for h in range(P.NUM_HARTS)}
        self.txn_busy = {h: set() for h in range(P.NUM_HARTS)}
        self.trk_req = {}
        self.new_ops = deque()
        self.pending_take = None
        self.pending_refuse = None

        # Tag pipeline stand-in
        self.stage = {1: None, 2: None, 3: None, 4: None}
        self.moving = None
        self.looked = None
        self.s0_ready = False
        self.directory = {}
        self.wbb_free_hist = {}

        # Writeback buffer stand-in
        self.wbb_busy = {}
        self.wbb_next = 0

        # Responders
        self.ports = {name: Port() for name in ("sdone", "ddone", "mdone", "edone", "rsp", "freed", "ret",
                                                   "wfail")}
        self.exp_array = {}
        self.exp_fill = {}
        self.exp_amo = {}
        self.early_fill = {}
        self.starts = {}

        self.drive = {}
        self.debug = bool(int(os.environ.get("TRK_DEBUG", "0")))

    # Clock, reset and the cycle loop

    async def reset(self):
        dut = self.dut
        Clock(dut.clk, CLOCK_NS, unit="ns").start()
        dut.rst_n.value = 0
        for name in INPUT_ZERO:
            getattr(dut, name).value = 0
        dut.cfg_quota_i.value = self._quota_word()
        self.quota_driven = list(self.quota)
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        await ReadOnly()

    def _quota_word(self):
        return sum((q % (1 << P.TRK_W)) << (p * P.TRK_W) for p, q in enumerate(self.quota))

    @staticmethod
    def _int(handle):
        try:
            return int(handle.value)
        except ValueError as error:
            raise ModelError(f"{handle._name} is not a number: {handle.value}") from error

    def _read_reservation(self):
        dut = self.dut
        return dict(free=self._int(dut.trk_free_o), free_any=self._int(dut.trk_free_any_o),
                    free_id=self._int(dut.trk_free_id_o), part_full=self._int(dut.trk_part_full_o),
                    owed=self._int(dut.trk_hart_owed_o), evt_free=self._int(dut.evt_free_o),
                    evt_free_id=self._int(dut.evt_free_id_o), counts=self._int(dut.u_alloc.al_count_q),
                    evt_free_count=bin(self._int(dut.u_alloc.al_evt_free_q)).count("1") +
                    self._int(dut.u_alloc.al_evt_cur_valid_q))

    def _read_outputs(self):
        dut = self.dut
        out = {}
        for name in ("trk_cam_hit_s2_o", "trk_cam_tail_s2_o", "trk_cam_busy_s2_o"):
            out[name] = self._int(getattr(dut, name))
        for valid, data in (("trk_op_valid_o", "trk_op_o"), ("trk_rspo_valid_o", "trk_rspo_flit_o"),
                            ("trk_snp_valid_o", "trk_snp_o"), ("trk_djob_valid_o", "trk_djob_o"),
                            ("trk_mjob_valid_o", "trk_mjob_o")):
            out[valid] = self._int(getattr(dut, valid))
            if out[valid]:
                out[data] = self._int(getattr(dut, data))
        # Releases and grant decisions, seen inside the design
        out["rel_valid"] = self._int(dut.trk_rel_valid)
        out["rel_id"] = self._int(dut.trk_rel_id)
        out["vrel_valid"] = self._int(dut.trk_vrel_valid)
        out["vrel_id"] = self._int(dut.trk_vrel_id)
        out["drel_valid"] = self._int(dut.trk_drel_valid_q)
        out["drel_id"] = self._int(dut.trk_drel_id_q)
        out["done_direct"] = self._int(dut.trk_done_direct)
        out["cg_fire"] = self._int(dut.u_alloc.al_cg_fire)
        out["cg_hart"] = self._int(dut.u_alloc.al_cg_hart)
        return out

    async def step(self):
        dut = self.dut
        await RisingEdge(dut.clk)
        self.cycle += 1
        if self.cycle > self.max_cycles:
            raise AssertionError(f"watchdog: test ran past {self.max_cycles} cycles")
        await ReadWrite()
        reservation = self._read_reservation()
        self.last_reservation = reservation
        # The outputs just read answer the quotas driven in the previous cycle
        self.quota_seen = self.quota_driven
        self.quota_driven = list(self.quota)
        self.drive = {name: 0 for name in INPUT_ZERO}
        self.drive["cfg_quota_i"] = self._quota_word()
        self._drive_ingress(reservation)
        self._drive_pipeline()
        self._drive_events()
        self._drive_readies()
        for name, value in self.drive.items():
            getattr(dut, name).value = value
        await ReadOnly()
        out = self._read_outputs()
        try:
            self._check_cycle(reservation, out)
        except ModelError as error:
            raise AssertionError(f"cycle {self.cycle}: {error}\n{self.model.dump()}") from None
        self._watch()

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await self.step()
        raise AssertionError(f"watchdog: {what} did not happen within {limit} cycles\n{self.model.dump()}")

    def busy(self):
        return bool(self.req_fifo or self.new_ops or any(self.stage.values()) or self.resends_due or
                    any(self.refused.values()) or any(len(p) for p in self.ports.values()) or
                    any(self.held_acks.values()) or not self.model.idle())

    async def drain(self, limit=8000):
        self.generate = False
        await self.run_until(lambda: not self.busy(), limit, "draining")
        await self.run(8)
        assert not self.busy(), "work appeared after draining"
        model = self.model
        assert model.rsv == 0, f"{model.rsv} grant reservations left"
        assert all(c == 0 for c in model.count), f"partition counts left: {model.count}"
        assert all(o == 0 for o in model.owed), "owed requests left"

    def _watch(self):
        progress = self.model.releases + self.stats.get("takes", 0) + self.model.replays
        if progress != self.last_progress or not self.busy():
            self.last_progress = progress
            self.last_change = self.cycle
        elif self.cycle - getattr(self, "last_change", 0) > self.hang_cycles:
            raise AssertionError(f"watchdog: no take, replay or release for {self.hang_cycles} cycles\n"
                                 f"{self.model.dump()}\n{self._dump_env()}")
        if self.cycle % 2000 == 0:
            self.log.info("cycle %d: %d takes, %d releases, %d replays, %d grants, %d in use", self.cycle,
                          self.stats.get("takes", 0), self.model.releases, self.model.replays, self.model.grants,
                          sum(1 for t in self.model.trk if t.state != "free"))

    def _dump_env(self):
        lines = [f"  REQ buffer: {[r.describe() for r in list(self.req_fifo)[:4]]}"]
        lines.append(f"  stages: { {k: (v['kind'], v['op']['trk']) if v else None for k, v in self.stage.items()} }")
        lines.append(f"  refused: { {h: len(q) for h, q in self.refused.items() if q} }")
        return "\n".join(lines)

    # Ingress stand-in: request generation, decode, takes and refusals

    def _new_txn(self, hart):
        for _ in range(1 << P.TXN_W):
            txn = self.txn_next[hart]
            self.txn_next[hart] = (txn + 1) % (1 << P.TXN_W)
            if txn not in self.txn_busy[hart]:
                self.txn_busy[hart].add(txn)
                return txn
        return None

    def request(self, hart, op, line, front=False):
        """Queue a request in the REQ buffer"""
        txn = self._new_txn(hart)
        assert txn is not None, f"hart {hart} has no transaction ID left"
        req = Request(hart, op, line, txn, self.hart_mask[hart], self.hart_part[hart])
        self.outstanding.add((hart, line))
        if front:
            self.req_fifo.appendleft(req)
        else:
            self.req_fifo.append(req)
        return req

    def _generate(self):
        if not self.generate or self.rng.random() >= self.p_request:
            return
        if len(self.outstanding) >= self.max_outstanding:
            return
        hart = self.rng.choice(self.harts)
        if self.refused[hart] or any(r.hart == hart and r.refused for r in self.req_fifo):
            return
        set_index = self.rng.choice(self.sets_used)
        line = self.amap.line_of(0, set_index, self.rng.choice(self.tags))
        if (hart, line) in self.outstanding:
            return
        ops = list(self.op_weights)
        op = self.rng.choices(ops, [self.op_weights[o] for o in ops])[0]
        # Evictions mostly come from a listed hart
        entry = self._find(line)
        if entry is not None and entry["sharers"] and self.rng.random() < 0.5:
            listed = [h for h in bits(entry["sharers"]) if h in self.harts and (h, line) not in self.outstanding
                      and not self.refused[h]]
            if listed:
                hart = self.rng.choice(listed)
                op = self.rng.choice((EC, WB, CU) if entry["state"] != E else (EC, WB, WB))
        self.request(hart, op, line)

    def _drive_ingress(self, res):
        self._generate()
        for due, hart in list(self.resends_due):
            if due <= self.cycle:
                self.resends_due.remove((due, hart))
                req = self.refused[hart].popleft()
                req.granted = 1
                if self.rng.random() < 0.5:
                    # A resend may carry a new transaction ID
                    self.txn_busy[hart].discard(req.txn)
                    req.txn = self._new_txn(hart)
                self.req_fifo.append(req)
        if not self.req_fifo:
            return
        head = self.req_fifo[0]
        part = self.hart_part[head.hart] if not head.granted else head.part
        refusable = not head.granted and head.op not in EVICTIONS
        if head.op in EVICTIONS:
            # EvictClean and WriteBack wait only for an eviction tracker
            if res["evt_free"]:
                self.req_fifo.popleft()
                head.part = part
                self.drive.update(ig_evt_take_i=1, ig_take_part_i=part, ig_take_hart_i=head.hart,
                                  ig_take_line_i=head.line)
                self.pending_take = (res["evt_free_id"], head)
                self.stats.add("evt_takes")
            else:
                self.stats.add("evt_waits")
            return
        if refusable and (res["part_full"] >> part & 1):
            self.req_fifo.popleft()
            head.refused += 1
            head.part = part
            self.refused[head.hart].append(head)
            self.drive.update(ig_refuse_i=1, ig_refuse_hart_i=head.hart, ig_refuse_part_i=part)
            self.pending_refuse = (head.hart, part)
            self.stats.add("refusals")
            return
        if (head.granted and res["free_any"]) or (not head.granted and res["free"]):
            self.req_fifo.popleft()
            head.part = part
            self.drive.update(ig_take_i=1, ig_take_granted_i=head.granted, ig_take_part_i=part,
                              ig_take_hart_i=head.hart, ig_take_line_i=head.line)
            self.pending_take = (res["free_id"], head)
            self.take_cycles.setdefault(head.line, []).append(self.cycle)
            self.txn_lines[(head.hart, head.txn)] = head.line
            for offset in self.fail_after_take.pop(head.line, ()):
                self.fail_write(head.line, self.cycle + offset)

    # Tag pipeline stand-in

    def _find(self, line):
        row = self.directory.setdefault(self.amap.set_of(line), [None] * P.NUM_WAYS)
        for way, entry in enumerate(row):
            if entry is not None and entry["line"] == line and entry["state"] != I:
                return dict(entry, way=way)
        return None

    def _row(self, set_index):
        return self.directory.setdefault(set_index, [None] * P.NUM_WAYS)

    def _drive_pipeline(self):
        stage = self.stage
        # S4: start
        op4 = stage[4]
        if op4 is not None:
            rec = self._decide(op4)
            op4["start"] = rec
            self.drive.update(tp_start_valid_i=1, tp_start_i=pack(START_FIELDS, rec))
        # S1: look up unless an older operation on the set is in S2 to S4
        self.moving = None
        self.looked = None
        op1 = stage[1]
        if op1 is not None:
            set_index = self.amap.set_of(op1["op"]["line"])
            if all(stage[k] is None or self.amap.set_of(stage[k]["op"]["line"]) != set_index for k in (2, 3, 4)):
                self.moving = op1
                if op1["kind"] != P.OPK_DIRUPD:
                    self.looked = op1
                    if op1["kind"] == P.OPK_NEW:
                        self.look_cycles.setdefault(op1["op"]["line"], []).append(self.cycle)
                    self.drive.update(tp_cam_valid_s1_i=1, tp_cam_line_s1_i=op1["op"]["line"],
                                      tp_cam_trk_s1_i=op1["op"]["trk"],
                                      tp_cam_replay_s1_i=int(op1["kind"] == P.OPK_REPLAY))
            else:
                self.stats.add("hold_cycles")
        # S0: take a re-entry first, else a new request
        s1_free = stage[1] is None or self.moving is not None
        self.s0_ready = s1_free and self.rng.random() < self.ready["op"]
        self.drive["tp_trk_op_ready_i"] = int(self.s0_ready)

    def _advance_pipeline(self, trk_op):
        stage = self.stage
        stage[4] = stage[3]
        stage[3] = stage[2]
        stage[2] = self.moving
        if self.moving is not None:
            stage[1] = None
        if trk_op is not None:
            assert stage[1] is None, "re-entry accepted with S1 full"
            stage[1] = trk_op
        elif stage[1] is None and self.new_ops and self.new_ops[0]["ready_at"] <= self.cycle:
            stage[1] = self.new_ops.popleft()

    def _decide(self, item):
        """S4 decision from the lookup answer and the directory"""
        op = item["op"]
        kind = item["kind"]
        ident = op["trk"]
        line = op["line"]
        set_index = self.amap.set_of(line)
        row = self._row(set_index)
        rec = {name: 0 for name in START_FIELDS}
        for name in ("op", "hart", "txn", "line", "granted", "target", "part", "apart", "mask"):
            rec[name] = op.get(name, 0)
        rec["trk"] = ident
        if kind == P.OPK_DIRUPD:
            way = op["way"]
            entry = row[way]
            rec.update(mode=P.STM_UPDATED, way=way, nstate=op["dstate"], nsharers=op["dsharers"])
            if entry is not None:
                rec.update(ostate=entry["state"], osharers=entry["sharers"])
                entry["state"] = op["dstate"]
                entry["sharers"] = op["dsharers"] if op["dstate"] != I else 0
            return rec
        answer = item["answer"]
        if answer["hit"]:
            rec.update(mode=P.STM_WAIT_LINE, holder=answer["tail"])
            return rec
        found = self._find(line)
        hit = found is not None
        state = found["state"] if hit else I
        sharers = found["sharers"] if hit else 0
        look_hit = self.rng.random() < self.p_look
        fence = self.rng.random() < self.p_fence
        p = plan(op["op"], op["hart"], hit, state, sharers, look_hit, fence_miss=fence and not hit)
        rec.update(hit=int(hit), way=found["way"] if hit else 0, ostate=state, osharers=sharers)
        if not hit:
            # The old state of a miss names no line, so give it any value
            rec.update(ostate=self.rng.choice((I, S, E, O, M)), osharers=self.rng.getrandbits(P.NUM_HARTS))
        for name in ("nstate", "nsharers", "snp_valid", "snp_op", "snp_harts", "src", "pull", "resp", "grant",
                     "ack", "wb", "flush_wait", "err", "deposit", "alloc"):
            rec[name] = p[name]
        if p["complete"]:
            rec["mode"] = P.STM_DONE
            if hit:
                self._write(row, found["way"], line, p["nstate"], p["nsharers"])
            return rec
        if p["alloc"]:
            if not self.wbb_free_hist.get(self.cycle - 1, 1):
                rec["mode"] = P.STM_WAIT_WBB
                return rec
            candidates = [w for w in range(P.NUM_WAYS) if (op["mask"] >> w & 1) and not (answer["busy"] >> w & 1)]
            if not candidates:
                rec["mode"] = P.STM_WAIT_SET
                return rec
            invalid = [w for w in candidates if row[w] is None or row[w]["state"] == I]
            way = invalid[0] if invalid else self.rng.choice(candidates)
            victim = row[way]
            rec["way"] = way
            if victim is not None and victim["state"] != I:
                rec.update(vic_valid=1, vic_line=victim["line"], vic_state=victim["state"],
                           vic_sharers=victim["sharers"])
                if victim["state"] in (M, O, E):
                    rec.update(wbb_valid=1, wbb=self._claim())
            elif self.rng.random() < 0.2:
                # An invalid victim may still be reported, and must not enter the CAM
                rec.update(vic_valid=1, vic_line=self.rng.getrandbits(P.LINE_W), vic_state=I)
            self._write(row, way, line, p["nstate"], p["nsharers"])
        else:
            if p["wb"]:
                rec.update(wbb_valid=1, wbb=self._claim())
            if hit:
                self._write(row, found["way"], line, p["nstate"], p["nsharers"])
        rec["mode"] = P.STM_ACTIVE
        return rec

    @staticmethod
    def _write(row, way, line, state, sharers):
        row[way] = dict(line=line, state=state, sharers=sharers if state != I else 0)

    def _claim(self):
        ident = self.wbb_next
        self.wbb_next = (self.wbb_next + 1) % P.NUM_WBB
        self.wbb_busy[ident] = self.wbb_busy.get(ident, 0) + 1
        return ident

    # Event inputs and readies

    def _drive_events(self):
        now = self.cycle
        names = {"sdone": ("hm_sdone_valid_i", "hm_sdone_i"), "ddone": ("dt_ddone_valid_i", "dt_ddone_i"),
                 "mdone": ("mem_mdone_valid_i", "mem_mdone_i"), "edone": ("ev_edone_valid_i", "ev_edone_i"),
                 "rsp": ("ig_rsp_valid_i", "ig_rsp_i")}
        self.events_now = {}
        for port, (valid, data) in names.items():
            event = self.ports[port].pop(now)
            if event is not None:
                self.events_now[port] = event
                fields = {"sdone": SDONE_FIELDS, "ddone": DDONE_FIELDS, "mdone": MDONE_FIELDS,
                          "edone": EDONE_FIELDS, "rsp": REVT_FIELDS}[port]
                self.drive[valid] = 1
                self.drive[data] = pack(fields, {k: v for k, v in event.items() if k != "stray"})
        # One write retirement a cycle, planned or of a line some active tracker holds
        ret = self.ports["ret"].pop(now)
        if ret is None and self.rng.random() < self.p_ret_noise:
            lines = [t.flow.rec["line"] for t in self.model.trk if t.state == "active" and t.flow is not None]
            if lines:
                ret = dict(line=self.rng.choice(lines), err=int(self.rng.random() < self.p_ret_err))
                self.stats.add("ret_noise")
        if ret is not None:
            self.events_now["ret"] = ret
            self.drive["mem_ret_valid_i"] = 1
            self.drive["mem_ret_line_i"] = ret["line"]
            self.drive["mem_ret_err_i"] = ret["err"]
        # Failed write reports
        wfail = self.ports["wfail"].pop(now)
        if wfail is not None:
            self.events_now["wfail"] = wfail
            self.drive["mem_wfail_valid_i"] = 1
            self.drive["mem_wfail_line_i"] = wfail
        freed = self.ports["freed"].pop(now)
        if freed is not None or self.rng.random() < self.p_freed:
            self.drive["mem_wbb_freed_i"] = 1
        self.events_now["freed"] = self.drive["mem_wbb_freed_i"]
        free = self.rng.random() >= self.p_wbb_slow
        self.wbb_free_hist[now] = int(free)
        self.wbb_free_hist.pop(now - 8, None)

    def _drive_readies(self):
        dut = self.dut
        rng = self.rng
        self.drive["ig_rspo_ready_i"] = int(rng.random() < self.ready["rspo"])
        self.drive["hm_trk_snp_ready_i"] = int(rng.random() < self.ready["snp"])
        self.drive["mem_trk_mjob_ready_i"] = int(rng.random() < self.ready["mjob"])
        # The memory port takes reads and other jobs alike here, so its read side shares the ready
        self.drive["mem_rd_ready_i"] = self.drive["mem_trk_mjob_ready_i"]
        # Expectations are always taken at once, reads when the read queue has room
        ready = int(rng.random() < self.ready["djob"])
        if self._int(dut.trk_djob_valid_o):
            kind = unpack(DJOB_FIELDS, self._int(dut.trk_djob_o))["kind"]
            if kind in (P.DJK_EXP_ARRAY, P.DJK_EXP_FILL, P.DJK_DROP_ARRAY):
                ready = 1
        self.drive["dt_trk_djob_ready_i"] = ready

    # Checks and responses after each cycle

    def _check_cycle(self, reservation, out):
        model = self.model
        now = self.cycle
        d = self.drive
        model.tick(now)
        model.check_reservation(reservation, self.quota_seen)

        # Lookup answer of the previous cycle, and this cycle's lookup
        if self.stage[2] is not None and self.stage[2]["kind"] != P.OPK_DIRUPD:
            item = self.stage[2]
            expected = item["predicted"]
            got = dict(hit=out["trk_cam_hit_s2_o"], tail=out["trk_cam_tail_s2_o"], busy=out["trk_cam_busy_s2_o"])
            where = f"lookup of tracker {item['op']['trk']} line {item['op']['line']:#x}"
            if got["hit"] != expected["hit"] or (expected["hit"] and got["tail"] != expected["tail"]):
                raise ModelError(f"{where}: hit {got['hit']} tail {got['tail']}, expected hit "
                                 f"{expected['hit']} tail {expected['tail']}")
            if got["busy"] != expected["busy"]:
                raise ModelError(f"{where}: busy ways {got['busy']:#06x}, expected {expected['busy']:#06x}")
            model.lookup(item["op"]["trk"], expected)
            item["answer"] = dict(expected)
            if expected["hit"]:
                self.stats.add("cam_hits")
        if self.looked is not None:
            item = self.looked
            item["predicted"] = model.predict_lookup(item["op"]["line"], item["op"]["trk"],
                                                     item["kind"] == P.OPK_REPLAY)

        # Grant decisions, takes and refusals
        take = getattr(self, "pending_take", None)
        self.pending_take = None
        refuse = getattr(self, "pending_refuse", None)
        self.pending_refuse = None
        if out["cg_fire"]:
            request_take = take is not None and take[0] < P.NUM_TRK
            # The grant decision compares the count with the quota a cycle late, as the full flags do
            model.grant(out["cg_hart"], now, bool(request_take and not take[1].granted),
                        take[1].part if request_take else None, self.quota_seen)
        if take is not None:
            ident, req = take
            model.take(ident, bool(req.granted), req.part, req.hart, now)
            self.stats.add("takes")
            self.trk_req[ident] = req
            op = dict(kind=P.OPK_NEW, op=req.op, hart=req.hart, txn=req.txn, line=req.line, granted=req.granted,
                      target=req.hart, part=req.part, apart=req.part, mask=req.mask, trk=ident)
            self.new_ops.append(dict(kind=P.OPK_NEW, op=op, ready_at=now + self.take_to_s1))
        if refuse is not None:
            model.refuse(*refuse)

        if self.debug:
            self._trace(out)

        # Releases
        if out["vrel_valid"]:
            model.victim_release(out["vrel_id"], now)
        if out["rel_valid"]:
            ident = out["rel_id"]
            model.release(ident, now)
            self._finish(ident)
        if out["drel_valid"]:
            ident = out["drel_id"]
            model.direct_release(ident, now)
            self._finish(ident)
        if self.events_now.get("freed"):
            model.wbb_freed(now)

        # Completions delivered this cycle
        events = self.events_now
        if "edone" in events:
            e = events["edone"]
            model.flow_of(e["trk"], "eviction event").evict_done(e["kind"], now)
        if "sdone" in events:
            e = events["sdone"]
            model.flow_of(e["trk"], "snoop completion").snoop_done(e, now)
        if "ddone" in events:
            e = events["ddone"]
            if e["kind"] == P.DJK_EXP_AMO:
                model.operand_stored(e["trk"], now)
                self.exp_amo[e["trk"]]["stored"] = True
            else:
                model.flow_of(e["trk"], "data completion").data_done(e["kind"], e["err"], now)
        if "mdone" in events:
            e = events["mdone"]
            model.flow_of(e["trk"], "memory completion").mem_done(e["kind"], e["err"], now, e.get("wait", 0))
        if "ret" in events:
            e = events["ret"]
            for tracker in model.trk:
                if tracker.state == "active" and tracker.flow is not None and tracker.flow.rec["line"] == e["line"]:
                    if tracker.flow.retired(e["err"], now):
                        self.stats.add("mem_wakes")
                        self.stats.add(f"wake_after_{min(tracker.flow.wakes[-1], 5)}")
        if "rsp" in events:
            e = events["rsp"]
            if e.get("stray"):
                self.stats.add("stray_acks")
            else:
                model.flow_of(e["trk"], "CompAck").ack(now)
        if "wfail" in events:
            line = events["wfail"]
            for ident, req in self.trk_req.items():
                if req.line == line:
                    model.write_failed(ident, req.op, now)
            model.note_write_failure(line, now)

        # Start at S4
        if self.stage[4] is not None:
            rec = self.stage[4]["start"]
            model.start(rec, now, bool(out["done_direct"]))
            self._after_start(rec)

        # Transfers out of the trackers
        trk_op = None
        if out["trk_op_valid_o"] and d["tp_trk_op_ready_i"]:
            op = unpack(OP_FIELDS, out["trk_op_o"])
            model.reentry(op, now)
            trk_op = dict(kind=op["kind"], op=op)
        if out["trk_snp_valid_o"] and d["hm_trk_snp_ready_i"]:
            job = unpack(SJOB_FIELDS, out["trk_snp_o"])
            model.snoop_job(job, now)
            self._home(job)
        if out["trk_djob_valid_o"] and d["dt_trk_djob_ready_i"]:
            job = unpack(DJOB_FIELDS, out["trk_djob_o"])
            model.data_job(job, now)
            self._data(job)
        if out["trk_mjob_valid_o"] and d["mem_trk_mjob_ready_i"]:
            job = unpack(MJOB_FIELDS, out["trk_mjob_o"])
            model.mem_job(job, now)
            self._mem(job)
        if out["trk_rspo_valid_o"] and d["ig_rspo_ready_i"]:
            flit = unpack(RSPO_FIELDS, out["trk_rspo_flit_o"])
            model.rsp_out(flit, now)
            self._hart_rsp(flit)
        self._advance_pipeline(trk_op)

    def _trace(self, out):
        parts = []
        if out["rel_valid"]:
            line = self.model.trk[out["rel_id"]].line
            parts.append(f"release {out['rel_id']} line {line if line is None else hex(line)}")
        if out["vrel_valid"]:
            line = self.model.trk[out["vrel_id"]].vic_line
            parts.append(f"victim release {out['vrel_id']} line {line if line is None else hex(line)}")
        if self.looked is not None:
            op = self.looked["op"]
            parts.append(f"lookup {op['trk']} line {op['line']:#x} set {self.amap.set_of(op['line'])}")
        if self.stage[4] is not None:
            rec = self.stage[4]["start"]
            parts.append(f"start {rec['trk']} {MODE_NAMES[rec['mode']]} line {rec['line']:#x}")
        if out["trk_op_valid_o"] and self.drive["tp_trk_op_ready_i"]:
            parts.append(f"re-entry {unpack(OP_FIELDS, out['trk_op_o'])['trk']}")
        if parts:
            self.log.info("trace %d: %s", self.cycle, "; ".join(parts))

    def _delay(self, name):
        low, high = self.delays[name]
        return self.cycle + self.rng.randint(low, high)

    def _after_start(self, rec):
        ident = rec["trk"]
        mode = rec["mode"]
        if mode == P.STM_UPDATED:
            return
        self.starts[ident] = rec
        if mode == P.STM_ACTIVE and rec["vic_valid"]:
            dirty = rec["vic_state"] in (M, O)
            safe = self._delay("evict") if dirty else self.cycle + self.rng.randint(1, 4)
            self.ports["edone"].push(safe, dict(kind=P.EDK_SAFE, trk=ident))
            self.ports["edone"].push(safe + self.rng.randint(1, self.delays["evict"][1]),
                                     dict(kind=P.EDK_DONE, trk=ident))

    def _finish(self, ident):
        req = self.trk_req.pop(ident, None)
        if req is not None:
            self.outstanding.discard((req.hart, req.line))
            self.txn_busy[req.hart].discard(req.txn)
        self.starts.pop(ident, None)
        self.exp_array.pop(ident, None)
        self.exp_fill.pop(ident, None)
        self.exp_amo.pop(ident, None)
        self.early_fill.pop(ident, None)

    def _ack(self, ident, due):
        rec = self.starts[ident]
        ack = dict(op=P.RSPI_COMP_ACK, hart=rec["hart"], trk=ident)
        if rec["hart"] in self.hold_acks:
            self.held_acks.setdefault(rec["hart"], []).append(ack)
        else:
            self.ports["rsp"].push(due, ack)

    def only_ack_left(self, hart, line):
        for tracker in self.model.trk:
            if tracker.state == "active" and tracker.line == line and tracker.flow.rec["hart"] == hart:
                return tracker.flow.pending() == ["CompAck"] and self.acks_held(hart)
        return False

    def acks_held(self, hart):
        return bool(self.held_acks.get(hart))

    def stray_ack(self, hart, ident, due):
        """Send a CompAck that no tracker waits for, which the model does not count"""
        self.ports["rsp"].push(due, dict(op=P.RSPI_COMP_ACK, hart=hart, trk=ident, stray=True))

    def fail_write(self, line, due):
        self.ports["wfail"].push(due, line)

    def release_acks(self, hart):
        for ack in self.held_acks.pop(hart, []):
            self.ports["rsp"].push(self.cycle + 1, ack)

    def sample_free(self):
        return self.last_reservation["free"]

    # Responders

    def _home(self, job):
        ident = job["trk"]
        rng = self.rng
        targets = job["harts"]
        answer = dict(trk=ident, src=P.SJS_TRK, imask=0, fwd=0, data=0, dirty=0)
        op = job["op"]
        if op in (P.SNP_SHARED_FWD, P.SNP_UNIQUE_FWD):
            choice = rng.choices(("holds", "evicting", "none"), self.fwd_choice)[0]
            if choice == "none":
                answer.update(imask=targets)
            elif op == P.SNP_SHARED_FWD:
                answer.update(fwd=1, data=1, dirty=int(choice == "evicting" or rng.random() < 0.5),
                              imask=targets if choice == "evicting" else 0)
            else:
                answer.update(fwd=1, imask=targets)
            self.stats.add(f"fwd_{choice}")
        elif op == P.SNP_CLEAN:
            choice = rng.choice(("keep", "keep_dirty", "none", "evicting"))
            answer.update(imask=targets if choice in ("none", "evicting") else 0,
                          data=int(choice in ("keep_dirty", "evicting")))
            answer["dirty"] = answer["data"]
            self.stats.add(f"clean_{choice}")
        elif op == P.SNP_INVALID:
            answer.update(imask=targets)
            # Only an E owner, which the plan expects a deposit from, can return dirty data
            if self.starts[ident]["deposit"] and rng.random() < self.p_dirty_data:
                answer.update(data=1, dirty=1)
        else:
            answer.update(imask=targets)
        due = self._delay("snoop")
        self.ports["sdone"].push(due, answer)
        if answer["data"]:
            self._land(ident, self.cycle + rng.randint(2, self.delays["snoop"][1] + 4), "deposit")
        if answer["fwd"]:
            self._ack(ident, self._delay("ack") + 2)

    def _land(self, ident, due, what):
        if ident not in self.exp_array:
            raise ModelError(f"tracker {ident}: {what} data arrives with no expectation registered")
        self.ports["ddone"].push(due, dict(kind=P.DJK_EXP_ARRAY, trk=ident, err=0))

    def _data(self, job):
        ident = job["trk"]
        kind = job["kind"]
        if kind == P.DJK_EXP_ARRAY:
            self.exp_array[ident] = job
        elif kind == P.DJK_EXP_FILL:
            self.exp_fill[ident] = job
            if ident in self.early_fill:
                self._fill(ident, max(self.early_fill.pop(ident), self.cycle + 1))
        elif kind == P.DJK_DROP_ARRAY:
            if ident not in self.exp_array:
                raise ModelError(f"tracker {ident}: array destination dropped with none registered")
            del self.exp_array[ident]
        elif kind == P.DJK_RD_HART:
            due = self._delay("data")
            err = job["err"]
            if not err and self.p_read_dbe and self.rng.random() < self.p_read_dbe:
                err = 1
                self.stats.add("read_dbe")
            self.ports["ddone"].push(due, dict(kind=P.DJK_RD_HART, trk=ident, err=err))
            if self.starts[ident]["ack"]:
                self._ack(ident, self.cycle + self.rng.randint(2, self.delays["ack"][1] + 8))
        elif kind == P.DJK_RD_WBB:
            self.ports["ddone"].push(self._delay("data"), dict(kind=P.DJK_RD_WBB, trk=ident, err=0))
        elif kind == P.DJK_EXP_AMO:
            self.exp_amo[ident] = dict(job=job, stored=False)
        elif kind == P.DJK_AMO:
            entry = self.exp_amo.get(ident)
            if entry is None or not entry["stored"]:
                raise ModelError(f"tracker {ident}: atomic job with no operand in the store")
            err = job["err"]
            if not err and self.rng.random() < self.p_amo_dbe:
                err = 1
                self.stats.add("amo_dbe")
            self.stats.add("amo_jobs")
            self.ports["ddone"].push(self._delay("data"), dict(kind=P.DJK_AMO, trk=ident, err=err))

    def _fill(self, ident, due):
        err = int(self.rng.random() < self.p_fill_err)
        self.ports["ddone"].push(due, dict(kind=P.DJK_EXP_FILL, trk=ident, err=err))
        if self.starts[ident]["ack"]:
            self._ack(ident, due + self.rng.randint(1, self.delays["ack"][1]))
        self.stats.add("fill_errors" if err else "fills")

    def _mem(self, job):
        ident = job["trk"]
        kind = job["kind"]
        if kind in (P.MJK_READ, P.MJK_FLUSH_WAIT) and self.rng.random() < self.p_mem_wait:
            # Answer that a write of the line is pending, and retire a write of it later
            answer = self._delay("mem")
            err = int(kind == P.MJK_FLUSH_WAIT and self.rng.random() < self.p_flush_err)
            self.ports["mdone"].push(answer, dict(kind=kind, trk=ident, err=err, wait=1))
            wake = answer + self.rng.randint(*self.wake_offsets)
            self.ports["ret"].push(wake, dict(line=job["line"], err=int(self.rng.random() < self.p_ret_err)))
            self.stats.add("mem_waits")
            return
        if kind == P.MJK_READ:
            # The data array holds fill beats until their expectation is registered
            due = self._delay("mem")
            if ident in self.exp_fill:
                self._fill(ident, due)
            else:
                self.early_fill[ident] = due
        elif kind == P.MJK_FLUSH_WAIT:
            err = int(self.rng.random() < self.p_flush_err)
            self.ports["mdone"].push(self._delay("mem"), dict(kind=P.MJK_FLUSH_WAIT, trk=ident, err=err))
        elif kind == P.MJK_CANCEL:
            self.stats.add("cancels")
            self.ports["freed"].push(self.cycle + 2, 1)

    def _hart_rsp(self, flit):
        op = flit["op"]
        if op == P.RSPO_CREDIT_GRANT:
            hart = flit["hart"]
            due = sum(1 for _, h in self.resends_due if h == hart)
            if len(self.refused[hart]) <= due:
                raise ModelError(f"CreditGrant to hart {hart}, which has no refused request left to resend")
            self.resends_due.append((self.cycle + self.rng.randint(*self.resend_delay), hart))
            self.stats.add("credit_grants")
        elif op == P.RSPO_DATA_PULL and flit["trk"] in self.exp_amo:
            # The operand lands in the store of the tracker, which reports it
            due = self._delay("operand")
            self.ports["ddone"].push(due, dict(kind=P.DJK_EXP_AMO, trk=flit["trk"], err=0))
        elif op == P.RSPO_DATA_PULL:
            self._land(flit["trk"], self._delay("pull"), "WriteData")
        elif op == P.RSPO_COMP:
            ident = flit["trk"]
            rec = self.starts.get(ident)
            if rec is not None and rec["mode"] == P.STM_ACTIVE and rec["ack"]:
                self._ack(ident, self._delay("ack"))
            self.stats.add("comps")
            if flit["err"]:
                self.stats.add("error_comps")
            line = self.txn_lines.get((flit["hart"], flit["txn"]))
            if line is not None:
                self.comp_errs.setdefault(line, []).append(flit["err"])
