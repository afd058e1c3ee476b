"""Per-tier start pointers with more guaranteed T-CONTs than records."""

import pyuvm

from cqenv import CbrSource, CqBaseTest, TcontSpec
from cqmodel.surplus import BE

from top.topcommon import FAST_GAINS, check_states, grants_by_frame

PERIOD = 16000


@pyuvm.test()
class TierPointers(CqBaseTest):
    """Forty backlogged best-effort T-CONTs at local indices 0 to 39, first in every visiting
    order, compete for the records that 600 guaranteed T-CONTs at indices 40 to 639 leave, and
    some are refused a surplus record in every frame. The guaranteed start pointer still moves
    only with guaranteed refusals: every guaranteed T-CONT, those past record 512 included, meets
    its guarantee over the window, and every best-effort T-CONT is served in it.

    Second design-review row S1.
    """

    SEED = 151
    WATCHDOG_CYCLES = 900000
    BEST_EFFORT = 40
    GUARANTEED = 600
    FRAMES = 8

    async def body(self):
        params = self.params
        onus = min(params.onus, 200)
        best_effort = [TcontSpec(index, 0x200 + index, onus + index % (params.onus - onus),
                                 weight=1 + index % 4, maximum=3000, source=CbrSource(7000))
                       for index in range(self.BEST_EFFORT)]
        guaranteed = [TcontSpec(index, 0x200 + index, index % onus, assured=20 + index % 7,
                                maximum=200, source=CbrSource(10))
                      for index in range(self.BEST_EFFORT, self.BEST_EFFORT + self.GUARANTEED)]
        await self.configure_port(0, gaps=(4, 4, 4, 4), gains=FAST_GAINS)
        await self.provision(0, best_effort + guaranteed)
        await self.regs.commit(1)
        await self.enable(0)
        self.logger.info(f"{len(best_effort)} best-effort and {len(guaranteed)} guaranteed T-CONTs")
        grants = grants_by_frame(self, 0)

        # Two bursts per best-effort T-CONT, in two DBA cycles once its source has queued data,
        # start its PI loop: the first fully used reading, at the estimate's floor, probes at the
        # maximum
        self.start_syncs({0: PERIOD}, {})
        for _ in range(2):
            await self.frames(0, 1)
            first = self.ticker.cycle + 50
            for number, spec in enumerate(best_effort):
                self.env.deframer.send_burst(0, [(spec.alloc_id, 1000)], first + 16 * number)

        # Pointers of every computation
        pointers = []

        def note_pointers(port, frame_list, start, end):
            state = self.model.ports[0]
            work = state.last_computation
            if port == 0 and work is not None:
                refused = [index for index in work.order
                           if index in work.claims and work.claims[index].refused[BE]]
                pointers.append((work.request.frame, state.start_pointer,
                                 state.surplus_pointers[BE], refused[:1]))

        self.scoreboard.list_hooks.append(note_pointers)
        await self.frames(0, 3)
        pointers.clear()
        await self.frames(0, self.FRAMES)
        window = {frame for frame in grants if frame > max(grants) - self.FRAMES}
        for frame, guaranteed_pointer, best_effort_pointer, refused in pointers:
            self.logger.info(f"list {frame}: guaranteed pointer {guaranteed_pointer}, best-effort "
                             f"pointer {best_effort_pointer}, first refused best-effort {refused}")

        # A best-effort refusal in every computation, and the guaranteed pointer beyond them
        self.scoreboard.check(all(refused for *_, refused in pointers),
                              f"stimulus: computations without a best-effort refusal: {pointers}")
        self.scoreboard.check(all(pointer >= self.BEST_EFFORT for _, pointer, _, _ in pointers),
                              f"guaranteed pointer among the best-effort T-CONTs: {pointers}")

        # Guarantees over the window, less what waits in carry, and every best-effort T-CONT served
        totals = {}
        for frame in window:
            for alloc_id, units in grants[frame].items():
                totals[alloc_id] = totals.get(alloc_id, 0) + units
        short = [spec.index for spec in guaranteed
                 if totals.get(spec.alloc_id, 0) < spec.entry.assured * (self.FRAMES - 2)]
        self.scoreboard.check(not short, f"{len(short)} guaranteed T-CONTs below their guarantee "
                                         f"over {self.FRAMES} lists: {short[:8]}")
        starved = [spec.index for spec in best_effort if not totals.get(spec.alloc_id)]
        self.scoreboard.check(not starved, f"best-effort T-CONTs never served: {starved}")
        late = [spec.index for spec in guaranteed if spec.index >= 512 + self.BEST_EFFORT
                and not totals.get(spec.alloc_id)]
        self.scoreboard.check(not late, f"guaranteed T-CONTs past record 512 never served: {late[:8]}")
        await check_states(self, 0, list(range(0, self.BEST_EFFORT, 3)) +
                           list(range(self.BEST_EFFORT, self.BEST_EFFORT + self.GUARANTEED, 41)))
        await self.check_counters(0)
        self.logger.info(f"{len(guaranteed)} guarantees met and {len(best_effort)} best-effort "
                         f"T-CONTs served over {self.FRAMES} lists")
