"""DBRu reports: intake at the peak rate, reported demand, staleness and the meeting cases."""

import pyuvm

from cqenv import CbrSource, CqBaseTest, OnOffSource, TcontSpec
from cqmodel import regs
from cqmodel.dbru import GPON_BLOCK_BYTES
from cqenv.registers import COMMAND_CYCLES

from top.reportcommon import ReportTraffic, prune_by_counter, prune_by_state
from top.topcommon import check_states, standard_port

PERIOD = 5000
DEFAULT_POLL = 0x0408_0000


def mixed_population(rng, params, count, onus, first_alloc_id=0x200):
    """Alternate status-reporting and non-reporting T-CONTs with assured, non-assured and
    best-effort figures, so that reported demand shows in the surplus grants."""
    specs = []
    alloc_ids = rng.sample(range(first_alloc_id, (1 << params.id_w) - 64), count)
    for index in range(count):
        assured = rng.randrange(20, 200)
        maximum = assured + rng.randrange(500, 3000)
        source = CbrSource(rng.randrange(50, 800)) if index % 3 else OnOffSource(1500, 3, 2)
        specs.append(TcontSpec(index, alloc_ids[index], index % onus, assured=assured, maximum=maximum,
                               nonassured=rng.randrange(0, 400), weight=rng.randrange(1, 16),
                               reporting=1 - index % 2, source=source))
    return specs


class ReportBase(CqBaseTest):
    """Both ports carry mixed T-CONTs, reports at one every three clock cycles and descriptors
    close to their own peak rate, with an unmapped burst at exactly one descriptor every three
    clock cycles in each frame."""

    WATCHDOG_CYCLES = 200000
    CYCLE_LOG2 = 0
    STALE_LIMIT = 4
    FRAMES = 8
    COUNT = 24
    ONUS = 8

    async def populate(self, port):
        params = self.params
        count = min(self.COUNT, params.tconts - 8)
        specs = mixed_population(self.rng, params, count, min(self.ONUS, params.onus),
                                 first_alloc_id=0x200 + 0x400 * port)
        await standard_port(self, port, specs, cycle_log2=self.CYCLE_LOG2)
        await self.regs.write_port(port, regs.POLL, DEFAULT_POLL & 0x00FFFFFF | self.STALE_LIMIT << 24)

        # Two mapped T-CONTs that are never activated
        inactive = []
        for number in range(2):
            alloc_id = 0x180 + 0x400 * port + number
            result = await self.regs.map_insert(port, alloc_id, count + number)
            self.scoreboard.check(result == 0, f"map insert answered {result}")
            inactive.append(alloc_id)
        unmapped = [0x100 + 0x400 * port + number for number in range(4)]
        return specs, inactive, unmapped

    def peak_bursts(self, port, unmapped, descriptors=120):
        """After each pass, one unmapped burst at the descriptor stream's peak rate, ahead of the
        descriptors that answer the list."""
        deframer = self.env.deframer
        deframer.start_delay[port] = self.model.latency_max + 100 + 3 * descriptors + 60

        def burst(sync_port, cycle):
            if sync_port != port or deframer.schedule[port]:
                return
            first = cycle + self.model.latency_max + 60
            for number in range(descriptors):
                deframer.schedule[port].append(dict(alloc_id=unmapped[0], length=40, cycle=first + 3 * number,
                                                    burst_start=int(number == 0),
                                                    burst_end=int(number == descriptors - 1)))

        self.env.sync.listeners.append(burst)

    async def body(self):
        ports = range(min(2, self.params.num_ports))
        traffic = {}
        for port in ports:
            specs, inactive, unmapped = await self.populate(port)
            traffic[port] = (specs, ReportTraffic(self, port, [spec.alloc_id for spec in specs],
                                                  inactive, unmapped[1:]))
            self.peak_bursts(port, unmapped)
        self.start_syncs({port: PERIOD for port in ports}, {port: 1300 * port for port in ports})
        for port in ports:
            traffic[port][1].start()
        await self.frames_all(ports, 2)
        await self.scenario(traffic)
        for port in ports:
            traffic[port][1].stop()
        await self.ticker.wait(20)
        for port in ports:
            specs, reports = traffic[port]
            self.logger.info(f"port {port} reports sent: {reports.sent}")
            kinds = ("active", "crc", "unmapped", "inactive")
            self.scoreboard.check(all(reports.sent[kind] for kind in kinds),
                                  f"stimulus: port {port} sent {reports.sent}")
            await check_states(self, port, [spec.index for spec in specs])
            await self.check_counters(port)

    async def scenario(self, traffic):
        await self.frames_all(list(traffic), self.FRAMES)


@pyuvm.test()
class ReportIntake(ReportBase):
    """Reports of both ports at the peak rate with descriptors at theirs: CRC errors and unknown
    alloc-IDs counted, and every report of an active T-CONT used by the next pass."""

    SEED = 151


@pyuvm.test()
class ReportedDemand(ReportBase):
    """Fresh reports set the demand of status-reporting T-CONTs; a third of them fall silent and
    go stale after the limit, falling back to estimation from the last reported figure."""

    SEED = 152
    CYCLE_LOG2 = 1
    STALE_LIMIT = 2
    FRAMES = 4

    async def scenario(self, traffic):
        ports = list(traffic)
        await self.frames_all(ports, self.FRAMES)
        for port in ports:
            specs, reports = traffic[port]
            reporting = [spec for spec in specs if spec.entry.reporting]
            reports.silent = {spec.alloc_id for spec in reporting[::3]}
            self.logger.info(f"port {port}: {len(reports.silent)} status-reporting T-CONTs fall silent")
        for _ in range(3):
            await self.frames_all(ports, 2 << self.CYCLE_LOG2)
            for port in ports:
                specs, reports = traffic[port]
                await check_states(self, port, [spec.index for spec in specs
                                                if spec.alloc_id in reports.silent])

        # Every silent T-CONT has gone stale
        for port in ports:
            specs, reports = traffic[port]
            for spec in specs:
                if spec.alloc_id in reports.silent:
                    state = self.model.state_of(port, spec.index)
                    self.scoreboard.check(state.dbru_age >= self.STALE_LIMIT,
                                          f"stimulus: alloc-ID {spec.alloc_id} age {state.dbru_age}")


@pyuvm.test()
class ReportsDuringPass(ReportBase):
    """Reports of active T-CONTs throughout each estimate pass, in the stream at its peak rate:
    none is lost, each is seen by the pass or is new in the next one, and the model follows both
    outcomes until a state read decides. Design-review row 11."""

    SEED = 155
    FRAMES = 6
    PER_PASS = 3

    async def scenario(self, traffic):
        port = 0
        specs, reports = traffic[port]
        active = [spec for spec in specs]
        spread = max(1, (self.model.latency_min + 40) // self.PER_PASS)
        for frame in range(self.FRAMES):
            sync = await self.wait_sync(port, -40)
            targets = self.rng.sample(active, self.PER_PASS)
            for number, spec in enumerate(targets):
                tag = f"pass{frame}.{number}"
                occupancy = self.rng.randrange(0, 4000)
                report = dict(alloc_id=spec.alloc_id, occupancy=occupancy, tag=tag)
                self.scoreboard.branch_report(port, report, self.ticker.cycle)
                reports.plan(spec.alloc_id, occupancy, sync + number * spread, tag)
            await self.ticker.until(sync + self.model.latency_max + 40)
            for spec in targets:
                state = await prune_by_state(self, port, spec.index)
                self.logger.info(f"frame {frame}: index {spec.index} at sequence {state.dbru_seq}, "
                                 f"age {state.dbru_age} after the pass, "
                                 f"{len(self.scoreboard.models)} model branches left")
            await self.frames(port, 1)
        await self.frames_all(list(traffic), 1)


@pyuvm.test()
class ReportEightFrameCycle(CqBaseTest):
    """One report per eight-frame DBA cycle, landing at a different frame of each cycle, is
    granted once: over the frames up to the next report, a T-CONT gets the reported occupancy
    once and its assured figure in the other frames. Design-review row S4."""

    SEED = 153
    WATCHDOG_CYCLES = 400000
    CYCLES = 4

    async def body(self):
        params = self.params
        specs = [
            TcontSpec(0, 0x300, 0, maximum=6000, weight=4, reporting=1, source=CbrSource(300)),
            TcontSpec(1, 0x301, 1, assured=100, maximum=3000, weight=2, reporting=1,
                      source=CbrSource(300)),
            TcontSpec(2, 0x302, 2, assured=200, maximum=2000, weight=1, source=CbrSource(250)),
            TcontSpec(3, 0x303, 1, fixed_size=60, interval=2, maximum=60, source=CbrSource(30)),
        ]
        await standard_port(self, 0, specs, cycle_log2=3)
        await self.regs.write_port(0, regs.POLL, 0x0008_0000 | 2 << 24)
        grants = []

        def collect(port, frame_list, start, end):
            if port == 0 and not frame_list.missed:
                grants.append((frame_list.frame, {alloc_id: sum(record.size for record in frame_list.records
                                                                if record.alloc_id == alloc_id)
                                                  for alloc_id in (0x300, 0x301)}))

        self.scoreboard.list_hooks.append(collect)
        self.start_syncs({0: PERIOD}, {})
        await self.frames(0, 10)

        # One report of each status-reporting T-CONT in each cycle, at a later frame every time
        unit = GPON_BLOCK_BYTES if params.variant else 1
        sent = []
        for cycle in range(self.CYCLES):
            while (self.model.ports[0].frame_counter + 1) % 8 != (cycle * 3) % 8:
                await self.frames(0, 1)
            sync = await self.wait_sync(0, self.model.latency_max + 40)
            frame = self.model.ports[0].frame_counter + 1
            # GPON reports count 48-byte blocks
            reported = [units // unit for units in (2500 + 700 * cycle, 1200 + 300 * cycle)]
            occupancy = [figure * unit for figure in reported]
            self.env.reports.send(0, 0x300, reported[0], self.ticker.cycle + 1)
            self.env.reports.send(0, 0x301, reported[1], self.ticker.cycle + 4)
            sent.append((frame, occupancy))
            self.logger.info(f"reports of {occupancy} units ahead of the pass of frame {frame}")
            await check_states(self, 0, range(4))
        await self.frames(0, 10)
        await check_states(self, 0, range(4))

        # Grants from each report's frame up to the next report's frame: the report's frame takes
        # clamp(occupancy, lo, hi) and uses the report up, later frames take lo
        lo = {0x300: 0, 0x301: 100}
        limits = [frame for frame, _ in sent] + [grants[-1][0] + 1]
        for number, (frame, occupancy) in enumerate(sent):
            window = [units for listed, units in grants if frame <= listed < limits[number + 1]]
            for position, alloc_id in enumerate((0x300, 0x301)):
                total = sum(units[alloc_id] for units in window)
                expected = max(occupancy[position], lo[alloc_id]) + lo[alloc_id] * (len(window) - 1)
                self.scoreboard.check(total == expected,
                                      f"alloc-ID {alloc_id:#x}: {total} units over frames {frame} to "
                                      f"{limits[number + 1] - 1} after a report of {occupancy[position]}, "
                                      f"expected {expected}")
                self.logger.info(f"alloc-ID {alloc_id:#x} report of {occupancy[position]} in frame {frame}: "
                                 f"{total} units over {len(window)} frames")
        await self.check_counters(0)


@pyuvm.test()
class ReportMeetings(CqBaseTest):
    """Reports in the clock cycle of a sync and at offsets into the estimate pass that reads their
    entry, followed as both allowed outcomes; a report in the clock cycle of a deactivation, then
    the reactivation, whose first pass adopts the entry's sequence."""

    SEED = 154
    WATCHDOG_CYCLES = 400000
    OFFSETS = (-2, -1, 0, 1, 2, 3, 5, 8, 13, 21, 34, 55)
    DELAYS = (1, 8, 24, 64, 140)

    async def body(self):
        params = self.params
        count = min(60, params.tconts - 4)
        specs = mixed_population(self.rng, params, count, min(8, params.onus))
        await standard_port(self, 0, specs, cycle_log2=0)
        self.start_syncs({0: PERIOD}, {})
        await self.frames(0, 2)

        # Reports meeting the sync and the pass at several offsets
        for number, offset in enumerate(self.OFFSETS):
            # Aim from a few entries before to a few after the one the pass reads at the offset
            position = min(max(max(offset, 0) + number - 4, 0), count - 1)
            spec = specs[(self.model.ports[0].start_pointer + position) % count]
            sync = await self.wait_sync(0, -40)
            tag = f"meet{number}"
            report = dict(alloc_id=spec.alloc_id, occupancy=400 + 37 * number, tag=tag)
            self.scoreboard.branch_report(0, report, self.ticker.cycle)
            self.env.reports.send(0, spec.alloc_id, report["occupancy"], sync + offset, tag=tag)
            await self.ticker.until(sync + self.model.latency_max + 40)
            state = await prune_by_state(self, 0, spec.index)
            self.logger.info(f"offset {offset:+d}: index {spec.index} at sequence {state.dbru_seq}, "
                             f"age {state.dbru_age} after the pass, "
                             f"{len(self.scoreboard.models)} model branches left")
            await self.frames(0, 1)
            await prune_by_state(self, 0, spec.index)

        # Reports at several delays after a deactivation command, each then reactivated
        outcomes = []
        for number, delay in enumerate(self.DELAYS):
            victim = specs[4 + number]
            await self.wait_sync(0, self.model.latency_max + 100)
            await self.regs.write(regs.TBL_DATA[0], victim.alloc_id)
            fired = {}

            def report_on_command(cycle, victim=victim, delay=delay, fired=fired):
                if not fired and self.env.sync._write_completes(regs.TBL_CMD, self.regs):
                    fired["cycle"] = cycle
                    self.env.reports.send(0, victim.alloc_id, 999, cycle + delay)

                    # Past the command's time limit the lookup surely finds nothing
                    if delay <= COMMAND_CYCLES:
                        self.env.reports.schedule[0][-1]["fork_index"] = victim.index

            unmapped_before = self.model.ports[0].counters["UNMAPPED"]
            self.ticker.drivers.append(report_on_command)
            result, _ = await self.regs.command(regs.TABLE_DEACTIVATE, regs.OP_DEACTIVATE, 0,
                                                victim.index)
            await self.ticker.until(fired.get("cycle", 0) + delay + 20)
            self.ticker.drivers.remove(report_on_command)
            self.scoreboard.check(result == 0 and fired, f"deactivation answered {result}, report {fired}")
            await prune_by_counter(self, 0, regs.UNMAPPED, "UNMAPPED")
            outcome = "unmapped" if self.model.ports[0].counters["UNMAPPED"] > unmapped_before else "stored"
            outcomes.append(outcome)
            self.logger.info(f"report {delay} cycles after the deactivation command: {outcome}")
            await self.regs.read_state(0, victim.index)

            # Reactivate under a new alloc-ID; the first pass adopts the sequence
            fresh = TcontSpec(victim.index, (1 << params.id_w) - 3 - number, victim.onu,
                              assured=victim.entry.assured, maximum=victim.entry.maximum, weight=3,
                              reporting=1, source=victim.source)
            await self.provision(0, [fresh])
            await self.regs.commit(1)
            await self.frames(0, 3)
            await prune_by_state(self, 0, fresh.index)
        self.logger.info(f"reports after deactivation: {outcomes}")
        await check_states(self, 0, range(count))
        await self.check_counters(0)
        self.logger.info("meeting cases match one allowed outcome each")
