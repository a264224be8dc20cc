# Tag pipeline testbench environment

import heapq
import os
import random
from collections import deque

from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from tb.address import AddressMap
from tagpipe_model import AM, CU, CI, CS, E, EC, MI, O, RS, RU, S, STASH, WB, DirectoryModel, I, M, P

CLOCK_NS = 2

OP_FIELDS = {
    "kind": (P.OPF_KIND_LSB, P.OPK_W),
    "op": (P.OPF_OP_LSB, P.REQ_OP_W),
    "hart": (P.OPF_HART_LSB, P.HART_W),
    "txn": (P.OPF_TXN_LSB, P.TXN_W),
    "line": (P.OPF_LINE_LSB, P.LINE_W),
    "granted": (P.OPF_GRANTED_LSB, 1),
    "target": (P.OPF_TARGET_LSB, P.HART_W),
    "part": (P.OPF_PART_LSB, P.PART_W),
    "apart": (P.OPF_APART_LSB, P.PART_W),
    "mask": (P.OPF_MASK_LSB, P.MASK_W),
    "trk": (P.OPF_TRK_LSB, P.TRK_W),
    "way": (P.OPF_WAY_LSB, P.WAY_W),
    "dstate": (P.OPF_DSTATE_LSB, P.HST_W),
    "dsharers": (P.OPF_DSHARERS_LSB, P.NUM_HARTS),
}

START_FIELDS = {
    "trk": (P.STF_TRK_LSB, P.TRK_W),
    "mode": (P.STF_MODE_LSB, P.STM_W),
    "holder": (P.STF_HOLDER_LSB, P.TRK_W),
    "op": (P.STF_OP_LSB, P.REQ_OP_W),
    "hart": (P.STF_HART_LSB, P.HART_W),
    "txn": (P.STF_TXN_LSB, P.TXN_W),
    "line": (P.STF_LINE_LSB, P.LINE_W),
    "granted": (P.STF_GRANTED_LSB, 1),
    "target": (P.STF_TARGET_LSB, P.HART_W),
    "part": (P.STF_PART_LSB, P.PART_W),
    "apart": (P.STF_APART_LSB, P.PART_W),
    "mask": (P.STF_MASK_LSB, P.MASK_W),
    "hit": (P.STF_HIT_LSB, 1),
    "alloc": (P.STF_ALLOC_LSB, 1),
    "way": (P.STF_WAY_LSB, P.WAY_W),
    "ostate": (P.STF_OSTATE_LSB, P.HST_W),
    "osharers": (P.STF_OSHARERS_LSB, P.NUM_HARTS),
    "nstate": (P.STF_NSTATE_LSB, P.HST_W),
    "nsharers": (P.STF_NSHARERS_LSB, P.NUM_HARTS),
    "snp_valid": (P.STF_SNP_VALID_LSB, 1),
    "snp_op": (P.STF_SNP_OP_LSB, P.SNP_OP_W),
    "snp_harts": (P.STF_SNP_HARTS_LSB, P.NUM_HARTS),
    "src": (P.STF_SRC_LSB, P.SRC_W),
    "pull": (P.STF_PULL_LSB, 1),
    "resp": (P.STF_RESP_LSB, P.RK_W),
    "grant": (P.STF_GRANT_LSB, P.GRANT_W),
    "ack": (P.STF_ACK_LSB, 1),
    "wb": (P.STF_WB_LSB, 1),
    "flush_wait": (P.STF_FLUSH_WAIT_LSB, 1),
    "err": (P.STF_ERR_LSB, 1),
    "deposit": (P.STF_DEPOSIT_LSB, 1),
    "vic_valid": (P.STF_VIC_VALID_LSB, 1),
    "vic_line": (P.STF_VIC_LINE_LSB, P.LINE_W),
    "vic_state": (P.STF_VIC_STATE_LSB, P.HST_W),
    "vic_sharers": (P.STF_VIC_SHARERS_LSB, P.NUM_HARTS),
    "wbb_valid": (P.STF_WBB_VALID_LSB, 1),
    "wbb": (P.STF_WBB_LSB, P.WBB_W),
}

# Fields every start copies from its operation
COPIED = ("op", "hart", "txn", "line", "granted", "target", "part", "apart", "mask")

MODE_NAMES = {
    P.STM_ACTIVE: "ACTIVE",
    P.STM_WAIT_LINE: "WAIT_LINE",
    P.STM_WAIT_SET: "WAIT_SET",
    P.STM_WAIT_WBB: "WAIT_WBB",
    P.STM_DONE: "DONE",
    P.STM_UPDATED: "UPDATED",
}

# Eight harts spread over the ID space, 0 and 31 included
HARTS = (0, 5, 9, 14, 18, 23, 27, 31)


def pack(fields, values):
    word = 0
    for name, value in values.items():
        lsb, width = fields[name]
        assert 0 <= value < (1 << width), f"{name} = {value:#x} does not fit {width} bits"
        word |= value << lsb
    return word


def unpack(fields, word):
    return {name: (word >> lsb) & ((1 << width) - 1) for name, (lsb, width) in fields.items()}


def parameter(dut, name, default):
    # Parameters come from the simulator, else from the environment
    try:
        return int(getattr(dut, name).value)
    except (AttributeError, ValueError, TypeError):
        return int(os.environ.get(f"TAGPIPE_{name}", default))


class Tracker:
    def __init__(self, ident, op):
        self.ident = ident
        self.op = dict(op)
        self.mode = None
        self.way = None
        self.vic_line = None
        self.set_index = None
        self.releases_seen = 0
        self.in_pipe = True
        self.dirupd_pending = False
        self.hold = False
        self.holder = None
        self.wbb_wait = False
        self.walk = False


class Stats(dict):
    def add(self, key, amount=1):
        self[key] = self.get(key, 0) + amount


class TagpipeEnv:
    """Plays apl_ingress, apl_trk and apl_mem around the tag pipeline"""

    def __init__(self, dut, seed, log):
        self.dut = dut
        self.log = log
        self.rng = random.Random(seed)
        self.sets = parameter(dut, "SETS", 16)
        self.num_slices = parameter(dut, "NUM_SLICES", 2)
        self.slice_id = parameter(dut, "SLICE_ID", 1)
        self.ecc_en = parameter(dut, "ECC_EN", 1)
        self.amap = AddressMap(self.num_slices, self.sets)
        self.model = DirectoryModel(self.amap, self.slice_id, self.ecc_en)
        self.stats = Stats()
        self.rows_seen = set()
        self.cycle = 0
        self.max_cycles = 20000
        self.stall_limit = 400
        self.last_progress = 0

        # Traffic knobs, changed by the tests
        self.generate = False
        self.p_request = 0.8
        self.sets_used = list(range(self.sets))
        self.tags = list(range(1, 25))
        self.op_weights = {RS: 30, RU: 12, CU: 8, WB: 8, EC: 12, CS: 4, CI: 4, MI: 3, STASH: 1}
        self.p_stale = 0.05
        self.hart_mask = {h: 0xFFFF for h in HARTS}
        self.hart_part = {h: index % P.NUM_PARTS for index, h in enumerate(HARTS)}
        self.active_time = (3, 40)
        self.p_dirupd = 0.2
        self.p_wbb_free = 0.85
        self.p_look_extra = 0.05
        self.replay_delay = (0, 4)
        self.max_trackers = P.NUM_TRK

        # Sources
        self.ig_op = None
        self.trk_op = None
        self.trk_queue = deque()
        self.directed = deque()
        self.stream = deque()
        self.accepted_at = []

        # Operations between S0 and S4
        self.in_flight = deque()
        self.to_look = deque()
        self.inits_acked = 0

        # Tracker stand-in
        self.free_ids = list(range(P.NUM_TRK))
        self.rng.shuffle(self.free_ids)
        self.trackers = {}
        self.chain = {}
        self.vic_hold = {}
        self.set_releases = [0] * self.sets
        self.outstanding = set()
        self.events = []
        self.event_seq = 0

        # Writeback buffer stand-in
        self.wbb_free = 1
        self.wbb_id = 0
        self.look_lines = {}
        self.force_wbb_free = None

        # Flush walk stand-in for apl_trk, and what the walk must send
        self.p_walk_take = 1.0
        self.walk = None
        self.walk_rsv = None
        self.walk_start = False
        self.walk_take_pulse = False
        self.walk_done_owed = 0
        self.walk_visits = deque()
        self.walk_expected = set()
        self.walk_sets_seen = []
        self.walk_lines = []
        self.walk_dones = 0

        self.sample = None
        self.pokes = {}
        self.flips = []

    def poke(self, **values):
        # Drive test inputs in the next cycle
        self.pokes.update(values)

    def flip_stored(self, set_index, way, bits):
        # Flip bits of one way in the stored row of a set in the next cycle, as a fault in the RAM would
        self.flips.append((set_index, way, tuple(bits)))

    def _apply_flips(self):
        # A write lands only at the end of the time step, so flips of one row go in one write
        layout = self.model.layout
        directory = self.dut.u_tagpipe.u_dir
        rows = {}
        for set_index, way, bits in self.flips:
            for position in set(bits):
                rows[set_index] = rows.get(set_index, 0) ^ (1 << (way * layout.WAY_STORE_W + position))
            self.log.info("flipping bits %s of way %d in the stored row of set %d", sorted(set(bits)), way, set_index)
        for set_index, flips in rows.items():
            assert int(directory.tp_wq_valid_q.value) == 0, "a row flipped in the RAM while the write queue held rows"
            ram = directory.g_bank[set_index % layout.DIR_BANKS].u_ram
            try:
                store = ram.g_macro.ram_store_q
            except AttributeError:
                store = ram.g_flop.ram_store_q
            word = store[set_index // layout.DIR_BANKS]
            word.value = int(word.value) ^ flips
        self.flips = []

    # Clock, reset and the cycle loop

    async def reset(self):
        dut = self.dut
        Clock(dut.clk, CLOCK_NS, unit="ns").start()
        dut.rst_n.value = 0
        for name in ("trk_op_valid_i", "ig_req_valid_i", "trk_cam_hit_s2_i", "mem_wbb_look_hit_s2_i",
                     "tp_fence_clear_i", "tp_inject_i", "mt_flush_start_i", "mt_flush_flush_i",
                     "mt_flush_by_part_i", "mt_flush_part_i", "mt_flush_ways_i", "trk_mt_take_i",
                     "trk_free_id_i", "trk_mt_done_i"):
            getattr(dut, name).value = 0
        for name in ("trk_op_i", "ig_req_i", "trk_cam_tail_s2_i", "trk_cam_busy_s2_i", "mem_wbb_free_id_i",
                     "tp_fence_clear_index_i", "tp_inject_ways_i", "tp_inject_bit_a_i", "tp_inject_bit_b_i"):
            getattr(dut, name).value = 0
        dut.mem_wbb_free_i.value = 1
        dut.mem_wbb_free2_i.value = 1
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await ReadOnly()
        self.sample = self.read()

    def read(self):
        dut = self.dut
        names = (
            "trk_op_valid_i", "tp_trk_op_ready_o", "ig_req_valid_i", "tp_req_ready_o",
            "tp_cam_valid_s1_o", "tp_cam_line_s1_o", "tp_cam_trk_s1_o", "tp_cam_replay_s1_o",
            "tp_wbb_look_valid_s1_o", "tp_wbb_look_line_s1_o", "tp_wbb_claim_o", "tp_wbb_claim_line_o",
            "tp_start_valid_o", "tp_init_ack_o", "mt_init_done_o", "mem_wbb_free_i", "mem_wbb_free_id_i",
            "tp_evt_valid_o", "tp_evt_hit_o", "tp_evt_part_o", "tp_evt_fill_o", "tp_evt_fill_part_o",
            "tp_evt_drop_o", "tp_evt_drop_part_o", "tp_evt_move_o", "tp_evt_move_part_o", "tp_evt_lost_o",
            "tp_ecc_valid_o",
            "tp_ecc_double_o", "tp_ecc_set_o", "tp_ecc_way_o", "tp_ecc_unfenced_o", "tp_ecc_more_o",
            "tp_fence_valid_o",
            "mt_flush_busy_o", "mt_flush_done_o",
            "mt_op_valid_o", "tp_mt_op_ready_o", "tp_walk_valid_o", "mt_rsv_req_o",
        )
        values = {}
        for name in names:
            try:
                values[name] = int(getattr(dut, name).value)
            except ValueError:
                values[name] = None
        # Internal signals, only counted to show that the cases were reached
        values["hold"] = self._int_or_none(dut.u_tagpipe.tp_hold_s1)
        values["bypass"] = self._int_or_none(dut.u_tagpipe.tp_byp_hit)
        values["valid_s3"] = self._int_or_none(dut.u_tagpipe.tp_valid_s3_q)
        if values["tp_start_valid_o"]:
            values["tp_start_o"] = int(dut.tp_start_o.value)
        if values["mt_op_valid_o"]:
            values["mt_op_o"] = int(dut.mt_op_o.value)
        if values["tp_walk_valid_o"]:
            values["tp_walk_ways_o"] = int(dut.tp_walk_ways_o.value)
            values["tp_walk_dirty_o"] = int(dut.tp_walk_dirty_o.value)
        if values["mt_rsv_req_o"]:
            values["mt_rsv_part_o"] = int(dut.mt_rsv_part_o.value)
        return values

    @staticmethod
    def _int_or_none(handle):
        try:
            return int(handle.value)
        except ValueError:
            return None

    async def step(self):
        await RisingEdge(self.dut.clk)
        self.cycle += 1
        if self.cycle > self.max_cycles:
            raise AssertionError(f"watchdog: test ran past {self.max_cycles} cycles")
        for name, value in self.pokes.items():
            getattr(self.dut, name).value = value
        self.pokes = {}
        self._apply_flips()
        sample = self.sample
        if sample["hold"]:
            self.stats.add("hold_cycles")
        if sample["valid_s3"] and sample["bypass"]:
            self.stats.add("bypasses")
        self._handshakes(sample)
        self._lookups(sample)
        self._walk_visit(sample)
        self._results(sample)
        if self.cycle % 2000 == 0:
            self.log.info("cycle %d: %d starts checked, %d trackers busy", self.cycle,
                          sum(self.stats.get(name, 0) for name in MODE_NAMES.values()), len(self.trackers))
        self._run_events()
        self._drive_wbb()
        self._drive_walk(sample)
        self._drive_sources()
        await ReadOnly()
        self.sample = self.read()
        if self.in_flight and self.cycle - self.last_progress > self.stall_limit:
            head = self.in_flight[0]
            raise AssertionError(
                f"watchdog: no start for {self.stall_limit} cycles with {len(self.in_flight)} operations in "
                f"flight, oldest {self._describe(head['kind'], head['op'])}")

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await self.step()
        raise AssertionError(f"watchdog: {what} did not happen within {limit} cycles")

    async def drain(self, limit=4000):
        # Stop new requests and let every tracker finish
        self.generate = False
        await self.run_until(lambda: self.idle() and not self.trackers, limit, "draining")
        # Let the write queue empty into the banks
        await self.run(12)

    # Initialization walk

    async def wait_init(self):
        limit = 2 * self.sets + 48
        await self.run_until(lambda: self.sample["mt_init_done_o"] == 1, limit, "end of the initialization walk")
        assert self.inits_acked == self.sets, f"{self.inits_acked} rows initialized, expected {self.sets}"
        self.log.info("initialization walk done after %d cycles", self.cycle)

    # S0 handshakes

    def _handshakes(self, sample):
        if sample["ig_req_valid_i"] and sample["tp_req_ready_o"]:
            self._accept(self.ig_op)
            self.ig_op = None
        if sample["trk_op_valid_i"] and sample["tp_trk_op_ready_o"]:
            self._accept(self.trk_op)
            self.trk_op = None
        if sample["mt_op_valid_o"] and sample["tp_mt_op_ready_o"]:
            self._walk_accept(sample["mt_op_o"])

    def _accept(self, record):
        if not self.in_flight:
            self.last_progress = self.cycle
        self.accepted_at.append(self.cycle)
        self.in_flight.append(record)
        if record["kind"] in (P.OPK_NEW, P.OPK_REPLAY):
            self.to_look.append(record)

    # Tracker CAM and writeback buffer lookups, answered one cycle later

    def _lookups(self, sample):
        dut = self.dut
        cam_hit, cam_tail, busy = 0, 0, 0
        look_hit = 0
        if sample["tp_cam_valid_s1_o"]:
            assert self.to_look, "tracker lookup without an operation"
            record = self.to_look.popleft()
            line = sample["tp_cam_line_s1_o"]
            assert line == record["op"]["line"], f"lookup of {line:#x}, expected {record['op']['line']:#x}"
            assert sample["tp_cam_trk_s1_o"] == record["op"]["trk"], "lookup names the wrong tracker"
            assert sample["tp_cam_replay_s1_o"] == int(record["kind"] == P.OPK_REPLAY), "lookup replay flag"
            assert sample["tp_wbb_look_valid_s1_o"] == 1, "tracker lookup without a writeback buffer lookup"
            assert sample["tp_wbb_look_line_s1_o"] == line, "writeback buffer lookup of another line"
            cam_hit, cam_tail = self._cam(line, record["op"]["trk"], record["kind"] == P.OPK_REPLAY)
            set_index = self.amap.set_of(line)
            busy = self._busy(set_index)
            expiry = self.look_lines.get(line)
            look_hit = int(expiry is not None and expiry > self.cycle)
            record["cam"] = (cam_hit, cam_tail, busy)
            record["look"] = look_hit
            record["releases"] = self.set_releases[set_index]
        else:
            assert not sample["tp_wbb_look_valid_s1_o"], "writeback buffer lookup without a tracker lookup"
            # Answers in a cycle without a lookup must be ignored
            cam_hit = self.rng.getrandbits(1)
            cam_tail = self.rng.getrandbits(P.TRK_W)
            busy = self.rng.getrandbits(P.NUM_WAYS)
            look_hit = self.rng.getrandbits(1)
        dut.trk_cam_hit_s2_i.value = cam_hit
        dut.trk_cam_tail_s2_i.value = cam_tail
        dut.trk_cam_busy_s2_i.value = busy
        dut.mem_wbb_look_hit_s2_i.value = look_hit

    def _cam(self, line, ident, replay):
        # Holders ahead of this tracker: earlier trackers on the line, or a victim hold
        chain = self.chain.get(line, [])
        if replay:
            assert ident in chain, f"replaying tracker {ident} is not on its line"
            ahead = chain[:chain.index(ident)]
        else:
            ahead = list(chain)
        victim = self.vic_hold.get(line)
        if victim == ident:
            victim = None
        if ahead:
            return 1, ahead[-1]
        if victim is not None:
            return 1, victim
        return 0, 0

    def _busy(self, set_index):
        busy = 0
        for tracker in self.trackers.values():
            if tracker.mode == P.STM_ACTIVE and tracker.way is not None and tracker.set_index == set_index:
                busy |= 1 << tracker.way
        return busy

    # Results at S4

    def _results(self, sample):
        if sample["tp_init_ack_o"]:
            assert not sample["tp_start_valid_o"], "start and initialization in one cycle"
            assert self.inits_acked < self.sets, "more initializations than sets"
            self.model.init_set(self.inits_acked)
            self.inits_acked += 1
            self.last_progress = self.cycle
        if not sample["tp_start_valid_o"]:
            for name in ("tp_wbb_claim_o", "tp_evt_valid_o", "tp_evt_fill_o", "tp_evt_drop_o", "tp_evt_move_o",
                         "tp_evt_lost_o"):
                assert not sample[name], f"{name} without a start"
            if not sample["tp_init_ack_o"]:
                assert not sample["tp_ecc_valid_o"], "directory error report without an operation"
            return
        self.last_progress = self.cycle
        assert self.in_flight, "start without an operation"
        record = self.in_flight.popleft()
        kind, op = record["kind"], record["op"]
        start = unpack(START_FIELDS, sample["tp_start_o"])
        cam_hit, cam_tail, busy = record.get("cam", (0, 0, 0))
        outcome = self.model.process(kind, op, cam_hit, cam_tail, busy, record.get("look", 0),
                                     sample["mem_wbb_free_i"], sample["mem_wbb_free_id_i"])
        expected = outcome.start
        where = f"cycle {self.cycle}, {self._describe(kind, op)}"
        assert start["trk"] == op["trk"], f"{where}: start names tracker {start['trk']}"
        assert start["mode"] == expected["mode"], (
            f"{where}: mode {MODE_NAMES.get(start['mode'], start['mode'])}, "
            f"expected {MODE_NAMES[expected['mode']]}")
        if kind != P.OPK_DIRUPD:
            for name in COPIED:
                assert start[name] == op[name], f"{where}: start {name} = {start[name]:#x}, expected {op[name]:#x}"
        else:
            assert start["line"] == op["line"], f"{where}: update names another line"
        for name in outcome.compare:
            assert start[name] == expected[name], (
                f"{where}: start {name} = {start[name]:#x}, expected {expected[name]:#x}")
        self.stats.add(MODE_NAMES[start["mode"]])

        # Claim and events of the same cycle
        claimed = bool(sample["tp_wbb_claim_o"])
        assert claimed == (outcome.claim_line is not None), f"{where}: claim {claimed}"
        if claimed:
            assert sample["tp_wbb_claim_line_o"] == outcome.claim_line, f"{where}: claim of another line"
            self.stats.add("claims")
        if outcome.evt is None:
            assert not sample["tp_evt_valid_o"], f"{where}: unexpected hit or miss event"
        else:
            got = (sample["tp_evt_valid_o"], sample["tp_evt_hit_o"], sample["tp_evt_part_o"])
            assert got == (1,) + outcome.evt, f"{where}: event {got}, expected {outcome.evt}"
        assert sample["tp_evt_fill_o"] == int(outcome.fill is not None), f"{where}: fill event"
        if outcome.fill is not None:
            assert sample["tp_evt_fill_part_o"] == outcome.fill, f"{where}: fill partition"
        # Every drop is reported in the cycle of its row write
        assert sample["tp_evt_drop_o"] == int(outcome.drop is not None), f"{where}: drop event"
        if outcome.drop is not None:
            assert sample["tp_evt_drop_part_o"] == outcome.drop, f"{where}: drop partition"
        assert sample["tp_evt_move_o"] == int(outcome.move is not None), f"{where}: relocation drop event"
        if outcome.move is not None:
            assert sample["tp_evt_move_part_o"] == outcome.move, f"{where}: relocation drop partition"
            self.stats.add("relocations with an eviction" if outcome.drop is not None else "relocations")
        lost = self._lost_counts(sample["tp_evt_lost_o"])
        assert lost == outcome.lost, f"{where}: lost lines by partition {lost}, expected {outcome.lost}"
        if lost:
            self.stats.add("lost_lines", sum(lost.values()))
        if outcome.ecc is None:
            assert not sample["tp_ecc_valid_o"], f"{where}: unexpected directory error report"
        else:
            got = (sample["tp_ecc_double_o"], sample["tp_ecc_set_o"], sample["tp_ecc_way_o"],
                   sample["tp_ecc_unfenced_o"], sample["tp_ecc_more_o"])
            assert sample["tp_ecc_valid_o"], f"{where}: directory error not reported"
            assert got == outcome.ecc, f"{where}: error report {got}, expected {outcome.ecc}"
            self.stats.add("ecc_double" if outcome.ecc[0] else "ecc_single")
        if kind != P.OPK_DIRUPD and expected["mode"] in (P.STM_ACTIVE, P.STM_DONE):
            listed = (start["osharers"] >> op["hart"]) & 1
            self.rows_seen.add((op["op"], start["ostate"] if start["hit"] else -1, listed, start["err"]))
        if kind != P.OPK_DIRUPD and expected["mode"] == P.STM_ACTIVE:
            if start["hit"]:
                self.stats.add("hits")
            if start["alloc"]:
                self.stats.add("allocs")
            if start["vic_valid"]:
                self.stats.add("evictions")
            if start["err"]:
                self.stats.add("errors")
        self._tracker_start(record, start, outcome)

    @staticmethod
    def _lost_counts(word):
        # Non-zero counts of the lost-line port by partition
        mask = (1 << P.WAY_COUNT_W) - 1
        counts = {part: (word >> (part * P.WAY_COUNT_W)) & mask for part in range(P.NUM_PARTS)}
        return {part: count for part, count in counts.items() if count}

    @staticmethod
    def _describe(kind, op):
        kinds = {P.OPK_NEW: "new", P.OPK_REPLAY: "replay", P.OPK_DIRUPD: "update"}
        if kind == P.OPK_DIRUPD:
            return (f"update of way {op['way']} to state {op['dstate']} sharers {op['dsharers']:#x} "
                    f"line {op['line']:#x} tracker {op['trk']}")
        return (f"{kinds.get(kind, kind)} op {op['op']} hart {op['hart']} line {op['line']:#x} "
                f"tracker {op['trk']}")

    # Tracker stand-in

    def _tracker_start(self, record, start, outcome):
        kind, op = record["kind"], record["op"]
        ident = op["trk"]
        mode = start["mode"]
        if kind == P.OPK_DIRUPD:
            tracker = self.trackers[ident]
            tracker.dirupd_pending = False
            self._schedule(self.rng.randint(1, 6), ("release", ident))
            return
        tracker = self.trackers[ident]
        tracker.in_pipe = False
        tracker.mode = mode
        line = op["line"]
        tracker.set_index = self.amap.set_of(line)
        if mode == P.STM_DONE:
            # A replayed request may finish at S4, and leaves the head of its line
            chain = self.chain.get(line, [])
            if ident in chain:
                assert chain[0] == ident, f"tracker {ident} finished behind {chain[0]}"
                chain.pop(0)
                if not chain:
                    del self.chain[line]
            self._free(tracker)
            self._wake_line(line)
            return
        chain = self.chain.setdefault(line, [])
        if ident not in chain:
            chain.append(ident)
        if mode == P.STM_ACTIVE:
            assert chain[0] == ident, f"tracker {ident} active behind {chain[0]}"
            tracker.way = start["way"] if (start["hit"] or start["alloc"]) else None
            if start["vic_valid"]:
                assert start["vic_line"] not in self.vic_hold, "victim line already held"
                tracker.vic_line = start["vic_line"]
                self.vic_hold[tracker.vic_line] = ident
                self._schedule(self.rng.randint(*self.active_time), ("victim", ident))
            if start["wbb_valid"]:
                self.look_lines[outcome.claim_line] = self.cycle + self.rng.randint(10, 80)
            if tracker.hold:
                pass
            elif tracker.way is not None and self.rng.random() < self.p_dirupd:
                self._schedule(self.rng.randint(*self.active_time), ("dirupd", ident))
            else:
                self._schedule(self.rng.randint(*self.active_time), ("release", ident))
        elif mode == P.STM_WAIT_LINE:
            tracker.holder = start["holder"]
            self._wake_line(line)
        elif mode == P.STM_WAIT_SET:
            if self.set_releases[tracker.set_index] != record["releases"]:
                self._replay(tracker)
        elif mode == P.STM_WAIT_WBB:
            tracker.wbb_wait = True

    def _schedule(self, delay, action):
        self.event_seq += 1
        heapq.heappush(self.events, (self.cycle + delay, self.event_seq, action))

    def _run_events(self):
        while self.events and self.events[0][0] <= self.cycle:
            _, _, (name, ident) = heapq.heappop(self.events)
            tracker = self.trackers.get(ident)
            if tracker is None:
                continue
            if name == "release":
                self._release(tracker)
            elif name == "victim":
                self._release_victim(tracker)
            elif name == "dirupd":
                self._dirupd(tracker)
            elif name == "replay":
                self._send_replay(tracker)
        for tracker in list(self.trackers.values()):
            if tracker.wbb_wait and self.sample["mem_wbb_free_i"]:
                tracker.wbb_wait = False
                self._replay(tracker)

    def _replay(self, tracker):
        tracker.mode = None
        self._schedule(self.rng.randint(*self.replay_delay), ("replay", tracker.ident))

    def _send_replay(self, tracker):
        tracker.in_pipe = True
        self.trk_queue.append({"kind": P.OPK_REPLAY, "op": dict(tracker.op, kind=P.OPK_REPLAY)})
        self.stats.add("replays")

    def _release_victim(self, tracker):
        if tracker.vic_line is None:
            return
        line = tracker.vic_line
        del self.vic_hold[line]
        tracker.vic_line = None
        self.set_releases[self.amap.set_of(line)] += 1
        self._wake_line(line)
        self._wake_set(self.amap.set_of(line))

    def _release(self, tracker):
        if tracker.dirupd_pending:
            return
        self._release_victim(tracker)
        line = tracker.op["line"]
        chain = self.chain[line]
        assert chain[0] == tracker.ident
        chain.pop(0)
        if not chain:
            del self.chain[line]
        self.set_releases[tracker.set_index] += 1
        self._free(tracker)
        self._wake_line(line)
        self._wake_set(tracker.set_index)

    def _free(self, tracker):
        del self.trackers[tracker.ident]
        self.free_ids.append(tracker.ident)
        if tracker.walk:
            self.walk_done_owed += 1
        else:
            self.outstanding.discard((tracker.op["hart"], tracker.op["line"]))

    def _wake_line(self, line):
        # The first waiter on a line goes again once nothing is ahead of it
        for ident in self.chain.get(line, []):
            tracker = self.trackers[ident]
            if tracker.mode == P.STM_WAIT_LINE:
                busy, _ = self._cam(line, ident, True)
                if not busy:
                    self._replay(tracker)
            break

    def _wake_set(self, set_index):
        for tracker in list(self.trackers.values()):
            if tracker.mode == P.STM_WAIT_SET and tracker.set_index == set_index:
                self._replay(tracker)

    def _dirupd(self, tracker):
        # Change the planned row as an outcome would: invalidate or drop sharers
        set_index = tracker.set_index
        entry = self.model.row(set_index)[tracker.way]
        choice = self.rng.random()
        state, sharers = entry.state, entry.sharers
        if choice < 0.3 or state == I:
            state, sharers = I, 0
        elif state in (S, O) and sharers:
            listed = [h for h in range(P.NUM_HARTS) if sharers >> h & 1]
            sharers &= ~(1 << self.rng.choice(listed))
            if state == O and not sharers:
                state = M
        elif state == E:
            state, sharers = S, 0
        op = {"kind": P.OPK_DIRUPD, "trk": tracker.ident, "line": tracker.op["line"], "way": tracker.way,
              "dstate": state, "dsharers": sharers}
        tracker.dirupd_pending = True
        self.trk_queue.append({"kind": P.OPK_DIRUPD, "op": op})
        self.stats.add("dirupds")

    # Writeback buffer stand-in

    def _drive_wbb(self):
        dut = self.dut
        if self.sample["tp_wbb_claim_o"]:
            self.wbb_id = (self.wbb_id + 1) % P.NUM_WBB
        if self.force_wbb_free is not None:
            free = self.force_wbb_free
        else:
            free = int(self.rng.random() < self.p_wbb_free)
        dut.mem_wbb_free_i.value = free
        dut.mem_wbb_free2_i.value = free & self.rng.getrandbits(1)
        dut.mem_wbb_free_id_i.value = self.wbb_id

    # Sources

    def _drive_sources(self):
        dut = self.dut
        if self.trk_op is None and self.trk_queue:
            self.trk_op = self.trk_queue.popleft()
        if self.trk_op is not None:
            dut.trk_op_valid_i.value = 1
            dut.trk_op_i.value = pack(OP_FIELDS, self.trk_op["op"])
        else:
            dut.trk_op_valid_i.value = 0
            dut.trk_op_i.value = self.rng.getrandbits(P.OP_W)
        if self.ig_op is None and self.directed:
            self.ig_op = self.directed.popleft()
        if self.ig_op is None and self.stream and self.free_ids:
            hart, line, opcode = self.stream.popleft()
            self.ig_op = {"kind": P.OPK_NEW, "op": self._make_request(hart, line, opcode).op}
        if self.ig_op is None and self.generate and self.rng.random() < self.p_request:
            self.ig_op = self._new_request()
        if self.ig_op is not None:
            dut.ig_req_valid_i.value = 1
            dut.ig_req_i.value = pack(OP_FIELDS, self.ig_op["op"])
        else:
            dut.ig_req_valid_i.value = 0
            dut.ig_req_i.value = self.rng.getrandbits(P.OP_W)

    def _legal_ops(self, hart, line):
        # Requests a MESI hart may send, from the home's view of its copy
        entry = self._entry(line)
        me = 1 << hart
        listed = entry is not None and entry.sharers & me
        state = entry.state if entry is not None else I
        if not listed:
            ops = [RS, RU, CS, CI, MI, STASH]
            if self.rng.random() < self.p_stale:
                ops += [WB, EC, CU]
        elif state == E:
            ops = [WB, EC, CU, CS, CI, MI, STASH]
        else:
            ops = [RU, CU, EC, CS, CI, MI, STASH]
            if self.rng.random() < self.p_stale:
                ops.append(WB)
        # A hart may send an atomic whatever it holds. It goes last, so a test that does not weight
        # it draws the same requests as before.
        ops.append(AM)
        return ops

    def _entry(self, line):
        row = self.model.rows[self.amap.set_of(line)]
        if row is None:
            return None
        tag = self.amap.tag_of(line)
        for entry in row:
            if entry.state != I and entry.tag == tag:
                return entry
        return None

    def _new_request(self):
        if not self.free_ids or len(self.trackers) >= self.max_trackers:
            return None
        for _ in range(4):
            hart = self.rng.choice(HARTS)
            set_index = self.rng.choice(self.sets_used)
            if self.model.rows[set_index] is None:
                continue
            line = self.amap.line_of(self.slice_id, set_index, self.rng.choice(self.tags))
            if (hart, line) in self.outstanding:
                continue
            ops = self._legal_ops(hart, line)
            weights = [self.op_weights.get(op, 0) for op in ops]
            if not any(weights):
                continue
            opcode = self.rng.choices(ops, weights)[0]
            ident = self.free_ids.pop(0)
            part = self.hart_part[hart]
            op = {"kind": P.OPK_NEW, "op": opcode, "hart": hart, "txn": self.rng.getrandbits(P.TXN_W),
                  "line": line, "granted": self.rng.getrandbits(1), "target": self.rng.choice(HARTS),
                  "part": part, "apart": part, "mask": self.hart_mask[hart], "trk": ident}
            if opcode == STASH:
                # A stash allocates with the target's mask and partition
                op["mask"] = self.hart_mask[op["target"]]
                op["apart"] = self.hart_part[op["target"]]
            self.trackers[ident] = Tracker(ident, op)
            self.outstanding.add((hart, line))
            if self.rng.random() < self.p_look_extra:
                self.look_lines[line] = self.cycle + self.rng.randint(5, 60)
            self.stats.add("requests")
            return {"kind": P.OPK_NEW, "op": op}
        return None

    # Requests and releases for directed tests

    def _make_request(self, hart, line, opcode, mask=None):
        ident = self.free_ids.pop(0)
        part = self.hart_part.get(hart, 0)
        op = {"kind": P.OPK_NEW, "op": opcode, "hart": hart, "txn": self.rng.getrandbits(P.TXN_W),
              "line": line, "granted": 0, "target": hart, "part": part, "apart": part,
              "mask": self.hart_mask.get(hart, 0xFFFF) if mask is None else mask, "trk": ident}
        tracker = Tracker(ident, op)
        self.trackers[ident] = tracker
        self.outstanding.add((hart, line))
        self.stats.add("requests")
        return tracker

    def request(self, hart, line, opcode, mask=None, hold=False):
        # Take a tracker now and send the request when the port is free
        tracker = self._make_request(hart, line, opcode, mask)
        tracker.hold = hold
        self.directed.append({"kind": P.OPK_NEW, "op": tracker.op})
        return tracker

    def queue(self, hart, line, opcode):
        # Send the request once a tracker is free
        self.stream.append((hart, line, opcode))

    def release(self, tracker):
        tracker.hold = False
        self._schedule(0, ("release", tracker.ident))

    # Flush walk

    def start_walk(self, flush, by_part, part, ways):
        assert self.walk is None, "a walk is already running"
        self.walk = {"flush": flush, "by_part": by_part, "part": part, "ways": ways}
        self.walk_sets_seen = []
        self.walk_lines = []
        self.walk_expected = set()
        self.walk_start = True
        self.log.info("cycle %d: %s walk by %s", self.cycle, "flush" if flush else "clean",
                      f"partition {part}" if by_part else f"ways {ways:#06x}")

    async def wait_walk(self, limit):
        start = self.cycle
        await self.run_until(lambda: self.walk_dones == 1, limit, "end of the flush walk")
        self.log.info("walk done after %d cycles, %d sets visited, %d lines served", self.cycle - start,
                      len(self.walk_sets_seen), len(self.walk_lines))
        assert self.walk_sets_seen == list(range(self.sets)), "the walk did not visit every set once, in order"
        assert not self.walk_expected, f"selected lines never served: {sorted(self.walk_expected)}"
        assert not self.walk_visits and self.walk_rsv is None, "walk work left at its end"
        self.walk = None
        self.walk_dones = 0
        return self.cycle - start

    def _walk_accept(self, word):
        op = unpack(OP_FIELDS, word)
        if op["kind"] == P.OPK_INIT:
            return
        assert self.walk is not None, f"walk operation of kind {op['kind']} without a walk"
        if op["kind"] == P.OPK_WALK:
            self.walk_visits.append(self.amap.set_of(op["line"]))
            return
        assert op["kind"] == P.OPK_NEW, f"walk operation of kind {op['kind']}"
        assert self.walk_rsv is not None, "walk operation without a tracker"
        assert op["trk"] == self.walk_rsv, f"walk operation names tracker {op['trk']}, reserved {self.walk_rsv}"
        key = (op["line"], op["apart"])
        assert key in self.walk_expected, f"walk operation on line {op['line']:#x} partition {op['apart']} " \
            "that was not selected"
        self.walk_expected.discard(key)
        expected_op = CI if self.walk["flush"] else CS
        assert op["op"] == expected_op, f"walk operation {op['op']}, expected {expected_op}"
        assert op["part"] == op["apart"], "walk operation counted against another partition"
        tracker = Tracker(op["trk"], op)
        tracker.walk = True
        self.trackers[tracker.ident] = tracker
        self.walk_rsv = None
        self.walk_lines.append(op["line"])
        self.stats.add("walk_lines")
        self._accept({"kind": P.OPK_NEW, "op": op})

    def _walk_visit(self, sample):
        # Compare a visited row with the model, which has every older operation applied
        if not sample["tp_walk_valid_o"]:
            return
        assert self.walk_visits, "visited row without a visit"
        set_index = self.walk_visits.popleft()
        self.walk_sets_seen.append(set_index)
        ways, dirty = 0, 0
        for way, entry in enumerate(self.model.row(set_index)):
            if entry.state == I:
                continue
            ways |= 1 << way
            if entry.state in (E, O, M):
                dirty |= 1 << way
            walk = self.walk
            chosen = (entry.apart == walk["part"]) if walk["by_part"] else bool(walk["ways"] >> way & 1)
            if chosen and (walk["flush"] or entry.state in (E, O, M)):
                line = self.amap.line_of(self.slice_id, set_index, entry.tag)
                self.walk_expected.add((line, entry.apart))
        assert sample["tp_walk_ways_o"] == ways, (
            f"set {set_index}: visit reports ways {sample['tp_walk_ways_o']:#06x}, expected {ways:#06x}")
        assert sample["tp_walk_dirty_o"] & ways == dirty, f"set {set_index}: visit reports other dirty ways"
        self.last_progress = self.cycle

    def _drive_walk(self, sample):
        dut = self.dut
        if sample["mt_flush_done_o"]:
            assert not sample["mt_flush_busy_o"], "walk done while busy"
            self.walk_dones += 1
        take = 0
        if self.walk_take_pulse:
            self.walk_take_pulse = False
        elif sample["mt_rsv_req_o"] and self.walk_rsv is None and self.free_ids and \
                self.rng.random() < self.p_walk_take:
            self.walk_rsv = self.free_ids.pop(0)
            self.walk_take_pulse = True
            take = 1
            dut.trk_free_id_i.value = self.walk_rsv
        dut.trk_mt_take_i.value = take
        done = 0
        if self.walk_done_owed:
            self.walk_done_owed -= 1
            done = 1
        dut.trk_mt_done_i.value = done
        dut.mt_flush_start_i.value = int(self.walk_start)
        if self.walk_start:
            walk = self.walk
            dut.mt_flush_flush_i.value = walk["flush"]
            dut.mt_flush_by_part_i.value = walk["by_part"]
            dut.mt_flush_part_i.value = walk["part"]
            dut.mt_flush_ways_i.value = walk["ways"]
            self.walk_start = False

    def idle(self):
        return not self.in_flight and self.ig_op is None and self.trk_op is None and not self.trk_queue \
            and not self.directed and not self.stream
