"""Granted share of the frame with FEC at every rate of the 25G/50G variant."""

import pyuvm

from cqenv import CqBaseTest
from cqmodel import regs

from top.profilecommon import (BurstWatch, measure_fec_utilization, profile_port,
                               require_profile_input, scale_sources)
from top.topcommon import FAST_GAINS, backlogged_population, check_states

GAPS = (16, 24, 8, 32)
POLL_SIZE = 64
POLL_INTERVAL = 4

RATE_50G_FEC = [(0, 1)] * 4
RATE_25G_FEC = [(1, 1)] * 4
RATE_12G_FEC = [(2, 1)] * 4
MIXED = [(0, 1), (1, 1), (2, 1), (1, 0)]


class FecUtilization(CqBaseTest):
    """Every T-CONT of two ports (one per engine) backlogged, with the profile sets of SETS, a
    third of them with assured figures, non-assured figures on many, weights 1 to 255 and polls
    to start the T-CONTs without a guarantee; on a reduced build every maximum lies 2 to 6 frame
    shares above the assured figure, so the maxima sum to several frames as they do at full
    population. After the first four lists every list grants at least 95% of its
    CAPACITY_UNITS less the parity of its bursts."""

    WATCHDOG_CYCLES = 3000000
    LISTS = 12
    WARMUP = 4
    SETS = {}

    @staticmethod
    def headroom(params):
        """Maxima whose sum is several times the frame, also on a reduced build."""
        if params.tconts >= 1024:
            return None
        share = params.frame // params.tconts
        return (2 * share, 6 * share)

    async def body(self):
        require_profile_input(self)
        params = self.params
        ports = [0, params.num_ports // 2]
        period = max(4000, 16 * params.tconts)
        label = (f"{params.num_ports} ports x {params.tconts} T-CONTs x {params.onus} ONUs"
                 + (" (reduced size)" if params.tconts < 1024 else ""))
        for port, name in zip(ports, self.SETS):
            profiles = self.SETS[name]
            onu_profiles = {onu: onu % 4 for onu in range(params.onus)}
            specs = backlogged_population(self.rng, params, params.tconts, load=0.4,
                                          headroom=self.headroom(params))
            scale_sources(params, specs, lambda onu: profiles[onu_profiles[onu]][0])
            await self.regs.write_port(port, regs.POLL, POLL_INTERVAL << 16 | POLL_SIZE)
            await profile_port(self, port, specs, profiles, GAPS, onu_profiles, gains=FAST_GAINS)
            self.logger.info(f"port {port}: {len(specs)} backlogged T-CONTs on {name} "
                             f"provisioned by cycle {self.ticker.cycle}")
        watch = BurstWatch(self, ports)
        self.start_syncs({port: period for port in ports}, {})
        await measure_fec_utilization(self, watch, ports, self.LISTS, self.WARMUP,
                                      f"{label}, {' and '.join(self.SETS)}:")
        watch.reached("a record placed after a whole codeword", watch.parity_records > 0)
        for port in ports:
            await check_states(self, port, range(0, params.tconts, 13))
            await self.check_counters(port)


@pyuvm.test()
class Utilization50And25(FecUtilization):
    SEED = 431
    SETS = {"50G FEC": RATE_50G_FEC, "25G FEC": RATE_25G_FEC}


@pyuvm.test()
class Utilization12AndMixed(FecUtilization):
    SEED = 432
    SETS = {"12.5G FEC": RATE_12G_FEC, "mixed rates": MIXED}
