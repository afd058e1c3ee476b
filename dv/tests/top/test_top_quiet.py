"""Quiet windows inside a frame, straddling into the next, and armed around the sync."""

import pyuvm

from cqenv import CqBaseTest
from cqmodel import regs

from top.topcommon import random_population, standard_port

PERIOD = 4000


@pyuvm.test()
class QuietWindows(CqBaseTest):
    """Windows inside a frame and straddling into the next; armed well before, just before, in and
    after the sync of the port; a cycle length change right after a sync.

    Design-review row 5.
    """

    SEED = 51
    WATCHDOG_CYCLES = 200000

    async def body(self):
        params = self.params
        frame_units = params.frame
        count = min(40, params.tconts)
        specs = random_population(self.rng, params, count, onus=min(12, params.onus), load=0.6)
        await standard_port(self, 0, specs, cycle_log2=1, gaps=(30, 60, 90, 120),
                            profiles={onu: onu % 4 for onu in range(12)}, ploam=(2,))
        self.start_syncs({0: PERIOD}, {})
        await self.frames(0, 2)

        # Window inside a frame, armed a frame ahead
        await self.arm(self.counter() + 2, frame_units // 4, frame_units // 5)
        await self.frames(0, 3)
        await self.regs.read_port(0, regs.QUIET_STATUS)

        # Window straddling into the next frame
        await self.arm(self.counter() + 2, frame_units - frame_units // 10, frame_units // 4)
        await self.frames(0, 4)

        # Window armed just before the sync that queues its frame
        sync = await self.wait_sync(0, -60)
        await self.regs.write_port(0, regs.QUIET_FRAME, self.counter() + 1)
        await self.ticker.until(sync - 25)
        await self.regs.write_port(0, regs.QUIET_WINDOW, (frame_units // 3) << 16 | 1000)
        await self.frames(0, 3)
        await self.regs.read_port(0, regs.QUIET_STATUS)

        # Window armed one cycle before the sync that queues its frame
        await self.wait_sync(0, 100)
        await self.regs.write_port(0, regs.QUIET_FRAME, self.counter() + 1)
        await self.ticker.wait(PERIOD // 3)
        state = self.sync_on_write(0, regs.port_register(0, regs.QUIET_WINDOW), delay=1)
        await self.regs.write_port(0, regs.QUIET_WINDOW, (frame_units // 2) << 16 | 3000)
        self.logger.info(f"window armed at cycle {state.get('cycle')}, sync at {state.get('sync')}")
        await self.frames(0, 3)
        await self.regs.read_port(0, regs.QUIET_STATUS)

        # Window armed in the clock cycle of that sync is late
        await self.wait_sync(0, 100)
        await self.regs.write_port(0, regs.QUIET_FRAME, self.counter() + 1)
        await self.ticker.wait(PERIOD // 3)
        state = self.sync_on_write(0, regs.port_register(0, regs.QUIET_WINDOW))
        await self.regs.write_port(0, regs.QUIET_WINDOW, 2000 << 16 | 500)
        self.logger.info(f"window armed in the sync cycle {state.get('cycle')}")
        await self.regs.read_port(0, regs.QUIET_STATUS)
        await self.regs.read(regs.IRQ_STATUS)
        await self.regs.write(regs.IRQ_STATUS, 0x20)
        await self.regs.read(regs.IRQ_STATUS)
        await self.frames(0, 2)

        # Window armed after the sync of its frame is late too
        await self.wait_sync(0, 50)
        await self.arm(self.counter(), 100, 3000)
        await self.frames(0, 2)
        await self.regs.read_port(0, regs.QUIET_STATUS)

        # Cycle length changed right after a sync, straddling window armed right before
        await self.arm(self.counter() + 1, frame_units - 500, 4000)
        await self.wait_sync(0, 1)
        await self.regs.write_port(0, regs.PORT_CTRL, 1 | 2 << 4)
        await self.frames(0, 6)
        await self.check_counters(0)
        self.logger.info("quiet windows match the model")

    def counter(self):
        return self.model.ports[0].frame_counter

    async def arm(self, frame, start, length):
        await self.regs.write_port(0, regs.QUIET_FRAME, frame & 0xFFFF)
        await self.regs.write_port(0, regs.QUIET_WINDOW, length << 16 | start)
        self.logger.info(f"window armed for frame {frame}: start {start}, length {length}")
