"""Directed cases of the surplus rounds, poll grants and guarantee drops."""

import pyuvm

from cqenv import CbrSource, CqBaseTest, TcontSpec
from cqmodel import regs

from top.topcommon import FAST_GAINS, check_states, grants_by_frame

PERIOD = 4000


@pyuvm.test()
class PollGrants(CqBaseTest):
    """Idle T-CONTs without figures get a poll grant of the poll size every poll interval; a
    T-CONT whose demand reaches the poll size is not polled; a poll size or interval of 0 turns
    polling off and clears the countdown, and turned on again a poll is due at once.

    Interface specification, estimate pass step 5 (no design-review row).
    """

    SEED = 141
    WATCHDOG_CYCLES = 160000

    async def body(self):
        poll_size, interval = 120, 3
        idle = [TcontSpec(index, 0xA0 + index, index) for index in range(4)]
        specs = idle + [
            TcontSpec(4, 0xA4, 4, assured=200, maximum=400, source=CbrSource(150)),
            TcontSpec(5, 0xA5, 5, assured=60, maximum=60, source=CbrSource(60)),
        ]
        await self.configure_port(0, gaps=(20, 20, 20, 20))
        await self.regs.write_port(0, regs.POLL, interval << 16 | poll_size)
        await self.provision(0, specs)
        await self.regs.commit(1)
        await self.enable(0)
        grants = grants_by_frame(self, 0)
        self.start_syncs({0: PERIOD}, {})
        await self.frames(0, 10)
        await check_states(self, 0, range(6))

        # Lists 1, 4, 7, ... poll the idle T-CONTs; the polled ones get exactly the poll size
        for spec in idle:
            frames = sorted(frame for frame, units in grants.items() if units.get(spec.alloc_id))
            expected = [frame for frame in sorted(grants) if frame and (frame - 1) % interval == 0]
            sizes = {grants[frame][spec.alloc_id] for frame in frames}
            self.scoreboard.check(frames == expected and sizes == {poll_size},
                                  f"T-CONT {spec.index} granted in lists {frames} with {sizes}, "
                                  f"expected lists {expected} with {poll_size}")
        above = [frame for frame, units in grants.items() if units.get(0xA4, 0) != 200 and frame]
        self.scoreboard.check(not above, f"T-CONT 4 (demand above the poll size) differs in lists {above}")
        self.logger.info(f"poll grants of {poll_size} in lists {expected}")

        # Poll size 0 from the next request on
        await self.settle(0)
        await self.regs.write_port(0, regs.POLL, interval << 16)
        off_from = self.model.ports[0].frame_counter + 1
        await self.frames(0, 5)
        await check_states(self, 0, range(6))
        polled = [frame for frame, units in grants.items()
                  if frame >= off_from and any(units.get(spec.alloc_id) for spec in idle)]
        self.scoreboard.check(not polled, f"idle T-CONTs granted in lists {polled} with polling off")

        # Interval 0 keeps it off; then on again with interval 2
        await self.settle(0)
        await self.regs.write_port(0, regs.POLL, poll_size)
        await self.frames(0, 2)
        await self.settle(0)
        await self.regs.write_port(0, regs.POLL, 2 << 16 | poll_size)
        on_from = self.model.ports[0].frame_counter + 1
        await self.frames(0, 6)
        await check_states(self, 0, range(6))
        for spec in idle:
            frames = sorted(frame for frame, units in grants.items()
                            if frame >= on_from and units.get(spec.alloc_id))
            self.scoreboard.check(frames and frames[0] == on_from and frames[1:2] == [on_from + 2],
                                  f"T-CONT {spec.index} polled in lists {frames} after polling "
                                  f"was turned on for list {on_from}")
        await self.check_counters(0)


@pyuvm.test()
class ResidualCarriesUnserved(CqBaseTest):
    """A best-effort T-CONT on an ONU with a 9,000-word gap is refused a record in every second
    frame, when two fixed grants of 15,000 leave less capacity than its gap. Its unserved demand
    joins its next residual, so it gets twice its maximum every second frame.

    Second design-review row S3 (residual rule).
    """

    SEED = 142
    WATCHDOG_CYCLES = 200000
    MAXIMUM = 2000

    async def body(self):
        specs = [
            TcontSpec(0, 0xB0, 1, weight=5, maximum=self.MAXIMUM, source=CbrSource(3000)),
            TcontSpec(1, 0xB1, 0, fixed_size=15000, interval=2, source=CbrSource(8000)),
            TcontSpec(2, 0xB2, 0, fixed_size=15000, interval=2, source=CbrSource(8000)),
        ]
        # The check charges ONU 0 the 9,000-word gap, so a full-frame capacity would refuse it
        await self.configure_port(0, gaps=(16, 9000, 16, 16), gains=FAST_GAINS, capacity=0xFFFF)
        await self.provision(0, specs, onu_profiles={1: 1})
        await self.regs.commit(1)
        await self.enable(0)
        grants = grants_by_frame(self, 0)

        # Two bursts outside any list, in two DBA cycles once its source has queued data, start
        # its PI loop: the first fully used reading, at the estimate's floor, probes at the maximum
        self.start_syncs({0: PERIOD}, {})
        await self.frames(0, 1)
        self.env.deframer.send_burst(0, [(0xB0, 1500)], self.ticker.cycle + 50)
        await self.frames(0, 1)
        self.env.deframer.send_burst(0, [(0xB0, 1500)], self.ticker.cycle + 50)
        await self.frames(0, 8)
        await check_states(self, 0, range(3))
        for _ in range(4):
            await self.frames(0, 2)
            await check_states(self, 0, range(1))
        state = self.model.state_of(0, 0)
        self.logger.info(f"demand {state.demand}, unserved {state.unserved}, deficit {state.deficit_be}")

        # Last eight lists: served every second list, on average its maximum per frame
        frames = sorted(frame for frame in grants if frame)[-8:]
        served = [grants[frame].get(0xB0, 0) for frame in frames]
        self.scoreboard.check(sum(1 for units in served if units) == 4 and
                              sum(served) >= 8 * self.MAXIMUM,
                              f"best-effort grants {served} in lists {frames}, expected four "
                              f"summing to at least {8 * self.MAXIMUM}")
        refused = [frame for frame in frames if not grants[frame].get(0xB0)]
        self.scoreboard.check(all(grants[frame].get(0xB1) for frame in refused),
                              f"refusals in lists {refused} without the fixed grants")
        await self.check_counters(0)


@pyuvm.test()
class ShortfallReturnsSurplus(CqBaseTest):
    """A T-CONT with assured, non-assured and best-effort demand fills the frame with surplus. A
    quiet window pushes its burst behind it, where it is trimmed, and the units it loses go back
    to its best-effort deficit, then to its non-assured deficit, before the carry; a window that
    ends too close to the frame end defers the burst, so its whole surplus returns and its
    guaranteed grant is carried.

    Interface specification, placement pass (shortfall returns; no design-review row).
    """

    SEED = 143
    WATCHDOG_CYCLES = 200000

    async def body(self):
        params = self.params
        specs = [
            TcontSpec(0, 0xC0, 0, assured=5000, nonassured=3000, maximum=60000, weight=1,
                      source=CbrSource(70000)),
            TcontSpec(1, 0xC1, 0, assured=500, maximum=500, source=CbrSource(500)),
        ]
        await self.configure_port(0, gaps=(100, 100, 100, 100), gains=FAST_GAINS)
        await self.provision(0, specs)
        await self.regs.commit(1)
        await self.enable(0)
        grants = grants_by_frame(self, 0)
        self.start_syncs({0: PERIOD}, {})
        await self.frames(0, 6)
        await check_states(self, 0, range(2))

        # The burst starts at 0 and meets the window, so it moves behind it
        for start, length in ((10000, 1000), (10000, params.frame - 50 - 10000)):
            await self.settle(0)
            frame = self.model.ports[0].frame_counter + 1
            await self.regs.write_port(0, regs.QUIET_FRAME, frame)
            await self.regs.write_port(0, regs.QUIET_WINDOW, length << 16 | start)
            await self.frames(0, 1)
            await self.settle(0)
            work = self.model.ports[0].last_computation
            state = await self.regs.read_state(0, 0)
            claim = work.claims[0]
            self.logger.info(f"window [{start}, {start + length}) in list {frame}: Gt {claim.grant}, "
                             f"placed {state.last_grant}, deficits {state.deficit_na} "
                             f"{state.deficit_be}, carry {state.carry}")
            self.scoreboard.check(work.request.frame == frame and state.last_grant < claim.grant
                                  and state.deficit_be > 0,
                                  f"stimulus: list {work.request.frame} placed {state.last_grant} of "
                                  f"{claim.grant} with best-effort deficit {state.deficit_be}")
            await self.frames(0, 2)
            await check_states(self, 0, range(2))
        self.scoreboard.check(self.model.ports[0].counters["DEFERRED_BURSTS"] >= 1,
                              "stimulus: no burst was deferred")
        await self.check_counters(0)


@pyuvm.test()
class GuaranteeDrops(CqBaseTest):
    """An assured figure above the frame fills the carry, which is capped at the frame; the units
    the cap removes are counted in GUARANTEE_DROPS and raise IRQ.GUARANTEE_DROP, which a write of
    one clears until the next computation drops units again.

    Interface specification, guarantee drops (no design-review row).
    """

    SEED = 144
    WATCHDOG_CYCLES = 120000

    async def body(self):
        specs = [TcontSpec(0, 0xD0, 0, assured=60000, maximum=60000, source=CbrSource(40000))]
        await self.configure_port(0, gaps=(50, 50, 50, 50), capacity=0xFFFF)
        await self.provision(0, specs)
        await self.regs.commit(1)
        await self.regs.write(regs.IRQ_ENABLE, 0x40)
        await self.enable(0)
        self.start_syncs({0: PERIOD}, {})
        await self.frames(0, 1)
        await self.settle(0)
        await self.check_irq()
        await self.check_counters(0)
        for _ in range(3):
            await self.frames(0, 1)
            await self.settle(0)
            await self.check_counters(0)
            await self.check_irq()
            dropped = self.model.ports[0].counters["GUARANTEE_DROPS"]
            self.scoreboard.check(dropped > 0 and self.model.irq_line() == 1,
                                  f"stimulus: {dropped} units dropped, interrupt line "
                                  f"{self.model.irq_line()}")
            await self.regs.write(regs.IRQ_STATUS, 0x40)
            await self.check_irq()
        await check_states(self, 0, range(1))
        self.logger.info(f"{self.model.ports[0].counters['GUARANTEE_DROPS']} units dropped")
