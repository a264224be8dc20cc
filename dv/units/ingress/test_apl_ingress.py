# Mesh endpoint unit tests

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from tb.params import Params, load

P = Params(load(files=("apl_cfg.vh", "apl_state.vh", "apl_msg.vh", "apl_job.vh")))

SEED = 0x1A70
CLOCK_NS = 2
DECISION_LIMIT = 40

REQ_FIELDS = {
    "op": (P.REQF_OP_LSB, P.REQ_OP_W),
    "hart": (P.REQF_HART_LSB, P.HART_W),
    "txn": (P.REQF_TXN_LSB, P.TXN_W),
    "line": (P.REQF_LINE_LSB, P.LINE_W),
    "granted": (P.REQF_GRANTED_LSB, 1),
    "target": (P.REQF_TARGET_LSB, P.HART_W),
    "mask": (P.REQF_MASK_LSB, P.MASK_W),
    "amo_op": (P.REQF_AMO_OP_LSB, P.AMO_OP_W),
    "amo_size": (P.REQF_AMO_SIZE_LSB, P.AMO_SIZE_W),
    "amo_offset": (P.REQF_AMO_OFFSET_LSB, P.LINE_OFFSET_W),
}

TIED_LOW = ("req_valid_i", "req_flit_i", "rspi_valid_i", "rspi_flit_i", "dati_valid_i", "dati_flit_i",
            "snp_crd_i", "rspo_crd_i", "dato_crd_i", "mt_init_done_i", "cfg_hart_part_i", "trk_part_full_i",
            "trk_hart_owed_i", "hm_snp_valid_i", "hm_snp_flit_i", "trk_rspo_valid_i", "trk_rspo_flit_i",
            "dt_dato_valid_i", "dt_dato_flit_i", "trk_free_id_i", "evt_free_id_i")
ANSWER_STATE = ("hm_snp_exp_i", "dt_pull_sent_i", "dt_pull_wait_i", "dt_pull_hart_i")
TIED_HIGH = ("tp_req_ready_i", "trk_free_i", "trk_free_any_i", "evt_free_i", "dt_dat_ready_i")

# RSP out credits that the mesh holds out at the start
RSPO_CREDITS = 4


def pack(values):
    word = 0
    for name, (lsb, width) in REQ_FIELDS.items():
        word |= (values.get(name, 0) & ((1 << width) - 1)) << lsb
    return word


def field(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


def atomic_valid(amo_en, amo_op, amo_size, amo_offset):
    # Far atomics: the nine operations, 4 or 8 bytes, naturally aligned
    return bool(amo_en) and amo_op <= 8 and amo_size in (2, 3) and amo_offset % (1 << amo_size) == 0


class IngressEnv:
    """Plays the mesh, the tracker allocation and the tag pipeline around apl_ingress"""

    def __init__(self, dut):
        self.dut = dut
        self.req_credits = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        for name in TIED_LOW:
            getattr(dut, name).value = 0
        for name in TIED_HIGH:
            getattr(dut, name).value = 1
        for name in ANSWER_STATE:
            if hasattr(dut, name):
                getattr(dut, name).value = 0
        dut.rst_n.value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        dut.mt_init_done_i.value = 1
        cocotb.start_soon(self._mesh())

    async def _mesh(self):
        # Count REQ credits, and give one RSP out credit back for every flit sent
        dut = self.dut
        given = 0
        while True:
            await RisingEdge(dut.clk)
            sent = int(dut.rspo_valid_o.value)
            dut.rspo_crd_i.value = int(given < RSPO_CREDITS or sent)
            given = min(given + 1, RSPO_CREDITS)
            await ReadOnly()
            self.req_credits += int(dut.req_crd_o.value)

    async def decide(self, flit, full, tracker):
        """Send one request and return what its decision did with it"""
        dut = self.dut
        while self.req_credits == 0:
            await RisingEdge(dut.clk)
        dut.trk_part_full_i.value = full
        dut.trk_free_id_i.value = tracker
        dut.req_valid_i.value = 1
        dut.req_flit_i.value = flit
        self.req_credits -= 1
        await RisingEdge(dut.clk)
        dut.req_valid_i.value = 0
        for _ in range(DECISION_LIMIT):
            await ReadOnly()
            if int(dut.ig_take_o.value):
                # The trackers get the request's line with the take
                line = field(flit, P.REQF_LINE_LSB, P.LINE_W)
                took = int(dut.ig_take_line_o.value)
                assert took == line, f"take names line {took:#x}, the request has {line:#x}"
                attributes = None
                if int(dut.ig_amo_attr_valid_o.value):
                    attributes = (int(dut.ig_amo_attr_trk_o.value), int(dut.ig_amo_attr_o.value))
                return "take", attributes
            if int(dut.ig_refuse_o.value):
                return "refuse", None
            if int(dut.rspo_valid_o.value):
                rsp = int(dut.rspo_flit_o.value)
                return "own", (field(rsp, P.RSPOF_OP_LSB, P.RSPO_OP_W), field(rsp, P.RSPOF_ERR_LSB, 1),
                               field(rsp, P.RSPOF_GRANT_LSB, P.GRANT_W), field(rsp, P.RSPOF_TRK_LSB, P.TRK_W))
            await RisingEdge(dut.clk)
        raise AssertionError(f"no decision within {DECISION_LIMIT} cycles")

    async def idle(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)


@cocotb.test()
async def test_atomic_decode(dut):
    """Every operation, size and a spread of offsets: valid atomics take a tracker with their fields,
    the rest get an error Comp without one"""
    amo_en = int(dut.AMO_EN.value)
    rng = random.Random(SEED + cocotb.RANDOM_SEED)
    env = IngressEnv(dut)
    await env.start()
    dut._log.info("AMO_EN %d", amo_en)

    cases = [(amo_op, amo_size, amo_offset) for amo_op in range(1 << P.AMO_OP_W)
             for amo_size in range(1 << P.AMO_SIZE_W) for amo_offset in (0, 1, 2, 3, 4, 6, 8, 12, 32, 36, 60)]
    rng.shuffle(cases)
    counts = {}
    tracker = 0
    for amo_op, amo_size, amo_offset in cases:
        tracker = (tracker + 7) % P.NUM_TRK
        granted = rng.getrandbits(1)
        full = rng.choice((0, 0, (1 << P.NUM_PARTS) - 1))
        flit = pack({"op": P.REQ_ATOMIC, "hart": rng.randrange(P.NUM_HARTS), "txn": rng.getrandbits(P.TXN_W),
                     "line": rng.getrandbits(P.LINE_W), "granted": granted, "target": rng.randrange(P.NUM_HARTS),
                     "mask": rng.getrandbits(P.MASK_W), "amo_op": amo_op, "amo_size": amo_size,
                     "amo_offset": amo_offset})
        kind, detail = await env.decide(flit, full, tracker)
        where = f"operation {amo_op} size {amo_size} offset {amo_offset} granted {granted} quota full {full:#x}"

        # Check the decision against the rules of the request
        if not atomic_valid(amo_en, amo_op, amo_size, amo_offset):
            assert kind == "own", f"{where}: an invalid atomic got {kind}"
            assert detail == (P.RSPO_COMP, 1, P.GRANT_NONE, 0), f"{where}: answered {detail}"
            outcome = "error Comp"
        elif full and not granted:
            assert kind == "refuse", f"{where}: a valid atomic at its quota got {kind}"
            outcome = "refused"
        else:
            assert kind == "take", f"{where}: a valid atomic got {kind}"
            expected = (tracker, amo_op << P.AMF_OP_LSB | amo_size << P.AMF_SIZE_LSB |
                        amo_offset << P.AMF_OFFSET_LSB)
            assert detail == expected, f"{where}: attributes {detail}, expected {expected}"
            outcome = "taken"
        counts[outcome] = counts.get(outcome, 0) + 1
        await env.idle(3)

    # A read with the same fields set takes a tracker and writes no attributes
    flit = pack({"op": P.REQ_READ_SHARED, "hart": 3, "line": 0x1234, "amo_op": 1, "amo_size": 3, "amo_offset": 8})
    kind, detail = await env.decide(flit, 0, 9)
    assert (kind, detail) == ("take", None), f"a read was decided as {kind} {detail}"

    dut._log.info("%d atomics: %s", len(cases), ", ".join(f"{k} {v}" for k, v in sorted(counts.items())))
    if amo_en:
        assert min(counts.get(k, 0) for k in ("taken", "refused", "error Comp")) > 10, f"counts {counts}"
    else:
        assert counts == {"error Comp": len(cases)}, f"counts {counts}"


def dat_flit(op, hart, trk, beat):
    return (op << P.DATIF_OP_LSB) | (hart << P.DATIF_HART_LSB) | (trk << P.DATIF_TRK_LSB) | \
        (beat << P.DATIF_BEAT_LSB) | ((0x5A00 | hart << 4 | beat) << P.DATIF_DATA_LSB)


@cocotb.test()
async def test_answers_checked_at_arrival(dut):
    """DAT in beats and SnpResp are marked due only for a snoop or DataPull that left before they
    arrived, and a beat keeps its mark while it waits in the buffer"""
    env = IngressEnv(dut)
    await env.start()
    dut.dt_dat_ready_i.value = 0

    # The answer records as the collector and the data array keep them
    snp_exp = set()
    pull = {}

    def drive_state():
        dut.hm_snp_exp_i.value = sum(1 << (t * P.NUM_HARTS + h) for t, h in snp_exp)
        dut.dt_pull_sent_i.value = sum(1 << t for t, (sent, _, _) in pull.items() if sent)
        dut.dt_pull_wait_i.value = sum(wait << (t * P.BEATS_PER_LINE) for t, (_, wait, _) in pull.items())
        dut.dt_pull_hart_i.value = sum(h << (t * P.HART_W) for t, (_, _, h) in pull.items())

    # Snoop data taken, the hart of its beat 0 per tracker
    taken = {}

    def due(op, hart, trk, beat, leaving):
        if op == P.DATI_SNP_RESP_DATA:
            awaited = (trk, hart) in snp_exp and (trk, hart) not in leaving
            if beat == 0 and awaited and trk not in taken:
                taken[trk] = hart
                return 1
            return int(beat == 1 and awaited and taken.get(trk) == hart)
        sent, wait, pulled = pull.get(trk, (0, 0, 0))
        return int(bool(sent and (wait >> beat) & 1 and pulled == hart))

    # Give SNP credits and wait for the DAT credits
    dut.snp_crd_i.value = 1
    await env.idle(4)
    dut.snp_crd_i.value = 0
    await env.idle(20)
    await ReadOnly()
    await Timer(100, "ps")

    sent_beats = []
    rsp_marks = []

    async def cycle(beat=None, rsp=None, snoop=None):
        """Drive one cycle: a snoop offered to the channel, a DAT in beat and a SnpResp on the ports"""
        leaving = set()
        if int(dut.snp_valid_o.value):
            flit = int(dut.snp_flit_o.value)
            leaving.add((field(flit, P.SNPF_TRK_LSB, P.TRK_W), field(flit, P.SNPF_HART_LSB, P.HART_W)))
        # The collector marks a snoop the cycle it reaches the port
        snp_exp.update(leaving)
        drive_state()
        dut.hm_snp_valid_i.value = int(snoop is not None)
        if snoop is not None:
            dut.hm_snp_flit_i.value = (P.SNP_INVALID << P.SNPF_OP_LSB) | (snoop[1] << P.SNPF_HART_LSB) | \
                (snoop[0] << P.SNPF_TRK_LSB)
        dut.dati_valid_i.value = int(beat is not None)
        if beat is not None:
            dut.dati_flit_i.value = dat_flit(*beat)
            sent_beats.append((dat_flit(*beat), due(*beat, leaving)))
        dut.rspi_valid_i.value = int(rsp is not None)
        if rsp is not None:
            trk, hart = rsp
            dut.rspi_flit_i.value = (P.RSPI_SNP_RESP << P.RSPIF_OP_LSB) | (hart << P.RSPIF_HART_LSB) | \
                (trk << P.RSPIF_TRK_LSB)
            rsp_marks.append((rsp, int((trk, hart) in snp_exp and (trk, hart) not in leaving)))
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.ig_rsp_valid_o.value):
            event = int(dut.ig_rsp_o.value)
            rsp_seen.append(((field(event, P.REF_TRK_LSB, P.TRK_W), field(event, P.REF_HART_LSB, P.HART_W)),
                             field(event, P.REF_ELIG_LSB, 1)))
        await Timer(100, "ps")

    rsp_seen = []
    snp, wd = P.DATI_SNP_RESP_DATA, P.DATI_WRITE_DATA

    # Snoop data and a SnpResp before their snoops, then the snoops go out while the beats wait
    await cycle(beat=(snp, 9, 5, 0), rsp=(7, 11))
    await cycle(beat=(snp, 9, 5, 1), snoop=(5, 9))
    await cycle(snoop=(7, 11))
    # A beat and a SnpResp in the cycle their snoop leaves
    await cycle(beat=(snp, 10, 6, 0), rsp=(7, 11), snoop=(6, 10))
    await cycle(beat=(snp, 10, 6, 0))
    for _ in range(3):
        await cycle()
    # Answers after their snoops, and a beat 1 whose beat 0 came before its snoop
    await cycle(beat=(snp, 9, 5, 0), rsp=(7, 11))
    await cycle(beat=(snp, 10, 6, 1))

    # WriteData before its DataPull, then after it, and from the wrong hart
    pull[12] = (0, 3, 4)
    await cycle(beat=(wd, 4, 12, 0))
    pull[12] = (1, 3, 4)
    await cycle(beat=(wd, 4, 12, 1))
    await cycle(beat=(wd, 8, 12, 0))
    pull[12] = (1, 1, 4)
    await cycle(beat=(wd, 4, 12, 1))
    await cycle(beat=(wd, 4, 12, 0))
    await cycle()
    await cycle()

    # Release the buffer and compare every beat's mark with the state at its arrival
    expected = list(sent_beats)
    dut._log.info("%d beats sent, %d due at arrival", len(expected), sum(e for _, e in expected))
    seen = []
    dut.dt_dat_ready_i.value = 1
    for _ in range(4 * len(expected)):
        await ReadOnly()
        if int(dut.ig_dat_valid_o.value):
            seen.append((int(dut.ig_dat_o.value), int(dut.ig_dat_elig_o.value)))
        await RisingEdge(dut.clk)
        if len(seen) == len(expected):
            break
    for index, ((flit, mark), (want_flit, want_mark)) in enumerate(zip(seen, expected)):
        what = (f"beat {index} (hart {field(want_flit, P.DATIF_HART_LSB, P.HART_W)}, "
                f"tracker {field(want_flit, P.DATIF_TRK_LSB, P.TRK_W)})")
        assert flit == want_flit, f"{what}: buffer gave flit {flit:#x}"
        assert mark == want_mark, f"{what}: marked {mark}, due at arrival {want_mark}"
    assert len(seen) == len(expected), f"{len(seen)} of {len(expected)} beats left the buffer"
    assert [mark for _, mark in expected] == [0, 0, 0, 0, 1, 0, 0, 1, 0, 0, 1], "the case list lost its mix"
    dut._log.info("SnpResp marks %s", rsp_seen)
    assert rsp_seen == [(rsp, mark) for rsp, mark in rsp_marks], f"SnpResp marks {rsp_seen}, expected {rsp_marks}"
    assert [mark for _, mark in rsp_marks] == [0, 0, 1], "the SnpResp cases lost their mix"


class AnswerBench:
    """Drives snoop answers on RSP in and DAT in, plays the collector's awaited answers and reads
    the marks that the ingress gives them"""

    # The collector takes a SnpResp from the event register and clears its bit the cycle after
    RSP_CLEAR_CYCLES = 2

    def __init__(self, dut, env):
        self.dut = dut
        self.env = env
        self.awaited = set()
        self.clear_at = {}
        self.cycle_count = 0
        self.rsp_marks = []
        self.dat_marks = []
        self.expected_rsp = []
        self.expected_dat = []

    async def start(self):
        dut = self.dut
        await self.env.start()
        dut.dt_dat_ready_i.value = 1
        self.drive_awaited()
        # Wait for the link and the inbound credits
        await self.env.idle(20)
        cocotb.start_soon(self._monitor())

    def drive_awaited(self):
        self.dut.hm_snp_exp_i.value = sum(1 << (trk * P.NUM_HARTS + hart) for trk, hart in self.awaited)

    async def _monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.ig_rsp_valid_o.value):
                event = int(dut.ig_rsp_o.value)
                self.rsp_marks.append(((field(event, P.REF_TRK_LSB, P.TRK_W),
                                        field(event, P.REF_HART_LSB, P.HART_W)), field(event, P.REF_ELIG_LSB, 1)))
            if int(dut.ig_dat_valid_o.value) and int(dut.dt_dat_ready_i.value):
                flit = int(dut.ig_dat_o.value)
                self.dat_marks.append(((field(flit, P.DATIF_TRK_LSB, P.TRK_W),
                                        field(flit, P.DATIF_HART_LSB, P.HART_W),
                                        field(flit, P.DATIF_BEAT_LSB, 1)), int(dut.ig_dat_elig_o.value)))

    async def cycle(self, rsp=None, beat=None, expect_rsp=None, expect_beat=None):
        """One cycle with a SnpResp (tracker, hart) and a SnpRespData beat (tracker, hart, beat)"""
        dut = self.dut
        for answer, due in list(self.clear_at.items()):
            if due <= self.cycle_count:
                self.awaited.discard(answer)
                del self.clear_at[answer]
        self.drive_awaited()
        dut.rspi_valid_i.value = int(rsp is not None)
        if rsp is not None:
            trk, hart = rsp
            dut.rspi_flit_i.value = (P.RSPI_SNP_RESP << P.RSPIF_OP_LSB) | (hart << P.RSPIF_HART_LSB) | \
                (trk << P.RSPIF_TRK_LSB)
            self.expected_rsp.append((rsp, expect_rsp))
            if expect_rsp:
                self.clear_at[rsp] = self.cycle_count + self.RSP_CLEAR_CYCLES
        dut.dati_valid_i.value = int(beat is not None)
        if beat is not None:
            trk, hart, number = beat
            dut.dati_flit_i.value = dat_flit(P.DATI_SNP_RESP_DATA, hart, trk, number)
            self.expected_dat.append((beat, expect_beat))
        self.cycle_count += 1
        await RisingEdge(dut.clk)
        dut.rspi_valid_i.value = 0
        dut.dati_valid_i.value = 0

    async def collect(self, trk, hart):
        """The collector takes the data answer and stops waiting for its hart"""
        self.awaited.discard((trk, hart))
        self.drive_awaited()
        await self.env.idle(1)

    async def check(self, case):
        await self.env.idle(8)
        await ReadOnly()
        self.dut._log.info("%s: SnpResp marks %s, beat marks %s", case, self.rsp_marks, self.dat_marks)
        assert self.rsp_marks == self.expected_rsp, f"{case}: SnpResp marks {self.rsp_marks}, " \
            f"expected {self.expected_rsp}"
        assert self.dat_marks == self.expected_dat, f"{case}: beat marks {self.dat_marks}, " \
            f"expected {self.expected_dat}"


async def answer_bench(dut, awaited):
    bench = AnswerBench(dut, IngressEnv(dut))
    bench.awaited = set(awaited)
    await bench.start()
    return bench


@cocotb.test()
async def test_answer_same_cycle(dut):
    """A SnpResp and beat 0 of a SnpRespData of one hart to one snoop in one cycle: the SnpResp is
    due and the whole SnpRespData is not"""
    bench = await answer_bench(dut, {(1, 7)})
    await bench.cycle(rsp=(1, 7), beat=(1, 7, 0), expect_rsp=1, expect_beat=0)
    await bench.cycle(beat=(1, 7, 1), expect_beat=0)
    await bench.check("same cycle")


@cocotb.test()
async def test_answer_data_first(dut):
    """Beat 0 one cycle before the SnpResp and beat 1 beside it: the SnpRespData is due whole and
    the SnpResp is not"""
    bench = await answer_bench(dut, {(2, 7)})
    await bench.cycle(beat=(2, 7, 0), expect_beat=1)
    await bench.cycle(rsp=(2, 7), beat=(2, 7, 1), expect_rsp=0, expect_beat=1)
    await bench.collect(2, 7)
    await bench.check("data first")


@cocotb.test()
async def test_answer_data_after(dut):
    """Beat 0 one cycle after the SnpResp, while the collector still shows the snoop awaited: the
    SnpResp is due and neither beat is"""
    bench = await answer_bench(dut, {(3, 7)})
    await bench.cycle(rsp=(3, 7), expect_rsp=1)
    await bench.cycle(beat=(3, 7, 0), expect_beat=0)
    await bench.cycle(beat=(3, 7, 1), expect_beat=0)
    await bench.check("data after")


@cocotb.test()
async def test_answer_record_freed(dut):
    """Taken snoop data holds its tracker against other harts' data and its own SnpResp until the
    collector stops waiting for the hart, and then frees it"""
    bench = await answer_bench(dut, {(4, 7), (4, 9)})
    await bench.cycle(beat=(4, 7, 0), expect_beat=1)
    await bench.cycle(beat=(4, 9, 0), expect_beat=0)
    await bench.cycle(beat=(4, 7, 1), expect_beat=1)
    await bench.cycle(beat=(4, 9, 1), expect_beat=0)
    await bench.cycle(rsp=(4, 7), expect_rsp=0)
    await bench.collect(4, 7)
    await bench.env.idle(1)

    # Hart 9 answers again with data, then the tracker snoops hart 7 once more
    await bench.cycle(beat=(4, 9, 0), expect_beat=1)
    await bench.cycle(beat=(4, 9, 1), expect_beat=1)
    await bench.collect(4, 9)
    await bench.env.idle(1)
    bench.awaited.add((4, 7))
    await bench.cycle(rsp=(4, 7), expect_rsp=1)
    await bench.check("record freed")


@cocotb.test()
async def test_answer_second_hart(dut):
    """A second hart's beat 0 to a tracker that holds snoop data is not due, whole, and that hart's
    SnpResp still is"""
    bench = await answer_bench(dut, {(5, 7), (5, 9)})
    await bench.cycle(beat=(5, 7, 0), expect_beat=1)
    await bench.cycle(beat=(5, 9, 0), expect_beat=0)
    await bench.cycle(rsp=(5, 9), beat=(5, 7, 1), expect_rsp=1, expect_beat=1)
    await bench.cycle(beat=(5, 9, 1), expect_beat=0)
    await bench.cycle(rsp=(5, 7), expect_rsp=0)
    await bench.collect(5, 7)
    await bench.check("second hart")


@cocotb.test()
async def test_answer_snpresp_repeated(dut):
    """A hart's SnpResp repeated in the next cycle, while the collector still shows the snoop"""
    bench = await answer_bench(dut, {(6, 7)})
    await bench.cycle(rsp=(6, 7), expect_rsp=1)
    await bench.cycle(rsp=(6, 7), expect_rsp=0)
    await bench.check("repeated SnpResp")
