# Directed test setup

import os

from . import flits
from .env import Env, EnvConfig
from .hart import HartConfig
from .memory import MemoryConfig
from .mesh import MeshConfig

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")


def read_cases(name):
    """Rows of a case file: whitespace-separated fields, '#' starts a comment"""
    rows = []
    with open(os.path.join(CASES, name)) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                rows.append(line.split())
    return rows


def directed_config(seed, **overrides):
    """Small random latencies without stalls, so races stay under test control"""
    mesh = MeshConfig(latency=(1, 4), stall_chance=0.0, credit_delay=(0, 2))
    hart = HartConfig(delay=(0, 2), capacity=64, max_outstanding=8, stash_accept=1.0)
    memory = MemoryConfig(backpressure="reorder")
    config = EnvConfig(seed=seed, mesh=mesh, hart=hart, memory=memory, max_cycles=400_000)
    for key, value in overrides.items():
        setattr(config, key, value)
    return config


async def start(dut, name, config):
    env = Env(dut, config, name)
    env.log.info(f"{name}: seed {config.seed}")
    await env.start()
    return env


class States:
    """Builds each home state of a line through the harts' own requests"""

    def __init__(self, env):
        self.env = env

    def rec(self, line):
        return self.env.model.lines.get(line)

    def state(self, line):
        rec = self.rec(line)
        if rec is None:
            return ("I", set())
        return (rec.state, set(rec.sharers))

    async def expect(self, line, state, sharers):
        await self.env.drain()
        seen = self.state(line)
        if seen != (state, set(sharers)):
            raise AssertionError(f"line {line:#x} was to be {state}{sorted(sharers)} but the model has "
                                 f"{seen[0]}{sorted(seen[1])}")

    async def do(self, txn):
        return await self.env.done(txn)

    async def make(self, line, name, harts):
        """name is one of I, S{}, S{X}, E{B}, E{B}dirty, O{X}, O{R}, M{}; harts supplies the holders"""
        env = self.env
        env.preload([line])
        a, b = harts[0], harts[1]
        if name == "I":
            return
        if name in ("E{B}", "E{B}dirty"):
            await self.do(a.op_read_unique(line, store=(name == "E{B}dirty")))
            await self.expect(line, "E", {a.hart})
        elif name == "S{}":
            await self.do(a.op_load(line))
            await self.do(a.op_evict(line))
            await self.expect(line, "S", set())
        elif name in ("O{X}", "O{R}"):
            await self.do(a.op_read_unique(line, store=True))
            await self.do(b.op_load(line))
            await self.expect(line, "O", {a.hart, b.hart})
            if name == "O{R}":
                await self.do(b.op_evict(line))
                await self.expect(line, "O", {a.hart})
        elif name == "S{X}":
            await self.do(a.op_read_unique(line, store=True))
            await self.do(b.op_load(line))
            await self.do(harts[2].op_clean_shared(line))
            await self.expect(line, "S", {a.hart, b.hart})
        elif name == "M{}":
            await self.do(a.op_read_unique(line, store=True))
            await self.do(a.op_evict(line))
            await self.expect(line, "M", set())
        else:
            raise ValueError(name)


def covered(env, *key):
    return env.model.coverage.get(tuple(key), 0)


def gate_req(env, hart, op=None):
    """Park requests of one hart (optionally of one opcode) in the mesh"""
    return env.mesh.hold(lambda kind, msg, src, dst: kind == flits.REQ and src == hart
                         and (op is None or msg.op == op), f"REQ of hart {hart}")


def gate_to_hart(env, hart, ch):
    """Park messages of one channel from a slice to a hart"""
    return env.mesh.hold(lambda kind, msg, src, dst: kind == ch and dst == hart, f"{ch} to hart {hart}")


def gate_from_hart(env, hart, ch, op=None):
    return env.mesh.hold(lambda kind, msg, src, dst: kind == ch and src == hart
                         and (op is None or msg.op == op), f"{ch} from hart {hart}")


async def arrived(env, hart, op, line, limit=5000):
    """Wait until the model has seen the request arrive at its slice"""
    def seen():
        return any(txn.hart == hart and txn.op == op and txn.line == line and txn.status != "done"
                   for txn in env.model.txns.values())
    await env.wait_for(seen, limit=limit)


async def set_masks(env, harts, mask):
    for agent in harts:
        await env.done(agent.op_mask(mask))
