"""Shared steps of the burst profile, FEC and 25G/50G tests."""

from cqenv.profiles import VARIANT_50G, codeword, fec_length, ploamu_at

from cqmodel import regs

UTILIZATION_TARGET = 0.95


class ScaledSource:
    """A source whose arrivals are given in quanta of one rate and sent as the ONU's 4-byte words."""

    def __init__(self, source, words_per_unit):
        self.source = source
        self.words_per_unit = words_per_unit

    def arrivals(self, rng):
        return self.source.arrivals(rng) * self.words_per_unit


def words_per_quantum(params, shift):
    return 1 << (2 - shift) if params.variant == VARIANT_50G else 1


def scale_sources(params, specs, shift_of_onu):
    """Turn the sources of `specs`, in grant units, into the ONU's own units (25G/50G words)."""
    for spec in specs:
        if spec.source is not None:
            spec.source = ScaledSource(spec.source, words_per_quantum(params, shift_of_onu(spec.onu)))
    return specs


def require_profile_input(test):
    test.scoreboard.check(test.env.deframer.has_profile,
                          "the design has no i_desc_profile input (release 1.2 port list)")


async def profile_port(test, port, specs, profiles, gaps, onu_profiles, ploam=(), cycle_log2=0,
                       capacity=None, reserve=32, gains=None, expect=None):
    """Configure a port with a profile set, provision its ONUs and T-CONTs, commit and enable it.
    `expect` names the outcome of the commit check the stimulus was built for, if it needs one."""
    await test.configure_port(port, cycle_log2=cycle_log2, gaps=gaps, reserve=reserve,
                              capacity=capacity, gains=gains, profiles=profiles)
    await test.provision(port, specs, onu_profiles=onu_profiles, ploam=ploam)
    await test.regs.commit(1 << port)
    capacity = test.params.frame if capacity is None else capacity
    await check_outcome(test, port, expect, specs, onu_profiles, capacity)
    await test.enable(port, cycle_log2)


def check_figures(params, profiles, onu_profiles, specs, capacity):
    """Outcome and pending scale of the commit check, worked out here from the specification."""
    sums = guaranteed_sums(specs, params.onus)
    overhead = commit_overhead(params, profiles, onu_profiles, sums)
    active = [spec.entry for spec in specs if spec.entry.active]
    fixed_sum = sum(entry.fixed_size for entry in active)
    assured_sum = sum(entry.assured for entry in active)
    if fixed_sum + overhead > capacity:
        return "refused", None, overhead
    if fixed_sum + overhead + assured_sum > capacity:
        return "scaled", (capacity - fixed_sum - overhead) * 65536 // assured_sum, overhead
    return "fits", 65536, overhead


async def check_outcome(test, port, expect, specs, onu_profiles, capacity):
    """Compare the commit check's outcome, read from COMMIT_REFUSED and COMMIT_SCALED (both also
    compared with the model), with the figures worked out here and with the outcome the stimulus
    was built for."""
    refused = await test.regs.read(regs.COMMIT_REFUSED) >> port & 1
    scaled = await test.regs.read(regs.COMMIT_SCALED) >> port & 1
    outcome = "refused" if refused else "scaled" if scaled else "fits"
    profiles = test.scoreboard.profiles.pending[port]
    worked, scale, overhead = check_figures(test.params, profiles, onu_profiles, specs, capacity)
    test.logger.info(f"port {port} commit check {outcome}, OH {overhead}, scale {scale}, "
                     f"profiles {profiles}")
    test.scoreboard.check(outcome == worked, f"port {port} commit check {outcome}, the profile "
                                             f"figures give {worked} (OH {overhead})")
    test.scoreboard.check(expect is None or outcome == expect,
                          f"stimulus: port {port} commit check {outcome}, built for {expect}")
    return scale


def commit_overhead(params, profiles, onu_profiles, sums):
    """The commit check's OH of a port, worked out here from the profile figures: `profiles` is
    the ProfileSet, `onu_profiles` maps each guaranteed ONU to its profile index and `sums` to
    the sum of its fixed sizes and assured figures."""
    total = 0
    for onu, guaranteed in sums.items():
        profile = onu_profiles.get(onu, 0)
        shift = profiles.shifts[profile]
        ploamu = ploamu_at(params, shift)
        overhead = profiles.gaps[profile] + ploamu
        if profiles.fec[profile]:
            data, parity = codeword(params, shift)
            overhead += parity + -(-(guaranteed + ploamu) * parity // data)
        total += overhead
    return total


def guaranteed_sums(specs, onus):
    """Sum of fixed sizes and assured figures of the guaranteed entries of each ONU."""
    sums = {}
    for spec in specs:
        entry = spec.entry
        if entry.active and (entry.fixed_size or entry.assured):
            onu = entry.onu % onus
            sums[onu] = sums.get(onu, 0) + entry.fixed_size + entry.assured
    return sums


class BurstWatch:
    """Splits every streamed list of the watched ports into bursts, checks the placement of
    records in bursts with FEC against the rule of the specification, and counts what the
    stimulus reached: bursts with FEC, records placed after parity, PLOAMu on FEC bursts and the
    rate shifts in use."""

    def __init__(self, test, ports):
        self.test = test
        self.ports = set(ports)
        self.fec_bursts = 0
        self.parity_records = 0
        self.fec_ploam = 0
        self.shifts = set()
        self.onu_shifts = {}
        self.spill_lists = set()
        test.scoreboard.list_hooks.append(self.on_list)

    def bursts(self, port, frame_list):
        population = self.test.env.deframer.population(port)
        bursts = []
        for record in frame_list.records:
            onu = population.onu_of(record.alloc_id)
            if not bursts or bursts[-1][0] != onu:
                bursts.append((onu, []))
            bursts[-1][1].append(record)
        return bursts

    def on_list(self, port, frame_list, start_cycle, end_cycle):
        if port not in self.ports or frame_list.missed:
            return
        test = self.test
        params = test.params
        profiles = test.scoreboard.profiles.active[port]
        context = test.scoreboard.contexts.get(port)
        spill = context.spill if context is not None else 0
        quiet = (context.quiet_start, context.quiet_end) if context is not None else (0, 0)
        previous_end = spill
        where = f"port {port} list {frame_list.frame}"
        for onu, records in self.bursts(port, frame_list):
            profile = records[0].profile
            shift = profiles.shifts[profile]
            fec = profiles.fec[profile]
            self.shifts.add(shift)
            self.onu_shifts.setdefault((port, onu), set()).add(shift)
            data = sum(record.size for record in records)
            start = records[0].start - profiles.gaps[profile]
            end = records[0].start + fec_length(params, shift, fec, data)

            # Whole bursts, parity included, lie in the frame, outside the quiet region, in order
            test.scoreboard.check(end <= params.frame, f"{where}: ONU {onu} burst ends at {end} "
                                                       f"with its parity, past the frame")
            test.scoreboard.check(start >= previous_end, f"{where}: ONU {onu} burst from {start} "
                                                         f"overlaps the one ending at {previous_end}")
            test.scoreboard.check(quiet[1] <= quiet[0] or end <= quiet[0] or start >= quiet[1],
                                  f"{where}: ONU {onu} burst [{start}, {end}) in the quiet window "
                                  f"[{quiet[0]}, {quiet[1]})")
            previous_end = end
            if spill:
                self.spill_lists.add((port, frame_list.frame))
            if not fec:
                continue
            self.fec_bursts += 1
            self.fec_ploam += records[0].ploam
            data_units, parity = codeword(params, shift)
            placed = 0
            for record in records:
                start = records[0].start + placed + placed // data_units * parity
                test.scoreboard.check(record.start == start,
                                      f"port {port} list {frame_list.frame}: ONU {onu} record "
                                      f"{record} starts at {record.start}, {start} after "
                                      f"{placed} data units with FEC")
                if placed >= data_units:
                    self.parity_records += 1
                placed += record.size

    def parity(self, port, frame_list):
        """Parity units of the bursts of a list on the port's active profile set."""
        profiles = self.test.scoreboard.profiles.active[port]
        total = 0
        for _, records in self.bursts(port, frame_list):
            profile = records[0].profile
            data = sum(record.size for record in records)
            total += fec_length(self.test.params, profiles.shifts[profile], profiles.fec[profile],
                                data) - data
        return total

    def reached(self, what, condition):
        self.test.scoreboard.check(condition, f"stimulus: {what} never reached (FEC bursts "
                                              f"{self.fec_bursts}, records after parity "
                                              f"{self.parity_records}, FEC bursts with PLOAMu "
                                              f"{self.fec_ploam}, shifts {sorted(self.shifts)})")


async def measure_fec_utilization(test, watch, ports, lists, warmup, label):
    """Read GRANTED_UNITS and CAPACITY_UNITS of every list of `ports` (checked against the model),
    take the parity of the list's bursts off the capacity, and check the target after `warmup`."""
    figures = {port: [] for port in ports}
    for _ in range(lists):
        await test.frames_all(ports, 1)
        for port in ports:
            await test.settle(port)
        for port in ports:
            frame = test.model.ports[port].frame_counter
            granted = await test.regs.read_counter(port, regs.GRANTED_UNITS)
            capacity = await test.regs.read_counter(port, regs.CAPACITY_UNITS)

            # Take the parity from the model's list, which streams at the next sync
            computed = test.model.ports[port].lists.get(frame)
            test.scoreboard.check(computed is not None, f"port {port} list {frame} not computed")
            parity = watch.parity(port, computed[0])
            room = capacity - parity
            share = granted / room if room > 0 else 0.0
            figures[port].append((frame, granted, room, share))
            test.logger.info(f"{label} port {port} list {frame}: GRANTED_UNITS {granted}, "
                             f"CAPACITY_UNITS {capacity} less parity {parity}, {100 * share:.1f}%")
    for port in ports:
        steady = [figure for figure in figures[port] if figure[0] > warmup]
        test.scoreboard.check(steady, f"port {port}: no list after list {warmup} measured")
        lowest = min(share for *_, share in steady)
        low = [(frame, f"{100 * share:.1f}%") for frame, _, _, share in steady
               if share < UTILIZATION_TARGET]
        test.logger.info(f"{label} port {port}: lowest utilization outside gaps, parity and quiet "
                         f"windows after list {warmup} {100 * lowest:.1f}% over {len(steady)} "
                         f"lists, target {100 * UTILIZATION_TARGET:.0f}%")
        test.scoreboard.check(not low, f"{label} port {port}: lists below "
                                       f"{100 * UTILIZATION_TARGET:.0f}%: {low}")
    return figures


# Rare cases that the reference model counts in the surplus rounds and the layout
EVENT_NAMES = {
    "stale_records": "first-round T-CONTs of FEC ONUs whose records ran out in the three turns "
                     "before theirs",
    "stale_followers": "T-CONTs of the same ONU in the three turns behind them",
    "fec_shortfall": "FEC shortfalls",
    "fec_shortfall_far": "FEC shortfalls past the codeword after the open one",
    "fec_shortfall_far_residual": "of them in a first round with the allowance past the residual",
    "fec_trim": "trimmed FEC bursts",
    "fec_trim_ploam": "trimmed FEC bursts with a PLOAMu",
    "fec_trim_quiet": "trimmed FEC bursts in frames with a quiet window or spill",
    "fec_late_deferral": "FEC bursts deferred for too little room before the frame end",
}
LAYOUT_EVENTS = ("fec_trim", "fec_trim_ploam", "fec_trim_quiet", "fec_late_deferral")


def model_events(test):
    """The model's counts of its rare cases since the test began."""
    return dict(test.model.events)


def event_line(test, names=tuple(EVENT_NAMES)):
    """One log line of the model's counts of `names`, with the far shortfalls and the trims per
    rate shift."""
    events = model_events(test)
    parts = [f"{EVENT_NAMES[name]} {events.get(name, 0)}" for name in names]
    for name, text in (("fec_shortfall_far", "far shortfalls"), ("fec_trim", "trims")):
        shifts = sorted(key for key in events if key.startswith(name + "_shift_"))
        if name in names and shifts:
            parts.append(f"{text} per shift " + ", ".join(f"{key[-1]}: {events[key]}"
                                                         for key in shifts))
    return "; ".join(parts)


def require_events(test, wanted):
    """Fail unless the model counted at least the given number of each named case."""
    events = model_events(test)
    short = {name: events.get(name, 0) for name, least in wanted.items()
             if events.get(name, 0) < least}
    test.scoreboard.check(not short, f"stimulus: the model counted too few rare cases {short}, "
                                     f"wanted {wanted}")


def shift_events(params, profiles, name, least):
    """`least` of the counted case `name` at every rate shift that `profiles` gives with FEC."""
    shifts = sorted({shift for shift, fec in profiles if fec})
    return {f"{name}_shift_{shift}": least for shift in shifts}


async def toggle_ploam(test, port, onu_profiles, ploam, count):
    """Flip the PLOAM requests of `count` random ONUs of `onu_profiles`, keeping each ONU's shadow
    profile index; `ploam` is the set of ONUs whose request is set."""
    for onu in test.rng.sample(sorted(onu_profiles), count):
        ploam ^= {onu}
        result = await test.regs.onu_write(port, onu, profile=onu_profiles[onu],
                                           ploam=int(onu in ploam))
        test.scoreboard.check(result == 0, f"ONU {onu} write answered {result}")


async def arm_random_window(test, port, target, longest, share=0.8):
    """With probability `share`, arm a quiet window for frame `target` at a random start in the
    frame and of a random length up to `longest`, so that some windows run past the frame end."""
    if test.rng.random() >= share:
        return
    frame = test.params.frame
    start = test.rng.randrange(frame - frame // 16)
    length = test.rng.randrange(frame // 50, longest)
    await test.regs.write_port(port, regs.QUIET_FRAME, target & 0xFFFF)
    await test.regs.write_port(port, regs.QUIET_WINDOW, start | length << 16)


async def vary_between(test, setups, room, toggles=3, longest=None):
    """Wait until the computations of every port of `setups` (port to (onu_profiles, ploam set))
    have finished with at least `room` clock cycles before the next sync of each, then toggle
    `toggles` PLOAM requests of each port and arm a random quiet window for its next request.
    Fail if the writes run past a sync."""
    while True:
        for port in setups:
            await test.settle(port)
        upcoming = {port: test.env.sync.upcoming(port) for port in setups}
        if all(sync - test.ticker.cycle >= room for sync in upcoming.values()):
            break
        await test.ticker.until(min(upcoming.values()) + 1)
    longest = longest or test.params.frame // 5
    for port, (onu_profiles, ploam) in setups.items():
        await toggle_ploam(test, port, onu_profiles, ploam, toggles)
        await arm_random_window(test, port, test.model.ports[port].frame_counter + 1, longest)
    late = {port: sync for port, sync in upcoming.items() if test.ticker.cycle >= sync}
    test.scoreboard.check(not late, f"stimulus: the writes between two computations ran past the "
                                    f"syncs {late}")
