# Atomic arithmetic of the reference model

from . import flits

OLD_BITS = 64
OLD_MASK = (1 << OLD_BITS) - 1


def size_bytes(size):
    return flits.AMO_SIZE_BYTES.get(size)


def decode_error(op, size, offset):
    """Why an Atomic is answered at decode, or None for a valid one"""
    if op not in flits.AMO_OP_NAMES:
        return "reserved operation"
    count = size_bytes(size)
    if count is None:
        return "reserved size"
    if offset % count:
        return "misaligned offset"
    return None


def op_name(op):
    return flits.AMO_OP_NAMES.get(op, f"op{op}")


def beat(offset):
    return offset >> 5


def _signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) else value


def compute(op, old, operand, count):
    """New value of a count-byte field from its old value and the operand, both unsigned"""
    bits = 8 * count
    mask = (1 << bits) - 1
    old &= mask
    operand &= mask
    if op == flits.AMO_SWAP:
        return operand
    if op == flits.AMO_ADD:
        return (old + operand) & mask
    if op == flits.AMO_AND:
        return old & operand
    if op == flits.AMO_OR:
        return old | operand
    if op == flits.AMO_XOR:
        return old ^ operand
    if op == flits.AMO_MIN:
        return old if _signed(old, bits) <= _signed(operand, bits) else operand
    if op == flits.AMO_MAX:
        return old if _signed(old, bits) >= _signed(operand, bits) else operand
    if op == flits.AMO_MINU:
        return min(old, operand)
    if op == flits.AMO_MAXU:
        return max(old, operand)
    raise ValueError(f"reserved atomic operation {op}")


def old_field(old, count):
    """The old value as AtomicData carries it: a 4-byte value is sign-extended to 64 bits"""
    return _signed(old, 8 * count) & OLD_MASK


def apply(line_value, op, size, offset, operand):
    """Old value field and new line value of an atomic on a 512-bit line value, little-endian"""
    count = size_bytes(size)
    shift = 8 * offset
    mask = (1 << (8 * count)) - 1
    old = (line_value >> shift) & mask
    new = compute(op, old, operand, count)
    return old_field(old, count), (line_value & ~(mask << shift)) | (new << shift)


def operand_of(data, size):
    """The operand in the low bits of a WriteData flit; the other bits are ignored"""
    return data & ((1 << (8 * size_bytes(size))) - 1)
