"""FEC on burst profiles of the XGS-PON and GPON variants."""

import pyuvm

from cqenv import CqBaseTest, TcontSpec
from cqenv.profiles import PROFILE_REFUSED, PROFILES, pack_profiles
from cqmodel import regs

from top.profilecommon import BurstWatch, profile_port, require_profile_input
from top.topcommon import check_states, random_population

PERIOD = 4000


@pyuvm.test()
class FecLists(CqBaseTest):
    """Two ports, one per engine: port 0 with FEC on two of its four profiles, port 1 with FEC on
    every profile, PLOAM requests on FEC ONUs, random guaranteed and surplus T-CONTs. Every list
    is compared with the model, and record starts in FEC bursts with the parity rule."""

    SEED = 401
    WATCHDOG_CYCLES = 200000
    FRAMES = 10

    async def body(self):
        require_profile_input(self)
        params = self.params
        onus = min(10, params.onus)
        setups = {
            0: dict(profiles=[(0, 0), (0, 1), (0, 1), (0, 0)], gaps=(16, 24, 8, 32), ploam=(1, 2, 4)),
            1: dict(profiles=[(0, 1)] * 4, gaps=(8, 12, 16, 20), ploam=(3,)),
        }
        for port, setup in setups.items():
            specs = random_population(self.rng, params, min(40, params.tconts), onus=onus, load=0.4,
                                      first_alloc_id=0x100 + 0x400 * port)
            onu_profiles = {onu: onu % 4 for onu in range(onus)}
            await profile_port(self, port, specs, setup["profiles"], setup["gaps"], onu_profiles,
                               ploam=setup["ploam"], cycle_log2=port)
        watch = BurstWatch(self, setups)
        self.start_syncs({port: PERIOD for port in setups}, {1: PERIOD // 2})
        for frame in range(self.FRAMES):
            await self.frames_all(list(setups), 1)
            self.logger.info(f"{frame + 1} of {self.FRAMES} frames: FEC bursts {watch.fec_bursts}, "
                             f"records after parity {watch.parity_records}")
        watch.reached("a record placed after a whole codeword", watch.parity_records > 0)
        watch.reached("a PLOAMu in a FEC burst", watch.fec_ploam > 0)
        for port in setups:
            await check_states(self, port, range(0, 40, 7))
            await self.check_counters(port)


@pyuvm.test()
class FecRegisters(CqBaseTest):
    """PROFILES read back, a rate shift above 0 refused with PROFILE_REFUSED set and cleared by
    writing one, the ONU table's shadow and active profile index around a commit, and ID and
    CONFIG0 of release 1.2."""

    SEED = 402
    WATCHDOG_CYCLES = 120000

    async def body(self):
        require_profile_input(self)
        params = self.params
        for address in (regs.ID, regs.CONFIG0, PROFILE_REFUSED):
            await self.regs.read(address)

        # Accepted sets read back as written
        for port in range(params.num_ports):
            value = pack_profiles([(0, port & 1), (0, 1), (0, 0), (0, 1)])
            await self.regs.write_port(port, PROFILES, value)
            seen = await self.regs.read_port(port, PROFILES)
            self.scoreboard.check(seen == value, f"port {port} PROFILES {seen:#x}, written {value:#x}")

        # Write a rate shift, which these variants refuse
        refused = pack_profiles([(0, 0), (1, 1), (0, 0), (0, 0)])
        await self.regs.write_port(1, PROFILES, refused)
        seen = await self.regs.read_port(1, PROFILES)
        self.scoreboard.check(seen != refused, f"port 1 PROFILES took the refused value {seen:#x}")
        flags = await self.regs.read(PROFILE_REFUSED)
        self.scoreboard.check(flags == 1 << 1, f"PROFILE_REFUSED {flags:#x}, want port 1 only")
        await self.regs.write(PROFILE_REFUSED, 0xFFFF)
        flags = await self.regs.read(PROFILE_REFUSED)
        self.scoreboard.check(flags == 0, f"PROFILE_REFUSED {flags:#x} after writing ones")

        # Shadow index of an ONU, active after the commit's computation starts
        spec = TcontSpec(2, 0x155, 3, assured=400, maximum=900)
        await self.configure_port(0, gaps=(10, 20, 30, 40), profiles=[(0, 0), (0, 1), (0, 1), (0, 0)])
        await self.provision(0, [spec], onu_profiles={3: 2}, ploam=(3,))
        shadow, ploam, active = await self.regs.onu_read(0, 3)
        self.scoreboard.check((shadow, ploam, active) == (2, 1, 0),
                              f"ONU 3 shadow {shadow}, PLOAM {ploam}, active {active} before the commit")
        await self.regs.commit(1)
        await self.enable(0)
        self.start_syncs({0: PERIOD}, {})
        await self.frames(0, 3)
        shadow, ploam, active = await self.regs.onu_read(0, 3)
        self.scoreboard.check((shadow, ploam, active) == (2, 1, 2),
                              f"ONU 3 shadow {shadow}, PLOAM {ploam}, active {active} after the commit")
