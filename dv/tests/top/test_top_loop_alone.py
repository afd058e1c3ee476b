"""PI demand loop of a T-CONT alone on its port, with small SDUs."""

from copy import deepcopy

import numpy as np
import pyuvm

import onu_queue
import pi_loop
from cqenv import CqBaseTest, TcontSpec

from top.loopcommon import (PROBE_ALLOC_ID, QUEUE_CYCLES, RECOMMENDED_GAINS,
                            RECOMMENDED_SETPOINTS, SETTLE_BAND, SETTLE_TARGET, GrantLog,
                            run_levels)

PERIOD = 2500
GAPS = (32, 48, 64, 64)
SDU_SIZES = {"small": onu_queue.sdu_small, "fixed": onu_queue.sdu_fixed}


async def provision_alone(test, specs, maximum):
    """Provision the T-CONT of `specs` alone on port 0 with the recommended settings, enable the
    port and give its ONU a queue of QUEUE_CYCLES DBA cycles at the maximum; return its traffic."""
    await test.configure_port(0, gaps=GAPS, setpoints=RECOMMENDED_SETPOINTS,
                              gains=RECOMMENDED_GAINS)
    await test.provision(0, specs, onu_profiles={0: 0})
    await test.regs.commit(1)
    await test.enable(0)
    traffic = test.env.deframer.population(0).tconts[PROBE_ALLOC_ID]
    traffic.queue_limit = QUEUE_CYCLES * maximum
    return traffic


class AloneStepBase(CqBaseTest):
    """One non-reporting T-CONT alone on port 0, its source of whole SDUs of KIND following LEVELS
    after WARM DBA cycles at the first level.

    The T-CONT has an assured figure of 5% of its maximum, a non-assured
    figure equal to the maximum and weight 1. The port takes the recommended
    gains and setpoints, one-frame DBA cycles and the reset POLL, whose poll
    size of 0 turns polling off. The ONU queue holds QUEUE_CYCLES DBA cycles
    at the maximum and drops the whole SDUs beyond. A level is given as a
    share of the maximum in units with one XGEM header per SDU, and the
    source releases SDUs at the payload rate that gives it. After each step
    of CHECKED the grant must come within 5% of the units that reached the
    queue per frame over that level, headers included, within SETTLE_TARGET
    DBA cycles and stay there.
    """

    KIND = "small"
    MAXIMA = {0: 2000, 1: 4000}
    LEVELS = ()
    CHECKED = ()
    SEED = 1
    WARM = 4

    async def body(self):
        params = self.params
        variant = params.variant
        self.scoreboard.check(variant in self.MAXIMA,
                              f"{type(self).__name__} has no figures for variant {variant}")
        maximum = self.MAXIMA[variant]
        header = onu_queue.HEADER_UNITS[variant]
        size = SDU_SIZES[self.KIND](variant)
        self.logger.info(f"{self.KIND} SDUs of {size} units, {size + header} with the header, "
                         f"maximum {maximum}, assured {maximum // 20}")

        # Provision the T-CONT alone on port 0
        source = onu_queue.whole_sdus(self.KIND, 0, variant, self.SEED)
        specs = [TcontSpec(0, PROBE_ALLOC_ID, 0, assured=maximum // 20, maximum=maximum,
                           nonassured=maximum, weight=1, source=source)]
        grants = GrantLog(0, params.ploamu)
        self.scoreboard.list_hooks.append(grants.on_list)
        traffic = await provision_alone(self, specs, maximum)
        traffic.source.rate = self.payload_rate(self.LEVELS[0][0], maximum, size, header)
        self.start_syncs({0: PERIOD}, {})
        await self.frames(0, self.WARM)

        # Set each level's rate ahead of the sync that starts it, and keep a copy of the source,
        # which releases the same SDUs over the level
        copies = []

        def offer(share):
            level = round(share * maximum)
            traffic.source.rate = self.payload_rate(share, maximum, size, header)
            copies.append(deepcopy(traffic.source))
            self.logger.info(f"offered {level} units per frame with headers "
                             f"({traffic.source.rate:.2f} of payload) from frame "
                             f"{self.model.ports[0].frame_counter}")
            return level

        frames, offered = await run_levels(self, self.LEVELS, PERIOD, grants, offer)
        measured = grants.series(PROBE_ALLOC_ID, frames)

        # Units that reached the queue in each frame, one header per SDU
        arrived = []
        for copy, (_, cycles) in zip(copies, self.LEVELS):
            arrived += [onu_queue.sent_units(copy.release(), header) for _ in range(cycles)]

        # Print the grant series
        self.logger.info("cycle  offered  arrived  measured")
        for cycle, row in enumerate(zip(offered, arrived, measured)):
            self.logger.info(f"{cycle:5d} {row[0]:8d} {row[1]:8d} {row[2]:9d}")

        # Check the settling of each step
        starts = np.cumsum([0] + [cycles for _, cycles in self.LEVELS])
        for level in self.CHECKED:
            start, end = starts[level], starts[level + 1]
            sent = sum(arrived[start:end]) / (end - start)
            band = SETTLE_BAND * sent
            settle = pi_loop.settling_cycles(np.array(measured[start:end], dtype=float), sent)
            name = f"step from {offered[start - 1]} to {offered[start]}"
            self.logger.info(f"{name}: {sent:.1f} units per frame sent with their headers over "
                             f"the {end - start} cycles after it, band {band:.1f}; within "
                             f"{SETTLE_BAND:.0%} after {settle} DBA cycles, target "
                             f"{SETTLE_TARGET}, ONU queue {QUEUE_CYCLES} DBA cycles at the maximum")
            if settle >= end - start:
                self.scoreboard.defer_check(False, f"{name} not within {SETTLE_BAND:.0%} of "
                                                   f"{sent:.1f} units within the {end - start} "
                                                   f"cycles run")
            else:
                self.scoreboard.defer_check(settle <= SETTLE_TARGET,
                                            f"{name} within {SETTLE_BAND:.0%} of {sent:.1f} "
                                            f"units after {settle} DBA cycles, target "
                                            f"{SETTLE_TARGET}")

        # The grant never passes the maximum
        largest = max(grants.grant(frame, PROBE_ALLOC_ID) for frame in grants.grants)
        self.logger.info(f"largest grant {largest}, maximum {maximum}")
        self.scoreboard.defer_check(largest <= maximum,
                                    f"granted {largest} units, maximum {maximum}")

    @staticmethod
    def payload_rate(share, maximum, size, header):
        """Payload units per frame of SDUs of `size` that take `share` of `maximum` with headers."""
        return round(share * maximum) * size / (size + header)


@pyuvm.test()
class AloneSmallSteps(AloneStepBase):
    """SDUs of 64 bytes at a constant rate step from 20% to 80% of the maximum (2,000 words or
    4,000 bytes) and back, 30 DBA cycles a level, and the grant settles within 5% of the units
    sent in 16 DBA cycles after each step."""

    SEED = 191
    WATCHDOG_CYCLES = 400000
    LEVELS = ((0.2, 30), (0.8, 30), (0.2, 30))
    CHECKED = (1, 2)
