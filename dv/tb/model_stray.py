# Stray DAT in answers

import collections

from . import flits
from .model import DONE, Txn
from .model_regs import PROTOCOL


class StrayData:
    """DAT in beats that a test forged, dropped by the model when no tracker of the slice takes them"""

    def __init__(self, model):
        self.model = model
        self.expected = collections.Counter()
        self.beats = collections.defaultdict(set)
        self.dropped = collections.Counter()

    def expect(self, slice_index, msg):
        """Announce one forged beat before it is sent"""
        self.expected[self._key(slice_index, msg)] += 1

    def _key(self, slice_index, msg):
        return (slice_index, msg.op, msg.hart, msg.trk, msg.beat)

    def waited_for(self, slice_index, msg):
        """True when a tracker takes the beat: WriteData from the hart of its DataPull while it waits for that
        beat, or SnpRespData from a hart that it snooped and whose answer it still waits for"""
        model = self.model
        if msg.op == flits.WRITE_DATA:
            op = model.trk_ops.get((slice_index, msg.trk))
            if not isinstance(op, Txn) or not op.got_pull or op.hart != msg.hart or op.status == DONE:
                return False
            if op.op == flits.ATOMIC:
                return op.operand is None
            return msg.beat not in op.wdata
        return (slice_index, msg.trk, msg.hart) in model.snoop_index

    def drop(self, slice_index, msg):
        """True when the beat is a forged one that no tracker waits for, which the model then ignores"""
        key = self._key(slice_index, msg)
        if self.expected[key] <= 0:
            return False
        if self.waited_for(slice_index, msg):
            # Leave the beat to the normal checks; the forged beat stays unseen and the test reports it
            return False
        self.expected[key] -= 1
        model = self.model
        if msg.op == flits.WRITE_DATA:
            self.dropped["WriteData"] += 1
            model.cover("stray", "WriteData dropped")
            return True

        # Log a SnpRespData once, when its second beat arrives
        answer = (slice_index, msg.hart, msg.trk)
        beats = self.beats[answer]
        if msg.beat in beats:
            model.error(f"forged SnpRespData {msg} repeats beat {msg.beat} before the answer was whole")
        beats.add(msg.beat)
        if len(beats) == 2:
            del self.beats[answer]
            self.dropped["SnpRespData"] += 1
            model.regs.note_event(slice_index, PROTOCOL, hart=msg.hart, trk=msg.trk)
            model.cover("stray", "SnpRespData dropped")
        return True

    def unseen(self):
        """Forged beats that never reached the slice as strays, and answers still missing a beat"""
        left = [f"{flits.OP_NAMES[flits.DATI][op]} beat {beat} from hart {hart} naming tracker {trk} at slice "
                f"{slice_index}" for (slice_index, op, hart, trk, beat), count in self.expected.items()
                for _ in range(count)]
        left += [f"SnpRespData from hart {hart} naming tracker {trk} at slice {slice_index} with beats "
                 f"{sorted(beats)} only" for (slice_index, hart, trk), beats in self.beats.items()]
        return left
