"""Profile sets and ONU profile indices through the commit."""

import pyuvm

from cqenv import CqBaseTest, TcontSpec
from cqenv.profiles import PROFILE_REFUSED, PROFILES, pack_profiles, shift_max
from cqmodel import regs

from top.profilecommon import (BurstWatch, check_figures, check_outcome, profile_port,
                               require_profile_input)
from top.topcommon import random_population

PERIOD = 4000
CYCLE_LOG2 = 2
ONUS = 8
TABLE_BUSY = 1

PLAIN = [(0, 0)] * 4
FEC_MIDDLE = [(0, 0), (0, 1), (0, 1), (0, 0)]
FEC_ALL = [(0, 1)] * 4


class ProfileSwitches:
    """Frames of the lists at which the testbench's active profile set of a port changed."""

    def __init__(self, test, port):
        self.frames = []
        self.last = repr(test.scoreboard.profiles.active[port])

        def on_list(list_port, frame_list, start, end):
            now = repr(test.scoreboard.profiles.active[port])
            if list_port == port and now != self.last:
                self.frames.append(frame_list.frame)
                self.last = now

        test.scoreboard.list_hooks.append(on_list)


class ProfileTest(CqBaseTest):
    async def after_boundary(self, port):
        """Return just after a sync that queued a list opening a DBA cycle."""
        length = 1 << CYCLE_LOG2
        while True:
            await self.wait_sync(port, 8)
            if self.model.ports[port].frame_counter % length == 0:
                return

    async def onu_profiles_read(self, port, onus):
        return {onu: await self.regs.onu_read(port, onu) for onu in onus}


@pyuvm.test()
class ProfilesCommitWindow(ProfileTest):
    """A profile set written before a commit takes effect at its boundary and one written after
    cycle 1 of its check does not; lists keep the old set until that boundary. A rate shift is
    refused with PROFILE_REFUSED set. A set written without a commit never takes effect, and the
    next check sees it. ONU table writes answer busy inside the commit window and write neither
    field."""

    SEED = 421
    WATCHDOG_CYCLES = 400000

    async def body(self):
        require_profile_input(self)
        params = self.params
        port = 0
        onu_profiles = {onu: onu % 4 for onu in range(ONUS)}
        specs = random_population(self.rng, params, min(32, params.tconts), onus=ONUS, load=0.3)
        await profile_port(self, port, specs, PLAIN, (16, 16, 16, 16), onu_profiles,
                           ploam=(1,), cycle_log2=CYCLE_LOG2, expect="fits")
        switches = ProfileSwitches(self, port)
        watch = BurstWatch(self, [port])
        self.start_syncs({port: PERIOD}, {})
        await self.frames(port, 3)

        # Write a set before the commit and another one right after it
        await self.after_boundary(port)
        await self.regs.write_profiles(port, FEC_MIDDLE)
        await self.regs.write_gaps(port, (20, 30, 40, 50))
        commit_cycle = await self.regs.commit(1 << port, wait=False)
        commit_frame = self.model.ports[port].frame_counter
        _, late_cycle = await self.regs.write_profiles(port, FEC_ALL)
        await self.regs.write_gaps(port, (60, 70, 80, 90))
        self.logger.info(f"commit at cycle {commit_cycle}, later PROFILES write in cycle "
                         f"{late_cycle - commit_cycle} of the check")
        self.scoreboard.check(late_cycle - commit_cycle > 1,
                              f"stimulus: the later PROFILES write landed in cycle "
                              f"{late_cycle - commit_cycle} of the check")

        # A refused set leaves the shadow set as it was
        too_high = shift_max(params.variant) + 1
        await self.regs.write_profiles(port, [(too_high, 1), (0, 0), (0, 0), (0, 0)])
        flags = await self.regs.read(PROFILE_REFUSED)
        self.scoreboard.check(flags == 1 << port, f"PROFILE_REFUSED {flags:#x} after a shift of "
                                                  f"{too_high}")
        seen = await self.regs.read_port(port, PROFILES)
        self.scoreboard.check(seen == pack_profiles(FEC_ALL), f"shadow PROFILES {seen:#x} after "
                                                              f"the refused write")
        await self.regs.write(PROFILE_REFUSED, 1 << port)

        # Table 4 answers busy in the window and writes nothing
        result = await self.regs.onu_write(port, 5, profile=3, ploam=1)
        self.scoreboard.check(result == TABLE_BUSY, f"ONU write in the commit window answered {result}")
        before = await self.onu_profiles_read(port, [5])
        await self.ticker.until(commit_cycle + params.check_cycles + 4)
        await check_outcome(self, port, "fits", specs, onu_profiles, params.frame)
        onu5 = await self.regs.onu_read(port, 5)
        self.scoreboard.check(onu5 == before[5] and onu5[:2] == (1, 0),
                              f"ONU 5 (shadow, PLOAM, active) {onu5} after a busy write")

        # The old set holds until the boundary
        await self.frames(port, 1 << CYCLE_LOG2)
        await self.frames(port, 2)
        later = [frame for frame in switches.frames if frame > commit_frame]
        self.logger.info(f"active set changed at lists {switches.frames}, the commit written in "
                         f"frame {commit_frame}")
        self.scoreboard.check(len(later) == 1 and later[0] % (1 << CYCLE_LOG2) == 0,
                              f"profile set switched at lists {later} after the commit, want one "
                              f"boundary")
        active = self.scoreboard.profiles.active[port]
        self.scoreboard.check(active.gaps == [20, 30, 40, 50] and active.fec == [0, 1, 1, 0],
                              f"the commit took {active}, not the set written before it")
        watch.reached("a FEC burst after the commit", watch.fec_bursts > 0)
        onus = await self.onu_profiles_read(port, range(ONUS))
        for onu, (shadow, _, active_index) in onus.items():
            self.scoreboard.check(shadow == active_index == onu_profiles[onu],
                                  f"ONU {onu} shadow {shadow} active {active_index} after the copy")
        result = await self.regs.onu_write(port, 5, profile=3, ploam=0)
        self.scoreboard.check(result == 0, f"ONU write after the copy answered {result}")

        # A set written without a commit stays in the shadow over two boundaries
        fec_seen = watch.fec_bursts
        switched = len(switches.frames)
        await self.frames(port, 2 << CYCLE_LOG2)
        self.scoreboard.check(len(switches.frames) == switched,
                              f"profile set switched without a commit at lists "
                              f"{switches.frames[switched:]}")
        self.scoreboard.check(watch.fec_bursts > fec_seen, "stimulus: no FEC burst without a commit")
        seen = await self.regs.read_port(port, PROFILES)
        self.scoreboard.check(seen == pack_profiles(FEC_ALL), f"shadow PROFILES {seen:#x}")

        # The next check sees it: a capacity that fits the committed set scales the new one
        active = self.scoreboard.profiles.active[port]
        onu_profiles[5] = 3
        _, _, overhead_old = check_figures(params, active, onu_profiles, specs, params.frame)
        shadow = self.scoreboard.profiles.shadow(port)
        _, _, overhead_new = check_figures(params, shadow, onu_profiles, specs, params.frame)
        fixed = sum(spec.entry.fixed_size for spec in specs)
        assured = sum(spec.entry.assured for spec in specs)
        capacity = fixed + assured + overhead_old
        self.logger.info(f"OH {overhead_old} with the active set, {overhead_new} with the shadow "
                         f"set, capacity {capacity}")
        self.scoreboard.check(overhead_new > overhead_old and capacity <= 0xFFFF,
                              "stimulus: the shadow set charges no more than the active one")
        await self.regs.write_port(port, regs.GUARANTEE, capacity | 32 << 16)
        await self.after_boundary(port)
        await self.regs.commit(1 << port)
        await check_outcome(self, port, "scaled", specs, onu_profiles, capacity)
        await self.frames(port, (1 << CYCLE_LOG2) + 1)
        await self.regs.read_counter(port, regs.ASSURED_SCALE)
        self.scoreboard.check(len(switches.frames) == switched + 1,
                              f"profile set switches at {switches.frames}")
        await self.check_counters(port)


@pyuvm.test()
class ProfilesCheckOverhead(ProfileTest):
    """The commit check charges each guaranteed ONU its own shadow profile, with parity where the
    profile has FEC: capacities at the edges between fits, scaled and refused, and ONUs moved
    between FEC and plain profiles between checks. Each outcome against the model and against
    the figures worked out from the profiles."""

    SEED = 422
    WATCHDOG_CYCLES = 400000

    async def body(self):
        require_profile_input(self)
        params = self.params
        port = params.num_ports - 1
        gaps = (20, 40, 60, 80)
        onu_profiles = {onu: onu % 4 for onu in range(ONUS)}
        specs = []
        for index in range(24):
            onu = index % ONUS
            specs.append(TcontSpec(index, 0x200 + index, onu,
                                   fixed_size=(300 + 37 * index) if index % 3 == 0 else 0,
                                   interval=1 + index % 4, assured=150 + 53 * index,
                                   maximum=2000 + 53 * index, weight=1 + index))
        await profile_port(self, port, specs, FEC_MIDDLE, gaps, onu_profiles, ploam=(2, 5),
                           cycle_log2=CYCLE_LOG2, expect="fits")
        self.start_syncs({port: PERIOD}, {})
        await self.frames(port, 2)
        fixed = sum(spec.entry.fixed_size for spec in specs)
        assured = sum(spec.entry.assured for spec in specs)

        # Outcome, edge the capacity sits on and its offset, ONUs moved to another profile first
        steps = [
            ("fits", "total", 0, {}),
            ("scaled", "total", -1, {}),
            ("scaled", "fixed", 0, {}),
            ("refused", "fixed", -1, {}),
            ("fits", "total", 0, {2: 1, 3: 0}),
            ("scaled", "total", -1, {4: 2, 7: 1}),
            ("refused", "fixed", -1, {}),
        ]
        for expect, edge, offset, moves in steps:
            for onu, profile in moves.items():
                result = await self.regs.onu_write(port, onu, profile=profile,
                                                   ploam=1 if onu in (2, 5) else 0)
                self.scoreboard.check(result == 0, f"ONU {onu} write answered {result}")
                onu_profiles[onu] = profile
            shadow = self.scoreboard.profiles.shadow(port)
            _, _, overhead = check_figures(params, shadow, onu_profiles, specs, params.frame)
            capacity = fixed + overhead + offset + (assured if edge == "total" else 0)
            self.logger.info(f"check built for {expect}: fixed {fixed}, assured {assured}, OH "
                             f"{overhead}, capacity {capacity}, ONU profiles {onu_profiles}")
            await self.regs.write_port(port, regs.GUARANTEE, capacity | 32 << 16)
            await self.after_boundary(port)
            await self.regs.commit(1 << port)
            await check_outcome(self, port, expect, specs, onu_profiles, capacity)
            await self.frames(port, (1 << CYCLE_LOG2) + 1)
            await self.regs.read_counter(port, regs.ASSURED_SCALE)
        await self.check_counters(port)
