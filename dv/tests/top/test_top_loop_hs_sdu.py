"""PI demand loop in closed loop on ONUs of the 25G/50G rates with sources of whole SDUs."""

from copy import deepcopy

import numpy as np
import pyuvm

import onu_queue
import pi_loop

from top.loopcommon import QUEUE_CYCLES, SETTLE_BAND, SETTLE_TARGET
from top.test_top_loop_hs import XGEM_HEADER_WORDS, HsStepBase


class HsSduStepBase(HsStepBase):
    """The steps of HsStepBase with a probe whose ONU queue takes whole SDUs in 4-byte words from
    a source of KIND (onu_queue.SOURCE_KINDS), at the rate in quanta times the words per quantum
    of the probe's profile.

    The queue holds QUEUE_CYCLES DBA cycles at the maximum and drops the whole
    SDUs beyond. The offered rate of the last level is the mean of the words
    that reach the queue per frame with one XGEM header each over its cycles,
    in quanta, and the grant must stay within 5% of it from SETTLE_TARGET DBA
    cycles after the step on.
    """

    KIND = "mix"
    MAXIMUM = 2000
    ASSURED = 100
    WATCHDOG_CYCLES = 400000

    def offer(self, traffic, rate, words):
        if not hasattr(traffic.source, "release"):
            traffic.source = onu_queue.whole_sdus(self.KIND, rate * words, 0, self.SEED)
        traffic.source.rate = rate * words
        traffic.queue_limit = QUEUE_CYCLES * self.MAXIMUM * words

        # Keep a copy, which releases the same SDUs as the source over the level
        self.level_source = deepcopy(traffic.source)

    def check_response(self, shift, words, measured, offered, step):
        """Settle within 5% of the offered rate within the target."""
        cycles = len(offered) - step
        arrived = [onu_queue.sent_units(self.level_source.release(), XGEM_HEADER_WORDS) / words
                   for _ in range(cycles)]
        sent = sum(arrived) / cycles
        band = SETTLE_BAND * sent
        after = np.array(measured[step:], dtype=float)
        settle = pi_loop.settling_cycles(after, sent)

        # Print the response with the quanta that reached the queue after the step
        self.logger.info(f"{self.KIND} SDUs at rate shift {shift}, offered {offered[step - 1]} "
                         f"then {offered[step]} quanta of SDUs per frame, {sent:.1f} quanta per "
                         f"frame with their headers over the {cycles} cycles after the step, band "
                         f"{band:.1f}")
        self.logger.info("cycle  offered  arrived  measured")
        for cycle, (load, seen) in enumerate(zip(offered, measured)):
            reached = f"{arrived[cycle - step]:8.1f}" if cycle >= step else f"{'':8s}"
            self.logger.info(f"{cycle - step:5d} {load:8d} {reached} {seen:9d}")
        self.logger.info(f"within {SETTLE_BAND:.0%} of the offered rate after {settle} DBA cycles, "
                         f"target {SETTLE_TARGET}, ONU queue {QUEUE_CYCLES} DBA cycles at the "
                         f"maximum")

        # Check the settling target
        if settle >= cycles:
            self.scoreboard.defer_check(False, f"probe not within {SETTLE_BAND:.0%} of {sent:.1f} "
                                               f"quanta within the {cycles} cycles run")
        else:
            self.scoreboard.defer_check(settle <= SETTLE_TARGET,
                                        f"probe within {SETTLE_BAND:.0%} of {sent:.1f} quanta "
                                        f"after {settle} DBA cycles, target {SETTLE_TARGET}")


@pyuvm.test()
class HsSduStepUp12GMix(HsSduStepBase):
    """SDUs of the mix at a constant rate on a 12.4416 Gb/s ONU step from 20% to 80% of a maximum
    of 2,000 quanta, and the grant settles within 5% of the offered rate in 16 DBA cycles."""

    SEED = 186
    RATE = "12G"
    KIND = "mix"
    LEVELS = ((400, 4), (1600, 40))


@pyuvm.test()
class HsSduStepDown50GFecFixed(HsSduStepBase):
    """Fixed SDUs of 1,500 bytes at a constant rate on a 49.7664 Gb/s ONU with FEC step from 80%
    to 20% of a maximum of 2,000 quanta, and the grant settles within 5% of the offered rate in
    16 DBA cycles."""

    SEED = 187
    RATE = "50G FEC"
    KIND = "fixed"
    LEVELS = ((1600, 4), (400, 40))


@pyuvm.test()
class HsSduStepDownFromMaximum12GPoisson(HsSduStepBase):
    """Poisson arrivals of SDUs of the mix on a 12.4416 Gb/s ONU at 150% of a maximum of 2,000
    quanta hold the grant on the maximum for 100 DBA cycles, then drop to 20%, and the grant
    settles within 5% of the offered rate in 16 DBA cycles."""

    SEED = 188
    RATE = "12G"
    KIND = "poisson"
    WATCHDOG_CYCLES = 800000
    LEVELS = ((400, 4), (3000, 110), (400, 40))
    PINNED = 100


@pyuvm.test()
class HsSduStepUp50GFecPoisson(HsSduStepBase):
    """Poisson arrivals of SDUs of the mix on a 49.7664 Gb/s ONU with FEC step from 20% to 80% of
    a maximum of 2,000 quanta, and the grant settles within 5% of the offered rate in 16 DBA
    cycles."""

    SEED = 189
    RATE = "50G FEC"
    KIND = "poisson"
    LEVELS = ((400, 4), (1600, 40))
