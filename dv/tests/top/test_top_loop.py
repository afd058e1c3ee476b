"""PI demand loop in closed loop with ONU traffic."""

import numpy as np
import pyuvm

import pi_loop
from cqenv import CqBaseTest
from cqmodel import regs

from top.loopcommon import (PROBE_ALLOC_ID, PROBE_ASSURED, PROBE_MAXIMUM, QUEUE_CYCLES,
                            RECOMMENDED_GAINS, RECOMMENDED_SETPOINTS, SETTLE_BAND, GrantLog,
                            run_levels, set_rate, step_analysis, step_loop, step_population)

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
    MAXIMUM = PROBE_MAXIMUM
    ASSURED = PROBE_ASSURED
    POLL = None

    def offer(self, population, rate):
        set_rate(population, PROBE_ALLOC_ID, rate, QUEUE_CYCLES, self.MAXIMUM)

    def loop(self):
        return step_loop(RECOMMENDED_SETPOINTS, RECOMMENDED_GAINS, maximum=self.MAXIMUM,
                         lo=self.ASSURED)

    async def body(self):
        params = self.params
        specs = step_population(self.MAXIMUM, self.ASSURED)
        grants = GrantLog(0, params.ploamu)
        self.scoreboard.list_hooks.append(grants.on_list)
        await self.configure_port(0, gaps=GAPS, setpoints=RECOMMENDED_SETPOINTS,
                                  gains=RECOMMENDED_GAINS)
        if self.POLL is not None:
            await self.regs.write_port(0, regs.POLL, self.POLL)
        await self.provision(0, specs, onu_profiles={onu: onu % 4 for onu in range(8)})
        await self.regs.commit(1)
        await self.enable(0)
        population = self.env.deframer.population(0)
        self.offer(population, self.LEVELS[0][0])
        self.start_syncs({0: PERIOD}, {})
        await self.frames(0, self.WARM)

        # Change the offered load ahead of the syncs that start each level
        def offer(rate):
            self.offer(population, rate)
            self.logger.info(f"probe offered {rate} units per frame from frame "
                             f"{self.model.ports[0].frame_counter}")
            return rate

        frames, offered = await run_levels(self, self.LEVELS, PERIOD, grants, offer)

        # Compare with the loop model
        measured = grants.series(PROBE_ALLOC_ID, frames)
        step = len(offered) - self.LEVELS[-1][1]
        self.check_response(measured, offered, step)

        # The grant never passes the maximum, and sits on it while pinned
        largest = max(grants.grant(frame, PROBE_ALLOC_ID) for frame in grants.grants)
        self.scoreboard.check(largest <= self.MAXIMUM,
                              f"probe granted {largest} units, maximum {self.MAXIMUM}")
        if self.PINNED:
            pinned = measured[step - self.PINNED:step]
            self.scoreboard.check(all(grant == self.MAXIMUM for grant in pinned),
                                  f"probe not pinned at its maximum for the {self.PINNED} "
                                  f"cycles before the step: {sorted(set(pinned))[:6]}")

    def check_response(self, measured, offered, step):
        """Follow the floating-point loop and settle within the target."""
        lines, problems, settle, float_settle = step_analysis(self.loop(), measured, offered, step)
        for line in lines:
            self.logger.info(line)
        self.logger.info(f"measured settling {settle} DBA cycles, floating-point loop "
                         f"{float_settle}, ONU queue {QUEUE_CYCLES} DBA cycles at the maximum")
        self.scoreboard.check(not problems, "probe response: " + "; ".join(problems[:4]))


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

    # Warm up for 60 DBA cycles, because the first probe's epoch also carries the arrivals queued
    # before the first grant and snaps about 5% above the settled grant, which the plain PI takes
    # some 35 DBA cycles to bring within half the band of the floating-point loop
    WARM = 60


@pyuvm.test()
class PiStepDownFromMaximum(StepBase):
    """The probe is offered 150% of its maximum for 110 DBA cycles, sits on the maximum clamp for
    the last 100, then its load drops to 20% and the grant settles within 5% in 16 DBA cycles,
    following the floating-point loop."""

    SEED = 132
    WATCHDOG_CYCLES = 600000
    LEVELS = ((2000, 4), (15000, 110), (2000, 30))
    PINNED = 100


@pyuvm.test()
class PiLowRate(StepBase):
    """A probe with lo 0 and a maximum of 1,000 steps from 200 to 30 units per frame and settles
    one idle allowance above the idle setpoint's share, with no limit cycle between fully used and
    idle readings. The port polls with 8 units every 4 frames, which starts the probe from its
    initial demand of 0."""

    SEED = 135
    WATCHDOG_CYCLES = 300000
    LEVELS = ((200, 4), (30, 40))
    MAXIMUM = 1000
    ASSURED = 0
    POLL = 8 | 4 << 16
    STEADY = 20

    def check_response(self, measured, offered, step):
        """Settle into the band around the final grant and stay there, as the loop models do."""
        loop = self.loop()
        final = pi_loop.settled_grant(loop, offered[-1])
        band = SETTLE_BAND * final
        exact = pi_loop.run(loop, offered, exact=True)
        floating = pi_loop.run(loop, offered, exact=False)
        self.logger.info(f"final grant {final:.1f}, band {band:.2f}")
        self.logger.info("cycle  offered  measured  bit-exact  floating")
        for cycle, row in enumerate(zip(offered, measured, exact, floating)):
            self.logger.info(f"{cycle - step:5d} {row[0]:8d} {row[1]:9d} {row[2]:10.0f} "
                             f"{row[3]:9.1f}")
        settle = pi_loop.settling_cycles(np.array(measured[step:], dtype=float), final)
        self.logger.info(f"measured settling {settle} DBA cycles, bit-exact loop "
                         f"{pi_loop.settling_cycles(exact[step:], final)}, floating-point loop "
                         f"{pi_loop.settling_cycles(floating[step:], final)}")
        steady = measured[-self.STEADY:]
        self.scoreboard.check(all(abs(grant - final) <= band for grant in steady),
                              f"probe grants of the last {self.STEADY} cycles {steady} leave the "
                              f"band {final:.1f} +- {band:.2f}")
        self.scoreboard.check(min(measured[step:]) > 0,
                              f"probe granted nothing after the step: {measured[step:]}")
