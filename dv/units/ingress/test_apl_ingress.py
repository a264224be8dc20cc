# Mesh endpoint unit tests

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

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
