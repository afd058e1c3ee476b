"""Lost bursts and header errors against the T-CONT state."""

import pyuvm

from cqenv import CqBaseTest, TcontSpec, CbrSource
from cqmodel import regs

from top.topcommon import check_states, random_population, standard_port

PERIOD = 4000


class LostBurstBase(CqBaseTest):
    CYCLE_LOG2 = 0
    WATCHDOG_CYCLES = 150000

    async def body(self):
        params = self.params
        specs = random_population(self.rng, params, min(24, params.tconts - 8), onus=6, load=0.4)

        # ONU 7 holds four T-CONTs, so a loss can cut off later allocations of its burst
        base = len(specs)
        for number in range(4):
            specs.append(TcontSpec(base + number, 0x40 + number, 7, assured=300 + 50 * number,
                                   maximum=2000, source=CbrSource(500)))
        await standard_port(self, 0, specs, cycle_log2=self.CYCLE_LOG2)
        self.start_syncs({0: PERIOD}, {})
        await self.frames(0, 3)
        await self.settle(0)
        indices = [spec.index for spec in specs[base:]]
        for index in indices:
            await self.regs.read_state(0, index)

        # Lose the burst at its second allocation, mid-frame, then a header error
        frame = self.model.ports[0].frame_counter
        self.env.deframer.lose_burst(0, frame, 7, allocation=1, before=1)
        self.env.deframer.header_error(0, frame + 2, specs[0].alloc_id)
        self.logger.info(f"burst of ONU 7 lost in frame {frame}")
        for _ in range(3 * (1 << self.CYCLE_LOG2)):
            await self.frames(0, 1)
            await self.settle(0)
            for index in indices:
                await self.regs.read_state(0, index)
        counters = self.model.ports[0].counters
        self.scoreboard.check(counters["LOST_BURSTS"] >= 3 and counters["HEADER_ERRORS"] >= 1,
                              f"stimulus missed: {counters['LOST_BURSTS']} lost descriptors, "
                              f"{counters['HEADER_ERRORS']} header errors")
        await self.regs.read_counter(0, regs.LOST_BURSTS)
        await self.regs.read_counter(0, regs.HEADER_ERRORS)
        await self.check_counters(0)
        self.logger.info("lost burst state matches the model")


@pyuvm.test()
class LostBurstOneFrameCycle(LostBurstBase):
    """Lost burst mid-frame cutting off later allocations, one-frame DBA cycle.

    Design-review row 8.
    """

    SEED = 61
    CYCLE_LOG2 = 0


@pyuvm.test()
class LostBurstTwoFrameCycle(LostBurstBase):
    """Lost burst mid-frame cutting off later allocations, two-frame DBA cycle.

    Design-review row 8.
    """

    SEED = 62
    CYCLE_LOG2 = 1


@pyuvm.test()
class DescriptorFlood(CqBaseTest):
    """Descriptors on consecutive cycles, above the stated rate, in an unmapped burst. The
    specification does not say whether the 8-entry queue fills at that rate, so either no
    descriptor is dropped, or the drops show in the sticky bit, the interrupt and the counter.
    Mapped allocations and every other counter stay exact."""

    SEED = 63
    WATCHDOG_CYCLES = 100000
    FLOOD = 40

    async def body(self):
        params = self.params
        specs = random_population(self.rng, params, min(12, params.tconts), onus=4, load=0.3)
        await standard_port(self, 0, specs, cycle_log2=0)
        self.start_syncs({0: PERIOD}, {})
        await self.frames(0, 2)
        await self.regs.read(regs.OVERFLOW_STICKY)

        # Flood an unmapped alloc-ID between two frames' traffic
        sync = await self.wait_sync(0, 20)
        self.env.deframer.flood(0, 0x7F, self.FLOOD, sync + 30)
        await self.ticker.until(sync + 30 + self.FLOOD + 20)
        drops = await self.regs.read_counter(0, regs.FIFO_OVERFLOWS, check=False)
        self.logger.info(f"{drops} of {self.FLOOD} flooded descriptors dropped")
        if drops:
            self.scoreboard.check(drops <= self.FLOOD - 8,
                                  f"{drops} descriptors dropped from a flood of {self.FLOOD}")
            self.scoreboard.model.overflow(0)
        await self.regs.read(regs.OVERFLOW_STICKY)
        await self.regs.read(regs.IRQ_STATUS)
        await self.regs.write(regs.OVERFLOW_STICKY, 1)
        await self.regs.read(regs.OVERFLOW_STICKY)
        await self.frames(0, 3)
        await check_states(self, 0, range(len(specs)))
        await self.check_counters(0)
        self.logger.info("traffic after the flood matches the model")
