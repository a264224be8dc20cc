# Random and streaming workloads for the hart agents

from . import flits
from .hart import I

DEFAULT_MIX = {
    "load": 30,
    "store": 25,
    "evict": 12,
    "read_unique": 4,
    "upgrade": 4,
    "clean_shared": 4,
    "clean_invalid": 4,
    "make_invalid": 2,
    "stash": 4,
    "mask": 1,
}

# Share of atomics with a reserved operation or size or a misaligned offset
ATOMIC_INVALID = 0.05

# Operands near the edges of the signed and unsigned compares
EDGE_OPERANDS = (0, 1, 0x7FFF_FFFF, 0x8000_0000, 0xFFFF_FFFF, 0x7FFF_FFFF_FFFF_FFFF, 0x8000_0000_0000_0000,
                 0xFFFF_FFFF_FFFF_FFFF)


def random_atomic(rng):
    """Operation, size code, offset and operand of a random Atomic, now and then an invalid one"""
    op = rng.choice(sorted(flits.AMO_OP_NAMES))
    size = rng.choice((flits.AMO_SIZE_4, flits.AMO_SIZE_8))
    count = flits.AMO_SIZE_BYTES[size]
    offset = rng.randrange(0, 64, count)
    if rng.random() < ATOMIC_INVALID:
        fault = rng.choice(("operation", "size", "offset"))
        if fault == "operation":
            op = rng.randrange(len(flits.AMO_OP_NAMES), 1 << 4)
        elif fault == "size":
            size = rng.choice((0, 1))
        else:
            offset = rng.randrange(0, 64 - count, count) + rng.randrange(1, count)
    choice = rng.random()
    if choice < 0.3:
        operand = rng.choice(EDGE_OPERANDS)
    elif choice < 0.6:
        operand = rng.randrange(16)
    else:
        operand = rng.getrandbits(64)
    return op, size, offset, operand


class RandomTraffic:
    """Random operations from each hart on a shared pool of lines"""

    def __init__(self, env, lines, ops_per_hart, mix=None, masks=None):
        self.env = env
        self.lines = list(lines)
        self.ops_per_hart = ops_per_hart
        self.mix = dict(mix or DEFAULT_MIX)
        if not env.stash_en:
            self.mix.pop("stash", None)
        self.masks = masks or [0xFFFF, 0x00FF, 0xFF00, 0x0F0F, 0x0001, 0x8000, 0x0000]
        self.issued = {}
        self.kinds = list(self.mix)
        self.weights = [self.mix[kind] for kind in self.kinds]

    def done(self):
        return all(self.issued.get(hart, 0) >= self.ops_per_hart for hart in self.env.harts)

    def next(self, agent):
        count = self.issued.get(agent.hart, 0)
        if count >= self.ops_per_hart:
            return False
        rng = agent.rng
        kind = rng.choices(self.kinds, self.weights)[0]
        if kind == "mask":
            if any(key[0] == "mask" for key in agent.busy if isinstance(key, tuple)):
                return False
            self.issued[agent.hart] = count + 1
            agent.op_mask(rng.choice(self.masks))
            return True
        line = rng.choice(self.lines)
        if not agent.line_free(line):
            return False
        state = agent.state(line)
        self.issued[agent.hart] = count + 1
        if kind == "load":
            agent.op_load(line)
        elif kind == "store":
            agent.op_store(line)
        elif kind == "evict":
            if state == I:
                agent.op_load(line)
            else:
                agent.op_evict(line)
        elif kind == "read_unique":
            if state in (I, "S"):
                agent.op_read_unique(line)
            else:
                agent.op_store(line)
        elif kind == "upgrade":
            if state == "S":
                agent.op_upgrade(line)
            else:
                agent.op_store(line)
        elif kind == "clean_shared":
            agent.op_clean_shared(line)
        elif kind == "clean_invalid":
            agent.op_clean_invalid(line)
        elif kind == "make_invalid":
            agent.op_make_invalid(line)
        elif kind == "stash":
            target = rng.choice(list(self.env.harts))
            agent.op_stash(line, target)
        elif kind == "atomic":
            agent.op_atomic(line, *random_atomic(rng))
        return True


class StreamTraffic:
    """Each hart reads its own run of lines once; a share of them is written"""

    def __init__(self, env, lines_per_hart, write_share=0.0, base_tag=1 << 12):
        self.env = env
        self.write_share = write_share
        self.streams = {}
        harts = sorted(env.harts)
        total = lines_per_hart * len(harts)
        # Consecutive line addresses spread over both slices and every set
        for index, hart in enumerate(harts):
            first = (base_tag << 9) + index * lines_per_hart
            self.streams[hart] = iter(range(first, first + lines_per_hart))
        self.all_lines = [line for hart in harts for line in
                          range((base_tag << 9) + harts.index(hart) * lines_per_hart,
                                (base_tag << 9) + (harts.index(hart) + 1) * lines_per_hart)]
        self.total = total
        self.finished = set()

    def next(self, agent):
        stream = self.streams.get(agent.hart)
        line = next(stream, None) if stream is not None else None
        if line is None:
            self.finished.add(agent.hart)
            return False
        if agent.rng.random() < self.write_share:
            agent.op_read_unique(line, store=True)
        else:
            agent.op_load(line)
        return True


class HitTraffic:
    """Reads of lines that stay resident in the slices; private caches evict clean"""

    def __init__(self, env, lines, reads_per_hart):
        self.env = env
        self.lines = list(lines)
        self.reads_per_hart = reads_per_hart
        self.issued = {}

    def next(self, agent):
        count = self.issued.get(agent.hart, 0)
        if count >= self.reads_per_hart:
            return False
        line = agent.rng.choice(self.lines)
        if not agent.line_free(line) or agent.state(line) != I:
            return False
        self.issued[agent.hart] = count + 1
        agent.op_load(line)
        return True
