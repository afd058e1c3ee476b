#!/usr/bin/env python3
"""Closed-loop step response of the PI demand loop, in floating point and bit-exact."""

import argparse
import math
import os
import sys
from concurrent.futures import ProcessPoolExecutor
from dataclasses import dataclass

import numpy as np

import onu_queue
import pi_ref

SETPOINT_ONE = 1 << pi_ref.SETPOINT_FRAC
GAIN_ONE = 1 << pi_ref.GAIN_FRAC
LOOP_DELAY = 2
SETTLE_BAND = 0.05
SETTLE_TARGET = 16


@dataclass
class Loop:
    """One non-reporting T-CONT and its PI parameters, all in register units."""
    kp: int = 0x0100
    ki: int = 0x0100
    idle_setpoint: int = 0x0080
    maximum: int = 10000
    lo: int = 500
    frames: int = 1
    buffer_cycles: int = 4
    header: int = pi_ref.HEADER_UNITS[0]


def sent_rate(loop, offered):
    """Units per frame that the ONU sends for `offered` units of SDUs, one header each."""
    variant = onu_queue.HEADER_UNITS.index(loop.header)
    return onu_queue.sent_rate(int(round(offered)), variant)


def settled_grant_of_sent(loop, sent):
    """The settled grant (W + A) / (1 - Sidle) of W units sent per frame, unclamped."""
    return (sent + loop.header + 1) / (1.0 - loop.idle_setpoint / SETPOINT_ONE)


def settled_grant(loop, offered):
    """Grant at rest, G = (W + A) / (1 - s), with W the units sent and A = H + 1 idle
    above the setpoint's share: the grant estimate at which the idle error of the plain
    update, s G + A - (G - W), is 0."""
    return min(max(settled_grant_of_sent(loop, sent_rate(loop, offered)), loop.lo), loop.maximum)


def characteristic_roots(loop):
    """Poles of the small-signal loop with idle present.

    With a = 1 - s, the data rate D is the offered rate M while the queue runs
    empty, e(k) = M + A - a E(k), E += Ki e and the demand is E + Kp e, so the
    error does not see the grant and the loop polynomial is z - (1 - a Ki).
    """
    a = 1.0 - loop.idle_setpoint / SETPOINT_ONE
    ki = min(loop.ki, GAIN_ONE) / GAIN_ONE
    return np.roots([1.0, -(1.0 - a * ki)])


def linear_step(loop, cycles):
    """Small-signal demand response to a unit step of the offered load."""
    a = 1.0 - loop.idle_setpoint / SETPOINT_ONE
    kp = min(loop.kp, GAIN_ONE) / GAIN_ONE
    ki = min(loop.ki, GAIN_ONE) / GAIN_ONE
    # Import SciPy here, so the testbenches that take this module's other figures skip it
    from scipy import signal

    # Grant(z)/M(z) = (Kp z - Kp + Ki) / (z^3 - (1 - a Ki) z^2), the grant two cycles late
    system = signal.dlti([kp, ki - kp], [1.0, -(1.0 - a * ki), 0.0, 0.0], dt=1)
    _, (response,) = signal.dstep(system, n=cycles)
    return response[:, 0]


class Plant:
    """ONU whose queue of SDUs keeps its backlog up to a depth of some DBA cycles at the maximum.

    Each frame's arrivals join the queue as SDUs of the mix, and the frame's
    grant carries them with one XGEM header each, splits the SDU at its end and
    is idle for the rest. A depth of 0 holds one frame's arrivals only, so the
    ONU drops what a grant leaves. Both loops see the same whole units.
    """

    def __init__(self, loop):
        self.loop = loop
        variant = onu_queue.HEADER_UNITS.index(loop.header)
        self.depth = loop.buffer_cycles * loop.frames * loop.maximum
        self.queue = onu_queue.SduQueue(loop.header, onu_queue.sdu_mix(variant), self.depth)

    def cycle(self, grant, offered):
        """Return (received, idle) units of one DBA cycle."""
        arriving = int(round(offered))
        self.queue.limit = max(self.depth, arriving)
        grant = int(round(grant))
        idle = 0
        for _ in range(self.loop.frames):
            self.queue.arrive(arriving)
            _, rest = self.queue.send(grant)
            idle += rest
        return grant * self.loop.frames, idle


class SduPlant:
    """ONU whose queue takes the whole SDUs that `source` releases, a depth of some DBA cycles at
    the maximum, and drops the SDUs that pass it.

    The offered load of a DBA cycle sets the source's rate, in payload units, or
    with `line_rate` in the units the SDUs take with their headers. Each DBA
    cycle logs the grant, the units that arrived with one header per SDU, the
    idle units and whether the source was on.
    """

    def __init__(self, loop, source, line_rate=False):
        self.loop = loop
        self.source = source
        self.payload_share = 1.0
        if line_rate:
            mean = sum(source.sizes) / len(source.sizes)
            self.payload_share = mean / (mean + loop.header)
        variant = onu_queue.HEADER_UNITS.index(loop.header)
        depth = loop.buffer_cycles * loop.frames * loop.maximum
        self.queue = onu_queue.SduQueue(loop.header, onu_queue.sdu_mix(variant), depth)
        self.granted = []
        self.arrived = []
        self.idle = []
        self.on = []

    def cycle(self, grant, offered):
        """Return (received, idle) units of one DBA cycle."""
        self.source.rate = offered * self.payload_share
        grant = int(round(grant))
        arrived = idle = 0
        for _ in range(self.loop.frames):
            sizes = self.source.release()
            arrived += onu_queue.sent_units(sizes, self.loop.header)
            self.queue.add(sizes)
            _, rest = self.queue.send(grant)
            idle += rest
        self.granted.append(grant * self.loop.frames)
        self.arrived.append(arrived)
        self.idle.append(idle)
        self.on.append(getattr(self.source, "on", True))
        return grant * self.loop.frames, idle


@dataclass
class FloatState:
    integral: float
    demand: float
    epoch_mean: float = 0.0
    epoch_count: int = 0
    low: int = 0
    probe: int = 0
    caution: int = 0
    fresh: int = 0


def float_pi(loop, state, rate, weight):
    """The PI with the rate `rate` and the weight `weight` on real numbers, integral in units."""
    lo, hi = loop.lo, loop.maximum
    s = loop.idle_setpoint / SETPOINT_ONE
    error = s * state.integral + loop.header + 1 - (state.integral - rate)
    control = state.integral + min(weight * loop.kp / GAIN_ONE, 1.0) * error
    state.demand = min(max(control, lo), hi)
    if lo <= control <= hi or (control > hi and error < 0) or (control < lo and error > 0):
        state.integral += min(weight * loop.ki / GAIN_ONE, 1.0) * error
    state.integral = min(max(state.integral, lo), hi)


def float_snap(loop, state, rate):
    s = loop.idle_setpoint / SETPOINT_ONE
    state.demand = min(max(rate * (1.0 + s) + loop.header + 1, loop.lo), loop.maximum)
    state.integral = state.demand


def float_mean(state, rate):
    state.epoch_count = min(state.epoch_count + 1, pi_ref.COUNT_MAX)
    state.epoch_mean += (rate - state.epoch_mean) / state.epoch_count


def float_update(loop, state, received, idle):
    """One PI update on real numbers, by epochs, probes and low runs.

    `received` and `idle` are units per frame. The fully used, hold and low
    tests take whole units, G and I rounded down and the grant estimate E
    rounded down, as the bit-exact loop does; the figures are real.
    """
    lo, hi = loop.lo, loop.maximum
    whole_received = math.floor(received)
    whole_idle = math.floor(idle)
    rate = received - idle
    limit = pi_ref.threshold(state.caution, state.fresh)

    # Hold on no units
    if whole_received == 0:
        state.integral = min(max(state.integral, lo), hi)
        state.demand = min(max(state.demand, lo), hi)
        return

    # Count a fully used reading and probe from the threshold or a jump on
    epoch_open = state.epoch_count > 0 and not state.low
    estimate = math.floor(state.integral)
    jump = estimate <= lo + loop.header + 1 and \
        whole_received - whole_idle > estimate + estimate // 4 + loop.header + 1
    if whole_idle <= loop.header:
        if state.low:
            state.epoch_count = 0
            state.low = 0
        float_mean(state, rate)
        state.integral = min(max(state.integral, lo), hi)
        state.demand = min(max(state.demand, lo), hi)
        if state.probe or state.epoch_count >= limit or jump:
            if not state.probe:
                start = max(estimate, whole_received - whole_idle)
                state.demand = hi if state.caution == 0 else \
                    min(max(start * 2 ** (4 - state.caution), lo), hi)
            elif whole_received >= state.demand * 15 / 16:
                state.demand = min(hi, 2 * state.demand)
            state.probe = 1
        return

    # Close the epoch
    if epoch_open:
        float_mean(state, rate)
        needed = state.epoch_mean * (1.0 + loop.idle_setpoint / SETPOINT_ONE) + loop.header + 1
        estimate = math.floor(state.integral)
        rose = needed > estimate * 1.25
        if state.probe and (state.epoch_count > limit + 2 or rose):
            float_snap(loop, state, state.epoch_mean)
            state.fresh = 1
        else:
            float_pi(loop, state, state.epoch_mean, state.epoch_count)
            if state.probe:
                state.caution = min(state.caution + 1, pi_ref.CAUTION_MAX)
            state.fresh = 0
        state.probe = 0
        state.epoch_count = 0
        state.epoch_mean = 0.0
        return

    # Snap on the second low reading in a row
    if 4 * (whole_received - whole_idle) < 3 * math.floor(state.integral):
        if not state.low:
            state.epoch_count = 0
            state.epoch_mean = 0.0
            state.low = 1
        float_mean(state, rate)
        if state.epoch_count >= (limit if state.epoch_mean == 0 else 2):
            float_snap(loop, state, state.epoch_mean)
            state.low = 0
            state.epoch_count = 0
            state.epoch_mean = 0.0
            if state.fresh:
                state.caution = min(state.caution + 1, pi_ref.CAUTION_MAX)
                state.fresh = 0
        else:
            float_pi(loop, state, rate, 1)
        return

    # Take the plain PI
    state.low = 0
    state.epoch_count = 0
    state.epoch_mean = 0.0
    float_pi(loop, state, rate, 1)


def run(loop, offered, exact, plant=None, from_lo=False, caution=0):
    """Iterate the loop over the offered load of each DBA cycle, return the grants.

    The observation of cycle t is read by the update at the start of cycle t + 1,
    whose demand is the grant of cycle t + 2. The ONU is `plant`, or else a
    Plant of the loop. The loop starts at the settled grant of the first load,
    or with `from_lo` where state initialization leaves it, at lo, with the
    state's caution at `caution`.
    """
    plant = Plant(loop) if plant is None else plant
    start = loop.lo if from_lo else settled_grant(loop, offered[0])
    if exact:
        demand = int(start)
        state = pi_ref.PiState(integral=demand << pi_ref.INTEGRAL_FRAC, demand=demand,
                               caution=caution)
    else:
        state = FloatState(integral=start, demand=start, caution=caution)
        demand = start
    pending = [demand] * LOOP_DELAY
    grants = []
    for load in offered:
        grants.append(pending[0])
        received, idle = plant.cycle(pending[0], load)
        if exact:
            g, i = pi_ref.averages(received, idle, loop.frames)
            state, _ = pi_ref.pi_update(state, loop.lo, loop.maximum, g, i, False,
                                        loop.idle_setpoint, loop.kp, loop.ki, loop.header)
            demand = state.demand
        else:
            float_update(loop, state, received / loop.frames, idle / loop.frames)
            demand = state.demand
        pending = pending[1:] + [demand]
    return np.array(grants, dtype=float)


def settling_cycles(grants, final):
    """DBA cycles until the grant stays within the band around its final value."""
    outside = np.nonzero(np.abs(grants - final) > SETTLE_BAND * final)[0]
    return 0 if outside.size == 0 else int(outside[-1]) + 1


def describe(settle, length):
    if settle >= length:
        return f"not within the {length} cycles run"
    return f"after {settle} cycles"


def scenarios(loop):
    """Offered-load profiles by case name: title, loads, the cycle of the step and the last load."""
    m = loop.maximum
    before = 60
    after = 60
    return {
        "up": ("20% -> 80% of maximum", [0.2 * m] * before + [0.8 * m] * after, before, 0.8 * m),
        "down": ("80% -> 20% of maximum", [0.8 * m] * before + [0.2 * m] * after, before, 0.2 * m),
        "pinned": ("pinned 100 cycles at 150%, then 20%", [1.5 * m] * 100 + [0.2 * m] * after,
                   100, 0.2 * m),
    }


@dataclass
class Result:
    case: str
    exact_settle: int
    float_settle: int
    largest: float
    problems: list
    offered_settle: int = 0


def evaluate(loop, verbose=False, rows=0):
    """Run every case on both loops and return their results.

    Settling is counted into the band around the final grant and, as the
    requirement words it, into the band around the offered rate.
    """
    results = []
    for case, (title, offered, step, load) in scenarios(loop).items():
        final = settled_grant(loop, load)
        floating = run(loop, offered, exact=False)
        exact = run(loop, offered, exact=True)
        float_settle = settling_cycles(floating[step:], final)
        exact_settle = settling_cycles(exact[step:], final)
        sent = sent_rate(loop, load)
        offered_settle = max(settling_cycles(floating[step:], sent),
                             settling_cycles(exact[step:], sent))
        largest = max(float(np.max(floating)), float(np.max(exact)))
        problems = []
        for kind, settle in (("bit-exact", exact_settle), ("floating", float_settle),
                             ("around the offered rate", offered_settle)):
            if settle > SETTLE_TARGET:
                problems.append(f"{kind} settles after {settle} cycles, target {SETTLE_TARGET}")
        if largest > loop.maximum:
            problems.append(f"grant {largest:.1f} above the maximum {loop.maximum}")
        results.append(Result(case, exact_settle, float_settle, largest, problems, offered_settle))
        if verbose:
            print(f"\n{title}: final grant {final:.1f} units per frame")
            print("cycle  offered  floating    exact")
            for cycle in range(rows):
                print(f"{cycle:5d} {offered[step + cycle]:8.0f} {floating[step + cycle]:9.1f} "
                      f"{exact[step + cycle]:8.0f}")
            print(f"settles within {SETTLE_BAND:.0%} of the final grant: "
                  f"{describe(float_settle, len(floating) - step)} (floating), "
                  f"{describe(exact_settle, len(exact) - step)} (bit-exact); "
                  f"within {SETTLE_BAND:.0%} of the offered rate "
                  f"{describe(offered_settle, len(exact) - step)} (both); "
                  f"largest grant {largest:.0f}")
    return results


def worst_settling(results):
    return max(max(result.exact_settle, result.float_settle, result.offered_settle)
               for result in results)


def search(base):
    """Gains in steps of 1/16 up to 1.0, where the weighted gains cap them, by worst bit-exact
    settling."""
    found = []
    for kp in range(0x0100, 0x1001, 0x0100):
        for ki in range(0x0100, 0x1001, 0x0100):
            loop = Loop(**{**base.__dict__, "kp": kp, "ki": ki})
            radius = float(np.max(np.abs(characteristic_roots(loop))))
            worst = max(result.exact_settle for result in evaluate(loop))
            found.append((worst, radius, kp, ki))
    found.sort()
    return found


SWEEP_MAXIMA = (300, 2000, 10000, 65535)
SWEEP_FRAMES = (1, 2, 4, 8)
SWEEP_LOW = (0.0, 0.05)
INFO_BUFFER_CYCLES = 8


def parallel_map(function, items):
    """function over items on the cores this process may use, results in the order of items."""
    with ProcessPoolExecutor(max_workers=len(os.sched_getaffinity(0))) as pool:
        return list(pool.map(function, items))


def sweep(base, buffer_cycles=None):
    """Every case over a few maxima, DBA cycles of several frames, and lo at 0 and 5% of the maximum."""
    loops = [Loop(**{**base.__dict__, "maximum": maximum, "lo": int(maximum * low),
                     "frames": frames, "buffer_cycles": buffer_cycles or base.buffer_cycles})
             for maximum in SWEEP_MAXIMA for frames in SWEEP_FRAMES for low in SWEEP_LOW]
    return {(loop.maximum, loop.frames, loop.lo): results
            for loop, results in zip(loops, parallel_map(evaluate, loops))}


def print_sweep(loop, found, note):
    print(f"\nsweep{note}, ONU queue {loop.buffer_cycles} DBA cycles at the maximum; "
          "settling cycles bit-exact/floating around the final grant, "
          "both around the offered rate, and the largest grant")
    print("maximum frames     lo" + "".join(f"{case:>24s}" for case in scenarios(loop)))
    for (maximum, frames, low), results in found.items():
        print(f"{maximum:7d} {frames:6d} {low:6d} " + "".join(
            f"{result.exact_settle:8d}/{result.float_settle:<2d}/{result.offered_settle:<2d}"
            f"{result.largest:9.0f}" for result in results))


LOW_MAXIMUM = 1000
LOW_LEVELS = (200, 30)
LOW_STEADY = 20


def low_rate(base):
    """The low-rate step of top_loop: lo 0, maximum 1,000, 200 then 30 units per frame."""
    loop = Loop(**{**base.__dict__, "maximum": LOW_MAXIMUM, "lo": 0, "frames": 1})
    before, after = LOW_LEVELS
    offered = [before] * 60 + [after] * 60
    final = settled_grant(loop, after)
    runs = {"floating": run(loop, offered, exact=False), "bit-exact": run(loop, offered, exact=True)}
    settles = {kind: settling_cycles(grants[60:], final) for kind, grants in runs.items()}
    problems = []
    for kind, grants in runs.items():
        steady = grants[-LOW_STEADY:]
        if np.any(np.abs(steady - final) > SETTLE_BAND * final):
            problems.append(f"{kind} leaves the band around {final:.1f} in the last "
                            f"{LOW_STEADY} cycles: {sorted(set(steady.round(1)))[:6]}")
        if np.min(grants[60:]) <= 0.0:
            problems.append(f"{kind} grants nothing after the step")
    print(f"\nlow rate, maximum {LOW_MAXIMUM}, lo 0, {before} then {after} units per frame: "
          f"final grant {final:.1f}, settles after {settles['floating']} cycles (floating) and "
          f"{settles['bit-exact']} (bit-exact), last grants "
          f"{runs['bit-exact'][-4:].astype(int).tolist()} (bit-exact)")
    return Result("low_rate", settles["bit-exact"], settles["floating"],
                  max(float(np.max(grants)) for grants in runs.values()), problems)


CAUTION_MAXIMUM = 10000


def caution_step(caution):
    """Settling of the step from 20% to 80% of a 10,000-unit maximum on the bit-exact loop, for a
    T-CONT settled at 20% that has learned `caution`."""
    loop = Loop(maximum=CAUTION_MAXIMUM, lo=CAUTION_MAXIMUM // 20)
    low, high = 0.2 * CAUTION_MAXIMUM, 0.8 * CAUTION_MAXIMUM
    grants = run(loop, [low] * 60 + [high] * 60, exact=True, caution=caution)
    return settling_cycles(grants[60:], settled_grant(loop, high))


def print_caution_steps():
    """For information: how late a T-CONT that has learned caution follows a rise."""
    settles = [caution_step(caution) for caution in range(pi_ref.CAUTION_MAX + 1)]
    print(f"\nstep from 20% to 80% of a maximum of {CAUTION_MAXIMUM} from a settled state, for "
          "information: DBA cycles to within 5% of the final grant at caution 0 to 3: "
          + ", ".join(map(str, settles)))


LEVELS = (0.01, 0.02, 0.05, 0.1, 0.2, 0.35, 0.5, 0.65, 0.8, 0.95, 1.0)
LEVEL_BEFORE = 40
LEVEL_AFTER = 80


def level_steps(loop):
    """(name, settling cycles, grants) of every step between two levels of one loop."""
    steps = []
    for start in LEVELS:
        for level in LEVELS:
            if level == start:
                continue
            offered = [start * loop.maximum] * LEVEL_BEFORE + [level * loop.maximum] * LEVEL_AFTER
            grants = run(loop, offered, exact=True)[LEVEL_BEFORE:]
            final = float(np.mean(grants[-LOW_STEADY:]))
            name = f"m{loop.maximum}_lo{loop.lo} {start:.0%} -> {level:.0%}"
            steps.append((name, settling_cycles(grants, final), grants))
    return steps


def level_sweep(base):
    """Every step between two levels of LEVELS in the bit-exact loop, over the sweep's maxima and
    lo at 0 and 5%, one frame per DBA cycle.

    A step settles when its grant enters the band around its final value, the
    mean of the last LOW_STEADY grants, and stays there. It fails when it does
    not settle before those last grants or a grant passes the maximum.
    """
    worst = (-1, None)
    problems = []
    rows = []
    zero = 0
    loops = [Loop(**{**base.__dict__, "maximum": maximum, "lo": int(maximum * low), "frames": 1})
             for maximum in SWEEP_MAXIMA for low in SWEEP_LOW]
    for loop, steps in zip(loops, parallel_map(level_steps, loops)):
        row_worst = 0
        for name, settle, grants in steps:
            if settle > LEVEL_AFTER - LOW_STEADY:
                problems.append(f"{name}: not settled, last grants "
                                f"{grants[-6:].astype(int).tolist()}")
            if np.max(grants) > loop.maximum:
                problems.append(f"{name}: grant {np.max(grants):.0f} above the maximum")
            zero += int(np.min(grants) <= 0.0)
            row_worst = max(row_worst, settle)
            if settle > worst[0]:
                worst = (settle, name)
        rows.append((loop.maximum, loop.lo, row_worst))
    print(f"\nsteps between every two of {len(LEVELS)} levels from {LEVELS[0]:.0%} to "
          f"{LEVELS[-1]:.0%} of the maximum, bit-exact; worst settling into the band around the "
          "final grant")
    print("maximum     lo  worst")
    for maximum, low, row_worst in rows:
        print(f"{maximum:7d} {low:6d} {row_worst:6d}")
    print(f"worst settling {worst[0]} DBA cycles ({worst[1]}); {zero} steps pass through a grant "
          "of 0, which leaves a T-CONT with lo = 0 to its port's poll grants")
    return Result("level_sweep", worst[0], worst[0], 0.0, problems)


VARIANT_NAMES = ("xgs", "gpon")
SDU_MAXIMA = ((2000, 10000, 65535), (4000, 10000, 65535))
SDU_FRAMES = (1, 2)
SDU_SEEDS = (1, 2, 3, 4)
SDU_BEFORE = 40
SDU_AFTER = 40
SDU_PINNED = 100
SDU_CLIMB = 10
SDU_STEPS = ("up", "down", "pinned")
SDU_SHOWN = 4


def sdu_scenarios(maximum):
    """Offered loads of the three steps by name, and the cycle of the step.

    The pinned case offers 150% of the maximum from an empty queue, and its
    grant must sit on the maximum for the SDU_PINNED cycles before the step.
    """
    m = maximum
    return {
        "up": ([0.2 * m] * SDU_BEFORE + [0.8 * m] * SDU_AFTER, SDU_BEFORE),
        "down": ([0.8 * m] * SDU_BEFORE + [0.2 * m] * SDU_AFTER, SDU_BEFORE),
        "pinned": ([1.5 * m] * (SDU_PINNED + SDU_CLIMB) + [0.2 * m] * SDU_AFTER,
                   SDU_PINNED + SDU_CLIMB),
    }


@dataclass
class SduRun:
    step: str
    offered: float
    exact_settle: int
    float_settle: int
    largest: float
    problems: list


def sdu_steps(item):
    """The three steps of one loop fed by one source of whole SDUs, on both loops.

    The levels of the steps are units per frame with one header per SDU, so 20%
    and 80% of the maximum are the load on the line. The offered rate is the
    mean of the units that arrive with their headers per frame over the phase
    after the step. Settling counts the DBA cycles from the step to the last
    grant outside the band around it.
    """
    loop, kind, seed = item
    variant = onu_queue.HEADER_UNITS.index(loop.header)
    runs = []
    for step_name, (offered, step) in sdu_scenarios(loop.maximum).items():
        grants = {}
        for exact in (True, False):
            plant = SduPlant(loop, onu_queue.whole_sdus(kind, offered[0], variant, seed),
                             line_rate=True)
            grants[exact] = run(loop, offered, exact, plant)
        rate = float(np.mean(plant.arrived[step:])) / loop.frames
        settles = {exact: settling_cycles(grants[exact][step:], rate) for exact in grants}
        largest = max(float(np.max(series)) for series in grants.values())
        problems = []
        for exact, kind_name in ((True, "bit-exact"), (False, "floating")):
            if settles[exact] >= SDU_AFTER:
                problems.append(f"{kind_name} not within {SETTLE_BAND:.0%} of {rate:.1f} "
                                f"within the {SDU_AFTER} cycles run")
            elif settles[exact] > SETTLE_TARGET:
                problems.append(f"{kind_name} within {SETTLE_BAND:.0%} of {rate:.1f} after "
                                f"{settles[exact]} cycles, target {SETTLE_TARGET}")
            pinned = grants[exact][step - SDU_PINNED:step]
            if step_name == "pinned" and np.any(pinned != loop.maximum):
                problems.append(f"stimulus: {kind_name} grant not pinned at the maximum for the "
                                f"{SDU_PINNED} cycles before the step")
        if largest > loop.maximum:
            problems.append(f"grant {largest:.1f} above the maximum {loop.maximum}")
        runs.append(SduRun(step_name, rate, settles[True], settles[False], largest, problems))
    return runs


def sdu_sweep(base):
    """The three steps with each source of whole SDUs, over the maxima of both variants, DBA
    cycles of 1 and 2 frames, lo at 0 and 5% of the maximum, and several Poisson seeds.

    Return a Result by source, step and variant.
    """
    items = []
    for variant, maxima in enumerate(SDU_MAXIMA):
        for maximum in maxima:
            for frames in SDU_FRAMES:
                for low in SWEEP_LOW:
                    loop = Loop(**{**base.__dict__, "maximum": maximum, "lo": int(maximum * low),
                                   "frames": frames, "header": onu_queue.HEADER_UNITS[variant]})
                    for kind in onu_queue.SOURCE_KINDS:
                        for seed in (SDU_SEEDS if kind == "poisson" else (0,)):
                            items.append((loop, kind, seed))
    found = parallel_map(sdu_steps, items)

    # Print the settling of every run
    print(f"\nwhole SDUs, ONU queue {base.buffer_cycles} DBA cycles at the maximum; DBA cycles "
          f"to within {SETTLE_BAND:.0%} of the offered rate from the step, bit-exact/floating "
          f"('-' not within the {SDU_AFTER} cycles run), and the largest grant")
    print("variant maximum frames     lo source   " + "".join(f"{step:>20s}" for step in SDU_STEPS))

    def shown(settle):
        return "-" if settle >= SDU_AFTER else str(settle)

    groups = {}
    for (loop, kind, seed), runs in zip(items, found):
        variant = VARIANT_NAMES[onu_queue.HEADER_UNITS.index(loop.header)]
        source = f"{kind}{seed}" if kind == "poisson" else kind
        print(f"{variant:>7s} {loop.maximum:7d} {loop.frames:6d} {loop.lo:6d} {source:9s}"
              + "".join(f"{shown(sdu.exact_settle):>6s}/{shown(sdu.float_settle):<3s}"
                        f"{sdu.largest:9.0f} " for sdu in runs))
        label = f"m{loop.maximum}_f{loop.frames}_lo{loop.lo}" + (f"_s{seed}" if seed else "")
        for sdu in runs:
            groups.setdefault(f"sdu_{kind}_{sdu.step}_{variant}", []).append((loop, label, sdu))

    # Sum up each source, step and variant
    cases = {}
    for name, members in groups.items():
        runs = [sdu for _, _, sdu in members]
        settles = [max(sdu.exact_settle, sdu.float_settle) for sdu in runs]
        inside = sum(settle <= SETTLE_TARGET for settle in settles)
        unsettled = sum(settle >= SDU_AFTER for settle in settles)
        worst = {}
        for loop, _, sdu in members:
            worst[loop.maximum] = max(worst.get(loop.maximum, 0), sdu.exact_settle,
                                      sdu.float_settle)
        largest = max(sdu.largest / loop.maximum for loop, _, sdu in members)
        print(f"  pi_loop.{name}: {inside} of {len(runs)} runs within {SETTLE_TARGET} DBA cycles "
              f"on both loops, {unsettled} not within the {SDU_AFTER} cycles run; worst by maximum "
              + ", ".join(f"{maximum} {shown(settle)}" for maximum, settle in worst.items())
              + f"; largest grant {largest:.0%} of the maximum")
        failing = sum(bool(sdu.problems) for sdu in runs)
        problems = [f"{failing} of {len(runs)} runs fail"] if failing else []
        problems += [f"{label}: {problem}" for _, label, sdu in members
                     for problem in sdu.problems][:SDU_SHOWN]
        cases[f"pi_loop.{name}"] = Result(name, max(sdu.exact_settle for sdu in runs),
                                          max(sdu.float_settle for sdu in runs),
                                          max(sdu.largest for sdu in runs), problems, max(settles))
    return cases


RUN_LEVELS = (0.2, 0.8)
RUN_FRAMES = 400


def fully_used_runs(item):
    """Longest run of fully used readings (idle of at most one header) and the share of such
    readings that a queue fed by one source of whole SDUs at a load on the line of `level` of the
    maximum gives at a constant grant: the settled grant T(W) of the units sent W and the top of
    the 5% band, 1.05 W."""
    kind, variant, maximum, level = item
    header = onu_queue.HEADER_UNITS[variant]
    loop = Loop(maximum=maximum, lo=0, header=header)
    sizes = onu_queue.whole_sdus(kind, 0, variant).sizes
    mean = sum(sizes) / len(sizes)
    rate = level * maximum * mean / (mean + header)
    sent = onu_queue.phase_rate(onu_queue.whole_sdus(kind, rate, variant), RUN_FRAMES, header)
    found = []
    for grant in (int(settled_grant_of_sent(loop, sent)), int(1.05 * sent)):
        source = onu_queue.whole_sdus(kind, rate, variant)
        queue = onu_queue.SduQueue(header, onu_queue.sdu_mix(variant), 1 << 30)
        run = longest = used = 0
        for _ in range(RUN_FRAMES):
            queue.add(source.release())
            _, rest = queue.send(grant)
            run = run + 1 if rest <= header else 0
            used += rest <= header
            longest = max(longest, run)
        found.append((grant, longest, used / RUN_FRAMES))
    return sent, found


def print_runs():
    """Runs of fully used readings at a constant grant, by source, maximum and load, for
    information: a step from 20% to 80% needs its probe after two fully used readings, so a
    settled state at 20% whose runs reach two at every grant inside the band cannot both stay
    inside the band and follow the step within the target."""
    items = [(kind, variant, maximum, level) for kind in ("small", "fixed", "mix")
             for variant, maxima in enumerate(SDU_MAXIMA) for maximum in maxima
             for level in RUN_LEVELS]
    found = parallel_map(fully_used_runs, items)
    print(f"\nruns of fully used readings at a constant grant over {RUN_FRAMES} frames, for "
          "information: longest run and share of fully used readings at the settled grant "
          "T(W) and at the top of the 5% band, 1.05 W")
    print("source  variant maximum load        W   T(W) run share  1.05W run share")
    for (kind, variant, maximum, level), (sent, cells) in zip(items, found):
        (settled, run, share), (top, top_run, top_share) = cells
        print(f"{kind:7s} {VARIANT_NAMES[variant]:>7s} {maximum:7d} {level:4.0%} {sent:8.1f} "
              f"{settled:6d} {run:3d} {share:5.0%} {top:6d} {top_run:3d} {top_share:5.0%}")


IDLE_LOADS = tuple(0.20 + 0.05 * number for number in range(8))
IDLE_MAXIMA = (2000, 8000)
IDLE_MEAN = 64
IDLE_CONVERGE = 32
IDLE_MEASURED = 512
IDLE_TARGET = 0.10


def on_period_units(plant, cycles):
    """Idle and granted units of `plant` over the cycles in which its source has been on for
    SETTLE_TARGET cycles."""
    totals = [0, 0]
    for cycle in cycles:
        if all(plant.on[cycle - back] for back in range(SETTLE_TARGET)):
            totals[0] += plant.idle[cycle]
            totals[1] += plant.granted[cycle]
    return totals


def idle_port(item):
    """Idle and granted units of eight on-off T-CONTs of whole SDUs of the mix, each in its own
    loop, over the measured cycles: (on periods that have lasted SETTLE_TARGET cycles, every
    cycle), each as (idle, granted) for the bit-exact and the floating loop."""
    base, variant, seed = item
    maximum = IDLE_MAXIMA[variant]
    loop = Loop(**{**base.__dict__, "maximum": maximum, "lo": int(maximum * 0.05), "frames": 1,
                   "header": onu_queue.HEADER_UNITS[variant]})
    totals = {}
    for exact in (True, False):
        converged = [0, 0]
        every = [0, 0]
        for number, load in enumerate(IDLE_LOADS):
            rate = load * maximum
            source = onu_queue.OnOffSdus(onu_queue.whole_sdus("mix", rate, variant), IDLE_MEAN,
                                         IDLE_MEAN, seed * 100 + number, on=number % 2 == 0)
            plant = SduPlant(loop, source)
            run(loop, [rate] * (IDLE_CONVERGE + IDLE_MEASURED), exact, plant)
            measured = range(IDLE_CONVERGE, IDLE_CONVERGE + IDLE_MEASURED)
            every[0] += sum(plant.idle[cycle] for cycle in measured)
            every[1] += sum(plant.granted[cycle] for cycle in measured)
            idle, granted = on_period_units(plant, measured)
            converged[0] += idle
            converged[1] += granted
        totals[exact] = (converged, every)
    return totals


def sdu_idle(base):
    """Idle share of eight on-off T-CONTs of whole SDUs at 20% to 55% of the maximum while on, on
    several seeds; the target holds in on periods that have lasted SETTLE_TARGET cycles."""
    items = [(base, variant, seed) for variant in range(len(IDLE_MAXIMA)) for seed in SDU_SEEDS]
    found = parallel_map(idle_port, items)
    print(f"\non-off T-CONTs of whole SDUs of the mix at {IDLE_LOADS[0]:.0%} to "
          f"{IDLE_LOADS[-1]:.0%} of the maximum while on, on and off for {IDLE_MEAN} DBA cycles "
          f"on average, {IDLE_MEASURED} cycles after {IDLE_CONVERGE}; idle over granted units in "
          f"on periods that have lasted {SETTLE_TARGET} cycles, and over every cycle")
    print("variant maximum seed   bit-exact on    every   floating on    every")
    cases = {}
    for variant, name in enumerate(VARIANT_NAMES):
        shares = {True: [], False: []}
        for (_, item_variant, seed), totals in zip(items, found):
            if item_variant != variant:
                continue
            cells = []
            for exact in (True, False):
                converged, every = totals[exact]
                pair = (converged[0] / converged[1], every[0] / every[1])
                shares[exact].append(pair)
                cells += [f"{pair[0]:12.2%}", f"{pair[1]:9.2%}"]
            print(f"{name:>7s} {IDLE_MAXIMA[variant]:7d} {seed:4d}" + "".join(cells))
        problems = []
        for exact, kind_name in ((True, "bit-exact"), (False, "floating")):
            on = [pair[0] for pair in shares[exact]]
            every = [pair[1] for pair in shares[exact]]
            print(f"  {kind_name}: on periods worst {max(on):.2%}, median {np.median(on):.2%}; "
                  f"every cycle worst {max(every):.2%}, median {np.median(every):.2%}")
            if max(on) > IDLE_TARGET:
                problems.append(f"{kind_name} idle {max(on):.2%} of granted units in on periods "
                                f"(worst of {len(on)} seeds, median {np.median(on):.2%}), target "
                                f"{IDLE_TARGET:.0%}")
        cases[f"pi_loop.sdu_idle_{name}"] = Result(f"sdu_idle_{name}", 0, 0, 0.0, problems)
    return cases


SPARSE_SOURCES = ((0, 2000, 100, 100, "fixed"), (0, 2000, 100, 140, "fixed"),
                  (0, 4000, 200, 200, "fixed"), (1, 4000, 200, 200, "fixed"),
                  (1, 4000, 200, 280, "fixed"), (1, 8000, 400, 400, "fixed"),
                  (0, 2000, 100, 100, "mix"), (1, 4000, 200, 200, "mix"))
SPARSE_CYCLES = 160
SPARSE_FROM = 64


def sparse_source(item):
    """Idle share of the granted units and grants of the maximum over the cycles from SPARSE_FROM
    on, for one T-CONT started at lo whose source of whole SDUs offers less than about one SDU a
    frame, on the bit-exact and the floating loop."""
    variant, maximum, lo, rate, kind = item
    loop = Loop(maximum=maximum, lo=lo, frames=1, header=onu_queue.HEADER_UNITS[variant])
    found = []
    for exact in (True, False):
        plant = SduPlant(loop, onu_queue.whole_sdus(kind, rate, variant))
        grants = run(loop, [rate] * SPARSE_CYCLES, exact, plant, from_lo=True)
        idle = sum(plant.idle[SPARSE_FROM:]) / sum(plant.granted[SPARSE_FROM:])
        found.append((idle, int(np.sum(grants[SPARSE_FROM:] >= maximum))))
    return found


def sparse(base):
    """Constant sources of less than about one SDU a frame must converge: at most 10% of the
    granted units idle and no grant of the maximum once the loop has run SPARSE_FROM cycles."""
    found = parallel_map(sparse_source, SPARSE_SOURCES)
    print(f"\nsources of less than about one SDU a frame, started at lo, DBA cycles {SPARSE_FROM} to "
          f"{SPARSE_CYCLES - 1}: idle share of the granted units and grants of the maximum, "
          "bit-exact and floating")
    print("variant maximum     lo   rate source    bit-exact        floating")
    cases = {}
    for (variant, maximum, lo, rate, kind), runs in zip(SPARSE_SOURCES, found):
        print(f"{VARIANT_NAMES[variant]:>7s} {maximum:7d} {lo:6d} {rate:6d} {kind:7s}"
              + "".join(f"{idle:10.2%} {grants:4d}  " for idle, grants in runs))
        for (idle, grants), kind_name, suffix in zip(runs, ("bit-exact", "floating"),
                                                     ("", "_floating")):
            name = f"sparse_{kind}{suffix}"
            problems = cases.setdefault(f"pi_loop.{name}", Result(name, 0, 0, 0.0, [])).problems
            label = f"{VARIANT_NAMES[variant]} m{maximum} lo{lo} rate{rate}"
            if idle > IDLE_TARGET:
                problems.append(f"{label}: {kind_name} idle {idle:.2%} of granted units, target "
                                f"{IDLE_TARGET:.0%}")
            if grants:
                problems.append(f"{label}: {kind_name} grants the maximum {grants} times")
    return cases


LOW_ONOFF_MAXIMA = (2000, 4000)
LOW_ONOFF_CYCLES = 600


def low_onoff_port(item):
    """Idle over granted units of eight on-off T-CONTs at 5% to 12% of the maximum while on, each
    in its own loop started at lo with an assured figure of 5%, on for 40 + 4k frames and off
    for 40 + 3k, in on periods that have lasted SETTLE_TARGET cycles, bit-exact and floating."""
    variant, kind = item
    maximum = LOW_ONOFF_MAXIMA[variant]
    loop = Loop(maximum=maximum, lo=maximum // 20, frames=1, header=onu_queue.HEADER_UNITS[variant])
    shares = []
    for exact in (True, False):
        totals = [0, 0]
        for number in range(8):
            rate = (0.05 + 0.01 * number) * maximum
            source = onu_queue.PeriodicSdus(onu_queue.whole_sdus(kind, rate, variant),
                                            40 + 4 * number, 40 + 3 * number, on=number % 2 == 0)
            plant = SduPlant(loop, source)
            run(loop, [rate] * LOW_ONOFF_CYCLES, exact, plant, from_lo=True)
            idle, granted = on_period_units(plant, range(IDLE_CONVERGE, LOW_ONOFF_CYCLES))
            totals[0] += idle
            totals[1] += granted
        shares.append(totals[0] / totals[1])
    return shares


def low_onoff(base):
    """On-off sources of a few percent of the maximum must stay at or below 10% idle in on periods
    that have lasted SETTLE_TARGET cycles."""
    items = [(variant, kind) for variant in range(len(LOW_ONOFF_MAXIMA)) for kind in ("fixed", "mix")]
    found = parallel_map(low_onoff_port, items)
    print(f"\non-off T-CONTs at 5% to 12% of the maximum while on, assured 5%, on for 40 to 68 "
          f"frames and off for 40 to 61; idle over granted units in on periods that have lasted "
          f"{SETTLE_TARGET} cycles, bit-exact and floating")
    cases = {}
    for (variant, kind), shares in zip(items, found):
        name = VARIANT_NAMES[variant]
        print(f"{name:>7s} {LOW_ONOFF_MAXIMA[variant]:7d} {kind:7s}"
              + "".join(f"{share:10.2%}" for share in shares))
        problems = cases.setdefault(f"pi_loop.low_onoff_{name}", Result(f"low_onoff_{name}", 0, 0,
                                                                         0.0, [])).problems
        for share, kind_name in zip(shares, ("bit-exact", "floating")):
            if share > IDLE_TARGET:
                problems.append(f"{kind} {kind_name} idle {share:.2%} of granted units in on "
                                f"periods, target {IDLE_TARGET:.0%}")
    return cases


def read_known(path):
    """Case names of this check's rows in a known-failures file: row, case and reason, tab
    separated."""
    known = set()
    if path:
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                fields = line.rstrip("\n").split("\t")
                if len(fields) == 3 and fields[0].strip() == "pi_loop":
                    known.add(fields[1].strip())
    return known


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    base = Loop()
    parser.add_argument("--kp", type=lambda v: int(v, 0), default=base.kp)
    parser.add_argument("--ki", type=lambda v: int(v, 0), default=base.ki)
    parser.add_argument("--idle-setpoint", type=lambda v: int(v, 0), default=base.idle_setpoint)
    parser.add_argument("--maximum", type=int, default=base.maximum)
    parser.add_argument("--lo", type=int, default=base.lo)
    parser.add_argument("--frames", type=int, default=base.frames, help="frames per DBA cycle")
    parser.add_argument("--buffer-cycles", type=int, default=base.buffer_cycles,
                        help="ONU queue in DBA cycles at the maximum, 0 drops the excess")
    parser.add_argument("--header", type=int, default=base.header,
                        help="idle allowance, one XGEM header: 2 XGS-PON, 5 GPON")
    parser.add_argument("--rows", type=int, default=24)
    parser.add_argument("--no-sweep", action="store_true", help="run the given loop only")
    parser.add_argument("--sdu-only", action="store_true",
                        help="run the cases of sources of whole SDUs only")
    parser.add_argument("--known", help="known-failures file, the rows named pi_loop")
    parser.add_argument("--search", action="store_true", help="search the gain grid")
    args = parser.parse_args()

    loop = Loop(kp=args.kp, ki=args.ki, idle_setpoint=args.idle_setpoint, maximum=args.maximum,
                lo=args.lo, frames=args.frames, buffer_cycles=args.buffer_cycles,
                header=args.header)
    print(f"Kp 0x{loop.kp:04x} ({loop.kp / GAIN_ONE:.4f}), Ki 0x{loop.ki:04x} "
          f"({loop.ki / GAIN_ONE:.4f}), idle setpoint 0x{loop.idle_setpoint:04x}, "
          f"maximum {loop.maximum}, "
          f"lo {loop.lo}, {loop.frames} frames per DBA cycle, "
          f"ONU queue {loop.buffer_cycles} DBA cycles at the maximum, "
          f"idle allowance {loop.header}")
    roots = characteristic_roots(loop)
    print("small-signal poles of the plain PI: " + ", ".join(f"{abs(r):.3f}" for r in roots)
          + f" (magnitude), largest {np.max(np.abs(roots)):.3f}")
    linear = linear_step(loop, 160)
    print(f"small-signal step of the plain PI: final {linear[-1]:.3f} x offered, settles within "
          f"{SETTLE_BAND:.0%} after {settling_cycles(linear, linear[-1])} cycles")

    # The given loop in full, then the sweep
    cases = {}
    if not args.sdu_only:
        cases = {f"pi_loop.{result.case}": result for result in evaluate(loop, True, args.rows)}
        cases["pi_loop.low_rate"] = low_rate(loop)
    if not args.no_sweep and not args.sdu_only:
        found = sweep(loop)
        print_sweep(loop, found, "")
        for (maximum, frames, low), results in found.items():
            for result in results:
                cases[f"pi_loop.{result.case}_m{maximum}_f{frames}_lo{low}"] = result

        # A deeper ONU queue, for information only
        deeper = Loop(**{**loop.__dict__, "buffer_cycles": INFO_BUFFER_CYCLES})
        found = sweep(deeper)
        print_sweep(deeper, found, " for information, not counted")
        for case in scenarios(deeper):
            worst = max(max(result.exact_settle, result.float_settle, result.offered_settle)
                        for results in found.values() for result in results if result.case == case)
            print(f"  {case}: worst settling {worst} DBA cycles with a queue of "
                  f"{INFO_BUFFER_CYCLES} DBA cycles")

        # Steps between levels, and the step at each caution
        cases["pi_loop.level_sweep"] = level_sweep(loop)
        print_caution_steps()

    # Sources of whole SDUs
    if not args.no_sweep:
        whole = sdu_sweep(loop)
        whole.update(sdu_idle(loop))
        whole.update(sparse(loop))
        whole.update(low_onoff(loop))
        print_runs()
    else:
        whole = {}

    # Count every case, known failures apart
    known = read_known(args.known)
    if not args.no_sweep and not args.sdu_only:
        for case in scenarios(loop):
            swept = [result for name, result in cases.items() if name.startswith(f"pi_loop.{case}_m")]
            cases[f"pi_loop.sweep_{case}"] = Result(
                case, max(result.exact_settle for result in swept),
                max(result.float_settle for result in swept), max(result.largest for result in swept),
                problems=[f"{name[len('pi_loop.'):]}: {problem}" for name, result in cases.items()
                          if name.startswith(f"pi_loop.{case}_m") for problem in result.problems],
                offered_settle=max(result.offered_settle for result in swept))
            for name in [name for name in cases if name.startswith(f"pi_loop.{case}_m")]:
                del cases[name]
    present = [result for name, result in cases.items() if name != "pi_loop.level_sweep"]
    cases.update(whole)
    passed = failed = known_failed = 0
    for name, result in cases.items():
        if not result.problems and name in known:
            failed += 1
            print(f"FAIL   {name} passes but is listed as a known failure")
        elif not result.problems:
            passed += 1
        elif name in known:
            known_failed += 1
            print(f"KNOWN  {name}: {'; '.join(result.problems)} (known failure)")
        else:
            failed += 1
            print(f"FAIL   {name}: {'; '.join(result.problems)}")
    if not args.no_sweep:
        for name in sorted(known - set(cases)):
            if args.sdu_only and not name.startswith("pi_loop.sdu_"):
                continue
            failed += 1
            print(f"FAIL   {name} is listed as a known failure but did not run")
    if present:
        print(f"\nworst settling {worst_settling(present)} cycles, target {SETTLE_TARGET}")
    if known_failed:
        print(f"{known_failed} known failures, not counted below")
    print(f"{passed} passed, {failed} failed")

    if args.search:
        print("\nbest settings (worst settling, largest pole, Kp, Ki):")
        for worst_pair, radius, kp, ki in search(loop)[:20]:
            print(f"  {worst_pair:3d} cycles  pole {radius:.3f}  Kp 0x{kp:04x}  Ki 0x{ki:04x}")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
