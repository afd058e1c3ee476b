"""ONUs moved between rates in service, and FEC bursts in full frames, quiet windows and losses."""

import pyuvm

from cqenv import CbrSource, CqBaseTest, OnOffSource, TcontSpec
from cqmodel import regs

from top.forecastcommon import ForecastBench, forecast_spec, read_fc_counters
from top.profilecommon import BurstWatch, profile_port, require_profile_input, scale_sources
from top.topcommon import FAST_GAINS, backlogged_population, check_states, random_population

PERIOD = 4000
CYCLE_LOG2 = 1
ONUS = 8
GAPS = (16, 24, 32, 40)


class RateTest(CqBaseTest):
    async def after_boundary(self, port):
        """Return just after a sync that queued a list opening a DBA cycle."""
        while True:
            await self.wait_sync(port, 8)
            if self.model.ports[port].frame_counter % (1 << CYCLE_LOG2) == 0:
                return

    async def report_queue(self, port, spec):
        """Report the T-CONT's queue in 4-byte words between two computations of its port."""
        await self.settle(port)
        words = self.env.deframer.population(port).tconts[spec.alloc_id].queue
        self.env.reports.send(port, spec.alloc_id, min(words, (1 << 24) - 1), self.ticker.cycle + 10)
        self.logger.info(f"port {port} alloc-ID {spec.alloc_id} reports {words} words")

    async def commit_at_boundary(self, port, specs, onu_profiles):
        """Commit right after a boundary sync, so the commit is taken at the next one."""
        await self.after_boundary(port)
        await self.regs.commit(1 << port)
        refused = await self.regs.read(regs.COMMIT_REFUSED)
        self.scoreboard.check(not refused >> port & 1, f"stimulus: port {port} commit refused")


@pyuvm.test()
class RateMoveInService(RateTest):
    """ONU 1 carries a fixed, an assured and an estimated T-CONT and moves from 49.7664 Gb/s with
    FEC to 12.4416 Gb/s with FEC through a new profile index, to 24.8832 Gb/s through a new rate
    shift of its profile, and back to 49.7664 Gb/s without FEC, each at a commit. Its sources
    keep sending the same words, and a status-reporting T-CONT reports its backlog in words
    before each move. Every list is compared with the model across every boundary,
    and the moved T-CONTs' states, rescaled figures and holds included, after each move."""

    SEED = 441
    WATCHDOG_CYCLES = 600000

    async def body(self):
        require_profile_input(self)
        params = self.params
        port = 0
        profiles = [(0, 1), (1, 0), (2, 1), (0, 0)]
        onu_profiles = {onu: [0, 1, 3, 2][onu % 4] for onu in range(ONUS)}
        onu_profiles[1] = 0
        moved = [
            TcontSpec(0, 0x300, 1, fixed_size=600, interval=2, source=CbrSource(1200)),
            TcontSpec(1, 0x301, 1, assured=500, maximum=1400, weight=8, source=CbrSource(6000)),
            TcontSpec(2, 0x302, 1, maximum=2500, nonassured=400, weight=20,
                      source=OnOffSource(5000, 4, 3)),
            TcontSpec(3, 0x303, 1, maximum=900, weight=4, reporting=1, source=CbrSource(8000)),
        ]
        others = random_population(self.rng, params, 28, onus=ONUS, load=0.3, first_alloc_id=0x400)
        others = [spec for spec in others if spec.onu != 1]
        for number, spec in enumerate(others):
            spec.index = 4 + number
        scale_sources(params, others, lambda onu: profiles[onu_profiles[onu]][0])
        specs = moved + others
        await profile_port(self, port, specs, profiles, GAPS, onu_profiles, ploam=(1, 5),
                           cycle_log2=CYCLE_LOG2, gains=FAST_GAINS)
        watch = BurstWatch(self, [port])
        self.start_syncs({port: PERIOD}, {})
        await self.frames(port, 6)

        # Move through a new index, a new shift of the same profile, then to a plain profile
        steps = [
            ("index to profile 2 (12.4416 Gb/s, FEC)", {1: 2}, None),
            ("shift of profile 2 to 1 (24.8832 Gb/s, FEC)", {}, [(0, 1), (1, 0), (1, 1), (0, 0)]),
            ("index to profile 3 (49.7664 Gb/s, no FEC)", {1: 3}, None),
        ]
        for what, moves, new_profiles in steps:
            for onu, profile in moves.items():
                result = await self.regs.onu_write(port, onu, profile=profile, ploam=1)
                self.scoreboard.check(result == 0, f"ONU {onu} write answered {result}")
                onu_profiles[onu] = profile
            if new_profiles is not None:
                response, _ = await self.regs.write_profiles(port, new_profiles)
                self.scoreboard.check(response == 0, f"PROFILES write answered {response}")
            await self.report_queue(port, moved[3])
            await self.commit_at_boundary(port, specs, onu_profiles)
            self.logger.info(f"ONU 1 moves: {what}, commit taken at the next boundary")
            await self.frames(port, (1 << CYCLE_LOG2) + 1)
            await check_states(self, port, range(4))
            await self.frames(port, 2 << CYCLE_LOG2)
            await check_states(self, port, range(4))
            self.logger.info(f"ONU 1 seen at shifts {sorted(watch.onu_shifts.get((port, 1), ()))}")
        watch.reached("ONU 1 at every rate shift", watch.onu_shifts.get((port, 1)) == {0, 1, 2})
        await self.check_counters(port)


@pyuvm.test()
class PloamFecFullFrames(RateTest):
    """Every ONU on a FEC profile with its PLOAM request set, every T-CONT backlogged so the
    frames are full, and guarantees that the commit check fits unscaled: no burst that carries a
    guarantee is trimmed for its parity, so every assured T-CONT gets its assured figure in every
    list and every fixed T-CONT its fixed size in every run of its interval."""

    SEED = 442
    WATCHDOG_CYCLES = 800000
    LISTS = 14
    SKIP = 3

    async def body(self):
        require_profile_input(self)
        params = self.params
        port = params.num_ports - 1
        profiles = [(0, 1), (1, 1), (2, 1), (1, 1)]
        onu_profiles = {onu: onu % 4 for onu in range(params.onus)}
        share = params.frame // params.tconts
        specs = backlogged_population(self.rng, params, params.tconts, load=0.35,
                                      headroom=(2 * share, 6 * share))
        for number, spec in enumerate(specs[:params.tconts // 4]):
            if number % 2:
                spec.entry.fixed_size = spec.entry.assured or 400
                spec.entry.fixed_interval = number % 4
                spec.entry.assured = 0
        scale_sources(params, specs, lambda onu: profiles[onu_profiles[onu]][0])
        await profile_port(self, port, specs, profiles, GAPS, onu_profiles,
                           ploam=range(params.onus), gains=FAST_GAINS, expect="fits")
        granted = {}
        full = []

        def collect(list_port, frame_list, start, end):
            if list_port != port or frame_list.missed:
                return
            units = {}
            for record in frame_list.records:
                ploamu = self.scoreboard.profiles.ploamu(port, record.profile) if record.ploam else 0
                units[record.alloc_id] = units.get(record.alloc_id, 0) + record.size - ploamu
            granted[frame_list.frame] = units
            last = watch.bursts(port, frame_list)[-1][1] if frame_list.records else None
            if last:
                full.append(last[-1].end >= params.frame - params.frame // 50)

        self.scoreboard.list_hooks.append(collect)
        watch = BurstWatch(self, [port])
        self.start_syncs({port: PERIOD}, {})
        await self.frames(port, self.LISTS)
        frames = sorted(granted)[self.SKIP:]
        for spec in specs:
            entry = spec.entry
            got = [granted[frame].get(entry.alloc_id, 0) for frame in frames]
            if entry.assured:
                short = [(frame, units) for frame, units in zip(frames, got) if units < entry.assured]
                self.scoreboard.check(not short, f"assured T-CONT {entry.alloc_id} (assured "
                                                 f"{entry.assured}) short in lists {short[:4]}")
            if entry.fixed_size:
                interval = entry.fixed_interval + 1
                for first in range(len(got) - interval + 1):
                    run = sum(got[first:first + interval])
                    self.scoreboard.check(run >= entry.fixed_size,
                                          f"fixed T-CONT {entry.alloc_id} (fixed {entry.fixed_size} "
                                          f"every {interval}) got {run} in lists "
                                          f"{frames[first]}..{frames[first + interval - 1]}")
        self.logger.info(f"{sum(full)} of {len(full)} lists filled to within 2% of the frame end")
        self.scoreboard.check(sum(full) * 2 >= len(full), "stimulus: frames not full")
        watch.reached("a PLOAMu in a FEC burst", watch.fec_ploam > 0)
        drops = await self.regs.read_counter(port, regs.GUARANTEE_DROPS)
        self.scoreboard.check(drops == 0, f"GUARANTEE_DROPS {drops} with a commit that fits")
        await self.check_counters(port)


@pyuvm.test()
class QuietSpillWithFec(RateTest):
    """A quiet window that runs past the frame end, with FEC bursts at every rate shift on both
    sides of it and in the spill of the next frame."""

    SEED = 443
    WATCHDOG_CYCLES = 300000

    async def body(self):
        require_profile_input(self)
        params = self.params
        port = 0
        profiles = [(0, 1), (1, 1), (2, 1), (0, 0)]
        onu_profiles = {onu: onu % 4 for onu in range(ONUS)}
        specs = random_population(self.rng, params, 32, onus=ONUS, load=0.5)
        scale_sources(params, specs, lambda onu: profiles[onu_profiles[onu]][0])
        await profile_port(self, port, specs, profiles, GAPS, onu_profiles, ploam=(2, 3),
                           cycle_log2=CYCLE_LOG2)
        watch = BurstWatch(self, [port])
        self.start_syncs({port: PERIOD}, {})
        await self.frames(port, 3)
        for start, length in ((params.frame - 3000, 7000), (params.frame // 3, 4000)):
            await self.wait_sync(port, 8)
            target = (self.model.ports[port].frame_counter + 2) & 0xFFFF
            await self.regs.write_port(port, regs.QUIET_FRAME, target)
            await self.regs.write_port(port, regs.QUIET_WINDOW, start | length << 16)
            self.logger.info(f"quiet window [{start}, {start + length}) armed for frame {target}")
            await self.frames(port, 4)
            await self.regs.read_port(port, regs.QUIET_STATUS)
        watch.reached("a list with a spill", bool(watch.spill_lists))
        watch.reached("a record placed after a whole codeword", watch.parity_records > 0)
        await self.check_counters(port)


@pyuvm.test()
class LostFecBurst(RateTest):
    """Bursts of FEC ONUs at rate shifts 0 and 2 lost after their first allocation and at their
    start; the lost allocations give invalid updates and the estimates of later lists follow
    the model."""

    SEED = 444
    WATCHDOG_CYCLES = 300000

    async def body(self):
        require_profile_input(self)
        params = self.params
        port = params.num_ports - 1
        profiles = [(0, 1), (2, 1), (1, 0), (2, 0)]
        onu_profiles = {onu: onu % 4 for onu in range(ONUS)}
        specs = random_population(self.rng, params, 32, onus=ONUS, load=0.5)
        scale_sources(params, specs, lambda onu: profiles[onu_profiles[onu]][0])
        await profile_port(self, port, specs, profiles, GAPS, onu_profiles, ploam=(0,),
                           cycle_log2=CYCLE_LOG2)
        watch = BurstWatch(self, [port])
        self.start_syncs({port: PERIOD}, {})
        await self.frames(port, 3)
        for onu, allocation, before in ((0, 1, 1), (1, 0, 0), (4, 0, 1), (5, 1, 0)):
            frame = (self.model.ports[port].frame_counter + 1) & 0xFFFF
            self.env.deframer.lose_burst(port, frame, onu, allocation, before)
            self.logger.info(f"burst of ONU {onu} in list {frame} lost at allocation {allocation}")
            await self.frames(port, 3)
        lost = await self.regs.read_counter(port, regs.LOST_BURSTS)
        self.scoreboard.check(lost > 0, "stimulus: no lost descriptor sent")
        watch.reached("FEC bursts at shifts 0 and 2", {0, 2} <= watch.shifts)
        await check_states(self, port, range(32))
        await self.check_counters(port)


@pyuvm.test()
class ForecastsAtEveryRate(RateTest):
    """Links of a mobile scheduler bound to T-CONTs of ONUs at rate shifts 0, 1 and 2, with FEC on
    most of them, in slots of two frames: shares counted in 16-byte blocks and read at the ONU's
    rate, every forecast granted in its frame and every forecast ONU queue empty after it. One
    ONU then moves from 49.7664 to 12.4416 Gb/s at a commit while its link keeps forecasting."""

    SEED = 445
    WATCHDOG_CYCLES = 600000
    LINK_BYTES = 6000
    FRAMES = 10

    async def body(self):
        require_profile_input(self)
        params = self.params
        port = 0
        profiles = [(0, 1), (1, 1), (2, 1), (2, 0)]
        onu_profiles = {onu: onu % 4 for onu in range(ONUS)}
        channels = min(4, params.fc_channels)
        links = [forecast_spec(number, 0x500 + number, number, channel=number,
                               assured=50 + 20 * number, maximum=8000)
                 for number in range(channels)]
        others = [TcontSpec(channels + number, 0x540 + number, 4 + number % 4, assured=100,
                            maximum=1500, nonassured=800, weight=2,
                            source=CbrSource(400 + 100 * number))
                  for number in range(8)]
        scale_sources(params, others, lambda onu: profiles[onu_profiles[onu]][0])
        await profile_port(self, port, links + others, profiles, GAPS, onu_profiles, ploam=(1,),
                           cycle_log2=CYCLE_LOG2)
        bench = ForecastBench(self)
        scheduler = bench.scheduler(port, slot_log2=1)
        for number, spec in enumerate(links):
            bench.link(port, spec, 2 + 3 * number, self.LINK_BYTES)
        watch = BurstWatch(self, [port])
        self.start_syncs({port: PERIOD}, {})
        await self.frames(port, 3)
        await self.wait_sync(port, 8)
        await bench.program(port)
        await self.frames(port, self.FRAMES)
        self.logger.info(f"{len(scheduler.records)} records, {bench.checked.get(port, 0)} forecast "
                         f"frames checked, shifts {sorted(watch.shifts)}")

        # Move ONU 0 to 12.4416 Gb/s with its link running
        result = await self.regs.onu_write(port, 0, profile=2, ploam=0)
        self.scoreboard.check(result == 0, f"ONU 0 write answered {result}")
        onu_profiles[0] = 2
        await self.commit_at_boundary(port, links + others, onu_profiles)
        await self.frames(port, self.FRAMES)
        await check_states(self, port, range(channels))
        await bench.stop([port])
        await self.frames(port, 3)
        checked = bench.checked.get(port, 0)
        self.logger.info(f"{len(scheduler.records)} records, {checked} forecast frames checked, "
                         f"{bench.queue_checks} ONU queues checked empty, ONU 0 at shifts "
                         f"{sorted(watch.onu_shifts.get((port, 0), ()))}")
        self.scoreboard.check(checked >= channels * self.FRAMES,
                              f"stimulus: only {checked} forecast frames checked")
        watch.reached("ONU 0 at shifts 0 and 2", watch.onu_shifts.get((port, 0)) == {0, 2})
        values = await read_fc_counters(self, port)
        self.logger.info(f"port {port} forecast counters {values}")
        self.scoreboard.check(values["FC_RECORDS"] == len(scheduler.records),
                              f"FC_RECORDS {values['FC_RECORDS']}, {len(scheduler.records)} sent")
        for name in ("FC_LATE_SHARES", "FC_REFUSED_OLD", "FC_REFUSED_HORIZON", "FC_REFUSED_UNBOUND",
                     "FC_REFUSED_DISABLED", "FC_DROPPED_UNITS"):
            self.scoreboard.check(values[name] == 0, f"{name} {values[name]}, expected 0")
        await self.check_counters(port)
