"""More guaranteed T-CONTs than records on one port."""

import pyuvm

from cqenv import CbrSource, CqBaseTest, TcontSpec

from top.topcommon import check_states, standard_port

PERIOD = 8000


@pyuvm.test()
class ManyGuaranteed(CqBaseTest):
    """600 guaranteed T-CONTs against a record budget of 480: refusals rotate the start pointer and
    the carry meets every guarantee over the window.

    Design-review row 1.
    """

    SEED = 71
    WATCHDOG_CYCLES = 400000
    FRAMES = 8

    async def body(self):
        params = self.params
        count = min(600, params.tconts - 8)
        onus = min(params.onus, 200)
        specs = []
        for index in range(count):
            specs.append(TcontSpec(index, 0x200 + index, index % onus, assured=20 + index % 7,
                                   maximum=200, source=CbrSource(10)))
        await standard_port(self, 0, specs, cycle_log2=0, gaps=(4, 4, 4, 4))
        self.logger.info(f"{count} guaranteed T-CONTs provisioned")
        totals = {spec.alloc_id: 0 for spec in specs}

        def count_grants(port, frame_list, start, end):
            if port == 0:
                for record in frame_list.records:
                    totals[record.alloc_id] += record.size

        self.scoreboard.list_hooks.append(count_grants)
        self.start_syncs({0: PERIOD}, {})
        await self.frames(0, 2)
        for alloc_id in totals:
            totals[alloc_id] = 0
        await self.frames(0, self.FRAMES)

        # Every T-CONT gets at least its guarantee over the window, less one frame in carry
        short = [spec.alloc_id for spec in specs
                 if totals[spec.alloc_id] < spec.entry.assured * (self.FRAMES - 2)]
        self.scoreboard.check(not short, f"{len(short)} T-CONTs below their guarantee over "
                                         f"{self.FRAMES} frames: {short[:8]}")
        await check_states(self, 0, range(0, count, 37))
        await self.check_counters(0)
        self.logger.info(f"all {count} guarantees met over {self.FRAMES} frames")
