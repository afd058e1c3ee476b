"""Shared forecast scenarios of the top-level tests."""

from cqenv import TcontSpec
from cqenv.forecasts import ForecastSource, MobileLink, MobileScheduler, QueueDelay, frame_distance
from cqmodel import regs
from cqmodel.forecast import FC_COUNTERS

# Each share carries the XGEM headers of up to 12 SDUs
OVERHEAD_HEADERS = 12
FC_NAMES = {name: offset for offset, name in FC_COUNTERS.items()}
IRQ_FORECAST_LATE = 1 << 7
IRQ_FORECAST_DROP = 1 << 8
SLOT_LOG2S = (0, 1, 2, 3)


def overhead(params):
    return OVERHEAD_HEADERS * params.header


def largest_lead(slot_log2):
    """Lead of a slot whose last frame is the last open frame."""
    return 32 - (1 << slot_log2)


def forecast_spec(index, alloc_id, onu, channel, assured=0, maximum=8000, weight=1, fixed_size=0,
                  interval=1, reporting=0, source=None):
    """A T-CONT bound to `channel`, its forecast need taken by the assured figure and then the
    non-assured tier up to its maximum."""
    spec = TcontSpec(index, alloc_id, onu, fixed_size=fixed_size, interval=interval,
                     assured=assured, maximum=maximum, nonassured=maximum, weight=weight,
                     reporting=reporting, source=source)
    spec.entry.channel_valid = 1
    spec.entry.channel = channel
    return spec


class ForecastBench:
    """Mobile schedulers of several ports, their ONU queues and the checks of forecast frames.

    For every link of a running scheduler, a list of a frame the link forecast must grant its
    T-CONT at least the forecast units up to `floor(spec)` (the whole forecast by default), and
    its ONU queue must be empty once the ONU has answered that list.
    """

    def __init__(self, test):
        self.test = test
        self.schedulers = {}
        self.specs = {}
        self.delays = {}
        self.checked = {}
        self.queue_checks = 0
        self.floor = lambda spec, units: units
        self.checking = True
        self.queues = True
        test.env.sync.listeners.append(self._on_sync)
        test.scoreboard.list_hooks.append(self._on_list)
        test.env.deframer.listeners.append(self._on_burst)

    @property
    def agent(self):
        return self.test.env.forecasts

    def counter(self, port):
        return self.test.model.ports[port].frame_counter

    def frame_of(self, port):
        """Frame whose list a sync of `port` starts streaming, once the model has taken the
        sync."""
        return lambda: (self.counter(port) - 1) & 0xFFFF

    def scheduler(self, port, slot_log2=0, overhead_units=None):
        params = self.test.params
        units = overhead(params) if overhead_units is None else overhead_units
        scheduler = MobileScheduler(self.agent, params, self.test.rng, port, slot_log2,
                                    overhead=units)
        self.schedulers[port] = scheduler
        return scheduler

    def link(self, port, spec, lead, mean_bytes, spread=0.5, mirror=None):
        """Bind `spec`'s channel on `port` to a link, feed its ONU queue from the link, and with
        `mirror` (port, spec) feed the same data units to a T-CONT without forecasts."""
        scheduler = self.schedulers[port]
        link = scheduler.add(MobileLink(spec.entry.channel, spec.alloc_id, lead, mean_bytes,
                                        spread))
        self.specs[(port, spec.alloc_id)] = spec
        self._feed(port, spec, link)
        if mirror is not None:
            self._feed(mirror[0], mirror[1], link)
        return link

    def _feed(self, port, spec, link):
        population = self.test.env.deframer.population(port)
        source = ForecastSource(link, self.frame_of(port))
        traffic = population.tconts[spec.alloc_id]
        traffic.source = source
        self.delays[(port, spec.alloc_id)] = QueueDelay(population, port, spec.alloc_id, source)

    async def program(self, port, counter=None, first_slot=None, pattern=None):
        """Start the port's scheduler from the frame counter and write SLOT_EPOCH and FORECAST."""
        scheduler = self.schedulers[port]
        counter = self.counter(port) if counter is None else counter
        epoch = scheduler.start(counter, first_slot)
        await self.test.regs.write_port(port, regs.SLOT_EPOCH, epoch)
        await self.test.regs.write_port(port, regs.FORECAST, scheduler.forecast_register())
        self.test.logger.info(f"port {port}: forecasts on, slots of {scheduler.length} frames, "
                              f"epoch {epoch}, overhead {scheduler.overhead}, leads "
                              f"{sorted(link.lead for link in scheduler.links.values())}")

    async def stop(self, ports, settle=300):
        """Stop the schedulers of `ports` and wait until every record has been taken and
        written."""
        for port in ports:
            self.schedulers[port].stop()
        await settle_forecasts(self.test, settle)

    def _on_sync(self, port, cycle):
        scheduler = self.schedulers.get(port)
        if scheduler is not None:
            scheduler.on_sync(port, cycle, self.counter(port))

    def _on_list(self, port, frame_list, start_cycle=0, end_cycle=0):
        for (delay_port, _), delay in self.delays.items():
            if delay_port == port:
                delay.on_list(port, frame_list)
        scheduler = self.schedulers.get(port)
        if scheduler is None or frame_list.missed or not self.checking:
            return
        profiles = self.test.scoreboard.profiles
        granted = {}
        shifts = {}
        for record in frame_list.records:
            size = record.size - (profiles.ploamu(port, record.profile) if record.ploam else 0)
            granted[record.alloc_id] = granted.get(record.alloc_id, 0) + size
            shifts[record.alloc_id] = profiles.shift(port, record.profile)
        for link in scheduler.links.values():
            units = link.forecast.get(frame_list.frame)
            if units is None:
                continue

            # Read a 25G/50G forecast in quanta at the rate of the T-CONT's ONU
            if self.test.params.variant == 2:
                units = min(units << shifts.get(link.alloc_id, 0), 0xFFFF)
            spec = self.specs[(port, link.alloc_id)]
            wanted = min(self.floor(spec, units), spec.entry.maximum)
            seen = granted.get(link.alloc_id, 0)
            self.checked[port] = self.checked.get(port, 0) + 1
            self.test.scoreboard.defer_check(
                seen >= wanted,
                f"port {port} list {frame_list.frame}: channel {link.channel} forecast {units} "
                f"units, T-CONT {spec.index} granted {seen}, at least {wanted} expected")

    def _on_burst(self, port, frame, descriptors):
        for (delay_port, _), delay in self.delays.items():
            if delay_port == port:
                delay.on_burst(port, frame, descriptors)
        scheduler = self.schedulers.get(port)
        if scheduler is None or not self.checking or not self.queues:
            return
        population = self.test.env.deframer.population(port)
        for link in scheduler.links.values():
            if frame not in link.forecast:
                continue
            queue = population.tconts[link.alloc_id].queue
            self.queue_checks += 1
            self.test.scoreboard.defer_check(
                queue == 0, f"port {port} frame {frame}: channel {link.channel} ONU queue holds "
                            f"{queue} units after the answer to its forecast frame")

    def delay_figures(self, port, frames):
        """Mean and worst delay in frames, units sent and units left, over every link T-CONT of
        `port`."""
        total = units_left = 0
        weighted = 0.0
        worst = 0
        for (delay_port, _), delay in self.delays.items():
            if delay_port != port:
                continue
            mean, longest, sent, left = delay.figures(frames)
            weighted += mean * sent
            total += sent
            units_left += left
            worst = max(worst, longest)
        return (weighted / total if total else 0.0), worst, total, units_left


async def read_fc_counters(test, port):
    """Read every forecast counter of `port` against the model; return them by name."""
    values = {}
    for name, offset in FC_NAMES.items():
        values[name] = await test.regs.read_utilization(port, offset)
    return values


async def settle_forecasts(test, cycles=16):
    """Wait until every record has been taken and its write bound has passed."""
    await test.env.forecasts.drain()
    await test.ticker.until(max(model.fc_done for model in test.scoreboard.models) + cycles)


def frames_since(test, port, frame):
    """Frames from `frame` to the port's frame counter, negative while `frame` is ahead."""
    return -frame_distance(frame, test.model.ports[port].frame_counter)


async def read_states(test, port, indices, margin=200):
    """Read T-CONT states between computations of the port against the model; return them."""
    states = {}
    await test.settle(port)
    for index in indices:
        upcoming = test.env.sync.upcoming(port)
        if upcoming is not None and upcoming - test.ticker.cycle < margin:
            await test.ticker.until(upcoming + 1)
            await test.settle(port)
        states[index] = await test.regs.read_state(port, index)
    return states
