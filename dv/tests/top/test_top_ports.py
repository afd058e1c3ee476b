"""Every port of the build at a small population."""

import pyuvm

from cqenv import CqBaseTest
from cqmodel import regs

from top.test_top_smoke import SmokeAddressMap, SmokeTables
from top.topcommon import check_states, random_population, standard_port

PERIOD = 4000


@pyuvm.test()
class AllPorts(CqBaseTest):
    """Each port with its own population, profile gaps, DBA cycle length and sync phase; exact lists."""

    SEED = 21
    WATCHDOG_CYCLES = 100000
    ALIGNED = False

    async def body(self):
        params = self.params
        ports = params.num_ports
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
            periods[port] = PERIOD if self.ALIGNED else PERIOD + 100 * port
            phases[port] = 0 if self.ALIGNED else (PERIOD * port) // ports
        self.logger.info(f"{ports} ports provisioned with {count} T-CONTs each")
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


# Run the smoke address map and table commands on this build too, because its register file and
# table engine are built with their own parameters
@pyuvm.test()
class PortsAddressMap(SmokeAddressMap):
    """SLVERR, read-only and strobed writes and back-to-back accesses on this build."""


@pyuvm.test()
class PortsTables(SmokeTables):
    """Bad commands, map, ONU configuration and SLA table commands on this build."""
