# Port watchers for isolation, grants and liveness

import collections

from . import flits
from .flits import DATO, REQ, RSPI, RSPO, SNP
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

    The quota check compares the quota with a lower bound on the partition's
    count that the ports prove. A grant whose granted resend has not reached
    the REQ port still holds its reservation, because a resend cannot be
    decoded before it arrives. A read whose clean CompData has left the slice
    holds its tracker at least until its CompAck arrives. A resend that has
    arrived is not counted, although it may still be waiting in the REQ
    buffer. A REQ credit can trail its decode by any number of cycles, so it
    proves that a decode has happened but never that an arrived resend is
    still undecoded, and no tighter bound can be drawn from the ports.
    """

    def __init__(self, env):
        self._setup(env.amap.num_slices, env.model.hart_part, env.model.quota_log, env.model.on_error,
                    env.quota_en)
        self.events = []
        env.mesh.listeners.append(self)

    @classmethod
    def offline(cls, num_slices, hart_part, quota_log):
        """A watcher fed by hand, for example from the events of a recorded run; failures are collected"""
        watch = cls.__new__(cls)
        watch.failures = []
        watch._setup(num_slices, list(hart_part), [list(log) for log in quota_log], watch.failures.append, True)
        watch.events = None
        return watch

    def _setup(self, slices, hart_part, quota_log, report, quota_en):
        self.quota_en = quota_en
        self.hart_part = hart_part
        self.quota_log = quota_log
        self.report = report
        self.requests = [{} for _ in range(slices)]
        self.retries = [collections.Counter() for _ in range(slices)]
        self.grants = [collections.Counter() for _ in range(slices)]
        self.waiting_since = [{} for _ in range(slices)]
        self.last_granted = [{} for _ in range(slices)]
        self.unanswered = [collections.defaultdict(collections.deque) for _ in range(slices)]
        self.held = [{} for _ in range(slices)]
        self.acked = [set() for _ in range(slices)]
        self.offers = [set() for _ in range(slices)]
        self.most_open = [0] * slices
        self.grant_count = 0
        self.round_robin_checked = 0

    def fail(self, cycle, text):
        self.report(f"cycle {cycle}: grant check: {text}")

    def part_of(self, hart):
        return self.hart_part[hart]

    def quota_high(self, part, since, now):
        # A quota write takes effect within 4 cycles, so the old value may still apply
        log = [entry for index, entry in enumerate(self.quota_log[part]) if index == 0 or entry[0] <= now]
        return max(value for index, (when, value) in enumerate(log)
                   if index + 1 >= len(log) or log[index + 1][0] + 4 >= since)

    def replay(self, events):
        for direction, slice_index, msg in events:
            if direction == "in":
                self.on_slice_in(slice_index, msg)
            else:
                self.on_slice_out(slice_index, msg)

    def on_slice_in(self, slice_index, msg):
        if msg.ch == REQ:
            self._on_request(slice_index, msg)
        elif msg.ch == RSPI and msg.op == flits.COMP_ACK:
            self._on_comp_ack(slice_index, msg)
        else:
            return
        if self.events is not None:
            self.events.append(("in", slice_index, msg))

    def on_slice_out(self, slice_index, msg):
        if msg.ch == RSPO:
            if msg.op == flits.RETRY_ACK:
                request = self.requests[slice_index].get((msg.hart, msg.txn))
                if request is not None and request[0] == flits.MASK_UPDATE:
                    return
                self._count_retry(slice_index, msg.hart, msg.cycle)
            elif msg.op == flits.CREDIT_GRANT:
                self._on_grant(slice_index, msg.hart, msg.cycle)
            else:
                return
        elif msg.ch == DATO:
            self._on_comp_data(slice_index, msg)
        elif msg.ch == SNP and msg.op == flits.SNP_STASH_OFFER:
            self.offers[slice_index].add((msg.hart, msg.trk))
        else:
            return
        if self.events is not None:
            self.events.append(("out", slice_index, msg))

    def _on_request(self, slice_index, msg):
        key = (msg.hart, msg.txn)
        self.requests[slice_index][key] = (msg.op, self.part_of(msg.hart), msg.cycle)
        self.acked[slice_index].discard(key)
        if msg.granted and msg.op != flits.MASK_UPDATE:
            unanswered = self.unanswered[slice_index][msg.hart]
            if unanswered:
                unanswered.popleft()

    def _on_comp_data(self, slice_index, msg):
        # Count only clean data, since a read answered with an error at decode takes no tracker
        key = (msg.hart, msg.txn)
        request = self.requests[slice_index].get(key)
        if msg.err or request is None or key in self.acked[slice_index]:
            return

        # Skip the data of a stash offer, whose tracker belongs to the producer
        if (msg.hart, msg.trk) in self.offers[slice_index]:
            return
        op, part, arrival = request
        if not self.quota_en or op not in (flits.RD_SHARED, flits.RD_UNIQUE) or msg.trk in self.held[slice_index]:
            return
        self.held[slice_index][msg.trk] = (key, part)
        self._check_count(slice_index, part, msg.cycle, arrival)

    def _on_comp_ack(self, slice_index, msg):
        self.offers[slice_index].discard((msg.hart, msg.trk))
        entry = self.held[slice_index].pop(msg.trk, None)
        if entry is not None:
            self.acked[slice_index].add(entry[0])

    def _waiting(self, slice_index, hart):
        return self.retries[slice_index][hart] > self.grants[slice_index][hart]

    def _count_retry(self, slice_index, hart, cycle):
        if not self._waiting(slice_index, hart):
            self.waiting_since[slice_index][hart] = cycle
        self.retries[slice_index][hart] += 1

    def _on_grant(self, slice_index, hart, cycle):
        self.grant_count += 1
        part = self.part_of(hart)
        if not self.quota_en:
            self.fail(cycle, f"slice {slice_index} sent a CreditGrant to hart {hart} with quotas not built")
            return

        # Check round-robin order within the partition
        last = self.last_granted[slice_index].get(part, -1)
        between = [h for h in range(P.NUM_HARTS) if self._cyclic_between(last, h, hart)]
        for other in between:
            if self.part_of(other) != part or not self._waiting(slice_index, other):
                continue
            since = self.waiting_since[slice_index].get(other)
            if since is not None and since + GRANT_SLACK < cycle:
                self.fail(cycle, f"slice {slice_index} granted hart {hart} of partition {part} while hart "
                          f"{other}, which comes first after hart {last} in round-robin order, had waited since "
                          f"cycle {since}")
        self.round_robin_checked += 1
        self.last_granted[slice_index][part] = hart

        if self._waiting(slice_index, hart):
            self.grants[slice_index][hart] += 1
            if self._waiting(slice_index, hart):
                self.waiting_since[slice_index][hart] = cycle
        self.unanswered[slice_index][hart].append(cycle)

        # Check the reservations over all partitions
        reserved = sum(len(cycles) for cycles in self.unanswered[slice_index].values())
        self.most_open[slice_index] = max(self.most_open[slice_index], reserved)
        if reserved > P.NUM_TRK - 1:
            self.fail(cycle, f"slice {slice_index} has {reserved} grants whose resends have not arrived, more "
                      f"than {P.NUM_TRK - 1}")
        self._check_count(slice_index, part, cycle, cycle - GRANT_SLACK)

    def counted(self, slice_index, part):
        """Grants of a partition whose resends have not arrived, and its reads between CompData and CompAck"""
        grants = [(hart, when) for hart, cycles in self.unanswered[slice_index].items()
                  if self.part_of(hart) == part for when in cycles]
        held = [key for key, held_part in self.held[slice_index].values() if held_part == part]
        return grants, held

    def _check_count(self, slice_index, part, cycle, decided_after):
        # Compare with the highest quota since decided_after. The count rises only at a decision taken
        # below the quota in force, and the latest such decision came after decided_after. EvictClean and
        # WriteBack hold eviction trackers, which no quota counts.
        grants, held = self.counted(slice_index, part)
        counted = len(grants) + len(held)
        quota = self.quota_high(part, decided_after, cycle)
        if counted > quota:
            self.fail(cycle, f"slice {slice_index} has {counted} trackers of partition {part} reserved or held, "
                      f"above its quota of {quota}: (hart, cycle) of each grant whose resend has not arrived "
                      f"{sorted(grants)}, (hart, txn) of each read between its CompData and CompAck {sorted(held)}")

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
