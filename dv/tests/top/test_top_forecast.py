"""Closed loop of cooperative DBA: mobile schedulers, forecast grants and their queueing delay."""

import pyuvm

from cqenv import CbrSource, CqBaseTest, TcontSpec
from cqenv.env import longest_computation
from cqmodel import regs

from top.forecastcommon import (IRQ_FORECAST_LATE, SLOT_LOG2S, ForecastBench, forecast_spec,
                                largest_lead, read_fc_counters)

PERIOD = 2000
LINKS = 8
PHASE_FRAMES = 24
BACKGROUND = 6
# Data units per frame of a link, on average
LINK_UNITS = 600
# Slot numbers start three slots before their wrap in every phase
FIRST_SLOT = 0x10000 - 3
# Clock cycles from a sync to the records it sends, per phase
RECORD_DELAYS = (40, 10, 150, 30)


def link_bytes(params, slot_log2, units=LINK_UNITS):
    """Bytes per slot that give `units` data units per frame on average."""
    return units * (1 if params.variant else 4) << slot_log2


def background(params, port, first_index, first_alloc_id, count, onu_base):
    """Estimator T-CONTs with CBR sources and small guarantees."""
    return [TcontSpec(first_index + number, first_alloc_id + number,
                      (onu_base + number) % params.onus, assured=150, maximum=1200,
                      nonassured=600, weight=2, source=CbrSource(300 + 100 * number))
            for number in range(count)]


async def check_forecast_counters(test, port, records, irq_late=False):
    """Every record taken, none late or refused, and IRQ.FORECAST_LATE as given."""
    values = await read_fc_counters(test, port)
    test.logger.info(f"port {port} forecast counters {values}")
    test.scoreboard.check(values["FC_RECORDS"] == records,
                          f"port {port}: FC_RECORDS {values['FC_RECORDS']}, {records} records sent")
    for name in ("FC_LATE_SHARES", "FC_REFUSED_OLD", "FC_REFUSED_HORIZON", "FC_REFUSED_UNBOUND",
                 "FC_REFUSED_DISABLED", "FC_DROPPED_UNITS"):
        test.scoreboard.check(values[name] == 0, f"port {port}: {name} {values[name]}, expected 0")
    status = await test.regs.read(regs.IRQ_STATUS)
    test.scoreboard.check(bool(status & IRQ_FORECAST_LATE) == irq_late,
                          f"IRQ_STATUS {status:#x}: FORECAST_LATE should be {int(irq_late)}")


@pyuvm.test()
class ForecastClosedLoop(CqBaseTest):
    """Port 0 has eight T-CONTs bound to the links of a mobile scheduler, port 2 the same T-CONTs
    fed with the same data units but with forecasts disabled. Each phase runs one slot length
    (1, 2, 4 and 8 frames), leads from 2 frames to the largest, slot numbers across their wrap,
    and back-to-back or gapped records. Every list matches the model, every forecast unit is
    granted in its frame and every forecast T-CONT's ONU queue is empty after its frame's grant.
    The queueing delay of both ports is printed.

    Design-review row C5 (slot-number wrap).
    """

    SEED = 401
    WATCHDOG_CYCLES = 1_200_000

    async def body(self):
        params = self.params
        bench = ForecastBench(self)
        channels = min(LINKS, params.fc_channels)
        onus = params.onus

        # Forecast T-CONTs on port 0, their estimator twins on port 2
        forecast = [forecast_spec(number, 0x200 + number, number % onus, channel=number,
                                  assured=100 + 50 * number, maximum=4000)
                    for number in range(channels)]
        twins = [TcontSpec(number, 0x280 + number, number % onus, assured=100 + 50 * number,
                           maximum=4000, nonassured=4000, weight=1) for number in range(channels)]
        for port, specs in ((0, forecast), (2, twins)):
            await self.configure_port(port)
            others = background(params, port, channels, 0x300 + 0x40 * port, BACKGROUND, channels)
            await self.provision(port, specs + others)
        await self.regs.commit(0b101)
        await self.enable(0)
        await self.enable(2)

        scheduler = bench.scheduler(0)
        links = [bench.link(0, spec, 2, 0, mirror=(2, twin)) for spec, twin in zip(forecast, twins)]
        self.start_syncs({0: PERIOD, 2: PERIOD}, {})
        await self.frames_all([0, 2], 3)

        first_frame = None
        for phase, slot_log2 in enumerate(SLOT_LOG2S):
            await bench.stop([0])
            scheduler.slot_log2 = slot_log2
            largest = largest_lead(slot_log2)
            for number, link in enumerate(links):
                link.lead = (2, largest)[number] if number < 2 else self.rng.randint(2, largest)
                link.mean_bytes = link_bytes(params, slot_log2)
            # Offer the records at points from before the estimate pass to after it, gapped
            # records spread over the whole pass
            self.env.forecasts.set_pattern(*(("burst", 1.0), ("gapped", 0.1))[phase % 2])
            scheduler.delay = RECORD_DELAYS[phase]
            await self.wait_sync(0, 8)
            await bench.program(0, first_slot=FIRST_SLOT)
            if first_frame is None:
                first_frame = bench.counter(0) + 2
            await self.frames_all([0, 2], PHASE_FRAMES)
            wraps = sum(1 for record in scheduler.records[-channels * 4:] if record.slot < 8)
            self.logger.info(f"phase {phase}: slots of {1 << slot_log2} frames, "
                             f"{len(scheduler.records)} records so far, {bench.checked.get(0, 0)} "
                             f"forecast frames checked, {wraps} recent records past the slot wrap")
        await bench.stop([0])
        await self.frames_all([0, 2], 3)
        last_frame = bench.counter(0) - 3

        # Every record on time and granted
        self.scoreboard.check(bench.checked.get(0, 0) >= channels * PHASE_FRAMES,
                              f"stimulus: only {bench.checked.get(0, 0)} forecast frames checked")
        self.scoreboard.check(any(record.slot >= 0xFFF0 for record in scheduler.records)
                              and any(record.slot < 0x10 for record in scheduler.records),
                              "stimulus: no record on both sides of the slot wrap")
        await check_forecast_counters(self, 0, len(scheduler.records))
        await check_forecast_counters(self, 2, 0)
        await self.check_irq()
        for port in (0, 2):
            await self.check_counters(port)

        # Queueing delay with and without forecasts
        frames = list(range(first_frame, last_frame))
        for port, what in ((0, "with forecasts"), (2, "estimator only")):
            mean, worst, sent, left = bench.delay_figures(port, frames)
            self.logger.info(f"queueing delay {what} (port {port}): mean {mean:.2f} frames, worst "
                             f"{worst} frames, over {sent} units of frames {first_frame} to "
                             f"{last_frame - 1}, {left} units still queued")
            self.scoreboard.check(sent > 0, f"port {port}: no forecast traffic measured")
        mean, worst, _, _ = bench.delay_figures(0, frames)
        self.scoreboard.check(worst == 0, f"forecast traffic waited up to {worst} frames")


@pyuvm.test()
class ForecastLargestLead(CqBaseTest):
    """Every port has a full population and syncs in the same clock cycle, so the second port of
    each engine is computed last in the frame. Every link forecasts at the largest lead, its
    slot's last frame the last open one, on every slot length for the ports computed last.
    Every forecast unit is granted in its frame against the model.

    Design-review row C1.
    """

    SEED = 402
    WATCHDOG_CYCLES = 1_200_000
    PHASES = ((1, 0, 3, 2), (0, 1, 2, 3))
    PHASE_FRAMES = 40

    async def body(self):
        params = self.params
        bench = ForecastBench(self)
        ports = list(range(params.num_ports))
        channels = min(LINKS, params.fc_channels)
        tconts = params.tconts
        specs = {}
        for port in ports:
            forecast = [forecast_spec(number, 0x200 + 0x100 * port + number, number % params.onus,
                                      channel=number, assured=200, maximum=4000)
                        for number in range(channels)]
            rest = [TcontSpec(index, 0x200 + 0x100 * port + index, index % params.onus,
                              assured=150, maximum=400, nonassured=100, weight=1,
                              source=CbrSource(200)) for index in range(channels, tconts)]
            specs[port] = forecast
            await self.configure_port(port)
            await self.provision(port, forecast + rest)
        await self.regs.commit((1 << params.num_ports) - 1)
        for port in ports:
            await self.enable(port)
            bench.scheduler(port)
            for spec in specs[port]:
                bench.link(port, spec, 2, 0)

        # Both ports of an engine sync together: the second is read after the first's computation
        period = 2 * longest_computation(params) + 900
        self.start_syncs({port: period for port in ports}, {})
        await self.frames_all(ports, 3)

        for phase, slot_log2s in enumerate(self.PHASES):
            await bench.stop(ports)
            await self.wait_sync(0, 8)
            for port, slot_log2 in zip(ports, slot_log2s):
                scheduler = bench.schedulers[port]
                scheduler.slot_log2 = slot_log2
                for link in scheduler.links.values():
                    link.lead = largest_lead(slot_log2)
                    link.mean_bytes = link_bytes(params, slot_log2)
                await bench.program(port, counter=bench.counter(port), first_slot=0x100 * phase)
            await self.frames_all(ports, self.PHASE_FRAMES)
            latencies = [await self.regs.read_counter(port, regs.LATENCY_LAST) for port in ports]
            self.logger.info(f"phase {phase}: slot lengths {[1 << l for l in slot_log2s]}, "
                             f"LATENCY_LAST {latencies} of a {period}-cycle frame, forecast frames "
                             f"checked {bench.checked}")
            half = params.num_ports // 2
            last = [latencies[half - 1], latencies[-1]]
            first = [latencies[0], latencies[half]]
            self.scoreboard.check(half < 2 or min(last) > max(first),
                                  f"stimulus: the ports read last finished after {last} cycles, "
                                  f"the first ones after {first}")
        await bench.stop(ports)
        await self.frames_all(ports, 2)

        for port in ports:
            self.scoreboard.check(bench.checked.get(port, 0) >= channels * self.PHASE_FRAMES,
                                  f"stimulus: port {port} only {bench.checked.get(port, 0)} "
                                  f"forecast frames checked")
            await check_forecast_counters(self, port, len(bench.schedulers[port].records))
