"""FEC on burst profiles of the XGS-PON and GPON variants."""

import pyuvm

from cqenv import CbrSource, CqBaseTest, TcontSpec
from cqenv.profiles import PROFILE_REFUSED, PROFILES, codeword, fec_length, pack_profiles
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


@pyuvm.test()
class FecTrim(CqBaseTest):
    """Three unscaled guaranteed T-CONTs of 40% of the frame each on ONU 0, whose profile has FEC
    and whose PLOAM request is set, and one small guaranteed T-CONT on each of ONUs 1 and 2. ONU
    0's burst never fits, so wherever it is placed it is trimmed, ends at most one parity block
    before the frame end, and every later burst of the frame is deferred."""

    SEED = 403
    WATCHDOG_CYCLES = 200000
    FRAMES = 12
    BIG_ONU = 0
    SMALL_ONUS = (1, 2)

    async def body(self):
        require_profile_input(self)
        params = self.params
        share = min(params.frame * 2 // 5, params.max_grant - params.ploamu)
        specs = [TcontSpec(index, 0x200 + index, self.BIG_ONU, assured=share, maximum=share,
                           source=CbrSource(share)) for index in range(3)]
        for number, onu in enumerate(self.SMALL_ONUS):
            specs.append(TcontSpec(3 + number, 0x280 + number, onu, assured=1000, maximum=1000,
                                   source=CbrSource(1000)))
        setup = dict(profiles=[(0, 0), (0, 1), (0, 1), (0, 0)], gaps=(16, 24, 8, 32))
        onu_profiles = {self.BIG_ONU: 1, 1: 0, 2: 2}

        # Leave the guarantees unscaled so that ONU 0 asks for more than the frame
        await profile_port(self, 0, specs, setup["profiles"], setup["gaps"], onu_profiles,
                           ploam=(self.BIG_ONU,), capacity=0xFFFF, expect="fits")
        self.logger.info(f"ONU {self.BIG_ONU}: 3 x {share} assured units with FEC on a frame of "
                         f"{params.frame}")
        watch = BurstWatch(self, {0: setup})
        onu_of = {spec.alloc_id: spec.onu for spec in specs}
        self.trims = 0
        self.deferrals = 0
        self.scoreboard.list_hooks.append(lambda *event: self.on_list(watch, onu_of, *event))
        self.start_syncs({0: PERIOD}, {})
        for frame in range(self.FRAMES):
            await self.frames(0, 1)
            self.logger.info(f"{frame + 1} of {self.FRAMES} frames: {self.trims} trimmed FEC "
                             f"bursts, {self.deferrals} of them followed by deferred bursts")
        watch.reached("a trimmed burst with FEC", self.trims > 0)
        watch.reached("a burst deferred after a trimmed burst with FEC", self.deferrals > 0)

        # Every burst missing after a trim was counted as deferred, as in the model
        await self.settle(0)
        deferred = await self.regs.read_counter(0, regs.DEFERRED_BURSTS)
        self.scoreboard.check(deferred >= self.deferrals,
                              f"DEFERRED_BURSTS {deferred}, {self.deferrals} lists with a burst "
                              f"deferred after a trim")
        await check_states(self, 0, range(len(specs)))
        await self.check_counters(0)

    def on_list(self, watch, onu_of, port, frame_list, start_cycle, end_cycle):
        """Check ONU 0's trimmed burst and the deferral of the bursts behind it."""
        if port != 0 or frame_list.missed:
            return
        params = self.params
        profiles = self.scoreboard.profiles.active[port]
        bursts = watch.bursts(port, frame_list)
        onus = [onu for onu, _ in bursts]
        where = f"port {port} list {frame_list.frame}"
        if self.BIG_ONU not in onus:
            return
        position = onus.index(self.BIG_ONU)
        records = bursts[position][1]
        profile = records[0].profile
        shift = profiles.shifts[profile]
        _, parity = codeword(params, shift)
        data = sum(record.size for record in records)
        end = records[0].start + fec_length(params, shift, profiles.fec[profile], data)
        self.scoreboard.check(profiles.fec[profile], f"{where}: ONU {self.BIG_ONU} burst on "
                                                     f"profile {profile} without FEC")

        # Trimmed to the frame end, at most one parity block short of it
        self.scoreboard.check(params.frame - parity <= end <= params.frame,
                              f"{where}: trimmed ONU {self.BIG_ONU} burst ends at {end}, outside "
                              f"[{params.frame - parity}, {params.frame}]")
        self.trims += 1

        # Every later burst of the frame deferred
        self.scoreboard.check(position == len(bursts) - 1,
                              f"{where}: bursts of ONUs {onus[position + 1:]} placed after the "
                              f"trimmed ONU {self.BIG_ONU} burst")
        if any(onu not in onus for onu in self.SMALL_ONUS):
            self.deferrals += 1
