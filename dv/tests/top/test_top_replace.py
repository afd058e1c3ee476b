"""Replaced requests from a shortened frame interval."""

import pyuvm

from cqenv import CqBaseTest
from cqenv.env import longest_computation
from cqmodel import regs

from top.topcommon import random_population, standard_port


def close_step(params):
    """Clock cycles between the close syncs, so that all three fall inside the shortest computation,
    which visits each T-CONT of the port at least once."""
    return params.tconts // 3


def sync_period(params):
    """Two of the longest computations fit between the third close sync and the next one, with 940
    clock cycles to spare."""
    return 2 * close_step(params) + 2 * longest_computation(params) + 940


@pyuvm.test()
class ShortenedInterval(CqBaseTest):
    """Syncs closer than the computation time: missed lists, a replaced request that inherits the
    DBA-cycle and commit flags of the one it replaces.

    Design-review row 9.
    """

    SEED = 91

    @property
    def WATCHDOG_CYCLES(self):
        return 17 * sync_period(self.params)

    async def body(self):
        params = self.params
        count = min(12, params.tconts)
        specs = random_population(self.rng, params, count, onus=4, load=0.3)
        await standard_port(self, 0, specs, cycle_log2=1)
        self.env.framer.set_ready(0, "high")
        self.env.deframer.start_delay[0] = 1000
        self.start_syncs({0: sync_period(params)}, {})
        await self.frames(0, 3)

        # Arm a commit that the boundary request would take
        for spec in specs[:4]:
            spec.entry.assured += 100
            await self.regs.shadow_write(0, spec.index, spec.entry)
        await self.regs.commit(1)
        while (self.model.ports[0].frame_counter + 2) % 2:
            await self.frames(0, 1)

        # Three syncs inside one computation time: n, n+1 (boundary request waits), n+2 replaces it
        step = close_step(params)
        self.scoreboard.check(2 * step < self.model.latency_min,
                              f"stimulus: close syncs {step} clock cycles apart do not fall inside "
                              f"the shortest computation of {self.model.latency_min}")
        sync = await self.wait_sync(0, 0)
        self.env.sync.sync_at(0, sync + step)
        self.env.sync.sync_at(0, sync + 2 * step)
        self.logger.info(f"syncs at {sync}, {sync + step}, {sync + 2 * step}")
        await self.frames(0, 5)
        await self.regs.read_counter(0, regs.MISSES)
        await self.regs.read_counter(0, regs.OVERRUNS)
        await self.regs.read_counter(0, regs.ASSURED_SCALE)
        await self.regs.read(regs.IRQ_STATUS)
        self.scoreboard.check(self.model.ports[0].counters["MISSES"] >= 3,
                              "stimulus did not produce the replaced request")
        self.logger.info("replaced request matches the model")


@pyuvm.test()
class OverrunAndInterrupts(CqBaseTest):
    """A framer that holds ready low across a sync: the next list is skipped and counted as an
    overrun; interrupt status, enable and the interrupt line follow the events."""

    SEED = 92

    @property
    def WATCHDOG_CYCLES(self):
        return 11 * sync_period(self.params)

    async def body(self):
        params = self.params
        specs = random_population(self.rng, params, min(16, params.tconts), onus=4, load=0.3)
        await standard_port(self, 0, specs, cycle_log2=0)
        await self.regs.write(regs.IRQ_ENABLE, 0x3F)
        period = sync_period(params)
        self.start_syncs({0: period}, {})
        await self.frames(0, 3)
        await self.check_irq()
        await self.regs.write(regs.IRQ_STATUS, 0x3F)
        await self.check_irq()

        # Hold ready low over the next sync
        sync = await self.wait_sync(0, -100)
        self.env.framer.set_ready(0, "low")
        await self.ticker.until(sync + period + 200)
        self.env.framer.set_ready(0, "random")
        await self.frames(0, 3)
        await self.settle(0)
        await self.regs.read_counter(0, regs.OVERRUNS)
        await self.check_irq()
        self.scoreboard.check(self.model.ports[0].counters["OVERRUNS"] >= 1, "stimulus made no overrun")
        await self.regs.write(regs.IRQ_ENABLE, 0x01)
        await self.check_irq()
        await self.regs.write(regs.IRQ_STATUS, 0x02)
        await self.check_irq()
        await self.check_counters(0)
        self.logger.info("overrun and interrupts match the model")
