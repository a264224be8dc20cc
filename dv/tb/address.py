# Line address fold, set and tag

from .params import P

LINE_W = P.LINE_W
LINE_BYTES = 1 << P.LINE_OFFSET_W


class AddressMap:
    """Slice, set and tag of a 42-bit line address for one configuration"""

    def __init__(self, num_slices, sets):
        if num_slices < 2 or num_slices & (num_slices - 1):
            raise ValueError("NUM_SLICES must be a power of two, at least 2")
        if sets & (sets - 1):
            raise ValueError("SETS must be a power of two")
        self.num_slices = num_slices
        self.sets = sets
        self.slice_w = num_slices.bit_length() - 1
        self.set_w = sets.bit_length() - 1
        self.tag_w = LINE_W - self.slice_w - self.set_w

    def fold(self, line):
        # XOR of the SLICE_W-bit chunks from bit 0 up, top chunk zero-padded
        mask = (1 << self.slice_w) - 1
        value = 0
        while line:
            value ^= line & mask
            line >>= self.slice_w
        return value

    def slice_of(self, line):
        return self.fold(line)

    def set_of(self, line):
        return (line >> self.slice_w) & ((1 << self.set_w) - 1)

    def tag_of(self, line):
        return line >> (self.slice_w + self.set_w)

    def line_of(self, slice_id, set_index, tag):
        # Rebuild the low chunk so that the fold gives the slice
        upper = (tag << (self.slice_w + self.set_w)) | (set_index << self.slice_w)
        low = slice_id ^ self.fold(upper)
        line = upper | low
        assert self.slice_of(line) == slice_id
        return line
