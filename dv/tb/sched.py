# Cycle-based event scheduler

import heapq

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import Event, First, RisingEdge, Timer


def read_int(signal):
    """Integer value of a signal, or None while it holds X or Z"""
    value = signal.value
    try:
        return int(value)
    except ValueError:
        return None


class Scheduler:
    """Runs plain callbacks at chosen clock cycles

    Callbacks run right after the rising edge of their cycle, so they may
    drive signals for the next edge. Nothing wakes while the heap is empty.
    """

    def __init__(self, clk, period_ps):
        self.clk = clk
        self.period = period_ps
        self._heap = []
        self._sequence = 0
        self._wake = Event()
        self._task = None
        self.epoch = 0

    def now(self):
        return int(get_sim_time("ps")) // self.period

    def at_edge(self):
        return int(get_sim_time("ps")) % self.period == 0

    def start(self):
        if self._task is None:
            self._task = cocotb.start_soon(self._run())

    def stop(self):
        if self._task is not None:
            self._task.cancel()
            self._task = None
        self._heap.clear()

    def clear(self):
        # Drop every pending callback, for a reset of the testbench models
        self._heap.clear()
        self.epoch += 1

    def at(self, cycle, callback, *args):
        self._sequence += 1
        heapq.heappush(self._heap, (cycle, self._sequence, callback, args))
        self._wake.set()

    def after(self, delay, callback, *args):
        self.at(self.now() + max(0, delay), callback, *args)

    async def align(self):
        """Return at once when already just after an edge, else wait for one"""
        if not self.at_edge():
            await RisingEdge(self.clk)

    async def cycles(self, count):
        """Wait count rising edges without waking every cycle"""
        if count <= 0:
            return
        now_ps = int(get_sim_time("ps"))
        target = (now_ps // self.period + count) * self.period
        wait_ps = target - self.period // 2 - now_ps
        if wait_ps > 0:
            await Timer(wait_ps, "ps")
        await RisingEdge(self.clk)

    async def until(self, cycle):
        await self.cycles(cycle - self.now())

    async def _run(self):
        while True:
            now = self.now()
            while self._heap and self._heap[0][0] <= now:
                _, _, callback, args = heapq.heappop(self._heap)
                callback(*args)
            if not self._heap:
                self._wake.clear()
                await self._wake.wait()
                continue
            due = self._heap[0][0]
            now_ps = int(get_sim_time("ps"))
            wait_ps = due * self.period - self.period // 2 - now_ps
            self._wake.clear()
            if wait_ps > 0:
                await First(Timer(wait_ps, "ps"), self._wake.wait())
                if self._wake.is_set():
                    continue
            await RisingEdge(self.clk)

