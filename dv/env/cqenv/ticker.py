"""Cycle counter, per-cycle callbacks and the cycle watchdog."""

import cocotb
from cocotb.triggers import Event, FallingEdge, ReadOnly


class WatchdogTimeout(Exception):
    pass


class Ticker:
    """Counts clock cycles; at every falling edge calls drivers, then (settled) monitors and late steps.

    Cycle k is the rising edge that follows the k-th falling edge, so a value
    driven or sampled in the callbacks of cycle k is the one the design takes
    at that rising edge.
    """

    def __init__(self, clock, limit):
        self.clock = clock
        self.cycle = 0
        self.limit = limit
        self.monitors = []
        self.drivers = []
        self.late = []
        self.waiters = []
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await FallingEdge(self.clock)
            self.cycle += 1
            if self.cycle > self.limit:
                raise WatchdogTimeout(f"watchdog: test still running after {self.limit} clock cycles")

            # Drive this cycle's inputs, then let waiting test code drive its own
            for driver in self.drivers:
                driver(self.cycle)
            if self.waiters:
                ready = [waiter for waiter in self.waiters if waiter[0] <= self.cycle]
                for waiter in ready:
                    self.waiters.remove(waiter)
                    waiter[1].set()

            # Sample once every input and output has settled
            await ReadOnly()
            for monitor in self.monitors:
                monitor(self.cycle)
            for step in self.late:
                step(self.cycle)

    async def until(self, cycle):
        """Return in the callbacks phase of cycle `cycle` (at once if it has passed)."""
        if cycle <= self.cycle:
            return
        event = Event()
        self.waiters.append((cycle, event))
        await event.wait()

    async def wait(self, cycles):
        await self.until(self.cycle + cycles)
