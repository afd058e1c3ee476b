"""ONUs in doze and cyclic sleep, and the power-management software that sets their modes."""

import cocotb
from cocotb.triggers import Lock

from cqmodel import regs
from cqmodel.dbru import STORE_LATENCY

from cqmodel.regs import MODE_AWAKE, MODE_DOZE, MODE_SLEEP, OP_MODE, POWER, PROBES, WAKE, WAKES

MODE_NAMES = {MODE_AWAKE: "awake", MODE_DOZE: "doze", MODE_SLEEP: "sleep"}

# Table 4 gives the mode in DATA0[9:8] and the wake flag in bit 12
MODE_SHIFT = 8
WAKE_BIT = 12
IRQ_ONU_WAKE = 1 << 9

__all__ = ["MODE_AWAKE", "MODE_DOZE", "MODE_SLEEP", "POWER", "PROBES", "WAKE", "WAKES",
           "DozeOnu", "PowerBench", "PowerSoftware", "SleepOnu", "power_register", "probe_frame"]

# Clock cycles a table access of the software keeps clear of the port's next sync
WRITE_MARGIN = 400
# Clock cycles the read and clear of IRQ_STATUS keep clear of every port's next sync
IRQ_MARGIN = 64


def power_register(probe_size, doze_log2, sleep_log2):
    """POWER: probe size Pz in units, doze exponent kd and sleep exponent ks."""
    return probe_size | doze_log2 << 16 | sleep_log2 << 20


def probe_frame(frame, onu, log2):
    """Frame `frame` is a probe frame of ONU `onu` at exponent `log2` (while it is in low power)."""
    return (frame + onu) % (1 << log2) == 0


class LowPowerOnu:
    """One ONU as it keeps its own power state.

    The ONU takes the mode that the software allows it from the first list whose computation
    takes the mode write, `probes` are the alloc-IDs of its probe T-CONTs and `log2` the probe
    exponent of its low-power mode. It answers every burst while it is awake. In low power it
    answers a probe, a probe T-CONT's grant in one of its probe frames, while it can hear the
    bandwidth map. Traffic in any of its queues turns its transmitter on as soon as it can hear
    the map, and from then on it answers every burst and sends a wake request in the PLOAMu of
    each burst that carries one, until the software sets its mode again.
    """

    kind = "awake"

    def __init__(self, port, onu, population, probes):
        self.port = port
        self.onu = onu
        self.population = population
        self.probes = set(probes)
        self.modes = [(0, MODE_AWAKE, 0)]
        self.transmitting = False
        self.requests = []
        self.answered = []
        self.unanswered = []

    def set_mode(self, mode, first_frame, log2):
        """Take `mode` from list `first_frame` on; the ONU leaves a local wake behind."""
        self.modes.append((first_frame, mode, log2))
        self.transmitting = False

    def mode_at(self, frame):
        """The allowed mode and its probe exponent for the list of `frame`."""
        for first, mode, log2 in reversed(self.modes):
            if frame >= first:
                return mode, log2
        return MODE_AWAKE, 0

    @property
    def mode(self):
        return self.modes[-1][1]

    def traffic(self):
        return any(traffic.queue for traffic in self.population.tconts.values()
                   if traffic.onu == self.onu)

    def hears(self, frame):
        """The ONU reads the bandwidth map of `frame`."""
        return True

    def is_probe(self, frame, records, log2):
        return probe_frame(frame, self.onu, log2) and any(record.alloc_id in self.probes
                                                          for record in records)

    def answers(self, frame, records):
        """Whether the ONU answers its burst in the list of `frame`; the burst's records are
        `records`."""
        mode, log2 = self.mode_at(frame)
        if mode == MODE_AWAKE:
            return True
        if not self.hears(frame):
            self.unanswered.append(frame)
            return False
        if self.traffic():
            self.transmitting = True
        if self.transmitting or self.is_probe(frame, records, log2):
            self.answered.append(frame)
            if self.transmitting and any(record.ploam for record in records):
                self.requests.append(frame)
            return True
        self.unanswered.append(frame)
        return False


class DozeOnu(LowPowerOnu):
    """An ONU that dozes: its receiver stays on, so it hears every bandwidth map."""

    kind = "doze"


class SleepOnu(LowPowerOnu):
    """An ONU in cyclic sleep: asleep for `asleep` frames, then aware for `aware` frames, from
    its first list in sleep shifted by `phase` frames. It hears the bandwidth map only while
    aware, or from the frame it finds traffic when it wakes early."""

    kind = "sleep"

    def __init__(self, port, onu, population, probes, asleep, aware, phase=0, early=False):
        super().__init__(port, onu, population, probes)
        self.asleep = asleep
        self.aware = aware
        self.phase = phase
        self.early = early

    def sleep_start(self, frame):
        for first, mode, _ in reversed(self.modes):
            if frame >= first:
                return first if mode == MODE_SLEEP else None
        return None

    def aware_at(self, frame):
        start = self.sleep_start(frame)
        if start is None:
            return True
        return (frame - start + self.phase) % (self.asleep + self.aware) >= self.asleep

    def aware_periods(self, first, last):
        """The aware periods [begin, end] of frames that lie wholly in `first .. last`."""
        periods = []
        begin = None
        for frame in range(first, last + 1):
            if self.aware_at(frame):
                if begin is None:
                    begin = frame
            elif begin is not None:
                if begin > first:
                    periods.append((begin, frame - 1))
                begin = None
        return periods

    def hears(self, frame):
        if self.aware_at(frame) or self.transmitting:
            return True
        if self.early and self.traffic():
            self.transmitting = True
            return True
        return False


class PowerSoftware:
    """The power-management software of the OLT.

    It writes an ONU's mode with table 4 operation 2 when the test commands it, turns each wake
    request that an ONU sends in a PLOAMu into a mode write of awake `request_delay` frames later
    (`request_delay[port]` where given), and, at every frame, reads IRQ.ONU_WAKE and, when it is
    set, clears it and reads the table 4 entry of every ONU in low power of every port, each
    compared with the model, to find the ONUs that the block woke, whose mode it then writes
    awake. The interrupt is global, so it reads and clears it only while no computation of any
    port runs, and a wake is never on either side of the clear. It writes table entries only
    between the computations of their port, and takes `lock`, which the test also takes for its
    own table commands.
    """

    def __init__(self, test, request_delay=2):
        self.test = test
        self.request_delay = {}
        self.default_delay = request_delay
        self.lock = Lock()
        self.onus = {}
        self.log2 = {}
        self.pending = []
        self.writes = []
        self.woken = []
        self.wake_reads = 0
        self.running = False

    def add(self, onu):
        self.onus[(onu.port, onu.onu)] = onu
        return onu

    def frame_counter(self, port):
        return self.test.model.ports[port].frame_counter

    def set_exponents(self, port, doze_log2, sleep_log2):
        self.log2[port] = (doze_log2, sleep_log2)

    async def between_passes(self, port):
        """Return once no computation of `port` runs and its next sync is far enough away."""
        test = self.test
        while True:
            await test.settle(port)
            upcoming = test.env.sync.upcoming(port)
            if upcoming is None or upcoming - test.ticker.cycle >= WRITE_MARGIN:
                return
            await test.ticker.until(upcoming + 1)

    async def between_all_passes(self, margin=IRQ_MARGIN):
        """Return once no computation of any watched port runs and no sync of one is within
        `margin` clock cycles."""
        test = self.test
        while True:
            start = test.ticker.cycle
            for port in self.ports:
                await test.settle(port)
                upcoming = test.env.sync.upcoming(port)
                if upcoming is not None and upcoming - test.ticker.cycle < margin:
                    await test.ticker.until(upcoming + 1)
            if test.ticker.cycle == start:
                return

    async def write_mode(self, port, onu, mode, why="command"):
        """Write the mode of one ONU between computations; return the first list it applies to."""
        test = self.test
        async with self.lock:
            await self.between_passes(port)
            result, _ = await test.regs.command(regs.TABLE_ONU, OP_MODE, port, onu,
                                                [mode << MODE_SHIFT, None, None, None])
            first = self.frame_counter(port) + 1
        test.scoreboard.check(result == 0, f"port {port} ONU {onu} mode {mode} write answered {result}")
        model = self.onus.get((port, onu))
        if model is not None:
            doze_log2, sleep_log2 = self.log2.get(port, (3, 3))
            model.set_mode(mode, first, doze_log2 if mode == MODE_DOZE else sleep_log2)
        self.pending = [entry for entry in self.pending if entry[1:3] != (port, onu)]
        self.writes.append((port, onu, mode, first, why))
        test.logger.info(f"port {port} ONU {onu}: mode {MODE_NAMES[mode]} written ({why}), from "
                         f"list {first}")
        return first

    async def read_onu(self, port, onu):
        """Read an ONU's table 4 entry, compared with the model; return (mode, wake flag)."""
        _, words = await self.test.regs.command(regs.TABLE_ONU, regs.OP_READ, port, onu)
        return words[0] >> MODE_SHIFT & 3, words[0] >> WAKE_BIT & 1

    def start(self, ports):
        self.running = True
        self.ports = list(ports)
        self.task = cocotb.start_soon(self._run())

    def stop(self):
        self.running = False

    def take_requests(self):
        """Queue a mode write of awake for every ONU that sent a wake request."""
        for (port, onu), model in self.onus.items():
            if not model.requests:
                continue
            frame = model.requests[-1]
            model.requests.clear()
            if model.mode == MODE_AWAKE or any(entry[1:3] == (port, onu) for entry in self.pending):
                continue
            delay = self.request_delay.get(port, self.default_delay)
            self.pending.append((frame + delay, port, onu, MODE_AWAKE, "wake request"))

    async def _run(self):
        test = self.test
        while self.running:
            await test.frames_all(self.ports, 1)
            if not self.running:
                return
            await self.poll_wakes()
            for port in self.ports:
                if not self.running:
                    return
                self.take_requests()
                counter = self.frame_counter(port)
                for entry in sorted(self.pending):
                    due, entry_port, onu, mode, why = entry
                    if entry_port == port and due < counter and entry in self.pending:
                        await self.write_mode(port, onu, mode, why)

    async def poll_wakes(self):
        """Read IRQ.ONU_WAKE and clear it; when it was set, read table 4 of every ONU that the
        software holds in low power, on every port, and note those whose wake flag is set."""
        test = self.test
        async with self.lock:
            await self.between_all_passes()
            status = await test.regs.read(regs.IRQ_STATUS)
            if not status & IRQ_ONU_WAKE:
                return
            await test.regs.write(regs.IRQ_STATUS, IRQ_ONU_WAKE)
            for port in self.ports:
                await self.between_passes(port)
                for (onu_port, onu), model in sorted(self.onus.items()):
                    if onu_port != port or model.mode == MODE_AWAKE:
                        continue
                    mode, wake = await self.read_onu(port, onu)
                    self.wake_reads += 1
                    if wake and not any(entry[:2] == (port, onu) and entry[3] == model.modes[-1][0]
                                        for entry in self.woken):
                        self.woken.append((port, onu, self.frame_counter(port), model.modes[-1][0]))
                        if not any(entry[1:3] == (port, onu) for entry in self.pending):
                            self.pending.append((0, port, onu, MODE_AWAKE, "woken by the block"))


class PowerBench:
    """ONU models of several ports and their reports, behind the deframer.

    Each ONU in low power answers only the bursts it would answer (see LowPowerOnu); the deframer
    reports the others lost. An answered allocation with the DBRu flag carries the T-CONT's
    report of what is left in its queue, sent once the computation that the burst overlaps has
    surely ended, so that the computation after it sees the report.
    """

    def __init__(self, test, software):
        self.test = test
        self.software = software
        self.reports = []
        self.late_reports = 0
        test.env.deframer.answer = self._answer
        test.env.deframer.listeners.append(self._on_burst)
        self.owed = {}

    def _answer(self, port, frame, onu, records):
        model = self.software.onus.get((port, onu))
        if model is None:
            return True
        answered = model.answers(frame, records)
        if answered:
            reporting = [record.alloc_id for record in records if record.dbru]
            if reporting:
                self.owed.setdefault((port, frame), []).extend(reporting)
        return answered

    def _on_burst(self, port, frame, descriptors):
        alloc_ids = self.owed.pop((port, frame), None)
        if not alloc_ids:
            return
        last = max(descriptor["cycle"] for descriptor in descriptors)
        cocotb.start_soon(self._report(port, frame, alloc_ids, last))

    async def _report(self, port, frame, alloc_ids, last):
        test = self.test
        await test.ticker.until(last + 8)
        while True:
            await test.settle(port)
            upcoming = test.env.sync.upcoming(port)
            if upcoming is None or upcoming - test.ticker.cycle > STORE_LATENCY + 4 * len(alloc_ids) + 40:
                break
            self.late_reports += 1
            await test.ticker.until(upcoming + 1)
        population = test.env.deframer.population(port)
        cycle = test.ticker.cycle + 2
        for number, alloc_id in enumerate(alloc_ids):
            occupancy = min(population.tconts[alloc_id].queue, (1 << 24) - 1)
            test.env.reports.send(port, alloc_id, occupancy, cycle + 3 * number)
            self.reports.append((port, frame, alloc_id, occupancy))
