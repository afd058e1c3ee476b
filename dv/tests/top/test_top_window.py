"""Guarantees over the averaging window with quiet windows, spill and poll grants."""

import pyuvm

from cqenv import CbrSource, CqBaseTest, TcontSpec
from cqmodel import regs

from top.topcommon import check_states

PERIOD = 4000
WINDOW = 8
IRQ_GUARANTEE_DROP = 1 << 6
GUARANTEED_ONUS = 6
DROP_ONUS = 3
GUARANTEED_PROFILE = 3
GAPS = (40, 64, 100, 128)
INTERVALS = (1, 2, 3, 5, 7, 8)

# Units the committed guarantees leave free in a plain frame of port 0
SLACK = 2500

# Poll size and interval of port 0
POLL_SIZE = 400
POLL_INTERVAL = 2

# Quiet windows per port: (window number, frame in the window) -> (start, length); a
# negative start counts back from the frame end
RESTORE_WINDOWS = {
    (1, 1): (0, 9000),
    (2, 1): (15000, 12000),
    (2, 4): (-10000, 10000),
    (3, 1): (-6000, 14000),
    (4, 1): (10000, 20000),
    (5, 7): (-12000, 20000),
}
# Port 1 loses its room for ten frames, longer than a window, from frame 1 of window 1
DROP_FRAMES = 10
DROP_WINDOWS = {divmod(WINDOW + frame, WINDOW): (3000, 30000)
                for frame in range(1, 1 + DROP_FRAMES)}

# Windows after which port 0 must have restored every guarantee, and the one whose last frame
# leaves a carry to the next window
RESTORED = (1, 2, 3, 4, 6)
CARRIED = 5
WINDOWS = 8


def guaranteed_specs(rng, params, room, onus, per_onu, first_alloc_id, smallest=1000):
    """`per_onu` guaranteed T-CONTs on each of `onus` ONUs, fixed sizes at intervals from 1 to 8
    on every second one, figures of at least `smallest` units that sum to `room`, and no surplus
    (maximum 0)."""
    count = onus * per_onu
    spread = room - count * smallest
    cuts = sorted(rng.sample(range(1, spread), count - 1))
    shares = [smallest + high - low for low, high in zip([0] + cuts, cuts + [spread])]
    specs = []
    for number, share in enumerate(shares):
        fixed_size = 0
        interval = 1
        if number % 2 == 0:
            interval = INTERVALS[number // 2 % len(INTERVALS)]
            fixed_size = min(share // 2, params.max_grant)
        specs.append(TcontSpec(number, first_alloc_id + number, number // per_onu,
                               fixed_size=fixed_size, interval=interval,
                               assured=share - fixed_size, maximum=0,
                               source=CbrSource(max(1, share - fixed_size))))
    return specs


@pyuvm.test()
class AveragingWindow(CqBaseTest):
    """Port 0 has its guarantees committed at the check's limit with SLACK words to spare, poll
    grants every second frame, best-effort T-CONTs that take what is left, and quiet windows of
    ranging lengths, one spilling into the next frame and one into the next window: the carry
    restores every guarantee within the window. Port 1 has scaled guarantees and quiet windows
    that leave no room for ten frames: every unit the carry cannot hold, and every carry held
    through a whole window, is counted in GUARANTEE_DROPS and raises IRQ.GUARANTEE_DROP.

    Design-review row on the averaging window.
    """

    SEED = 171
    WATCHDOG_CYCLES = 600000

    async def body(self):
        params = self.params
        frame = params.frame
        charged = GAPS[GUARANTEED_PROFILE] + params.ploamu
        overhead = GUARANTEED_ONUS * charged

        # Port 0: guarantees at the check's limit, poll and best-effort T-CONTs
        capacity0 = frame - SLACK
        restore = guaranteed_specs(self.rng, params, capacity0 - overhead, GUARANTEED_ONUS, 2,
                                   0x400)
        polled = [TcontSpec(12 + number, 0x440 + number, GUARANTEED_ONUS + number,
                            maximum=0 if number < 2 else 3000, weight=0 if number < 2 else 10,
                            source=CbrSource(50)) for number in range(4)]
        besteffort = [TcontSpec(16 + number, 0x450 + number, GUARANTEED_ONUS + 4 + number,
                                maximum=6000, weight=20, source=CbrSource(9000))
                      for number in range(4)]
        # Port 1: three large guarantees 500 units over the limit, so they are scaled
        capacity1 = frame - 1500
        drop = guaranteed_specs(self.rng, params, capacity1 - DROP_ONUS * charged + 500, DROP_ONUS,
                                1, 0x800, smallest=8000)
        self.guaranteed = {0: restore, 1: drop}

        profiles = {onu: GUARANTEED_PROFILE for onu in range(GUARANTEED_ONUS)}
        profiles.update({onu: 0 for onu in range(GUARANTEED_ONUS, GUARANTEED_ONUS + 8)})
        await self.configure_port(0, cycle_log2=1, gaps=GAPS, capacity=capacity0)
        await self.configure_port(1, cycle_log2=3, gaps=GAPS, capacity=capacity1)
        await self.regs.write_port(0, regs.POLL, POLL_INTERVAL << 16 | POLL_SIZE)
        await self.provision(0, restore + polled + besteffort, onu_profiles=profiles,
                             ploam=range(GUARANTEED_ONUS))
        await self.provision(1, drop, onu_profiles={onu: GUARANTEED_PROFILE
                                                    for onu in range(DROP_ONUS)},
                             ploam=range(DROP_ONUS))
        await self.regs.commit(0b11)
        model = self.model
        self.scoreboard.check(not model.commit_refused & 3 and not model.commit_scaled & 1
                              and model.commit_scaled & 2,
                              f"stimulus: commit refused {model.commit_refused:#x}, scaled "
                              f"{model.commit_scaled:#x}; the case needs port 0 plain, port 1 "
                              f"scaled")
        self.logger.info(f"port 0 guarantees {capacity0 - overhead} units with {overhead} charged "
                         f"overhead, {SLACK} spare; port 1 assured scale "
                         f"{model.ports[1].pending_scale}")
        await self.regs.write(regs.IRQ_ENABLE, IRQ_GUARANTEE_DROP)
        await self.enable(0, 1)
        await self.enable(1, 3)

        # Follow the units each guaranteed T-CONT is owed and gets, list by list
        self.watch()
        self.start_syncs({0: PERIOD, 1: PERIOD}, {1: PERIOD // 2})
        await self.frames_all((0, 1), 2)
        await self.check_irq()
        self.base = (self.model.ports[0].frame_counter // WINDOW + 1) * WINDOW
        self.logger.info(f"windows counted from frame {self.base}")

        # Arm each quiet window before the sync that queues its frame
        schedules = {0: RESTORE_WINDOWS, 1: DROP_WINDOWS}
        last = self.base + WINDOWS * WINDOW
        while self.model.ports[0].frame_counter < last:
            await self.wait_sync(0, 100)
            for port, schedule in schedules.items():
                target = self.model.ports[port].frame_counter + 1
                key = divmod(target - self.base, WINDOW)
                if target >= self.base and key in schedule:
                    await self.arm(port, target, *schedule[key])
            if self.model.ports[0].frame_counter == self.base + 2 * WINDOW:
                await self.check_irq()
        await self.frames_all((0, 1), 2)

        # Carry restored within each window on port 0, drops counted on port 1
        self.check_restored()
        for port in (0, 1):
            await self.check_counters(port)
            await check_states(self, port, [spec.index for spec in self.guaranteed[port]])
        await self.check_irq()
        self.check_counted()
        windows = self.scoreboard.window.windows
        self.scoreboard.check(all(windows[port] >= WINDOWS for port in (0, 1)),
                              f"averaging windows checked per port {dict(windows)}, "
                              f"expected {WINDOWS} or more each")

    async def arm(self, port, target, start, length):
        """Arm a quiet window; a negative start counts back from the frame end."""
        if start < 0:
            start += self.params.frame
        await self.regs.write_port(port, regs.QUIET_FRAME, target & 0xFFFF)
        await self.regs.write_port(port, regs.QUIET_WINDOW, length << 16 | start)
        spill = max(start + length - self.params.frame, 0)
        self.logger.info(f"port {port} quiet window armed for frame {target}: start {start}, "
                         f"length {length}, spill {spill}")

    def watch(self):
        """Keep, per port and guaranteed T-CONT, the units it was owed and not granted from its
        first grant on, PLOAMu left out, next to the model's carry and GUARANTEE_DROPS after
        the same computation."""
        self.owed = {port: {} for port in (0, 1)}
        self.history = {port: [] for port in (0, 1)}
        self.polls = 0
        polled_only = {0x440, 0x441}
        ploamu = self.params.ploamu

        def collect(port, frame_list, start, end):
            if frame_list.missed:
                self.scoreboard.check(not self.owed[port], f"port {port} list {frame_list.frame} "
                                                           f"missed")
                return
            units = {}
            for record in frame_list.records:
                units[record.alloc_id] = units.get(record.alloc_id, 0) + record.size - (
                    ploamu if record.ploam else 0)
            if port == 0:
                self.polls += sum(units.get(alloc_id) == POLL_SIZE for alloc_id in polled_only)
            scale = self.model.ports[port].counters["ASSURED_SCALE"]
            owed = self.owed[port]
            for spec in self.guaranteed[port]:
                entry = spec.entry
                if entry.alloc_id not in owed and entry.alloc_id not in units:
                    continue
                computation, behind = owed.get(entry.alloc_id, (0, 0))
                fixed = entry.fixed_size if computation % (entry.fixed_interval + 1) == 0 else 0
                behind += fixed + ((entry.assured * scale) >> 16) - units.get(entry.alloc_id, 0)
                owed[entry.alloc_id] = (computation + 1, behind)
            facts = self.scoreboard.window.last_facts[port]
            states, drops = facts.states, facts.drops
            carries = {spec.entry.alloc_id: states[spec.index].carry
                       for spec in self.guaranteed[port] if states[spec.index] is not None}
            self.history[port].append((frame_list.frame, {alloc_id: behind for alloc_id, (_, behind)
                                                          in owed.items()}, carries, drops))

        self.scoreboard.list_hooks.append(collect)

    def check_restored(self):
        """Port 0: what a T-CONT is behind is its carry, and the carry is back to 0 at the end of
        every window that a quiet window or spill does not reach past."""
        behind_lists = 0
        for frame_number, owed, carries, drops in self.history[0]:
            behind = {alloc_id: units for alloc_id, units in owed.items() if units}
            behind_lists += bool(behind)
            window, position = divmod(frame_number - self.base, WINDOW)
            if behind:
                self.logger.info(f"port 0 list {frame_number} (window {window}, frame {position}): "
                                 f"owed and not granted {behind}")
            carried = all(owed[alloc_id] == carries.get(alloc_id, 0) for alloc_id in owed)
            self.scoreboard.check(carried and drops == 0,
                                  f"port 0 list {frame_number}: owed and not granted {behind}, "
                                  f"carry {carries}, GUARANTEE_DROPS {drops}")
            if position == WINDOW - 1 and window in RESTORED:
                self.scoreboard.check(not behind, f"port 0 window {window} ends with guarantees "
                                                  f"not restored: {behind}")
            if position == WINDOW - 1 and window == CARRIED:
                self.scoreboard.check(behind, f"stimulus: port 0 window {window} ends with no "
                                              f"carry")
        self.scoreboard.check(behind_lists >= len(RESTORED),
                              f"stimulus: port 0 fell behind its guarantees in only "
                              f"{behind_lists} lists")
        self.scoreboard.check(self.polls >= 2 * WINDOWS,
                              f"stimulus: only {self.polls} poll grants")
        self.logger.info(f"port 0 behind its guarantees in {behind_lists} lists, restored by the "
                         f"end of windows {RESTORED}, longest run of lists with a carry "
                         f"{self.longest_carry(0)}, {self.polls} poll grants of {POLL_SIZE} "
                         f"words")

    def longest_carry(self, port):
        """The most consecutive lists after which one guaranteed T-CONT had a carry."""
        longest, runs = 0, {}
        for _, _, carries, _ in self.history[port]:
            for alloc_id, carry in carries.items():
                runs[alloc_id] = runs.get(alloc_id, 0) + 1 if carry else 0
                longest = max(longest, runs[alloc_id])
        return longest

    def check_counted(self):
        """Port 1: after every list, the units owed and neither granted nor carried are exactly
        the units GUARANTEE_DROPS has counted."""
        for frame_number, owed, carries, drops in self.history[1]:
            missing = sum(owed[alloc_id] - carries.get(alloc_id, 0) for alloc_id in owed)
            self.scoreboard.check(missing == drops, f"port 1 list {frame_number}: {missing} owed "
                                                    f"units neither granted nor carried, "
                                                    f"GUARANTEE_DROPS {drops}")
        frame_number, _, carries, drops = self.history[1][-1]
        self.logger.info(f"port 1 after list {frame_number}: GUARANTEE_DROPS {drops}, all of them "
                         f"owed units neither granted nor carried; carry {carries}")
        model = self.model
        self.scoreboard.check(drops > 0, "stimulus: port 1 dropped no guaranteed unit")

        # Carries held through a whole window counted, and none left once room returns
        aged = self.scoreboard.window.aged[1]
        longest = self.longest_carry(1)
        self.logger.info(f"port 1: {aged} units dropped from carries held through a window, "
                         f"longest run of lists with a carry {longest}")
        self.scoreboard.check(aged > 0, "stimulus: no carry of port 1 was held through a window")
        self.scoreboard.check(not any(carries.values()), f"port 1 ends with carry {carries}")
        self.scoreboard.check(model.irq_status & IRQ_GUARANTEE_DROP and model.irq_line(),
                              "IRQ.GUARANTEE_DROP not set or o_irq not expected high")
        self.scoreboard.check(not model.ports[0].counters["GUARANTEE_DROPS"],
                              "port 0 dropped guaranteed units")
