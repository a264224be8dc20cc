# Forged DAT in answers

from . import flits
from .flits import DATI, Msg
from .params import P


def send_stray(env, slice_index, hart, trk, op, value, beats=(0, 1), state=0, dirty=0, fwd=0):
    """Send DAT in beats from any hart, in the testbench or not, and announce them to the model

    The beats use the mesh's ordinary credits. The model judges each one as it reaches the slice.
    """
    for beat in beats:
        msg = Msg(DATI, op=op, hart=hart, trk=trk, beat=beat, state=state, dirty=dirty, fwd=fwd,
                  data=flits.beat_of(value, beat))
        env.model.stray_data.expect(slice_index, msg)
        env.mesh.hart_to_slice(hart, DATI, msg, slice_index)


def unreturned_dat_credits(env):
    """DAT in credits that a quiet slice still owes, by slice"""
    owed = {}
    for index, link in enumerate(env.mesh.links):
        channel = link.inbound[DATI]
        missing = P.DAT_BUF_DEPTH - channel.credits
        if missing or channel.queue:
            owed[index] = missing
    return owed
