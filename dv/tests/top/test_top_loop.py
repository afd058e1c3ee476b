"""PI demand loop in closed loop with ONU traffic."""

import pyuvm

from cqenv import CqBaseTest

from top.loopcommon import (PROBE_ALLOC_ID, PROBE_MAXIMUM, QUEUE_CYCLES, RECOMMENDED_GAINS,
                            RECOMMENDED_SETPOINTS, GrantLog, set_rate, step_analysis, step_loop,
                            step_population)

PERIOD = 2500
GAPS = (32, 48, 64, 64)


class StepBase(CqBaseTest):
    """One-frame DBA cycles; the probe's offered load follows LEVELS after WARM cycles at the first.

    The probe's ONU keeps its backlog in a queue of QUEUE_CYCLES DBA cycles at
    the maximum, the plant of the floating-point loop model, which is driven by
    the same offered load and predicts every DBA cycle.
    """

    LEVELS = ()
    WARM = 40
    PINNED = 0

    def offer(self, population, rate):
        set_rate(population, PROBE_ALLOC_ID, rate, QUEUE_CYCLES, PROBE_MAXIMUM)

    async def body(self):
        params = self.params
        specs = step_population()
        grants = GrantLog(0, params.ploamu)
        self.scoreboard.list_hooks.append(grants.on_list)
        await self.configure_port(0, gaps=GAPS, setpoints=RECOMMENDED_SETPOINTS,
                                  gains=RECOMMENDED_GAINS)
        await self.provision(0, specs, onu_profiles={onu: onu % 4 for onu in range(8)})
        await self.regs.commit(1)
        await self.enable(0)
        population = self.env.deframer.population(0)
        self.offer(population, self.LEVELS[0][0])
        self.start_syncs({0: PERIOD}, {})
        await self.frames(0, self.WARM)

        # Change the offered load ahead of the syncs that start each level
        first = None
        offered = []
        for rate, cycles in self.LEVELS:
            sync = self.env.sync.upcoming(0)
            await self.ticker.until(sync - 100)
            if first is None:
                first = self.model.ports[0].frame_counter
            self.offer(population, rate)
            offered += [rate] * cycles
            self.logger.info(f"probe offered {rate} units per frame from frame "
                             f"{self.model.ports[0].frame_counter}")
            await self.ticker.until(sync + (cycles - 1) * PERIOD + 10)
        frames = list(range(first, first + len(offered)))
        while not grants.has(frames):
            await self.ticker.wait(64)

        # Compare with the floating-point loop
        measured = grants.series(PROBE_ALLOC_ID, frames)
        step = len(offered) - self.LEVELS[-1][1]
        lines, problems, settle, float_settle = step_analysis(
            step_loop(RECOMMENDED_SETPOINTS, RECOMMENDED_GAINS), measured, offered, step)
        for line in lines:
            self.logger.info(line)
        self.logger.info(f"measured settling {settle} DBA cycles, floating-point loop "
                         f"{float_settle}, ONU queue {QUEUE_CYCLES} DBA cycles at the maximum")
        self.scoreboard.check(not problems, "probe response: " + "; ".join(problems[:4]))

        # The grant never passes the maximum, and sits on it while pinned
        largest = max(grants.grant(frame, PROBE_ALLOC_ID) for frame in grants.grants)
        self.scoreboard.check(largest <= PROBE_MAXIMUM,
                              f"probe granted {largest} units, maximum {PROBE_MAXIMUM}")
        if self.PINNED:
            pinned = measured[step - self.PINNED:step]
            self.scoreboard.check(all(grant == PROBE_MAXIMUM for grant in pinned),
                                  f"probe not pinned at its maximum for the {self.PINNED} "
                                  f"cycles before the step: {sorted(set(pinned))[:6]}")


@pyuvm.test()
class PiStepUp(StepBase):
    """The probe's load steps from 20% to 80% of its maximum and the grant settles within 5% in
    16 DBA cycles, following the floating-point loop."""

    SEED = 131
    WATCHDOG_CYCLES = 300000
    LEVELS = ((2000, 4), (8000, 30))


@pyuvm.test()
class PiStepDown(StepBase):
    """The probe's load steps from 80% to 20% of its maximum and the grant settles within 5% in
    16 DBA cycles, following the floating-point loop."""

    SEED = 134
    WATCHDOG_CYCLES = 300000
    LEVELS = ((8000, 4), (2000, 30))


@pyuvm.test()
class PiStepDownFromMaximum(StepBase):
    """The probe is offered 150% of its maximum for 110 DBA cycles, sits on the maximum clamp for
    the last 100, then its load drops to 20% and the grant settles within 5% in 16 DBA cycles,
    following the floating-point loop."""

    SEED = 132
    WATCHDOG_CYCLES = 600000
    LEVELS = ((2000, 4), (15000, 110), (2000, 30))
    PINNED = 100
