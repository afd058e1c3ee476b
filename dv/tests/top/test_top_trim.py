"""Bursts trimmed at the frame end."""

import pyuvm

from cqenv import CbrSource, CqBaseTest, TcontSpec

from top.topcommon import check_states

PERIOD = 4000
GAPS = (50, 80, 20, 20)


@pyuvm.test()
class SeveralTcontsOneOnu(CqBaseTest):
    """Three T-CONTs of 15,000 assured words on one ONU, with a PLOAM request, and a second ONU of
    1,000 words: the capped guaranteed grants together exceed the frame, so the first ONU's burst is
    trimmed at the frame end and served in every frame, and the second ONU is served from its carry
    when the layout rotation puts it first.

    Second design-review row S2 (several T-CONTs of one ONU).
    """

    SEED = 131
    WATCHDOG_CYCLES = 200000

    async def body(self):
        params = self.params
        assured = [15000, 15000, 15000, 1000]
        onus = [0, 0, 0, 1]
        specs = [TcontSpec(index, 0xA0 + index, onus[index], assured=assured[index],
                           maximum=assured[index], source=CbrSource(assured[index]))
                 for index in range(4)]
        onu_of = {spec.alloc_id: spec.onu for spec in specs}

        # Leave the guarantees unscaled so that they exceed the frame
        await self.configure_port(0, cycle_log2=0, gaps=GAPS, capacity=0xFFFF)
        await self.provision(0, specs, onu_profiles={1: 1}, ploam=(0,))
        await self.regs.commit(1)
        await self.enable(0)
        window = params.onus
        self.logger.info(f"{sum(assured)} assured words on a frame of {params.frame}, "
                         f"window of {window} frames")

        # Collect per-frame grants without the PLOAMu
        lists = []

        def collect(port, frame_list, start, end):
            if port == 0 and not frame_list.missed:
                lists.append(frame_list)

        self.scoreboard.list_hooks.append(collect)
        self.start_syncs({0: PERIOD}, {})
        await self.frames(0, 3)
        await check_states(self, 0, range(4))
        lists.clear()
        await self.frames(0, window)

        # Carry and last grant of every T-CONT match the model exactly
        await check_states(self, 0, range(4))
        await self.check_counters(0)

        # The first ONU is served in every frame
        missing = [frame_list.frame for frame_list in lists
                   if not any(onu_of[record.alloc_id] == 0 for record in frame_list.records)]
        self.scoreboard.check(len(lists) >= window, f"only {len(lists)} lists in the window")
        self.scoreboard.check(not missing, f"ONU 0 has no burst in frames {missing}")

        # Every list is filled up to the room a deferred burst would need
        tail_limit = max(GAPS) + params.ploamu
        for frame_list in lists:
            end = max((record.end for record in frame_list.records), default=0)
            self.scoreboard.check(params.frame - end <= tail_limit,
                                  f"list {frame_list.frame} ends at {end}, more than "
                                  f"{tail_limit} before the frame end")

        # Guarantees over the window, short by no more than the frame cannot hold
        served = {spec.alloc_id: 0 for spec in specs}
        for frame_list in lists:
            for record in frame_list.records:
                served[record.alloc_id] += record.size - (params.ploamu if record.ploam else 0)
        frames = len(lists)
        excess = max(sum(assured) + GAPS[0] + GAPS[1] + params.ploamu - params.frame, 0)
        shortfall = sum(max(amount * frames - served[spec.alloc_id], 0)
                        for amount, spec in zip(assured, specs))
        self.scoreboard.check(shortfall <= frames * excess + sum(assured),
                              f"guarantees short by {shortfall} over {frames} frames, the frame "
                              f"cannot hold {frames * excess}")
        starved = [spec.alloc_id for spec in specs if served[spec.alloc_id] == 0]
        self.scoreboard.check(not starved, f"alloc-IDs {starved} got nothing over {frames} frames")
        self.logger.info(f"served over {frames} frames: {served}, shortfall {shortfall}")
