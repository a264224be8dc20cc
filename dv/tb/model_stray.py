# Stray DAT in answers

import collections

from . import flits
from .hart import I, S
from .model import DONE, Txn
from .model_regs import PROTOCOL


class Double:
    """A hart that answers one snoop twice, once with SnpResp and once with SnpRespData"""

    def __init__(self, agent):
        self.agent = agent
        self.taken = None
        self.dropped = None


class StrayData:
    """DAT in beats that a test forged, and answers that a hart sent twice

    A forged beat that no tracker takes is dropped by the model, and one that a tracker takes is checked as
    any answer is.
    """

    def __init__(self, model):
        self.model = model
        self.expected = collections.Counter()
        self.beats = collections.defaultdict(set)
        self.dropped = collections.Counter()
        self.doubles = {}

    def expect(self, slice_index, msg):
        """Announce one forged beat before it is sent"""
        self.expected[self._key(slice_index, msg)] += 1

    def expect_double(self, slice_index, hart, trk, agent=None):
        """Announce that a hart sends both a SnpResp and a SnpRespData naming one tracker

        The slice takes the one that arrives first and drops the other. The line then holds what the taken
        answer says: its data when it is dirty SnpRespData, and otherwise the data of memory, so the line
        must be clean in the slice. The agent, when given, is made to hold the copy that the taken answer
        leaves it.
        """
        self.doubles[(slice_index, hart, trk)] = Double(agent)

    def double(self, slice_index, hart, trk):
        return self.doubles.get((slice_index, hart, trk))

    def _key(self, slice_index, msg):
        return (slice_index, msg.op, msg.hart, msg.trk, msg.beat)

    def waited_for(self, slice_index, msg):
        """True when a tracker takes the WriteData: from the hart of its DataPull while it waits for that beat"""
        op = self.model.trk_ops.get((slice_index, msg.trk))
        if not isinstance(op, Txn) or not op.got_pull or op.hart != msg.hart or op.status == DONE:
            return False
        if op.op == flits.ATOMIC:
            return op.operand is None
        return msg.beat not in op.wdata

    def drop(self, slice_index, msg):
        """True when the WriteData beat is a forged one that no tracker waits for, which the model then ignores"""
        key = self._key(slice_index, msg)
        if self.expected[key] <= 0:
            return False
        if self.waited_for(slice_index, msg):
            # Leave the beat to the normal checks; the forged beat stays unseen and the test reports it
            return False
        self.expected[key] -= 1
        self.dropped["WriteData"] += 1
        self.model.cover("stray", "WriteData dropped")
        return True

    def taken(self, slice_index, msg):
        """A SnpRespData beat that its tracker took, forged or not"""
        key = self._key(slice_index, msg)
        if self.expected[key] > 0:
            self.expected[key] -= 1
            self.model.cover("stray", "forged SnpRespData taken")

    def _drop_double(self, slice_index, msg, kind):
        double = self.double(slice_index, msg.hart, msg.trk)
        if double is None or double.dropped is not None:
            return False
        double.dropped = kind
        self.model.cover("double answer", f"{kind} dropped")
        return True

    def drop_answer(self, slice_index, msg):
        """True when a SnpResp that no snoop waits for is the second answer of a hart that answered twice"""
        if not self._drop_double(slice_index, msg, "SnpResp"):
            return False
        self.dropped["SnpResp"] += 1
        self.model.regs.note_event(slice_index, PROTOCOL, hart=msg.hart, trk=msg.trk)
        return True

    def drop_answer_data(self, slice_index, msg):
        """Drop a SnpRespData beat that no tracker takes, and log the answer once, at its beat 1"""
        model = self.model
        key = self._key(slice_index, msg)
        answer = (slice_index, msg.hart, msg.trk)
        beats = self.beats[answer]
        forged = self.expected[key] > 0
        if forged:
            self.expected[key] -= 1
        doubled = msg.beat == 0 and self._drop_double(slice_index, msg, "SnpRespData")
        if not (forged or doubled or (msg.beat == 1 and 0 in beats)):
            if not beats:
                del self.beats[answer]
            model.error(f"SnpRespData {msg} matches no snoop of slice {slice_index} that waits for its hart")
            return
        if msg.beat in beats:
            model.error(f"SnpRespData {msg} repeats beat {msg.beat} before the answer was whole")
        beats.add(msg.beat)
        if msg.beat == 1:
            del self.beats[answer]
            self.dropped["SnpRespData"] += 1
            model.regs.note_event(slice_index, PROTOCOL, hart=msg.hart, trk=msg.trk)
            model.cover("stray", "SnpRespData dropped")

    def adopt(self, slice_index, snoop, answer):
        """Make the line hold what the taken answer of a hart that answered twice says"""
        double = self.double(slice_index, snoop.hart, snoop.trk)
        if double is None:
            return
        model = self.model
        line = snoop.line
        double.taken = answer
        if answer.has_data and answer.dirty:
            model.latest[line] = answer.data
        else:
            rec = model._rec(line)
            if rec.last_write is not None:
                model.latest[line] = rec.last_write
            elif rec.mem is not None:
                model.latest[line] = rec.mem
            else:
                model.latest[line] = model.initial(line)
        model.cover("double answer", f"{answer!r} taken")
        if double.agent is not None:
            double.agent.take_copy(line, S if answer.state == flits.RESP_S else I, model.value_of(line))

    def unseen(self):
        """Forged beats that never reached the slice, answers still missing a beat, and unfinished doubles"""
        left = [f"{flits.OP_NAMES[flits.DATI][op]} beat {beat} from hart {hart} naming tracker {trk} at slice "
                f"{slice_index}" for (slice_index, op, hart, trk, beat), count in self.expected.items()
                for _ in range(count)]
        left += [f"SnpRespData from hart {hart} naming tracker {trk} at slice {slice_index} with beats "
                 f"{sorted(beats)} only" for (slice_index, hart, trk), beats in self.beats.items()]
        left += [f"hart {hart} answered tracker {trk} at slice {slice_index} twice, and the model took "
                 f"{double.taken} and dropped {double.dropped}" for (slice_index, hart, trk), double
                 in self.doubles.items() if double.taken is None or double.dropped is None]
        return left
