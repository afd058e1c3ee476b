"""Main path end to end on one port with a few hundred T-CONTs."""

import pyuvm

from cqenv import CqBaseTest
from cqenv.env import longest_computation
from cqmodel import regs

from top.test_top_smoke import SmokeAddressMap, SmokeTables
from top.topcommon import check_states, random_population, standard_port

# Keep several T-CONTs on each ONU, so that a burst carries several allocations
ONUS = 32


def sync_period(params):
    """Sync period with 2,700 clock cycles after the longest computation for the list and the
    bursts."""
    return longest_computation(params) + 2700


@pyuvm.test()
class MainPathOnePort(CqBaseTest):
    """Fixed intervals 1 to 8 and assured figures on one port, ONU traffic, exact lists for 12 frames.

    Design-review row 4 (fixed intervals) at moderate load.
    """

    SEED = 11

    @property
    def WATCHDOG_CYCLES(self):
        return 24 * sync_period(self.params)

    async def body(self):
        params = self.params
        period = sync_period(params)
        count = min(params.tconts - 16, 240)
        onus = min(ONUS, params.onus)
        specs = random_population(self.rng, params, count, onus=onus, load=0.7)
        gaps = (40, 64, 100, 128)
        profiles = {onu: onu % 4 for onu in range(onus)}
        await standard_port(self, 0, specs, cycle_log2=1, gaps=gaps, profiles=profiles,
                            ploam=(1, 5))
        self.logger.info(f"provisioned {count} T-CONTs on {onus} ONUs of port 0, "
                         f"sync period {period}")
        self.start_syncs({0: period, 1: period}, {1: 1700})
        await self.frames(0, 6)

        # Change ONU profiles and PLOAM requests between computations
        await self.settle(0)
        for onu in range(0, onus, 3):
            await self.regs.onu_write(0, onu, (onu + 1) % 4, onu % 2)
        await self.frames(0, 6)
        await check_states(self, 0, range(count))
        await self.check_counters(0)
        await self.regs.read(regs.IRQ_STATUS)
        self.logger.info("main path lists and state match the model")


@pyuvm.test()
class Oversubscribed(CqBaseTest):
    """Fixed intervals 1 to 8 under oversubscription: refusals, carry, and bursts trimmed or deferred.

    Design-review row 4.
    """

    SEED = 12

    @property
    def WATCHDOG_CYCLES(self):
        return 24 * sync_period(self.params)

    async def body(self):
        params = self.params
        period = sync_period(params)
        count = min(params.tconts - 16, 240)
        onus = min(ONUS, params.onus)
        specs = random_population(self.rng, params, count, onus=onus, load=1.4, fixed_share=0.6)
        await self.configure_port(0, cycle_log2=0, gaps=(64, 64, 64, 64), reserve=300,
                                  capacity=0xFFFF)
        await self.provision(0, specs)
        await self.regs.commit(1)
        self.scoreboard.check(not self.model.commit_refused, "stimulus: the commit was refused")
        await self.enable(0)
        self.logger.info(f"provisioned {count} T-CONTs on {onus} ONUs of port 0, "
                         f"sync period {period}")
        self.start_syncs({0: period}, {})
        await self.frames(0, 10)
        await check_states(self, 0, range(0, count, 23))
        await self.check_counters(0)
        self.logger.info("oversubscribed lists match the model")


# Run the smoke address map and table commands on the main rows' builds too, which no smoke row
# shares, because their register file and table engine are built with their own parameters
@pyuvm.test()
class MainAddressMap(SmokeAddressMap):
    """SLVERR, read-only and strobed writes and back-to-back accesses on this build."""


@pyuvm.test()
class MainTables(SmokeTables):
    """Bad commands, map, ONU configuration and SLA table commands on this build."""
