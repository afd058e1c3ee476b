"""Every port of the build at a small population."""

import pyuvm

from cqenv import CqBaseTest
from cqenv.env import longest_computation
from cqmodel import regs

from top.topcommon import check_states, random_population, standard_port


def sync_period(params):
    """Sync period in which each engine can finish the longest computation of every port it serves,
    and 4,000 clock cycles at the least."""
    ports_per_engine = params.num_ports - params.num_ports // 2
    return max(4000, ports_per_engine * longest_computation(params) + 1000)


@pyuvm.test()
class AllPorts(CqBaseTest):
    """Each port with its own population, profile gaps, DBA cycle length and sync phase; exact lists."""

    SEED = 21
    ALIGNED = False

    @property
    def WATCHDOG_CYCLES(self):
        return 25 * sync_period(self.params)

    async def body(self):
        params = self.params
        ports = params.num_ports
        period = sync_period(params)
        count = min(24, params.tconts)
        periods = {}
        phases = {}
        populations = {}
        for port in range(ports):
            specs = random_population(self.rng, params, count, onus=min(8, params.onus), load=0.5)
            populations[port] = specs
            gaps = tuple(self.rng.randrange(8, 200) for _ in range(4))
            profiles = {onu: self.rng.randrange(4) for onu in range(min(8, params.onus))}
            await standard_port(self, port, specs, cycle_log2=(2 + port) % 4, gaps=gaps,
                                profiles=profiles, ploam=(port % 8,))
            periods[port] = period if self.ALIGNED else period + 100 * port
            phases[port] = 0 if self.ALIGNED else (period * port) // ports
        self.logger.info(f"{ports} ports provisioned with {count} T-CONTs each, sync period "
                         f"{period}")
        self.start_syncs(periods, phases)
        await self.frames_all(range(ports), 8)
        for port in range(ports):
            await check_states(self, port, range(0, count, 5))
            await self.check_counters(port)
        await self.regs.read(regs.IRQ_STATUS)
        self.logger.info("every port matches the model")


@pyuvm.test()
class AllPortsAligned(AllPorts):
    """Every port syncs in the same clock cycle, so each engine queues its ports' requests."""

    SEED = 22
    ALIGNED = True
