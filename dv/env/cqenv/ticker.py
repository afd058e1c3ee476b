"""Cycle counter, per-cycle callbacks and the cycle watchdog."""

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import Event, FallingEdge, ReadOnly, Timer


class WatchdogTimeout(Exception):
    pass


def read_bits(signal):
    """Bit string of a signal, read straight from the simulator handle, which costs a fraction
    of a cocotb value object and its comparison."""
    return signal._handle.get_signal_val_binstr()


class Ticker:
    """Counts clock cycles; at a falling edge calls drivers, then (settled) monitors and late steps.

    Cycle k is the rising edge that follows the k-th falling edge, so a value
    driven or sampled in the callbacks of cycle k is the one the design takes
    at that rising edge.

    Callbacks added with schedule() come with a due function that gives the
    next cycle in which they have work, and the ticker sleeps through the
    cycles in which none of them has any. A callback appended to drivers,
    monitors or late directly runs in every cycle while it is listed. A change
    of a wake signal, or kick(), ends a sleep at the next falling edge.
    """

    def __init__(self, clock, limit):
        self.clock = clock
        self.limit = limit
        self.monitors = []
        self.drivers = []
        self.late = []
        self.waiters = []
        self.dues = []
        self.wake_signals = []
        self.scheduled = set()
        self.task = None
        self.cycles_run = 0
        self._count = 0
        self._first = None
        self._period = None
        self._kick = Event()
        self._falling = FallingEdge(clock)

    @property
    def cycle(self):
        """Number of falling edges so far."""
        if self._period is None:
            return self._count
        return 1 + (get_sim_time("step") - self._first) // self._period

    def start(self):
        self.task = cocotb.start_soon(self._run())

    def schedule(self, due, drivers=(), monitors=(), late=(), wake=()):
        """Add callbacks that need a cycle only where `due(cycle)` says: the first cycle from
        `cycle` on in which they have work, or None until a kick or a wake signal."""
        for group, callbacks in ((self.drivers, drivers), (self.monitors, monitors),
                                 (self.late, late)):
            for callback in callbacks:
                group.append(callback)
                self.scheduled.add(callback)
        self.dues.append(due)
        for signal in wake:
            self.wake_signals.append(signal)
            cocotb.start_soon(self._watch(signal))
        self.kick()

    def kick(self):
        """Make a sleeping ticker look again at what is due."""
        self._kick.set()

    async def _watch(self, signal):
        # Watch a wake signal for the whole test, so a sleep waits on the kick alone
        change = signal.value_change
        while True:
            await change
            self._kick.set()

    def _every_cycle(self):
        scheduled = self.scheduled
        return not (scheduled.issuperset(self.drivers) and scheduled.issuperset(self.monitors)
                    and scheduled.issuperset(self.late))

    def _next(self, cycle):
        """First cycle from `cycle` on in which a callback, a waiter or the watchdog is due."""
        if self._period is None or self._every_cycle():
            return cycle
        candidates = [self.limit + 1]
        if self.waiters:
            candidates.append(min(waiter[0] for waiter in self.waiters))
        for due in self.dues:
            when = due(cycle)
            if when is not None:
                if when <= cycle:
                    return cycle
                candidates.append(when)
        return max(cycle, min(candidates))

    def _edge_time(self, cycle):
        return self._first + (cycle - 1) * self._period

    async def _sleep(self, target):
        """Return ahead of the falling edge of cycle `target`, or at once after a kick or a wake
        signal."""
        delay = self._edge_time(target) - self._period // 4 - get_sim_time("step")
        # A kick or a wake signal ends the sleep at the next falling edge. The alarm task
        # costs less than First(), which starts a task for each of its triggers.
        alarm = cocotb.start_soon(self._alarm(max(delay, 1)))
        await self._kick.wait()
        alarm.cancel()

    async def _alarm(self, delay):
        await Timer(delay, "step")
        self._kick.set()

    async def _run(self):
        falling = self._falling
        kick = self._kick
        read_only = ReadOnly()
        await falling
        while True:
            if self._period is None:
                # Measure the clock period over the first two cycles
                self._count += 1
                now = get_sim_time("step")
                if self._first is None:
                    self._first = now
                else:
                    self._period = now - self._first
            if self._period is None:
                cycle = self._count
            else:
                cycle = 1 + (get_sim_time("step") - self._first) // self._period
            if cycle > self.limit:
                raise WatchdogTimeout(f"watchdog: test still running after {self.limit} clock cycles")
            self.cycles_run += 1

            # Drive this cycle's inputs, then let waiting test code drive its own
            for driver in list(self.drivers):
                driver(cycle)
            if self.waiters:
                ready = [waiter for waiter in self.waiters if waiter[0] <= cycle]
                for waiter in ready:
                    self.waiters.remove(waiter)
                    waiter[1].set()

            # Sample once every input and output has settled
            await read_only
            for monitor in list(self.monitors):
                monitor(cycle)
            for step in list(self.late):
                step(cycle)

            # Sleep through the cycles without work
            kick.clear()
            target = self._next(cycle + 1)
            if target > cycle + 1:
                await self._sleep(target)
            await falling

    async def until(self, cycle):
        """Return in the callbacks phase of cycle `cycle` (at once if it has passed)."""
        if cycle <= self.cycle:
            return
        event = Event()
        self.waiters.append((cycle, event))
        self.kick()
        await event.wait()

    async def wait(self, cycles):
        await self.until(self.cycle + cycles)
