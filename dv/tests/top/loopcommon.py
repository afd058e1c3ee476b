"""Closed-loop populations and measurements."""

import numpy as np

import onu_queue
import pi_loop
from cqenv import CbrSource, OnOffSource, TcontSpec

SETTLE_BAND = pi_loop.SETTLE_BAND
SETTLE_TARGET = pi_loop.SETTLE_TARGET
IDLE_TARGET = 0.10
SHARE_TARGET = 0.02


class GrantLog:
    """Granted units of every alloc-ID in every list of one port that matched the model."""

    def __init__(self, port, ploamu):
        self.port = port
        self.ploamu = ploamu
        self.grants = {}
        self.records = {}

    def on_list(self, port, frame_list, start_cycle=0, end_cycle=0):
        if port != self.port or frame_list.missed:
            return
        units = {}
        for record in frame_list.records:
            size = record.size - (self.ploamu if record.ploam else 0)
            units[record.alloc_id] = units.get(record.alloc_id, 0) + size
        self.grants[frame_list.frame] = units
        self.records[frame_list.frame] = len(frame_list.records)

    def grant(self, frame, alloc_id):
        return self.grants[frame].get(alloc_id, 0)

    def series(self, alloc_id, frames):
        return [self.grant(frame, alloc_id) for frame in frames]

    def has(self, frames):
        return all(frame in self.grants for frame in frames)


class WordLog:
    """Data and idle units that the ONUs sent in answer to each list, per alloc-ID."""

    def __init__(self, port):
        self.port = port
        self.words = {}

    def on_burst(self, port, frame, descriptors):
        if port != self.port:
            return
        words = self.words.setdefault(frame, {})
        for descriptor in descriptors:
            if descriptor.get("lost") or descriptor.get("header_error"):
                continue
            data, idle = words.get(descriptor["alloc_id"], (0, 0))
            if descriptor.get("idle"):
                idle += descriptor["length"]
            else:
                data += descriptor["length"]
            words[descriptor["alloc_id"]] = (data, idle)


async def run_levels(test, levels, period, grants, offer):
    """Run port 0 through `levels`, each (level, DBA cycles), calling `offer(level)` ahead of the
    sync that starts the level, and wait for every list of the levels.

    `offer` returns the units per frame the level offers. Return the frames of
    the levels and the offered units of each.
    """
    first = None
    offered = []
    for level, cycles in levels:
        sync = test.env.sync.upcoming(0)
        await test.ticker.until(sync - 100)
        if first is None:
            first = test.model.ports[0].frame_counter
        offered += [offer(level)] * cycles
        await test.ticker.until(sync + (cycles - 1) * period + 10)
    frames = list(range(first, first + len(offered)))
    while not grants.has(frames):
        await test.ticker.wait(64)
    return frames, offered


def set_rate(population, alloc_id, rate, buffer_frames=0, maximum=0):
    """Change a CBR T-CONT's rate, with an ONU queue of `buffer_frames` frames at `maximum`.

    The queue drops the arrivals that pass its depth, and always holds one
    frame's arrivals, so a queue of 0 frames drops what a grant leaves.
    """
    traffic = population.tconts[alloc_id]
    traffic.source.rate = rate
    traffic.queue_limit = max(buffer_frames * maximum, rate)


# PI step
PROBE_INDEX = 0
PROBE_ALLOC_ID = 0x101
PROBE_ASSURED = 500
PROBE_MAXIMUM = 10000
RECOMMENDED = pi_loop.Loop()
QUEUE_CYCLES = RECOMMENDED.buffer_cycles
RECOMMENDED_SETPOINTS = RECOMMENDED.idle_setpoint
RECOMMENDED_GAINS = RECOMMENDED.ki << 16 | RECOMMENDED.kp


def step_population(maximum=PROBE_MAXIMUM, assured=PROBE_ASSURED):
    """The probe in the best-effort tier and six non-assured T-CONTs with CBR and on-off traffic.

    The maxima sum to at most 28,000 units, below the frame less its gaps, so
    the surplus rounds can give the probe its whole demand in every frame.
    """
    specs = [TcontSpec(PROBE_INDEX, PROBE_ALLOC_ID, 0, assured=assured,
                       maximum=maximum, weight=1, source=CbrSource(0))]
    for number in range(1, 7):
        source = CbrSource(1500) if number % 2 else OnOffSource(2500, 6, 4)
        specs.append(TcontSpec(number, 0x110 + number, number, assured=200, maximum=3000,
                               nonassured=3000, weight=4, source=source))
    return specs


def step_loop(setpoints, gains, buffer_cycles=QUEUE_CYCLES, maximum=PROBE_MAXIMUM,
              lo=PROBE_ASSURED):
    return pi_loop.Loop(kp=gains & 0xFFFF, ki=gains >> 16, idle_setpoint=setpoints & 0xFFFF,
                        maximum=maximum, lo=lo, frames=1, buffer_cycles=buffer_cycles)


def step_analysis(loop, measured, offered, step):
    """Compare a measured response with the floating-point loop driven by the same offered load.

    `measured` and `offered` start at a DBA cycle where the loop had settled to
    offered[0]; settling is counted from cycle `step`. The offered rate of the
    band is what the ONU sends for its SDUs, one XGEM header each. Return
    (lines, problems, measured settling, floating settling).
    """
    floating = pi_loop.run(loop, offered, exact=False)
    final = pi_loop.settled_grant(loop, offered[-1])
    sent = pi_loop.sent_rate(loop, offered[-1])
    band = SETTLE_BAND * final
    settle = pi_loop.settling_cycles(np.array(measured[step:], dtype=float), final)
    offered_settle = pi_loop.settling_cycles(np.array(measured[step:], dtype=float), sent)
    float_settle = pi_loop.settling_cycles(floating[step:], final)
    levels = []
    for load in offered:
        if levels and levels[-1][0] == load:
            levels[-1][1] += 1
        else:
            levels.append([load, 1])
    lines = ["offered " + ", then ".join(f"{load} units per frame for {cycles} cycles"
                                        for load, cycles in levels)
             + f"; cycles counted from the last change, {sent:.1f} units sent per frame with "
             f"their headers, final grant {final:.1f}, band {band:.1f}",
             "cycle  offered  measured  floating"]
    problems = []
    for cycle, (load, seen, expected) in enumerate(zip(offered, measured, floating)):
        lines.append(f"{cycle - step:5d} {load:8d} {seen:9d} {expected:9.1f}")
        if abs(seen - expected) > band:
            problems.append(f"cycle {cycle - step}: grant {seen}, floating loop {expected:.1f} "
                            f"(band {band:.1f})")
    for kind, cycles in (("", settle), (" around the offered rate", offered_settle)):
        if cycles >= len(measured) - step:
            problems.append(f"not settled{kind} within the {len(measured) - step} cycles run")
        elif cycles > SETTLE_TARGET:
            problems.append(f"settled{kind} after {cycles} cycles, target {SETTLE_TARGET}")
    lines.append(f"settled within {SETTLE_BAND:.0%} of the final grant after {settle} DBA cycles "
                 f"measured, {float_settle} in the floating-point loop, and within "
                 f"{SETTLE_BAND:.0%} of the offered rate after {offered_settle}, target "
                 f"{SETTLE_TARGET}")
    return lines, problems, settle, float_settle


# Weighted shares
def share_errors(totals, weights):
    """Each T-CONT's share of the units over its share of the weights, less one."""
    units = sum(totals.values())
    weight_sum = sum(weights.values())
    return {key: (totals[key] / units) / (weights[key] / weight_sum) - 1.0 for key in totals}


def group_share_errors(totals, weights, group_of):
    """Group T-CONTs by group_of(index); return the members, units and share error of each group."""
    groups = {}
    for index in totals:
        groups.setdefault(group_of(index), []).append(index)
    units = {key: sum(totals[index] for index in members) for key, members in groups.items()}
    group_weights = {key: sum(weights[index] for index in members)
                     for key, members in groups.items()}
    return groups, units, share_errors(units, group_weights)


# On-off idle words
CBR_TCONTS = 8
ONOFF_TCONTS = 24
ONOFF_PEAK = 1200
ONOFF_MEAN = 64
ONOFF_KINDS = ("fixed", "mix", "poisson")


def onoff_population():
    """Eight CBR T-CONTs whose assured figure equals their rate, and 24 on-off T-CONTs.

    The on-off T-CONTs send 1,200 units per frame while on, have a maximum of
    2,000 and an assured figure of 100, and stay on and off for 64 DBA cycles
    on average. Half of them start on.
    """
    specs = []
    for index in range(CBR_TCONTS):
        specs.append(TcontSpec(index, 0x200 + index, index % 16, assured=800, maximum=1200,
                               nonassured=400, weight=2, source=CbrSource(800)))
    for number in range(ONOFF_TCONTS):
        index = CBR_TCONTS + number
        source = OnOffSource(ONOFF_PEAK, ONOFF_MEAN, ONOFF_MEAN)
        source.on = number % 2 == 0
        specs.append(TcontSpec(index, 0x200 + index, index % 16, assured=100, maximum=2000,
                               weight=1 + number % 3, source=source))
    return specs


def sdu_onoff_population(seed, variant=0):
    """The T-CONTs of onoff_population with sources of whole SDUs.

    The CBR T-CONTs take the mix at their constant rate. The on-off T-CONTs
    take fixed SDUs, the mix and Poisson arrivals in turn while on, and each
    source draws from a seed of its own.
    """
    specs = onoff_population()
    for spec in specs[:CBR_TCONTS]:
        spec.source = onu_queue.whole_sdus("mix", spec.source.rate, variant)
    for number, spec in enumerate(specs[CBR_TCONTS:]):
        kind = ONOFF_KINDS[number % len(ONOFF_KINDS)]
        sdus = onu_queue.whole_sdus(kind, ONOFF_PEAK, variant, seed * 1000 + number)
        spec.source = onu_queue.OnOffSdus(sdus, ONOFF_MEAN, ONOFF_MEAN, seed * 1000 + 500 + number,
                                          on=spec.source.on)
    return specs


class SourceLog:
    """Whether each T-CONT's source was on in each frame, taken at the port's syncs."""

    def __init__(self, model, port, specs):
        self.model = model
        self.port = port
        self.sources = {spec.alloc_id: spec.source for spec in specs}
        self.states = {}

    def on_sync(self, port, cycle):
        if port != self.port:
            return
        frame = (self.model.ports[port].frame_counter - 1) & 0xFFFF
        self.states[frame] = {alloc_id: getattr(source, "on", True)
                              for alloc_id, source in self.sources.items()}

    def converged(self, frame, alloc_id, hold, state=None):
        """The source held its state, or the given `state`, for the `hold` frames up to and
        including `frame`."""
        if state is None:
            state = self.states[frame][alloc_id]
        return all(self.states.get(frame - back, {}).get(alloc_id) == state for back in range(hold))


def idle_logs(test, specs):
    """A GrantLog, a WordLog and a SourceLog of port 0 for `specs`, hooked to the test's
    scoreboard, deframer and syncs."""
    grants = GrantLog(0, test.params.ploamu)
    words = WordLog(0)
    sources = SourceLog(test.model, 0, specs)
    test.scoreboard.list_hooks.append(grants.on_list)
    test.env.deframer.listeners.append(words.on_burst)
    test.env.sync.listeners.append(sources.on_sync)
    return grants, words, sources


def idle_figures(grants, words, sources, frames, alloc_ids, hold, state=None):
    """Return (idle, granted) over every frame and over the frames in which the loop has converged,
    those in which the source has held its state, or the given `state`, for `hold` frames."""
    totals = {"all": [0, 0], "converged": [0, 0]}
    for frame in frames:
        for alloc_id in alloc_ids:
            granted = grants.grant(frame, alloc_id)
            _, idle = words.words.get(frame, {}).get(alloc_id, (0, 0))
            totals["all"][0] += idle
            totals["all"][1] += granted
            if sources.converged(frame, alloc_id, hold, state):
                totals["converged"][0] += idle
                totals["converged"][1] += granted
    return totals


# On-off idle words with periods of fixed length
PERIODIC_TCONTS = 8
PERIODIC_MAXIMUM = 2000
PERIODIC_POLL = 20 | 8 << 16


def periodic_timing(number):
    """Load while on as a share of the maximum, and the on and off periods in frames."""
    return 0.20 + 0.05 * number, 40 + 4 * number, 40 + 3 * number


def periodic_population(variant=0):
    """Eight on-off T-CONTs of whole SDUs of the mix, each on an ONU of its own, that start off.

    T-CONT k has a maximum of 2,000, no assured figure, a non-assured figure
    equal to the maximum and weight 1, and is offered (20 + 5k)% of the
    maximum while on, on for 40 + 4k frames and off for 40 + 3k.
    """
    specs = []
    for number in range(PERIODIC_TCONTS):
        load, on_frames, off_frames = periodic_timing(number)
        sdus = onu_queue.whole_sdus("mix", load * PERIODIC_MAXIMUM, variant)
        source = onu_queue.PeriodicSdus(sdus, on_frames, off_frames, on=False)
        specs.append(TcontSpec(number, 0x500 + number, number, maximum=PERIODIC_MAXIMUM,
                               nonassured=PERIODIC_MAXIMUM, weight=1, source=source))
    return specs


# Weighted shares under oversubscription
BE_WEIGHTS = (1, 3, 2, 6, 1, 8, 3, 1)


def share_population(weights=BE_WEIGHTS):
    """Eight guaranteed T-CONTs with fixed and assured figures and eight best-effort T-CONTs.

    Every T-CONT is backlogged and on its own ONU. The guaranteed ones have
    fixed intervals of 1 to 4 frames and a non-assured need of 500 units, the
    best-effort ones no guarantee, a maximum of 30,000 and the given weights.
    """
    specs = []
    for index in range(8):
        interval = 1 + index % 4
        fixed = 300 * interval
        assured = 400 + 100 * index
        lo = (fixed * (65536 // interval) >> 16) + assured
        specs.append(TcontSpec(index, 0x300 + index, index, fixed_size=fixed, interval=interval,
                               assured=assured, maximum=lo + 500, nonassured=500, weight=2,
                               source=CbrSource(20000)))
    for number, weight in enumerate(weights):
        index = 8 + number
        specs.append(TcontSpec(index, 0x300 + index, 8 + number, maximum=30000, weight=weight,
                               source=CbrSource(20000)))
    return specs


def guarantee_shortfalls(grants, frames, specs):
    """Frames or windows in which a T-CONT got less than its fixed and assured figures."""
    problems = []
    for spec in specs:
        entry = spec.entry
        interval = entry.fixed_interval + 1
        series = grants.series(spec.alloc_id, frames)
        for position, granted in enumerate(series):
            if granted < entry.assured:
                problems.append(f"T-CONT {spec.index} frame {frames[position]}: {granted} units, "
                                f"assured {entry.assured}")
        if entry.fixed_size:
            for position in range(len(series) - interval + 1):
                window = sum(series[position:position + interval])
                if window < entry.fixed_size + interval * entry.assured:
                    problems.append(f"T-CONT {spec.index} frames {frames[position]} to "
                                    f"{frames[position + interval - 1]}: {window} units, fixed "
                                    f"{entry.fixed_size} every {interval} and assured {entry.assured}")
    return problems


# Review row 2: backlogged best-effort T-CONTs past the record limit
def records_out_population(tconts, onus):
    """Every T-CONT of the port backlogged in the best-effort tier, weights 3 and 1 on alternate
    indices, and every second pair a slot holder through an assured figure of 8 units.

    The slot holders alone outnumber the guaranteed record budget, so each
    frame's free records go to a few of the others in turn.
    """
    specs = []
    for index in range(tconts):
        weight = 3 if index % 2 == 0 else 1
        assured = 8 if index % 4 >= 2 else 0
        specs.append(TcontSpec(index, 0x400 + index, index % onus, assured=assured, maximum=2000,
                               weight=weight, source=CbrSource(4000)))
    return specs


def slot_holder(spec):
    return spec.entry.assured > 0
