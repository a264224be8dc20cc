# Cycle watchdog and progress report

import cocotb


class Watchdog:
    """Fails the test on a model error, a hang or too many cycles, and prints progress"""

    def __init__(self, env, period=2000):
        self.env = env
        self.period = period
        self.task = None
        self.last_progress = 0
        self.last_change = 0
        self.last_errors = 0
        self.started_at = 0

    def start(self):
        self.started_at = self.env.sched.now()
        self.last_change = self.started_at
        self.task = cocotb.start_soon(self._run())

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None

    def note_reset(self):
        self.last_change = self.env.sched.now()

    def progress(self):
        env = self.env
        return env.model.completed + sum(agent.completed for agent in env.harts.values())

    def outstanding(self):
        return sum(agent.outstanding for agent in self.env.harts.values())

    async def _run(self):
        env = self.env
        config = env.config
        while True:
            await env.sched.cycles(self.period)
            now = env.sched.now()
            env.raise_errors()
            progress = self.progress()
            if progress != self.last_progress or self.outstanding() == 0:
                self.last_progress = progress
                self.last_change = now
            elif now - self.last_change > config.hang_cycles:
                raise AssertionError(f"no transaction completed for {now - self.last_change} cycles with "
                                     f"{self.outstanding()} outstanding:\n" + self.dump())
            if now - self.started_at > config.max_cycles:
                raise AssertionError(f"test ran past its limit of {config.max_cycles} cycles")
            env.log.info(f"cycle {now}: {env.model.completed} transactions done, {self.outstanding()} "
                         f"outstanding, {env.model.stores} stores")

    def dump(self, limit=20):
        env = self.env
        lines = []
        for agent in env.harts.values():
            for slice_index in range(env.amap.num_slices):
                refused = len(agent.refused[slice_index])
                held = len(agent.held[slice_index])
                block = agent.mask_block.get(slice_index)
                if refused or held or block is not None or agent.early_grants[slice_index]:
                    lines.append(f"  hart {agent.hart} at slice {slice_index}: {refused} refused, {held} held, "
                                 f"{agent.early_grants[slice_index]} early grants"
                                 + (f", MaskUpdate txn {block.txn} blocking" if block is not None else ""))
            for txn in list(agent.txns.values())[:4]:
                line = f"{txn.line:#x}" if isinstance(txn.line, int) else str(txn.line)
                lines.append(f"  hart {agent.hart}: {txn.name} line {line} txn {txn.txn} issued at {txn.issued}"
                             + (f", refused {txn.refused}x" if txn.refused else ""))
        for rec in env.model.lines.values():
            for op in rec.ops:
                if len(lines) >= limit + 32:
                    break
                lines.append(f"  model: {op.describe()} {op.status}; " + "; ".join(op.history[-3:]))
        return "\n".join(lines[:limit + 32]) or "  nothing outstanding"
