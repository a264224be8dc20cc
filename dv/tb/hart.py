# MESI private cache agent of one hart

import collections
import hashlib
import random

from cocotb.triggers import Event

from . import flits, model_amo
from .flits import DATI, DATO, REQ, RSPI, RSPO, SNP, Msg
from .params import P

I, S, E, M = "I", "S", "E", "M"

GRANT_STATE = {flits.GRANT_S: S, flits.GRANT_E: E, flits.GRANT_M: M}

READ_OPS = (flits.RD_SHARED, flits.RD_UNIQUE, flits.CLEAN_UNIQUE)
EVICTION_OPS = (flits.EVICT_CLEAN, flits.WRITE_BACK)
UNREFUSED_OPS = EVICTION_OPS + (flits.MASK_UPDATE,)


def unique_value(line, hart, sequence):
    """A 512-bit line value that no other store ever writes"""
    seed = f"{line:x}:{hart}:{sequence}".encode()
    return int.from_bytes(hashlib.blake2b(seed, digest_size=64).digest(), "little")


class HartConfig:
    def __init__(self, delay=(0, 6), capacity=16, max_outstanding=8, think=(0, 4),
                 stash_accept=0.7, snp_clean_state=S, write_back_delay=0, operand_delay=(0, 6), operand_late=0.1,
                 operand_late_cycles=(40, 300)):
        self.delay = delay
        self.capacity = capacity
        self.max_outstanding = max_outstanding
        self.think = think
        self.stash_accept = stash_accept
        self.snp_clean_state = snp_clean_state
        self.write_back_delay = write_back_delay
        # The operand of an Atomic follows its DataPull after operand_delay cycles, and with chance
        # operand_late after operand_late_cycles more
        self.operand_delay = operand_delay
        self.operand_late = operand_late
        self.operand_late_cycles = operand_late_cycles


class HartTxn:
    __slots__ = ("op", "line", "txn", "slice", "granted", "target", "mask", "value", "store",
                 "done", "grant", "err", "beats", "trk", "refused", "sent", "issued", "finished", "key",
                 "seq", "first_sent", "answered", "amo_op", "amo_size", "amo_offset", "operand", "old", "answer")

    def __init__(self, op, line, slice_index, target=0, mask=0, value=0, store=False, amo_op=0, amo_size=0,
                 amo_offset=0, operand=0):
        self.op = op
        self.line = line
        self.slice = slice_index
        self.txn = None
        self.granted = 0
        self.target = target
        self.mask = mask
        self.value = value
        self.store = store
        self.done = Event()
        self.grant = None
        self.err = 0
        self.beats = {}
        self.trk = None
        self.refused = 0
        self.sent = 0
        self.issued = None
        self.finished = None
        self.seq = None
        self.first_sent = None
        self.answered = False
        self.amo_op = amo_op
        self.amo_size = amo_size
        self.amo_offset = amo_offset
        self.operand = operand
        # Set when an Atomic ends: the answer's name and the 64-bit old value field of its AtomicData
        self.old = None
        self.answer = None
        self.key = line if op != flits.MASK_UPDATE else ("mask", slice_index)

    @property
    def name(self):
        return flits.OP_NAMES[REQ][self.op]


class HartAgent:
    """Event-driven MESI cache: all work happens in message and timer callbacks"""

    def __init__(self, env, hart, rng, config):
        self.env = env
        self.hart = hart
        self.rng = rng
        self.config = config
        self.mesh = env.mesh
        self.sched = env.sched
        self.amap = env.amap
        self.checker = env.model
        self.traffic = None
        self.stopped = False
        # Filler for the bits that the slice must ignore, drawn apart so that other traffic keeps its sequence
        self.filler = random.Random(hart * 7919 + 17)
        self.reset()

    # State
    def reset(self):
        self.lines = {}
        self.data = {}
        self.wbb = {}
        self.busy = {}
        self.txns = {}
        self.free_txn = collections.deque(range(1 << P.TXN_W))
        self.refused = collections.defaultdict(collections.deque)
        self.held = collections.defaultdict(collections.deque)
        self.mask_block = {}
        self.early_grants = collections.Counter()
        self.issue_count = 0
        self.ack_at = {}
        self.last_send = collections.defaultdict(int)
        self.offers = {}
        self.sequence = 0
        self.outstanding = 0
        self.completed = 0
        self.errors = []
        self.waiting_txn = collections.deque()
        self.pump_pending = False
        self.traffic = None
        self.mask = (1 << 16) - 1

    def fail(self, text):
        message = f"cycle {self.sched.now()}: hart {self.hart}: {text}"
        self.errors.append(message)
        self.checker.on_error(message)

    def state(self, line):
        return self.lines.get(line, I)

    def line_free(self, line):
        return line not in self.busy

    def _set_state(self, line, state, value=None):
        if state == I:
            self.lines.pop(line, None)
            self.data.pop(line, None)
        else:
            self.lines[line] = state
            if value is not None:
                self.data[line] = value
        self.checker.agent_state(self.hart, line, state, self.data.get(line))

    def take_copy(self, line, state, value):
        """Hold the line as the slice's judgement of a doubled snoop answer leaves it"""
        self._set_state(line, state, value)

    def _new_value(self, line):
        self.sequence += 1
        return unique_value(line, self.hart, self.sequence)

    def _store(self, line):
        state = self.state(line)
        if state not in (E, M):
            self.fail(f"store to line {line:#x} in state {state}")
            return
        value = self._new_value(line)
        self.lines[line] = M
        self.data[line] = value
        self.checker.agent_store(self.hart, line, value)

    # Sending
    def _delay(self):
        return self.rng.randint(*self.config.delay)

    def _send(self, ch, msg, slice_index):
        self.sched.after(self._delay(), self.mesh.hart_to_slice, self.hart, ch, msg, slice_index)

    def _send_req(self, txn):
        # Requests to one slice leave in the order they are issued
        msg = Msg(REQ, op=txn.op, hart=self.hart, txn=txn.txn, line=txn.line if txn.op != flits.MASK_UPDATE else 0,
                  granted=txn.granted, target=txn.target, mask=txn.mask)
        if txn.op == flits.ATOMIC:
            msg.amo_op, msg.amo_size, msg.amo_offset = txn.amo_op, txn.amo_size, txn.amo_offset
            # Fill the target and mask, which an Atomic leaves unused
            msg.target = self.filler.randrange(1 << P.HART_W)
            msg.mask = self.filler.randrange(1 << P.MASK_W)
        at = max(self.sched.now() + self._delay(), self.last_send[txn.slice])
        if txn.op != flits.MASK_UPDATE:
            # The CompAck of the line's last read leaves first
            at = max(at, self.ack_at.get(txn.line, 0) + 1)
        self.last_send[txn.slice] = at
        if txn.first_sent is None:
            txn.first_sent = at
        txn.sent += 1
        self.sched.at(at, self.mesh.hart_to_slice, self.hart, REQ, msg, txn.slice)

    def _issue(self, txn):
        if not self.free_txn:
            self.waiting_txn.append(txn)
            return
        txn.txn = self.free_txn.popleft()
        txn.issued = self.sched.now()
        self.issue_count += 1
        txn.seq = self.issue_count
        self.txns[txn.txn] = txn
        self.outstanding += 1
        self.held[txn.slice].append(txn)
        if txn.op == flits.MASK_UPDATE:
            self.mask_block[txn.slice] = txn
        self._release_held(txn.slice)

    def _may_send(self, txn):
        slice_index = txn.slice
        block = self.mask_block.get(slice_index)
        if txn.op == flits.MASK_UPDATE:
            # A MaskUpdate waits for every refused request to be resent
            if self.refused[slice_index]:
                return False
            # A refused one also waits for the RetryAck of an older request, which can still be in the mesh
            return not (txn.refused and self._unanswered_before(txn))
        if block is not None and block.seq < txn.seq:
            return False
        if not self._unrefused(txn) and self.refused[slice_index]:
            return False
        return True

    def _unanswered_before(self, txn):
        return any(other.slice == txn.slice and other.seq < txn.seq and other.sent and not other.answered and
                   not other.granted and not self._unrefused(other) for other in self.txns.values())

    def _unrefused(self, txn):
        return txn.op in UNREFUSED_OPS or self._at_decode(txn)

    def _at_decode(self, txn):
        # An Atomic answered at decode is never refused, so it may pass a refusal as an eviction does
        if txn.op != flits.ATOMIC:
            return False
        return not self.env.amo_en or model_amo.decode_error(txn.amo_op, txn.amo_size, txn.amo_offset) is not None

    def _note_answer(self, txn):
        # Look at held requests once this response has been handled
        if not txn.answered:
            txn.answered = True
            if self.held[txn.slice]:
                self.sched.after(1, self._release_held, txn.slice)

    def _release_held(self, slice_index):
        # Held requests leave in issue order, so none passes an older one
        held = self.held[slice_index]
        while held and self._may_send(held[0]):
            txn = held.popleft()
            if txn.op == flits.MASK_UPDATE and txn.sent:
                txn.granted = 0
            self._send_req(txn)
            if txn.op == flits.MASK_UPDATE:
                break

        # Let evictions pass requests held only by a refusal, because they are never refused
        if held and self.refused[slice_index]:
            for txn in [item for item in held if (item.op in EVICTION_OPS or self._at_decode(item)) and
                        self._may_send(item)]:
                held.remove(txn)
                self._send_req(txn)

    def _finish(self, txn, grant=None, err=0):
        txn.grant = grant
        txn.err = err
        txn.finished = self.sched.now()
        self.txns.pop(txn.txn, None)
        self.free_txn.append(txn.txn)
        if self.busy.get(txn.key) is txn:
            del self.busy[txn.key]
        if txn.op == flits.MASK_UPDATE and self.mask_block.get(txn.slice) is txn:
            del self.mask_block[txn.slice]
            self._release_held(txn.slice)
        self.outstanding -= 1
        self.completed += 1
        self.checker.agent_done(self.hart, txn)
        txn.done.set()
        if self.waiting_txn:
            self._issue(self.waiting_txn.popleft())
        self._schedule_pump()

    def _begin(self, op, line, **fields):
        slice_index = self.amap.slice_of(line) if op != flits.MASK_UPDATE else fields.pop("slice_index")
        txn = HartTxn(op, line, slice_index, **fields)
        if txn.key in self.busy:
            raise RuntimeError(f"hart {self.hart}: line {line:#x} already has a transaction")
        self.busy[txn.key] = txn
        self._issue(txn)
        return txn

    # Operations, each returning the transaction it started or None
    def op_load(self, line):
        if self.state(line) != I:
            self.checker.agent_load(self.hart, line, self.data[line])
            return None
        self._make_room()
        return self._begin(flits.RD_SHARED, line)

    def op_read_unique(self, line, store=False):
        self._make_room(line)
        return self._begin(flits.RD_UNIQUE, line, store=store)

    def op_store(self, line):
        state = self.state(line)
        if state in (E, M):
            self._store(line)
            return None
        if state == S:
            return self._begin(flits.CLEAN_UNIQUE, line, store=True)
        return self.op_read_unique(line, store=True)

    def op_upgrade(self, line, store=False):
        return self._begin(flits.CLEAN_UNIQUE, line, store=store)

    def op_evict(self, line):
        state = self.state(line)
        if state == I:
            return None
        if state == M:
            self.wbb[line] = self.data[line]
            self._set_state(line, I)
            return self._begin(flits.WRITE_BACK, line)
        self._set_state(line, I)
        return self._begin(flits.EVICT_CLEAN, line)

    def op_clean_shared(self, line):
        return self._begin(flits.CLEAN_SHARED, line)

    def op_clean_invalid(self, line):
        return self._begin(flits.CLEAN_INVALID, line)

    def op_make_invalid(self, line):
        return self._begin(flits.MAKE_INVALID, line)

    def op_stash(self, line, target):
        value = self._new_value(line)
        return self._begin(flits.STASH, line, target=target, value=value)

    def op_atomic(self, line, op, size, offset, operand):
        """Atomic on the line: op and size as coded in the flit, offset in bytes, operand as an integer"""
        return self._begin(flits.ATOMIC, line, amo_op=op, amo_size=size, amo_offset=offset,
                           operand=operand & ((1 << 64) - 1))

    def op_mask(self, mask):
        self.mask = mask
        started = []
        for slice_index in range(self.amap.num_slices):
            started.append(self._begin(flits.MASK_UPDATE, 0, slice_index=slice_index, mask=mask))
        return started

    def _make_room(self, keep=None):
        if len(self.lines) < self.config.capacity:
            return
        candidates = [line for line in self.lines if line not in self.busy and line != keep]
        if candidates:
            self.op_evict(self.rng.choice(candidates))

    # Random traffic
    def start_traffic(self, traffic):
        self.traffic = traffic
        self.stopped = False
        self._schedule_pump(0)

    def stop_traffic(self):
        self.stopped = True

    def _schedule_pump(self, delay=None):
        if self.traffic is None or self.stopped or self.pump_pending:
            return
        self.pump_pending = True
        if delay is None:
            delay = self.rng.randint(*self.config.think)
        self.sched.after(max(1, delay), self._pump)

    def _pump(self):
        self.pump_pending = False
        if self.traffic is None or self.stopped:
            return
        budget = 4
        while self.outstanding < self.config.max_outstanding and budget > 0:
            budget -= 1
            if not self.traffic.next(self):
                break
        if self.outstanding < self.config.max_outstanding:
            self._schedule_pump()

    # Receiving
    def receive(self, msg):
        if msg.ch == SNP:
            self._on_snoop(msg)
        elif msg.ch == RSPO:
            self._on_response(msg)
        elif msg.ch == DATO:
            self._on_data(msg)
        else:
            self.fail(f"unexpected message {msg}")

    def _txn_of(self, msg):
        txn = self.txns.get(msg.txn)
        if txn is None:
            self.fail(f"{msg} names no outstanding transaction")
        return txn

    def _on_response(self, msg):
        if msg.op == flits.CREDIT_GRANT:
            self._on_credit_grant(msg)
            return
        txn = self._txn_of(msg)
        if txn is None:
            return
        self._note_answer(txn)
        if msg.op == flits.RETRY_ACK:
            if txn.op in EVICTION_OPS or self._at_decode(txn) or txn.granted:
                self.fail(f"{txn.name} refused: {msg}")
            txn.refused += 1
            if txn.op == flits.MASK_UPDATE:
                # Resent without a grant once every refused request has been resent
                self.held[txn.slice].appendleft(txn)
                self._release_held(txn.slice)
            else:
                # RetryAcks may arrive out of order, so keep the refused requests by age
                queue = self.refused[txn.slice]
                queue.append(txn)
                ordered = sorted(queue, key=lambda item: item.seq)
                queue.clear()
                queue.extend(ordered)
                while self.early_grants[txn.slice] and queue:
                    self.early_grants[txn.slice] -= 1
                    self._resend(txn.slice)
            return
        if msg.op == flits.DATA_PULL:
            self._on_data_pull(txn, msg)
            return
        if msg.op != flits.COMP:
            self.fail(f"unknown response {msg}")
            return
        if txn.op == flits.ATOMIC:
            txn.answer = "Comp"
            self._finish(txn, msg.grant, msg.err)
            return
        if txn.op == flits.CLEAN_UNIQUE:
            if msg.err:
                self._finish(txn, msg.grant, msg.err)
                self._send_ack(txn, msg.trk)
                return
            if self.state(txn.line) != S:
                self.fail(f"dataless Comp for CleanUnique of {txn.line:#x} in state {self.state(txn.line)}")
            else:
                self._set_state(txn.line, GRANT_STATE.get(msg.grant, I), self.data[txn.line])
                if txn.store:
                    self._store(txn.line)
            self._send_ack(txn, msg.trk)
            self._finish(txn, msg.grant, msg.err)
            return
        if txn.op in (flits.RD_SHARED, flits.RD_UNIQUE):
            self.fail(f"Comp without data for {txn.name} of {txn.line:#x}")
            self._send_ack(txn, msg.trk)
            self._finish(txn, msg.grant, msg.err)
            return
        if txn.op == flits.WRITE_BACK:
            self.wbb.pop(txn.line, None)
        self._finish(txn, msg.grant, msg.err)

    def _on_credit_grant(self, msg):
        # A grant may overtake the RetryAck that it answers in the mesh
        if not self.refused[msg.slice]:
            self.early_grants[msg.slice] += 1
            return
        self._resend(msg.slice)

    def _resend(self, slice_index):
        txn = self.refused[slice_index].popleft()
        txn.granted = 1
        self._send_req(txn)
        self._release_held(slice_index)

    def _on_data_pull(self, txn, msg):
        if txn.op == flits.WRITE_BACK:
            value = self.wbb.get(txn.line)
            if value is None:
                self.fail(f"DataPull for WriteBack of {txn.line:#x} with no buffered data")
                value = 0
        elif txn.op == flits.STASH:
            value = txn.value
        elif txn.op == flits.ATOMIC:
            self._send_operand(txn, msg.trk)
            return
        else:
            self.fail(f"DataPull for {txn.name}")
            return
        extra = self.config.write_back_delay if txn.op == flits.WRITE_BACK else 0
        self._send_line(DATI, flits.WRITE_DATA, txn.line, msg.trk, value, extra=extra)

    def _send_operand(self, txn, trk):
        delay = self.rng.randint(*self.config.operand_delay)
        if self.rng.random() < self.config.operand_late:
            delay += self.rng.randint(*self.config.operand_late_cycles)

        # Fill the bits above the operand, which the slice must ignore
        bits = 8 * flits.AMO_SIZE_BYTES.get(txn.amo_size, 8)
        data = (txn.operand & ((1 << bits) - 1)) | (self.filler.getrandbits(flits.BEAT_BITS - bits) << bits)
        msg = Msg(DATI, op=flits.WRITE_DATA, hart=self.hart, trk=trk, beat=0, data=data)
        self.sched.after(delay, self.mesh.hart_to_slice, self.hart, DATI, msg, txn.slice)

    def _on_atomic_data(self, msg):
        txn = self._txn_of(msg)
        if txn is None:
            return
        self._note_answer(txn)
        if txn.op != flits.ATOMIC:
            self.fail(f"AtomicData for {txn.name}: {msg}")
            return
        txn.old = msg.data & ((1 << 64) - 1)
        txn.answer = "AtomicData"
        self._finish(txn, msg.grant, msg.err)

    def _send_line(self, ch, op, line, trk, value, state=0, dirty=0, fwd=0, extra=0):
        slice_index = self.amap.slice_of(line)
        delay = self._delay() + extra
        for beat in range(2):
            msg = Msg(ch, op=op, hart=self.hart, trk=trk, beat=beat, state=state, dirty=dirty, fwd=fwd,
                      data=flits.beat_of(value, beat))
            self.sched.after(delay + beat * self.rng.randint(0, 2), self.mesh.hart_to_slice, self.hart, ch,
                             msg, slice_index)

    def _send_rsp(self, op, line, trk, state=0, fwd=0):
        msg = Msg(RSPI, op=op, hart=self.hart, trk=trk, state=state, fwd=fwd)
        self._send(RSPI, msg, self.amap.slice_of(line))

    def _send_ack(self, txn, trk):
        at = self.sched.now() + self._delay()
        self.ack_at[txn.line] = at
        msg = Msg(RSPI, op=flits.COMP_ACK, hart=self.hart, trk=trk)
        self.sched.at(at, self.mesh.hart_to_slice, self.hart, RSPI, msg, self.amap.slice_of(txn.line))

    def _on_data(self, msg):
        if msg.op == flits.ATOMIC_DATA:
            self._on_atomic_data(msg)
            return
        offer = self.offers.get((msg.slice, msg.trk)) if msg.slice is not None else None
        if offer is not None:
            txn = offer
        else:
            txn = self._txn_of(msg)
            if txn is None:
                return
            self._note_answer(txn)
        if msg.beat in txn.beats:
            self.fail(f"beat {msg.beat} received twice: {msg}")
        txn.beats[msg.beat] = msg
        if len(txn.beats) < 2:
            return
        first, second = txn.beats[0], txn.beats[1]
        if first.grant != second.grant or first.trk != second.trk:
            self.fail(f"CompData beats disagree: {first} {second}")

        # The error flag may rise on beat 1 alone, but once raised it stays on
        if first.err and not second.err:
            self.fail(f"CompData error flag on beat 0 but not on beat 1: {first} {second}")
        err = first.err | second.err
        value = flits.join_beats(first.data, second.data)
        if offer is not None:
            del self.offers[(msg.slice, msg.trk)]
            if not err:
                self._set_state(txn.line, GRANT_STATE.get(first.grant, I), value)
                self.checker.agent_fill(self.hart, txn.line, value, first)
            self._send_ack(txn, first.trk)
            busy = self.busy.get(txn.line)
            if busy is txn:
                del self.busy[txn.line]
            txn.done.set()
            return
        if txn.op not in READ_OPS:
            self.fail(f"CompData for {txn.name}")
            return
        if not err:
            state = GRANT_STATE.get(first.grant)
            if state is None:
                self.fail(f"CompData with no granted state: {first}")
                state = S
            self._set_state(txn.line, state, value)
            self.checker.agent_fill(self.hart, txn.line, value, first)
            if txn.store and state in (E, M):
                self._store(txn.line)
        self._send_ack(txn, first.trk)
        self._finish(txn, first.grant, err)

    # Snoops
    def _forward(self, snoop, grant, value):
        delay = self._delay()
        for beat in range(2):
            msg = Msg(DATO, op=flits.COMP_DATA, hart=snoop.fwd_hart, txn=snoop.fwd_txn, trk=snoop.trk,
                      beat=beat, grant=grant, err=0, data=flits.beat_of(value, beat))
            self.sched.after(delay + beat, self.mesh.hart_to_hart, self.hart, snoop.fwd_hart, msg, snoop.line)

    def _on_snoop(self, msg):
        line = msg.line
        state = self.state(line)
        buffered = self.wbb.get(line)
        value = self.data.get(line)
        op = msg.op
        trk = msg.trk
        if op == flits.SNP_STASH_OFFER:
            self._on_offer(msg)
            return
        if op == flits.SNP_SHARED_FWD:
            if state != I:
                self._forward(msg, flits.GRANT_S, value)
                self._set_state(line, S, value)
                self._send_line(DATI, flits.SNP_RESP_DATA, line, trk, value, state=flits.RESP_S,
                                dirty=int(state == M), fwd=1)
            elif buffered is not None:
                self._forward(msg, flits.GRANT_S, buffered)
                self._send_line(DATI, flits.SNP_RESP_DATA, line, trk, buffered, state=flits.RESP_I, dirty=1, fwd=1)
            else:
                self._send_rsp(flits.SNP_RESP, line, trk, state=flits.RESP_I, fwd=0)
        elif op == flits.SNP_UNIQUE_FWD:
            if state != I:
                self._forward(msg, flits.GRANT_M if state == M else flits.GRANT_E, value)
                self._set_state(line, I)
                self._send_rsp(flits.SNP_RESP, line, trk, state=flits.RESP_I, fwd=1)
            elif buffered is not None:
                self._forward(msg, flits.GRANT_M, buffered)
                self._send_rsp(flits.SNP_RESP, line, trk, state=flits.RESP_I, fwd=1)
            else:
                self._send_rsp(flits.SNP_RESP, line, trk, state=flits.RESP_I, fwd=0)
        elif op == flits.SNP_INVALID:
            if state == M:
                self._set_state(line, I)
                self._send_line(DATI, flits.SNP_RESP_DATA, line, trk, value, state=flits.RESP_I, dirty=1)
            elif state != I:
                self._set_state(line, I)
                self._send_rsp(flits.SNP_RESP, line, trk, state=flits.RESP_I)
            elif buffered is not None:
                self._send_line(DATI, flits.SNP_RESP_DATA, line, trk, buffered, state=flits.RESP_I, dirty=1)
            else:
                self._send_rsp(flits.SNP_RESP, line, trk, state=flits.RESP_I)
        elif op == flits.SNP_CLEAN:
            keep = self.config.snp_clean_state
            if state == M:
                self._set_state(line, keep, value)
                self._send_line(DATI, flits.SNP_RESP_DATA, line, trk, value,
                                state=flits.RESP_S, dirty=1)
            elif state != I:
                if state == E:
                    self._set_state(line, keep, value)
                self._send_rsp(flits.SNP_RESP, line, trk, state=flits.RESP_S)
            elif buffered is not None:
                self._send_line(DATI, flits.SNP_RESP_DATA, line, trk, buffered, state=flits.RESP_I, dirty=1)
            else:
                self._send_rsp(flits.SNP_RESP, line, trk, state=flits.RESP_I)
        elif op == flits.SNP_MAKE_INVALID:
            if state != I:
                self._set_state(line, I)
            self._send_rsp(flits.SNP_RESP, line, trk, state=flits.RESP_I)
        else:
            self.fail(f"unknown snoop {msg}")

    def _on_offer(self, msg):
        line = msg.line
        accept = (line not in self.busy and self.state(line) == I
                  and self.rng.random() < self.config.stash_accept)
        if not accept:
            self._send_rsp(flits.STASH_DECLINE, line, msg.trk)
            return
        # Make room as for a fill, so that accepted offers never overfill the cache
        self._make_room()
        txn = HartTxn(flits.STASH, line, msg.slice)
        txn.trk = msg.trk
        self.busy[line] = txn
        self.offers[(msg.slice, msg.trk)] = txn
        self._send_rsp(flits.STASH_ACCEPT, line, msg.trk)

    # Progress
    def idle(self):
        return self.outstanding == 0 and not self.offers
