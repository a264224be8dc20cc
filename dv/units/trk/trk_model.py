# Tracker reference model

from dataclasses import dataclass, field

from tb.params import Params, load

P = Params(load(files=("apl_cfg.vh", "apl_state.vh", "apl_msg.vh", "apl_job.vh")))

I, S, E, O, M = P.HST_I, P.HST_S, P.HST_E, P.HST_O, P.HST_M
RS, RU, CU = P.REQ_READ_SHARED, P.REQ_READ_UNIQUE, P.REQ_CLEAN_UNIQUE
WB, EC = P.REQ_WRITE_BACK, P.REQ_EVICT_CLEAN
CS, CI, MI = P.REQ_CLEAN_SHARED, P.REQ_CLEAN_INVALID, P.REQ_MAKE_INVALID
AT = P.REQ_ATOMIC
READS = (RS, RU, CU)
EVICTIONS = (WB, EC)
# Comps of requests completed at S4 that the slice queues after freeing their trackers
DONE_DEPTH = 4
# Cycles from a B response on the memory port (accept, match, error take) to its failed-write report
WFAIL_LAG = 3
OP_NAMES = {RS: "ReadShared", RU: "ReadUnique", CU: "CleanUnique", WB: "WriteBack", EC: "EvictClean",
            CS: "CleanShared", CI: "CleanInvalid", MI: "MakeInvalid", AT: "Atomic"}
STATE_NAMES = {I: "I", S: "S", E: "E", O: "O", M: "M"}
GRANT_NAMES = {P.GRANT_S: "S", P.GRANT_E: "E", P.GRANT_M: "M"}

MODE_NAMES = {
    P.STM_ACTIVE: "ACTIVE",
    P.STM_WAIT_LINE: "WAIT_LINE",
    P.STM_WAIT_SET: "WAIT_SET",
    P.STM_WAIT_WBB: "WAIT_WBB",
    P.STM_DONE: "DONE",
    P.STM_UPDATED: "UPDATED",
}
WAIT_MODES = (P.STM_WAIT_LINE, P.STM_WAIT_SET, P.STM_WAIT_WBB)


def fields_of(prefix, entries):
    return {name: (getattr(P, f"{prefix}_{key}_LSB"), width) for name, key, width in entries}


OP_FIELDS = fields_of("OPF", [
    ("kind", "KIND", P.OPK_W), ("op", "OP", P.REQ_OP_W), ("hart", "HART", P.HART_W),
    ("txn", "TXN", P.TXN_W), ("line", "LINE", P.LINE_W), ("granted", "GRANTED", 1),
    ("target", "TARGET", P.HART_W), ("part", "PART", P.PART_W), ("apart", "APART", P.PART_W),
    ("mask", "MASK", P.MASK_W), ("trk", "TRK", P.TRK_W), ("way", "WAY", P.WAY_W),
    ("dstate", "DSTATE", P.HST_W), ("dsharers", "DSHARERS", P.NUM_HARTS),
])

START_FIELDS = fields_of("STF", [
    ("trk", "TRK", P.TRK_W), ("mode", "MODE", P.STM_W), ("holder", "HOLDER", P.TRK_W),
    ("op", "OP", P.REQ_OP_W), ("hart", "HART", P.HART_W), ("txn", "TXN", P.TXN_W),
    ("line", "LINE", P.LINE_W), ("granted", "GRANTED", 1), ("target", "TARGET", P.HART_W),
    ("part", "PART", P.PART_W), ("apart", "APART", P.PART_W), ("mask", "MASK", P.MASK_W),
    ("hit", "HIT", 1), ("alloc", "ALLOC", 1), ("way", "WAY", P.WAY_W), ("ostate", "OSTATE", P.HST_W),
    ("osharers", "OSHARERS", P.NUM_HARTS), ("nstate", "NSTATE", P.HST_W),
    ("nsharers", "NSHARERS", P.NUM_HARTS), ("snp_valid", "SNP_VALID", 1), ("snp_op", "SNP_OP", P.SNP_OP_W),
    ("snp_harts", "SNP_HARTS", P.NUM_HARTS), ("src", "SRC", P.SRC_W), ("pull", "PULL", 1),
    ("resp", "RESP", P.RK_W), ("grant", "GRANT", P.GRANT_W), ("ack", "ACK", 1), ("wb", "WB", 1),
    ("flush_wait", "FLUSH_WAIT", 1), ("err", "ERR", 1), ("deposit", "DEPOSIT", 1),
    ("vic_valid", "VIC_VALID", 1), ("vic_line", "VIC_LINE", P.LINE_W), ("vic_state", "VIC_STATE", P.HST_W),
    ("vic_sharers", "VIC_SHARERS", P.NUM_HARTS), ("wbb_valid", "WBB_VALID", 1), ("wbb", "WBB", P.WBB_W),
])

DJOB_FIELDS = fields_of("DJF", [
    ("kind", "KIND", P.DJK_W), ("trk", "TRK", P.TRK_W), ("line", "LINE", P.LINE_W), ("way", "WAY", P.WAY_W),
    ("hart", "HART", P.HART_W), ("txn", "TXN", P.TXN_W), ("grant", "GRANT", P.GRANT_W), ("err", "ERR", 1),
    ("wbb", "WBB", P.WBB_W), ("to_hart", "TO_HART", 1), ("to_array", "TO_ARRAY", 1),
])
DDONE_FIELDS = fields_of("DDF", [("kind", "KIND", P.DJK_W), ("trk", "TRK", P.TRK_W), ("err", "ERR", 1)])
SJOB_FIELDS = fields_of("SJF", [
    ("trk", "TRK", P.TRK_W), ("op", "OP", P.SNP_OP_W), ("line", "LINE", P.LINE_W),
    ("harts", "HARTS", P.NUM_HARTS), ("fwd_hart", "FWD_HART", P.HART_W), ("fwd_txn", "FWD_TXN", P.TXN_W),
])
SDONE_FIELDS = fields_of("SDF", [
    ("trk", "TRK", P.TRK_W), ("src", "SRC", P.SJS_W), ("imask", "IMASK", P.NUM_HARTS), ("fwd", "FWD", 1),
    ("data", "DATA", 1), ("dirty", "DIRTY", 1),
])
MJOB_FIELDS = fields_of("MJF", [
    ("kind", "KIND", P.MJK_W), ("trk", "TRK", P.TRK_W), ("line", "LINE", P.LINE_W), ("wbb", "WBB", P.WBB_W),
])
MDONE_FIELDS = fields_of("MDF", [("kind", "KIND", P.MJK_W), ("trk", "TRK", P.TRK_W), ("err", "ERR", 1),
                                 ("wait", "WAIT", 1)])
EDONE_FIELDS = fields_of("EDF", [("kind", "KIND", P.EDK_W), ("trk", "TRK", P.TRK_W)])
REVT_FIELDS = fields_of("REF", [
    ("op", "OP", P.RSPI_OP_W), ("hart", "HART", P.HART_W), ("trk", "TRK", P.TRK_W), ("state", "STATE", 1),
    ("fwd", "FWD", 1),
])
RSPO_FIELDS = fields_of("RSPOF", [
    ("op", "OP", P.RSPO_OP_W), ("hart", "HART", P.HART_W), ("txn", "TXN", P.TXN_W), ("trk", "TRK", P.TRK_W),
    ("grant", "GRANT", P.GRANT_W), ("err", "ERR", 1),
])


def pack(fields, values):
    word = 0
    for name, value in values.items():
        lsb, width = fields[name]
        assert 0 <= value < (1 << width), f"{name} = {value:#x} does not fit {width} bits"
        word |= value << lsb
    return word


def unpack(fields, word):
    return {name: (word >> lsb) & ((1 << width) - 1) for name, (lsb, width) in fields.items()}


def bits(mask):
    return [index for index in range(P.NUM_HARTS) if mask >> index & 1]


# Plan table, used to make realistic start records

def plan(op, hart, hit, state, sharers, look_hit, fence_miss=False):
    """Start fields of the home transition for one request, as the unit contract gives them"""
    req = 1 << hart
    listed = bool(sharers & req)
    others = sharers & ~req
    miss = (not hit) or state == I
    out = dict(nstate=I if miss else state, nsharers=0 if miss else sharers, snp_valid=0, snp_op=P.SNP_INVALID,
               snp_harts=0, src=P.SRC_NONE, pull=0, resp=P.RK_COMP, grant=P.GRANT_NONE, ack=0, wb=0,
               flush_wait=0, err=0, deposit=0, alloc=0)

    def snoop(snp_op, harts):
        if harts:
            out.update(snp_valid=1, snp_op=snp_op, snp_harts=harts)

    def read(src, grant, nstate, nsharers):
        out.update(src=src, resp=P.RK_COMP_DATA, grant=grant, ack=1, nstate=nstate, nsharers=nsharers)

    if op == AT:
        # Answered by the atomic job, never complete at S4, and the requester ends with no copy
        out.update(resp=P.RK_ATOMIC)
        if fence_miss:
            out.update(err=1)
        elif miss:
            out.update(alloc=1, src=P.SRC_MEM, nstate=M, nsharers=0)
        else:
            out.update(nstate=M, nsharers=0)
            if state in (S, E, O):
                snoop(P.SNP_INVALID, sharers)
            if state == E:
                out.update(deposit=1)
    elif fence_miss:
        out.update(err=1)
        if op in READS:
            out.update(resp=P.RK_COMP_DATA, ack=1)
    elif op in READS and miss:
        read(P.SRC_MEM, P.GRANT_E, E, req)
        out.update(alloc=1)
    elif op == RS:
        if state == S and not sharers:
            read(P.SRC_ARRAY, P.GRANT_E, E, req)
        elif state == E and not listed:
            read(P.SRC_FWD, P.GRANT_NONE, O, sharers | req)
            out.update(resp=P.RK_NONE, deposit=1)
            snoop(P.SNP_SHARED_FWD, sharers)
        elif state == E:
            read(P.SRC_ARRAY, P.GRANT_M, E, req)
        elif state == M:
            read(P.SRC_ARRAY, P.GRANT_S, O, req)
        else:
            read(P.SRC_ARRAY, P.GRANT_S, state, sharers | req)
    elif op == RU or (op == CU and not listed):
        if state == E and not listed:
            read(P.SRC_FWD, P.GRANT_NONE, E, req)
            out.update(resp=P.RK_NONE)
            snoop(P.SNP_UNIQUE_FWD, sharers)
        else:
            grant = P.GRANT_E if state == S else P.GRANT_M
            read(P.SRC_ARRAY, grant, E, req)
            if state in (S, O):
                snoop(P.SNP_INVALID, others)
    elif op == CU:
        out.update(resp=P.RK_COMP, grant=P.GRANT_M if state == O else P.GRANT_E, ack=1, nstate=E, nsharers=req)
        snoop(P.SNP_INVALID, others)
    elif op == WB and listed and state == E:
        out.update(pull=1, nstate=M, nsharers=0)
    elif op in (WB, EC):
        if listed:
            out.update(nsharers=others)
            if state == E:
                out.update(nstate=S)
            elif state == O and not others:
                out.update(nstate=M)
    elif op == CS:
        out.update(flush_wait=int(look_hit))
        if miss:
            pass
        elif state == E:
            out.update(deposit=1, wb=1, flush_wait=1, nstate=S)
            snoop(P.SNP_CLEAN, sharers)
        elif state in (O, M):
            out.update(wb=1, flush_wait=1, nstate=S)
    elif op == CI:
        out.update(flush_wait=int(look_hit))
        if not miss:
            out.update(nstate=I, nsharers=0)
            snoop(P.SNP_INVALID, sharers)
            if state == E:
                out.update(deposit=1, wb=1, flush_wait=1)
            elif state in (O, M):
                out.update(wb=1, flush_wait=1)
    elif op == MI:
        out.update(flush_wait=int(look_hit))
        if not miss:
            out.update(nstate=I, nsharers=0)
            snoop(P.SNP_MAKE_INVALID, sharers)
    out["complete"] = not (out["snp_valid"] or out["pull"] or out["wb"] or out["flush_wait"] or out["alloc"]
                           or out["ack"] or out["src"] != P.SRC_NONE or out["resp"] in (P.RK_COMP_DATA, P.RK_ATOMIC))
    return out


class ModelError(AssertionError):
    pass


def check(condition, message):
    if not condition:
        raise ModelError(message)


# Steps of one tracker

@dataclass
class Job:
    """A job the tracker must send, with the fields it must carry"""
    name: str
    fields: dict
    sent: int = None
    done: int = None


class Flow:
    """Every step of an active tracker, and the order between them"""

    def __init__(self, ident, start, cycle, operand=None):
        self.ident = ident
        # Operand state of an atomic, shared with its tracker
        self.operand = operand
        self.amo_failed = None
        self.rec = dict(start)
        self.started = cycle
        rec = self.rec
        self.needs = {}
        self.snoop_answer = None
        self.updated = None
        self.acked = None
        self.safe = None
        self.vic_done = None
        self.fill_err = None
        self.landed = None
        self.flush_err = 0
        self.write_err = 0
        # Memory job held for a retirement of the line: its name and the cycle of the answer
        self.mem_wait = None
        self.wakes = []
        self.dirupd_fields = None
        self.dirupd_known = False
        self.read_failed = None
        self.first_dirupd = None
        self.stale_dirupd = None
        self.read_fail_cycle = None
        self.log = []

        self.vic = bool(rec["vic_valid"])
        line = rec["line"]
        if rec["deposit"] or rec["pull"]:
            self.needs["exp_array"] = Job("EXP_ARRAY", dict(kind=P.DJK_EXP_ARRAY, trk=ident, line=line,
                                                             way=rec["way"], to_array=1))
        if rec["src"] == P.SRC_MEM:
            # An atomic's fill goes to the array only
            self.needs["exp_fill"] = Job("EXP_FILL", dict(kind=P.DJK_EXP_FILL, trk=ident, line=line,
                                                           way=rec["way"], hart=rec["hart"], txn=rec["txn"],
                                                           grant=rec["grant"], to_hart=int(rec["op"] != AT),
                                                           to_array=1))
            self.needs["read"] = Job("MJK_READ", dict(kind=P.MJK_READ, trk=ident, line=line))
        if rec["snp_valid"]:
            fields = dict(trk=ident, op=rec["snp_op"], line=line, harts=rec["snp_harts"])
            if rec["snp_op"] in (P.SNP_SHARED_FWD, P.SNP_UNIQUE_FWD):
                fields.update(fwd_hart=rec["hart"], fwd_txn=rec["txn"])
            self.needs["snoop"] = Job("snoop", fields)
        if rec["pull"]:
            self.needs["pull"] = Job("DataPull", dict(op=P.RSPO_DATA_PULL, hart=rec["hart"], txn=rec["txn"],
                                                      trk=ident))
        if rec["resp"] == P.RK_COMP_DATA and rec["src"] in (P.SRC_ARRAY, P.SRC_NONE):
            self._add_rd_hart(rec["grant"])
        if rec["resp"] == P.RK_COMP:
            self.needs["comp"] = Job("Comp", dict(op=P.RSPO_COMP, hart=rec["hart"], txn=rec["txn"], trk=ident,
                                                  grant=rec["grant"]))
        if rec["wb"] and not rec["deposit"]:
            self._add_rd_wbb()
        if rec["wb"] or rec["flush_wait"]:
            self.needs["flush"] = Job("MJK_FLUSH_WAIT", dict(kind=P.MJK_FLUSH_WAIT, trk=ident, line=line))
        if rec["resp"] == P.RK_ATOMIC:
            check(operand is not None, f"tracker {ident}: atomic plan on a tracker that pulled no operand")
            self.needs["amo"] = Job("AMO", dict(kind=P.DJK_AMO, trk=ident, line=line, way=rec["way"],
                                                hart=rec["hart"], txn=rec["txn"], err=rec["err"]))

    def is_atomic(self):
        return "amo" in self.needs

    def clean_before(self):
        """The slice copy is known to match memory: a miss, or a hit on S. An E line counts as dirty,
        because the row does not record whether its owner was granted E or M."""
        rec = self.rec
        return not rec["hit"] or rec["ostate"] == S

    def _add_rd_hart(self, grant):
        rec = self.rec
        self.needs["rd_hart"] = Job("RD_HART", dict(kind=P.DJK_RD_HART, trk=self.ident, line=rec["line"],
                                                    way=rec["way"], hart=rec["hart"], txn=rec["txn"],
                                                    grant=grant, err=rec["err"], to_hart=1))

    def _add_rd_wbb(self):
        rec = self.rec
        self.needs["rd_wbb"] = Job("RD_WBB", dict(kind=P.DJK_RD_WBB, trk=self.ident, line=rec["line"],
                                                  way=rec["way"], wbb=rec["wbb"]))

    def sent(self, key):
        job = self.needs.get(key)
        return job is not None and job.sent is not None

    def before(self, key, cycle):
        """The job was sent in an earlier cycle, or is not needed"""
        job = self.needs.get(key)
        return job is None or (job.sent is not None and job.sent < cycle)

    def done_before(self, key, cycle):
        job = self.needs.get(key)
        return job is None or (job.done is not None and job.done < cycle)

    def snooped_before(self, cycle):
        return "snoop" not in self.needs or (self.snoop_answer is not None and self.snoop_answer[0] < cycle)

    # Jobs sent by the tracker

    def take(self, key, fields, cycle):
        stale = self.stale_dirupd
        if key == "dirupd" and stale is not None and cycle >= self.read_fail_cycle and \
                all(fields.get(name) == value for name, value in stale.fields.items()):
            # Taken with the row from before the failure, so a second update follows it
            self.stale_dirupd = None
            self.order(key, cycle)
            stale.sent = cycle
            self.first_dirupd = stale
            self.log.append(f"{cycle}: {stale.name} with the row from before the failed read")
            return stale
        job = self.needs.get(key)
        check(job is not None, f"tracker {self.ident}: {key} is not part of its plan ({self.describe()})")
        check(job.sent is None, f"tracker {self.ident}: second {job.name}")
        for name, value in job.fields.items():
            check(fields.get(name) == value,
                  f"tracker {self.ident}: {job.name} {name} = {fields.get(name)}, expected {value} "
                  f"({self.describe()})")
        self.order(key, cycle)
        job.sent = cycle
        self.log.append(f"{cycle}: {job.name}")
        return job

    def order(self, key, cycle):
        ident = self.ident
        rec = self.rec
        if key in ("snoop", "pull"):
            check(self.before("exp_array", cycle),
                  f"tracker {ident}: {key} sent before its inbound data was registered with apl_data")
        if key in ("read", "flush"):
            check(self.mem_wait is None,
                  f"tracker {ident}: {key} sent again before a retirement of its line")
        if key == "rd_hart":
            check(self.snooped_before(cycle), f"tracker {ident}: data sent before every snoop answer")
        if key == "comp":
            check(self.snooped_before(cycle), f"tracker {ident}: Comp before every snoop answer")
            check(not rec["pull"] or (self.landed is not None and self.landed < cycle),
                  f"tracker {ident}: Comp before the WriteData landed")
            check(self.done_before("flush", cycle), f"tracker {ident}: Comp before the flush wait completed")
            check(self.before("pull", cycle), f"tracker {ident}: Comp before DataPull")
            check(self.before("drop_array", cycle), f"tracker {ident}: Comp before the unused deposit was dropped")
        if key == "drop_array":
            check(self.snooped_before(cycle), f"tracker {ident}: deposit dropped before the snoop answer")
        if key == "rd_wbb" and rec["deposit"]:
            check(self.snooped_before(cycle), f"tracker {ident}: write of deposited data before the snoop answer")
            check(self.landed is not None and self.landed < cycle,
                  f"tracker {ident}: write of deposited data before it landed")
        if key == "flush" and rec["wb"]:
            check(not rec["deposit"] or self.snooped_before(cycle),
                  f"tracker {ident}: flush wait before the snoop answer decided the clean write")
            check(self.done_before("rd_wbb", cycle) and self.before("cancel", cycle),
                  f"tracker {ident}: flush wait before the clean write was placed in the writeback buffer")
        if key == "dirupd":
            check(self.dirupd_known, f"tracker {ident}: directory update before its outcome was known")
            first = self.first_dirupd
            check(first is None or (first.done is not None and first.done < cycle),
                  f"tracker {ident}: second directory update before the first was done")
        if key == "amo":
            stored = self.operand["stored"]
            check(stored is not None and stored < cycle, f"tracker {ident}: atomic job before its operand was stored")
            check(self.snooped_before(cycle), f"tracker {ident}: atomic job while a holder is left")
            check(self.done_before("exp_fill", cycle), f"tracker {ident}: atomic job before the fill was written")
            check(self.before("exp_array", cycle), f"tracker {ident}: atomic job before the deposit was expected")
            check(not (rec["deposit"] and self.snoop_answer and self.snoop_answer[1]["data"]) or
                  (self.landed is not None and self.landed < cycle),
                  f"tracker {ident}: atomic job before the deposited data landed")
            check(self.before("drop_array", cycle), f"tracker {ident}: atomic job before the unused deposit was dropped")
            line_in = [self.started, self.landed, self.snoop_answer[0] if self.snoop_answer else None]
            if "exp_fill" in self.needs:
                line_in.append(self.needs["exp_fill"].done)
            self.operand["late"] = stored > max(t for t in line_in if t is not None)

    # Completions reaching the tracker

    def snoop_done(self, answer, cycle):
        check(self.sent("snoop"), f"tracker {self.ident}: snoop completion without a snoop")
        check(self.snoop_answer is None, f"tracker {self.ident}: second snoop completion")
        self.snoop_answer = (cycle, answer)
        self.needs["snoop"].done = cycle
        rec = self.rec
        if rec["snp_op"] in (P.SNP_SHARED_FWD, P.SNP_UNIQUE_FWD) and not answer["fwd"]:
            # No copy at the owner, so the home sends its own copy with grant E
            self._add_rd_hart(P.GRANT_E)
        if rec["deposit"] and rec["wb"]:
            if answer["data"]:
                self._add_rd_wbb()
            else:
                self.needs["cancel"] = Job("MJK_CANCEL", dict(kind=P.MJK_CANCEL, trk=self.ident, line=rec["line"],
                                                              wbb=rec["wbb"]))
        if rec["deposit"] and not rec["pull"] and not answer["data"]:
            # No data comes, so the array destination registered for the deposit is cleared
            self.needs["drop_array"] = Job("DROP_ARRAY", dict(kind=P.DJK_DROP_ARRAY, trk=self.ident))
        self._plan_dirupd()

    def _plan_dirupd(self):
        rec = self.rec
        state, sharers = rec["nstate"], rec["nsharers"]
        answer = self.snoop_answer[1] if self.snoop_answer else None
        if self.fill_err:
            state, sharers = I, 0
        elif answer is not None and state != I:
            if rec["snp_op"] == P.SNP_SHARED_FWD and not answer["fwd"]:
                state, sharers = E, 1 << rec["hart"]
            else:
                sharers &= ~answer["imask"]
                if state == O and not sharers:
                    state = M
        if self.read_failed:
            job = self.needs["rd_hart"].fields
            grant = job["grant"]
            if grant == P.GRANT_E:
                # The slice copy equals memory
                state, sharers = I, 0
            elif grant == P.GRANT_M:
                state, sharers = M, 0
            else:
                sharers &= ~(1 << job["hart"])
                if state == O and not sharers:
                    state = M
        # The update may go before the read of the slice copy completes. A read that fails after
        # the update was taken asks for a second one, after the first is done.
        known = ("snoop" not in self.needs or self.snoop_answer is not None) and \
            ("exp_fill" not in self.needs or self.fill_err is not None)
        if not known:
            return
        self.dirupd_known = True
        fields = dict(kind=P.OPK_DIRUPD, trk=self.ident, line=rec["line"], way=rec["way"], dstate=state,
                      dsharers=sharers)
        taken = self.needs.get("dirupd")
        if taken is not None and taken.sent is not None:
            if taken.fields != fields:
                self.first_dirupd = taken
                self.needs["dirupd"] = Job("DIRUPD", fields)
        elif (state, sharers) != (rec["nstate"], rec["nsharers"]):
            if taken is not None and taken.fields != fields and self.read_failed:
                # The tracker may have taken the older row into its issue register by the failure
                self.stale_dirupd = taken
            self.needs["dirupd"] = Job("DIRUPD", fields)
        elif taken is not None:
            del self.needs["dirupd"]

    def data_done(self, kind, err, cycle):
        ident = self.ident
        if kind == P.DJK_EXP_ARRAY:
            check(self.sent("exp_array"), f"tracker {ident}: inbound data landed without an expectation")
            check(self.landed is None, f"tracker {ident}: second line landed")
            self.landed = cycle
            self.needs["exp_array"].done = cycle
        elif kind == P.DJK_EXP_FILL:
            check(self.sent("read"), f"tracker {ident}: fill without a memory read")
            self.fill_err = bool(err)
            self.needs["exp_fill"].done = cycle
            if err and self.is_atomic():
                # A failed fill leaves nothing to update, so the job only answers with the error
                self.needs["amo"].fields["err"] = 1
            self._plan_dirupd()
        elif kind == P.DJK_RD_HART:
            check(self.sent("rd_hart"), f"tracker {ident}: read completion without a read")
            job = self.needs["rd_hart"]
            job.done = cycle
            # A double-bit error in the slice copy leaves the reader without a copy
            self.read_failed = bool(err) and not job.fields["err"] and job.fields["grant"] != P.GRANT_NONE
            self.read_fail_cycle = cycle
            self._plan_dirupd()
        elif kind == P.DJK_RD_WBB:
            check(self.sent("rd_wbb"), f"tracker {ident}: writeback read completion without a read")
            self.needs["rd_wbb"].done = cycle
        elif kind == P.DJK_AMO:
            check(self.sent("amo"), f"tracker {ident}: atomic completion without an atomic job")
            job = self.needs["amo"]
            check(job.done is None, f"tracker {ident}: second atomic completion")
            job.done = cycle
            self.amo_failed = bool(err) and not job.fields["err"]
            self.dirupd_known = True
            if self.amo_failed and self.clean_before():
                # Nothing was written and memory holds the line, so the row goes invalid
                rec = self.rec
                self.needs["dirupd"] = Job("DIRUPD", dict(kind=P.OPK_DIRUPD, trk=ident, line=rec["line"],
                                                          way=rec["way"], dstate=I, dsharers=0))
        else:
            check(False, f"tracker {ident}: data completion of kind {kind}")

    def mem_done(self, kind, err, cycle, wait=0):
        key = "read" if kind == P.MJK_READ else "flush"
        check((wait or kind == P.MJK_FLUSH_WAIT) and self.sent(key) and self.needs[key].done is None,
              f"tracker {self.ident}: unexpected memory completion")
        if key == "flush":
            self._flush_error(err)
        if wait:
            # The job goes again after the next retirement of the line
            self.mem_wait = (key, cycle)
            self.needs[key].sent = None
            self.log.append(f"{cycle}: wait for a write of the line")
            return
        self.needs["flush"].done = cycle

    def _flush_error(self, err):
        self.flush_err |= err
        if "comp" in self.needs:
            self.needs["comp"].fields["err"] = self.rec["err"] | self.flush_err | self.write_err

    def write_failed(self):
        """A write of the line failed before the Comp left"""
        comp = self.needs.get("comp")
        if comp is not None and comp.sent is None:
            self.write_err = 1
            comp.fields["err"] = 1

    def retired(self, err, cycle):
        """A write of the tracker's line retired; a job told to wait before this cycle goes again"""
        if self.mem_wait is None or self.mem_wait[1] >= cycle:
            return False
        key, answered = self.mem_wait
        self.mem_wait = None
        self.wakes.append(cycle - answered)
        self.log.append(f"{cycle}: woken by a retirement")
        if key == "flush":
            self._flush_error(err)
        return True

    def evict_done(self, kind, cycle):
        check(self.vic, f"tracker {self.ident}: eviction event without a victim")
        if kind == P.EDK_SAFE:
            check(self.safe is None, f"tracker {self.ident}: second EDK_SAFE")
            self.safe = cycle
        else:
            check(self.vic_done is None, f"tracker {self.ident}: second EDK_DONE")
            self.vic_done = cycle

    def ack(self, cycle):
        check(self.rec["ack"], f"tracker {self.ident}: CompAck for a request that needs none")
        check(self.acked is None, f"tracker {self.ident}: second CompAck")
        self.acked = cycle

    def update_done(self, cycle):
        first = self.first_dirupd
        if first is not None and first.done is None:
            first.done = cycle
            return
        check(self.sent("dirupd"), f"tracker {self.ident}: directory update acknowledged without one")
        self.needs["dirupd"].done = cycle

    # Release

    def pending(self):
        """What the tracker still waits for, empty when it may release"""
        left = []
        rec = self.rec
        for key, job in self.needs.items():
            if job.sent is None and key != "comp":
                left.append(job.name)
            elif key in ("snoop", "rd_hart", "rd_wbb", "flush", "dirupd", "exp_fill", "amo") and job.done is None:
                left.append(f"{job.name} completion")
        if rec["pull"] and self.landed is None:
            left.append("WriteData")
        if rec["deposit"] and self.snoop_answer is not None and self.snoop_answer[1]["data"] and \
                self.landed is None:
            left.append("deposit")
        if "snoop" in self.needs and not self.dirupd_known:
            left.append("outcome")
        if rec["ack"] and self.acked is None:
            left.append("CompAck")
        if self.vic and self.vic_done is None:
            left.append("EDK_DONE")
        if self.operand is not None and self.operand["stored"] is None:
            left.append("operand")
        return left

    def last_event(self):
        times = [self.started]
        for job in self.needs.values():
            times += [t for t in (job.sent, job.done) if t is not None]
        times += [t for t in (self.acked, self.vic_done, self.landed, self.safe) if t is not None]
        if self.operand is not None and self.operand["stored"] is not None:
            times.append(self.operand["stored"])
        if self.snoop_answer:
            times.append(self.snoop_answer[0])
        return max(times)

    def describe(self):
        rec = self.rec
        return (f"{OP_NAMES.get(rec['op'], rec['op'])} hart {rec['hart']} line {rec['line']:#x}, "
                f"{'hit' if rec['hit'] else 'miss'} {STATE_NAMES.get(rec['ostate'], '?')} -> "
                f"{STATE_NAMES.get(rec['nstate'], '?')}{{{rec['nsharers']:#x}}}"
                + (f", snoop {rec['snp_op']} to {rec['snp_harts']:#x}" if rec["snp_valid"] else "")
                + (", victim" if rec["vic_valid"] else ""))


# Trackers, chains and the CAM

@dataclass
class Tracker:
    ident: int
    state: str = "free"
    part: int = 0
    hart: int = 0
    granted: bool = False
    op: dict = None
    start: dict = None
    flow: Flow = None
    line: int = None
    way: int = None
    vic_line: int = None
    lookup: dict = None
    wait: dict = None
    wake_at: int = None
    comp: dict = None
    taken_at: int = 0
    in_chain: bool = False
    operand: dict = None
    write_err: bool = False
    history: list = field(default_factory=list)


class TrackerModel:
    """Checks every output of apl_trk against the rules, cycle by cycle"""

    def __init__(self, amap, quota_en, log):
        self.amap = amap
        self.quota_en = quota_en
        self.log = log
        self.cycle = 0
        self.trk = [Tracker(t) for t in range(P.NUM_TRK_ALL)]
        self.chain = {}
        self.vic_hold = {}
        self.quota = [P.NUM_TRK] * P.NUM_PARTS
        self.count = [0] * P.NUM_PARTS
        self.owed = [0] * P.NUM_HARTS
        self.waiting = [0] * P.NUM_HARTS
        self.hart_part = [0] * P.NUM_HARTS
        self.last_grant = [P.NUM_HARTS - 1] * P.NUM_PARTS
        self.rsv = 0
        self.max_rsv = 0
        self.grant_queue = []
        self.orphans = []
        self.grants = 0
        self.releases = 0
        self.replays = 0
        self.wait_history = []
        self.free_idle = 0
        self.unrsv_idle = 0
        self.evt_idle = 0
        self.direct_pending = 0
        self.last_take = None
        self.last_evt_take = None
        self.set_events = []
        self.wbb_events = []
        self.released_line = []
        self.stats = {}
        # Woken set waiters all replay, so the re-entry port can queue for a while
        self.release_bound = 200
        self.replay_bound = 600
        # Expectation and DataPull through two issue ports while every tracker competes
        self.pull_bound = 400
        # Failed write reports of each line, by cycle
        self.write_failures = {}

    def add(self, key, amount=1):
        self.stats[key] = self.stats.get(key, 0) + amount

    # Reservation side

    def free_count(self):
        return sum(1 for t in self.trk[:P.NUM_TRK] if t.state == "free")

    def evt_free_count(self):
        return sum(1 for t in self.trk[P.NUM_TRK:] if t.state == "free")

    @staticmethod
    def is_evt(ident):
        return ident >= P.NUM_TRK

    def check_reservation(self, out, quotas):
        """Compare the reservation outputs of this cycle with the counts"""
        self.quota = list(quotas)
        for hart in range(P.NUM_HARTS):
            check(bool(out["owed"] >> hart & 1) == (self.owed[hart] > 0),
                  f"owed bit of hart {hart} is {out['owed'] >> hart & 1}, {self.owed[hart]} requests owed")
        for part in range(P.NUM_PARTS):
            full = self.quota_en and self.count[part] >= self.quota[part]
            check(bool(out["part_full"] >> part & 1) == full,
                  f"partition {part} full flag {out['part_full'] >> part & 1}, count {self.count[part]}, "
                  f"quota {self.quota[part]}")
        for part in range(P.NUM_PARTS):
            held = out["counts"] >> (part * P.TRK_W) & ((1 << P.TRK_W) - 1)
            check(held == self.count[part], f"partition {part} count {held}, expected {self.count[part]}")
        check(out["evt_free_count"] == self.evt_free_count(),
              f"{out['evt_free_count']} eviction trackers free, expected {self.evt_free_count()}")
        free = self.free_count()
        unrsv = free - self.rsv
        if out["free_any"]:
            check(self.trk[out["free_id"]].state == "free",
                  f"tracker {out['free_id']} is offered but is {self.trk[out['free_id']].state}")
        if self.last_take is not None and self.last_take == self.cycle - 1 and out["free_any"]:
            check(out["free_id"] != self.last_taken_id, "the offered tracker did not change after a take")
        check(free > 0 or not out["free_any"], "a tracker is offered while none is free")
        check(unrsv > 0 or not out["free"], f"trk_free with {free} free trackers and {self.rsv} reserved")
        # A free tracker reaches the offer within a few cycles
        self.free_idle = self.free_idle + 1 if (free > 0 and not out["free_any"]) else 0
        self.unrsv_idle = self.unrsv_idle + 1 if (unrsv > 0 and not out["free"]) else 0
        check(self.free_idle <= 4, "a free tracker has not been offered for 4 cycles")
        check(self.unrsv_idle <= 4, "an unreserved free tracker has not been offered for 4 cycles")
        evt_free = self.evt_free_count()
        if out["evt_free"]:
            check(self.is_evt(out["evt_free_id"]), f"eviction offer names request tracker {out['evt_free_id']}")
            check(self.trk[out["evt_free_id"]].state == "free",
                  f"eviction tracker {out['evt_free_id']} is offered but is {self.trk[out['evt_free_id']].state}")
        if self.last_evt_take is not None and self.last_evt_take == self.cycle - 1 and out["evt_free"]:
            check(out["evt_free_id"] != self.last_evt_id, "the offered eviction tracker did not change after a take")
        if out["free_any"]:
            check(not self.is_evt(out["free_id"]), f"request offer names eviction tracker {out['free_id']}")
        self.evt_idle = self.evt_idle + 1 if (evt_free > 0 and not out["evt_free"]) else 0
        check(self.evt_idle <= 4, "a free eviction tracker has not been offered for 4 cycles")
        self.wait_history.append(list(self.waiting))
        if len(self.wait_history) > 4:
            self.wait_history.pop(0)

    def take(self, ident, granted, part, hart, cycle):
        tracker = self.trk[ident]
        check(tracker.state == "free", f"take of tracker {ident}, which is {tracker.state}")
        tracker.write_err = False
        if self.is_evt(ident):
            # An eviction tracker counts against no partition and needs no reservation
            tracker.state = "reserved"
            tracker.part = None
            tracker.hart = hart
            tracker.granted = False
            tracker.taken_at = cycle
            tracker.history = [f"{cycle}: taken by hart {hart} for an eviction"]
            self.last_evt_take = cycle
            self.last_evt_id = ident
            self.add("evt_takes")
            return
        free = self.free_count()
        if granted:
            check(self.owed[hart] > 0, f"granted resend from hart {hart}, which owes nothing")
            check(self.rsv > 0, "granted resend with no grant reservation")
            self.owed[hart] -= 1
            self.rsv -= 1
            self.count[self.hart_part[hart]] -= 1
        else:
            check(free - self.rsv > 0, f"take of a reserved tracker: {free} free, {self.rsv} reserved")
        self.count[part] += 1
        tracker.state = "reserved"
        tracker.part = part
        tracker.hart = hart
        tracker.granted = granted
        tracker.taken_at = cycle
        tracker.history = [f"{cycle}: taken by hart {hart} partition {part}"]
        self.last_take = cycle
        self.last_taken_id = ident
        self.add("takes")

    def refuse(self, hart, part):
        self.owed[hart] += 1
        self.waiting[hart] += 1
        self.hart_part[hart] = part
        self.add("refusals")

    def grant(self, hart, cycle, take_new, take_part, quota):
        """A grant decision, seen inside the design, against the quotas of the previous cycle"""
        check(self.quota_en, "credit grant with quotas off")
        self.quota = list(quota)
        part = self.hart_part[hart]
        check(self.waiting[hart] > 0, f"grant to hart {hart}, which waits for none")
        check(self.count[part] < self.quota[part], f"grant to partition {part} at its quota")
        check(not (take_new and take_part == part), f"grant to partition {part} in the cycle of its take")
        unrsv = self.free_count() - self.rsv - (1 if take_new else 0)
        check(unrsv >= 1, f"grant without a free unreserved tracker ({self.rsv} reserved)")
        check(self.rsv < P.MAX_GRANT_RSV, f"grant past the cap of {P.MAX_GRANT_RSV} reservations")
        # Round robin over the harts of the partition, from the state one cycle back
        snapshot = self.wait_history[-2] if len(self.wait_history) >= 2 else self.waiting
        candidates = [h for h in range(P.NUM_HARTS) if snapshot[h] > 0 and self.hart_part[h] == part]
        if candidates:
            after = [h for h in candidates if h > self.last_grant[part]]
            expected = after[0] if after else candidates[0]
            check(hart == expected, f"grant to hart {hart} of partition {part}, round robin gives {expected}")
        self.last_grant[part] = hart
        self.waiting[hart] -= 1
        self.rsv += 1
        self.max_rsv = max(self.max_rsv, self.rsv)
        self.count[part] += 1
        self.grant_queue.append(hart)
        self.grants += 1
        self.add("grants")

    def credit_flit(self, flit):
        check(self.grant_queue, f"CreditGrant to hart {flit['hart']} without a grant decision")
        hart = self.grant_queue.pop(0)
        check(flit["hart"] == hart, f"CreditGrant to hart {flit['hart']}, expected hart {hart}")

    # Lookups

    def predict_lookup(self, line, ident, replay):
        """CAM answer for a lookup in this cycle, from the state before this cycle's updates"""
        chain = self.chain.get(line, [])
        if replay:
            check(ident in chain, f"replay of tracker {ident}, which is not on line {line:#x}")
            ahead = chain[:chain.index(ident)]
        else:
            ahead = list(chain)
        victim = self.vic_hold.get(line)
        if victim == ident:
            victim = None
        if ahead:
            hit, tail, on_victim = 1, ahead[-1], False
        elif victim is not None:
            hit, tail, on_victim = 1, victim, True
        else:
            hit, tail, on_victim = 0, None, False
        set_index = self.amap.set_of(line)
        busy = 0
        for tracker in self.trk:
            if tracker.ident != ident and tracker.state in ("active", "done") and tracker.way is not None and \
                    self.amap.set_of(tracker.line) == set_index:
                busy |= 1 << tracker.way
        return dict(hit=hit, tail=tail, on_victim=on_victim, busy=busy, set=set_index, cycle=self.cycle,
                    line=line)

    def lookup(self, ident, answer):
        tracker = self.trk[ident]
        tracker.lookup = answer

    # Starts

    def start(self, rec, cycle, direct=False):
        ident = rec["trk"]
        tracker = self.trk[ident]
        mode = rec["mode"]
        tracker.history.append(f"{cycle}: start {MODE_NAMES.get(mode, mode)}")
        if mode == P.STM_UPDATED:
            check(tracker.state == "active" and tracker.flow is not None,
                  f"directory update acknowledged for tracker {ident} in state {tracker.state}")
            tracker.flow.update_done(cycle)
            return
        check(tracker.state in ("reserved", "pipe"), f"start of tracker {ident} in state {tracker.state}")
        first = tracker.state == "reserved"
        if first:
            tracker.operand = None
            if rec["op"] == AT:
                # The operand is pulled once from the first start, whatever the mode
                check(mode != P.STM_DONE, f"atomic on tracker {ident} completed at S4")
                tracker.operand = dict(first=cycle, expect=None, pull=None, stored=None, mode=mode)
                self.add("amo_" + MODE_NAMES[mode])
        check(self.is_evt(ident) == (rec["op"] in EVICTIONS),
              f"{OP_NAMES.get(rec['op'], rec['op'])} started on tracker {ident}")
        if self.is_evt(ident):
            check(not rec["snp_valid"] and rec["src"] != P.SRC_MEM and not rec["alloc"] and not rec["vic_valid"]
                  and not rec["wb"] and not rec["flush_wait"],
                  f"eviction tracker {ident} plans a snoop, a memory access or a victim")
        # A start completed at S4 frees its tracker at once while the Comp queue has room. A
        # replayed one leaves its line with the release in the next cycle.
        if direct:
            check(mode == P.STM_DONE, f"tracker {ident} freed at S4 but did not complete there")
        elif mode == P.STM_DONE:
            check(self.direct_pending >= DONE_DEPTH,
                  f"tracker {ident} completed at S4 kept its tracker with {self.direct_pending} Comps queued")
            self.add("done_kept")
        if direct:
            lookup = tracker.lookup
            check(lookup is not None and lookup["line"] == rec["line"], f"start of tracker {ident} without its lookup")
            chain = self.chain.get(rec["line"], [])
            if first:
                check(not chain, f"tracker {ident} completed at S4 on a held line")
            else:
                check(chain and chain[0] == ident, f"tracker {ident} completed at S4 behind {chain[:1]}")
                check(self.vic_hold.get(rec["line"]) is None, f"tracker {ident} completed at S4 on a victim line")
            tracker.in_chain = not first
            self.add(MODE_NAMES[mode])
            self.add("direct")
            tracker.op = {k: rec[k] for k in ("op", "hart", "txn", "line", "granted", "target", "part", "apart",
                                             "mask")}
            tracker.start = rec
            tracker.state = "freeing"
            tracker.line = rec["line"]
            tracker.way = None
            tracker.flow = None
            tracker.wait = None
            tracker.done_at = cycle
            self.orphans.append((ident, dict(op=P.RSPO_COMP, hart=rec["hart"], txn=rec["txn"], grant=rec["grant"],
                                             err=rec["err"] | self._clean_write_err(tracker, rec)), None, True))
            self.direct_pending += 1
            tracker.history.append(f"{cycle}: freed at S4")
            return
        tracker.op = {k: rec[k] for k in ("op", "hart", "txn", "line", "granted", "target", "part", "apart",
                                         "mask")}
        tracker.start = rec
        line = rec["line"]
        self.add(MODE_NAMES[mode])
        tracker.line = line
        chain = self.chain.setdefault(line, [])
        if first:
            chain.append(ident)
        else:
            check(ident in chain, f"replayed tracker {ident} is not on its line")
        lookup = tracker.lookup
        check(lookup is not None and lookup["line"] == line, f"start of tracker {ident} without its lookup")
        if mode in (P.STM_ACTIVE, P.STM_DONE):
            check(chain[0] == ident, f"tracker {ident} holds line {line:#x} behind {chain[0]}")
            check(self.vic_hold.get(line) is None, f"tracker {ident} holds a line held as a victim")
            # A request completed at S4 holds its line and way until its release, like an active one
            tracker.way = rec["way"] if (rec["hit"] or rec["alloc"]) else None
        if mode == P.STM_DONE:
            tracker.state = "done"
            tracker.comp = dict(op=P.RSPO_COMP, hart=rec["hart"], txn=rec["txn"], grant=rec["grant"],
                                err=rec["err"] | self._clean_write_err(tracker, rec))
            tracker.flow = None
            tracker.wait = None
            tracker.done_at = cycle
            return
        if mode == P.STM_ACTIVE:
            tracker.state = "active"
            if rec["vic_valid"] and rec["vic_state"] != I:
                check(rec["vic_line"] not in self.vic_hold, "victim line held twice")
                for other in self.trk:
                    check(not (other.state in ("active", "done") and other.line == rec["vic_line"]),
                          f"tracker {ident} takes line {rec['vic_line']:#x} as its victim while tracker "
                          f"{other.ident} holds it")
                self.vic_hold[rec["vic_line"]] = ident
                tracker.vic_line = rec["vic_line"]
            tracker.flow = Flow(ident, rec, cycle, tracker.operand)
            if self._clean_write_err(tracker, rec) or \
                    (rec["op"] in (CS, CI, MI) and self._failed_at_start(line, cycle)):
                tracker.flow.write_failed()
            if rec["op"] == AT:
                self.add("amo_fenced" if rec["err"] else "amo_" + STATE_NAMES[rec["ostate"] if rec["hit"] else I])
            tracker.wait = None
            return
        tracker.state = "waiting"
        tracker.way = None
        wait = dict(mode=mode, since=lookup["cycle"], started=cycle, holder=None, on_victim=False,
                    set=self.amap.set_of(line), gone=None)
        if mode == P.STM_WAIT_LINE:
            check(lookup["hit"], f"tracker {ident} waits for its line but the lookup found none")
            check(rec["holder"] == lookup["tail"], f"tracker {ident} waits behind {rec['holder']}, "
                                                   f"the lookup gave {lookup['tail']}")
            wait.update(holder=lookup["tail"], on_victim=lookup["on_victim"])
            gone = self._line_gone(lookup["tail"], lookup["on_victim"], lookup["cycle"])
        elif mode == P.STM_WAIT_SET:
            gone = self._set_gone(wait["set"], lookup["cycle"])
        else:
            gone = self._wbb_gone(lookup["cycle"])
        wait["gone"] = gone
        tracker.wait = wait
        if gone is not None:
            self.add("races")
        tracker.history.append(f"{cycle}: waits {wait}")

    def _line_gone(self, holder, on_victim, since):
        for cycle, ident, victim in self.released_line:
            if cycle >= since and ident == holder and victim == on_victim:
                return cycle
        return None

    def _set_gone(self, set_index, since):
        for cycle, index in self.set_events:
            if cycle >= since and index == set_index:
                return cycle
        return None

    def _wbb_gone(self, since):
        for cycle in self.wbb_events:
            if cycle >= since:
                return cycle
        return None

    # Releases seen inside the design

    def release(self, ident, cycle):
        tracker = self.trk[ident]
        check(tracker.state in ("active", "done"), f"release of tracker {ident} in state {tracker.state}")
        if tracker.state == "active":
            left = tracker.flow.pending()
            check(not left, f"tracker {ident} released while waiting for {', '.join(left)} "
                            f"({tracker.flow.describe()})")
        if tracker.operand is not None:
            check(tracker.operand["stored"] is not None and tracker.operand["stored"] < cycle,
                  f"atomic tracker {ident} released before its operand was stored")
            self.add("amo_releases")
            if tracker.operand.get("late"):
                self.add("amo_operand_late")
                if tracker.flow.fill_err:
                    self.add("amo_late_after_fill_err")
            if tracker.flow.amo_failed:
                self.add("amo_failed_dirty" if "dirupd" not in tracker.flow.needs else "amo_failed_clean")
        if tracker.state == "active" and tracker.flow.read_failed:
            flow = tracker.flow
            self.add(f"read_failed_{GRANT_NAMES[flow.needs['rd_hart'].fields['grant']]}")
            if flow.acked is not None and flow.acked < flow.needs["rd_hart"].done:
                self.add("read_failed_ack_first")
        # A Comp may still wait in the RSP out queue, and leaves before any later one
        if tracker.state == "done" and tracker.comp is not None:
            self.orphans.append((ident, tracker.comp, None, False))
        elif tracker.state == "active" and "comp" in tracker.flow.needs and \
                tracker.flow.needs["comp"].sent is None:
            self.orphans.append((ident, None, tracker.flow, False))
        line = tracker.line
        if line is not None:
            chain = self.chain[line]
            check(chain[0] == ident, f"tracker {ident} released ahead of {chain[0]}")
            chain.pop(0)
            if not chain:
                del self.chain[line]
            self.released_line.append((cycle, ident, False))
            self.set_events.append((cycle, self.amap.set_of(line)))
            self._wake(line, cycle)
            self._wake_set(self.amap.set_of(line), cycle)
        check(tracker.vic_line is None, f"tracker {ident} released while holding its victim line")
        if not self.is_evt(ident):
            self.count[tracker.part] -= 1
            check(self.count[tracker.part] >= 0, f"partition {tracker.part} count below zero")
        tracker.state = "free"
        tracker.flow = None
        tracker.line = None
        tracker.way = None
        tracker.wait = None
        tracker.lookup = None
        self.releases += 1
        self.add("releases")
        self._trim(cycle)

    def direct_release(self, ident, cycle):
        """The counts of a tracker freed at S4 come back the cycle after its start"""
        tracker = self.trk[ident]
        check(tracker.state == "freeing" and tracker.done_at == cycle - 1,
              f"direct release of tracker {ident} in state {tracker.state}")
        if not self.is_evt(ident):
            self.count[tracker.part] -= 1
            check(self.count[tracker.part] >= 0, f"partition {tracker.part} count below zero")
        if tracker.in_chain:
            # The waiters behind it wake, and it held no way, so no set waiter does
            line = tracker.line
            chain = self.chain[line]
            check(chain[0] == ident, f"tracker {ident} released ahead of {chain[0]}")
            chain.pop(0)
            if not chain:
                del self.chain[line]
            self.released_line.append((cycle, ident, False))
            self._wake(line, cycle)
            tracker.in_chain = False
        tracker.state = "free"
        tracker.line = None
        tracker.lookup = None
        self.releases += 1
        self.add("releases")

    def victim_release(self, ident, cycle):
        tracker = self.trk[ident]
        flow = tracker.flow
        check(flow is not None and flow.vic and flow.vic_done is not None and flow.vic_done >= cycle - 2,
              f"victim line of tracker {ident} released without a recent EDK_DONE")
        if tracker.vic_line is None:
            # An invalid victim way held no line
            return
        line = tracker.vic_line
        del self.vic_hold[line]
        tracker.vic_line = None
        self.released_line.append((cycle, ident, True))
        self.set_events.append((cycle, self.amap.set_of(line)))
        self._wake(line, cycle)
        self._wake_set(self.amap.set_of(line), cycle)

    def wbb_freed(self, cycle):
        self.wbb_events.append(cycle)
        for tracker in self.trk:
            if tracker.state == "waiting" and tracker.wait["mode"] == P.STM_WAIT_WBB and \
                    tracker.wait["gone"] is None:
                tracker.wait["gone"] = cycle

    def _wake(self, line, cycle):
        for tracker in self.trk:
            wait = tracker.wait
            if tracker.state == "waiting" and wait["mode"] == P.STM_WAIT_LINE and wait["gone"] is None and \
                    tracker.line == line:
                if self._line_gone(wait["holder"], wait["on_victim"], wait["since"]) is not None:
                    wait["gone"] = cycle

    def _wake_set(self, set_index, cycle):
        for tracker in self.trk:
            wait = tracker.wait
            if tracker.state == "waiting" and wait["mode"] == P.STM_WAIT_SET and wait["gone"] is None and \
                    wait["set"] == set_index:
                wait["gone"] = cycle

    def _trim(self, cycle):
        horizon = cycle - 64
        self.released_line = [e for e in self.released_line if e[0] >= horizon]
        self.set_events = [e for e in self.set_events if e[0] >= horizon]
        self.wbb_events = [e for e in self.wbb_events if e >= horizon]

    # Re-entries and jobs

    def reentry(self, op, cycle):
        ident = op["trk"]
        tracker = self.trk[ident]
        if op["kind"] == P.OPK_REPLAY:
            check(tracker.state == "waiting", f"replay of tracker {ident} in state {tracker.state}")
            wait = tracker.wait
            check(wait["gone"] is not None and wait["gone"] <= cycle,
                  f"tracker {ident} replayed while its reason to wait ({MODE_NAMES[wait['mode']]}) remains")
            for key, value in tracker.op.items():
                check(op[key] == value, f"replay of tracker {ident}: {key} = {op[key]:#x}, expected {value:#x}")
            tracker.state = "pipe"
            tracker.wait = None
            tracker.history.append(f"{cycle}: replay")
            self.replays += 1
            self.add("replays")
            return "replay"
        check(op["kind"] == P.OPK_DIRUPD, f"re-entry of kind {op['kind']}")
        check(tracker.state == "active", f"directory update from tracker {ident} in state {tracker.state}")
        tracker.flow.take("dirupd", op, cycle)
        self.add("dirupds")
        return "dirupd"

    def write_failed(self, ident, op, cycle):
        """A write of the line of a held tracker failed. A CleanShared or CleanInvalid keeps the
        error from its decode to its Comp, and a MakeInvalid only while it is active. A report
        comes WFAIL_LAG cycles after its B response, so one reported by the take's cycle plus
        WFAIL_LAG answers a write taken by the decode, which the request did not wait for."""
        tracker = self.trk[ident]
        if cycle - tracker.taken_at <= WFAIL_LAG:
            return
        if op in (CS, CI):
            tracker.write_err = True
        if op in (CS, CI, MI) and tracker.state == "active" and tracker.flow is not None:
            tracker.flow.write_failed()
        elif op in (CS, CI) and tracker.state == "done" and tracker.comp is not None:
            tracker.comp["err"] = 1

    @staticmethod
    def _clean_write_err(tracker, rec):
        return int(tracker.write_err and rec["op"] in (CS, CI))

    def note_write_failure(self, line, cycle):
        self.write_failures.setdefault(line, []).append(cycle)

    def _failed_at_start(self, line, cycle):
        # The start matches the reports of its own cycle and the one before
        return any(c in (cycle, cycle - 1) for c in self.write_failures.get(line, []))

    def flow_of(self, ident, what):
        tracker = self.trk[ident]
        check(tracker.state == "active" and tracker.flow is not None,
              f"{what} from tracker {ident} in state {tracker.state}")
        return tracker.flow

    def snoop_job(self, job, cycle):
        self.flow_of(job["trk"], "snoop job").take("snoop", job, cycle)

    def data_job(self, job, cycle):
        if job["kind"] == P.DJK_EXP_AMO:
            self.operand_expect(job, cycle)
            return
        names = {P.DJK_RD_HART: "rd_hart", P.DJK_RD_WBB: "rd_wbb", P.DJK_EXP_ARRAY: "exp_array",
                 P.DJK_EXP_FILL: "exp_fill", P.DJK_DROP_ARRAY: "drop_array", P.DJK_AMO: "amo"}
        check(job["kind"] in names, f"data job of kind {job['kind']} from a tracker")
        self.flow_of(job["trk"], "data job").take(names[job["kind"]], job, cycle)

    def mem_job(self, job, cycle):
        names = {P.MJK_READ: "read", P.MJK_FLUSH_WAIT: "flush", P.MJK_CANCEL: "cancel"}
        check(job["kind"] in names, f"memory job of kind {job['kind']} from a tracker")
        self.flow_of(job["trk"], "memory job").take(names[job["kind"]], job, cycle)

    def rsp_out(self, flit, cycle):
        if flit["op"] == P.RSPO_CREDIT_GRANT:
            self.credit_flit(flit)
            return
        ident = flit["trk"]
        tracker = self.trk[ident]
        if flit["op"] == P.RSPO_COMP:
            # A tracker freed twice can have two Comps queued on separate paths, told apart by
            # their transaction
            matches = [index for index, entry in enumerate(self.orphans) if entry[0] == ident]
            exact = [index for index in matches if self.orphans[index][1] is None or
                     (self.orphans[index][1]["hart"], self.orphans[index][1]["txn"]) == (flit["hart"], flit["txn"])]
            if matches:
                index = (exact or matches)[0]
                orphan, comp, flow, direct = self.orphans.pop(index)
                if direct:
                    self.direct_pending -= 1
                if flow is not None:
                    flow.take("comp", flit, cycle)
                else:
                    for key, value in comp.items():
                        check(flit[key] == value,
                              f"Comp of tracker {ident}: {key} = {flit[key]}, expected {value}")
                return
        if flit["op"] == P.RSPO_COMP and tracker.state == "done":
            comp = tracker.comp
            check(comp is not None, f"second Comp from tracker {ident}")
            for key, value in comp.items():
                check(flit[key] == value, f"Comp of tracker {ident}: {key} = {flit[key]}, expected {value}")
            tracker.comp = None
            return
        if flit["op"] == P.RSPO_DATA_PULL and tracker.operand is not None:
            self.operand_pull(flit, cycle)
            return
        flow = self.flow_of(ident, "RSP out flit")
        key = {P.RSPO_COMP: "comp", P.RSPO_DATA_PULL: "pull"}.get(flit["op"])
        check(key is not None, f"RSP out opcode {flit['op']} from a tracker")
        flow.take(key, flit, cycle)

    # Operands of atomics, pulled in any mode

    def _operand_of(self, ident, what):
        tracker = self.trk[ident]
        check(tracker.state not in ("free", "reserved") and tracker.operand is not None,
              f"{what} from tracker {ident} in state {tracker.state}, which holds no atomic")
        return tracker, tracker.operand

    def operand_expect(self, job, cycle):
        tracker, operand = self._operand_of(job["trk"], "operand expectation")
        check(operand["expect"] is None, f"tracker {tracker.ident}: second operand expectation")
        check(job["hart"] == tracker.op["hart"],
              f"tracker {tracker.ident}: operand expectation names hart {job['hart']}, expected {tracker.op['hart']}")
        operand["expect"] = cycle

    def operand_pull(self, flit, cycle):
        tracker, operand = self._operand_of(flit["trk"], "DataPull")
        ident = tracker.ident
        check(operand["pull"] is None, f"tracker {ident}: second DataPull for one atomic")
        check(operand["expect"] is not None and operand["expect"] < cycle,
              f"tracker {ident}: DataPull before the operand expectation reached the data array")
        expected = dict(hart=tracker.op["hart"], txn=tracker.op["txn"], grant=P.GRANT_NONE, err=0)
        for key, value in expected.items():
            check(flit[key] == value, f"tracker {ident}: DataPull {key} = {flit[key]}, expected {value}")
        operand["pull"] = cycle
        operand["pull_state"] = tracker.state
        self.add("amo_pulls")
        if tracker.state != "active":
            self.add("amo_pull_not_active")

    def operand_stored(self, ident, cycle):
        tracker, operand = self._operand_of(ident, "operand completion")
        check(operand["pull"] is not None, f"tracker {ident}: operand stored without a DataPull")
        check(operand["stored"] is None, f"tracker {ident}: second operand completion")
        operand["stored"] = cycle

    # Checks made every cycle

    def tick(self, cycle):
        self.cycle = cycle
        for tracker in self.trk:
            operand = tracker.operand
            if tracker.state != "free" and operand is not None and operand["pull"] is None:
                check(cycle - operand["first"] <= self.pull_bound,
                      f"atomic tracker {tracker.ident} has sent no DataPull {self.pull_bound} cycles after its "
                      f"first start")
            if tracker.state == "waiting":
                gone = tracker.wait["gone"]
                if gone is not None:
                    check(cycle - max(gone, tracker.wait["started"]) <= self.replay_bound,
                          f"tracker {tracker.ident} has not replayed {self.replay_bound} cycles after its "
                          f"reason to wait went away")
            elif tracker.state == "active":
                flow = tracker.flow
                if not flow.pending():
                    check(cycle - flow.last_event() <= self.release_bound,
                          f"tracker {tracker.ident} is done but not released after {self.release_bound} cycles")

    def idle(self):
        return all(t.state == "free" for t in self.trk) and not self.grant_queue and not self.orphans

    def dump(self):
        lines = []
        for tracker in self.trk:
            if tracker.state == "free":
                continue
            text = f"  tracker {tracker.ident} {tracker.state}"
            if tracker.flow is not None:
                text += f": {tracker.flow.describe()}; waits for {', '.join(tracker.flow.pending()) or 'release'}"
            if tracker.wait is not None:
                text += f": {tracker.wait}"
            lines.append(text + "; " + "; ".join(tracker.history[-4:]))
        for line, chain in self.chain.items():
            lines.append(f"  line {line:#x}: {chain}")
        return "\n".join(lines) or "  nothing in use"
