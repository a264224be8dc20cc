# Directory and plan reference model

from dataclasses import dataclass, field

from tb.params import Params, load

P = Params(load(files=("apl_cfg.vh", "apl_state.vh", "apl_msg.vh", "apl_job.vh")))


def row_layout(tag_w, ecc_en):
    # Directory row fields and banks of one build
    known = {"TAG_W": tag_w, "ECC_EN": ecc_en}
    return Params(load(files=("apl_cfg.vh", "apl_state.vh", "apl_dir.vh"), known=known))

I, S, E, O, M = P.HST_I, P.HST_S, P.HST_E, P.HST_O, P.HST_M
RS, RU, CU = P.REQ_READ_SHARED, P.REQ_READ_UNIQUE, P.REQ_CLEAN_UNIQUE
WB, EC = P.REQ_WRITE_BACK, P.REQ_EVICT_CLEAN
CS, CI, MI = P.REQ_CLEAN_SHARED, P.REQ_CLEAN_INVALID, P.REQ_MAKE_INVALID
STASH = P.REQ_STASH
AM = P.REQ_ATOMIC
READS = (RS, RU, CU)
WAYS = P.NUM_WAYS
RRPV_MAX = P.RRPV_MAX


@dataclass
class Entry:
    state: int = I
    tag: int = 0
    sharers: int = 0
    rrpv: int = 0
    apart: int = 0

    def copy(self):
        return Entry(self.state, self.tag, self.sharers, self.rrpv, self.apart)


@dataclass
class Plan:
    nstate: int = I
    nsharers: int = 0
    update: bool = False
    promote: bool = False
    alloc: bool = False
    snp_valid: int = 0
    snp_op: int = P.SNP_INVALID
    snp_harts: int = 0
    src: int = P.SRC_NONE
    pull: int = 0
    resp: int = P.RK_COMP
    grant: int = P.GRANT_NONE
    ack: int = 0
    wb: int = 0
    flush_wait: int = 0
    err: int = 0
    deposit: int = 0
    stash: bool = False
    relocate: bool = False

    @property
    def complete(self):
        # Nothing is left for a tracker: no snoop, data, pull, write or wait
        return not (
            self.snp_valid
            or self.pull
            or self.wb
            or self.flush_wait
            or self.alloc
            or self.ack
            or self.src != P.SRC_NONE
            or self.resp in (P.RK_COMP_DATA, P.RK_ATOMIC)
        )


def snoop(plan, op, harts):
    # A snoop goes out only when it has a target
    plan.snp_op = op
    plan.snp_harts = harts
    plan.snp_valid = int(harts != 0)


def plan_read_shared(plan, state, sharers, me):
    # Home states table, ReadShared from R
    plan.src, plan.resp, plan.ack = P.SRC_ARRAY, P.RK_COMP_DATA, 1
    if state == S and sharers == 0:
        plan.grant, plan.nstate, plan.nsharers = P.GRANT_E, E, me
    elif state == S:
        plan.grant, plan.nstate, plan.nsharers = P.GRANT_S, S, sharers | me
    elif state == E and not sharers & me:
        snoop(plan, P.SNP_SHARED_FWD, sharers)
        plan.src, plan.resp, plan.deposit = P.SRC_FWD, P.RK_NONE, 1
        plan.nstate, plan.nsharers = O, sharers | me
    elif state == E:
        # A read by the listed owner is outside the protocol; it is granted M
        plan.grant, plan.nstate, plan.nsharers = P.GRANT_M, E, me
    elif state == O:
        plan.grant, plan.nstate, plan.nsharers = P.GRANT_S, O, sharers | me
    else:
        plan.grant, plan.nstate, plan.nsharers = P.GRANT_S, O, me


def plan_read_unique(plan, state, sharers, me):
    # Home states table, ReadUnique from R (and an unlisted CleanUnique)
    plan.src, plan.resp, plan.ack = P.SRC_ARRAY, P.RK_COMP_DATA, 1
    plan.nstate, plan.nsharers = E, me
    if state == S:
        plan.grant = P.GRANT_E
        snoop(plan, P.SNP_INVALID, sharers & ~me)
    elif state == E and not sharers & me:
        snoop(plan, P.SNP_UNIQUE_FWD, sharers)
        plan.src, plan.resp = P.SRC_FWD, P.RK_NONE
    elif state == O:
        plan.grant = P.GRANT_M
        snoop(plan, P.SNP_INVALID, sharers & ~me)
    else:
        plan.grant = P.GRANT_M


def plan_clean_unique(plan, state, sharers, me):
    # Dataless upgrade of a listed requester
    plan.resp, plan.ack = P.RK_COMP, 1
    plan.grant = P.GRANT_M if state == O else P.GRANT_E
    snoop(plan, P.SNP_INVALID, sharers & ~me)
    plan.nstate, plan.nsharers = E, me


def plan_eviction(plan, state, sharers, me):
    # EvictClean, or a WriteBack served as one
    others = sharers & ~me
    plan.nsharers = others
    if state == E:
        plan.nstate = S
    elif state == O and others == 0:
        plan.nstate = M
    else:
        plan.nstate = state


def plan_stash(plan, hit, in_mask, sharers):
    # Stash section: DataPull, SnpMakeInvalid to every holder, line written M{}
    plan.stash = True
    plan.pull = 1
    plan.nstate, plan.nsharers = M, 0
    if not hit:
        plan.alloc = True
    elif not in_mask:
        # A hit outside the target's mask moves to a way chosen as for a miss
        snoop(plan, P.SNP_MAKE_INVALID, sharers)
        plan.alloc = plan.relocate = True
    else:
        snoop(plan, P.SNP_MAKE_INVALID, sharers)
        plan.update = plan.promote = True


def plan_atomic(plan, hit, state, sharers):
    # Far atomics: the slice takes the line M{} and the requester keeps no copy
    plan.resp = P.RK_ATOMIC
    plan.nstate, plan.nsharers = M, 0
    if not hit:
        plan.alloc = True
        plan.src = P.SRC_MEM
    else:
        plan.update = plan.promote = True
        snoop(plan, P.SNP_INVALID, sharers)
        plan.deposit = int(state == E)


def plan(op, hart, hit, state, sharers, look_hit, fence_miss, in_mask=False):
    """Plan of one request, from the plan table of the unit contract and the
    tables of the specification's Home states section"""
    me = 1 << hart
    if not hit:
        state, sharers = I, 0
    listed = bool(sharers & me)
    result = Plan(nstate=state, nsharers=sharers)

    if fence_miss:
        result.err = 1
        if op in READS:
            result.resp, result.ack = P.RK_COMP_DATA, 1
        elif op == AM:
            result.resp = P.RK_ATOMIC
        return result

    if op in READS and not hit:
        result.alloc = True
        result.src, result.resp, result.grant, result.ack = P.SRC_MEM, P.RK_COMP_DATA, P.GRANT_E, 1
        result.nstate, result.nsharers = E, me
        return result

    if op == RS:
        result.update = result.promote = True
        plan_read_shared(result, state, sharers, me)
    elif op == RU or (op == CU and not listed):
        result.update = result.promote = True
        plan_read_unique(result, state, sharers, me)
    elif op == CU:
        result.update = result.promote = True
        plan_clean_unique(result, state, sharers, me)
    elif op == WB and listed and state == E:
        result.update, result.pull = True, 1
        result.nstate, result.nsharers = M, 0
    elif op in (WB, EC):
        if listed:
            result.update = True
            plan_eviction(result, state, sharers, me)
    elif op in (CS, CI, MI):
        result.flush_wait = int(look_hit)
        dirty_here = state in (O, M)
        owner = state == E
        if op == CS:
            if hit:
                result.update = True
                if owner:
                    snoop(result, P.SNP_CLEAN, sharers)
                    result.deposit = result.wb = result.flush_wait = 1
                    result.nstate = S
                elif dirty_here:
                    result.wb = result.flush_wait = 1
                    result.nstate = S
        else:
            if hit:
                result.update = True
                result.nstate, result.nsharers = I, 0
                if op == CI:
                    snoop(result, P.SNP_INVALID, sharers)
                    if owner:
                        result.deposit = result.wb = result.flush_wait = 1
                    elif dirty_here:
                        result.wb = result.flush_wait = 1
                else:
                    snoop(result, P.SNP_MAKE_INVALID, sharers)
    elif op == STASH:
        plan_stash(result, hit, in_mask, sharers)
    elif op == AM:
        plan_atomic(result, hit, state, sharers)
    else:
        # Any other opcode is refused
        result.err = 1
    return result


def choose_victim(ways, candidates):
    """Way choice of the specification: lowest invalid candidate, else age
    the candidates to the top RRPV and take the lowest at the top.
    Returns (way, aged RRPVs by way) or (None, {})."""
    if not candidates:
        return None, {}
    for way in candidates:
        if ways[way].state == I:
            return way, {}
    top = max(ways[way].rrpv for way in candidates)
    lift = RRPV_MAX - top
    aged = {way: ways[way].rrpv + lift for way in candidates}
    victim = min(way for way in candidates if aged[way] == RRPV_MAX)
    return victim, aged


@dataclass
class Outcome:
    start: dict = field(default_factory=dict)
    compare: tuple = ()
    claim_line: int | None = None
    evt: tuple | None = None
    fill: int | None = None
    drop: int | None = None
    ecc: tuple | None = None
    # A relocation drops its old way on a port of its own, beside a victim's drop
    move: int | None = None
    # Lines lost to double errors, counted by the partition read from each damaged way
    lost: dict = field(default_factory=dict)


class DirectoryModel:
    """Directory of one slice, updated in the order operations leave S4"""

    def __init__(self, amap, slice_id, ecc_en):
        self.amap = amap
        self.slice_id = slice_id
        self.ecc_en = ecc_en
        self.layout = row_layout(amap.tag_w, ecc_en)
        self.rows = [None] * amap.sets
        self.fences = [None] * P.NUM_FENCE
        self.damage = {}

    # Initialization and fences

    def init_set(self, set_index):
        self.rows[set_index] = [Entry() for _ in range(WAYS)]

    def fenced_ways(self, set_index):
        return {f[1] for f in self.fences if f is not None and f[0] == set_index}

    def clear_fence(self, index):
        self.fences[index] = None

    def damage_way(self, set_index, way, double, bits=()):
        # An error that the next read of the row finds, with the entry bits it flips
        self.damage.setdefault(set_index, {})[way] = (double, tuple(bits))

    def as_read(self, entry, bits):
        # State and partition of a damaged entry as the pipeline decodes them
        state, apart = entry.state, entry.apart
        state_lsb, apart_lsb = self.layout.WYF_STATE_LSB, self.layout.WYF_APART_LSB
        for position in set(bits):
            if state_lsb <= position < state_lsb + P.HST_W:
                state ^= 1 << (position - state_lsb)
            elif apart_lsb <= position < apart_lsb + P.PART_W:
                apart ^= 1 << (position - apart_lsb)
        return state, apart

    def row(self, set_index):
        row = self.rows[set_index]
        assert row is not None, f"set {set_index} used before initialization"
        return row

    # One operation at S4

    def process(self, kind, op, cam_hit, cam_tail, busy, look_hit, wbb_free, wbb_id):
        set_index = self.amap.set_of(op["line"])
        if kind == P.OPK_INIT:
            self.init_set(set_index)
            return Outcome()
        row = self.row(set_index)
        out = Outcome()

        # Errors found on the read
        double_ways = set()
        fenced = self.fenced_ways(set_index)
        room = any(f is None for f in self.fences)
        if set_index in self.damage:
            damaged = self.damage.pop(set_index)
            double_ways = {w for w, (double, _) in damaged.items() if double}
            # The lowest way with a double error is reported, else the lowest with a single one,
            # with a count of the other damaged ways
            way = min(double_ways) if double_ways else min(damaged)
            unfenced = bool(double_ways) and not room and way not in fenced
            out.ecc = (int(bool(double_ways)), set_index, way, int(unfenced), len(damaged) - 1)
            # Every damaged way that reads as valid is lost, unless its own update empties it
            for w in sorted(double_ways):
                if kind == P.OPK_DIRUPD and op["way"] == w and op["dstate"] == I:
                    continue
                state, apart = self.as_read(row[w], damaged[w][1])
                if state != I:
                    out.lost[apart] = out.lost.get(apart, 0) + 1

        if kind == P.OPK_DIRUPD:
            way = op["way"]
            old = row[way].copy()
            state = op["dstate"]
            sharers = 0 if state == I else op["dsharers"]
            # A way emptied by a double error stays invalid, whatever its holder writes
            if state == I or (way not in fenced and old.state != I):
                row[way].state, row[way].sharers = state, sharers
            if state == I and old.state != I:
                out.drop = old.apart
            out.start = dict(mode=P.STM_UPDATED, way=way, ostate=old.state, osharers=old.sharers,
                             nstate=state, nsharers=sharers)
            out.compare = ("way", "ostate", "osharers", "nstate", "nsharers")
            self._apply_damage(row, set_index, double_ways, fenced, room)
            return out

        tag = self.amap.tag_of(op["line"])
        excluded = fenced | double_ways
        hits = [w for w in range(WAYS) if row[w].state != I and row[w].tag == tag and w not in excluded]
        assert len(hits) <= 1, f"line {op['line']:#x} is in ways {hits}"
        hit = bool(hits)
        hit_way = hits[0] if hit else None
        entry = row[hit_way] if hit else Entry()
        fenced_set = bool(fenced) or (bool(double_ways) and room)
        fence_miss = not hit and fenced_set
        in_mask = hit and bool(op["mask"] >> hit_way & 1)
        p = plan(op["op"], op["hart"], hit, entry.state, entry.sharers, look_hit, fence_miss, in_mask)

        # Way choice for a miss that allocates
        victim = None
        aged = {}
        if p.alloc:
            candidates = [w for w in range(WAYS)
                          if op["mask"] >> w & 1 and not busy >> w & 1 and w not in excluded]
            victim, aged = choose_victim(row, candidates)
        vic = row[victim] if victim is not None else None
        vic_owned = vic is not None and vic.state in (M, O, E)
        need_wbb = bool(p.wb) or (p.alloc and vic_owned)

        if cam_hit:
            mode = P.STM_WAIT_LINE
        elif p.alloc and victim is None:
            mode = P.STM_WAIT_SET
        elif need_wbb and not wbb_free:
            mode = P.STM_WAIT_WBB
        elif p.complete:
            mode = P.STM_DONE
        else:
            mode = P.STM_ACTIVE

        out.start = dict(mode=mode)
        if mode == P.STM_WAIT_LINE:
            out.start["holder"] = cam_tail
            out.compare = ("holder",)
            self._apply_damage(row, set_index, double_ways, fenced, room)
            return out
        if mode in (P.STM_WAIT_SET, P.STM_WAIT_WBB):
            self._apply_damage(row, set_index, double_ways, fenced, room)
            return out

        # The request goes ahead: record the plan and change the row
        claim = need_wbb
        vic_valid = p.alloc and vic.state != I
        vic_line = self.amap.line_of(self.slice_id, set_index, vic.tag) if vic_valid else 0
        out.start.update(
            hit=int(hit), alloc=int(p.alloc), ostate=entry.state, osharers=entry.sharers,
            nstate=p.nstate, nsharers=p.nsharers, snp_valid=p.snp_valid, snp_harts=p.snp_harts,
            src=p.src, pull=p.pull, resp=p.resp, grant=p.grant, ack=p.ack, wb=p.wb,
            flush_wait=p.flush_wait, err=p.err, deposit=p.deposit, vic_valid=int(vic_valid),
            vic_line=vic_line, vic_state=vic.state if vic_valid else I,
            vic_sharers=vic.sharers if vic_valid else 0, wbb_valid=int(claim),
            wbb=wbb_id if claim else 0)
        out.compare = tuple(k for k in out.start if k != "mode")
        if p.snp_valid:
            out.start["snp_op"] = p.snp_op
            out.compare += ("snp_op",)
        if hit or p.alloc:
            out.start["way"] = victim if p.alloc else hit_way
            out.compare += ("way",)
        if claim:
            out.claim_line = vic_line if p.alloc else op["line"]
        # An atomic counts as a read
        if op["op"] in READS or op["op"] == AM:
            out.evt = (int(hit), op["part"])

        if hit and not p.relocate:
            if p.update:
                row[hit_way].state, row[hit_way].sharers = p.nstate, p.nsharers
                if p.nstate == I:
                    out.drop = entry.apart
            if p.promote:
                row[hit_way].rrpv = 0
            # A stashed line takes the target's partition
            if p.stash and entry.apart != op["apart"]:
                out.fill, out.drop = op["apart"], entry.apart
                row[hit_way].apart = op["apart"]
        if p.alloc:
            for way, value in aged.items():
                row[way].rrpv = value
            if vic_valid:
                out.drop = vic.apart
            rrpv = 0 if p.stash else P.RRPV_INSERT
            row[victim] = Entry(p.nstate, tag, p.nsharers, rrpv, op["apart"])
            out.fill = op["apart"]
            if p.relocate:
                row[hit_way].state, row[hit_way].sharers = I, 0
                out.move = entry.apart
        self._apply_damage(row, set_index, double_ways, fenced, room)
        return out

    def _apply_damage(self, row, set_index, double_ways, fenced, room):
        # A way with a double error is left invalid, and fenced while there is room
        for way in sorted(double_ways):
            row[way] = Entry()
            if way not in fenced and room:
                slot = self.fences.index(None)
                self.fences[slot] = (set_index, way)
                room = any(f is None for f in self.fences)
