"""The PI estimator of a T-CONT through a doze of its ONU."""

import numpy as np
import pyuvm

import pi_loop
from cqenv import CqBaseTest, TcontSpec
from cqmodel import regs
from cqmodel.arith import figures

from top.loopcommon import (PROBE_ALLOC_ID, PROBE_INDEX, PROBE_MAXIMUM, QUEUE_CYCLES,
                            RECOMMENDED_GAINS, RECOMMENDED_SETPOINTS, SETTLE_BAND, SETTLE_TARGET,
                            GrantLog, set_rate, step_loop, step_population)
from top.powerwatch import write_mode

PERIOD = 2500
GAPS = (32, 48, 64, 64)
MODE_OFFSET = 1500
WARM = 40
DOZE_CYCLES = 50
AFTER = 24

# The ONU's management T-CONT, probed while it dozes and never carrying data
MANAGEMENT_INDEX = 7
MANAGEMENT_ALLOC_ID = 0x1F0


class DozeBase(CqBaseTest):
    """The loop T-CONT (index 0, on ONU 0, not status-reporting) runs at BEFORE units per frame
    until it has settled, its ONU then dozes for DOZE_CYCLES DBA cycles of one frame with no
    traffic, and is written awake with the load AFTER_LOAD. Its state table entry is read
    through the doze and compared with the model, and its demand and integral stay inside their
    clamps and keep the values the first computation in doze left."""

    BEFORE = 6000
    AFTER_LOAD = 6000

    async def body(self):
        port = 0
        params = self.params
        specs = step_population()
        management = TcontSpec(MANAGEMENT_INDEX, MANAGEMENT_ALLOC_ID, 0, maximum=100, weight=1)
        management.entry.probe = 1
        specs.append(management)
        grants = GrantLog(port, params.ploamu)
        self.scoreboard.list_hooks.append(grants.on_list)
        await self.configure_port(port, gaps=GAPS, setpoints=RECOMMENDED_SETPOINTS,
                                  gains=RECOMMENDED_GAINS)
        await self.regs.write_power(port, 32, 1, 3)
        await self.provision(port, specs, onu_profiles={onu: onu % 4 for onu in range(8)})
        await self.regs.commit(1)
        await self.enable(port)
        population = self.env.deframer.population(port)
        set_rate(population, PROBE_ALLOC_ID, self.BEFORE, QUEUE_CYCLES, PROBE_MAXIMUM)
        self.start_syncs({port: PERIOD}, {})
        await self.frames(port, WARM)

        # Doze with an empty queue and no traffic
        await self.wait_sync(port, MODE_OFFSET)
        traffic = population.tconts[PROBE_ALLOC_ID]
        traffic.source.rate = 0
        traffic.sdus.sdus.clear()
        traffic.sdus.units = 0
        await write_mode(self, port, 0, regs.MODE_DOZE)
        entry = (self.model.ports[port].frame_counter + 1) & 0xFFFF
        await self.frames(port, 3)
        held = await self.read_state(port)
        low, high = self.clamps(port)
        for _ in range(DOZE_CYCLES // 5):
            await self.frames(port, 5)
            state = await self.read_state(port)
            self.scoreboard.check((state.demand, state.integral) == (held.demand, held.integral),
                                  f"demand and integral {state.demand}, {state.integral} in doze, "
                                  f"{held.demand}, {held.integral} at its start")
        dozed = [grants.grant(frame, PROBE_ALLOC_ID) for frame in range(entry, entry + DOZE_CYCLES)
                 if frame in grants.grants]
        self.scoreboard.check(dozed and not any(dozed),
                              f"the dozing T-CONT was granted {sorted(set(dozed))}")
        while self.model.ports[port].frame_counter < entry + DOZE_CYCLES - 1:
            await self.frames(port, 1)

        # Awake, with the load back from the frame of the first awake list, so that nothing
        # waits in the queue that a low-power list could not grant
        await self.wait_sync(port, MODE_OFFSET)
        await write_mode(self, port, 0, regs.MODE_AWAKE)
        wake = (self.model.ports[port].frame_counter + 1) & 0xFFFF
        await self.wait_sync(port, 100)
        set_rate(population, PROBE_ALLOC_ID, self.AFTER_LOAD, QUEUE_CYCLES, PROBE_MAXIMUM)

        # The first two openings awake hold, the third updates
        for opening in range(2):
            if opening:
                await self.wait_sync(port, 100)
            state = await self.read_state(port)
            self.logger.info(f"held demand {held.demand}, integral {held.integral}; at awake "
                             f"opening {opening} {state.demand}, {state.integral}")
            self.scoreboard.check((state.demand, state.integral) == (held.demand, held.integral),
                                  f"demand and integral moved at held opening {opening}")
        while not grants.has(range(wake, wake + AFTER)):
            await self.ticker.wait(256)
        for _ in range(3):
            state = await self.read_state(port)
        measured = grants.series(PROBE_ALLOC_ID, range(wake, wake + AFTER))
        self.logger.info(f"grants from the first awake list {wake}: {measured}")
        self.check_after(measured)
        await self.check_counters(port)

    def clamps(self, port):
        sla = self.model.ports[port].active[PROBE_INDEX]
        _, _, low, high = figures(sla, self.model.ports[port].counters["ASSURED_SCALE"])
        return low, high

    async def read_state(self, port):
        await self.settle(port)
        state = await self.regs.read_state(port, PROBE_INDEX)
        low, high = self.clamps(port)
        self.scoreboard.check(low <= state.demand <= high
                              and low << 8 <= state.integral <= high << 8,
                              f"demand {state.demand} or integral {state.integral} outside "
                              f"[{low}, {high}]")
        return state

    def loop(self):
        return step_loop(RECOMMENDED_SETPOINTS, RECOMMENDED_GAINS)


@pyuvm.test()
class DozeHoldsTheEstimate(DozeBase):
    """A T-CONT at 60% of its maximum dozes for 50 DBA cycles and returns to the same load: the
    grant is within 5% of the settled grant of that load in every DBA cycle from the wake, the
    first update after the hold included."""

    SEED = 1321
    WATCHDOG_CYCLES = (WARM + DOZE_CYCLES + AFTER + 30) * PERIOD

    def check_after(self, measured):
        final = pi_loop.settled_grant(self.loop(), self.AFTER_LOAD)
        band = SETTLE_BAND * final
        outside = [(cycle, grant) for cycle, grant in enumerate(measured)
                   if abs(grant - final) > band]
        self.logger.info(f"settled grant of {self.AFTER_LOAD} units {final:.1f}, band {band:.1f}")
        self.scoreboard.check(not outside, f"grants outside {final:.1f} +- {band:.1f} after the "
                                           f"wake (cycle, grant): {outside[:6]}")


@pyuvm.test()
class DozeThenStep(DozeBase):
    """A T-CONT settled at 20% of its maximum dozes for 50 DBA cycles and is offered 80% when it
    is written awake: after the two held openings the loop probes and settles within 5% of the
    final grant in 16 DBA cycles from the wake."""

    SEED = 1322
    BEFORE = 2000
    AFTER_LOAD = 8000
    WATCHDOG_CYCLES = (WARM + DOZE_CYCLES + AFTER + 30) * PERIOD

    def check_after(self, measured):
        final = pi_loop.settled_grant(self.loop(), self.AFTER_LOAD)
        settle = pi_loop.settling_cycles(np.array(measured, dtype=float), final)
        self.logger.info(f"settled within {SETTLE_BAND:.0%} of {final:.1f} after {settle} DBA "
                         f"cycles from the wake, target {SETTLE_TARGET}, ONU queue "
                         f"{QUEUE_CYCLES} DBA cycles at the maximum")
        self.scoreboard.check(settle <= SETTLE_TARGET and settle < len(measured),
                              f"settled after {settle} DBA cycles from the wake, target "
                              f"{SETTLE_TARGET}: {measured}")
