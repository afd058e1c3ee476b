"""Forecasts on every channel of an oversubscribed port."""

import pyuvm

from cqenv import CbrSource, CqBaseTest, TcontSpec
from cqmodel import regs

from loopcommon import BE_WEIGHTS, SHARE_TARGET, share_errors
from top.forecastcommon import ForecastBench, forecast_spec, read_fc_counters, read_states
from top.topcommon import grants_by_frame

PERIOD = 1500
FRAMES = 256
# Every link has started before the first spike, so no spike lands in a frame without a forecast
WARMUP = 24
LINK_UNITS = 900
# Every SPIKE_EVERY frames each link forecasts SPIKE_UNITS for one frame, more than the port holds
SPIKE_EVERY = 32
SPIKE_UNITS = 4000
SPIKE_LEAD = 6
# The quiet window leaves less than the assured figures of the forecast T-CONTs
QUIET_ROOM = 3000
QUIET_START = 1000
DRAIN_FRAMES = 12
# Polls start the best-effort T-CONTs' estimators
POLL = 64 | 8 << 16


@pyuvm.test()
class ForecastCongestion(CqBaseTest):
    """Every forecast channel of port 0 is bound to a T-CONT with an assured figure. Eight
    saturated best-effort T-CONTs with the weights of BE_WEIGHTS take the rest of each frame.
    Every 32 frames all links forecast more than the frame holds for one frame, and a quiet
    window a few frames later shortens a frame so that the layout defers bursts. The forecast
    backlogs carry what did not fit into the next frames, every forecast T-CONT's ONU queue is
    empty again before the next spike, the guarantees and the averaging window hold, and the
    best-effort shares stay within 2% of their weights over 256 DBA cycles.

    Design-review row C2.
    """

    SEED = 431
    WATCHDOG_CYCLES = (FRAMES + 80) * PERIOD

    async def body(self):
        params = self.params
        channels = params.fc_channels
        bench = ForecastBench(self)
        forecast = [forecast_spec(number, 0x200 + number, number % params.onus, channel=number,
                                  assured=250, maximum=8000) for number in range(channels)]
        besteffort = [TcontSpec(channels + number, 0x280 + number,
                                (channels + number) % params.onus, maximum=30000, weight=weight,
                                source=CbrSource(20000))
                      for number, weight in enumerate(BE_WEIGHTS)]
        await self.configure_port(0)
        await self.regs.write_port(0, regs.POLL, POLL)
        await self.provision(0, forecast + besteffort)
        await self.regs.commit(1)
        await self.enable(0)
        grants = grants_by_frame(self, 0)
        scheduler = bench.scheduler(0)
        links = [bench.link(0, spec, 2 + number % 20, LINK_UNITS * (1 if params.variant else 4))
                 for number, spec in enumerate(forecast)]
        bench.checking = False
        self.start_syncs({0: PERIOD}, {})
        await self.frames(0, 3)
        await bench.program(0)
        first = bench.counter(0) + 2
        await self.frames(0, WARMUP)

        empty_checks = 0
        spikes = []
        for frame in range(FRAMES):
            await self.frames(0, 1)
            counter = bench.counter(0)
            if frame % SPIKE_EVERY == 0:
                # One frame of every link above the frame, sent ahead of the regular records
                target = counter + SPIKE_LEAD
                nbytes = SPIKE_UNITS * (1 if params.variant else 4)
                for link in links:
                    scheduler.send(link, (target - scheduler.epoch) % 65536, self.ticker.cycle + 1,
                                   nbytes=nbytes)
                spikes.append(target)
                await self.regs.write_port(0, regs.QUIET_FRAME, (target + 3) % 65536)
                length = params.frame - QUIET_ROOM
                await self.regs.write_port(0, regs.QUIET_WINDOW, QUIET_START | length << 16)
            if frame % SPIKE_EVERY == SPIKE_EVERY - 1:
                empty_checks += self.check_queues(links, counter)
        await bench.stop([0])
        await self.frames(0, DRAIN_FRAMES)
        empty_checks += self.check_queues(links, bench.counter(0))
        last = bench.counter(0) - 2

        # Backlogs empty and every forecast T-CONT's queue drained
        states = await read_states(self, 0, [spec.index for spec in forecast])
        for spec in forecast:
            state = states[spec.index]
            self.scoreboard.check(state.backlog == 0,
                                  f"T-CONT {spec.index}: backlog {state.backlog} after the drain")
        deferred = await self.regs.read_counter(0, regs.DEFERRED_BURSTS)
        values = await read_fc_counters(self, 0)
        self.scoreboard.check(deferred > 0, "stimulus: no burst deferred")
        self.logger.info(f"{len(spikes)} spikes, {deferred} bursts deferred, {empty_checks} empty "
                         f"queues checked, forecast counters {values}")
        await self.check_counters(0)

        # Best-effort shares against their weights
        frames = [frame for frame in range(first, last) if frame in grants]
        frames = frames[-FRAMES:]
        self.scoreboard.check(len(frames) == FRAMES, f"only {len(frames)} lists to measure")
        totals = {spec.index: sum(grants[frame].get(spec.alloc_id, 0) for frame in frames)
                  for spec in besteffort}
        weights = {spec.index: spec.entry.weight for spec in besteffort}
        errors = share_errors(totals, weights)
        self.logger.info("best-effort share errors over "
                         f"{len(frames)} DBA cycles: " + ", ".join(
                             f"T-CONT {index} weight {weights[index]} {100 * error:+.2f}%"
                             for index, error in errors.items()))
        worst = max(abs(error) for error in errors.values())
        self.scoreboard.check(worst <= SHARE_TARGET,
                              f"best-effort share error {100 * worst:.2f}%, limit "
                              f"{100 * SHARE_TARGET:.0f}%")

    def check_queues(self, links, counter):
        """Every forecast T-CONT's ONU queue is empty once the spike has drained."""
        population = self.env.deframer.population(0)
        for link in links:
            queue = population.tconts[link.alloc_id].queue
            self.scoreboard.check(queue == 0, f"frame {counter}: channel {link.channel} ONU queue "
                                              f"holds {queue} units before the next spike")
        return len(links)
