# Transaction-level reference model of the home agent

import collections

from . import flits, model_amo
from .flits import DATI, DATO, REQ, RSPI, RSPO, SNP
from .hart import E, I, M, S, unique_value
from .model_place import PlacementCheck

O = "O"
from .params import P

OP = flits.OP_NAMES[REQ]
SNP_NAME = flits.OP_NAMES[SNP]

READS = (flits.RD_SHARED, flits.RD_UNIQUE, flits.CLEAN_UNIQUE)
# Requests counted as a hit or a miss of their partition
COUNTED = READS + (flits.ATOMIC,)
CLEANS = (flits.CLEAN_SHARED, flits.CLEAN_INVALID, flits.MAKE_INVALID)
DEFINED_OPS = set(OP)

# Requests on eviction trackers, never refused and never counted against a quota
EVICTIONS = (flits.EVICT_CLEAN, flits.WRITE_BACK)

# Tracker indices of each class as named in flits
REQUEST_TRACKERS = range(0, 48)
EVICTION_TRACKERS = range(48, 64)

# Cycles that a credit grant may wait at the RSP out port before it is seen
GRANT_SLACK = 64

# Trackers that a partition walk may hold at once, and cycles after its end in which one may still be held
WALK_TRACKERS = 8
WALK_SLACK = 64

# Pending-write records of a slice, each held by one write from its AW to its B response
WRITE_RECORDS = 32

ALL_WAYS = 0xFFFF

# Transaction status
QUEUED = "queued"
ACTIVE = "active"
HELD = "held"
DONE = "done"
REFUSED = "refused"
PRESUMED_REFUSED = "presumed refused"


UNKNOWN = object()


def initial_value(line):
    """Memory contents that the testbench loads before traffic"""
    return unique_value(line, 255, 0)


def decode_only(txn):
    """Requests that the slice answers at decode without a tracker"""
    return txn.op == flits.MASK_UPDATE or txn.op not in DEFINED_OPS or bool(getattr(txn, "at_decode", None))


def fmt_state(state, sharers):
    if state == I:
        return "I"
    return f"{state}{{{','.join(str(h) for h in sorted(sharers))}}}"


class Snoop:
    __slots__ = ("op", "hart", "trk", "line", "fwd_hart", "fwd_txn", "cycle", "resp", "beats", "slice", "owner",
                 "answered")

    def __init__(self, msg):
        self.op = msg.op
        self.hart = msg.hart
        self.trk = msg.trk
        self.line = msg.line
        self.fwd_hart = msg.fwd_hart
        self.fwd_txn = msg.fwd_txn
        self.cycle = msg.cycle
        self.slice = msg.slice
        self.resp = None
        self.beats = {}
        self.owner = None
        self.answered = None

    def __repr__(self):
        return f"{SNP_NAME[self.op]}(hart {self.hart}, trk {self.trk})"


class Answer:
    """A snoop answer, with or without data"""

    __slots__ = ("state", "fwd", "dirty", "data", "has_data")

    def __init__(self, state, fwd, dirty=0, data=None):
        self.state = state
        self.fwd = fwd
        self.dirty = dirty
        self.data = data
        self.has_data = data is not None

    def __repr__(self):
        kind = "SnpRespData" if self.has_data else "SnpResp"
        text = f"{kind}({'S' if self.state else 'I'}"
        if self.fwd:
            text += ", fwd"
        if self.dirty:
            text += ", dirty"
        return text + ")"


class Op:
    """One serialized operation on a line: a request or a slice eviction"""

    kind = "op"

    def __init__(self, model, line_rec):
        self.model = model
        self.line = line_rec.line
        self.rec = line_rec
        self.slice = line_rec.slice
        self.status = QUEUED
        self.trk = None
        self.exp_snoops = {}
        self.snoops = {}
        self.start_state = None
        self.history = []
        self.last_msg = None
        self.done_at = None

    def note(self, text):
        now = self.model.now()
        entry = f"{now}: {text}"
        self.last_msg = now
        self.history.append(entry)
        if self.rec.line is not None:
            self.rec.log.append(f"{entry} [{self.describe()}]")

    def snoops_answered(self):
        if set(self.snoops) != set(self.exp_snoops):
            return False
        return all(snoop.resp is not None for snoop in self.snoops.values())

    def inputs_done(self):
        return self.snoops_answered()

    def outputs_done(self):
        return True


class Eviction(Op):
    kind = "eviction"

    def __init__(self, model, line_rec, cause):
        super().__init__(model, line_rec)
        self.cause = cause
        self.status = ACTIVE
        self.optional = set()
        self.closed = False
        self.created = model.now()
        self.ways = line_rec.ways
        self.way_checked = False

    def snoops_answered(self):
        needed = set(self.exp_snoops) - self.optional
        if not needed <= set(self.snoops):
            return False
        return all(snoop.resp is not None for snoop in self.snoops.values())

    def optional_open(self):
        # A hart with a queued EvictClean or WriteBack may still be snooped until a later operation acts
        return not self.closed and bool(self.optional - set(self.snoops))

    def describe(self):
        return f"eviction of line {self.line:#x} in slice {self.slice} ({self.cause})"

    def note(self, text):
        super().note(text)
        owner = self.model.trk_ops.get((self.slice, self.trk)) if self.trk is not None else None
        if owner is not None:
            owner.last_msg = self.last_msg


class Txn(Op):
    kind = "request"

    def __init__(self, model, line_rec, msg):
        super().__init__(model, line_rec)
        self.op = msg.op
        self.hart = msg.hart
        self.txn = msg.txn
        self.granted = msg.granted
        self.target = msg.target
        self.mask = msg.mask
        self.arrival = msg.cycle
        self.decode = None
        self.expect = {}
        self.data_beats = {}
        self.fwd_beats = {}
        self.offer_beats = {}
        self.wdata = {}
        self.value = None
        self.need_ack = False
        self.acked = False
        self.got_pull = False
        self.got_comp = False
        self.offer_state = None
        self.branch = None
        self.deferred = []
        self.comp_cycle = None
        self.comp_seen = None
        self.read_failed = False
        self.err_mode = None
        self.target_part = None
        self.alone_at_decode = False
        self.part = None
        self.inputs_at = None
        self.refused_unchecked = False
        self.ways = None
        self.maybe_dropped = False
        self.undecided = False
        self.own_read = False
        self.proves = False
        self.prior = None
        self.quota_checked = False

        # Atomic fields and progress
        self.amo_op = getattr(msg, "amo_op", 0)
        self.amo_size = getattr(msg, "amo_size", 0)
        self.amo_offset = getattr(msg, "amo_offset", 0)
        self.at_decode = None
        self.pull_at = None
        self.operand = None
        self.operand_at = None
        self.deposit = False
        self.amo_prior = None
        self.amo_result = None
        self.amo_error = None
        self.amo_flexible = None
        self.atomic_seen = None

    @property
    def name(self):
        return OP.get(self.op, f"op{self.op}")

    def describe(self):
        line = f" line {self.line:#x}" if self.line is not None else ""
        text = f"{self.name} from hart {self.hart} txn {self.txn}{line} slice {self.slice}"
        if self.op == flits.ATOMIC:
            text += (f" ({model_amo.op_name(self.amo_op)}, size {self.amo_size}, offset {self.amo_offset})")
        return text + (" granted" if self.granted else "")

    @property
    def atomic(self):
        return self.op == flits.ATOMIC and not self.at_decode

    def inputs_done(self):
        if not self.snoops_answered():
            return False
        if self.need_ack and not self.acked:
            return False
        if self.op == flits.WRITE_BACK and self.branch == "pull" and len(self.wdata) < 2:
            return False
        if self.op == flits.STASH and self.branch == "stash":
            if self.offer_state == "declined":
                return True
            return self.offer_state == "data" and self.acked
        if self.atomic:
            # An Atomic keeps its line until its operand has arrived
            if self.status in (QUEUED, PRESUMED_REFUSED, REFUSED) or self.operand is None:
                return False
        if self.op in CLEANS and self.rec.line is not None:
            rec = self.rec
            if rec.open_writes or any(entry[2] is None or not entry[2].done for entry in rec.writes):
                return False
        return True

    def outputs_done(self):
        if self.expect.get("compdata") or self.expect.get("fallback"):
            if len(self.data_beats) < 2:
                return False
        if "comp" in self.expect and not self.got_comp:
            return False
        if self.expect.get("pull") and not self.got_pull:
            return False
        if self.atomic and self.atomic_seen is None:
            return False
        return True


class LineRec:
    __slots__ = ("line", "slice", "state", "sharers", "ops", "pending", "pending_snoop",
                 "pending_grant", "writes", "open_writes", "last_write", "mem", "failed_writes",
                 "unmatched_writes", "reads", "log", "ways", "read_cycles", "reads_claimed", "placed_at",
                 "last_stash", "axi_writes", "last_atomic", "fill_done")

    def __init__(self, line, slice_index):
        self.line = line
        self.slice = slice_index
        self.state = I
        self.sharers = set()
        self.ops = []
        self.pending = {}
        self.pending_snoop = collections.Counter()
        self.pending_grant = set()
        self.writes = []
        self.open_writes = 0
        self.last_write = None
        self.mem = None
        self.failed_writes = []
        self.unmatched_writes = []
        # Every AXI write of the line in AW order, kept for the tests' own checks
        self.axi_writes = []
        self.reads = 0
        self.read_cycles = []
        self.reads_claimed = 0
        self.log = collections.deque(maxlen=16)
        # Ways that the line may be in, from the masks of the fills and stashes that placed it
        self.ways = ALL_WAYS
        self.placed_at = None
        # The Stash that served the line last, while no later operation has acted on it
        self.last_stash = None
        # The Atomic that found the line M{} with no AXI read, while no later operation has acted on it
        self.last_atomic = None
        self.fill_done = None

    def listed(self, hart):
        if hart in self.sharers or self.pending_snoop[hart] > 0 or hart in self.pending_grant:
            return True
        # A hart stays listed until the snoop that removes it is answered
        for op in self.ops:
            if op.status in (ACTIVE, HELD) and hart in op.exp_snoops:
                snoop = op.snoops.get(hart)
                if snoop is None or snoop.resp is None:
                    return True
        return False


class AxiWrite:
    __slots__ = ("line", "awid", "beats", "cycle", "done", "value", "seen", "owner", "error", "done_at", "poisoned")

    def __init__(self, line, awid, cycle):
        self.line = line
        self.awid = awid
        self.beats = []
        self.cycle = cycle
        self.done = False
        self.value = None
        self.seen = None
        self.owner = None
        self.error = False
        self.done_at = None
        # A damaged dirty copy written as read, which leaves the poisoned-line table as it was
        self.poisoned = False


class SliceState:
    def __init__(self, index):
        self.index = index
        self.masks = collections.defaultdict(lambda: 0xFFFF)
        self.owed = collections.Counter()
        self.granted_owed = collections.Counter()
        self.aw_queue = collections.deque()
        self.w_beats = collections.deque()
        self.writes_by_id = collections.defaultdict(collections.deque)
        self.reads_by_id = {}
        self.read_beats = {}
        self.axi_lines = collections.Counter()
        self.decode_queue = collections.deque()
        self.decoded = collections.deque()
        self.grants = collections.deque()
        self.credits_seen = 0
        self.link_cycle = None
        self.open_writes = 0
        # Line of the last write through each writeback buffer entry (the AWID)
        self.buffer = {}


class HomeModel:
    """Checks every message at the slice ports against the specification

    Requests for one line are taken in arrival order, which is their decode
    order. A request is matched to its outcome when its first effect shows
    at the ports; snoops that name no requester wait until their owner is
    known. Evictions by the slice are inferred from their snoops and writes.
    """

    def __init__(self, amap, sched, stash_en=1, quota_en=1, log=None, initial=initial_value, amo_en=1):
        self.initial = initial
        self.amap = amap
        self.sched = sched
        self.stash_en = stash_en
        self.quota_en = quota_en
        self.amo_en = amo_en
        self.log = log
        self.errors = []
        self.warnings = []
        self.coverage = collections.Counter()
        self.agents = {}
        self.failure_hook = None
        self.event_cycle = None
        self.lines = {}
        self.placement = None
        # A test whose sets never hold more lines than ways, and that runs no walk, clears this
        self.silent_drops = True
        self.reset()

    # Bookkeeping
    def reset(self):
        """Forget everything but memory, as a reset of the block does"""
        old = self.lines
        self.lines = {}
        self.latest = {}
        for line, rec in old.items():
            unknown = rec.open_writes > 0 or any(not w.done for s in getattr(self, "slices", [])
                                                 for q in s.writes_by_id.values() for w in q if w.line == line)
            if rec.mem is not None or unknown:
                fresh = self._rec(line)
                # Memory stays unknown until the line is next written or read from it, even
                # across later resets
                fresh.mem = UNKNOWN if unknown else rec.mem
                if unknown:
                    self.latest[line] = UNKNOWN
        # Lines whose slice copy an Atomic changed while memory's value was unknown
        self.changed_unknown = set()
        self.copies = collections.defaultdict(dict)
        self.txns = {}
        self.trk_ops = {}
        self.snoop_index = {}
        self.pending_by_trk = collections.defaultdict(set)
        # SnpRespData answers whose beat 0 a tracker took, and the hart whose data each tracker took
        self.snp_claims = {}
        self.snp_data_hart = {}
        self.read_errors = {}
        # Values that a slice copy with an injected double-bit error may hold, as the test names them
        self.copy_damage = {}
        # Lines whose damaged slice copy is dirty, so the slice writes it to memory as read and poisons it
        self.dirty_damage = {}
        self.slices = [SliceState(index) for index in range(self.amap.num_slices)]
        self.hart_part = [0] * P.NUM_HARTS
        self.quota_log = [[(-1, 48)] for _ in range(P.NUM_PARTS)]
        self.stores = 0
        from .model_regs import RegModel
        self.regs = RegModel(self)
        from .model_stray import StrayData
        self.stray_data = StrayData(self)
        self.checked = collections.Counter()
        self.completed = 0
        if self.placement is not None:
            self.placement.run()
        self.placement = PlacementCheck(self.amap, self._placement_error)

    def now(self):
        if self.event_cycle is not None:
            return self.event_cycle
        return self.sched.now()

    def error(self, text, op=None):
        message = f"cycle {self.now()}: {text}"
        if op is not None:
            message += f"\n    operation: {op.describe()}"
            for entry in op.history[-10:]:
                message += f"\n      {entry}"
            if op.rec.line is not None:
                message += "\n    recent steps on the line:"
                for entry in list(op.rec.log)[-12:]:
                    message += f"\n      {entry}"
        self.on_error(message)

    def on_error(self, message):
        self.errors.append(message)
        if self.log:
            self.log.error(message)
        if self.failure_hook:
            self.failure_hook(message)

    def _placement_error(self, text):
        self.on_error(f"cycle {self.now()}: a fill or stash was placed outside its mask: {text}")

    def warn(self, text):
        self.warnings.append(f"cycle {self.now()}: {text}")

    def _rec(self, line):
        rec = self.lines.get(line)
        if rec is None:
            rec = LineRec(line, self.amap.slice_of(line))
            self.lines[line] = rec
        return rec

    def value_of(self, line):
        value = self.latest.get(line)
        if value is None:
            rec = self._rec(line)
            value = rec.mem if rec.mem is not None else self.initial(line)
            self.latest[line] = value
        return value

    def check_value(self, line, value, what, op=None):
        """Compare with the latest write, adopting the value of a line left unknown by reset"""
        latest = self.value_of(line)
        if latest is UNKNOWN:
            # Adopt the first value read after reset. Only a slice copy that no Atomic changed is memory's
            # value too, because the slice loses the change at the next reset and memory keeps its own.
            self.latest[line] = value
            if line not in self.changed_unknown:
                self._rec(line).mem = value
            return True
        if value != latest:
            differ = value ^ latest
            first = ((differ & -differ).bit_length() - 1) // 8
            self.error(f"{what} of line {line:#x} carries {value & 0xFFFF_FFFF:08x}.., the latest write is "
                       f"{latest & 0xFFFF_FFFF:08x}.., first differing at byte {first}", op)
            return False
        return True

    def cover(self, *key):
        self.coverage[key] += 1

    # Hart-side hooks, which carry the three invariants
    def agent_state(self, hart, line, state, value):
        if state == I:
            self.copies[line].pop(hart, None)
        else:
            self.copies[line][hart] = state
        self.check_line(line)

    def agent_store(self, hart, line, value):
        holders = self.copies[line]
        if holders.get(hart) not in (E, M) or len(holders) != 1:
            self.error(f"hart {hart} wrote line {line:#x} while copies are {dict(holders)}")
        self.copies[line][hart] = M
        self.latest[line] = value
        self.stores += 1
        self.check_line(line)

    def agent_fill(self, hart, line, value, msg):
        self.checked["fill"] += 1
        self.check_value(line, value, f"data received by hart {hart} ({msg.name})")

    def agent_load(self, hart, line, value):
        self.checked["load"] += 1
        self.check_value(line, value, f"a load hit of hart {hart}")

    def agent_done(self, hart, txn):
        pass

    def check_line(self, line):
        holders = self.copies.get(line)
        if not holders or line in self.regs.lost:
            return
        self.checked["invariant"] += 1
        writers = [h for h, st in holders.items() if st in (E, M)]
        if writers and len(holders) > 1:
            self.error(f"line {line:#x}: hart {writers[0]} holds it {holders[writers[0]]} while others hold it "
                       f"({dict(holders)})")
        rec = self._rec(line)
        latest = self.value_of(line)
        for hart, state in holders.items():
            agent = self.agents.get(hart)
            if agent is not None and latest is not UNKNOWN and agent.data.get(line) != latest:
                self.error(f"line {line:#x}: hart {hart} holds data that is not the latest write")
            if not rec.listed(hart):
                self.error(f"line {line:#x}: hart {hart} holds a copy in {state} but the home lists "
                           f"{fmt_state(rec.state, rec.sharers)}\n    recent steps on the line:\n      "
                           + "\n      ".join(rec.log))

    # Port observations
    def on_slice_in(self, slice_index, msg):
        if msg.ch == REQ:
            self._on_req(slice_index, msg)
        elif msg.ch == RSPI:
            self._on_rspi(slice_index, msg)
        elif msg.ch == DATI:
            if msg.op == flits.SNP_RESP_DATA:
                self._on_snoop_data(slice_index, msg)
            elif not self.stray_data.drop(slice_index, msg):
                self._on_dati(slice_index, msg)

    def on_slice_out(self, slice_index, msg):
        if msg.ch == SNP:
            self._on_snp(slice_index, msg)
        elif msg.ch == RSPO:
            self._on_rspo(slice_index, msg)
        elif msg.ch == DATO:
            self._on_dato(slice_index, msg)

    def on_forward(self, src, dst, msg):
        self._on_fwd(src, dst, msg)

    # Requests
    def _on_req(self, slice_index, msg):
        key = (slice_index, msg.hart, msg.txn)
        old = self.txns.get(key)
        # A Stash ends for its producer with the Comp, though its offer goes on
        if old is not None and old.status not in (DONE, REFUSED) and not (old.op == flits.STASH and old.got_comp):
            self.error(f"hart {msg.hart} reused txn {msg.txn} at slice {slice_index} while it is outstanding", old)
        state = self.slices[slice_index]
        at_decode = None
        if msg.op == flits.ATOMIC:
            at_decode = "AMO_EN = 0" if not self.amo_en else \
                model_amo.decode_error(msg.amo_op, msg.amo_size, msg.amo_offset)
        if msg.op == flits.MASK_UPDATE or msg.op not in DEFINED_OPS or at_decode:
            rec = LineRec(None, slice_index)
        else:
            if self.amap.slice_of(msg.line) != slice_index:
                self.error(f"request for line {msg.line:#x} delivered to slice {slice_index}")
            rec = self._rec(msg.line)
        txn = Txn(self, rec, msg)
        txn.slice = slice_index
        txn.at_decode = at_decode
        if msg.op in READS or txn.atomic:
            txn.ways = self._target_ways(slice_index, msg.hart)
        elif msg.op == flits.STASH:
            txn.ways = self._target_ways(slice_index, msg.target)
        txn.note(f"arrived {msg}")
        self.txns[key] = txn
        state.decode_queue.append(txn)
        if msg.granted and msg.op != flits.MASK_UPDATE:
            if state.owed[msg.hart] <= 0:
                self.error(f"granted resend from hart {msg.hart} at slice {slice_index}, which it does not owe")
            else:
                state.owed[msg.hart] -= 1
                state.granted_owed[msg.hart] -= 1
        if rec.line is not None:
            rec.ops.append(txn)
            self.regs.last_request[rec.line] = msg.cycle

    def _target_ways(self, slice_index, target):
        """Ways that a fill or stash for a hart may use: its mask, or one that it has asked for"""
        ways = self.slices[slice_index].masks[target]
        for other in self.txns.values():
            if other.op == flits.MASK_UPDATE and other.hart == target and other.slice == slice_index and \
                    other.status not in (DONE, REFUSED) and other.mask:
                ways |= other.mask
        return ways

    def on_req_credit(self, slice_index):
        """A REQ credit after the link-up credits marks a decode"""
        state = self.slices[slice_index]
        state.credits_seen += 1
        if state.credits_seen <= P.REQ_BUF_DEPTH:
            return
        if not state.decode_queue:
            self.error(f"slice {slice_index} returned a REQ credit with no request in its buffer")
            return
        txn = state.decode_queue.popleft()
        txn.decode = self.now() - 1
        txn.part = self.hart_part[txn.hart]
        self.regs.on_decode(txn)
        state.decoded.append(txn)
        if txn.granted and txn.op != flits.MASK_UPDATE:
            grant = next((g for g in state.grants if g["hart"] == txn.hart and g["resend"] is None), None)
            if grant is not None:
                grant["resend"] = txn.decode
        # A RetryAck may leave in the cycle of the credit, so judge it now
        if txn.refused_unchecked:
            txn.refused_unchecked = False
            self._check_refused_quota(txn)
        txn.note("decoded")

    # Operations ahead on the line
    def _clear_ahead(self, rec, upto, quiet=False, upto_trk=None):
        """Settle the operations ahead of upto; return evictions moved behind it"""
        moved = []
        for op in list(rec.ops):
            if op is upto:
                return moved
            if op.status in (DONE, REFUSED, PRESUMED_REFUSED):
                continue
            if op.status in (ACTIVE, HELD):
                if op.inputs_done():
                    op.status = HELD
                    # A later operation acted, so the back-invalidation sent every snoop it had
                    if isinstance(op, Eviction) and not op.closed:
                        op.closed = True
                        self._evict_settle(op)
                    continue
                if getattr(op, "from_write", False) and not op.snoops:
                    self._walk_write_to_eviction(rec, op)
                    continue
                if quiet and isinstance(op, Eviction) and upto.arrival <= op.created:
                    # A request seen only by its Comp was served before this eviction
                    self._undo_eviction(rec, op)
                    rec.ops.remove(op)
                    rec.ops.insert(rec.ops.index(upto) + 1, op)
                    moved.append(op)
                    continue
                self.error(f"{upto.describe()} acted while the operation ahead on the line was still "
                           f"waiting for its messages", op)
                op.status = HELD
                continue
            # Queued and not yet seen at the ports
            if isinstance(op, Txn) and op.atomic and op.got_pull:
                # Its DataPull shows that it holds a tracker, so it was served before this operation
                self._activate(op, op.trk)
                if not op.inputs_done():
                    self.error(f"{upto.describe()} acted while the Atomic ahead on the line was still waiting "
                               f"for its messages", op)
                    op.status = HELD
                continue
            if op.op in CLEANS and self._claim_group(rec, op):
                if not op.inputs_done():
                    self.error(f"{upto.describe()} acted while the operation ahead on the line was still "
                               f"waiting for its messages", op)
                op.status = HELD
                continue
            if op.op in (flits.EVICT_CLEAN, flits.WRITE_BACK):
                self._evict_hart_first(rec, op, upto_trk)
            if self._start_silent(op):
                continue
            if op.op not in EVICTIONS and not op.granted and self.quota_en:
                op.status = PRESUMED_REFUSED
                op.note("presumed refused: a later operation on the line acted first")
            else:
                self.error(f"{upto.describe()} was served ahead of an older request on its line", op)
                op.status = REFUSED

    def _evict_hart_first(self, rec, op, upto_trk):
        # An eviction that snooped the hart of a queued WriteBack or EvictClean was served before it, because
        # the request finds its hart no longer listed and gets Comp alone, which may leave the slice after the
        # messages of a later request on the line
        for pending_trk in list(rec.pending):
            snoops = rec.pending[pending_trk]
            if pending_trk == upto_trk or not self._invalidation_only(snoops):
                continue
            if any(snoop.hart == op.hart for snoop in snoops):
                self._pending_to_eviction(rec, pending_trk, f"snoops of tracker {pending_trk}")

    def _walk_write_to_eviction(self, rec, op):
        """Give a write first taken as the clean walk's to the eviction of the line

        A later request on the line acted before the write was answered, which the walk's operation would
        have prevented, so the write came from a miss in the set that took the line's way.
        """
        rec.state, rec.sharers = op.start_state[0], set(op.start_state[1])
        for entry in list(rec.writes):
            if entry[1] is op:
                rec.writes.remove(entry)
                if entry[2] is not None:
                    rec.unmatched_writes.insert(0, entry[2])
        rec.ops.remove(op)
        walk = self.regs.walks[rec.slice]
        if walk is not None and op in walk.ops:
            walk.ops.remove(op)
        op.status = DONE
        self.cover("partition walk", "write of a selected line that was its eviction")
        cause = f"{op.start_state[0]} victim seen by its write during a clean walk"
        if rec.pending:
            self._pending_to_eviction(rec, next(iter(rec.pending)), cause)
        else:
            self._eviction(rec, cause)

    def _settle_writes(self, rec, txn):
        # A write no operation has claimed, before a request that would not write, was a silent victim.
        # The writes of evictions moved behind the request are theirs again once they are redone.
        restored = sum(getattr(op, "restored_writes", 0) for op in rec.ops if isinstance(op, Eviction))
        if len(rec.unmatched_writes) <= restored or rec.state not in (M, O):
            return
        if txn.op in (flits.CLEAN_SHARED, flits.CLEAN_INVALID):
            return
        behind = False
        for op in rec.ops:
            if op is txn:
                behind = True
                continue
            if isinstance(op, Txn) and op.status in (QUEUED, PRESUMED_REFUSED) and \
                    op.op in (flits.CLEAN_SHARED, flits.CLEAN_INVALID):
                if behind and self._holds_cleans_behind(txn):
                    continue
                # A clean queued behind may own the write
                return
        # A clean walk that selects the line may have written it before this request was served
        if self.regs.walk_write(rec):
            return
        self._eviction(rec, f"{rec.state} victim seen by its write")

    def _holds_cleans_behind(self, txn):
        # A read waits for its CompAck and a Stash for its WriteData before the next request on the line is
        # served, and a MakeInvalid leaves no dirty copy, so a clean behind them cannot have written yet
        if txn.op in READS or txn.op == flits.MAKE_INVALID:
            return True
        return txn.op == flits.STASH and self.stash_en

    def _undo_eviction(self, rec, evict):
        rec.state, rec.sharers = evict.start_state[0], set(evict.start_state[1])
        evict.restored_writes = 0
        for entry in list(rec.writes):
            if entry[1] is evict:
                rec.writes.remove(entry)
                if entry[2] is not None:
                    rec.unmatched_writes.insert(0, entry[2])
                    evict.restored_writes += 1
        evict.note("moved behind a request served before it")

    def _redo_eviction(self, rec, evict):
        rec.last_stash = None
        evict.restored_writes = 0
        state, sharers = rec.state, set(rec.sharers)
        evict.start_state = (state, sharers)
        evict.note(f"evicting {fmt_state(state, sharers)}")
        if state == I:
            self.error(f"eviction of line {rec.line:#x}, which the slice does not hold", evict)
        evict.exp_snoops = {h: (flits.SNP_INVALID, 0, 0) for h in sharers}
        for hart in evict.snoops:
            if hart not in evict.exp_snoops:
                self.error(f"eviction snooped hart {hart}, which was not listed", evict)
        if state in (O, M):
            rec.writes.append([self.value_of(rec.line), evict, None])
        rec.state, rec.sharers = I, set()
        self._match_unmatched(rec)

    def _remove_done(self, rec):
        rec.ops = [op for op in rec.ops if op.status not in (DONE, REFUSED)]

    # Snoops out
    def _on_snp(self, slice_index, msg):
        if self.amap.slice_of(msg.line) != slice_index:
            self.error(f"slice {slice_index} snooped line {msg.line:#x} of slice {self.amap.slice_of(msg.line)}")
        rec = self._rec(msg.line)
        if msg.op == flits.SNP_STASH_OFFER:
            op = self.trk_ops.get((slice_index, msg.trk))
            if not isinstance(op, Txn) or op.op != flits.STASH or op.line != msg.line or op.status == DONE:
                self.error(f"StashOffer {msg} names no stash in progress")
                return
            self._stash_offer(op, msg)
            return
        if msg.op not in (flits.SNP_SHARED_FWD, flits.SNP_UNIQUE_FWD, flits.SNP_INVALID, flits.SNP_CLEAN,
                          flits.SNP_MAKE_INVALID):
            self.error(f"undefined snoop opcode in {msg}")
            return
        if msg.trk not in REQUEST_TRACKERS:
            self.error(f"{msg} names tracker {msg.trk}, which is not a request tracker")
        snoop = Snoop(msg)
        index_key = (slice_index, msg.trk, msg.hart)
        tracker = (slice_index, msg.trk)
        if tracker in self.snp_data_hart and not any(key[:2] == tracker
                                                     for key in list(self.snoop_index) + list(self.snp_claims)):
            del self.snp_data_hart[tracker]
        if index_key in self.snoop_index:
            self.error(f"second snoop {msg} to hart {msg.hart} naming tracker {msg.trk} before the first "
                       f"was answered")
        self.snoop_index[index_key] = snoop
        rec.pending_snoop[msg.hart] += 1

        if msg.op in (flits.SNP_SHARED_FWD, flits.SNP_UNIQUE_FWD):
            txn = self.txns.get((slice_index, msg.fwd_hart, msg.fwd_txn))
            if txn is None or txn.status in (DONE, REFUSED) or txn.line != msg.line:
                self.error(f"forwarding snoop {msg} names no request for that line")
                return
            if txn.status in (QUEUED, PRESUMED_REFUSED):
                self._activate(txn, msg.trk)
            self._add_snoop(txn, snoop)
            return

        # Start a waiting Atomic at its first snoop
        for op in rec.ops:
            if isinstance(op, Txn) and op.atomic and op.status == QUEUED and op.got_pull and op.trk == msg.trk:
                self._activate(op, msg.trk)
                self._add_snoop(op, snoop)
                return
        # An operation on this line that already uses the tracker
        for op in rec.ops:
            if op.status == ACTIVE and op.trk == msg.trk and msg.hart not in op.snoops:
                self._add_snoop(op, snoop)
                return
        # Take a late snoop of an optional hart
        if msg.op == flits.SNP_INVALID:
            for op in rec.ops:
                if isinstance(op, Eviction) and op.status == HELD and op.optional_open() and \
                        msg.hart in op.optional and msg.hart not in op.snoops and op.trk in (None, msg.trk):
                    self.cover("eviction", "optional hart snooped after the others answered")
                    self._bind(op, msg.trk)
                    self._add_snoop(op, snoop)
                    return
        # An eviction first seen by its memory write gets its tracker from its snoops
        for op in rec.ops:
            if isinstance(op, Eviction) and op.status == ACTIVE and op.trk is None and \
                    msg.op == flits.SNP_INVALID and msg.hart in op.exp_snoops and msg.hart not in op.snoops:
                self._bind(op, msg.trk)
                self._add_snoop(op, snoop)
                return
        owner = self.trk_ops.get((slice_index, msg.trk))
        if msg.op == flits.SNP_INVALID and owner is not None and self._fills(owner) and \
                not owner.inputs_done() and owner.line != msg.line:
            # The tracker works on another line, so this line is its victim
            evict = self._eviction(rec, f"victim of tracker {msg.trk}")
            self._bind(evict, msg.trk)
            self._add_snoop(evict, snoop)
            return
        walk_op = self.regs.walk_snoop(slice_index, rec, msg)
        if walk_op is not None:
            self._add_snoop(walk_op, snoop)
            return
        rec.pending.setdefault(msg.trk, []).append(snoop)
        self.pending_by_trk[(slice_index, msg.trk)].add(rec)

    @staticmethod
    def _fills(op):
        # An Atomic shows that it is served only when it answers, but its DataPull proves its tracker
        if not isinstance(op, Txn):
            return False
        if op.atomic:
            return op.status == ACTIVE or (op.status == QUEUED and op.got_pull)
        return op.status == ACTIVE and (op.op in READS or op.op == flits.STASH)

    def _pop_pending(self, rec, trk):
        snoops = rec.pending.pop(trk, [])
        holders = self.pending_by_trk.get((rec.slice, trk))
        if holders is not None:
            holders.discard(rec)
        return snoops

    def _add_snoop(self, op, snoop):
        if snoop.hart in op.snoops:
            self.error(f"second snoop to hart {snoop.hart} in one operation: {snoop}", op)
            return
        snoop.owner = op
        expected = op.exp_snoops.get(snoop.hart)
        if expected is None:
            self.error(f"unexpected {snoop} for line {op.line:#x} in {fmt_state(*op.start_state)}; "
                       f"expected {self._exp_text(op)}", op)
        else:
            exp_op, fwd_hart, fwd_txn = expected
            if exp_op != snoop.op:
                self.error(f"{snoop} where {SNP_NAME[exp_op]} was expected", op)
            elif exp_op in (flits.SNP_SHARED_FWD, flits.SNP_UNIQUE_FWD) and \
                    (snoop.fwd_hart, snoop.fwd_txn) != (fwd_hart, fwd_txn):
                self.error(f"{snoop} forwards to hart {snoop.fwd_hart} txn {snoop.fwd_txn}, "
                           f"expected hart {fwd_hart} txn {fwd_txn}", op)
        if op.trk is not None and snoop.trk != op.trk:
            self.error(f"{snoop} names tracker {snoop.trk}, the operation uses {op.trk}", op)
        op.snoops[snoop.hart] = snoop
        op.note(f"sent {snoop}")
        if isinstance(op, Eviction):
            self._check_victim_way(op, snoop)
        if snoop.resp is not None:
            self._snoop_answered(op, snoop)

    def _check_victim_way(self, evict, snoop):
        """A victim must lie in a way that the mask of the fill or stash evicting it allows"""
        if evict.trk is None or evict.way_checked:
            return
        owner = self.trk_ops.get((evict.slice, evict.trk))
        if not isinstance(owner, Txn) or owner.line == evict.line or owner.ways is None:
            return
        if owner.decode is None or owner.decode > snoop.cycle:
            return
        if owner.done_at is not None and owner.done_at < snoop.cycle:
            # The tracker has served another request since, which the model has not seen yet
            return
        if self.amap.set_of(owner.line) != self.amap.set_of(evict.line):
            return
        evict.way_checked = True
        self.cover("placement", "victim of a fill or stash")
        if not evict.ways & owner.ways:
            self.error(f"line {evict.line:#x}, placed only in ways {evict.ways:#06x}, was evicted for "
                       f"{owner.describe()}, whose mask allows ways {owner.ways:#06x}\n    that request:\n      "
                       + "\n      ".join(owner.history[-12:]), evict)

    def _place(self, txn, ways, add=False):
        """Note the ways of a line that the request placed, or may have placed"""
        if ways is None:
            return
        rec = txn.rec
        rec.ways = (rec.ways | ways) if add else ways
        rec.placed_at = self.now()
        what = f"{txn.name} from hart {txn.hart}" + (", or left in place" if add else "")
        self.placement.placed(txn.line, rec.ways, txn.arrival, self.now(), what)

    def _exp_text(self, op):
        if not op.exp_snoops:
            return "no snoop"
        return ", ".join(f"{SNP_NAME[o]} to {h}" for h, (o, _, _) in sorted(op.exp_snoops.items()))

    # Messages in
    def _on_rspi(self, slice_index, msg):
        if msg.op == flits.SNP_RESP:
            self._on_answer(slice_index, msg, Answer(msg.state, msg.fwd))
        elif msg.op == flits.COMP_ACK:
            self._on_ack(slice_index, msg)
        else:
            op = self.trk_ops.get((slice_index, msg.trk))
            if self._unawaited_answer(slice_index, msg, op):
                return
            if not isinstance(op, Txn) or op.op != flits.STASH or op.offer_state != "offered" or \
                    msg.hart != op.target:
                self.error(f"{msg} answers no StashOffer")
                return
            self._stash_answer(op, msg.op == flits.STASH_ACCEPT)

    def _on_dati(self, slice_index, msg):
        if msg.op == flits.WRITE_DATA:
            op = self.trk_ops.get((slice_index, msg.trk))
            if not isinstance(op, Txn) or not op.got_pull or op.hart != msg.hart or op.status == DONE:
                self.error(f"WriteData {msg} follows no DataPull")
                return
            if op.op == flits.ATOMIC:
                self._atomic_operand(op, msg)
                return
            if msg.beat in op.wdata:
                self.error(f"WriteData beat {msg.beat} sent twice", op)
            op.wdata[msg.beat] = msg.data
            if len(op.wdata) == 2:
                self._write_data(op, flits.join_beats(op.wdata[0], op.wdata[1]))
            return
        self.error(f"DAT in message {msg} is neither WriteData nor SnpRespData")

    def _on_snoop_data(self, slice_index, msg):
        """Judge a SnpRespData when its beat 0 arrives, and take its beat 1 only after a taken beat 0

        A tracker takes data from one hart only, and a SnpResp in the cycle of beat 0 is judged first.
        """
        key = (slice_index, msg.trk, msg.hart)
        tracker = (slice_index, msg.trk)
        if msg.beat == 0:
            snoop = self.snoop_index.get(key)
            taker = self.snp_data_hart.get(tracker, msg.hart)
            if snoop is not None and taker == msg.hart and key not in self.snp_claims:
                del self.snoop_index[key]
                self.snp_claims[key] = (snoop, msg)
                self.snp_data_hart[tracker] = msg.hart
                self.stray_data.taken(slice_index, msg)
                return
            if snoop is not None and taker != msg.hart:
                self.cover("SnpRespData", "second hart's data dropped")
            self.stray_data.drop_answer_data(slice_index, msg)
            return
        claim = self.snp_claims.pop(key, None)
        if claim is None:
            self.stray_data.drop_answer_data(slice_index, msg)
            return
        snoop, first = claim
        self.stray_data.taken(slice_index, msg)
        if (first.state, first.dirty, first.fwd) != (msg.state, msg.dirty, msg.fwd):
            self.error(f"SnpRespData beats disagree: {first} {msg}")
        self._on_answer(slice_index, first, Answer(first.state, first.fwd, first.dirty,
                                                   flits.join_beats(first.data, msg.data)), snoop)

    def _on_answer(self, slice_index, msg, answer, snoop=None):
        if snoop is None:
            snoop = self.snoop_index.pop((slice_index, msg.trk, msg.hart), None)
        if snoop is None and (self.stray_data.drop_answer(slice_index, msg) or self.regs.stray(slice_index, msg)):
            return
        if snoop is None:
            self.error(f"snoop answer {answer} from hart {msg.hart} naming tracker {msg.trk} matches no "
                       f"snoop of slice {slice_index}")
            return
        snoop.resp = answer
        snoop.answered = self.now()
        rec = self._rec(snoop.line)
        rec.pending_snoop[snoop.hart] -= 1
        self.stray_data.adopt(slice_index, snoop, answer)
        self._check_answer_form(snoop, answer)
        if snoop.owner is not None:
            snoop.owner.note(f"answer {answer} from hart {snoop.hart}")
            self._snoop_answered(snoop.owner, snoop)
        self.check_line(snoop.line)

    def _check_answer_form(self, snoop, answer):
        op = snoop.op
        bad = False
        if op == flits.SNP_INVALID:
            bad = answer.state != flits.RESP_I or answer.fwd or (answer.has_data and not answer.dirty)
        elif op == flits.SNP_MAKE_INVALID:
            bad = answer.state != flits.RESP_I or answer.has_data or answer.fwd
        elif op == flits.SNP_CLEAN:
            bad = answer.fwd or (answer.has_data and not answer.dirty)
        elif op == flits.SNP_UNIQUE_FWD:
            bad = answer.has_data or answer.state != flits.RESP_I
        elif op == flits.SNP_SHARED_FWD:
            bad = not ((not answer.has_data and answer.state == flits.RESP_I and not answer.fwd) or
                       (answer.has_data and answer.fwd and (answer.state == flits.RESP_S or answer.dirty)))
        if bad:
            self.error(f"{answer} is not an allowed answer to {snoop} for line {snoop.line:#x}")
        if answer.has_data:
            self.check_value(snoop.line, answer.data, f"{answer} from hart {snoop.hart}")

    def _snoop_answered(self, op, snoop):
        if snoop.resp.state == flits.RESP_I and not isinstance(op, Eviction):
            op.rec.sharers.discard(snoop.hart)
        if isinstance(op, Eviction):
            self._evict_answer(op, snoop)
        else:
            self._txn_answer(op, snoop)

    # Outputs of the slice
    def _on_rspo(self, slice_index, msg):
        state = self.slices[slice_index]
        if msg.op == flits.CREDIT_GRANT:
            if not self.quota_en:
                self.error(f"CreditGrant {msg} with quotas left out")
            # The refusal is decided at decode, so a grant may leave ahead of the RetryAck that it answers
            unanswered = sum(1 for txn in state.decode_queue if self._refusable_unanswered(txn, msg.hart)) + \
                sum(1 for txn in state.decoded if self._refusable_unanswered(txn, msg.hart))
            if state.owed[msg.hart] + unanswered - state.granted_owed[msg.hart] <= 0:
                self.error(f"CreditGrant to hart {msg.hart} at slice {slice_index}, which owes no ungranted "
                           f"refused request")
            else:
                if state.owed[msg.hart] - state.granted_owed[msg.hart] <= 0:
                    self.cover("CreditGrant", "ahead of its RetryAck")
                state.granted_owed[msg.hart] += 1
            state.grants.append({"hart": msg.hart, "part": self.hart_part[msg.hart], "seen": self.now(),
                                 "resend": None})
            while len(state.grants) > 512:
                state.grants.popleft()
            self.cover("CreditGrant")
            return
        txn = self.txns.get((slice_index, msg.hart, msg.txn))
        if txn is None or txn.status in (DONE, REFUSED):
            self.error(f"{msg} answers no outstanding request")
            return
        txn.note(f"got {msg}")
        if msg.op == flits.RETRY_ACK:
            self._retry(txn, msg)
            return
        if decode_only(txn):
            self._decode_answer(txn, msg)
            return
        if txn.op == flits.ATOMIC:
            self._atomic_response(txn, msg)
            return
        if txn.status in (QUEUED, PRESUMED_REFUSED):
            trk = msg.trk if (msg.op == flits.DATA_PULL or txn.op == flits.CLEAN_UNIQUE) else None
            self._activate(txn, trk)
        if msg.op == flits.DATA_PULL:
            self._data_pull(txn, msg)
        elif msg.op == flits.COMP:
            self._comp(txn, msg)
        else:
            self.error(f"undefined RSP out opcode in {msg}", txn)

    def _on_dato(self, slice_index, msg):
        if msg.op == flits.ATOMIC_DATA:
            self._atomic_data(slice_index, msg)
            return
        if msg.txn == 0:
            op = self.trk_ops.get((slice_index, msg.trk))
            if isinstance(op, Txn) and op.op == flits.STASH and op.offer_state in ("accepted", "data") and \
                    op.target == msg.hart and op.status != DONE:
                self._offer_data(op, msg)
                return
        txn = self.txns.get((slice_index, msg.hart, msg.txn))
        if txn is None or txn.status in (DONE, REFUSED):
            self.error(f"{msg} answers no outstanding request")
            return
        if txn.op not in READS:
            self.error(f"CompData for {txn.describe()}", txn)
            return
        if msg.trk not in REQUEST_TRACKERS:
            self.error(f"CompData names tracker {msg.trk}, which is not a request tracker", txn)
        if txn.status in (QUEUED, PRESUMED_REFUSED):
            self._activate(txn, msg.trk)
        if txn.trk is not None and msg.trk != txn.trk:
            self.error(f"CompData names tracker {msg.trk}, the request uses {txn.trk}", txn)
        if msg.beat in txn.data_beats:
            self.error(f"CompData beat {msg.beat} sent twice", txn)
            return
        txn.data_beats[msg.beat] = msg
        txn.note(f"got {msg}")
        if len(txn.data_beats) == 1:
            self._claim_read(txn)
        self._home_data(txn, msg)

    def _on_fwd(self, src, dst, msg):
        line = msg.line_hint
        rec = self._rec(line)
        txn = self.txns.get((rec.slice, dst, msg.txn))
        if txn is None or txn.line != line or txn.status in (DONE, REFUSED):
            self.error(f"hart {src} forwarded {msg} for line {line:#x} to no outstanding request")
            return
        snoop = txn.snoops.get(src)
        if snoop is None or snoop.op not in (flits.SNP_SHARED_FWD, flits.SNP_UNIQUE_FWD):
            self.error(f"hart {src} forwarded data without a forwarding snoop", txn)
            return
        txn.fwd_beats[msg.beat] = msg
        if len(txn.fwd_beats) == 2:
            value = flits.join_beats(txn.fwd_beats[0].data, txn.fwd_beats[1].data)
            grant = txn.fwd_beats[0].grant
            if snoop.op == flits.SNP_SHARED_FWD and grant != flits.GRANT_S:
                self.error(f"forwarded CompData for SnpSharedFwd has grant {grant}", txn)
            if snoop.op == flits.SNP_UNIQUE_FWD and grant not in (flits.GRANT_E, flits.GRANT_M):
                self.error(f"forwarded CompData for SnpUniqueFwd has grant {grant}", txn)
            self.check_value(line, value, f"data forwarded by hart {src}", txn)
            txn.note(f"forwarded data from hart {src}")

    # Activation: the request is now known to be served
    def _activate(self, txn, trk, via_read=False):
        rec = txn.rec
        quiet = trk is None and txn.op in CLEANS + (flits.EVICT_CLEAN, flits.WRITE_BACK)
        if txn.op != flits.CLEAN_SHARED:
            self.regs.claim_walk_cleans(rec, txn)
        moved = self._clear_ahead(rec, txn, quiet, trk)
        self._resolve_pending(rec, txn, trk)
        if txn.status == PRESUMED_REFUSED:
            self.error(f"{txn.describe()} was served after a later operation on its line acted", txn)
        txn.status = ACTIVE
        self._check_served_quota(txn)
        if trk is not None:
            self._bind(txn, trk)
        self._settle_writes(rec, txn)
        if via_read:
            self._before_read(rec, txn)
        txn.start_state = (rec.state, set(rec.sharers))
        txn.note(f"served in {fmt_state(rec.state, rec.sharers)}")
        self._plan(txn)
        if trk is not None and trk in rec.pending and self._after_arrival(txn, rec.pending[trk]):
            for snoop in self._pop_pending(rec, trk):
                self._add_snoop(txn, snoop)
        for evict in moved:
            self._redo_eviction(rec, evict)
        if txn.atomic:
            self._atomic_progress(txn)

    def _bind(self, op, trk):
        key = (op.slice, trk)
        if isinstance(op, Eviction):
            op.trk = trk
            return
        old = self.trk_ops.get(key)
        if old is not None and old is not op and old.status == ACTIVE and not old.inputs_done():
            self.error(f"tracker {trk} of slice {op.slice} is used by two requests at once: "
                       f"{old.describe()} and {op.describe()}", op)
        op.trk = trk
        self.trk_ops[key] = op
        # Snoops of this tracker on other lines were its victim's back-invalidation
        for rec in list(self.pending_by_trk.get(key, ())):
            if rec is not op.rec and trk in rec.pending and self._victim_group(op, rec.pending[trk]):
                self._pending_to_eviction(rec, trk, f"victim of tracker {trk}")

    @staticmethod
    def _invalidation_only(snoops):
        # Groups an eviction could send
        return all(snoop.op == flits.SNP_INVALID for snoop in snoops)

    @staticmethod
    def _victim_group(op, snoops):
        # A tracker is released after its last inbound message, so it may serve a new request before the
        # Comp of its clean leaves the slice. A victim is back-invalidated with SnpInvalid alone, after the
        # request that evicts it arrived, so any other group belongs to the earlier clean.
        if not HomeModel._invalidation_only(snoops):
            return False
        return not isinstance(op, Txn) or min(snoop.cycle for snoop in snoops) >= op.arrival

    def _resolve_pending(self, rec, txn, trk):
        """Give the waiting snoop groups of the line their owners

        A request seen first by its Comp may have been served well before,
        and a later operation may already have sent snoops. A group that began
        after the request's own snoops were answered belongs to a later
        operation. A request that would have snooped in the present state but
        sent no snoop was served after the evictions that are waiting.
        """
        own = None
        for pending_trk, snoops in rec.pending.items():
            if not self._after_arrival(txn, snoops):
                # Its tracker served an earlier operation on the line before this request arrived
                continue
            if (trk is not None and pending_trk == trk) or (trk is None and self._group_fits(txn, snoops)):
                own = pending_trk
                break
        boundary = None
        if trk is None:
            if own is not None:
                answered = [snoop.answered for snoop in rec.pending[own]]
                if None not in answered:
                    boundary = max(answered)
            elif self._would_write(rec, txn) and not self._would_snoop(rec, txn):
                # Its write was seen, so it was served before snoops that came later
                if rec.unmatched_writes:
                    boundary = rec.unmatched_writes[-1].seen
            elif not self._would_snoop(rec, txn) and not self._would_pull(rec, txn):
                boundary = -1
        for pending_trk in list(rec.pending):
            if pending_trk == own:
                continue
            snoops = rec.pending[pending_trk]
            if not self._invalidation_only(snoops):
                # Only back-invalidation is sent by an eviction; these belong to a later request
                continue
            first = min(snoop.cycle for snoop in snoops)
            before = first < txn.arrival
            if txn.op in (flits.EVICT_CLEAN, flits.WRITE_BACK) and \
                    any(snoop.hart == txn.hart for snoop in snoops):
                # After its own eviction the hart is no longer listed, so it is never snooped
                before = True
            if not before and boundary is not None and first > boundary:
                continue
            self._pending_to_eviction(rec, pending_trk, f"snoops of tracker {pending_trk}")
        if own is not None and trk is None:
            txn.deferred.extend(self._pop_pending(rec, own))

    @staticmethod
    def _after_arrival(txn, snoops):
        return min(snoop.cycle for snoop in snoops) >= txn.arrival

    @staticmethod
    def _would_snoop(rec, txn):
        if txn.op == flits.CLEAN_SHARED:
            return rec.state == E
        if txn.op in (flits.CLEAN_INVALID, flits.MAKE_INVALID):
            return bool(rec.sharers)
        return False

    @staticmethod
    def _would_write(rec, txn):
        return txn.op in (flits.CLEAN_SHARED, flits.CLEAN_INVALID) and rec.state in (O, M)

    @staticmethod
    def _would_pull(rec, txn):
        return txn.op == flits.WRITE_BACK and rec.state == E and txn.hart in rec.sharers

    def _claim_group(self, rec, txn):
        """Serve a clean whose snoops or write were seen, though its Comp was not"""
        for trk, snoops in rec.pending.items():
            if self._group_fits(txn, snoops):
                txn.status = ACTIVE
                txn.start_state = (rec.state, set(rec.sharers))
                txn.note(f"served in {fmt_state(rec.state, rec.sharers)}, seen by its snoops")
                txn.deferred = self._pop_pending(rec, trk)
                self._plan(txn)
                return True
        if txn.op in (flits.CLEAN_SHARED, flits.CLEAN_INVALID) and rec.unmatched_writes and rec.state in (O, M):
            txn.status = ACTIVE
            txn.start_state = (rec.state, set(rec.sharers))
            txn.note(f"served in {fmt_state(rec.state, rec.sharers)}, seen by its write")
            self._plan(txn)
            return True
        return False

    @staticmethod
    def _group_fits(txn, snoops):
        # Cleans name no tracker in their Comp, so their own snoops are known by their kind
        kinds = {snoop.op for snoop in snoops}
        if txn.op == flits.CLEAN_SHARED:
            return kinds <= {flits.SNP_CLEAN}
        if txn.op == flits.MAKE_INVALID:
            return kinds <= {flits.SNP_MAKE_INVALID}
        if txn.op == flits.CLEAN_INVALID:
            return kinds <= {flits.SNP_INVALID}
        return False

    def _pending_to_eviction(self, rec, trk, cause):
        snoops = self._pop_pending(rec, trk)
        evict = next((op for op in rec.ops if isinstance(op, Eviction) and op.status == ACTIVE
                      and op.trk is None), None)
        if evict is None:
            evict = self._eviction(rec, cause)
        self._bind(evict, trk)
        for snoop in snoops:
            self._add_snoop(evict, snoop)
        return evict

    def _before_read(self, rec, txn):
        # The read missed, so a resident line without copies was evicted silently
        if rec.state == S and not rec.sharers:
            rec.state = I
            self.cover("eviction", "S{} seen by a later miss")
        elif rec.state == M and not rec.sharers:
            self._eviction(rec, "M{} victim seen by a later miss")
        elif rec.state != I:
            self.error(f"AXI read of line {rec.line:#x} in {fmt_state(rec.state, rec.sharers)}", txn)

    # Plans
    def _plan(self, txn):
        rec = txn.rec
        state, sharers = rec.state, set(rec.sharers)
        R = txn.hart
        listed = R in sharers
        op = txn.op
        txn.expect = {}
        rec.last_stash = txn if op == flits.STASH and self.stash_en else None
        rec.last_atomic = None
        self.cover(OP[op], self._state_class(state, sharers, R))

        if op == flits.CLEAN_UNIQUE and not listed:
            txn.branch = "as ReadUnique"
            op = flits.RD_UNIQUE
        if op in READS:
            txn.need_ack = True

        if op == flits.RD_SHARED:
            if listed:
                self.warn(f"ReadShared from a listed hart: {txn.describe()}")
            if state == I:
                self._grant(txn, {flits.GRANT_E}, E, {R}, "miss")
            elif state == S and not sharers:
                self._grant(txn, {flits.GRANT_E}, E, {R}, "hit")
            elif state == S:
                self._grant(txn, {flits.GRANT_S}, S, sharers | {R}, "hit")
            elif state == E:
                owner = next(iter(sharers))
                txn.exp_snoops = {owner: (flits.SNP_SHARED_FWD, R, txn.txn)}
                txn.branch = "forward"
                rec.pending_grant.add(R)
            elif state == O:
                self._grant(txn, {flits.GRANT_S}, O, sharers | {R}, "hit")
            elif state == M:
                self._grant(txn, {flits.GRANT_S}, O, {R}, "hit", evictable=({flits.GRANT_E}, E, {R}))
        elif op == flits.RD_UNIQUE:
            others = sharers - {R}
            if state == I:
                self._grant(txn, {flits.GRANT_E}, E, {R}, "miss")
            elif state == S and not sharers:
                self._grant(txn, {flits.GRANT_E}, E, {R}, "hit")
            elif state == S:
                txn.exp_snoops = {h: (flits.SNP_INVALID, 0, 0) for h in others}
                self._grant(txn, {flits.GRANT_E}, E, {R}, "hit", after_snoops=True)
            elif state == E and R not in sharers:
                owner = next(iter(sharers))
                txn.exp_snoops = {owner: (flits.SNP_UNIQUE_FWD, R, txn.txn)}
                txn.branch = "forward"
                rec.pending_grant.add(R)
            elif state == E:
                self.warn(f"ReadUnique from the owner of an E line: {txn.describe()}")
                self._grant(txn, {flits.GRANT_E, flits.GRANT_M}, E, {R}, "owner")
            elif state == O:
                txn.exp_snoops = {h: (flits.SNP_INVALID, 0, 0) for h in others}
                self._grant(txn, {flits.GRANT_M}, E, {R}, "hit", after_snoops=True)
            elif state == M:
                self._grant(txn, {flits.GRANT_M}, E, {R}, "hit", evictable=({flits.GRANT_E}, E, {R}))
        elif op == flits.CLEAN_UNIQUE:
            others = sharers - {R}
            txn.exp_snoops = {h: (flits.SNP_INVALID, 0, 0) for h in others}
            if state == S:
                txn.expect["comp"] = (flits.GRANT_E, 0)
            elif state == O:
                txn.expect["comp"] = (flits.GRANT_M, 0)
            elif state == E:
                txn.expect["comp"] = (flits.GRANT_E, 0)
            else:
                self.error(f"CleanUnique from a listed hart in {fmt_state(state, sharers)}", txn)
            txn.branch = "upgrade"
            rec.state, rec.sharers = E, {R}
            rec.pending_grant.add(R)
        elif op == flits.WRITE_BACK:
            txn.expect["comp"] = (flits.GRANT_NONE, 0)
            if listed and state == E:
                txn.expect["pull"] = True
                txn.branch = "pull"
            else:
                if listed:
                    self._evict_clean_update(rec, R)
                    txn.branch = "as EvictClean"
                else:
                    txn.branch = "stale"
                txn.status = HELD
        elif op == flits.EVICT_CLEAN:
            if listed:
                self._evict_clean_update(rec, R)
                txn.branch = "listed"
            else:
                txn.branch = "stale"
            txn.expect["comp"] = (flits.GRANT_NONE, 0)
            txn.status = HELD
        elif op in CLEANS:
            self._plan_clean(txn, op, state, sharers)
        elif op == flits.ATOMIC:
            # Invalidate every holder, the requester included
            txn.exp_snoops = {h: (flits.SNP_INVALID, 0, 0) for h in sharers}
            txn.expect["atomic"] = True
            txn.branch = "miss" if state == I else "hit"
            if state == S and not sharers:
                txn.maybe_dropped = True
            rec.state, rec.sharers = M, set()
        elif op == flits.STASH:
            if not self.stash_en:
                txn.expect["comp"] = (flits.GRANT_NONE, 1)
                txn.status = HELD
                txn.branch = "disabled"
            else:
                txn.exp_snoops = {h: (flits.SNP_MAKE_INVALID, 0, 0) for h in sharers}
                txn.expect["pull"] = True
                txn.offer_state = "writing"
                txn.prior = self.value_of(txn.line)
                txn.branch = "stash"
        self.cover(OP[txn.op], self._state_class(state, sharers, R), txn.branch)
        for snoop in txn.deferred:
            self._add_snoop(txn, snoop)
        txn.deferred = []
        self.check_line(txn.line)

    @staticmethod
    def _state_class(state, sharers, R):
        if state in (I, M):
            return state
        if state == S and not sharers:
            return "S{}"
        if state == E:
            return "E{R}" if R in sharers else "E{B}"
        return f"{state}{{X}}" + (" with R" if R in sharers else "")

    def _grant(self, txn, grants, new_state, new_sharers, branch, after_snoops=False, evictable=None):
        rec = txn.rec
        if branch == "miss":
            self._place(txn, txn.ways)
        elif rec.state == S and not rec.sharers:
            # A clean line without holders may have been dropped silently, which its AXI read will show
            txn.maybe_dropped = True
        txn.expect["compdata"] = (grants, after_snoops)
        txn.expect["evictable"] = evictable
        txn.branch = txn.branch + ", " + branch if txn.branch else branch
        rec.state = new_state
        rec.sharers = set(new_sharers)
        rec.pending_grant.add(txn.hart)

    @staticmethod
    def _evict_clean_update(rec, hart):
        if rec.state == E:
            rec.state, rec.sharers = S, set()
        elif rec.state == S:
            rec.sharers.discard(hart)
        elif rec.state == O:
            rec.sharers.discard(hart)
            if not rec.sharers:
                rec.state = M

    def _plan_clean(self, txn, op, state, sharers):
        rec = txn.rec
        txn.expect["comp"] = (flits.GRANT_NONE, 0)
        dirty_slice = state in (O, M)
        if op == flits.CLEAN_SHARED:
            if state == E:
                owner = next(iter(sharers))
                txn.exp_snoops = {owner: (flits.SNP_CLEAN, 0, 0)}
                rec.state, rec.sharers = S, {owner}
            elif dirty_slice:
                self._expect_write(rec, txn)
                rec.state = S
            txn.branch = "clean"
        elif op == flits.CLEAN_INVALID:
            txn.exp_snoops = {h: (flits.SNP_INVALID, 0, 0) for h in sharers}
            if dirty_slice:
                self._expect_write(rec, txn)
            rec.state, rec.sharers = I, set()
            txn.branch = "flush"
        else:
            txn.exp_snoops = {h: (flits.SNP_MAKE_INVALID, 0, 0) for h in sharers}
            rec.state, rec.sharers = I, set()
            txn.branch = "discard"
            if not txn.exp_snoops:
                self._discard(txn)
        if not txn.exp_snoops:
            txn.status = HELD

    def _expect_write(self, rec, op):
        rec.writes.append([self.value_of(rec.line), op, None])
        self._match_unmatched(rec)

    # Responses
    def _home_data(self, txn, msg):
        expect = txn.expect.get("compdata") or txn.expect.get("fallback")
        if expect is None:
            self.error(f"CompData from the slice where none was expected ({txn.branch})", txn)
            return
        grants, after_snoops = expect
        if after_snoops and not txn.snoops_answered():
            self.error("CompData sent before every snoop was answered", txn)
        if msg.err and msg.grant == flits.GRANT_NONE and self.regs.read_error(txn, msg) == "fenced":
            # A read refused for a fenced way carries no grant
            grants = {flits.GRANT_NONE}
        if msg.grant not in grants:
            evictable = txn.expect.get("evictable")
            if evictable and msg.grant in evictable[0] and len(txn.data_beats) == 1:
                self._silent_eviction_before(txn, evictable)
                txn.expect["compdata"] = (evictable[0], after_snoops)
            else:
                self.error(f"CompData grant {flits.GRANT_NAMES.get(msg.grant)}, expected "
                           f"{'/'.join(flits.GRANT_NAMES[g] for g in sorted(grants))} ({txn.branch} in "
                           f"{fmt_state(*txn.start_state)})", txn)
        failure = self.read_errors.get((txn.slice, msg.trk))
        failed_from = failure[0] if failure is not None and failure[1] == txn.line else None
        if failed_from is not None:
            # An AXI read error sets the flag from the first failed beat on
            if msg.beat >= failed_from and not msg.err:
                self.error(f"CompData beat {msg.beat} without the error flag after an AXI read error", txn)
            txn.read_failed = True
        elif msg.err:
            mode = self.regs.read_error(txn, msg)
            if mode is None:
                self.error("CompData with the error flag where no error was expected", txn)
            else:
                if len(txn.data_beats) == 2 and not txn.read_failed and mode != "data error":
                    self.error("CompData error flag on the second beat only", txn)
                txn.read_failed = True
                txn.err_mode = mode
        elif txn.err_mode is not None:
            self.error("CompData error flag on the first beat only", txn)
        elif len(txn.data_beats) == 1 and self.regs.read_must_fail(txn):
            self.error("CompData without the error flag for a line in the poisoned-line table", txn)
        if len(txn.data_beats) < 2:
            return
        beat0, beat1 = txn.data_beats[0], txn.data_beats[1]
        if beat0.grant != beat1.grant:
            self.error("CompData beats disagree on the grant", txn)
        if txn.read_failed:
            # The line is not installed and the requester is not listed
            self.read_errors.pop((txn.slice, msg.trk), None)
            if "miss" in (txn.branch or ""):
                self.placement.not_installed(txn.line)
            if txn.err_mode == "fenced":
                txn.rec.state, txn.rec.sharers = txn.start_state[0], set(txn.start_state[1])
            elif txn.err_mode == "data error":
                self._read_data_error(txn, beat0.grant)
            else:
                txn.rec.state, txn.rec.sharers = I, set()
            self.cover("CompData", "read error")
        else:
            self.check_value(txn.line, flits.join_beats(beat0.data, beat1.data), "CompData", txn)
            # A hit grant, or a clean line read with no AXI read, shows that the line was in the slice
            start = txn.start_state[0] if txn.start_state else I
            if "miss" not in (txn.branch or "") and start != I and not txn.undecided and \
                    (beat0.grant != flits.GRANT_E or (start == S and not txn.own_read and
                                                      not self.buffered(txn.line))):
                txn.proves = True
        self.checked["compdata"] += 1
        self._try_finish(txn)

    def _read_data_error(self, txn, grant):
        """The requester of a read that found a double-bit error in the slice copy installs nothing

        It leaves the line before the next request of the line is served. After grant E the slice
        copy equals memory and the line goes, after grant M the line stays M{} with the damaged
        copy, and after grant S only the requester leaves, an O line without sharers becoming M{}.
        """
        rec = txn.rec
        if grant == flits.GRANT_E:
            rec.state, rec.sharers = I, set()
            self.placement.not_installed(txn.line)
        elif grant == flits.GRANT_M:
            rec.state, rec.sharers = M, set()
        else:
            rec.sharers = set(rec.sharers) - {txn.hart}
            if rec.state == O and not rec.sharers:
                rec.state = M
        if rec.state in (O, M):
            # The damaged copy stays dirty, so the slice writes it to memory as read and poisons it
            self.dirty_damage[txn.line] = self.copy_damage.get(txn.line)
        txn.note(f"data error, line left {fmt_state(rec.state, rec.sharers)}")
        self.cover("CompData", f"data error, grant {flits.GRANT_NAMES.get(grant)}")

    def damage_copy(self, line, values):
        """The test put a double-bit error into the slice copy of the line, which may now hold one of values"""
        self.regs.data_ue.add(line)
        self.copy_damage[line] = list(values)

    def buffered(self, line):
        """The line's data may still be in a writeback buffer entry, which a miss can be filled from"""
        return line in self.slices[self.amap.slice_of(line)].buffer.values()

    def _claim_read(self, txn):
        """Match the AXI reads of the line since the last CompData to this read

        Reads of one line are served in order and the slice has one AXI
        transaction per line outstanding, so a read issued after this request
        arrived and not yet matched is its own. A miss of a clean line without
        holders shows an AXI read unless the line may still be in a writeback
        buffer entry, which the slice fills from even after the write's
        response.
        """
        rec = txn.rec
        fresh = rec.read_cycles[rec.reads_claimed:]
        rec.reads_claimed = len(rec.read_cycles)
        own = any(cycle >= txn.arrival for cycle in fresh)
        txn.own_read = own
        if not txn.maybe_dropped:
            return
        txn.maybe_dropped = False
        if own:
            if not self.silent_drops:
                self.error(f"AXI read of line {txn.line:#x}, which the slice holds clean and no fill could have "
                           f"evicted", txn)
            txn.branch = txn.branch.replace("hit", "miss after a silent drop")
            self._place(txn, txn.ways)
            txn.note("its AXI read shows that the clean line had been dropped")
            self.cover("eviction", "S{} seen by a later miss")
        elif self.buffered(txn.line) and self.silent_drops:
            # A hit in place, or a miss filled from the writeback buffer: the ports do not tell
            txn.undecided = True
            txn.branch = txn.branch.replace("hit", "hit or buffer fill")
            self._place(txn, txn.ways, add=True)
            txn.note("no AXI read, and the line may be in the writeback buffer, so hit or miss is not known")
            self.cover("S{} read", "hit or buffer fill")
        else:
            self.cover("S{} read", "hit shown by no AXI read")

    def _silent_eviction_before(self, txn, evictable):
        # An M{} line may have been evicted, with its write, before this read was served
        rec = txn.rec
        rec.last_stash = None
        txn.branch = "miss after eviction of M{}"
        evict = Eviction(self, rec, "M{} victim seen as a miss")
        evict.start_state = (M, set())
        evict.status = HELD
        rec.writes.append([self.value_of(rec.line), evict, None])
        self._match_unmatched(rec)
        self.cover("eviction", "M{} seen by a later miss")
        _, new_state, new_sharers = evictable
        rec.state, rec.sharers = new_state, set(new_sharers)
        self._place(txn, txn.ways)

    def _comp(self, txn, msg):
        expect = txn.expect.get("comp")
        if expect is None:
            self.error(f"Comp where none was expected ({txn.branch})", txn)
            return
        if txn.got_comp:
            self.error("second Comp", txn)
        txn.comp_seen = self.now()
        grant, err = expect
        if txn.op == flits.CLEAN_UNIQUE:
            if msg.grant != grant:
                self.error(f"Comp grant {flits.GRANT_NAMES.get(msg.grant)}, expected "
                           f"{flits.GRANT_NAMES[grant]}", txn)
            if not txn.snoops_answered():
                self.error("Comp for CleanUnique sent before every snoop was answered", txn)
            txn.proves = True
            if txn.trk is None:
                self._bind(txn, msg.trk)
        elif msg.grant != flits.GRANT_NONE:
            self.error(f"Comp for {txn.name} with grant {flits.GRANT_NAMES.get(msg.grant)}", txn)
        if txn.op == flits.WRITE_BACK and txn.branch == "pull" and len(txn.wdata) < 2:
            self.error("Comp for WriteBack sent before its WriteData arrived", txn)
        if txn.op in CLEANS:
            rec = txn.rec
            if not txn.snoops_answered():
                self.error(f"Comp for {txn.name} sent before every snoop was answered", txn)
            if rec.open_writes or any(entry[2] is None or not entry[2].done for entry in rec.writes):
                self.error(f"Comp for {txn.name} sent while a write of the line has no response", txn)
            err = self.regs.clean_write_error(txn, msg.err)
        if txn.op == flits.STASH and self.stash_en:
            if txn.offer_state != "written":
                self.error("Comp for Stash sent before the line was written and every snoop answered", txn)
            else:
                txn.offer_state = "comp"
                txn.comp_cycle = self.now()
        err = self.regs.comp_error(txn, err, msg.err)
        if msg.err != err:
            self.error(f"Comp error flag {msg.err}, expected {err}", txn)
        self.checked["comp"] += 1
        txn.got_comp = True
        self._try_finish(txn)

    def _data_pull(self, txn, msg):
        if not txn.expect.get("pull"):
            self.error(f"DataPull where none was expected ({txn.branch})", txn)
            return
        if txn.got_pull:
            self.error("second DataPull", txn)
        trackers = EVICTION_TRACKERS if txn.op in EVICTIONS else REQUEST_TRACKERS
        if msg.trk not in trackers:
            self.error(f"DataPull names tracker {msg.trk}, outside {trackers.start} to {trackers.stop - 1} for "
                       f"{txn.name}", txn)
        txn.got_pull = True
        if txn.trk is None:
            self._bind(txn, msg.trk)

    def _write_data(self, txn, value):
        txn.note("WriteData received")
        if txn.op == flits.WRITE_BACK:
            self.check_value(txn.line, value, "WriteData of a WriteBack", txn)
            self._set_line(txn, M, set())
            txn.status = HELD
            self._try_finish(txn)
        elif txn.op == flits.STASH:
            txn.value = value
            self._stash_progress(txn)

    # Atomics
    def _atomic_response(self, txn, msg):
        if msg.op != flits.DATA_PULL:
            self.error(f"{msg} for a valid Atomic, which is answered with AtomicData", txn)
            return
        if txn.got_pull:
            self.error("second DataPull for one Atomic", txn)
            return
        if msg.trk not in REQUEST_TRACKERS:
            self.error(f"DataPull names tracker {msg.trk}, which is not a request tracker", txn)
        if txn.status == PRESUMED_REFUSED:
            self.error(f"{txn.describe()} got its DataPull after a later operation on its line acted", txn)
            txn.status = QUEUED
        txn.got_pull = True
        txn.pull_at = self.now()
        self._check_served_quota(txn)
        self._bind(txn, msg.trk)
        rec = txn.rec
        if any(op is not txn and op.status in (ACTIVE, HELD) and not op.inputs_done() for op in rec.ops):
            self.cover("Atomic", "DataPull while the line is held")

        # Start the Atomic whose snoops came ahead of its DataPull
        pending = rec.pending.get(msg.trk)
        if txn.status == QUEUED and pending and self._after_arrival(txn, pending):
            self._activate(txn, msg.trk)

    def _atomic_operand(self, txn, msg):
        if txn.operand is not None:
            self.error("second WriteData for one Atomic", txn)
            return
        txn.operand = model_amo.operand_of(msg.data, txn.amo_size)
        txn.operand_at = self.now()
        txn.note(f"operand {txn.operand:#x} received")
        self._atomic_progress(txn)
        self._try_finish(txn)

    def _atomic_progress(self, txn, seen=None):
        """Decide the outcome once the Atomic is served, its operand is in and every snoop is answered"""
        if txn.amo_result is not None or txn.operand is None or txn.status not in (ACTIVE, HELD):
            return
        if not txn.snoops_answered():
            return
        self._claim_read(txn)
        if txn.start_state[0] == M and txn.own_read:
            self._atomic_evicted_before(txn)
        required, allowed = self._atomic_errors(txn)
        err = required
        if err is None and allowed is not None:
            # Take the flag of the AtomicData when it is already seen, else decide again when it comes
            if seen is not None:
                err = allowed if seen.err else None
            else:
                txn.amo_flexible = allowed
        self._atomic_apply(txn, err)
        self._atomic_cover_late(txn)
        self._try_finish(txn)

    def _atomic_errors(self, txn):
        """Error that the Atomic must report, and one that it may report"""
        regs = self.regs
        start = txn.start_state[0]
        failure = self.read_errors.get((txn.slice, txn.trk))
        if failure is not None and failure[1] == txn.line:
            self.read_errors.pop((txn.slice, txn.trk))
            return "AXI read error", None
        if start == I and not txn.own_read and regs.in_fenced_set(txn):
            return "fenced miss", None
        if regs.filled(txn) and regs.poisoned_during(txn):
            if regs.read_must_fail(txn):
                return "poisoned fill", None
            return None, "poisoned fill"
        # The Atomic reads its beat from the array also after its own fill, so a damaged fill shows too
        if txn.line in regs.data_ue and model_amo.beat(txn.amo_offset) in regs.ue_beats.get(txn.line, (0, 1)):
            return "data error", None
        return None, None

    def _atomic_apply(self, txn, err):
        rec = txn.rec
        start, holders = txn.start_state
        txn.amo_error = err
        if err is None:
            prior = self.value_of(txn.line)
            txn.amo_prior = prior
            if prior is UNKNOWN:
                txn.amo_result = (0, None)
                self.changed_unknown.add(txn.line)
            else:
                old, new = model_amo.apply(prior, txn.amo_op, txn.amo_size, txn.amo_offset, txn.operand)
                self.latest[txn.line] = new
                txn.amo_result = (0, old)
                txn.note(f"old value {old:#018x}, line written")
            self._set_line(txn, M, set())
            if "miss" in txn.branch:
                self._place(txn, txn.ways)
            elif start == M and not txn.own_read:
                rec.last_atomic = txn
        else:
            txn.amo_result = (1, 0)
            txn.read_failed = True
            if err == "fenced miss":
                rec.state, rec.sharers = start, set(holders)
            elif err == "data error":
                # Dropped from I or S, kept M{} from E, O or M. The slice does not record whether an E owner got
                # E or M, so E counts as dirty whatever it answered.
                dirty = start in (E, O, M)
                rec.state, rec.sharers = (M if dirty else I), set()
                if not dirty:
                    self.placement.not_installed(txn.line)
                err = f"data error, {'dirty' if dirty else 'clean'} line"
            else:
                rec.state, rec.sharers = I, set()
                self.placement.not_installed(txn.line)
            txn.note(f"no write: {err}")
            self.cover("Atomic error", err)
        self.check_line(txn.line)

    def _atomic_redo(self, txn, err):
        """Take an error the Atomic was allowed, once its AtomicData shows it, while nothing has followed"""
        rec = txn.rec
        later = rec.ops[rec.ops.index(txn) + 1:] if txn in rec.ops else []
        if any(op.status not in (QUEUED, PRESUMED_REFUSED) for op in later):
            return
        if txn.amo_prior is not None:
            self.latest[txn.line] = txn.amo_prior
        if rec.last_atomic is txn:
            rec.last_atomic = None
        self._atomic_apply(txn, err)

    def _atomic_evicted_before(self, txn):
        # Its AXI read shows that the M{} line was evicted, with its write, before the Atomic was served
        rec = txn.rec
        evict = Eviction(self, rec, "M{} victim seen by the AXI read of an Atomic")
        evict.start_state = (M, set())
        evict.status = HELD
        rec.writes.append([self.value_of(rec.line), evict, None])
        self._match_unmatched(rec)
        txn.branch = "miss after eviction of M{}"
        self.cover("eviction", "M{} seen by the AXI read of an Atomic")

    def _atomic_after_eviction(self, rec, write):
        """Take a write of the value from before an Atomic that found M{} as the eviction ahead of it

        The eviction was chosen before the Atomic was served, and the Atomic was filled from the
        writeback buffer with no AXI read, so only the late write shows that it missed. Reads of the
        line still check the value that the Atomic left.
        """
        txn = rec.last_atomic
        if txn is None:
            return

        # The line has one AXI transaction at a time, so only the first write after the Atomic can be that one
        rec.last_atomic = None
        if txn.amo_prior is None or txn.amo_prior is UNKNOWN or write.value != txn.amo_prior:
            return
        if write.value == self.latest.get(rec.line) or self._line_busy(rec):
            return
        evict = Eviction(self, rec, "M{} victim chosen before an Atomic, seen by its late write")
        evict.start_state = (M, set())
        evict.status = HELD
        position = next((index for index, entry in enumerate(rec.writes) if entry[2] is None), len(rec.writes))
        rec.writes.insert(position, [write.value, evict, None])
        txn.branch = "miss from the writeback buffer after eviction of M{}"
        txn.note("its line was evicted before it was served, as a late write shows")
        self._place(txn, txn.ways)
        if txn.status == DONE:
            self.regs.recount_miss(txn)
        self.cover("eviction", "M{} chosen before an Atomic, seen by its late write")

    def _atomic_cover_late(self, txn):
        ready = [snoop.answered for snoop in txn.snoops.values() if snoop.answered is not None]
        fill_done = txn.rec.fill_done if txn.own_read else None
        if fill_done is not None:
            ready.append(fill_done)
        if ready and txn.operand_at > max(ready):
            self.cover("Atomic", "operand later than the line")
        if txn.amo_error == "AXI read error" and fill_done is not None and txn.operand_at > fill_done:
            self.cover("Atomic", "operand later than a failed fill")

    def _atomic_data(self, slice_index, msg):
        txn = self.txns.get((slice_index, msg.hart, msg.txn))
        if txn is None or txn.status in (DONE, REFUSED):
            self.error(f"{msg} answers no outstanding request")
            return
        if not txn.atomic:
            self.error(f"AtomicData for {txn.describe()}", txn)
            return
        txn.note(f"got {msg}")
        if txn.atomic_seen is not None:
            self.error("second AtomicData", txn)
            return
        if not txn.got_pull:
            self.error("AtomicData before the DataPull of its Atomic", txn)
        elif msg.trk != txn.trk:
            self.error(f"AtomicData names tracker {msg.trk}, the DataPull named {txn.trk}", txn)
        if txn.operand is None:
            self.error("AtomicData before the operand arrived", txn)
        if txn.status in (QUEUED, PRESUMED_REFUSED):
            self._activate(txn, txn.trk if txn.trk is not None else msg.trk)
        if not txn.snoops_answered():
            self.error(f"AtomicData before every snoop was answered ({self._exp_text(txn)} expected)", txn)
        txn.atomic_seen = msg
        if txn.amo_result is None:
            self._atomic_progress(txn, seen=msg)
        elif txn.amo_flexible and msg.err and txn.amo_error is None:
            self._atomic_redo(txn, txn.amo_flexible)
        if txn.amo_result is not None:
            self._atomic_check(txn, msg)
        self._try_finish(txn)

    def _atomic_check(self, txn, msg):
        problems = []
        beat = model_amo.beat(txn.amo_offset)
        if msg.beat != beat:
            problems.append(f"beat {msg.beat}, expected {beat}")
        if msg.grant != flits.GRANT_NONE:
            problems.append(f"grant {flits.GRANT_NAMES.get(msg.grant, msg.grant)}, expected none")
        if msg.data >> model_amo.OLD_BITS:
            problems.append("data bits 255:64 are not zero")
        err, old = txn.amo_result
        seen_old = msg.data & model_amo.OLD_MASK
        if msg.err != err:
            reason = f" ({txn.amo_error})" if txn.amo_error else ""
            problems.append(f"error flag {msg.err}, expected {err}{reason}")
        elif old is not None and seen_old != old:
            problems.append(f"old value {seen_old:#018x}, expected {old:#018x}")
        if problems:
            self.error("AtomicData " + ", ".join(problems), txn)
        self.checked["atomic"] += 1
        if not err:
            self.cover("Atomic op", model_amo.op_name(txn.amo_op), f"{model_amo.size_bytes(txn.amo_size)} bytes")
        if txn.hart in txn.exp_snoops:
            self.cover("Atomic", "requester snooped")

    def _on_ack(self, slice_index, msg):
        op = self.trk_ops.get((slice_index, msg.trk))
        if self._unawaited_answer(slice_index, msg, op):
            return
        if not isinstance(op, Txn) or op.status == DONE:
            if not self.regs.stray(slice_index, msg):
                self.error(f"CompAck {msg} names no transaction waiting for it")
            return
        if op.op == flits.STASH:
            if op.offer_state != "data" or msg.hart != op.target or op.acked:
                self.error(f"CompAck {msg} does not follow the stash data", op)
                return
            op.acked = True
            self._try_finish(op)
            return
        if not op.need_ack or msg.hart != op.hart:
            self.error(f"CompAck {msg} for a transaction that needs none", op)
            return
        if op.acked:
            self.error("second CompAck", op)
        op.acked = True
        op.note("CompAck")
        self._try_finish(op)

    @staticmethod
    def _awaited(op, msg):
        """True when the tracker's operation waits for this CompAck, StashAccept or StashDecline from this hart"""
        if not isinstance(op, Txn) or op.status == DONE:
            return False
        if msg.op != flits.COMP_ACK:
            return op.op == flits.STASH and op.offer_state == "offered" and msg.hart == op.target
        if op.op == flits.STASH:
            return op.offer_state == "data" and msg.hart == op.target and not op.acked
        return op.need_ack and msg.hart == op.hart and not op.acked

    def _unawaited_answer(self, slice_index, msg, op):
        # The slice drops an answer from a hart that its tracker did not ask, so the tracker keeps waiting.
        # Only answers that the test sent on purpose are let through; any other is a fault of the harts.
        if self._awaited(op, msg) or not self.regs.stray(slice_index, msg):
            return False
        name = flits.OP_NAMES[RSPI][msg.op]
        self.cover("unawaited answer", name, "tracker busy" if isinstance(op, Txn) and op.status != DONE
                   else "tracker idle")
        if isinstance(op, Txn):
            op.note(f"dropped {name} from hart {msg.hart}")
        return True

    # Snoop answers of a request
    def _txn_answer(self, txn, snoop):
        rec = txn.rec
        answer = snoop.resp
        if snoop.op in (flits.SNP_SHARED_FWD, flits.SNP_UNIQUE_FWD):
            txn.proves = True
        if snoop.op == flits.SNP_SHARED_FWD:
            if answer.fwd:
                if answer.state == flits.RESP_S:
                    self._set_line(txn, O, {txn.hart, snoop.hart})
                    txn.branch = "forwarded, owner keeps S"
                else:
                    self._set_line(txn, O, {txn.hart})
                    txn.branch = "forwarded from the writeback buffer"
            else:
                self._set_line(txn, E, {txn.hart})
                txn.branch = "owner had no copy"
                txn.expect["fallback"] = ({flits.GRANT_E}, True)
            self.cover("SnpSharedFwd", txn.branch)
        elif snoop.op == flits.SNP_UNIQUE_FWD:
            self._set_line(txn, E, {txn.hart})
            if answer.fwd:
                txn.branch = "forwarded"
            else:
                txn.branch = "owner had no copy"
                txn.expect["fallback"] = ({flits.GRANT_E}, True)
            self.cover("SnpUniqueFwd", txn.branch)
        elif txn.op == flits.CLEAN_SHARED:
            if answer.has_data and answer.dirty:
                self._expect_write(rec, txn)
            if answer.state == flits.RESP_I:
                self._set_line(txn, S, set())
            self.cover("CleanShared on E{B}", repr(answer))
        elif txn.op == flits.CLEAN_INVALID:
            if answer.has_data and answer.dirty:
                self._expect_write(rec, txn)
            self.cover("CleanInvalid snoop", repr(answer))
        elif txn.op == flits.ATOMIC:
            if answer.has_data and answer.dirty:
                txn.deposit = True
            self.cover("Atomic snoop", repr(answer))
        elif answer.has_data:
            self.cover(SNP_NAME[snoop.op], "answered with data", txn.name)
        if txn.snoops_answered():
            self._snoops_done(txn)

    def _set_line(self, txn, state, sharers):
        """Home state that a transaction leaves after its decision"""
        if self.regs.holds_lost_line(txn):
            # The way was fenced or emptied while the transaction held it, so the slice leaves it invalid
            txn.rec.state, txn.rec.sharers = I, set()
            txn.note(f"{fmt_state(state, sharers)} not written, the line's way was damaged")
            self.cover("damaged way", "holder's change dropped", txn.name)
            return
        txn.rec.state, txn.rec.sharers = state, set(sharers)

    def _snoops_done(self, txn):
        txn.note("every snoop answered")
        if txn.op == flits.MAKE_INVALID:
            self._discard(txn)
        if txn.op == flits.STASH:
            self._stash_progress(txn)
            return
        if txn.op in CLEANS:
            txn.status = HELD
        if txn.atomic:
            self._atomic_progress(txn)
        self._try_finish(txn)

    def _discard(self, txn):
        # The dirty data is dropped, so the line now reads as memory after its writes
        rec = txn.rec
        self.dirty_damage.pop(txn.line, None)
        if self.latest.get(txn.line) is UNKNOWN and rec.last_write is None:
            return
        if rec.last_write is not None:
            self.latest[txn.line] = rec.last_write
        elif rec.mem is not None:
            self.latest[txn.line] = rec.mem
        else:
            self.latest[txn.line] = self.initial(txn.line)

    # Stash
    def _stash_progress(self, txn):
        if txn.offer_state != "writing" or txn.value is None or not txn.snoops_answered():
            return
        self.latest[txn.line] = txn.value
        self.dirty_damage.pop(txn.line, None)
        self._set_line(txn, M, set())
        self._place(txn, txn.ways)
        txn.expect["comp"] = (flits.GRANT_NONE, 0)
        txn.offer_state = "written"
        txn.note("stash written")
        self.check_line(txn.line)

    def _stash_offer(self, txn, msg):
        if txn.offer_state in ("offered", "accepted", "data", "declined"):
            self.error("second StashOffer of one stash", txn)
        elif txn.offer_state != "comp":
            self.error(f"StashOffer before the Comp of the stash ({txn.offer_state})", txn)
        elif txn.comp_cycle == self.now():
            self.error("StashOffer in the cycle of the stash's Comp, not after it", txn)
        if msg.hart != txn.target:
            self.error(f"StashOffer to hart {msg.hart}, the target is {txn.target}", txn)
        txn.offer_state = "offered"
        txn.note("offered")

    def _stash_answer(self, txn, accepted):
        if accepted:
            txn.offer_state = "accepted"
            txn.rec.pending_grant.add(txn.target)
            self.cover("StashOffer", "accepted")
        else:
            txn.offer_state = "declined"
            self.cover("StashOffer", "declined")
            self._try_finish(txn)

    def _offer_data(self, txn, msg):
        if msg.beat in txn.offer_beats:
            self.error(f"stash CompData beat {msg.beat} sent twice", txn)
        txn.offer_beats[msg.beat] = msg
        if msg.grant != flits.GRANT_S or (msg.err and txn.line not in self.regs.data_ue):
            self.error(f"stash CompData {msg} is not S without error", txn)
        if len(txn.offer_beats) == 2:
            value = flits.join_beats(txn.offer_beats[0].data, txn.offer_beats[1].data)
            if txn.offer_beats[0].err or txn.offer_beats[1].err:
                # The target installs nothing, and the later pass leaves the damaged copy M{}
                self._set_line(txn, M, set())
                self.dirty_damage[txn.line] = self.copy_damage.get(txn.line)
                txn.note("stash CompData read a double-bit error, line left M{}")
                self.cover("stash CompData", "data error")
            else:
                self.check_value(txn.line, value, "stash CompData", txn)
                self._set_line(txn, O, {txn.target})
            txn.offer_state = "data"

    # Refusal and decode-time answers
    # Tracker quotas, from the decode cycles that the REQ credits show
    def apb_write(self, addr, value):
        """Mirror of the partition and quota registers after an accepted write"""
        now = self.now()
        if 0x100 <= addr < 0x110:
            base = (addr - 0x100) // 4 * 8
            for k in range(8):
                self.hart_part[base + k] = (value >> (4 * k)) & 0x7
        elif 0x200 <= addr < 0x220:
            self.quota_log[(addr - 0x200) // 4].append((now, value & 0x3F))

    def _quota_range(self, part, cycle):
        # A quota write takes effect within 4 cycles, so either value may apply
        values = set()
        for index, (when, value) in enumerate(self.quota_log[part]):
            following = self.quota_log[part][index + 1][0] if index + 1 < len(self.quota_log[part]) else None
            if when <= cycle and (following is None or following + 4 >= cycle):
                values.add(value)
        return min(values), max(values)

    def _partition_counts(self, txn):
        """Trackers of the request's partition surely held and possibly held at its decode"""
        state = self.slices[txn.slice]
        decode = txn.decode
        surely = 0
        possibly = 0
        while state.decoded and state.decoded[0].status in (DONE, REFUSED) and \
                state.decoded[0].last_msg is not None and state.decoded[0].last_msg + 64 < decode - 64:
            state.decoded.popleft()
        for other in state.decoded:
            if other is txn or other.decode is None or other.decode >= decode or other.part != txn.part:
                continue
            if decode_only(other) or other.status == REFUSED:
                continue
            if other.op in EVICTIONS:
                continue
            if other.status == DONE and other.last_msg is not None and other.last_msg + 36 < decode:
                continue
            if other.op == flits.STASH and not self.stash_en:
                continue
            possibly += 1
            # Only a request seen using its tracker surely held one
            if other.trk is None or other.status not in (ACTIVE, HELD, DONE):
                continue
            if other.inputs_at is None or other.inputs_at > decode:
                surely += 1
        return surely, possibly

    def _walk_trackers(self, txn):
        """Trackers that a partition walk of the slice may hold for the request's partition at its decode

        Each walk operation counts against its line's allocating partition, which is the walk's own for a
        walk by partition and any for a walk by ways. The walk ends in the model only when the test has
        polled DONE, and its last tracker may be released up to 32 cycles after the pulse, so the window is
        left open until then.
        """
        walk = self.regs.walks[txn.slice]
        if walk is None or walk.started > txn.decode:
            return 0
        if walk.done_at is not None and walk.done_at + WALK_SLACK < txn.decode:
            return 0
        if walk.by_part and walk.part != txn.part:
            return 0
        return WALK_TRACKERS

    def _check_served_quota(self, txn):
        if not self.quota_en or txn.decode is None or txn.part is None or txn.granted:
            return
        if txn.op in EVICTIONS or decode_only(txn) or txn.quota_checked:
            return
        txn.quota_checked = True
        surely, _ = self._partition_counts(txn)
        low, high = self._quota_range(txn.part, txn.decode)
        if surely >= high:
            self.error(f"{txn.describe()} was served at decode with {surely} trackers of partition {txn.part} "
                       f"held, at its quota of {high}", txn)

    def _check_refused_quota(self, txn):
        state = self.slices[txn.slice]
        if txn.decode is None or txn.part is None:
            return
        _, possibly = self._partition_counts(txn)
        # A grant reserves its tracker some cycles before the CreditGrant shows at the port
        for grant in state.grants:
            if grant["part"] == txn.part and grant["seen"] <= txn.decode + GRANT_SLACK and \
                    (grant["resend"] is None or grant["resend"] > txn.decode):
                possibly += 1
        possibly += self._walk_trackers(txn)
        low, high = self._quota_range(txn.part, txn.decode)
        if possibly < low:
            self.error(f"{txn.describe()} was refused with at most {possibly} trackers of partition {txn.part} "
                       f"held, below its quota of {low}", txn)

    @staticmethod
    def _refusable_unanswered(txn, hart):
        return txn.hart == hart and txn.status == QUEUED and not txn.granted and not decode_only(txn) and \
            txn.op not in EVICTIONS

    def _retry(self, txn, msg):
        state = self.slices[txn.slice]
        if txn.op == flits.MASK_UPDATE:
            # A request stays owed until its granted resend is decoded, and resends behind the MaskUpdate are
            # decoded after it, although the model counted them off at their arrival
            behind = sum(1 for other in list(state.decode_queue) + list(state.decoded)
                         if other.hart == txn.hart and other.granted and other.op != flits.MASK_UPDATE and
                         other.arrival > txn.arrival)
            if state.owed[txn.hart] + behind <= 0:
                self.error(f"MaskUpdate refused while hart {txn.hart} owes slice {txn.slice} nothing", txn)
            txn.status = REFUSED
            self.cover("RetryAck", "MaskUpdate")
            return
        if not self.quota_en:
            self.error("RetryAck with quotas left out", txn)
        if txn.op in EVICTIONS or txn.granted or decode_only(txn):
            self.error(f"RetryAck for a request that is never refused: {txn.describe()}", txn)
        if txn.got_pull:
            self.error("RetryAck for an Atomic that got its DataPull", txn)
        if txn.status not in (QUEUED, PRESUMED_REFUSED):
            self.error(f"RetryAck for a request that was already served ({txn.status})", txn)
        elif self.quota_en:
            if txn.decode is None:
                txn.refused_unchecked = True
            else:
                self._check_refused_quota(txn)
        txn.status = REFUSED
        state.owed[txn.hart] += 1
        self._remove_done(txn.rec)
        self.cover("RetryAck", OP[txn.op])

    def _decode_answer(self, txn, msg):
        state = self.slices[txn.slice]
        if msg.op != flits.COMP:
            self.error(f"{msg} for {txn.describe()}", txn)
            return
        if txn.op not in DEFINED_OPS:
            if not msg.err:
                self.error("undefined opcode answered without error", txn)
            self.cover("undefined opcode")
        elif txn.op == flits.ATOMIC:
            if not msg.err or msg.grant != flits.GRANT_NONE or msg.trk != 0:
                self.error(f"Atomic answered at decode ({txn.at_decode}) with {msg}, expected Comp with err, "
                           f"grant none and tracker 0", txn)
            self.cover("Atomic error", txn.at_decode)
        else:
            zero = int(txn.mask == 0)
            if msg.err != zero:
                self.error(f"MaskUpdate with mask {txn.mask:#06x} answered with error flag {msg.err}", txn)
            if not zero:
                if state.owed[txn.hart] > 0:
                    self.error(f"MaskUpdate applied while hart {txn.hart} owes a refused request", txn)
                state.masks[txn.hart] = txn.mask
            self.cover("MaskUpdate", "zero" if zero else "applied")
        txn.status = DONE
        self.completed += 1

    # Completion
    def _try_finish(self, txn):
        if txn.status == DONE:
            return
        outputs = txn.outputs_done()
        inputs = txn.inputs_done()
        if inputs:
            if txn.inputs_at is None:
                txn.inputs_at = self.now()
            txn.rec.pending_grant.discard(txn.hart)
            if txn.op == flits.STASH:
                txn.rec.pending_grant.discard(txn.target)
            if txn.status == ACTIVE:
                txn.status = HELD
        if outputs and inputs:
            txn.status = DONE
            txn.done_at = self.now()
            txn.note("done")
            if txn.proves:
                self.placement.found(txn.line, txn.arrival)
            self.completed += 1
            self._remove_done(txn.rec)
            self.regs.on_done(txn)
            self.check_line(txn.line)

    # Slice evictions
    def _eviction(self, rec, cause):
        rec.last_stash = None
        evict = Eviction(self, rec, cause)
        position = 0
        for index, op in enumerate(rec.ops):
            if op.status in (QUEUED, PRESUMED_REFUSED):
                break
            position = index + 1
            if op.status == ACTIVE and not op.inputs_done():
                self.error(f"line {rec.line:#x} evicted while {op.describe()} holds it", op)
        rec.ops.insert(position, evict)
        state, sharers = rec.state, set(rec.sharers)
        evict.start_state = (state, sharers)
        evict.note(f"evicting {fmt_state(state, sharers)}")
        if state == I:
            self.error(f"eviction of line {rec.line:#x}, which the slice does not hold", evict)
        evict.exp_snoops = {h: (flits.SNP_INVALID, 0, 0) for h in sharers}
        # A hart whose EvictClean or WriteBack waits may have been removed before the eviction
        for op in rec.ops:
            if isinstance(op, Txn) and op.status in (QUEUED, PRESUMED_REFUSED) and \
                    op.op in (flits.EVICT_CLEAN, flits.WRITE_BACK) and op.hart in sharers:
                evict.optional.add(op.hart)
        if state in (O, M):
            rec.writes.append([self.value_of(rec.line), evict, None])
        self.cover("eviction", self._state_class(state, sharers, -1))
        rec.state, rec.sharers = I, set()
        self._match_unmatched(rec)
        if not evict.exp_snoops:
            evict.status = HELD
            self._evict_settle(evict)
        return evict

    def _evict_answer(self, evict, snoop):
        rec = evict.rec
        answer = snoop.resp
        if answer.has_data and answer.dirty:
            if evict.start_state[0] == E:
                rec.writes.append([answer.data, evict, None])
                self._match_unmatched(rec)
            self.cover("eviction", "dirty data returned")
        if evict.snoops_answered():
            if evict.status == ACTIVE:
                evict.note("back-invalidation done")
            evict.status = HELD
            self._evict_settle(evict)

    def _evict_settle(self, evict):
        rec = evict.rec
        if evict.optional_open():
            return
        if all(entry[2] is not None and entry[2].done for entry in rec.writes if entry[1] is evict):
            evict.status = DONE
            self._remove_done(rec)

    def _start_silent(self, op):
        """Serve a queued request whose only step at the ports is its Comp"""
        rec = op.rec
        state = rec.state
        if op.op == flits.EVICT_CLEAN:
            invisible = True
        elif op.op == flits.WRITE_BACK:
            invisible = not (op.hart in rec.sharers and state == E)
        elif op.op == flits.CLEAN_SHARED:
            invisible = state in (I, S)
        elif op.op == flits.CLEAN_INVALID:
            invisible = state == I or (state == S and not rec.sharers)
        elif op.op == flits.MAKE_INVALID:
            invisible = state in (I, M)
        elif op.op == flits.STASH:
            invisible = not self.stash_en
        else:
            invisible = False
        if not invisible:
            return False
        self._settle_writes(rec, op)
        state = rec.state
        op.status = ACTIVE
        op.start_state = (state, set(rec.sharers))
        op.note(f"served with no step at the ports before its Comp, in {fmt_state(state, rec.sharers)}")
        self._plan(op)
        if op.status == ACTIVE:
            op.status = HELD
        return True

    # AXI
    def on_axi_ar(self, slice_index, arid, addr, arlen, arsize, arburst):
        line = addr >> P.LINE_OFFSET_W
        self._axi_form(slice_index, "AR", addr, arlen, arsize, arburst)
        state = self.slices[slice_index]
        if self.amap.slice_of(line) != slice_index:
            self.error(f"slice {slice_index} read line {line:#x}, which is homed in another slice")
        if arid not in REQUEST_TRACKERS:
            self.error(f"slice {slice_index} ARID {arid} is not a request tracker")
        if arid in state.reads_by_id:
            self.error(f"slice {slice_index} issued a second read with ARID {arid} before the first ended")
        if state.axi_lines[line]:
            self.error(f"slice {slice_index} read line {line:#x} while another AXI transaction of it is "
                       f"outstanding")
        state.reads_by_id[arid] = line
        state.axi_lines[line] += 1
        rec = self._rec(line)
        rec.reads += 1
        rec.read_cycles.append(self.now())
        self.cover("axi", "read")
        # The read is matched to its request when the CompData shows which one it was
        if not any(isinstance(op, Txn) and op.op in COUNTED and op.status in (QUEUED, PRESUMED_REFUSED, ACTIVE)
                   for op in rec.ops):
            self.error(f"slice {slice_index} read line {line:#x}, which no request is waiting for")

    def on_axi_r(self, slice_index, rid, resp, last):
        state = self.slices[slice_index]
        if rid not in state.reads_by_id:
            self.error(f"R data with RID {rid} at slice {slice_index} for no read")
            return
        line = state.reads_by_id[rid]
        beat = state.read_beats.get(rid, 0)
        state.read_beats[rid] = beat + 1
        if resp != 0:
            # The fill of this tracker fails from this beat on
            if (slice_index, rid) not in self.read_errors:
                self.regs.on_read_error(slice_index, line)
            self.read_errors.setdefault((slice_index, rid), (beat, line))
            self.cover("axi", "read error")
        if last:
            self._rec(line).fill_done = self.now()
            state.reads_by_id.pop(rid)
            state.read_beats.pop(rid, None)
            state.axi_lines[line] -= 1

    def on_axi_aw(self, slice_index, awid, addr, awlen, awsize, awburst):
        line = addr >> P.LINE_OFFSET_W
        self._axi_form(slice_index, "AW", addr, awlen, awsize, awburst)
        state = self.slices[slice_index]
        if self.amap.slice_of(line) != slice_index:
            self.error(f"slice {slice_index} wrote line {line:#x}, which is homed in another slice")
        write = AxiWrite(line, awid, self.now())
        state.aw_queue.append(write)
        state.writes_by_id[awid].append(write)
        self._rec(line).axi_writes.append(write)
        if state.axi_lines[line]:
            self.error(f"slice {slice_index} wrote line {line:#x} while another AXI transaction of it is "
                       f"outstanding")
        state.axi_lines[line] += 1
        state.buffer[awid] = line
        self._rec(line).open_writes += 1
        state.open_writes += 1
        if state.open_writes > WRITE_RECORDS:
            self.error(f"slice {slice_index} has {state.open_writes} writes waiting for their response, more "
                       f"than its {WRITE_RECORDS} pending-write records")
        self._drain_w(state)

    def on_axi_w(self, slice_index, data, strb, last):
        state = self.slices[slice_index]
        if strb != (1 << (P.DATA_W // 8)) - 1:
            self.error(f"slice {slice_index} wrote with WSTRB {strb:#x}")
        state.w_beats.append((data, last))
        self._drain_w(state)

    def _drain_w(self, state):
        while state.w_beats and state.aw_queue:
            write = state.aw_queue[0]
            data, last = state.w_beats.popleft()
            write.beats.append(data)
            if last != (len(write.beats) == 2):
                self.error(f"slice {state.index} WLAST {int(last)} on beat {len(write.beats) - 1} of a "
                           f"two-beat write")
            if len(write.beats) == 2:
                state.aw_queue.popleft()
                write.value = flits.join_beats(write.beats[0], write.beats[1])
                self._write_seen(write)

    def on_axi_b(self, slice_index, bid, resp):
        state = self.slices[slice_index]
        queue = state.writes_by_id.get(bid)
        if not queue:
            self.error(f"B response with BID {bid} at slice {slice_index} for no write")
            return
        write = queue.popleft()
        if write.value is None:
            self.error(f"B response for a write whose data has not been sent (BID {bid})")
            return
        write.done = True
        write.done_at = self.now()
        state.open_writes -= 1
        state.axi_lines[write.line] -= 1
        rec = self._rec(write.line)
        rec.open_writes -= 1
        rec.mem = write.value
        if resp != 0:
            write.error = True
            rec.failed_writes.append(write)
            self.cover("axi", "write error")
        for entry in list(rec.writes):
            if entry[2] is write:
                rec.writes.remove(entry)
                if isinstance(entry[1], Eviction) and entry[1].status == HELD:
                    self._evict_settle(entry[1])
        if resp == 0 and not write.poisoned:
            self._good_write_clears(rec, write)
        self.regs.on_write_response(slice_index, write, resp)

    def _good_write_clears(self, rec, write):
        # Memory now holds the newest data, so the line leaves the poisoned-line table, unless a younger write of
        # the line with a damaged copy is already decided. Reads decoded after the response get no err, and one
        # decoded before it that fills after it may get either flag.
        regs = self.regs
        spans = [span for span in regs.spans.get(rec.line, ()) if span.left is None]
        if not spans:
            return
        younger = any(other.poisoned and not other.done for other in rec.axi_writes if other is not write)
        if younger or rec.line in regs.corrupt or rec.line in self.dirty_damage:
            self.cover("poison", "kept by a younger poisoned write")
            return
        for span in spans:
            span.closing = True
        regs.unpoison(rec.line, self.now())
        self.cover("poison", "cleared by a good write", spans[0].source)

    def _write_seen(self, write):
        write.seen = self.now()
        rec = self._rec(write.line)
        rec.last_write = write.value
        self.cover("axi", "write")
        self._atomic_after_eviction(rec, write)
        rec.unmatched_writes.append(write)
        self._match_unmatched(rec)
        if write in rec.unmatched_writes:
            self._infer_write_owner(rec, write)

    def _match_unmatched(self, rec):
        for entry in rec.writes:
            if entry[2] is not None or not rec.unmatched_writes:
                continue
            write = rec.unmatched_writes.pop(0)
            entry[2] = write
            write.owner = entry[1]
            if rec.line in self.dirty_damage:
                self.regs.poison(rec.line, self.dirty_damage.pop(rec.line))
                write.poisoned = True
            write.poisoned = write.poisoned or rec.line in self.regs.corrupt
            entry[0] = self.regs.expected_write(rec, entry[0], write.value)
            if write.value != entry[0] and self.latest.get(rec.line) is not UNKNOWN:
                self.error(f"memory write of line {rec.line:#x} (AWID {write.awid}, cycle {write.cycle}) carries "
                           f"{write.value & 0xFFFF_FFFF:08x}.., expected {entry[0] & 0xFFFF_FFFF:08x}..", entry[1])
            self.checked["write"] += 1

    def _infer_write_owner(self, rec, write):
        # A write no known operation explains: a silent victim, or a clean not yet seen
        stash = self._overtaken_stash(rec, write)
        if stash is not None:
            self._evict_before_stash(rec, stash)
            return
        queued_clean = any(isinstance(op, Txn) and op.status == QUEUED and
                           op.op in (flits.CLEAN_SHARED, flits.CLEAN_INVALID) for op in rec.ops)
        if queued_clean:
            return
        if not self._line_busy(rec) and self.regs.walk_write(rec):
            return
        if rec.state in (M, O) and not self._line_busy(rec):
            if rec.pending:
                self._pending_to_eviction(rec, next(iter(rec.pending)), "O victim seen by its write")
            else:
                self._eviction(rec, f"{rec.state} victim seen by its write")
            return
        if rec.pending and rec.state == E:
            return
        self.error(f"memory write of line {rec.line:#x} in {fmt_state(rec.state, rec.sharers)} that no "
                   f"operation explains")

    def _overtaken_stash(self, rec, write):
        """The Stash whose line this write evicted before the Stash was served, if it can be one

        A Stash served from M{} sends what it would send for an absent line, and it does not wait for
        the write of its line's eviction, which may reach the port after the Stash has acted or ended.
        While the Stash holds the line only such an eviction can have written it. Once the Stash has
        ended, an eviction after it is taken unless the write carries the data from before the Stash.
        """
        stash = rec.last_stash
        if stash is None or stash.start_state != (M, set()) or stash.prior is None or stash.prior is UNKNOWN:
            return None
        if any(op is not stash and op.status == ACTIVE and not op.inputs_done() for op in rec.ops):
            return None
        holding = stash.status == ACTIVE and not stash.inputs_done()
        if not holding and (write.value != stash.prior or write.value == self.latest.get(rec.line)):
            return None
        return stash

    def _evict_before_stash(self, rec, stash):
        evict = Eviction(self, rec, "M{} victim chosen before a Stash was served, seen by its late write")
        evict.start_state = (M, set())
        evict.status = HELD
        position = rec.ops.index(stash) if stash in rec.ops else 0
        rec.ops.insert(position, evict)
        evict.note("evicting M{} ahead of the Stash")
        rec.writes.append([stash.prior, evict, None])

        # Serve the Stash again from an absent line, which changes none of its messages
        stash.start_state = (I, set())
        stash.note("its line was evicted before it was served, so it is served as a Stash of an absent line")
        if stash.offer_state == "writing":
            rec.state, rec.sharers = I, set()
        rec.last_stash = None
        self.cover("eviction", "M{} chosen before a Stash was served")
        self._match_unmatched(rec)

    def _line_busy(self, rec):
        return any(op.status == ACTIVE and not op.inputs_done() for op in rec.ops)

    def _axi_form(self, slice_index, channel, addr, length, size, burst):
        if addr & ((1 << P.LINE_OFFSET_W) - 1):
            self.error(f"slice {slice_index} {channel} address {addr:#x} is not line aligned")
        if (length, size, burst) != (P.AXI_LINE_LEN, P.AXI_BEAT_SIZE, P.AXI_BURST_INCR):
            self.error(f"slice {slice_index} {channel} burst len {length} size {size} burst {burst}, "
                       f"expected 1, 5, INCR")

    # End of test
    def settle_snoops(self):
        """With no request outstanding, snoops that no request claimed were sent for evictions"""
        for rec in list(self.lines.values()):
            for trk in list(rec.pending):
                self._pending_to_eviction(rec, trk, "snoops never claimed by a request")

    def final_check(self):
        self.placement.run()
        self.settle_snoops()
        for rec in self.lines.values():
            for op in rec.ops:
                if op.status == PRESUMED_REFUSED:
                    self.error(f"{op.describe()} was presumed refused but got no RetryAck", op)
                elif op.status not in (DONE, REFUSED):
                    if isinstance(op, Eviction):
                        if not op.snoops_answered():
                            self.error(f"{op.describe()} did not finish its back-invalidation "
                                       f"({self._exp_text(op)} expected)", op)
                    elif not (op.inputs_done() and op.outputs_done()):
                        self.error(f"{op.describe()} did not complete ({op.status})", op)
            for entry in rec.writes:
                if entry[2] is None:
                    self.error(f"memory write of line {rec.line:#x} expected from {entry[1].describe()} "
                               f"never came")
            for write in rec.unmatched_writes:
                self.error(f"memory write of line {rec.line:#x} that no operation explains")
        for key, snoop in self.snoop_index.items():
            self.error(f"{snoop} for line {snoop.line:#x} was never answered")
        for key, (snoop, first) in self.snp_claims.items():
            self.error(f"{snoop} for line {snoop.line:#x} took beat 0 of a SnpRespData, and beat 1 never came")
        for state in self.slices:
            for hart, owed in state.owed.items():
                if owed:
                    self.error(f"hart {hart} still owes slice {state.index} {owed} refused request(s)")
            for hart, granted in state.granted_owed.items():
                if granted:
                    self.error(f"slice {state.index} sent hart {hart} {granted} CreditGrant(s) more than its "
                               f"refused requests")
            for txn in state.decode_queue:
                pass

    def summary(self):
        return (f"{self.completed} transactions, {self.checked['compdata']} CompData, {self.checked['comp']} Comp, "
                f"{self.checked['atomic']} AtomicData, {self.checked['write']} memory writes, "
                f"{self.checked['fill']} fills and "
                f"{self.checked['invariant']} invariant checks, {self.placement.checks} placements judged")
