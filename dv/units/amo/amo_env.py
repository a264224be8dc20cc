# Atomic unit testbench

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from tb import params
from tb.model_regs import hsiao_columns

P = params.Params(params.load(files=params.INCLUDE_FILES + ("apl_job.vh",)))

CLOCK_NS = 2
WORDS = P.DATA_W // P.ECC_WORD_W
WORD_MASK = (1 << P.ECC_WORD_W) - 1
COLUMNS = hsiao_columns(P.ECC_WORD_W)

OPS = {
    "swap": P.AMO_SWAP, "add": P.AMO_ADD, "and": P.AMO_AND, "or": P.AMO_OR, "xor": P.AMO_XOR,
    "min": P.AMO_MIN, "max": P.AMO_MAX, "minu": P.AMO_MINU, "maxu": P.AMO_MAXU,
}
SIZES = {4: P.AMO_SIZE_4, 8: P.AMO_SIZE_8}

# Cycles from the job at the bank read to the old value and to the write
OLD_LATENCY = 2
WRITE_LATENCY = 4


def word_check(word):
    """Check bits of one 64-bit word"""
    check = 0
    for position in range(P.ECC_WORD_W):
        if (word >> position) & 1:
            check ^= COLUMNS[position]
    return check


def beat_check(beat):
    return sum(word_check((beat >> (64 * w)) & WORD_MASK) << (8 * w) for w in range(WORDS))


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def operate(op, size, old, operand):
    """New value of an atomic, both values unsigned at the size"""
    bits = 8 * size
    mask = (1 << bits) - 1
    old &= mask
    operand &= mask
    if op == "swap":
        return operand
    if op == "add":
        return (old + operand) & mask
    if op == "and":
        return old & operand
    if op == "or":
        return old | operand
    if op == "xor":
        return old ^ operand
    if op == "min":
        return old if signed(old, bits) <= signed(operand, bits) else operand
    if op == "max":
        return old if signed(old, bits) >= signed(operand, bits) else operand
    if op == "minu":
        return min(old, operand)
    if op == "maxu":
        return max(old, operand)
    raise ValueError(op)


class Job:
    """One atomic with its beat, the flips put into the beat's row, and what must come out"""

    def __init__(self, trk, op, size, offset, operand, beat, flips=()):
        self.ctx = 0
        self.trk = trk
        self.op = op
        self.size = size
        self.offset = offset
        self.operand = operand
        self.beat = beat
        self.flips = tuple(flips)
        bits = 8 * size
        shift = 8 * (offset % 32)
        old = (beat >> shift) & ((1 << bits) - 1)
        self.old = signed(old, bits) & ((1 << 64) - 1)
        new = operate(op, size, old, operand)
        self.new_beat = (beat & ~(((1 << bits) - 1) << shift)) | (new << shift)
        self.issued = None

    def attr(self):
        return ((OPS[self.op] << P.AMF_OP_LSB) | (SIZES[self.size] << P.AMF_SIZE_LSB)
                | (self.offset << P.AMF_OFFSET_LSB))

    def double(self):
        """A word with two flips, data or check bits, makes the beat uncorrectable"""
        per_word = [0] * WORDS
        for position in self.flips:
            word = position // 64 if position < P.DATA_W else (position - P.DATA_W) // 8
            per_word[word] += 1
        return any(count >= 2 for count in per_word)

    def row(self, ecc):
        value = self.beat | (beat_check(self.beat) << P.DATA_W) if ecc else self.beat
        for position in self.flips:
            value ^= 1 << position
        return value

    def new_row(self, ecc):
        return self.new_beat | (beat_check(self.new_beat) << P.DATA_W) if ecc else self.new_beat

    def describe(self):
        return f"tracker {self.trk} {self.op}.{self.size} offset {self.offset} operand {self.operand:#x}"


class AmoEnv:
    """Drives the store and job ports of apl_amo and checks every old value and written row"""

    def __init__(self, dut, log):
        self.dut = dut
        self.log = log
        self.ecc = int(dut.ECC_EN.value) != 0
        self.row_w = P.DATA_W + (P.DATA_ECC_W if self.ecc else 0)
        self.ctx_w = int(dut.CTX_W.value)
        self.cycle = 0
        self.attrs = deque()
        self.operands = deque()
        self.jobs = deque()
        self.looks = deque()
        self.look_results = []
        self.in_flight = deque()
        self.olds = deque()
        self.checked = 0
        self.errors = []
        self.rng = random.Random(1)
        self._row_next = None

    async def begin(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        dut.rst_n.value = 0
        for name in ("ig_amo_attr_valid_i", "ig_amo_attr_trk_i", "ig_amo_attr_i", "dt_amo_opnd_valid_i",
                     "dt_amo_opnd_trk_i", "dt_amo_opnd_i", "dt_amo_look_trk_i", "dt_amo_valid_s1_i",
                     "dt_amo_err_s1_i", "dt_amo_trk_s1_i", "dt_amo_ctx_s1_i", "dt_amo_row_s2_i"):
            getattr(dut, name).value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self._loop())
        self.log.info("reset released, check bits %s", "on" if self.ecc else "off")

    def store(self, job):
        self.attrs.append((job.trk, job.attr()))
        self.operands.append((job.trk, job.operand))

    async def _loop(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1

            # Drive the store writes, the next job and the beat of the job before
            attr = self.attrs.popleft() if self.attrs else None
            dut.ig_amo_attr_valid_i.value = int(attr is not None)
            dut.ig_amo_attr_trk_i.value = attr[0] if attr else self.rng.randrange(P.NUM_TRK)
            dut.ig_amo_attr_i.value = attr[1] if attr else self.rng.getrandbits(P.AMO_ATTR_W)
            operand = self.operands.popleft() if self.operands else None
            dut.dt_amo_opnd_valid_i.value = int(operand is not None)
            dut.dt_amo_opnd_trk_i.value = operand[0] if operand else self.rng.randrange(P.NUM_TRK)
            dut.dt_amo_opnd_i.value = operand[1] if operand else self.rng.getrandbits(64)
            job = self.jobs.popleft() if self.jobs else None
            dut.dt_amo_valid_s1_i.value = int(job is not None)
            dut.dt_amo_trk_s1_i.value = job.trk if job else self.rng.randrange(P.NUM_TRK)
            dut.dt_amo_err_s1_i.value = 0
            if job:
                job.ctx = self.rng.getrandbits(self.ctx_w)
            dut.dt_amo_ctx_s1_i.value = job.ctx if job else self.rng.getrandbits(self.ctx_w)
            row = self._row_next
            dut.dt_amo_row_s2_i.value = row if row is not None else self.rng.getrandbits(self.row_w)
            self._row_next = job.row(self.ecc) if job else None
            if job:
                job.issued = self.cycle
                self.in_flight.append(job)
            look = self.looks.popleft() if self.looks else None
            dut.dt_amo_look_trk_i.value = look if look is not None else 0

            await ReadOnly()
            if look is not None:
                self.look_results.append((look, int(dut.am_look_beat_o.value)))
            if int(dut.am_valid_s3_o.value):
                self._check_old()
            if int(dut.am_valid_s5_o.value):
                self._check_write()

    def _fail(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")
        self.log.error("cycle %d: %s", self.cycle, text)

    def _check_old(self):
        pending = [j for j in self.in_flight if j not in self.olds]
        if not pending:
            self._fail("old value with no job in flight")
            return
        job = pending[0]
        self.olds.append(job)
        if self.cycle != job.issued + OLD_LATENCY:
            self._fail(f"{job.describe()}: old value {self.cycle - job.issued} cycles after the job")
        double = int(self.dut.am_fail_s3_o.value)
        if double != job.double():
            self._fail(f"{job.describe()}: fail flag {double}, flips {job.flips}")
        if int(self.dut.am_ctx_s3_o.value) != job.ctx:
            self._fail(f"{job.describe()}: context {int(self.dut.am_ctx_s3_o.value):#x}, sent {job.ctx:#x}")
        if int(self.dut.am_push_s3_o.value) != 1:
            self._fail(f"{job.describe()}: no DAT out push with the old value")
        if not job.double():
            old = int(self.dut.am_old_s3_o.value)
            if old != job.old:
                self._fail(f"{job.describe()}: old value {old:#x}, expected {job.old:#x}")

    def _check_write(self):
        if not self.in_flight:
            self._fail("write with no job in flight")
            return
        job = self.in_flight.popleft()
        if self.olds and self.olds[0] is job:
            self.olds.popleft()
        else:
            self._fail(f"{job.describe()}: written before its old value came out")
        self.checked += 1
        if self.cycle != job.issued + WRITE_LATENCY:
            self._fail(f"{job.describe()}: written {self.cycle - job.issued} cycles after the job")
        double = int(self.dut.am_fail_s5_o.value)
        if double != job.double():
            self._fail(f"{job.describe()}: fail flag {double} at the write, flips {job.flips}")
        if int(self.dut.am_ctx_s5_o.value) != job.ctx:
            self._fail(f"{job.describe()}: context {int(self.dut.am_ctx_s5_o.value):#x} at the write, sent {job.ctx:#x}")
        if not job.double():
            row = int(self.dut.am_row_s5_o.value)
            expected = job.new_row(self.ecc)
            if row != expected:
                self._fail(f"{job.describe()}: row {row:#x}, expected {expected:#x}, flips {job.flips}")

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def run(self, jobs, what, gap=0, store=True):
        """Store every job's attributes and operand, then send the jobs, one a cycle unless gap is set"""
        if store:
            for job in jobs:
                self.store(job)
            await self.cycles(len(jobs) + 2)
        for job in jobs:
            self.jobs.append(job)
            for _ in range(gap):
                self.jobs.append(None)
        while self.jobs and self.jobs[-1] is None:
            self.jobs.pop()
        before = self.checked - len(self.in_flight)
        for _ in range(len(jobs) * (gap + 1) + WRITE_LATENCY + 4):
            await RisingEdge(self.dut.clk)
        await ReadOnly()
        done = self.checked - before
        self.log.info("cycle %d: %s, %d jobs written, %d errors so far", self.cycle, what, done, len(self.errors))
        assert not self.errors, "\n".join(self.errors[:10])
        assert done == len(jobs), f"{what}: {done} of {len(jobs)} jobs came out"
        await RisingEdge(self.dut.clk)
