"""Granted share of the capacity with every T-CONT backlogged at full population."""

import pyuvm

from cqenv import CqBaseTest
from cqmodel import regs

from top.topcommon import FAST_GAINS, backlogged_population, check_states, measure_utilization

PERIOD = 16000
GAPS = (16, 24, 8, 32)
POLL_SIZE = 64
POLL_INTERVAL = 4


async def full_port(test, port, specs, gaps=GAPS):
    """Configure, provision, poll and commit one port of backlogged T-CONTs, then enable it."""
    await test.configure_port(port, gaps=gaps, gains=FAST_GAINS)
    await test.regs.write_port(port, regs.POLL, POLL_INTERVAL << 16 | POLL_SIZE)
    profiles = {onu: onu % 4 for onu in range(test.params.onus)}
    await test.provision(port, specs, onu_profiles=profiles)
    await test.regs.commit(1 << port)
    test.scoreboard.check(not test.model.commit_refused, f"stimulus: port {port} commit refused")
    await test.enable(port)


@pyuvm.test()
class FullPopulation(CqBaseTest):
    """Every T-CONT of two ports (one per engine) backlogged: a third with assured figures summing
    to half the frame, non-assured figures on many, weights 1 to 255, and polls to start the
    T-CONTs without a guarantee. After the first four lists every list grants at least 95% of its
    CAPACITY_UNITS.

    First design-review row 2 (capacity handed out at full population).
    """

    SEED = 161
    WATCHDOG_CYCLES = 2000000
    LISTS = 12
    WARMUP = 4

    async def body(self):
        params = self.params
        ports = [0, params.num_ports // 2]
        for port in ports:
            specs = backlogged_population(self.rng, params, params.tconts)
            await full_port(self, port, specs)
            self.logger.info(f"port {port}: {len(specs)} backlogged T-CONTs provisioned by cycle "
                             f"{self.ticker.cycle}")
        self.start_syncs({port: PERIOD for port in ports}, {})
        await measure_utilization(self, ports, self.LISTS, self.WARMUP)
        for port in ports:
            await check_states(self, port, range(0, params.tconts, 97))
            await self.check_counters(port)
