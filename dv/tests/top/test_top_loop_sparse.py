"""Idle units of a sparse whole-SDU source alone on its port."""

import pyuvm

import onu_queue
from cqenv import CqBaseTest, TcontSpec

from top.loopcommon import IDLE_TARGET, PROBE_ALLOC_ID, SETTLE_TARGET, idle_figures, idle_logs
from top.test_top_loop_alone import PERIOD, provision_alone

FIRST = 64
MEASURED = 96
BLOCK = 32


class SparseBase(CqBaseTest):
    """One non-reporting T-CONT alone on port 0, whose source releases whole SDUs of KIND at a
    constant payload rate of a few percent of its maximum, so an SDU reaches the queue only every
    few DBA cycles.

    FIGURES gives the maximum, the assured figure and the payload units per
    frame for each variant. The non-assured figure equals the maximum and the
    weight is 1, so the assured figure is the floor lo of the estimate. The
    port takes the recommended gains and setpoints, one-frame DBA cycles and
    the reset POLL, whose poll size of 0 turns polling off. The ONU queue
    holds QUEUE_CYCLES DBA cycles at the maximum.

    DBA cycles are counted from the port's first list that is not missed,
    with the T-CONT's state initialized at activation. The loop must have
    converged by DBA cycle FIRST, four times the settling target of a load
    step, and the MEASURED cycles after it are checked. A constant source at
    a few percent of the maximum settles to a grant estimate far below the
    maximum, so a grant at the maximum in these cycles is a probe that the
    settled loop keeps repeating, and none may occur. Idle units, as the ONU
    sent them in answer to each list, must stay at or below 10% of the
    granted units over the same cycles.
    """

    KIND = "fixed"
    FIGURES = {}
    SEED = 1
    WATCHDOG_CYCLES = 600000

    async def body(self):
        params = self.params
        variant = params.variant
        self.scoreboard.check(variant in self.FIGURES,
                              f"{type(self).__name__} has no figures for variant {variant}")
        maximum, assured, rate = self.FIGURES[variant]
        header = onu_queue.HEADER_UNITS[variant]
        source = onu_queue.whole_sdus(self.KIND, rate, variant, self.SEED)
        sizes = sorted(set(source.sizes))
        self.logger.info(f"{self.KIND} SDUs of {', '.join(map(str, sizes))} payload units at "
                         f"{rate} payload units per frame, header {header}, maximum {maximum}, "
                         f"assured {assured}")

        # Provision the T-CONT alone on port 0
        specs = [TcontSpec(0, PROBE_ALLOC_ID, 0, assured=assured, maximum=maximum,
                           nonassured=maximum, weight=1, source=source)]
        grants, words, sources = idle_logs(self, specs)
        await provision_alone(self, specs, maximum)
        self.start_syncs({0: PERIOD}, {})

        # Run in blocks and report each block's grants and idle share
        while not grants.grants:
            await self.frames(0, 1)
        first = min(grants.grants)
        cycles = FIRST + MEASURED
        for start in range(0, cycles, BLOCK):
            block = list(range(first + start, first + start + BLOCK))
            while not grants.has(block):
                await self.ticker.wait(256)
            series = grants.series(PROBE_ALLOC_ID, block)
            idle = sum(self.words_of(words, frame)[1] for frame in block)
            self.logger.info(f"DBA cycles {start} to {start + BLOCK - 1}: idle {idle} of "
                             f"{sum(series)} granted units ({idle / max(sum(series), 1):.1%}), "
                             f"grants {' '.join(map(str, series))}")

        # Print every DBA cycle
        frames = list(range(first, first + cycles))
        self.logger.info("cycle  granted     data  idle")
        for cycle, frame in enumerate(frames):
            data, idle = self.words_of(words, frame)
            self.logger.info(f"{cycle:5d} {grants.grant(frame, PROBE_ALLOC_ID):8d} {data:8d} "
                             f"{idle:5d}")

        # Check that the ONU answered every granted unit of the window
        window = frames[FIRST:]
        granted = sum(grants.series(PROBE_ALLOC_ID, window))
        answered = sum(sum(self.words_of(words, frame)) for frame in window)
        self.scoreboard.check(granted > 0, "nothing granted in the measured DBA cycles")
        self.scoreboard.defer_check(answered == granted,
                                    f"the ONU answered {answered} units of the {granted} granted "
                                    f"in DBA cycles {FIRST} to {cycles - 1}")

        # Count idle units over the window and over the whole run
        totals = idle_figures(grants, words, sources, window, [PROBE_ALLOC_ID], SETTLE_TARGET)
        whole = idle_figures(grants, words, sources, frames, [PROBE_ALLOC_ID], SETTLE_TARGET)
        idle, window_granted = totals["converged"]
        self.scoreboard.check(window_granted == granted,
                              f"{window_granted} units counted as converged of the {granted} "
                              f"granted in the measured DBA cycles")
        arrived = onu_queue.phase_rate(onu_queue.whole_sdus(self.KIND, rate, variant), 960,
                                       header)
        self.logger.info(f"DBA cycles {FIRST} to {cycles - 1}: idle {idle} of {granted} granted "
                         f"units, {idle / granted:.2%}, target {IDLE_TARGET:.0%}; {arrived:.1f} "
                         f"units per frame reach the queue with their headers, "
                         f"{granted / len(window):.1f} granted per frame")
        all_idle, all_granted = whole["all"]
        self.logger.info(f"DBA cycles 0 to {cycles - 1}: idle {all_idle} of {all_granted} granted "
                         f"units, {all_idle / max(all_granted, 1):.2%}")
        self.scoreboard.defer_check(idle <= IDLE_TARGET * granted,
                                    f"idle {idle / granted:.2%} of granted units in DBA cycles "
                                    f"{FIRST} to {cycles - 1}, target {IDLE_TARGET:.0%}")

        # Check for grants at the maximum once converged, and above it at any time
        series = grants.series(PROBE_ALLOC_ID, frames)
        at_maximum = [cycle for cycle in range(FIRST, cycles) if series[cycle] >= maximum]
        every = sum(1 for grant in series if grant >= maximum)
        self.logger.info(f"grants at the maximum: {len(at_maximum)} in DBA cycles {FIRST} to "
                         f"{cycles - 1}, {every} over the run; largest grant {max(series)}, "
                         f"in the window {max(series[FIRST:])}")
        self.scoreboard.defer_check(not at_maximum,
                                    f"{len(at_maximum)} grants at the maximum of {maximum} in DBA "
                                    f"cycles {FIRST} to {cycles - 1}, first in cycle "
                                    f"{at_maximum[0] if at_maximum else None}")
        self.scoreboard.defer_check(max(series) <= maximum,
                                    f"granted {max(series)} units, maximum {maximum}")

    @staticmethod
    def words_of(words, frame):
        """Data and idle units that the ONU sent in answer to the list of `frame`."""
        return words.words.get(frame, {}).get(PROBE_ALLOC_ID, (0, 0))


@pyuvm.test()
class SparseFixedAtFloor(SparseBase):
    """Fixed SDUs of 1,500 bytes at 5% of the maximum, the rate of the floor: 100 payload words a
    frame with a maximum of 2,000 words and an assured figure of 100 (XGS-PON), or 200 payload
    bytes a frame with a maximum of 4,000 bytes and an assured figure of 200 (GPON)."""

    FIGURES = {0: (2000, 100, 100), 1: (4000, 200, 200)}


@pyuvm.test()
class SparseFixedAboveFloor(SparseBase):
    """Fixed SDUs of 1,500 bytes at 7% of the maximum, 40% above the floor: 140 payload words a
    frame with a maximum of 2,000 words and an assured figure of 100 (XGS-PON), or 280 payload
    bytes a frame with a maximum of 4,000 bytes and an assured figure of 200 (GPON)."""

    FIGURES = {0: (2000, 100, 140), 1: (4000, 200, 280)}


@pyuvm.test()
class SparseMixAtFloor(SparseBase):
    """SDUs of the mix at 5% of the maximum, the rate of the floor, with the figures of
    SparseFixedAtFloor."""

    KIND = "mix"
    FIGURES = {0: (2000, 100, 100), 1: (4000, 200, 200)}
