"""PI lane arithmetic, bit-exact reference."""

from dataclasses import dataclass

UNIT_MAX = 65535
INTEGRAL_FRAC = 8
SETPOINT_FRAC = 12
GAIN_FRAC = 12
ERROR_W = 24


def recip(n):
    """Reciprocal table entry, floor(65536 / n), and 0 for n = 0."""
    return 0 if n == 0 else 65536 // n


def clamp(x, lo, hi):
    return min(max(x, lo), hi)


def wrap_signed(x, width):
    x &= (1 << width) - 1
    return x - (1 << width) if x >> (width - 1) else x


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
    saturation_setpoint: int
    kp: int
    ki: int
    integral: int
    demand: int


@dataclass
class LaneOut:
    integral: int
    demand: int
    assured_scaled: int
    lo: int
    hi: int
    branch: str = "pass"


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


def pi_update(integral, demand, lo, hi, received, idle, freeze,
              idle_setpoint, saturation_setpoint, kp, ki):
    """Return the new (integral, demand) of one PI update and its branch."""
    lo_integral = lo << INTEGRAL_FRAC
    hi_integral = hi << INTEGRAL_FRAC
    if freeze or received == 0:
        branch = "freeze" if freeze else "hold"
        return clamp(integral, lo_integral, hi_integral), clamp(demand, lo, hi), branch

    setpoint = idle_setpoint if idle > 0 else saturation_setpoint
    error = wrap_signed(((setpoint * received) >> SETPOINT_FRAC) - idle, ERROR_W)
    proportional = (kp * error) >> GAIN_FRAC
    control = proportional + (integral >> INTEGRAL_FRAC)
    new_demand = clamp(control, lo, hi)

    integrate = (lo <= control <= hi) or (control > hi and error < 0) \
        or (control < lo and error > 0)
    if control > hi:
        branch = "above"
    elif control < lo:
        branch = "below"
    else:
        branch = "inside"
    if integrate:
        increment = (ki * error) >> (GAIN_FRAC - INTEGRAL_FRAC)
        new_integral = clamp(integral + increment, lo_integral, hi_integral)
        branch += "_integrate"
    else:
        new_integral = clamp(integral, lo_integral, hi_integral)
    return new_integral, new_demand, branch


def lane(x: LaneIn) -> LaneOut:
    """One T-CONT through the PI lane."""
    _, assured_scaled, lo, hi = figures(x.fixed_size, x.fixed_interval,
                                        x.assured, x.maximum, x.scale)
    integral, demand = x.integral, x.demand
    branch = "pass"
    if x.init:
        integral, demand = lo << INTEGRAL_FRAC, lo
    if x.update:
        received, idle = averages(x.gsum, x.isum, x.count)
        integral, demand, branch = pi_update(integral, demand, lo, hi, received, idle,
                                     x.freeze, x.idle_setpoint,
                                     x.saturation_setpoint, x.kp, x.ki)
    # The lane's As output is a unit field, saturated like every other figure
    return LaneOut(integral=integral, demand=demand,
                   assured_scaled=min(assured_scaled, UNIT_MAX), lo=lo, hi=hi,
                   branch=branch)
