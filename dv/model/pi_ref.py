"""PI lane arithmetic, bit-exact reference."""

from dataclasses import dataclass, replace
from typing import NamedTuple

UNIT_MAX = 65535
INTEGRAL_FRAC = 8
SETPOINT_FRAC = 12
GAIN_FRAC = 12
GAIN_CAP = 1 << GAIN_FRAC
ERROR_W = 24
MEAN_W = 16
COUNT_MAX = 31
CAUTION_MAX = 3
# One XGEM header in grant units: XGS-PON words, GPON bytes
HEADER_UNITS = (2, 5)

# Cases of the update in the order they are tried, and what each can do
CASES = ("freeze", "hold", "full", "epoch", "low", "plain")
ACTIONS = ("held", "probe", "snap", "pi")


def recip(n):
    """Reciprocal table entry, floor(65536 / n), and 0 for n = 0."""
    return 0 if n == 0 else 65536 // n


def clamp(x, lo, hi):
    return min(max(x, lo), hi)


def wrap_signed(x, width):
    x &= (1 << width) - 1
    return x - (1 << width) if x >> (width - 1) else x


@dataclass
class PiState:
    """The PI fields of one T-CONT state entry."""
    integral: int = 0
    demand: int = 0
    epoch_mean: int = 0
    epoch_count: int = 0
    low: int = 0
    probe: int = 0
    caution: int = 0
    fresh: int = 0

    @classmethod
    def initial(cls, lo):
        """The fields as state initialization leaves them."""
        return cls(integral=lo << INTEGRAL_FRAC, demand=lo)


class Case(NamedTuple):
    """The case of the update table taken, what it did and, for the PI, its branch.

    `action` is held, probe (demand to hi), snap or pi. `branch` is inside,
    above or below with _integrate appended when the integral moved, and
    empty unless the action is pi.
    """
    name: str
    action: str
    branch: str = ""


def figures(fixed_size, fixed_interval, assured, maximum, scale):
    """Return F, As, lo and hi of one T-CONT."""
    fixed_rate = (fixed_size * recip(fixed_interval + 1)) >> 16
    assured_scaled = (assured * scale) >> 16
    lo = min(fixed_rate + assured_scaled, UNIT_MAX)
    hi = max(maximum, lo)
    return fixed_rate, assured_scaled, lo, hi


def averages(gsum, isum, count):
    """Return G and I, the per-frame received and idle units."""
    received = min((gsum * recip(count)) >> 16, UNIT_MAX)
    idle = min((isum * recip(count)) >> 16, UNIT_MAX)
    return received, idle


def estimate(integral):
    """The grant estimate E."""
    return integral >> INTEGRAL_FRAC


def target(rate, idle_setpoint, header):
    """T(x), the grant that carries the data rate x with the setpoint's share and the allowance
    idle."""
    return rate + ((idle_setpoint * rate) >> SETPOINT_FRAC) + header + 1


def threshold(caution, fresh):
    """K, the fully used readings in a row that start a probe."""
    return 2 << (max(caution - 1, 0) if fresh else caution)


def mean_step(mean, count, rate):
    """Return the new (epoch_mean, epoch_count) after one reading of `rate`."""
    count = min(count + 1, COUNT_MAX)
    return mean + (((rate - mean) * recip(count)) >> 16), count


def fully_used(idle, header):
    """No idle, or an idle pad of at most one header."""
    return idle <= header


def probe_start(units, caution, hi):
    """The first probe grant: the maximum at caution 0, else `units` times 8, 4 or 2, at most the
    maximum."""
    return hi if caution == 0 else min(hi, units << (4 - caution))


def jumped(rate, grant, lo, header):
    """The grant estimate lies at its floor, lo + A at most, and the data rate more than a
    quarter and one allowance above it."""
    return grant <= lo + header + 1 and rate > grant + (grant >> 2) + header + 1


def idle_error(integral, rate, idle_setpoint, header):
    """e, the error of a grant of E that carried the data rate `rate`, signed 24 bits."""
    grant = estimate(integral)
    raw = ((idle_setpoint * grant) >> SETPOINT_FRAC) + header + 1 - (grant - rate)
    return wrap_signed(raw, ERROR_W)


def held(state, lo, hi):
    """Demand and integral put inside [lo, hi], every other field kept."""
    return replace(state, integral=clamp(state.integral, lo << INTEGRAL_FRAC, hi << INTEGRAL_FRAC),
                   demand=clamp(state.demand, lo, hi))


def snapped(state, rate, lo, hi, idle_setpoint, header):
    """Demand and integral set to the target grant of `rate`."""
    demand = clamp(target(rate, idle_setpoint, header), lo, hi)
    return replace(state, integral=demand << INTEGRAL_FRAC, demand=demand)


def pi_step(state, rate, weight, lo, hi, idle_setpoint, kp, ki, header):
    """Return the state after the PI with the rate `rate` and the weight `weight`, and its
    branch."""
    lo_integral = lo << INTEGRAL_FRAC
    hi_integral = hi << INTEGRAL_FRAC
    grant = estimate(state.integral)
    error = idle_error(state.integral, rate, idle_setpoint, header)
    kp_weighted = min(weight * kp, GAIN_CAP)
    ki_weighted = min(weight * ki, GAIN_CAP)
    control = ((kp_weighted * error) >> GAIN_FRAC) + grant
    demand = clamp(control, lo, hi)

    if control > hi:
        branch = "above"
    elif control < lo:
        branch = "below"
    else:
        branch = "inside"
    integrates = branch == "inside" or (branch == "above" and error < 0) \
        or (branch == "below" and error > 0)
    if integrates:
        increment = (ki_weighted * error) >> (GAIN_FRAC - INTEGRAL_FRAC)
        integral = clamp(state.integral + increment, lo_integral, hi_integral)
        branch += "_integrate"
    else:
        integral = clamp(state.integral, lo_integral, hi_integral)
    return replace(state, integral=integral, demand=demand), branch


def pi_update(state, lo, hi, received, idle, freeze, idle_setpoint, kp, ki,
              header=HEADER_UNITS[0]):
    """Return the new PiState of one PI update and the Case taken.

    `received` and `idle` are G and I of the closed observation entry,
    `freeze` is set when the entry is invalid or a hold of Forecasts, low
    power or a rate change applies, and `header` is H of the variant and
    rate. The state passed in is not changed.
    """
    # Keep every field on a freeze or a hold
    if freeze:
        return held(state, lo, hi), Case("freeze", "held")
    if received == 0:
        return held(state, lo, hi), Case("hold", "held")

    rate = received - idle
    grant = estimate(state.integral)
    limit = threshold(state.caution, state.fresh)

    # Count a fully used reading in the epoch and probe from the threshold or a jump on
    if fully_used(idle, header):
        new = replace(state, epoch_count=0, low=0) if state.low else replace(state)
        new.epoch_mean, new.epoch_count = mean_step(new.epoch_mean, new.epoch_count, rate)
        if state.probe or new.epoch_count >= limit or jumped(rate, grant, lo, header):
            new = held(new, lo, hi)
            if not state.probe:
                new.demand = clamp(probe_start(max(grant, rate), state.caution, hi), lo, hi)
            elif received >= new.demand - (new.demand >> 4):
                new.demand = min(hi, new.demand << 1)
            new.probe = 1
            return new, Case("full", "probe")
        return held(new, lo, hi), Case("full", "held")

    # Close the epoch: snap after a long probe or one that found a rise, else take the PI
    # weighted by its readings
    if state.epoch_count > 0 and not state.low:
        mean, count = mean_step(state.epoch_mean, state.epoch_count, rate)
        rose = target(mean, idle_setpoint, header) > grant + (grant >> 2)
        if state.probe and (count > limit + 2 or rose):
            new = snapped(state, mean, lo, hi, idle_setpoint, header)
            new.fresh = 1
            case = Case("epoch", "snap")
        else:
            new, branch = pi_step(state, mean, count, lo, hi, idle_setpoint, kp, ki, header)
            if state.probe:
                new.caution = min(state.caution + 1, CAUTION_MAX)
            new.fresh = 0
            case = Case("epoch", "pi", branch)
        new.probe = 0
        new.epoch_count = 0
        new.epoch_mean = 0
        return new, case

    # Snap a low run to its mean at its second reading, or at the threshold while its mean is 0;
    # a snap after a snapped probe shows that the probe found no lasting rise
    if 4 * rate < 3 * grant:
        new = replace(state) if state.low else replace(state, epoch_count=0, epoch_mean=0, low=1)
        new.epoch_mean, new.epoch_count = mean_step(new.epoch_mean, new.epoch_count, rate)
        if new.epoch_count >= (limit if new.epoch_mean == 0 else 2):
            new = snapped(new, new.epoch_mean, lo, hi, idle_setpoint, header)
            new.low = 0
            new.epoch_count = 0
            new.epoch_mean = 0
            if state.fresh:
                new.caution = min(state.caution + 1, CAUTION_MAX)
                new.fresh = 0
            return new, Case("low", "snap")
        new, branch = pi_step(new, rate, 1, lo, hi, idle_setpoint, kp, ki, header)
        return new, Case("low", "pi", branch)

    # Take the plain PI
    new = replace(state, low=0, epoch_count=0, epoch_mean=0)
    new, branch = pi_step(new, rate, 1, lo, hi, idle_setpoint, kp, ki, header)
    return new, Case("plain", "pi", branch)


@dataclass
class LaneIn:
    init: bool
    update: bool
    freeze: bool
    gsum: int
    isum: int
    count: int
    fixed_size: int
    fixed_interval: int
    assured: int
    maximum: int
    scale: int
    idle_setpoint: int
    kp: int
    ki: int
    integral: int
    demand: int
    epoch_mean: int = 0
    epoch_count: int = 0
    low: int = 0
    probe: int = 0
    caution: int = 0
    fresh: int = 0
    header: int = HEADER_UNITS[0]


@dataclass
class LaneOut:
    integral: int
    demand: int
    assured_scaled: int
    lo: int
    hi: int
    epoch_mean: int = 0
    epoch_count: int = 0
    low: int = 0
    probe: int = 0
    caution: int = 0
    fresh: int = 0
    case: Case = Case("pass", "")


def lane(x: LaneIn) -> LaneOut:
    """One T-CONT through the PI lane: initialization, then the update."""
    _, assured_scaled, lo, hi = figures(x.fixed_size, x.fixed_interval,
                                        x.assured, x.maximum, x.scale)
    state = PiState(integral=x.integral, demand=x.demand, epoch_mean=x.epoch_mean,
                    epoch_count=x.epoch_count, low=x.low, probe=x.probe, caution=x.caution,
                    fresh=x.fresh)
    case = Case("pass", "")
    if x.init:
        state = PiState.initial(lo)
    if x.update:
        received, idle = averages(x.gsum, x.isum, x.count)
        state, case = pi_update(state, lo, hi, received, idle, x.freeze, x.idle_setpoint,
                                x.kp, x.ki, x.header)
    # The lane's As output is a unit field, saturated like every other figure
    return LaneOut(integral=state.integral, demand=state.demand,
                   assured_scaled=min(assured_scaled, UNIT_MAX), lo=lo, hi=hi,
                   epoch_mean=state.epoch_mean, epoch_count=state.epoch_count, low=state.low,
                   probe=state.probe, caution=state.caution, fresh=state.fresh, case=case)
