"""Forecasts that stop, meet a commit, a deactivation and rebinding, long DBA cycles, status
reports and a reset."""

import pyuvm

from cqenv import CbrSource, CqBaseTest, TcontSpec

from top.forecastcommon import (ForecastBench, forecast_spec, frames_since, read_fc_counters,
                                settle_forecasts)
from top.topcommon import check_states, grants_by_frame

PERIOD = 2500
# Reports land after the computations of the last port, which waits for the port before it
REPORT_OFFSET = 1700


def units_bytes(params, units, slot_log2=0):
    return units * (1 if params.variant else 4) << slot_log2


@pyuvm.test()
class ForecastStopAndCommit(CqBaseTest):
    """A T-CONT with no fixed or assured figure and an estimator demand of about 300 units gets
    forecasts of 300 units a frame. A commit raises its assured figure to 3,000 during the run,
    then the forecasts stop: the first frame without one falls back to the estimator, held and
    put inside the new clamps, and every later frame grants the new assured figure. Every list,
    state and averaging window matches the model.

    Design-review row C3.
    """

    SEED = 421
    WATCHDOG_CYCLES = 600_000
    ASSURED = 3000

    async def body(self):
        params = self.params
        spec = forecast_spec(0, 0x200, 0, channel=1, assured=0, maximum=6000,
                             source=CbrSource(300))
        other = TcontSpec(1, 0x201, 1, assured=200, maximum=1000, nonassured=800, weight=1,
                          source=CbrSource(400))
        await self.configure_port(0)
        await self.provision(0, [spec, other])
        await self.regs.commit(1)
        await self.enable(0)
        grants = grants_by_frame(self, 0)
        self.start_syncs({0: PERIOD}, {})
        await self.frames(0, 16)
        await check_states(self, 0, [0])

        # Forecasts of the estimator's rate. The estimator has left units in the queue, which the
        # forecasts do not ask for, so only the grants are checked.
        bench = ForecastBench(self)
        bench.queues = False
        bench.scheduler(0)
        link = bench.link(0, spec, 3, units_bytes(params, 300), spread=0.1)
        await bench.program(0)
        await self.frames(0, 8)

        # Raise the assured figure during the run
        spec.entry.assured = self.ASSURED
        result = await self.regs.shadow_write(0, spec.index, spec.entry)
        self.scoreboard.check(result == 0, f"shadow write answered {result}")
        await self.regs.commit(1)
        await self.frames(0, 6)
        await check_states(self, 0, [0])

        # Stop: the estimator takes over at once, inside the new clamps
        await bench.stop([0])
        last = max(link.forecast)
        while frames_since(self, 0, last) < 12:
            await self.frames(0, 1)
        await check_states(self, 0, [0])
        after = [frame for frame in sorted(grants) if (frame - last) % 65536 in range(1, 11)]
        self.scoreboard.check(len(after) == 10, f"stimulus: lists after the forecasts {after}")
        short = [(frame, grants[frame].get(spec.alloc_id, 0)) for frame in after
                 if grants[frame].get(spec.alloc_id, 0) < self.ASSURED]
        self.scoreboard.check(not short, f"frames after the forecasts below the assured figure "
                                         f"{self.ASSURED}: {short}")
        self.logger.info(f"grants after the last forecast frame {last}: "
                         f"{[grants[frame].get(spec.alloc_id, 0) for frame in after]}")
        await self.check_counters(0)


@pyuvm.test()
class ForecastRebind(CqBaseTest):
    """A T-CONT bound to channel 5 has forecasts written up to the last open frame, is
    deactivated, and another T-CONT is bound to channel 5 by a commit in the same frame: the new
    T-CONT is never granted the old entries, and its own forecasts are granted once its binding
    has been learned.

    Design-review row C4 (rebinding).
    """

    SEED = 422
    WATCHDOG_CYCLES = 700_000
    CHANNEL = 5
    OLD_UNITS = 3000

    async def body(self):
        params = self.params
        first = forecast_spec(params.tconts // 2 + 8, 0x240, 2, channel=self.CHANNEL, assured=100,
                              maximum=6000)
        second = TcontSpec(params.tconts - 4, 0x241, 3, assured=100, maximum=6000,
                           nonassured=6000, weight=1)
        filler = TcontSpec(0, 0x242, 4, assured=300, maximum=1000, nonassured=700, weight=1,
                           source=CbrSource(500))
        await self.configure_port(0)
        await self.provision(0, [first, second, filler])
        second.entry.active = 0
        await self.regs.shadow_write(0, second.index, second.entry)
        await self.regs.commit(1)
        await self.enable(0)
        grants = grants_by_frame(self, 0)
        self.start_syncs({0: PERIOD}, {})
        await self.frames(0, 3)

        # Forecasts up to the last open frame
        bench = ForecastBench(self)
        scheduler = bench.scheduler(0)
        link = bench.link(0, first, 30, units_bytes(params, self.OLD_UNITS), spread=0.0)
        await bench.program(0)
        await self.frames(0, 6)
        await bench.stop([0])
        bench.checking = False
        old_frames = sorted(link.forecast)
        self.logger.info(f"channel {self.CHANNEL} forecast for frames {old_frames[0]} to "
                         f"{old_frames[-1]}")

        # Deactivate, then bind the channel to another T-CONT in the same frame
        await self.settle(0)
        result = await self.regs.deactivate(0, first.index, first.alloc_id)
        self.scoreboard.check(result == 0, f"deactivation answered {result}")
        second.entry.active = 1
        second.entry.channel_valid = 1
        second.entry.channel = self.CHANNEL
        result = await self.regs.shadow_write(0, second.index, second.entry)
        self.scoreboard.check(result == 0,
                              f"shadow write binding the freed channel answered {result}")
        await self.regs.commit(1)
        while frames_since(self, 0, old_frames[-1]) < 4:
            await self.frames(0, 1)

        # No old entry granted to either T-CONT
        for frame in sorted(grants):
            if frame <= old_frames[-1] + 2 and frame > old_frames[0] + 6:
                seen = grants[frame].get(second.alloc_id, 0)
                self.scoreboard.check(seen < self.OLD_UNITS // 2,
                                      f"list {frame}: the rebound T-CONT got {seen} units")
        await check_states(self, 0, [first.index, second.index])

        # The new binding's own forecasts are granted
        scheduler.links.clear()
        bench.checking = True
        bench.link(0, second, 4, units_bytes(params, 800))
        await bench.program(0)
        await self.frames(0, 12)
        await bench.stop([0])
        self.scoreboard.check(bench.checked.get(0, 0) >= 6,
                              f"stimulus: {bench.checked.get(0, 0)} forecast frames of the new "
                              f"binding checked")
        await read_fc_counters(self, 0)
        await self.check_counters(0)


@pyuvm.test()
class ForecastDbaCycles(CqBaseTest):
    """Ports with DBA cycles of 2, 4 and 8 frames, and of 1 frame with a status-reporting T-CONT,
    run forecasts that start and stop at every phase of a DBA cycle: the PI hold, the states and
    every list match the model."""

    SEED = 423
    WATCHDOG_CYCLES = 1_500_000
    FRAMES = 64

    async def body(self):
        params = self.params
        ports = list(range(min(4, params.num_ports)))
        cycle_log2s = (1, 2, 3, 0)
        bench = ForecastBench(self)
        links = {}
        for port, cycle_log2 in zip(ports, cycle_log2s):
            specs = [forecast_spec(number, 0x200 + number, number, channel=number, assured=200,
                                   maximum=5000, reporting=int(cycle_log2 == 0 and number == 0),
                                   source=CbrSource(500))
                     for number in range(2)]
            specs.append(TcontSpec(2, 0x210, 2, assured=300, maximum=2000, nonassured=1000,
                                   weight=1, source=CbrSource(800)))
            await self.configure_port(port, cycle_log2=cycle_log2)
            await self.provision(port, specs)
            await self.enable(port, cycle_log2)
            bench.scheduler(port)
            links[port] = [bench.link(port, spec, 2 + 5 * number, units_bytes(params, 700))
                           for number, spec in enumerate(specs[:2])]
            for spec in specs[:2]:
                bench.delays.pop((port, spec.alloc_id))
        await self.regs.commit((1 << len(ports)) - 1)
        self.start_syncs({port: PERIOD for port in ports}, {port: 300 * port for port in ports})
        await self.frames_all(ports, 3)
        for port in ports:
            await bench.program(port)

        # Forecasts on for 3 to 9 frames, then off for 2 to 11
        reporting = links[ports[-1]][0].alloc_id if len(ports) == 4 else None
        toggles = {(port, number): 0 for port in ports for number in range(2)}
        for frame in range(self.FRAMES):
            await self.frames(ports[0], 1)
            for port in ports:
                for number, link in enumerate(links[port]):
                    key = (port, number)
                    toggles[key] -= 1
                    if toggles[key] <= 0:
                        link.sending = not link.sending
                        toggles[key] = self.rng.randint(3, 9) if link.sending else \
                            self.rng.randint(2, 11)
            if reporting is not None:
                # Report between the port's computations
                queue = self.env.deframer.population(ports[-1]).tconts[reporting].queue
                when = self.env.sync.last(ports[-1]) + REPORT_OFFSET
                if when < self.ticker.cycle + 16:
                    when = self.env.sync.upcoming(ports[-1]) + REPORT_OFFSET
                self.env.reports.send(ports[-1], reporting, queue, when)
            if frame % 16 == 15:
                for port in ports:
                    await check_states(self, port, [0, 1])
        for port in ports:
            await bench.stop([port])
        await self.frames_all(ports, 4)
        for port in ports:
            await check_states(self, port, [0, 1])
            await read_fc_counters(self, port)
            await self.check_counters(port)


@pyuvm.test()
class ForecastReset(CqBaseTest):
    """Reset in the middle of forecast traffic, with a record offered from the middle of reset
    through the first clock cycle after it: the block takes it only after the init sweep and
    refuses it, as every binding and the forecast enable are gone. Forecasts then run again from
    a new provisioning."""

    SEED = 424
    WATCHDOG_CYCLES = 900_000
    FRAMES = 30

    async def provision_forecasts(self, bench):
        params = self.params
        specs = [forecast_spec(number, 0x200 + number, number, channel=number, assured=300,
                               maximum=5000) for number in range(4)]
        await self.configure_port(0)
        await self.provision(0, specs)
        await self.regs.commit(1)
        await self.enable(0)
        bench.scheduler(0)
        for number, spec in enumerate(specs):
            bench.link(0, spec, 2 + 7 * number, units_bytes(params, 900))
        self.start_syncs({0: PERIOD}, {})
        await self.frames(0, 3)
        await bench.program(0)
        await self.frames(0, self.FRAMES)

    async def body(self):
        bench = ForecastBench(self)
        await self.provision_forecasts(bench)

        # Reset while records flow, one offered in the first clock cycle after it
        await self.wait_sync(0, 41)
        bench.schedulers[0].stop()
        await self.env.forecasts.drain()
        bench.checking = False
        self.stop_agents()
        agent = self.env.forecasts
        agent.clear()
        # The record is offered from the middle of reset, so it is on the stream in the first
        # clock cycle after it
        release = self.ticker.cycle + 8
        record = agent.send(0, 1, 5, 400, at=release - 4)
        await self.reset(cycles=8, wait_init=False)
        self.scoreboard.check(self.reset_release == release,
                              f"reset released at {self.reset_release}, expected {release}")
        await self.wait_init()
        await agent.drain()
        bound = self.params.init_bound()
        self.scoreboard.check(record.cycle is not None
                              and record.cycle <= self.reset_release + bound + 8,
                              f"record offered through reset release {release} taken at "
                              f"{record.cycle}, init bound {bound}")
        await settle_forecasts(self)
        values = await read_fc_counters(self, 0)
        self.scoreboard.check(values["FC_REFUSED_DISABLED"] == 1 and values["FC_RECORDS"] == 0,
                              f"record after reset: counters {values}")
        self.logger.info(f"record offered through {release} taken at {record.cycle}, refused as "
                         f"disabled")

        # Forecasts again from scratch
        bench = ForecastBench(self)
        await self.provision_forecasts(bench)
        await bench.stop([0])
        self.scoreboard.check(bench.checked.get(0, 0) >= 20,
                              f"stimulus: {bench.checked.get(0, 0)} forecast frames checked "
                              f"after the reset")
        await read_fc_counters(self, 0)
        await self.check_counters(0)
