# Reference model of the slice memory port

from collections import defaultdict

NUM_WBB = 16
NUM_PWT = 32
NUM_POISON = 8
BEATS = 2
LINE_SHIFT = 6

AXI_RESP_OKAY = 0
AXI_RESP_SLVERR = 2
AXI_RESP_DECERR = 3

# Cycles in which a claim may still take the entry a read found forwarding,
# counted from the cycle the read job was accepted. The port compares the line
# in the cycle after it takes the job and pins the entry in the cycle after
# that, and a claim up to then wins.
FORWARD_DECIDE_WINDOW = 2

# Cycles after acceptance in which a claim of the line still joins the writes a
# flush wait waits for. The port compares the line in the cycle after it takes
# the job, and a claim in that cycle is compared too.
FLUSH_DECIDE_WINDOW = 1
# A flush completion or a wait answer comes this many cycles after the job is taken
WAIT_ANSWER_CYCLES = 3
# Cycles a write response can spend in the port before its entry retires, at most
RESPONSE_PIPE_SLACK = 16

# Cycles allowed between an event and the pulse or report it causes
FREED_LATENCY = 6
ERROR_LATENCY = 12

# Cycles after the last reset cycle in which the job ports take nothing yet
PORTS_CLOSED_CYCLES = 1

# Job ports that carry cancels
CANCEL_PORTS = ("ev", "trk")


def is_error(resp):
    return resp in (AXI_RESP_SLVERR, AXI_RESP_DECERR)


class Write:
    """One claim of a writeback buffer entry and the memory write it leads to"""

    def __init__(self, seq, entry, line, cycle):
        self.seq = seq
        self.entry = entry
        self.line = line
        self.claim_cycle = cycle
        self.data = [None] * BEATS
        self.data_cycle = [None] * BEATS
        self.poison = False
        self.cancel_port = None
        self.cancel_cycle = None
        self.reused_cycle = None
        self.aw_cycle = None
        self.w_beats = 0
        self.w_done_cycle = None
        self.b_cycle = None
        self.b_resp = None

    @property
    def cancelled(self):
        return self.cancel_cycle is not None

    @property
    def retire_cycle(self):
        return self.cancel_cycle if self.cancelled else self.b_cycle

    @property
    def retired(self):
        return self.retire_cycle is not None

    def __repr__(self):
        return f"write#{self.seq}(line {self.line:#x}, entry {self.entry})"


class ReadJob:
    def __init__(self, trk, line, cycle, source, forward, waits, expect):
        self.trk = trk
        self.line = line
        self.accept_cycle = cycle
        self.source = source
        self.forward = forward
        self.waits = waits
        self.expect = expect
        self.path = None
        self.ar_cycle = None
        self.ar_resp = None
        self.poisoned = False
        self.beats = 0
        self.errs = []
        # A forward takes its error flag once: the table part when it decides, two cycles
        # after it is accepted, and the entry's mark at its first buffer read, which falls
        # between the decision and beat 0 leaving the port
        self.table_hit = None
        self.marks = set()
        self.first_err = None


class FlushJob:
    """A flush wait and the writes it waits for

    These are the writes of its line still pending in the cycle it is accepted
    (claimed, and neither cancelled nor answered on B in an earlier cycle), and
    the claims of its line made in its decide window. The completion carries
    err when any of them was answered with SLVERR or DECERR.
    """

    def __init__(self, trk, line, cycle, waits):
        self.trk = trk
        self.line = line
        self.accept_cycle = cycle
        self.sent_cycle = cycle
        self.waits = waits
        self.err = None
        # Across the sends of a flush told to wait: the error flags of its answers and of the
        # retirements that woke it, and how many sends came before this one
        self.err_seen = 0
        self.woken_err = 0
        self.sends = 0

    @property
    def expected_err(self):
        return any(is_error(write.b_resp) for write in self.waits) or bool(self.woken_err)


class MemModel:
    """Expected behaviour of the memory port, fed with the transfers seen at its ports

    The model keeps every claim of a writeback buffer entry in claim order per
    line. The latest value of a line is the data of its newest claim that was
    not cancelled, else what memory held when the model was last reset. An
    entry forwards a line while it holds that line's newest claim and has not
    been claimed again.

    A cancel comes from the eviction port or the tracker port and does the
    same from either. It is no tracker job: it gets no completion, holds no
    place among the read and flush jobs, and leaves its tracker free for its
    next job. The two ports share one cancel per cycle. A cancel is taken in
    the cycle it is presented unless the other port's cancel is taken in that
    cycle, and when both ports present one, the port whose cancel was taken
    less recently wins, so a cancel waits at most one cycle.
    """

    def __init__(self, memory_line, log):
        self.memory_line = memory_line
        self.log = log
        self.errors = []
        self.flush_bound = None
        self.reset(0)
        self.stats = defaultdict(int)

    # State

    def reset(self, cycle):
        self.entries = {}
        self.history = defaultdict(list)
        self.reads = {}
        self.flushes = {}
        # Jobs told to wait for a write of their line, and the flush state kept across their sends
        self.held = {}
        self.flush_chains = {}
        self.retirements = []
        self.expected_errors = []
        self.expected_failures = []
        self.freed_expected = []
        self.lookup_changes = defaultdict(list)
        self.pending_cancels = []
        self.last_cancel_port = None
        self.seq = 0
        self.reset_cycle = cycle
        # Poisoned-line table: per entry the line and the cycles in which it is valid
        self.poison_slots = [None] * NUM_POISON
        self.poison_events = []
        self.poison_pending = []
        self.poison_failed = []
        self.poison_kills = {}
        # Failed lines entering the table, which an AR of the same cycle matches
        self.poison_entering = {}
        self.poison_marks = defaultdict(list)
        # Lines leaving the table after a good write, which an AR of the same cycle no longer
        # matches, and the writes answered OKAY in response order
        self.poison_leaving = {}
        self.answered = []

    def fail(self, cycle, text):
        message = f"cycle {cycle}: {text}"
        self.errors.append(message)
        self.log.error(message)

    def newest(self, line):
        writes = self.history.get(line)
        return writes[-1] if writes else None

    def source_write(self, line):
        for write in reversed(self.history.get(line, [])):
            if not write.cancelled:
                return write
        return None

    def forward_write(self, line):
        write = self.newest(line)
        if write is None or write.cancelled or write.reused_cycle is not None:
            return None
        return write

    def pending_writes(self, line):
        return [w for w in self.history.get(line, []) if not w.retired]

    def pending_count(self):
        return sum(1 for writes in self.history.values() for w in writes if not w.retired)

    def lookup_hit(self, line):
        return bool(self.pending_writes(line)) or self.forward_write(line) is not None

    def line_value(self, line):
        source = self.source_write(line)
        if source is None:
            return self.memory_line(line), None
        return list(source.data), source

    def busy_trackers(self):
        return set(self.reads) | set(self.flushes) | set(self.held)

    def _changed(self, cycle, line):
        self.lookup_changes[line].append(cycle)

    # Writeback buffer side

    def claim(self, cycle, entry, line):
        previous = self.entries.get(entry)
        if previous is not None and not previous.cancelled and previous.w_done_cycle is None:
            self.fail(cycle, f"entry {entry} offered while {previous} still waits for its write data")
        if previous is not None:
            previous.reused_cycle = cycle
            self._changed(cycle, previous.line)
        self.seq += 1
        write = Write(self.seq, entry, line, cycle)
        self.entries[entry] = write
        self.history[line].append(write)
        self._changed(cycle, line)
        for job in self.flushes.values():
            if job.line == line and cycle - job.sent_cycle <= FLUSH_DECIDE_WINDOW:
                job.waits.append(write)
        if self.pending_count() > NUM_PWT:
            self.fail(cycle, f"claim accepted with {NUM_PWT} writes already pending")
        self.stats["claims"] += 1
        return write

    def wbb_write(self, cycle, entry, beat, data, poison):
        write = self.entries.get(entry)
        if write is None or write.cancelled:
            self.fail(cycle, f"testbench wrote entry {entry}, which holds no claim")
            return
        if poison and not write.poison:
            self.poison_insert(cycle, write.line)
        write.data[beat] = data
        write.data_cycle[beat] = cycle
        write.poison = write.poison or poison

    def cancel(self, cycle, entry, port="ev"):
        write = self.entries.get(entry)
        if write is None or write.cancelled or write.reused_cycle is not None:
            self.fail(cycle, f"testbench cancelled entry {entry}, which holds no claim")
            return
        if any(pending is write for _, pending in self.pending_cancels):
            self.fail(cycle, f"testbench cancelled {write} twice")
            return
        write.cancel_port = port
        self.pending_cancels.append((cycle, write))
        self.stats[f"cancels_taken_{port}"] += 1

    def cancel_offers(self, cycle, offered, taken):
        """Check which cancels the ports took in a cycle, given per port whether one was presented and taken"""
        if cycle <= self.reset_cycle + PORTS_CLOSED_CYCLES:
            return
        winners = [port for port in CANCEL_PORTS if offered[port] and taken[port]]
        losers = [port for port in CANCEL_PORTS if offered[port] and not taken[port]]
        if len(winners) > 1:
            self.fail(cycle, "cancels taken from both ports in one cycle")
        for port in losers:
            if not winners:
                self.fail(cycle, f"cancel on the {port} port not taken, and no other cancel taken")
        if winners and losers:
            self.stats["cancel_contests"] += 1
            self.stats[f"cancel_contests_won_{winners[0]}"] += 1
            if winners[0] == self.last_cancel_port:
                self.fail(cycle, f"the {winners[0]} port won a cancel contest although its cancel was taken last")
        if winners:
            self.last_cancel_port = winners[0]

    def resolve_cancels(self, cycle):
        # A cancel takes effect in the cycle after it is accepted, unless the write
        # address was issued by then, in which case the write goes on to memory
        resolved = []
        for item in [item for item in self.pending_cancels if item[0] < cycle]:
            self.pending_cancels.remove(item)
            accepted, write = item
            resolved.append(write)
            if write.aw_cycle is not None and write.aw_cycle <= accepted + 1:
                self.stats["cancels_too_late"] += 1
                continue
            write.cancel_cycle = accepted + 1
            self._changed(cycle, write.line)
            self.freed_expected.append((cycle, cycle + FREED_LATENCY, f"cancel of {write}"))
            self.stats["cancels"] += 1
        return resolved

    def freed(self, cycle):
        self.freed_expected = [item for item in self.freed_expected if item[0] >= cycle]

    # Jobs

    def read_job(self, cycle, trk, line):
        if trk in self.busy_trackers():
            self.fail(cycle, f"tracker {trk} given a second job")
        expect, source = self.line_value(line)
        if any(beat is None for beat in expect):
            self.fail(cycle, f"testbench read line {line:#x} before its data was written")
        job = ReadJob(trk, line, cycle, source, self.forward_write(line), self.pending_writes(line), expect)
        self.reads[trk] = job
        self.stats["reads"] += 1
        return job

    def flush_job(self, cycle, trk, line):
        if trk in self.busy_trackers():
            self.fail(cycle, f"tracker {trk} given a second job")
        job = self.flush_chains.pop(trk, None)
        if job is None:
            job = FlushJob(trk, line, cycle, self.pending_writes(line))
        else:
            # A flush sent again keeps what its earlier sends waited for and the errors they saw
            job.waits += [write for write in self.pending_writes(line) if write not in job.waits]
            job.sent_cycle = cycle
            job.sends += 1
        self.flushes[trk] = job
        self.stats["flushes"] += 1
        return job

    def _forward_taken(self, job):
        write = job.forward
        return write.reused_cycle is not None and write.reused_cycle <= job.accept_cycle + FORWARD_DECIDE_WINDOW

    def ar(self, cycle, trk, addr):
        job = self.reads.get(trk)
        if job is None:
            self.fail(cycle, f"AXI read for tracker {trk}, which has no read job")
            return None
        if job.ar_cycle is not None:
            self.fail(cycle, f"second AXI read for tracker {trk}")
        if addr != job.line << LINE_SHIFT:
            self.fail(cycle, f"AXI read address {addr:#x} for line {job.line:#x}")
        if job.forward is not None and not self._forward_taken(job):
            self.fail(cycle, f"AXI read of line {job.line:#x}, which forwards from entry {job.forward.entry}")
        for write in job.waits:
            if not write.retired or write.retire_cycle >= cycle:
                self.fail(cycle, f"AXI read of line {job.line:#x} before the response of {write}")
        job.ar_cycle = cycle
        job.path = "ar"
        self.stats["axi_reads"] += 1
        return job

    def ar_accept(self, cycle, trk, responses):
        job = self.reads.get(trk)
        if job is not None:
            job.ar_resp = list(responses)
            leaving = job.line in self.poison_leaving.get(cycle, ())
            job.poisoned = (self.poison_valid(cycle, job.line) and not leaving) or \
                job.line in self.poison_entering.get(cycle, ())
            if job.poisoned:
                self.stats["poisoned_reads"] += 1

    # Poisoned-line table

    def _slot_valid(self, slot, cycle):
        return slot is not None and slot["from"] <= cycle and (slot["until"] is None or cycle < slot["until"])

    def poison_table(self, cycle):
        """Valid bit and line of every entry as the port shows them in a cycle"""
        return [(slot["line"] if self._slot_valid(slot, cycle) else None) for slot in self.poison_slots]

    def poison_valid(self, cycle, line):
        return line in self.poison_table(cycle)

    def poison_insert(self, cycle, line):
        # The insert reaches the table in the cycle after the buffer write, and from then on no
        # write of the line that is still pending clears it
        self.poison_pending.append({"cycle": cycle + 1, "line": line})
        self.poison_marks[line].append(cycle + 1)

    def _free_slots(self, cycle):
        # Entries free before this cycle's removals and not taken by an insert of this cycle
        return [index for index, value in enumerate(self.poison_table(cycle))
                if value is None and not (self.poison_slots[index] or {}).get("from") == cycle + 1]

    def _poison_fail_enter(self, cycle, line):
        # A failed write's line enters in the cycle of its failed-write report, ahead of a
        # poisoned buffer line of the same cycle. A removal in that cycle does not drop it, and
        # no poisoned-line report is made.
        if line in self.poison_table(cycle):
            self.stats["poison_fail_present"] += 1
            return
        free = self._free_slots(cycle)
        if not free:
            self.stats["poison_fail_full"] += 1
            return
        self.poison_slots[free[0]] = {"line": line, "from": cycle + 1, "until": None}
        self.poison_entering = {cycle: self.poison_entering.get(cycle, set()) | {line}}
        self.stats["poison_fail_entries"] += 1

    def _poison_enter(self, cycle, line, failed=()):
        # The table takes the line a cycle after the insert reaches it, into the lowest entry
        # free in the insert's cycle, and reports it in the same cycle. A removal of the line
        # in the insert's cycle drops it, but the report still stands.
        table = self.poison_table(cycle)
        full = False
        if line not in table and line not in failed:
            free = self._free_slots(cycle)
            if not free:
                full = True
                self.stats["poison_full"] += 1
            elif line in self.poison_kills.get(cycle, ()):
                self.stats["poison_inserts_killed"] += 1
            else:
                self.poison_slots[free[0]] = {"line": line, "from": cycle + 1, "until": None}
                self.stats["poison_entries"] += 1
        self.poison_events.append({"cycle": cycle + 1, "full": full, "line": line})

    def _poison_drop(self, cycle, index):
        slot = self.poison_slots[index]
        if self._slot_valid(slot, cycle):
            slot["until"] = cycle + 1
            self._unpoison(cycle, slot["line"])

    def _unpoison(self, cycle, line):
        # Buffer entries holding the line lose their poison, except one written this cycle
        for write in self.entries.values():
            if write.line == line and write.data_cycle[0] != cycle and write.data_cycle[1] != cycle:
                write.poison = False

    def poison_kill(self, cycle, line):
        self.stats["poison_kills"] += 1
        self.poison_kills.setdefault(cycle, []).append(line)
        for index, slot in enumerate(self.poison_slots):
            if self._slot_valid(slot, cycle) and slot["line"] == line:
                self._poison_drop(cycle, index)
                return
        self._unpoison(cycle, line)

    def poison_clear(self, cycle, index):
        self.stats["poison_clears"] += 1
        self._poison_drop(cycle, index)

    def poison_check(self, cycle, evt_valid, evt_full, evt_line, valid, lines):
        failed = list(self.poison_failed)
        self.poison_failed = []
        for line in failed:
            self._poison_fail_enter(cycle, line)
        for insert in [insert for insert in self.poison_pending if insert["cycle"] == cycle]:
            if failed:
                self.stats["poison_fail_with_insert"] += 1
            self._poison_enter(cycle, insert["line"], failed)
        self.poison_pending = [insert for insert in self.poison_pending if insert["cycle"] > cycle]
        self.poison_kills.pop(cycle, None)
        due = [event for event in self.poison_events if event["cycle"] == cycle]
        self.poison_events = [event for event in self.poison_events if event["cycle"] > cycle]
        if len(due) > 1:
            self.fail(cycle, "two poisoned-line reports due in one cycle")
        if due and not evt_valid:
            self.fail(cycle, f"no poisoned-line report for line {due[0]['line']:#x}")
        elif evt_valid and not due:
            self.fail(cycle, f"poisoned-line report of line {evt_line:#x} not expected")
        elif due:
            if bool(evt_full) != due[0]["full"] or evt_line != due[0]["line"]:
                self.fail(cycle, f"poisoned-line report full {evt_full} line {evt_line:#x}, expected full "
                                 f"{int(due[0]['full'])} line {due[0]['line']:#x}")
            self.stats["poison_reports"] += 1
        self._sample_forwards(cycle)
        for index, line in enumerate(self.poison_table(cycle)):
            shown = (valid >> index) & 1
            if shown != (line is not None):
                self.fail(cycle, f"poisoned-line entry {index} valid {shown}, expected {int(line is not None)}")
            elif line is not None and lines[index] != line:
                self.fail(cycle, f"poisoned-line entry {index} holds {lines[index]:#x}, expected {line:#x}")

    def _sample_forwards(self, cycle):
        for job in self.reads.values():
            if job.forward is None or job.path == "ar" or job.beats > 0:
                continue
            if cycle == job.accept_cycle + FORWARD_DECIDE_WINDOW:
                job.table_hit = self.poison_valid(cycle, job.line)
            if cycle >= job.accept_cycle + FORWARD_DECIDE_WINDOW:
                job.marks.add(job.forward.poison)

    def _forward_err(self, cycle, job, beat, err):
        # Beat 1 repeats beat 0. Beat 0 is exact unless the entry's mark changed while the
        # forward could have taken it.
        if beat == 1:
            return job.first_err
        self._sample_forwards(cycle)
        allowed = {bool(job.table_hit) or mark for mark in job.marks} or {False}
        if len(allowed) > 1:
            self.stats["forward_flag_either"] += 1
            return bool(err)
        return allowed.pop()

    def r_last(self, cycle, trk, responses):
        job = self.reads.get(trk)
        if job is None:
            return
        if any(is_error(resp) for resp in responses):
            self.expected_errors.append(
                {"write": False, "addr": job.line << LINE_SHIFT, "from": cycle, "until": None, "trk": trk}
            )

    def fill(self, cycle, trk, beat, err, data):
        job = self.reads.get(trk)
        if job is None:
            self.fail(cycle, f"fill beat for tracker {trk}, which has no read job")
            return
        if beat != job.beats:
            self.fail(cycle, f"fill beat {beat} for tracker {trk} where beat {job.beats} was due")
        if job.path is None:
            job.path = "fwd"
            if job.forward is None:
                self.fail(cycle, f"line {job.line:#x} filled without an AXI read, but no entry forwards it")
            self.stats["forwards"] += 1
        if job.path == "fwd":
            expect_err = self._forward_err(cycle, job, beat, err) if job.forward is not None else False
            if beat == 0:
                job.first_err = bool(err)
            if expect_err:
                self.stats["poisoned_forwards"] += 1
        else:
            responses = job.ar_resp or [AXI_RESP_OKAY] * BEATS
            expect_err = is_error(responses[beat]) or job.poisoned
        job.errs.append(bool(err))
        if bool(err) != bool(expect_err):
            self.fail(cycle, f"fill beat {beat} of tracker {trk} err {err}, expected {int(expect_err)}")
        if not expect_err and data != job.expect[beat]:
            self.fail(
                cycle,
                f"fill beat {beat} of tracker {trk} line {job.line:#x} ({job.path}) data "
                f"{data:#x}, expected {job.expect[beat]:#x}",
            )
        job.beats += 1
        if job.beats == BEATS:
            del self.reads[trk]
            for item in self.expected_errors:
                if item.get("trk") == trk and item["until"] is None and not item["write"]:
                    item["until"] = cycle + ERROR_LATENCY
        return job

    def retired(self, cycle, line, err):
        self.retirements.append((cycle, line, int(err)))
        self.stats["retirements"] += 1
        # A cancel retires two cycles after it takes effect, and write responses retire in the
        # order they were taken
        if any(write.cancelled and write.cancel_cycle + 2 == cycle for write in self.history.get(line, [])):
            return
        if not self.answered or self.answered[0].line != line:
            self.fail(cycle, f"retirement of line {line:#x} announced, but no response of it is due")
            return
        write = self.answered.pop(0)
        if bool(err) != is_error(write.b_resp):
            self.fail(cycle, f"retirement of {write} announced with err {err}, but it was answered {write.b_resp}")
        elif not err:
            self._poison_okay(cycle, write)

    def _poison_okay(self, cycle, write):
        # A write of sound data answered OKAY takes its line out of the table in the cycle of
        # its announcement. A poisoned beat of the line written while it waited keeps it, and
        # so does a poisoned buffer line of it entering in this cycle.
        retire = cycle - 1
        if any(write.claim_cycle < mark <= retire for mark in self.poison_marks[write.line]):
            self.stats["poison_okay_kept"] += 1
            return
        if any(insert["cycle"] == cycle and insert["line"] == write.line for insert in self.poison_pending):
            self.stats["poison_okay_beside_insert"] += 1
            return
        self.poison_leaving = {cycle: self.poison_leaving.get(cycle, set()) | {write.line}}
        for slot in self.poison_slots:
            if self._slot_valid(slot, cycle) and slot["line"] == write.line:
                slot["until"] = cycle + 1
                self.stats["poison_okay_removals"] += 1
        self.stats["poison_okay"] += 1

    def mem_wait(self, cycle, trk, is_read, err):
        """A job told to wait for a write of its line, which must still be pending"""
        jobs = self.reads if is_read else self.flushes
        job = jobs.pop(trk, None)
        if job is None:
            self.fail(cycle, f"wait answer for tracker {trk}, which has no {'read' if is_read else 'flush'} job")
            return None
        sent = job.sent_cycle if isinstance(job, FlushJob) else job.accept_cycle
        if cycle != sent + WAIT_ANSWER_CYCLES:
            self.fail(cycle, f"wait answer for tracker {trk} {cycle - sent} cycles after its job")
        if is_read:
            if err:
                self.fail(cycle, f"read of tracker {trk} told to wait with err")
            if job.forward is not None and not self._forward_taken(job):
                self.fail(cycle, f"read of line {job.line:#x} told to wait, though entry {job.forward.entry} forwards it")
        else:
            job.err_seen |= int(err)
            self.flush_chains[trk] = job
        # Writes answered shortly before the job can still sit in the response pipeline
        recent = [write for write in self.history.get(job.line, [])
                  if not write.retired or write.retire_cycle >= sent - RESPONSE_PIPE_SLACK]
        if not recent:
            self.fail(cycle, f"tracker {trk} told to wait for line {job.line:#x}, which has no pending write")
        self.held[trk] = job
        self.stats["waits_read" if is_read else "waits_flush"] += 1
        return job

    def woken(self, cycle, trk, err):
        job = self.held.pop(trk)
        self.stats["wakes"] += 1
        if isinstance(job, FlushJob):
            job.woken_err |= int(err)
            job.err_seen |= int(err)

    def mdone(self, cycle, trk, kind, err, flush_kind):
        job = self.flushes.pop(trk, None)
        if job is None:
            self.fail(cycle, f"memory completion for tracker {trk}, which has no flush wait")
            return None
        if kind != flush_kind:
            self.fail(cycle, f"flush completion of tracker {trk} with kind {kind}")
        if cycle != job.sent_cycle + WAIT_ANSWER_CYCLES:
            self.fail(cycle, f"flush completion for tracker {trk} {cycle - job.sent_cycle} cycles after its job")
        job.err = int(err) | job.err_seen
        last = job.sent_cycle
        for write in job.waits:
            if not write.retired or write.retire_cycle >= cycle:
                self.fail(cycle, f"flush of line {job.line:#x} completed before the response of {write}")
            else:
                last = max(last, write.retire_cycle)
        if job.err != job.expected_err:
            failed = [write for write in job.waits if is_error(write.b_resp)]
            self.fail(
                cycle,
                f"flush of line {job.line:#x} (tracker {trk}) completed with err {job.err}, expected "
                f"{int(job.expected_err)}; failed writes waited for: {failed or 'none'}",
            )
        self.stats["flush_errors"] += job.err
        if self.flush_bound is not None and cycle - last > self.flush_bound:
            self.fail(cycle, f"flush of line {job.line:#x} completed {cycle - last} cycles after its last write")
        return job

    # AXI write side

    def aw(self, cycle, awid, addr):
        write = self.entries.get(awid)
        if write is None or write.cancelled or write.aw_cycle is not None:
            self.fail(cycle, f"AXI write address with ID {awid}, whose entry has no write to issue")
            return None
        if addr != write.line << LINE_SHIFT:
            self.fail(cycle, f"AXI write address {addr:#x} for {write}")
        if write.data_cycle[0] is None or write.data_cycle[0] >= cycle:
            self.fail(cycle, f"AXI write address of {write} before its first beat was written")
        for older in self.history[write.line]:
            if older is write:
                break
            if not older.retired or older.retire_cycle >= cycle:
                self.fail(cycle, f"AXI write of line {write.line:#x} issued before the response of {older}")
        write.aw_cycle = cycle
        self.stats["axi_writes"] += 1
        return write

    def w_beat(self, cycle, write, beat, data, last):
        if last != (beat == BEATS - 1):
            self.fail(cycle, f"WLAST {int(last)} on beat {beat} of {write}")
        if write.data_cycle[beat] is None or write.data_cycle[beat] >= cycle:
            self.fail(cycle, f"W beat {beat} of {write} sent before it was written")
        elif data != write.data[beat]:
            self.fail(cycle, f"W beat {beat} of {write} data {data:#x}, expected {write.data[beat]:#x}")
        write.w_beats += 1
        if write.w_beats == BEATS:
            write.w_done_cycle = cycle
            pinned = any(
                job.forward is write and job.path != "ar" and job.beats < BEATS for job in self.reads.values()
            )
            if not pinned:
                self.freed_expected.append((cycle, cycle + FREED_LATENCY, f"write data of {write}"))

    def b(self, cycle, write, resp):
        write.b_cycle = cycle
        write.b_resp = resp
        self._changed(cycle, write.line)
        self.answered.append(write)
        if is_error(resp):
            self.expected_errors.append(
                {"write": True, "addr": write.line << LINE_SHIFT, "from": cycle, "until": cycle + ERROR_LATENCY}
            )
            self.expected_failures.append({"line": write.line, "from": cycle, "until": cycle + ERROR_LATENCY})

    # Error reports and lookups

    def mem_err(self, cycle, write, addr):
        for item in self.expected_errors:
            if item["write"] == bool(write) and item["addr"] == addr and item["from"] <= cycle:
                self.expected_errors.remove(item)
                self.stats["error_reports"] += 1
                return
        self.fail(cycle, f"unexpected error report write={int(write)} address {addr:#x}")

    def write_failed(self, cycle, line):
        for item in self.expected_failures:
            if item["line"] == line and item["from"] < cycle:
                self.expected_failures.remove(item)
                self.stats["write_failures"] += 1
                self.poison_failed.append(line)
                return
        self.fail(cycle, f"unexpected failed-write report for line {line:#x}")

    def lookup(self, s1_cycle, line, hit):
        expected = self.lookup_hit(line)
        quiet = all(abs(change - s1_cycle) > 3 for change in self.lookup_changes.get(line, []))
        if quiet and bool(hit) != expected:
            self.fail(s1_cycle + 1, f"lookup of line {line:#x} answered {int(hit)}, expected {int(expected)}")
        self.stats["lookups_checked" if quiet else "lookups_skipped"] += 1

    def check_deadlines(self, cycle):
        for item in list(self.expected_errors):
            if item["until"] is not None and cycle > item["until"]:
                self.fail(cycle, f"missing error report write={int(item['write'])} address {item['addr']:#x}")
                self.expected_errors.remove(item)
        for item in list(self.expected_failures):
            if cycle > item["until"]:
                self.fail(cycle, f"missing failed-write report for line {item['line']:#x}")
                self.expected_failures.remove(item)
        for item in list(self.freed_expected):
            if cycle > item[1]:
                self.fail(cycle, f"no freed pulse after {item[2]}")
                self.freed_expected.remove(item)

    def idle(self):
        return (not self.reads and not self.flushes and not self.held and not self.poison_pending and not self.poison_events
                and not self.poison_failed and not self.answered)
