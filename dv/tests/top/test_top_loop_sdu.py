"""PI demand loop in closed loop with ONU sources of whole SDUs."""

from copy import deepcopy

import numpy as np
import pyuvm

import onu_queue
import pi_loop

from top.loopcommon import PROBE_ALLOC_ID, QUEUE_CYCLES, SETTLE_BAND, SETTLE_TARGET
from top.test_top_loop import StepBase


class SduStepBase(StepBase):
    """The steps of StepBase with a probe whose ONU queue takes whole SDUs from a source of KIND
    (onu_queue.SOURCE_KINDS).

    The queue holds QUEUE_CYCLES DBA cycles at the maximum and drops the whole
    SDUs beyond. The offered rate of the last level is the mean of the units
    that reach the queue per frame with one XGEM header each over its cycles,
    and the grant must stay within 5% of it from SETTLE_TARGET DBA cycles
    after the step on.
    """

    KIND = "mix"
    MAXIMUM = 2000
    ASSURED = 100
    WATCHDOG_CYCLES = 400000

    def offer(self, population, rate):
        traffic = population.tconts[PROBE_ALLOC_ID]
        self.header = population.header_units
        if not hasattr(traffic.source, "release"):
            variant = onu_queue.HEADER_UNITS.index(self.header)
            traffic.source = onu_queue.whole_sdus(self.KIND, rate, variant, self.SEED)
        traffic.source.rate = rate
        traffic.queue_limit = QUEUE_CYCLES * self.MAXIMUM

        # Keep a copy, which releases the same SDUs as the source over the level
        self.level_source = deepcopy(traffic.source)

    def check_response(self, measured, offered, step):
        """Settle within 5% of the offered rate within the target."""
        cycles = len(offered) - step
        arrived = [onu_queue.sent_units(self.level_source.release(), self.header)
                   for _ in range(cycles)]
        sent = sum(arrived) / cycles
        band = SETTLE_BAND * sent
        after = np.array(measured[step:], dtype=float)
        settle = pi_loop.settling_cycles(after, sent)

        # Print the response with the units that reached the queue after the step
        self.logger.info(f"{self.KIND} SDUs, offered {offered[step - 1]} then {offered[step]} "
                         f"units of SDUs per frame, {sent:.1f} units per frame with their headers "
                         f"over the {cycles} cycles after the step, band {band:.1f}")
        self.logger.info("cycle  offered  arrived  measured")
        for cycle, (load, seen) in enumerate(zip(offered, measured)):
            reached = f"{arrived[cycle - step]:8d}" if cycle >= step else f"{'':8s}"
            self.logger.info(f"{cycle - step:5d} {load:8d} {reached} {seen:9d}")
        self.logger.info(f"within {SETTLE_BAND:.0%} of the offered rate after {settle} DBA cycles, "
                         f"target {SETTLE_TARGET}, ONU queue {QUEUE_CYCLES} DBA cycles at the "
                         f"maximum")

        # Check the settling target
        if settle >= cycles:
            self.scoreboard.defer_check(False, f"probe not within {SETTLE_BAND:.0%} of {sent:.1f} "
                                               f"units within the {cycles} cycles run")
        else:
            self.scoreboard.defer_check(settle <= SETTLE_TARGET,
                                        f"probe within {SETTLE_BAND:.0%} of {sent:.1f} units after "
                                        f"{settle} DBA cycles, target {SETTLE_TARGET}")


@pyuvm.test()
class SduStepUpFixed(SduStepBase):
    """Fixed SDUs of 1,500 bytes at a constant rate step from 20% to 80% of a maximum of 2,000
    words, and the grant settles within 5% of the offered rate in 16 DBA cycles."""

    SEED = 181
    KIND = "fixed"
    LEVELS = ((400, 4), (1600, 40))


@pyuvm.test()
class SduStepDownMix(SduStepBase):
    """SDUs of the mix at a constant rate step from 80% to 20% of a maximum of 2,000 words, and
    the grant settles within 5% of the offered rate in 16 DBA cycles."""

    SEED = 182
    KIND = "mix"
    LEVELS = ((1600, 4), (400, 40))


@pyuvm.test()
class SduStepDownFromMaximumPoisson(SduStepBase):
    """Poisson arrivals of SDUs of the mix at 150% of a maximum of 2,000 words hold the grant on
    the maximum for 100 DBA cycles, then drop to 20%, and the grant settles within 5% of the
    offered rate in 16 DBA cycles."""

    SEED = 183
    KIND = "poisson"
    WATCHDOG_CYCLES = 800000
    LEVELS = ((400, 4), (3000, 120), (400, 40))
    PINNED = 100


@pyuvm.test()
class SduStepUpPoisson(SduStepBase):
    """Poisson arrivals of SDUs of the mix step from 20% to 80% of a maximum of 10,000 words
    (the probe of PiStepUp), and the grant settles within 5% of the offered rate in 16 DBA
    cycles."""

    SEED = 185
    KIND = "poisson"
    MAXIMUM = 10000
    ASSURED = 500
    LEVELS = ((2000, 4), (8000, 40))
