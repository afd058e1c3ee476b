"""Forecasts across the frame-number wrap, and a link silent for more than 2^16 frames."""

import logging
import time

import pyuvm

from cqenv import CqBaseTest
from cqenv.env import longest_computation
from cqmodel import regs

from top.forecastcommon import ForecastBench, forecast_spec, largest_lead, read_fc_counters

SILENT_INDEX = 1
SILENT_ALLOC_ID = 0x201
SILENT_ONU = 0
SILENT_UNITS = 3000
LINKS = 3
WRAP_LEAD_IN = 48
WRAP_FRAMES = 48
FRAME_MODULO = 1 << 16
CALENDAR_COLUMNS = 32
CHUNK = 4096
# The silent T-CONT's burst starts this many clock cycles after the sync
SILENT_BURST_DELAY = 100


def silent_computation(params):
    """Longest computation with one active T-CONT, whose grant fits one record, and no table
    command: no extra record, the table slot rate at its bound, and the hand-over margin."""
    tconts = params.tconts
    return 6 * tconts + params.onus + 180 + 2 * tconts // 16 + 16


@pyuvm.test()
class ForecastWrap(CqBaseTest):
    """A link of port 0 forecasts large grants up to the last open frame and then falls silent
    for more than 2^16 frames, while every frame counter runs round: its T-CONT is never granted
    an old entry again. Shortly before the frame-number wrap every port starts forecasts, port p
    on slots of 2^p frames, with slot numbers that wrap as well: no share is late or refused,
    every forecast unit is granted in its frame and every list matches the model.

    The frame counter cannot be set, so the test runs all 2^16 frames. While the link is
    silent, the silent T-CONT is the only active T-CONT of the only enabled port, the frame
    period is the longest computation with room for the ONU's answer, and the framer is always
    ready, so each frame costs the testbench little; the model still predicts every list. The
    link T-CONTs of port 0 are committed only after the silence. Design-review rows C4 (silent
    link) and C5 (frame-number wrap).
    """

    SEED = 441
    WATCHDOG_CYCLES = 40_000_000

    async def body(self):
        params = self.params
        ports = list(range(params.num_ports))
        self.scoreboard.check(params.num_ports >= 4 and params.fc_channels > LINKS,
                              f"build {params}: four ports and {LINKS + 1} channels are needed")
        bench = ForecastBench(self)
        silent_channel = LINKS
        silent = forecast_spec(SILENT_INDEX, SILENT_ALLOC_ID, SILENT_ONU, channel=silent_channel,
                               assured=100, maximum=6000)
        specs = {}
        for port in ports:
            specs[port] = [forecast_spec(8 + number, 0x210 + number, (1 + number) % params.onus,
                                         channel=number, assured=200, maximum=5000)
                           for number in range(LINKS)]
            await self.configure_port(port)
            await self.provision(port, [silent] if port == 0 else specs[port])
        await self.regs.commit((1 << len(ports)) - 1)
        await self.enable(0)
        # Bound the computations by the silent T-CONT, the only active one of the only enabled port
        for model in self.scoreboard.models:
            model.latency_max = silent_computation(params)
        period = silent_computation(params) + 8
        self.env.deframer.start_delay[0] = SILENT_BURST_DELAY
        for port in ports:
            self.env.framer.set_ready(port, "high")
        self.start_syncs({port: period for port in ports}, {})
        await self.frames(0, 3)

        # The silent link's last forecasts, up to the last open frame
        bench.scheduler(0)
        link = bench.link(0, silent, largest_lead(0), SILENT_UNITS * (1 if params.variant else 4),
                          spread=0.0)
        await bench.program(0)
        await self.frames(0, 6)
        await bench.stop([0])
        last_forecast = max(link.forecast)
        bench.schedulers[0].links.clear()
        self.env.deframer.population(0).tconts[SILENT_ALLOC_ID].source = None
        self.silent_checked = 0
        self.silent_after = last_forecast
        self.scoreboard.list_hooks.append(self.check_silent)
        self.logger.info(f"channel {silent_channel} silent after frame {last_forecast}, frame "
                         f"period {period} clock cycles")

        # Every frame counter runs up to the wrap, with the list log quiet
        loggers = (self.scoreboard.logger, self.scoreboard.window.logger)
        levels = [logger.level for logger in loggers]
        for logger in loggers:
            logger.setLevel(logging.WARNING)
        started = time.monotonic()
        first_counter = bench.counter(0)
        while True:
            left = FRAME_MODULO - WRAP_LEAD_IN - bench.counter(0)
            if left <= 0:
                break
            await self.frames(0, min(CHUNK, left))
            rate = (bench.counter(0) - first_counter) / max(time.monotonic() - started, 1e-3)
            self.logger.info(f"frame counter {bench.counter(0)}, {self.silent_checked} lists of "
                             f"the silent T-CONT checked, cycle {self.ticker.cycle}, "
                             f"{rate:.0f} frames a second")
        for logger, level in zip(loggers, levels):
            logger.setLevel(level)

        # Every port computes from here, two to an engine, and port 0's link T-CONTs join once
        # the long frame has begun
        period = 2 * longest_computation(params) + 800
        upcoming = self.env.sync.upcoming(0)
        for port in ports:
            self.env.sync.start(port, period, upcoming)
            self.env.framer.set_ready(port, "random")
        await self.wait_sync(0, 1)
        for model in self.scoreboard.models:
            model.latency_max = longest_computation(params)
        self.env.deframer.start_delay[0] = 200
        await self.provision(0, specs[0])
        await self.regs.commit(1)
        await self.frames(0, 1)
        for port in ports[1:]:
            await self.enable(port)
        await self.frames_all(ports, 3)
        for port in ports:
            scheduler = bench.schedulers.get(port) or bench.scheduler(port)
            scheduler.slot_log2 = port % 4
            largest = largest_lead(scheduler.slot_log2)
            for number, spec in enumerate(specs[port]):
                lead = (2, largest)[number] if number < 2 else self.rng.randint(2, largest)
                bench.link(port, spec, lead, 700 * (1 if params.variant else 4)
                           << scheduler.slot_log2)
        await self.wait_sync(0, 8)
        for port in ports:
            await bench.program(port, first_slot=FRAME_MODULO - 3)
        while bench.counter(0) > FRAME_MODULO // 2:
            await self.frames_all(ports, 4)
        await self.frames_all(ports, WRAP_FRAMES - WRAP_LEAD_IN + 8)
        await bench.stop(ports)
        await self.frames_all(ports, 3)

        # Run on until every column has come round to the silent link's old frame numbers
        while self.silent_checked <= FRAME_MODULO + CALENDAR_COLUMNS:
            await self.frames(0, 8)
        self.logger.info(f"channel {silent_channel} silent from frame {last_forecast + 1} to "
                         f"frame {bench.counter(0) - 1} after the wrap, {self.silent_checked} "
                         f"lists of its T-CONT checked")

        # Both wraps crossed with nothing late or refused
        for port in ports:
            records = bench.schedulers[port].records
            slots = {record.slot for record in records}
            self.scoreboard.check(max(slots) >= 0xFFFD and min(slots) <= 2,
                                  f"stimulus: port {port} slots {sorted(slots)[:3]} .. "
                                  f"{sorted(slots)[-3:]} do not cross the slot wrap")
            values = await read_fc_counters(self, port)
            expected = len(records)
            self.scoreboard.check(values["FC_RECORDS"] == expected,
                                  f"port {port}: FC_RECORDS {values['FC_RECORDS']}, {expected} "
                                  f"records sent")
            for name, value in values.items():
                if name != "FC_RECORDS":
                    self.scoreboard.check(value == 0, f"port {port}: {name} {value}")
            self.scoreboard.check(bench.checked.get(port, 0) >= LINKS * WRAP_FRAMES // 2,
                                  f"stimulus: port {port} has {bench.checked.get(port, 0)} "
                                  f"forecast frames checked")
            await self.check_counters(port)
        status = await self.regs.read(regs.IRQ_STATUS)
        self.scoreboard.check(not status & 0x180, f"IRQ_STATUS {status:#x} has a forecast bit")

    def check_silent(self, port, frame_list, start_cycle=0, end_cycle=0):
        """The silent T-CONT's grants stay near its assured figure, far below an old forecast."""
        if port != 0 or frame_list.missed:
            return
        if self.silent_after is not None:
            if frame_list.frame == self.silent_after:
                self.silent_after = None
            return
        granted = sum(record.size for record in frame_list.records
                      if record.alloc_id == SILENT_ALLOC_ID)
        self.silent_checked += 1
        self.scoreboard.defer_check(granted < SILENT_UNITS // 2,
                                    f"list {frame_list.frame}: the silent T-CONT got {granted} "
                                    f"units")
