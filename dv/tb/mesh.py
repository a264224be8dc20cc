# Mesh model

import heapq

import cocotb
from cocotb.triggers import Event, ReadOnly, RisingEdge

from . import flits
from .flits import DATI, DATO, INBOUND, OUTBOUND, REQ, RSPI
from .params import P
from .sched import read_int

BUF_DEPTH = {REQ: P.REQ_BUF_DEPTH, RSPI: P.RSP_BUF_DEPTH, DATI: P.DAT_BUF_DEPTH}


class MeshConfig:
    """Latency and stall settings; every range is inclusive"""

    def __init__(self, latency=(1, 12), stall_chance=0.05, stall_cycles=(1, 20), out_depth=8,
                 credit_delay=(0, 4), first_credit_delay=(1, 30), out_depths=None):
        self.latency = latency
        self.stall_chance = stall_chance
        self.stall_cycles = stall_cycles
        self.out_depth = out_depth
        self.credit_delay = credit_delay
        self.first_credit_delay = first_credit_delay
        # Buffer depth of single outbound channels, by channel name, where it differs from out_depth
        self.out_depths = dict(out_depths or {})


class Gate:
    """Parks matching messages until released, for directed races"""

    def __init__(self, mesh, match, name):
        self.mesh = mesh
        self.match = match
        self.name = name
        self.parked = []
        self.open = False
        self.arrived = Event()

    def release(self):
        self.open = True
        self.mesh.gates.remove(self)
        parked, self.parked = self.parked, []
        for deliver in parked:
            deliver()

    @property
    def count(self):
        return len(self.parked)

    async def wait_parked(self, count=1):
        while len(self.parked) < count:
            self.arrived.clear()
            await self.arrived.wait()


class CreditHold:
    """Credits of an outbound channel kept back by the mesh"""

    def __init__(self, channel):
        self.channel = channel

    @property
    def owed(self):
        return len(self.channel.returns)

    @property
    def at_slice(self):
        """Credits that the slice holds unused"""
        return self.channel.granted - self.channel.received

    def release(self):
        self.channel.held = False
        self.channel.kick.set()


class InboundChannel:
    """Mesh to slice: credits counted here, valid and flit driven here"""

    def __init__(self, link, ch):
        self.link = link
        self.ch = ch
        prefix = f"s{link.index}_{ch}"
        self.valid = getattr(link.dut, prefix + "_valid")
        self.flit = getattr(link.dut, prefix + "_flit")
        self.crd = getattr(link.dut, prefix + "_crd")
        self.credits = 0
        self.sent = 0
        self.queue = []
        self.sequence = 0
        self.kick = Event()
        self.driving = False
        self.tasks = []

    def reset(self):
        self.credits = 0
        self.sent = 0
        self.queue.clear()
        self.valid.value = 0
        self.flit.value = 0
        self.driving = False

    def start(self):
        self.tasks = [cocotb.start_soon(self._credit_monitor()), cocotb.start_soon(self._driver())]

    def stop(self):
        for task in self.tasks:
            task.cancel()
        self.tasks = []

    def push(self, msg, ready):
        self.sequence += 1
        heapq.heappush(self.queue, (ready, self.sequence, msg))
        sched = self.link.sched
        if ready > sched.now():
            sched.at(ready, self.kick.set)
        self.kick.set()

    async def _credit_monitor(self):
        while True:
            await ReadOnly()
            value = read_int(self.crd)
            if value == 1:
                if not self.link.mesh.in_reset:
                    self.credits += 1
                    self.link.mesh.on_credit(self.link.index, self.ch)
                    if self.credits > BUF_DEPTH[self.ch]:
                        self.link.mesh.fail(f"slice {self.link.index} {self.ch}: {self.credits} credits "
                                            f"held, above the buffer depth {BUF_DEPTH[self.ch]}")
                    self.kick.set()
                else:
                    self.link.mesh.fail(f"slice {self.link.index} {self.ch}: credit returned in reset")
                await RisingEdge(self.link.sched.clk)
            else:
                if value is None and not self.link.mesh.in_reset:
                    self.link.mesh.fail(f"slice {self.link.index} {self.ch}_crd is X after reset")
                await RisingEdge(self.crd)

    def _ready(self):
        return bool(self.queue) and self.credits > 0 and self.queue[0][0] <= self.link.sched.now()

    async def _driver(self):
        # Every pass of this loop starts just after a rising edge
        sched = self.link.sched
        config = self.link.mesh.config
        rng = self.link.mesh.rng
        await RisingEdge(sched.clk)
        while True:
            if not self._ready():
                if self.driving:
                    self.valid.value = 0
                    self.driving = False
                self.kick.clear()
                await self.kick.wait()
                await RisingEdge(sched.clk)
                continue
            if config.stall_chance and rng.random() < config.stall_chance:
                # Hold the channel back for a random stall
                if self.driving:
                    self.valid.value = 0
                    self.driving = False
                await sched.cycles(rng.randint(*config.stall_cycles))
                continue
            msg = heapq.heappop(self.queue)[2]
            self.credits -= 1
            self.sent += 1
            msg.slice = self.link.index
            msg.cycle = sched.now()
            self.flit.value = flits.pack(msg)
            self.valid.value = 1
            self.driving = True
            self.link.mesh.observe_in(self.link.index, msg)
            await RisingEdge(sched.clk)


class OutboundChannel:
    """Slice to mesh: valid sampled here, credits returned here"""

    def __init__(self, link, ch):
        self.link = link
        self.ch = ch
        prefix = f"s{link.index}_{ch}"
        self.valid = getattr(link.dut, prefix + "_valid")
        self.flit = getattr(link.dut, prefix + "_flit")
        self.crd = getattr(link.dut, prefix + "_crd")
        self.granted = 0
        self.received = 0
        self.returns = []
        self.held = False
        self.kick = Event()
        self.tasks = []

    def reset(self):
        self.granted = 0
        self.received = 0
        self.returns.clear()
        self.held = False
        self.crd.value = 0

    def start(self):
        self.tasks = [cocotb.start_soon(self._monitor()), cocotb.start_soon(self._credit_driver())]

    def stop(self):
        for task in self.tasks:
            task.cancel()
        self.tasks = []

    def give_credit(self, ready):
        heapq.heappush(self.returns, ready)
        sched = self.link.sched
        if ready > sched.now():
            sched.at(ready, self.kick.set)
        self.kick.set()

    async def _monitor(self):
        mesh = self.link.mesh
        while True:
            await ReadOnly()
            value = read_int(self.valid)
            if value == 1:
                if mesh.in_reset:
                    mesh.fail(f"slice {self.link.index} {self.ch}_valid asserted in reset")
                elif self.received >= self.granted:
                    mesh.fail(f"slice {self.link.index} {self.ch}: message sent without a credit")
                else:
                    self.received += 1
                    flit = read_int(self.flit)
                    if flit is None:
                        mesh.fail(f"slice {self.link.index} {self.ch}_flit has X bits while valid")
                    else:
                        msg = flits.unpack(self.ch, flit)
                        msg.slice = self.link.index
                        msg.cycle = self.link.sched.now()
                        mesh.from_slice(self, msg)
                await RisingEdge(self.link.sched.clk)
            else:
                if value is None and not mesh.in_reset:
                    mesh.fail(f"slice {self.link.index} {self.ch}_valid is X after reset")
                await RisingEdge(self.valid)

    async def _credit_driver(self):
        # Every pass of this loop starts just after a rising edge
        sched = self.link.sched
        driving = False
        await RisingEdge(sched.clk)
        while True:
            if self.returns and self.returns[0] <= sched.now() and not self.held and not self.link.mesh.in_reset:
                heapq.heappop(self.returns)
                self.crd.value = 1
                self.granted += 1
                driving = True
                await RisingEdge(sched.clk)
                continue
            if driving:
                self.crd.value = 0
                driving = False
            self.kick.clear()
            await self.kick.wait()
            await RisingEdge(sched.clk)


class SliceLink:
    def __init__(self, mesh, dut, index):
        self.mesh = mesh
        self.dut = dut
        self.index = index
        self.sched = mesh.sched
        self.inbound = {ch: InboundChannel(self, ch) for ch in INBOUND}
        self.outbound = {ch: OutboundChannel(self, ch) for ch in OUTBOUND}

    def channels(self):
        return list(self.inbound.values()) + list(self.outbound.values())


class Mesh:
    """Routes messages between harts and slices with random latency

    REQ from one hart to one slice stays in order and nothing else does.
    """

    def __init__(self, dut, sched, amap, rng, config, num_slices):
        self.dut = dut
        self.sched = sched
        self.amap = amap
        self.rng = rng
        self.config = config
        self.links = [SliceLink(self, dut, index) for index in range(num_slices)]
        self.harts = {}
        self.listeners = []
        self.gates = []
        self.req_order = {}
        self.in_reset = True
        self.errors = []
        self.started = False
        self.in_flight = 0

    # Setup and reset
    def attach_hart(self, agent):
        self.harts[agent.hart] = agent

    def fail(self, text):
        self.errors.append(f"cycle {self.sched.now()}: mesh: {text}")
        for listener in self.listeners:
            listener.on_error(self.errors[-1])

    def start(self):
        if not self.started:
            for link in self.links:
                for channel in link.channels():
                    channel.start()
            self.started = True

    def enter_reset(self):
        self.in_reset = True
        self.sched.clear()
        self.req_order.clear()
        self.in_flight = 0
        for gate in list(self.gates):
            gate.parked.clear()
        for link in self.links:
            for channel in link.channels():
                channel.reset()

    def leave_reset(self):
        # The mesh returns its own buffer credits for SNP, RSP and DAT out
        self.in_reset = False
        for link in self.links:
            for channel in link.outbound.values():
                first = self.sched.now() + self.rng.randint(*self.config.first_credit_delay)
                for count in range(self.config.out_depths.get(channel.ch, self.config.out_depth)):
                    channel.give_credit(first + count)

    # Latency
    def _in_order(self, key, ready):
        # The two beats of a line, and the requests of one hart to one slice, keep their order
        ready = max(ready, self.req_order.get(key, 0))
        self.req_order[key] = ready
        return ready

    def _latency(self):
        low, high = self.config.latency
        return self.rng.randint(low, high)

    def _gate_for(self, kind, msg, src, dst):
        for gate in self.gates:
            if gate.match(kind, msg, src, dst):
                return gate
        return None

    def _park_or_run(self, kind, msg, src, dst, deliver):
        gate = self._gate_for(kind, msg, src, dst)
        if gate is None:
            deliver()
            return
        gate.parked.append(deliver)
        gate.arrived.set()

    # Hart to slice
    def hart_to_slice(self, hart, ch, msg, slice_index):
        link = self.links[slice_index]
        channel = link.inbound[ch]
        epoch = self.sched.epoch

        def deliver():
            if epoch != self.sched.epoch:
                return
            ready = self.sched.now() + self._latency()
            if ch == REQ:
                ready = self._in_order((hart, slice_index), ready)
            elif ch == DATI:
                ready = self._in_order(("dati", hart, slice_index, msg.trk), ready)
            channel.push(msg, ready)

        if ch == REQ:
            # A parked request holds back later requests of that hart to that slice
            key = (hart, slice_index)
            for gate in self.gates:
                if any(getattr(item, "order_key", None) == key for item in gate.parked):
                    deliver.order_key = key
                    gate.parked.append(deliver)
                    gate.arrived.set()
                    return
            deliver.order_key = key
        self._park_or_run(ch, msg, hart, ("slice", slice_index), deliver)

    # Slice to hart
    def from_slice(self, channel, msg):
        for listener in self.listeners:
            listener.on_slice_out(channel.link.index, msg)
        dst = msg.hart
        link = channel.link
        epoch = self.sched.epoch
        self.in_flight += 1

        def deliver():
            if epoch != self.sched.epoch:
                return
            ready = self.sched.now() + self._latency()
            if msg.ch == DATO:
                ready = self._in_order(("dato", link.index, dst, msg.txn, msg.trk), ready)

            def arrive():
                if epoch != self.sched.epoch:
                    return
                self.in_flight -= 1
                credit_at = self.sched.now() + self.rng.randint(*self.config.credit_delay)
                if self.config.stall_chance and self.rng.random() < self.config.stall_chance:
                    credit_at += self.rng.randint(*self.config.stall_cycles)
                channel.give_credit(credit_at)
                agent = self.harts.get(dst)
                if agent is None:
                    self.fail(f"slice {link.index} sent {msg} to hart {dst}, which is not in the testbench")
                    return
                agent.receive(msg)

            self.sched.at(ready, arrive)

        self._park_or_run(msg.ch, msg, ("slice", link.index), dst, deliver)

    # Hart to hart, for forwarded data
    def hart_to_hart(self, src, dst, msg, line):
        msg.line_hint = line
        for listener in self.listeners:
            listener.on_forward(src, dst, msg)
        epoch = self.sched.epoch
        self.in_flight += 1

        def arrive():
            if epoch != self.sched.epoch:
                return
            self.in_flight -= 1
            self.harts[dst].receive(msg)

        def deliver():
            if epoch == self.sched.epoch:
                ready = self._in_order(("fwd", src, dst, msg.txn), self.sched.now() + self._latency())
                self.sched.at(ready, arrive)

        self._park_or_run("fwd", msg, src, dst, deliver)

    def on_credit(self, slice_index, ch):
        for listener in self.listeners:
            listener.on_credit(slice_index, ch)

    def observe_in(self, slice_index, msg):
        for listener in self.listeners:
            listener.on_slice_in(slice_index, msg)

    # Directed-test controls
    def hold(self, match, name="gate"):
        """Park every message for which match(kind, msg, src, dst) holds

        kind is the channel name or "fwd"; src and dst are a hart number or
        ("slice", index).
        """
        gate = Gate(self, match, name)
        self.gates.append(gate)
        return gate

    def hold_credits(self, slice_index, ch):
        """Keep back every credit return of one outbound channel of a slice until the handle is released"""
        channel = self.links[slice_index].outbound[ch]
        channel.held = True
        return CreditHold(channel)

    def idle(self):
        if self.in_flight:
            return False
        for link in self.links:
            for channel in link.inbound.values():
                if channel.queue:
                    return False
        for gate in self.gates:
            if gate.parked:
                return False
        return True
