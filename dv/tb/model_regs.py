# Reference model of the registers, error reports, counters and partition walks

import collections
import types

from . import flits
from .hart import E, I, M, S
from .model import ACTIVE, CLEANS, COUNTED, DONE, HELD, O, PRESUMED_REFUSED, QUEUED, REFUSED, Txn, fmt_state
from .params import P
from .reg_header import load

H = load()
FENCE_ENTRIES = H["APL_FENCE_ENTRIES"]
POISON_ENTRIES = H["APL_POISON_ENTRIES"]

# Cycles after its decode by which a clean with nothing ahead on its line has
# surely been served, so a write outstanding past them is one it waited for
SERVE_SLACK = 40

# Cycles between a decode and the lookup that finds the line's pending writes
DECODE_SLACK = 2

# Cycles after the B response of a failed write in which a Stash or MakeInvalid decoded then may leave the
# line in the poisoned-line table
LEAVE_WINDOW = 8

# Error log kinds
DATA_CE = 1
DATA_UE = 2
DIR_CE = 3
DIR_UE = 4
DIR_UE_UNFENCED = 5
POISON = 6
POISON_FULL = 7
AXI_READ = 8
AXI_WRITE = 9
PROTOCOL = 10

# Hart number of the requests that a partition walk issues
WALK_HART = -1


def hsiao_columns(count):
    """Check-bit columns of the first count data bits: weight 3, then 5, then 7, each ascending"""
    columns = [value for weight in (3, 5, 7) for value in range(256) if bin(value).count("1") == weight]
    if count > len(columns):
        raise ValueError(f"the code has only {len(columns)} data columns")
    return columns[:count]


def syndrome(data_width, positions):
    """Syndrome of flips at bit positions of a word whose check bits follow its data bits"""
    columns = hsiao_columns(data_width)
    value = 0
    for position in positions:
        value ^= columns[position] if position < data_width else 1 << (position - data_width)
    return value


class Walk:
    def __init__(self, slice_index, flush, by_part, part, ways, started, lines=None):
        self.lines = lines
        self.slice = slice_index
        self.flush = flush
        self.by_part = by_part
        self.part = part
        self.ways = ways
        self.started = started
        self.done_at = None
        self.ops = []
        self.ever = set()


class PoisonSpan:
    """A stay of a line in the poisoned-line table, uncertain when the ports cannot tell whether it entered"""
    __slots__ = ("line", "slice", "entered", "left", "certain", "source", "closing")

    def __init__(self, line, slice_index, entered, certain, source):
        self.line = line
        self.slice = slice_index
        self.entered = entered
        self.left = None
        self.certain = certain
        self.source = source
        self.closing = False


class LogEvent:
    __slots__ = ("kind", "cycle", "set", "way", "hart", "trk", "addr", "syndrome")

    def __init__(self, kind, cycle, set_index=0, way=0, hart=0, trk=0, addr=0, syndrome_value=0):
        self.kind = kind
        self.cycle = cycle
        self.set = set_index
        self.way = way
        self.hart = hart
        self.trk = trk
        self.addr = addr
        self.syndrome = syndrome_value

    def __repr__(self):
        return f"kind {self.kind} at cycle {self.cycle}"


class RegModel:
    """What the registers must show, kept beside the home model"""

    def __init__(self, model):
        self.model = model
        num = model.amap.num_slices
        self.alloc = {}
        # Lines whose stored partition is one of several, after reads that the ports do not settle
        self.alloc_either = {}
        self.undecided = collections.Counter()
        self.hits = [[0] * P.NUM_PARTS for _ in range(num)]
        self.misses = [[0] * P.NUM_PARTS for _ in range(num)]
        self.events = [[] for _ in range(num)]
        self.fenced = [collections.defaultdict(set) for _ in range(num)]
        # Set and way held by each fence table entry, None while free
        self.fence_slots = [[None] * FENCE_ENTRIES for _ in range(num)]
        self.lost = set()
        self.lost_holders = set()
        self.poisoned = set()
        self.maybe_poisoned = set()
        self.corrupt = {}
        self.spans = collections.defaultdict(list)
        self.data_ue = set()
        # Beats of a line in data_ue that hold the damaged word, both when a test names none
        self.ue_beats = {}
        self.strays = collections.Counter()
        self.stray_logged = {}
        self.walks = [None] * num
        self.last_request = {}
        self.write_count = collections.Counter()

    # Decode and completion
    def on_decode(self, txn):
        model = self.model
        if txn.op == flits.STASH:
            txn.target_part = model.hart_part[txn.target]
        if txn.op in CLEANS:
            txn.alone_at_decode = self.alone_on_line(txn)

    def on_done(self, txn):
        if not isinstance(txn, Txn) or txn.hart == WALK_HART:
            return
        slice_index = txn.slice
        if txn.op in COUNTED and txn.part is not None and txn.undecided:
            self.undecided[(slice_index, txn.part)] += 1
            parts = self.alloc_either.get(txn.line, {self.alloc.get(txn.line)}) | {txn.part}
            if len(parts) > 1:
                self.alloc_either[txn.line] = parts
        elif txn.op in COUNTED and txn.part is not None:
            branch = txn.branch or ""
            missed = "miss" in branch
            if missed:
                self.misses[slice_index][txn.part] += 1
            else:
                self.hits[slice_index][txn.part] += 1
            if missed and not txn.read_failed:
                self.allocate(txn.line, txn.part)
        elif txn.op == flits.STASH and txn.branch == "stash" and txn.value is not None:
            self.allocate(txn.line, getattr(txn, "target_part", txn.part))
            self.leave_table(txn)
        elif txn.op == flits.MAKE_INVALID:
            self.leave_table(txn)
        if txn.op in (flits.CLEAN_SHARED, flits.CLEAN_INVALID):
            walk = self.walks[slice_index]
            if walk is not None and walk.done_at is None and self.selected(walk, txn.line, ever=True):
                kind = "flush" if walk.flush else "clean"
                self.model.cover("partition walk", f"{txn.name} of a selected line during a {kind} walk")

    def recount_miss(self, txn):
        """A finished hit that later messages show to have been a miss"""
        if txn.part is None or txn.undecided:
            return
        self.hits[txn.slice][txn.part] -= 1
        self.misses[txn.slice][txn.part] += 1
        self.allocate(txn.line, txn.part)

    def allocate(self, line, part):
        self.alloc[line] = part
        self.alloc_either.pop(line, None)
        slice_index = self.model.amap.slice_of(line)
        walk = self.walks[slice_index]
        if walk is not None and walk.done_at is None and walk.by_part and walk.part == part:
            walk.ever.add(line)

    def occupancy(self):
        """Resident lines per slice and stored partition, by the model's line states

        Lines whose partition is one of several are left out and returned
        with the partitions that they may count under.
        """
        counts = [[0] * P.NUM_PARTS for _ in range(len(self.hits))]
        unknown = []
        either = []
        for line, rec in self.model.lines.items():
            if rec.state == I or line in self.lost:
                continue
            if line in self.alloc_either:
                either.append((rec.slice, self.alloc_either[line]))
                continue
            part = self.alloc.get(line)
            if part is None:
                unknown.append(line)
                continue
            counts[rec.slice][part] += 1
        return counts, unknown, either

    def compare_counters(self, seen, num_slices):
        """Differences between the counters read and the model, allowing every outcome of unsettled reads"""
        occupancy, unknown, either = self.occupancy()
        if unknown:
            return [f"the model does not know the partition of {len(unknown)} resident lines, for example "
                    f"{unknown[0]:#x}"]
        wrong = []
        for s in range(num_slices):
            loose = [parts for slice_index, parts in either if slice_index == s]
            occupied = 0
            for p in range(P.NUM_PARTS):
                spare = self.undecided[(s, p)]
                hits, misses = seen[("HIT", s, p)], seen[("MISS", s, p)]
                extra_hits = (hits - self.hits[s][p]) & 0xFFFF_FFFF
                extra_misses = (misses - self.misses[s][p]) & 0xFFFF_FFFF
                if extra_hits + extra_misses != spare:
                    ranges = f"{self.hits[s][p]} to {self.hits[s][p] + spare}" if spare else f"{self.hits[s][p]}"
                    wrong.append(f"HIT_{s}_{p} = {hits} and MISS_{s}_{p} = {misses}, the model has {ranges} hits "
                                 f"and {self.misses[s][p]} misses, and {spare} reads that are either")
                low = occupancy[s][p]
                high = low + sum(1 for parts in loose if p in parts)
                occupied += seen[("OCC", s, p)]
                if not low <= seen[("OCC", s, p)] <= high:
                    ranges = f"{low} to {high}" if high != low else f"{low}"
                    wrong.append(f"OCC_{s}_{p} = {seen[('OCC', s, p)]}, the model has {ranges}")
            total = sum(occupancy[s]) + len(loose)
            if occupied != total:
                wrong.append(f"OCC of slice {s} sums to {occupied}, the model has {total} resident lines")
        return wrong

    # Clean error flags after a failed write
    @staticmethod
    def alone_on_line(txn):
        """True when nothing ahead of the request holds its line at decode"""
        for op in txn.rec.ops:
            if op is txn:
                return True
            if op.status in (DONE, REFUSED):
                continue
            if op.status == HELD and op.inputs_done():
                continue
            return False
        return True

    def clean_write_error(self, txn, seen):
        """Error flag expected on the Comp of a clean: 1, 0, or the seen value where both are allowed

        A clean reports a failed write only when it waited for it: a write that
        it issued itself, or a write of the line that was still without its
        response when the clean was served. A failed write answered before the
        clean was decoded was not waited for, nor was one owned by a clean
        ahead of it.
        """
        since = txn.arrival if txn.decode is None else txn.decode - DECODE_SLACK
        must = False
        may = False
        for write in txn.rec.failed_writes:
            owner = write.owner
            if owner is txn:
                must = True
                continue
            if write.done_at is None or write.done_at < since:
                continue
            if owner is not None and getattr(owner, "op", None) in (flits.CLEAN_SHARED, flits.CLEAN_INVALID):
                continue
            may = True
            if txn.alone_at_decode and txn.decode is not None and write.cycle <= txn.decode and \
                    write.done_at >= txn.decode + SERVE_SLACK:
                must = True
        if must or self.failed_while_queued(txn):
            return 1
        if not may:
            return 0
        return seen

    def failed_while_queued(self, txn):
        """True when a write of the line failed after the clean's decode and before its Comp

        This holds for a CleanShared or CleanInvalid whether it waited for the write itself or waited behind
        another transaction of the line. A MakeInvalid queued in this way looks up its line after the
        response and gets no err, so it is left out.
        """
        if txn.op not in (flits.CLEAN_SHARED, flits.CLEAN_INVALID) or txn.decode is None:
            return False
        now = self.model.now()
        return any(write.done_at is not None and txn.decode < write.done_at < now for write in txn.rec.failed_writes)

    # Error reports
    def note_event(self, slice_index, kind, **fields):
        self.events[slice_index].append(LogEvent(kind, self.model.now(), **fields))

    def on_read_error(self, slice_index, line):
        self.note_event(slice_index, AXI_READ, addr=line << P.LINE_OFFSET_W)

    def on_write_response(self, slice_index, write, resp):
        self.write_count[write.line] += 1
        if resp != 0:
            self.note_event(slice_index, AXI_WRITE, addr=write.line << P.LINE_OFFSET_W)
            self.write_error_poison(slice_index, write.line)
        rec = self.model.lines.get(write.line)
        if rec is not None:
            for op in list(rec.ops):
                if isinstance(op, Txn) and op.hart == WALK_HART:
                    self.model._try_finish(op)

    def expect_stray(self, slice_index, hart, trk, logged=True):
        """Let one answer that names no waiting tracker through, as the test sends it on purpose"""
        self.strays[(slice_index, hart, trk)] += 1
        self.stray_logged[(slice_index, hart, trk)] = logged

    def stray(self, slice_index, msg):
        key = (slice_index, msg.hart, msg.trk)
        if self.strays[key] <= 0:
            return False
        self.strays[key] -= 1
        if self.stray_logged.get(key, True):
            self.note_event(slice_index, PROTOCOL, hart=msg.hart, trk=msg.trk)
        return True

    # Lines and sets damaged by injected errors
    def fence(self, slice_index, set_index, way, line=None):
        """A directory way that the test damaged; its line is lost to the home"""
        self.fenced[slice_index][set_index].add(way)
        slots = self.fence_slots[slice_index]
        if (set_index, way) not in slots and None in slots:
            slots[slots.index(None)] = (set_index, way)
        self.model.placement.damaged(slice_index, set_index)
        if line is not None:
            self.lose(line)

    def unfence(self, slice_index, set_index, way):
        ways = self.fenced[slice_index].get(set_index)
        if ways is not None:
            ways.discard(way)
            if not ways:
                del self.fenced[slice_index][set_index]
        slots = self.fence_slots[slice_index]
        if (set_index, way) in slots:
            slots[slots.index((set_index, way))] = None

    def clear_fence_entry(self, slice_index, entry):
        """A FENCE_CLEAR write of one entry, in use or not"""
        held = self.fence_slots[slice_index][entry]
        if held is not None:
            self.unfence(slice_index, *held)

    def fence_table(self, slice_index):
        """Entries in use as FENCE_ENTRY shows them: entry to (set, way, valid)"""
        return {entry: (held[0], held[1], 1) for entry, held in enumerate(self.fence_slots[slice_index])
                if held is not None}

    def damage_row(self, slice_index, set_index, lines, syndrome_value):
        """One read of a row that finds double-bit errors in the ways of lines (way to line or None)

        Ways not fenced yet take the lowest free entries in ascending way order,
        and the rest are written invalid unfenced. Every damaged way is one log
        event, noted in way order, so the first event kept is the lowest way.
        Returns the kind noted for each way.
        """
        slots = self.fence_slots[slice_index]
        kinds = {}
        for way in sorted(lines):
            if (set_index, way) in slots or None in slots:
                self.fence(slice_index, set_index, way)
                kinds[way] = DIR_UE
            else:
                self.model.placement.damaged(slice_index, set_index)
                kinds[way] = DIR_UE_UNFENCED
            if lines[way] is not None:
                self.lose(lines[way])
            self.note_event(slice_index, kinds[way], set_index=set_index, way=way, syndrome_value=syndrome_value)
        return kinds

    def lose(self, line):
        rec = self.model._rec(line)
        self.lost.add(line)
        self.alloc_either.pop(line, None)
        self.model.placement.damaged(rec.slice, self.model.amap.set_of(line))
        # Transactions that hold the line now can no longer write its way
        self.lost_holders.update(op for op in rec.ops if op.status in (ACTIVE, HELD))
        rec.state, rec.sharers = I, set()
        self.alloc.pop(line, None)

    def holds_lost_line(self, txn):
        """True for a transaction that held its line when the line's way was damaged"""
        return txn in self.lost_holders

    def in_fenced_set(self, txn):
        return bool(self.fenced[txn.slice].get(self.model.amap.set_of(txn.line)))

    def read_error(self, txn, msg):
        """How a CompData error flag that no AXI error explains is taken

        'fenced' for a miss refused in a set with a fenced way leaves the line
        as it was, 'data error' for a hit on a damaged word drops the requester
        from the line by the grant it had, 'uninstall' for
        a fill of a poisoned line leaves it out of the slice, and None means
        the flag is not allowed.
        """
        start = txn.start_state[0] if txn.start_state else I
        if start == I and self.in_fenced_set(txn):
            return "fenced"
        if txn.line in self.data_ue and start != I:
            return "data error"
        if self.filled(txn) and self.poisoned_during(txn):
            return "uninstall"
        return None

    @staticmethod
    def filled(txn):
        """The read was, or may have been, filled from memory or the writeback buffer"""
        start = txn.start_state[0] if txn.start_state else I
        return start == I or "miss" in (txn.branch or "") or txn.undecided

    def poisoned_during(self, txn):
        """The line was in the poisoned-line table, or may have been, at some time since the request arrived"""
        line = txn.line
        if line in self.poisoned or line in self.maybe_poisoned:
            return True
        now = self.model.now()
        return any(span.entered <= now and (span.left is None or span.left >= txn.arrival)
                   for span in self.spans.get(line, ()))

    def read_must_fail(self, txn):
        """A fill that must carry the error flag because an AXI write error put its line in the table

        A read decoded after the failed write's response must fail, and so must
        one filled from memory, which waits for that response. A read decoded
        earlier and filled from the buffer may go either way, and so may one
        whose line leaves the table before its first beat.
        """
        branch = txn.branch or ""
        if "miss" not in branch or txn.undecided or self.in_fenced_set(txn):
            return False
        now = self.model.now()
        for span in self.spans.get(txn.line, ()):
            if not span.certain or span.closing or span.source != "write" or span.entered >= now:
                continue
            if span.left is not None and span.left <= now + DECODE_SLACK:
                continue
            if txn.own_read or (txn.decode is not None and txn.decode - DECODE_SLACK > span.entered):
                return True
        return False

    # Poisoned-line table
    def open_span(self, line):
        return next((span for span in self.spans.get(line, ()) if span.left is None), None)

    def table_counts(self, slice_index):
        """Lines surely in the table of a slice, and lines that may be"""
        certain = maybe = 0
        for spans in self.spans.values():
            for span in spans:
                if span.slice == slice_index and span.left is None:
                    if span.certain:
                        certain += 1
                    else:
                        maybe += 1
        return certain, maybe

    def enter_table(self, line, source, certain=None):
        """The line enters the table unless it is there already or the table is surely full"""
        if self.open_span(line) is not None:
            return self.open_span(line)
        slice_index = self.model.amap.slice_of(line)
        held, maybe = self.table_counts(slice_index)
        if held >= POISON_ENTRIES:
            self.model.cover("poison", f"{source} with the table full")
            return None
        if certain is None:
            certain = held + maybe < POISON_ENTRIES
        span = PoisonSpan(line, slice_index, self.model.now(), certain, source)
        self.spans[line].append(span)
        (self.poisoned if certain else self.maybe_poisoned).add(line)
        self.model.cover("poison", f"{source} entered the table" if certain else f"{source} may have entered")
        return span

    def write_error_poison(self, slice_index, line):
        """An AXI write error: memory may hold older data, so the line enters the table"""
        self.enter_table(line, "write")

    def leave_table(self, txn):
        """A Stash or MakeInvalid takes its line out of the table unless a write error came after its decision

        One decoded before the B response of a failed write of its line, or
        shortly after it, may leave the line in the table. A MakeInvalid that
        waited for the failed write leaves it there, which its Comp error flag
        shows, and so does a Stash whose Comp came before the response.
        """
        line = txn.line
        decode = txn.decode if txn.decode is not None else txn.arrival
        since = decode - LEAVE_WINDOW - DECODE_SLACK
        late = [write for write in txn.rec.failed_writes if write.done_at is not None and write.done_at >= since]
        if txn.op == flits.MAKE_INVALID:
            waited = self.clean_write_error(txn, None)
            kept = 1 if waited == 1 else None if waited is None or late else 0
        else:
            comp = txn.comp_cycle if txn.comp_cycle is not None else self.model.now()
            kept = 1 if any(write.done_at > comp for write in late) else None if late else 0
        if kept == 1:
            self.model.cover("poison", "kept by a write error after the decision")
            return
        for span in self.spans.get(line, ()):
            if span.left is None:
                if kept is None:
                    span.certain = False
                    self.poisoned.discard(line)
                    self.maybe_poisoned.add(line)
                else:
                    span.left = decode
        if kept == 0:
            self.poisoned.discard(line)
            self.maybe_poisoned.discard(line)

    def comp_error(self, txn, expected, seen):
        """Error flag of a Comp where a fenced set may turn a miss into an error"""
        if seen and not expected and self.in_fenced_set(txn) and txn.start_state and txn.start_state[0] == I:
            txn.rec.state, txn.rec.sharers = I, set()
            return 1
        return expected

    def poison(self, line, values=None):
        """The line's slice copy has a double-bit error, so its memory write carries one of values and reads fail"""
        self.enter_table(line, "data", certain=True)
        self.poisoned.add(line)
        if values is not None:
            self.corrupt[line] = list(values)

    def will_clear(self, line):
        """A POISON_CLEAR of the line is under way, so a fill may see the line in the table or out of it"""
        for span in self.spans.get(line, ()):
            if span.left is None:
                span.closing = True

    def unpoison(self, line, cycle=None):
        """The line leaves the table, by a POISON_CLEAR write that completed in cycle"""
        left = self.model.now() if cycle is None else cycle
        for span in self.spans.get(line, ()):
            if span.left is None:
                span.left = left
        self.poisoned.discard(line)
        self.maybe_poisoned.discard(line)

    def expected_write(self, rec, expected, seen):
        candidates = self.corrupt.get(rec.line)
        if candidates is None:
            return expected
        del self.corrupt[rec.line]
        if seen not in candidates:
            return candidates[0]
        # Memory now holds the damaged line, and later reads return it once the poison is cleared
        self.model.latest[rec.line] = seen
        return seen

    # Partition walks
    def walk_start(self, slice_index, flush, by_part, part, ways=0, lines=None):
        """A walk that the test starts; lines names those in the chosen ways of a walk by way"""
        walk = Walk(slice_index, flush, by_part, part, ways, self.model.now(), lines)
        if by_part:
            walk.ever = {line for line, value in self.alloc.items()
                         if value == part and self.model.amap.slice_of(line) == slice_index}
            walk.ever |= {line for line, parts in self.alloc_either.items()
                          if part in parts and self.model.amap.slice_of(line) == slice_index}
        self.walks[slice_index] = walk

    def walk_active(self, slice_index, flush):
        walk = self.walks[slice_index]
        return walk is not None and walk.done_at is None and walk.flush == flush

    def selected(self, walk, line, ever=False):
        """The walk takes the line; with ever, it may have taken it at any time since its start

        The walk selects a line when it visits its set and serves it later in the line's order, so the
        line may have been refilled for another partition by then.
        """
        if walk.by_part:
            if line in self.alloc_either:
                return ever and walk.part in self.alloc_either[line]
            return self.alloc.get(line) == walk.part or (ever and line in walk.ever)
        return walk.lines is not None and line in walk.lines

    def walk_snoop(self, slice_index, rec, msg):
        """Take a SnpClean that no request explains as the clean walk's own operation"""
        walk = self.walks[slice_index]
        if msg.op != flits.SNP_CLEAN or not self.walk_active(slice_index, flush=False):
            return None

        # Give the snoop to a hart's CleanShared not yet seen, which claims it at its Comp. Served in either
        # order, the walk and that request send this one SnpClean and leave the same state.
        if self.queued_clean(rec, flits.CLEAN_SHARED):
            self.model.cover("partition walk", "SnpClean left to a hart's CleanShared")
            return None
        if not self.selected(walk, rec.line, ever=True) or rec.state != E:
            self.model.error(f"SnpClean {msg} for line {rec.line:#x} in {fmt_state(rec.state, rec.sharers)}, "
                             f"which neither a request nor the clean walk explains\n    recent steps on the line:"
                             f"\n      " + "\n      ".join(rec.log))
            return None
        op = self._walk_op(rec, walk, flits.CLEAN_SHARED)
        op.trk = msg.trk
        return op

    def claim_walk_cleans(self, rec, txn):
        """Give the clean walk every waiting SnpClean group that no hart's CleanShared ahead of txn can own

        Requests for one line are served in arrival order, so a SnpClean seen before txn acts belongs to an
        operation ahead of it. With no hart's CleanShared ahead, that is the walk's.
        """
        walk = self.walks[rec.slice]
        if walk is None or walk.flush or txn.hart == WALK_HART or not rec.pending:
            return
        if any(isinstance(op, Txn) and op is not txn and op.hart != WALK_HART and op.op == flits.CLEAN_SHARED and
               op.status in (QUEUED, PRESUMED_REFUSED) and op.arrival <= txn.arrival for op in rec.ops):
            return
        model = self.model
        for trk in list(rec.pending):
            snoops = rec.pending[trk]
            first = min(snoop.cycle for snoop in snoops)
            if any(snoop.op != flits.SNP_CLEAN for snoop in snoops) or first < walk.started or \
                    (walk.done_at is not None and first > walk.done_at):
                continue
            op = self._walk_op(rec, walk, flits.CLEAN_SHARED)
            op.trk = trk
            for snoop in model._pop_pending(rec, trk):
                model._add_snoop(op, snoop)
            model.cover("partition walk", "SnpClean given to the walk by a later request")

    @staticmethod
    def queued_clean(rec, op_code):
        return any(isinstance(op, Txn) and op.hart != WALK_HART and op.op == op_code and
                   op.status in (QUEUED, PRESUMED_REFUSED) for op in rec.ops)

    def walk_write(self, rec):
        """Take a write of a dirty line that no request explains as the clean walk's operation"""
        walk = self.walks[rec.slice]
        if not self.walk_active(rec.slice, flush=False) or not self.selected(walk, rec.line, ever=True):
            return False
        if rec.state not in (O, M):
            return False

        # A clean sends no SnpInvalid, so one waiting for its owner belongs to the eviction of the line
        if any(snoop.op == flits.SNP_INVALID for snoops in rec.pending.values() for snoop in snoops):
            return False
        op = self._walk_op(rec, walk, flits.CLEAN_SHARED)
        op.from_write = True
        return True

    def _walk_op(self, rec, walk, op_code):
        model = self.model
        msg = types.SimpleNamespace(op=op_code, hart=WALK_HART, txn=0, granted=1, target=0, mask=0,
                                    cycle=model.now())
        txn = Txn(model, rec, msg)
        txn.slice = rec.slice
        txn.decode = model.now()
        position = 0
        for index, op in enumerate(rec.ops):
            if op.status in (QUEUED, PRESUMED_REFUSED):
                break
            position = index + 1
        rec.ops.insert(position, txn)
        txn.status = ACTIVE
        txn.start_state = (rec.state, set(rec.sharers))
        txn.note(f"partition walk clean in {fmt_state(rec.state, rec.sharers)}")
        model._plan(txn)
        txn.expect.pop("comp", None)
        walk.ops.append(txn)
        model.cover("partition walk", "clean", model._state_class(rec.state, rec.sharers, WALK_HART))
        return txn

    @staticmethod
    def line_busy(rec):
        return any(op.status not in (DONE, REFUSED) for op in rec.ops)

    def walk_done(self, slice_index):
        """Settle the walk's snoops, then list the selected lines that it left behind"""
        model = self.model
        walk = self.walks[slice_index]
        walk.done_at = model.now()
        for line, rec in list(model.lines.items()):
            # Only a flush sends SnpInvalid, and a request on the line during the walk may own the group
            # while it is outstanding. Once every such request has ended, its own groups are settled.
            if rec.slice != slice_index or not walk.flush or not self.selected(walk, line):
                continue
            if self.last_request.get(line, -1) >= walk.started and self.line_busy(rec):
                continue
            for trk in list(rec.pending):
                snoops = rec.pending[trk]
                if all(snoop.op == flits.SNP_INVALID and snoop.resp is not None for snoop in snoops):
                    model._pending_to_eviction(rec, trk, "partition flush walk")
        for op in walk.ops:
            model._try_finish(op)
        left = []
        for line, rec in model.lines.items():
            if rec.slice != slice_index or line in self.lost or not self.selected(walk, line):
                continue
            if walk.flush and rec.state == S and not rec.sharers and \
                    (rec.placed_at is None or rec.placed_at < walk.started):
                # The line stayed in the slice from the start, so the walk selected it, and a clean line
                # without holders leaves the slice with no message at the ports, whichever was served first
                rec.state = I
                touched = self.last_request.get(line, -1) >= walk.started
                model.cover("partition walk", "silent flush of a line requested during the walk" if touched
                            else "silent flush")
            # A flush leaves a requested line valid only if a fill brought it back after the walk's operation.
            # While an operation on the line is open, the model cannot tell which was served first.
            refilled = rec.placed_at is not None and rec.placed_at >= walk.started
            if self.last_request.get(line, -1) >= walk.started and \
                    (not walk.flush or refilled or self.line_busy(rec)):
                continue
            if walk.flush:
                if rec.state != I:
                    left.append(f"line {line:#x} is {fmt_state(rec.state, rec.sharers)}")
            elif rec.state in (E, O, M):
                left.append(f"line {line:#x} is {fmt_state(rec.state, rec.sharers)}")
        return left
