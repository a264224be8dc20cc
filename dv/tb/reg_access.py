# Register sequences for the integrity, counter and walk tests

from . import apb
from .apb import H
from .model_regs import syndrome
from .params import P
from .sched import read_int

# Fields of a stored directory way entry in the test build (2 slices, 256 sets)
DIR_STATE = 0
DIR_TAG = 3
DIR_SHARERS = 36
DIR_RRPV = 68
DIR_PART = 70
DIR_DATA_W = 73
DATA_WORD_W = 64


class RegError(AssertionError):
    pass


async def read(env, addr):
    data, slverr = await env.apb.transfer(addr)
    if slverr:
        raise RegError(f"read of {addr:#06x} answered with PSLVERR")
    return data


async def write(env, addr, data, error=False):
    _, slverr = await env.apb.transfer(addr, write=True, data=data)
    if slverr != int(error):
        raise RegError(f"write of {data:#x} to {addr:#06x} answered with PSLVERR {slverr}")


# Error injection
async def inject_dir(env, slice_index, way, bits):
    """Arm flips of one or two bits of the directory entry of a way"""
    await inject(env, slice_index, H["APL_INJ_TARGET_DIR"], bits, way)


async def inject_data(env, slice_index, bits):
    """Arm flips of one to three bits of the next data beat written"""
    await inject(env, slice_index, H["APL_INJ_TARGET_DATA"], bits)


async def inject(env, slice_index, target, bits, way=0):
    two = len(bits) >= 2
    three = len(bits) == 3
    value = apb.place("INJ_BITS_BIT0", bits[0])
    if two:
        value |= apb.place("INJ_BITS_BIT1", bits[1])
    await write(env, apb.INJ_BITS, value)
    if three:
        await write(env, H["APL_INJ_BIT2"], apb.place("INJ_BIT2_BIT2", bits[2]))
    control = (apb.place("INJ_CTRL_SLICE", slice_index) | apb.place("INJ_CTRL_TARGET", target)
               | apb.place("INJ_CTRL_TWO", int(two)) | apb.place("INJ_CTRL_WAY", way)
               | apb.place("INJ_CTRL_ARM", 1))
    if three:
        control |= apb.place("INJ_CTRL_THREE", 1)
    env.log.info(f"arming slice {slice_index} {'data' if target else 'directory'} injection, bits {bits}, "
                 f"way {way}")
    await write(env, apb.INJ_CTRL, control)


def dir_syndrome(bits):
    return syndrome(DIR_DATA_W, bits)


def data_syndrome(bits):
    """Syndrome of the lowest damaged 64-bit word of a beat, from beat bit positions"""
    words = {}
    for bit in bits:
        if bit < 256:
            words.setdefault(bit // 64, []).append(bit % 64)
        else:
            words.setdefault((bit - 256) // 8, []).append(DATA_WORD_W + (bit - 256) % 8)
    low = min(words)
    return syndrome(DATA_WORD_W, words[low])


def flip_beat(value, beat, bits):
    """A 64-byte line value with data bits of one beat flipped (check bits leave it unchanged)"""
    for bit in bits:
        if bit < 256:
            value ^= 1 << (256 * beat + bit)
    return value


# Error log
class Log:
    def __init__(self, status, count, loc, addr_lo, addr_hi, syndrome_value):
        self.valid = apb.field(status, "ERR_STATUS_VALID")
        self.kind = apb.field(status, "ERR_STATUS_KIND")
        self.count = apb.field(count, "ERR_COUNT_VALUE")
        self.set = apb.field(loc, "ERR_LOC_SET")
        self.way = apb.field(loc, "ERR_LOC_WAY")
        self.hart = apb.field(loc, "ERR_LOC_HART")
        self.trk = apb.field(loc, "ERR_LOC_TRK")
        self.addr = (addr_hi & H["APL_ERR_ADDR_HI_MASK"]) << 32 | addr_lo
        self.syndrome = apb.field(syndrome_value, "ERR_SYNDROME")
        self.raw = (status, count, loc, addr_lo, addr_hi, syndrome_value)

    def __repr__(self):
        return (f"valid {self.valid} kind {self.kind} count {self.count} set {self.set} way {self.way} "
                f"hart {self.hart} trk {self.trk} addr {self.addr:#x} syndrome {self.syndrome:#04x}")


async def read_log(env, slice_index):
    values = []
    for name in ("STATUS", "COUNT", "LOC", "ADDR_LO", "ADDR_HI", "SYNDROME"):
        values.append(await read(env, apb.err_reg(slice_index, H[f"APL_ERR_{name}"])))
    return Log(*values)


async def clear_log(env, slice_index):
    await write(env, apb.err_reg(slice_index, H["APL_ERR_CLEAR"]), apb.place("ERR_CLEAR", 1))


async def expect_log(env, slice_index, kind, count=0, set_index=0, way=0, hart=0, trk=0, addr=0, syndrome_value=0,
                     count_at_least=False):
    """Compare the log of a slice with the first error that the test caused"""
    log = await read_log(env, slice_index)
    want = {"valid": 1, "kind": kind, "set": set_index, "way": way, "hart": hart, "trk": trk, "addr": addr,
            "syndrome": syndrome_value}
    wrong = [f"{name} {getattr(log, name):#x} (expected {value:#x})" for name, value in want.items()
             if getattr(log, name) != value]
    if count_at_least:
        if log.count < count:
            wrong.append(f"count {log.count} (expected at least {count})")
    elif log.count != count:
        wrong.append(f"count {log.count} (expected {count})")
    if wrong:
        raise AssertionError(f"error log of slice {slice_index}: " + ", ".join(wrong) + f"; read {log}")
    env.log.info(f"error log of slice {slice_index}: {log}")
    return log


async def expect_model_log(env, slice_index, since):
    """Compare the log of a slice with the errors that the model saw reported from cycle since on"""
    events = [event for event in env.model.regs.events[slice_index] if event.cycle >= since]
    if not events:
        await expect_empty_log(env, slice_index)
        return None
    first = min(events, key=lambda event: (event.cycle, event.kind))
    return await expect_log(env, slice_index, first.kind, count=min(len(events) - 1, 0xFFFF), set_index=first.set,
                            way=first.way, hart=first.hart, trk=first.trk, addr=first.addr,
                            syndrome_value=first.syndrome)


async def expect_empty_log(env, slice_index):
    log = await read_log(env, slice_index)
    if any(log.raw):
        raise AssertionError(f"error log of slice {slice_index} is not empty: {log}")


def irq(env):
    return read_int(env.dut.irq_o)


async def expect_irq(env, level, within=2):
    """irq_o must reach the level within a few cycles of the last register write"""
    for _ in range(within + 1):
        if irq(env) == level:
            return
        await env.sched.cycles(1)
    raise AssertionError(f"irq_o is {irq(env)}, expected {level} within {within} cycles")


# Fence and poisoned-line tables
async def fence_entries(env, slice_index):
    valid = await read(env, apb.fence_reg(slice_index, H["APL_FENCE_VALID"]))
    entries = {}
    for entry in range(H["APL_FENCE_ENTRIES"]):
        value = await read(env, apb.fence_entry(slice_index, entry))
        if value:
            entries[entry] = (apb.field(value, "FENCE_ENTRY_SET"), apb.field(value, "FENCE_ENTRY_WAY"),
                              apb.field(value, "FENCE_ENTRY_VALID"))
    return valid, entries


async def clear_fence(env, slice_index, entry):
    await write(env, apb.fence_reg(slice_index, H["APL_FENCE_CLEAR"]),
                apb.place("FENCE_CLEAR_INDEX", entry) | apb.place("FENCE_CLEAR_CLEAR", 1))


async def poison_entries(env, slice_index):
    valid = await read(env, apb.poison_reg(slice_index, H["APL_POISON_VALID"]))
    entries = {}
    for entry in range(H["APL_POISON_ENTRIES"]):
        low = await read(env, apb.poison_addr(slice_index, entry))
        high = await read(env, apb.poison_addr(slice_index, entry, high=True))
        if low or high:
            entries[entry] = (high & H["APL_POISON_ADDR_HI_MASK"]) << 32 | low
    return valid, entries


async def clear_poison(env, slice_index, entry):
    await write(env, apb.poison_reg(slice_index, H["APL_POISON_CLEAR"]),
                apb.place("POISON_CLEAR_INDEX", entry) | apb.place("POISON_CLEAR_CLEAR", 1))


# Counters
async def read_counters(env, num_slices=2):
    values = {}
    for s in range(num_slices):
        for p in range(P.NUM_PARTS):
            for name in ("HIT", "MISS", "OCC"):
                values[(name, s, p)] = await read(env, apb.counter_reg(s, p, H[f"APL_CNT_{name}"]))
    return values


async def check_counters(env, num_slices=2):
    """HIT, MISS and OCC of every slice and partition against the model, at quiescence"""
    await env.drain()
    await env.sched.cycles(16)
    seen = await read_counters(env, num_slices)
    wrong = env.model.regs.compare_counters(seen, num_slices)
    totals = {name: sum(seen[(name, s, p)] for s in range(num_slices) for p in range(P.NUM_PARTS))
              for name in ("HIT", "MISS", "OCC")}
    env.log.info(f"counters: {totals['HIT']} hits, {totals['MISS']} misses, {totals['OCC']} resident lines")
    if wrong:
        raise AssertionError(f"{len(wrong)} counter(s) differ from the model:\n  " + "\n  ".join(wrong))
    return seen


# Partition flush walks
def flush_control(flush, by_part, part=0, ways=0, start=True):
    return (apb.place("FLUSH_CTRL_WAYS", ways) | apb.place("FLUSH_CTRL_PART", part)
            | apb.place("FLUSH_CTRL_BY_PART", int(by_part)) | apb.place("FLUSH_CTRL_FLUSH", int(flush))
            | apb.place("FLUSH_CTRL_START", int(start)))


async def start_walk(env, slice_index, flush, by_part, part=0, ways=0, lines=None):
    env.model.regs.walk_start(slice_index, flush, by_part, part, ways, lines)
    env.log.info(f"starting a {'flush' if flush else 'clean'} walk in slice {slice_index}, "
                 + (f"partition {part}" if by_part else f"ways {ways:#06x}"))
    await write(env, apb.flush_reg(slice_index, H["APL_FLUSH_CTRL"]), flush_control(flush, by_part, part, ways))


async def walk_status(env, slice_index):
    value = await read(env, apb.flush_reg(slice_index, H["APL_FLUSH_STATUS"]))
    return apb.field(value, "FLUSH_STATUS_BUSY"), apb.field(value, "FLUSH_STATUS_DONE")


async def wait_walk(env, slice_index, limit=20_000):
    """Poll FLUSH_STATUS until DONE, then let the model settle the walk"""
    start = env.sched.now()
    while True:
        busy, done = await walk_status(env, slice_index)
        if done and not busy:
            break
        if env.sched.now() - start > limit:
            raise AssertionError(f"the walk of slice {slice_index} did not end within {limit} cycles "
                                 f"(BUSY {busy}, DONE {done})")
        env.raise_errors()
        await env.sched.cycles(64)
    env.log.info(f"walk of slice {slice_index} done after {env.sched.now() - start} cycles")
    return env.model.regs.walk_done(slice_index)
