# Port watchers for isolation, grants and liveness

import collections

from . import flits
from .flits import DATO, REQ, RSPO
from .params import P

# Cycles between a grant decision in the slice and its CreditGrant at the port
GRANT_SLACK = 64
# Cycles without progress that the specification calls a hang
HANG_CYCLES = 10_000


class Listener:
    """Mesh listener that ignores everything; subclasses pick what they need"""

    def on_slice_in(self, slice_index, msg):
        pass

    def on_slice_out(self, slice_index, msg):
        pass

    def on_forward(self, src, dst, msg):
        pass

    def on_error(self, message):
        pass

    def on_credit(self, slice_index, ch):
        pass


class ReadLatency(Listener):
    """Cycles from a read entering the REQ port to its second CompData beat leaving DAT out"""

    def __init__(self, env, harts):
        self.env = env
        self.harts = set(harts)
        self.arrival = {}
        self.samples = []
        self.requests = collections.Counter()
        self.req_flits = collections.Counter()
        env.mesh.listeners.append(self)

    def on_slice_in(self, slice_index, msg):
        if msg.ch != REQ:
            return
        self.req_flits[slice_index] += 1
        if msg.hart not in self.harts:
            return
        if msg.op in (flits.RD_SHARED, flits.RD_UNIQUE):
            self.arrival.setdefault((slice_index, msg.hart, msg.txn), msg.cycle)
            if not msg.granted:
                self.requests[msg.hart] += 1

    def on_slice_out(self, slice_index, msg):
        if msg.ch != DATO or msg.beat != 1 or msg.hart not in self.harts:
            return
        arrival = self.arrival.pop((slice_index, msg.hart, msg.txn), None)
        if arrival is not None:
            self.samples.append((arrival, msg.cycle - arrival))

    def mean(self, first, last):
        values = [latency for arrival, latency in self.samples if first <= arrival < last]
        if not values:
            return None, 0
        return sum(values) / len(values), len(values)


class GrantWatch(Listener):
    """Checks credit grants against the rules of the trackers, seen from the ports

    A hart is waiting for a grant while it has had more RetryAcks than
    CreditGrants at a slice. The slice decides a grant before it shows at
    the port, so round-robin order is only judged against harts that had
    been waiting for at least GRANT_SLACK cycles.
    """

    def __init__(self, env):
        self.env = env
        self.model = env.model
        slices = env.amap.num_slices
        self.ops = [{} for _ in range(slices)]
        self.retries = [collections.Counter() for _ in range(slices)]
        self.grants = [collections.Counter() for _ in range(slices)]
        self.waiting_since = [{} for _ in range(slices)]
        self.last_granted = [{} for _ in range(slices)]
        self.arrivals = [collections.deque() for _ in range(slices)]
        self.credits = [0] * slices
        self.open_grants = [collections.deque() for _ in range(slices)]
        self.most_open = [0] * slices
        self.grant_count = 0
        self.round_robin_checked = 0
        env.mesh.listeners.append(self)

    def fail(self, text):
        self.model.on_error(f"cycle {self.env.sched.now()}: grant check: {text}")

    def part_of(self, hart):
        return self.model.hart_part[hart]

    def quota_high(self, part):
        now = self.env.sched.now()
        log = self.model.quota_log[part]
        values = [value for index, (when, value) in enumerate(log)
                  if index + 1 >= len(log) or log[index + 1][0] + 4 >= now - GRANT_SLACK]
        return max(values)

    def on_slice_in(self, slice_index, msg):
        if msg.ch != REQ:
            return
        self.ops[slice_index][(msg.hart, msg.txn)] = msg.op
        self.arrivals[slice_index].append(msg)

    def on_credit(self, slice_index, ch):
        if ch != REQ:
            return
        self.credits[slice_index] += 1
        if self.credits[slice_index] <= P.REQ_BUF_DEPTH or not self.arrivals[slice_index]:
            return
        msg = self.arrivals[slice_index].popleft()
        if msg.granted and msg.op != flits.MASK_UPDATE:
            grants = self.open_grants[slice_index]
            for index, (hart, _, _) in enumerate(grants):
                if hart == msg.hart:
                    del grants[index]
                    break

    def on_slice_out(self, slice_index, msg):
        if msg.ch != RSPO:
            return
        if msg.op == flits.RETRY_ACK:
            op = self.ops[slice_index].get((msg.hart, msg.txn))
            if op == flits.MASK_UPDATE:
                return
            self._count_retry(slice_index, msg.hart, msg.cycle)
        elif msg.op == flits.CREDIT_GRANT:
            self._on_grant(slice_index, msg.hart, msg.cycle)

    def _waiting(self, slice_index, hart):
        return self.retries[slice_index][hart] > self.grants[slice_index][hart]

    def _count_retry(self, slice_index, hart, cycle):
        if not self._waiting(slice_index, hart):
            self.waiting_since[slice_index][hart] = cycle
        self.retries[slice_index][hart] += 1

    def _on_grant(self, slice_index, hart, cycle):
        self.grant_count += 1
        part = self.part_of(hart)

        # Check round-robin order within the partition
        last = self.last_granted[slice_index].get(part, -1)
        between = [h for h in range(P.NUM_HARTS) if self._cyclic_between(last, h, hart)]
        for other in between:
            if self.part_of(other) != part or not self._waiting(slice_index, other):
                continue
            since = self.waiting_since[slice_index].get(other)
            if since is not None and since + GRANT_SLACK < cycle:
                self.fail(f"slice {slice_index} granted hart {hart} of partition {part} while hart {other}, "
                          f"which comes first after hart {last} in round-robin order, had waited since cycle "
                          f"{since}")
        self.round_robin_checked += 1
        self.last_granted[slice_index][part] = hart

        if self._waiting(slice_index, hart):
            self.grants[slice_index][hart] += 1
            if self._waiting(slice_index, hart):
                self.waiting_since[slice_index][hart] = cycle
        self.open_grants[slice_index].append((hart, part, cycle))
        self.env.sched.after(1, self._check_open, slice_index, part)

    def _check_open(self, slice_index, part):
        # Judged a cycle late so that a resend decoded in the grant's cycle has shown its credit
        grants = self.open_grants[slice_index]
        self.most_open[slice_index] = max(self.most_open[slice_index], len(grants))
        if len(grants) > P.NUM_TRK - 1:
            self.fail(f"slice {slice_index} has {len(grants)} grants whose resends are not decoded, more than "
                      f"{P.NUM_TRK - 1}")
        in_part = [(hart, cycle) for hart, p, cycle in grants if p == part]
        quota = self.quota_high(part)
        if len(in_part) > quota:
            waiting = [(msg.hart, msg.txn, msg.cycle) for msg in self.arrivals[slice_index] if msg.granted]
            self.fail(f"slice {slice_index} has {len(in_part)} grants of partition {part} open, above its quota of "
                      f"{quota}: (hart, cycle) of each grant {in_part}; granted resends in the REQ buffer "
                      f"(hart, txn, arrival) {waiting}")

    @staticmethod
    def _cyclic_between(last, hart, granted):
        # True when hart lies strictly after last and before granted in cyclic hart order
        span = (granted - last) % P.NUM_HARTS or P.NUM_HARTS
        offset = (hart - last) % P.NUM_HARTS
        return 0 < offset < span


class StreamReads:
    """Each hart of a set reads its own run of lines once, optionally writing a share"""

    def __init__(self, env, harts, lines_per_hart, first_line, write_share=0.0):
        self.env = env
        self.streams = {}
        self.lines = {}
        for index, hart in enumerate(sorted(harts)):
            first = first_line + index * lines_per_hart
            self.lines[hart] = range(first, first + lines_per_hart)
            self.streams[hart] = iter(self.lines[hart])
        self.write_share = write_share
        self.txns = collections.defaultdict(list)

    def next(self, agent):
        stream = self.streams.get(agent.hart)
        line = next(stream, None) if stream is not None else None
        if line is None:
            return False
        if self.write_share and agent.rng.random() < self.write_share:
            txn = agent.op_read_unique(line, store=True)
        else:
            txn = agent.op_load(line)
        if txn is not None:
            self.txns[agent.hart].append(txn)
        return True

    def check_latency(self, env, limit=HANG_CYCLES):
        """Every finished transaction took less than limit cycles from its first send"""
        worst = {}
        for hart, txns in self.txns.items():
            for txn in txns:
                if txn.finished is None or txn.first_sent is None:
                    continue
                worst[hart] = max(worst.get(hart, 0), txn.finished - txn.first_sent)
        slow = {hart: cycles for hart, cycles in worst.items() if cycles >= limit}
        if slow:
            raise AssertionError(f"requests waited {limit} cycles or more: worst per hart {slow}")
        return worst


class WriteBeats:
    """Counts the W beats that each slice's AXI port has handed over"""

    def __init__(self, env):
        self.env = env
        self.beats = [0] * env.amap.num_slices
        model = env.model
        inner = model.on_axi_w

        def on_axi_w(slice_index, data, strb, last):
            self.beats[slice_index] += 1
            inner(slice_index, data, strb, last)

        model.on_axi_w = on_axi_w

    def lines(self, slice_index):
        return self.beats[slice_index] // 2


def hold_memory_ready(env, slice_index, hold):
    """Keep the shim's AR, AW and W ready low in all but about one cycle in 256, or restore it"""
    from .memory import BACKPRESSURE_MODES, READY_GAPS

    dut = env.dut
    if hold:
        mode, gap = READY_GAPS, 255
    else:
        mode, gap = BACKPRESSURE_MODES[env.config.memory.backpressure]
    getattr(dut, f"s{slice_index}_shim_mode").value = mode
    getattr(dut, f"s{slice_index}_shim_gap_level").value = gap
