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


async def window_case(test, window_start, window_length):
    """One 20,000-unit assured T-CONT (gap 50) behind a quiet window; return the window frame
    and the units granted per frame."""
    params = test.params
    assured = min(20000, params.frame // 2 + 500)
    specs = [TcontSpec(0, 0x90, 0, assured=assured, maximum=assured, source=CbrSource(assured))]
    await test.configure_port(0, cycle_log2=0, gaps=(50, 80, 20, 20), capacity=0xFFFF)
    await test.provision(0, specs)
    await test.regs.commit(1)
    await test.enable(0)
    test.start_syncs({0: PERIOD}, {})
    await test.frames(0, 2)
    await check_states(test, 0, range(1))

    # Arm the window for the next request
    frame = test.model.ports[0].frame_counter + 1
    await test.regs.write_port(0, regs.QUIET_FRAME, frame)
    await test.regs.write_port(0, regs.QUIET_WINDOW, window_length << 16 | window_start)
    served = {}

    def record_grants(port, frame_list, start, end):
        served[frame_list.frame] = [(record.start, record.size) for record in frame_list.records]

    test.scoreboard.list_hooks.append(record_grants)
    for _ in range(4):
        await test.frames(0, 1)
        await check_states(test, 0, range(1))
    await test.check_counters(0)
    return assured, frame, served


@pyuvm.test()
class TrimmedByWindow(CqBaseTest):
    """A 20,000-unit assured T-CONT pushed behind a quiet window is trimmed at the frame end, and
    the rest is carried into the next frame."""

    SEED = 113
    WATCHDOG_CYCLES = 80000

    async def body(self):
        params = self.params
        window_start = params.frame // 2
        assured, frame, served = await window_case(self, window_start, 1000)

        # The burst starts at the window end and gets what fits before the frame end
        grant_start = window_start + 1000 + 50
        placed = params.frame - grant_start
        carried = assured - placed
        expected = [(grant_start, placed)]
        if placed > params.split:
            expected = [(grant_start, params.split), (grant_start + params.split, placed - params.split)]
        self.scoreboard.check(served.get(frame) == expected,
                              f"frame {frame} granted {served.get(frame)}, expected {expected}")
        following = sum(size for _, size in served.get(frame + 1, []))
        self.scoreboard.check(following == assured + carried,
                              f"frame {frame + 1} granted {following}, expected {assured} + "
                              f"{carried} carried")
        self.logger.info(f"trimmed to {placed} units in frame {frame}, {following} in the next")


@pyuvm.test()
class DeferredServedNext(CqBaseTest):
    """A quiet window that reaches the frame end leaves no room after it, so the burst is deferred
    and served, capped, in the next frame."""

    SEED = 114
    WATCHDOG_CYCLES = 80000

    async def body(self):
        params = self.params
        window_start = params.frame // 2
        assured, frame, served = await window_case(self, window_start, params.frame - window_start)
        self.scoreboard.check(served.get(frame) == [], f"frame {frame} granted {served.get(frame)}")

        # Two frames of guarantee, capped at FRAME - GMAX - PLOAMU
        cap = params.frame - 80 - params.ploamu
        following = sum(size for _, size in served.get(frame + 1, []))
        self.scoreboard.check(following == min(2 * assured, cap),
                              f"frame {frame + 1} granted {following} after the deferral, "
                              f"expected {min(2 * assured, cap)}")
        self.logger.info(f"deferred in frame {frame}, {following} units in the next")
