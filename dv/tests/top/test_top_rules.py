"""Directed cases of the guaranteed pass and the layout."""

import pyuvm

from cqenv import CbrSource, CqBaseTest, TcontSpec
from cqmodel import regs

from top.topcommon import check_states, standard_port

PERIOD = 4000


@pyuvm.test()
class StartPointer(CqBaseTest):
    """The start pointer moves to the first refused T-CONT; a best-effort-only T-CONT is never refused."""

    SEED = 111
    WATCHDOG_CYCLES = 80000

    async def body(self):
        specs = [TcontSpec(0, 0x70, 0, maximum=300, source=CbrSource(50))]
        for index in range(1, 9):
            specs.append(TcontSpec(index, 0x70 + index, index % 3, fixed_size=40 + index,
                                   source=CbrSource(40)))
        # A record budget of 3 refuses T-CONTs every frame
        await standard_port(self, 0, specs, cycle_log2=0, reserve=509)
        self.start_syncs({0: PERIOD}, {})
        for _ in range(6):
            await self.frames(0, 1)
            await check_states(self, 0, range(9))
        self.logger.info(f"start pointer now {self.model.ports[0].start_pointer}")


@pyuvm.test()
class CapAtFrame(CqBaseTest):
    """A guaranteed total above the frame is capped at FRAME - GMAX - PLOAMU with the rest carried,
    the carry capped at FRAME."""

    SEED = 112
    WATCHDOG_CYCLES = 80000

    async def body(self):
        params = self.params
        specs = [TcontSpec(0, 0x91, 1, assured=min(60000, 0xFFFF), maximum=65535,
                           source=CbrSource(40000))]
        await self.configure_port(0, cycle_log2=0, gaps=(50, 80, 20, 20), capacity=0xFFFF)
        await self.provision(0, specs, onu_profiles={1: 1}, ploam=(1,))
        await self.regs.commit(1)
        await self.enable(0)
        self.start_syncs({0: PERIOD}, {})
        for _ in range(4):
            await self.frames(0, 1)
            await check_states(self, 0, range(1))
        await self.check_counters(0)
        self.logger.info(f"carry {self.model.state_of(0, 0).carry} matches the model")


@pyuvm.test()
class DeferredServedNext(CqBaseTest):
    """A 20,000-unit assured T-CONT deferred once by a quiet window is served in the next frame."""

    SEED = 113
    WATCHDOG_CYCLES = 80000

    async def body(self):
        params = self.params
        assured = min(20000, params.frame // 2 + 500)
        specs = [TcontSpec(0, 0x90, 0, assured=assured, maximum=assured, source=CbrSource(assured))]
        await self.configure_port(0, cycle_log2=0, gaps=(50, 80, 20, 20), capacity=0xFFFF)
        await self.provision(0, specs)
        await self.regs.commit(1)
        await self.enable(0)
        self.start_syncs({0: PERIOD}, {})
        await self.frames(0, 2)
        await check_states(self, 0, range(1))

        # Quiet window that leaves no room for the burst
        frame = self.model.ports[0].frame_counter + 1
        await self.regs.write_port(0, regs.QUIET_FRAME, frame)
        await self.regs.write_port(0, regs.QUIET_WINDOW, (params.frame // 2) << 16 | 1000)
        served = {}

        def record_grants(port, frame_list, start, end):
            served[frame_list.frame] = sum(record.size for record in frame_list.records)

        self.scoreboard.list_hooks.append(record_grants)
        for _ in range(4):
            await self.frames(0, 1)
            await check_states(self, 0, range(1))
        await self.check_counters(0)
        self.scoreboard.check(served.get(frame) == 0, f"frame {frame} granted {served.get(frame)}")
        self.scoreboard.check(served.get(frame + 1, 0) > assured,
                              f"frame {frame + 1} granted {served.get(frame + 1)} after the deferral")
        self.logger.info(f"deferred in frame {frame}, {served.get(frame + 1)} units in the next")
