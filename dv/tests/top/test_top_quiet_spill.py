"""Quiet windows that start at the frame end, and windows inside the previous window's spill."""

import pyuvm

from cqenv import CbrSource, CqBaseTest, TcontSpec
from cqmodel import regs

from top.topcommon import FAST_GAINS, UTILIZATION_TARGET, check_states

PERIOD = 4000
WARMUP_LISTS = 6
ONUS = 4


def backlogged_onus(params):
    """One backlogged T-CONT on each of four ONUs, a small assured figure to start its estimator
    and a maximum that alone fills most of the frame."""
    maximum = params.frame * 3 // 4
    return [TcontSpec(onu, 0x300 + onu, onu, assured=params.frame // 80, maximum=maximum,
                      nonassured=maximum // (onu + 2), weight=onu + 1,
                      source=CbrSource(2 * maximum + 100))
            for onu in range(ONUS)]


class QuietSpillBase(CqBaseTest):
    """A port of four backlogged T-CONTs on four ONUs, gaps 0, no PLOAM requests, every list
    against the model."""

    WATCHDOG_CYCLES = 400000

    async def body(self):
        specs = backlogged_onus(self.params)
        await self.configure_port(0, gains=FAST_GAINS)
        await self.provision(0, specs)
        await self.regs.commit(1)
        self.scoreboard.check(not self.model.commit_refused, "stimulus: commit refused")
        await self.enable(0)
        self.start_syncs({0: PERIOD}, {})
        await self.frames(0, WARMUP_LISTS)
        await self.windows()
        await self.frames(0, 2)
        await check_states(self, 0, range(ONUS))
        await self.check_counters(0)

    async def windows(self):
        raise NotImplementedError

    def counter(self):
        return self.model.ports[0].frame_counter

    async def arm_next(self, start, length):
        """Just after a sync, arm a window for the frame that the next sync requests; return
        that frame."""
        await self.wait_sync(0, 100)
        frame = (self.counter() + 1) & 0xFFFF
        await self.regs.write_port(0, regs.QUIET_FRAME, frame)
        await self.regs.write_port(0, regs.QUIET_WINDOW, length << 16 | start)
        self.logger.info(f"window armed for frame {frame}: start {start}, length {length}")
        return frame

    async def list_figures(self, frame):
        """After the sync that requests `frame`, wait for its computation and read its
        GRANTED_UNITS and CAPACITY_UNITS (both checked against the model); return them with the
        model's request."""
        await self.wait_sync(0, 100)
        await self.settle(0)
        work = self.model.ports[0].last_computation
        self.scoreboard.check(work.request.frame == frame,
                              f"stimulus: the last computation is of list {work.request.frame}, "
                              f"not {frame}")
        granted = await self.regs.read_counter(0, regs.GRANTED_UNITS)
        capacity = await self.regs.read_counter(0, regs.CAPACITY_UNITS)
        request = work.request
        self.logger.info(f"list {frame}: quiet [{request.quiet_start}, {request.quiet_end}), "
                         f"spill {request.spill}, C {work.capacity}, GRANTED_UNITS {granted}, "
                         f"CAPACITY_UNITS {capacity}")
        return granted, capacity, request


@pyuvm.test()
class FrameEndWindows(QuietSpillBase):
    """Windows that start exactly at the frame end, of length 1, a third of the frame and the
    whole frame: the frame they are armed for has no window, and the next one keeps its first
    `length` units free and leaves them out of CAPACITY_UNITS. Then a window of length 0 inside
    the frame, which is no window and has no spill."""

    SEED = 71

    async def windows(self):
        frame_units = self.params.frame
        for length in (1, frame_units // 3, frame_units):
            frame = await self.arm_next(frame_units, length)
            _, _, request = await self.list_figures(frame)
            self.scoreboard.check((request.quiet_start, request.quiet_end, request.spill)
                                  == (0, 0, 0), f"stimulus: list {frame} has {request}")
            await self.regs.read_port(0, regs.QUIET_STATUS)
            _, capacity, request = await self.list_figures(frame + 1)
            self.scoreboard.check(request.spill == length,
                                  f"stimulus: list {frame + 1} has spill {request.spill}, not "
                                  f"{length}")
            self.scoreboard.check(capacity == max(frame_units - length, 0),
                                  f"list {frame + 1}: CAPACITY_UNITS {capacity} with a spill of "
                                  f"{length}")
            await self.frames(0, 2)

        # A window of length 0 inside the frame is no window and spills nothing
        frame = await self.arm_next(frame_units // 3, 0)
        for listed in (frame, frame + 1):
            _, capacity, request = await self.list_figures(listed)
            self.scoreboard.check((request.quiet_start, request.quiet_end, request.spill)
                                  == (0, 0, 0), f"stimulus: list {listed} has {request}")
            self.scoreboard.check(capacity == frame_units,
                                  f"list {listed}: CAPACITY_UNITS {capacity} after a window of "
                                  f"length 0")


@pyuvm.test()
class WindowInsideSpill(QuietSpillBase):
    """A window from the middle of a frame for a whole frame spills half a frame into the next,
    whose own window of a quarter frame starts between an eighth and a quarter of the frame,
    inside that spill. The quiet length of that frame is the spill alone: CAPACITY_UNITS is half
    the frame and at least 95% of it is granted."""

    SEED = 72

    async def windows(self):
        frame_units = self.params.frame
        half = frame_units // 2
        for start in (frame_units // 8, 3 * frame_units // 16, frame_units // 4):
            await self.arm_next(half, frame_units)
            frame = await self.arm_next(start, frame_units // 4)
            granted, capacity, request = await self.list_figures(frame)
            self.scoreboard.check(request.spill == half and request.quiet_start == start
                                  and request.quiet_end <= half,
                                  f"stimulus: list {frame} has {request}, not a window inside "
                                  f"the spill")
            free = frame_units - half
            self.scoreboard.check(capacity == free,
                                  f"list {frame}: CAPACITY_UNITS {capacity}, {free} units lie "
                                  f"outside the quiet region")
            share = granted / free
            self.logger.info(f"list {frame}: {100 * share:.1f}% of the {free} free units granted")
            self.scoreboard.check(share >= UTILIZATION_TARGET,
                                  f"list {frame}: {granted} of {free} free units granted, "
                                  f"{100 * share:.1f}%")
            await self.frames(0, 2)
