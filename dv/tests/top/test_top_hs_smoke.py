"""ONUs at the three rates of the 25G/50G variant, with and without FEC."""

import cocotb
import pyuvm

from cqenv import CqBaseTest
from cqenv.profiles import PROFILE_REFUSED, PROFILES, pack_profiles
from cqmodel import regs

from top.profilecommon import BurstWatch, profile_port, require_profile_input, scale_sources
from top.topcommon import check_states, random_population

PERIOD = 4000
ONUS = 12

# Every pair of rate shift and FEC enable appears on one of the two ports
SETUPS = {
    0: dict(profiles=[(0, 0), (1, 0), (2, 0), (2, 1)], gaps=(12, 20, 28, 36), ploam=(1, 3, 6)),
    1: dict(profiles=[(0, 1), (1, 1), (2, 1), (1, 0)], gaps=(16, 16, 24, 24), ploam=(0, 2, 7)),
}


@pyuvm.test()
class HsLists(CqBaseTest):
    """Two ports, one per engine, with ONUs at rate shifts 0, 1 and 2 with and without FEC, PLOAM
    requests on some of them, random guaranteed and surplus T-CONTs whose ONUs send words at
    their rate, and DBRu reports in words. Every list is compared with the model."""

    SEED = 411
    WATCHDOG_CYCLES = 250000
    FRAMES = 12

    async def body(self):
        require_profile_input(self)
        params = self.params
        onus = min(ONUS, params.onus)
        onu_profiles = {onu: onu % 4 for onu in range(onus)}
        population = {}
        for port, setup in SETUPS.items():
            specs = random_population(self.rng, params, min(40, params.tconts), onus=onus, load=0.4,
                                      first_alloc_id=0x100 + 0x400 * port)
            shifts = [shift for shift, _ in setup["profiles"]]
            scale_sources(params, specs, lambda onu: shifts[onu_profiles.get(onu, 0)])
            await profile_port(self, port, specs, setup["profiles"], setup["gaps"], onu_profiles,
                               ploam=setup["ploam"], cycle_log2=port)
            population[port] = specs
        watch = BurstWatch(self, SETUPS)
        self.start_syncs({port: PERIOD for port in SETUPS}, {1: PERIOD // 2})
        for frame in range(self.FRAMES):
            await self.frames_all(list(SETUPS), 1)
            if frame == 4:
                await self.send_reports(population)
            self.logger.info(f"{frame + 1} of {self.FRAMES} frames: shifts {sorted(watch.shifts)}, "
                             f"FEC bursts {watch.fec_bursts}, records after parity "
                             f"{watch.parity_records}")
        watch.reached("rate shifts 0, 1 and 2", watch.shifts == {0, 1, 2})
        watch.reached("a record placed after a whole codeword", watch.parity_records > 0)
        watch.reached("a PLOAMu in a FEC burst", watch.fec_ploam > 0)
        for port in SETUPS:
            await check_states(self, port, range(0, 40, 5))
            await self.check_counters(port)

    async def send_reports(self, population):
        """Report the queue of every status-reporting T-CONT in 4-byte words, between two
        computations of its port."""
        for port, specs in population.items():
            await self.settle(port)
            queues = self.env.deframer.population(port).tconts
            first = self.ticker.cycle + 10
            reports = [(spec.alloc_id, queues[spec.alloc_id].queue, 0)
                       for spec in specs if spec.entry.reporting]
            self.env.reports.send_many(port, reports, first)
            self.logger.info(f"port {port}: {len(reports)} DBRu reports in words")


@pyuvm.test()
class HsRegisters(CqBaseTest):
    """ID and CONFIG0 of the 25G/50G variant, rate shifts up to 2 accepted and read back, a
    shift of 3 refused with PROFILE_REFUSED set and cleared."""

    SEED = 412
    WATCHDOG_CYCLES = 60000

    async def body(self):
        require_profile_input(self)
        config = await self.regs.read(regs.CONFIG0)
        self.scoreboard.check(config & 3 == 2, f"CONFIG0 {config:#x}, variant field not 2")
        await self.regs.read(regs.ID)
        for port in range(self.params.num_ports):
            value = pack_profiles([(2, 1), (1, 0), (0, 1), (2, 0)])
            await self.regs.write_port(port, PROFILES, value)
            seen = await self.regs.read_port(port, PROFILES)
            self.scoreboard.check(seen == value, f"port {port} PROFILES {seen:#x}, written {value:#x}")
        await self.regs.write_port(0, PROFILES, pack_profiles([(0, 0), (3, 1), (0, 0), (0, 0)]))
        await self.regs.read_port(0, PROFILES)
        flags = await self.regs.read(PROFILE_REFUSED)
        self.scoreboard.check(flags == 1, f"PROFILE_REFUSED {flags:#x}, want port 0 only")
        await self.regs.write(PROFILE_REFUSED, 1)
        await self.regs.read(PROFILE_REFUSED)


@pyuvm.test()
class HsResetMidTraffic(CqBaseTest):
    """Reset while ONUs at every rate send FEC bursts, with a PROFILES write presented through
    the release and taken in the first cycle after it; the profile registers, the ONU table and
    the active profiles return to their reset values, and a fresh provisioning's lists match."""

    SEED = 413
    WATCHDOG_CYCLES = 250000

    async def body(self):
        require_profile_input(self)
        params = self.params
        onus = min(ONUS, params.onus)
        onu_profiles = {onu: onu % 4 for onu in range(onus)}
        for round_number in range(2):
            for port, setup in SETUPS.items():
                specs = random_population(self.rng, params, min(30, params.tconts), onus=onus,
                                          load=0.4, first_alloc_id=0x100 + 0x400 * port)
                shifts = [shift for shift, _ in setup["profiles"]]
                scale_sources(params, specs, lambda onu: shifts[onu_profiles.get(onu, 0)])
                await profile_port(self, port, specs, setup["profiles"], setup["gaps"],
                                   onu_profiles, ploam=setup["ploam"], cycle_log2=round_number)
            self.start_syncs({port: PERIOD for port in SETUPS}, {1: 1300})
            await self.frames_all(list(SETUPS), 3)
            if round_number:
                break

            # Reset in the middle of a frame, with a write presented through the release
            await self.wait_sync(0, 30)
            self.dut.i_rst_n.value = 0
            self.stop_agents()
            self.logger.info(f"reset asserted at cycle {self.ticker.cycle}")
            await self.ticker.wait(3)
            self.scoreboard.reset()
            value = pack_profiles([(1, 1), (2, 0), (0, 1), (2, 1)])
            write = cocotb.start_soon(self.regs.write_port(1, PROFILES, value))
            await self.ticker.wait(3)
            self.dut.i_rst_n.value = 1
            self.reset_release = self.ticker.cycle
            _, cycle = await write
            self.logger.info(f"PROFILES write taken {cycle - self.reset_release} cycles after release")
            seen = await self.regs.read_port(1, PROFILES)
            self.scoreboard.check(seen == value, f"PROFILES {seen:#x} after the write in the first "
                                                 f"cycle, written {value:#x}")
            await self.regs.read_port(0, PROFILES)
            await self.regs.read(PROFILE_REFUSED)
            await self.wait_init()
            for port in SETUPS:
                await self.check_counters(port)
                for onu in range(0, onus, 3):
                    await self.regs.onu_read(port, onu)
        self.logger.info("traffic after reset matches the model")
