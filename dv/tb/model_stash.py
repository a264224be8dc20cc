# Stash observations at the slice ports

import collections

from . import flits
from .params import P


class PortLog:
    """Cycles of the AXI reads and writes of each line, the snoops to each hart and its DataPulls"""

    def __init__(self, env):
        self.env = env
        self.reads = collections.defaultdict(list)
        self.writes = collections.defaultdict(list)
        self.snoops = collections.defaultdict(list)
        self.pulls = collections.defaultdict(list)
        model = env.model
        on_ar = model.on_axi_ar
        on_aw = model.on_axi_aw
        on_slice_out = model.on_slice_out

        def ar_hook(slice_index, arid, addr, *rest):
            self.reads[addr >> P.LINE_OFFSET_W].append(model.now())
            on_ar(slice_index, arid, addr, *rest)

        def aw_hook(slice_index, awid, addr, *rest):
            self.writes[addr >> P.LINE_OFFSET_W].append(model.now())
            on_aw(slice_index, awid, addr, *rest)

        def out_hook(slice_index, msg):
            if msg.ch == flits.SNP:
                self.snoops[(msg.hart, msg.line)].append((model.now(), msg.op))
            elif msg.ch == flits.RSPO and msg.op == flits.DATA_PULL:
                self.pulls[msg.hart].append(model.now())
            on_slice_out(slice_index, msg)

        model.on_axi_ar = ar_hook
        model.on_axi_aw = aw_hook
        model.on_slice_out = out_hook

    def read_count(self, line, since=0):
        return sum(1 for cycle in self.reads.get(line, ()) if cycle >= since)

    def write_count(self, line, since=0):
        return sum(1 for cycle in self.writes.get(line, ()) if cycle >= since)

    def read_between(self, line, first, last):
        return any(first <= cycle <= last for cycle in self.reads.get(line, ()))

    def snoop_count(self, hart, line, op=None, since=0):
        return sum(1 for cycle, kind in self.snoops.get((hart, line), ())
                   if cycle >= since and (op is None or kind == op))

    def pull_count(self, hart, since=0):
        return sum(1 for cycle in self.pulls.get(hart, ()) if cycle >= since)
