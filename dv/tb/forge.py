# Forged answers on RSP in and DAT in

from . import flits
from .address import LINE_BYTES
from .flits import DATI, Msg
from .params import P
from .watchers import Listener


def send_unawaited(env, hart, op, slice_index, trk):
    """Send a CompAck, StashAccept or StashDecline from a hart that the tracker did not ask

    The model is told to expect it dropped and not logged.
    """
    env.model.regs.expect_stray(slice_index, hart, trk, logged=False)
    msg = flits.Msg(flits.RSPI, op=op, hart=hart, trk=trk)
    env.mesh.hart_to_slice(hart, flits.RSPI, msg, slice_index)
    env.log.info(f"hart {hart} sends {flits.OP_NAMES[flits.RSPI][op]} naming tracker {trk} of slice {slice_index}")


class SliceOut(Listener):
    """Messages that the slices send about one line or to one hart"""

    def __init__(self, env, line, harts):
        self.line = line
        self.harts = set(harts)
        self.seen = []
        env.mesh.listeners.append(self)

    def on_slice_out(self, slice_index, msg):
        if msg.hart in self.harts or (msg.ch == flits.SNP and msg.line == self.line):
            self.seen.append(msg)

    def of(self, ch, hart=None):
        return [msg for msg in self.seen if msg.ch == ch and (hart is None or msg.hart == hart)]


def send_stray(env, slice_index, hart, trk, op, value, beats=(0, 1), state=0, dirty=0, fwd=0):
    """Send DAT in beats from any hart, in the testbench or not, and announce them to the model

    The beats use the mesh's ordinary credits. The model judges each one as it reaches the slice.
    """
    for beat in beats:
        msg = Msg(DATI, op=op, hart=hart, trk=trk, beat=beat, state=state, dirty=dirty, fwd=fwd,
                  data=flits.beat_of(value, beat))
        env.model.stray_data.expect(slice_index, msg)
        env.mesh.hart_to_slice(hart, DATI, msg, slice_index)


def send_snoop_response(env, slice_index, hart, trk, state, fwd=0):
    """Send a SnpResp from any hart; the test tells the model beforehand how to judge it"""
    msg = Msg(flits.RSPI, op=flits.SNP_RESP, hart=hart, trk=trk, state=state, fwd=fwd)
    env.mesh.hart_to_slice(hart, flits.RSPI, msg, slice_index)


def line_in_memory(env, line):
    """Line value held by the memory model of its slice"""
    memory = env.memories[env.amap.slice_of(line)]
    return int.from_bytes(memory.ram.read(line * LINE_BYTES, LINE_BYTES), "little")


def unreturned_dat_credits(env):
    """DAT in credits that a quiet slice still owes, by slice"""
    owed = {}
    for index, link in enumerate(env.mesh.links):
        channel = link.inbound[DATI]
        missing = P.DAT_BUF_DEPTH - channel.credits
        if missing or channel.queue:
            owed[index] = missing
    return owed


class PortTimes(Listener):
    """Cycles of the flits that one slice took in and sent out"""

    def __init__(self, env, slice_index):
        self.slice_index = slice_index
        self.taken = []
        self.sent = []
        env.mesh.listeners.append(self)

    def on_slice_in(self, slice_index, msg):
        if slice_index == self.slice_index:
            self.taken.append(msg)

    def on_slice_out(self, slice_index, msg):
        if slice_index == self.slice_index:
            self.sent.append(msg)

    @staticmethod
    def _pick(msgs, ch, op=None, hart=None, trk=None, line=None):
        return [msg for msg in msgs if msg.ch == ch and (op is None or msg.op == op) and
                (hart is None or msg.hart == hart) and (trk is None or msg.trk == trk) and
                (line is None or getattr(msg, "line", None) == line)]

    def ins(self, ch, **fields):
        return self._pick(self.taken, ch, **fields)

    def outs(self, ch, **fields):
        return self._pick(self.sent, ch, **fields)
