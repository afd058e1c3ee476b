"""Observation saturation from oversized allocations."""

import pyuvm

from cqenv import CbrSource, CqBaseTest, TcontSpec
from cqmodel import regs

from top.topcommon import check_states, standard_port

PERIOD = 4000


@pyuvm.test()
class ObservationSaturation(CqBaseTest):
    """Allocations above 65,535 units saturate per allocation, and an eight-frame DBA cycle of them
    saturates the 20-bit observation entries before the PI update reads them."""

    SEED = 121
    WATCHDOG_CYCLES = 150000

    async def body(self):
        params = self.params
        specs = [
            TcontSpec(0, 0x51, 0, assured=300, maximum=60000, source=CbrSource(300)),
            TcontSpec(1, 0x52, 1, assured=200, maximum=60000, source=CbrSource(200)),
            TcontSpec(2, 0x53, 2, assured=100, maximum=500, source=CbrSource(100)),
        ]
        await standard_port(self, 0, specs, cycle_log2=3)
        self.start_syncs({0: PERIOD}, {})
        await self.frames(0, 1)

        # Extra allocations of the mapped alloc-IDs every frame. Three of 0x51 saturate at 65,535
        # units each, so eight frames of them pass the 20-bit entry.
        for _ in range(18):
            frame = self.model.ports[0].frame_counter
            for _ in range(3):
                self.env.deframer.unmapped_allocation(0, frame, 0x51, 120000)
            self.env.deframer.unmapped_allocation(0, frame, 0x52, 90000)
            await self.frames(0, 1)
            if frame % 8 == 1:
                await check_states(self, 0, range(3))
        await self.check_counters(0)
        self.logger.info("saturated observations match the model")


@pyuvm.test()
class EnableAfterIdle(CqBaseTest):
    """A port that runs disabled for more than 31 frames with traffic: the first swap leaves the
    closed bank unread, later swaps are skipped and the open bank's frame count saturates, then
    the port is enabled and its estimates follow the stale and the saturated banks."""

    SEED = 122
    WATCHDOG_CYCLES = 200000
    IDLE_FRAMES = 34

    async def body(self):
        params = self.params
        specs = [
            TcontSpec(0, 0x61, 0, assured=400, maximum=5000, source=CbrSource(4000)),
            TcontSpec(1, 0x62, 1, assured=100, maximum=3000, source=CbrSource(1500)),
        ]
        await self.configure_port(0, cycle_log2=0)
        await self.provision(0, specs)
        await self.regs.commit(1)
        self.start_syncs({0: 2500}, {})

        # Traffic of a disabled port, one burst per frame
        for _ in range(self.IDLE_FRAMES):
            sync = await self.wait_sync(0, 100)
            self.env.deframer.send_burst(0, [(0x61, 3000), (0x62, 2500)], sync + 150)
        await self.regs.read_counter(0, regs.FRAME_NUMBER)
        await self.enable(0)
        self.logger.info(f"port enabled after {self.IDLE_FRAMES} idle frames")
        for _ in range(4):
            await self.frames(0, 1)
            await check_states(self, 0, range(2))
        await self.check_counters(0)
        self.logger.info("estimates after the idle frames match the model")
