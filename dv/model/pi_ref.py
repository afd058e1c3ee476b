"""PI lane arithmetic, bit-exact reference."""

from dataclasses import dataclass

UNIT_MAX = 65535
INTEGRAL_FRAC = 8
SETPOINT_FRAC = 12
GAIN_FRAC = 12
ERROR_W = 24
ERROR_MAX = (1 << (ERROR_W - 1)) - 1
CLIMB_MAX = 2
BOOST_SHIFT = 3
SETTLE_NONE = 0
SETTLE_DUE = 1
SETTLE_FIRST = 2
SETTLE_SECOND = 3
# One XGEM header in grant units: XGS-PON words, GPON bytes
HEADER_UNITS = (2, 5)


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
    climb: int = 0
    settle: int = 0
    header: int = HEADER_UNITS[0]


@dataclass
class LaneOut:
    integral: int
    demand: int
    assured_scaled: int
    lo: int
    hi: int
    branch: str = "pass"
    climb: int = 0
    settle: int = 0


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


def pi_step(integral, lo, hi, error, kp, ki):
    """Return the (integral, demand, branch) of the plain PI with error `error`."""
    lo_integral = lo << INTEGRAL_FRAC
    hi_integral = hi << INTEGRAL_FRAC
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


def settle_step(settle):
    """Return the settle state after an update that skips its observation."""
    return {SETTLE_FIRST: SETTLE_DUE, SETTLE_SECOND: SETTLE_NONE}.get(settle, settle)


def pi_update(integral, demand, lo, hi, received, idle, freeze,
              idle_setpoint, saturation_setpoint, kp, ki, climb=0, settle=0,
              header=HEADER_UNITS[0]):
    """Return the new (integral, demand, climb, settle, branch) of one PI update.

    `header` is one XGEM header of the variant (HEADER_UNITS); the idle
    allowance is one unit more.
    """
    allowance = header + 1
    lo_integral = lo << INTEGRAL_FRAC
    hi_integral = hi << INTEGRAL_FRAC
    held = clamp(integral, lo_integral, hi_integral), clamp(demand, lo, hi)

    # Freeze or hold keeps the climb and steps the settle
    if freeze or received == 0:
        return (*held, climb, settle_step(settle), "freeze" if freeze else "hold")

    # Skip the observation of a grant decided before a snap
    if settle in (SETTLE_FIRST, SETTLE_SECOND):
        return (*held, 0, settle_step(settle), "settle")

    idle_error = wrap_signed(((idle_setpoint * received) >> SETPOINT_FRAC) + allowance - idle,
                             ERROR_W)

    # Fully used grants: the first takes the plain PI, the rest the boosted error
    if idle == 0:
        if climb == 0:
            new_integral, new_demand, branch = pi_step(integral, lo, hi, idle_error, kp, ki)
            return new_integral, new_demand, 1, SETTLE_NONE, branch + "_full"
        error = (saturation_setpoint * received) >> SETPOINT_FRAC
        error = min(error << (BOOST_SHIFT * min(climb, CLIMB_MAX)), ERROR_MAX)
        new_integral, new_demand, branch = pi_step(integral, lo, hi, error, kp, ki)
        return new_integral, new_demand, CLIMB_MAX, SETTLE_NONE, \
            branch + f"_boost{min(climb, CLIMB_MAX)}"

    # Hold a padded allocation end during a climb
    if idle <= header and climb:
        return (*held, climb, SETTLE_NONE, "pad")

    # Snap to the data rate after a climb, and once more after its hold
    if idle > header and (climb or settle == SETTLE_DUE):
        rate = received - idle
        new_demand = clamp(rate + ((idle_setpoint * rate) >> SETPOINT_FRAC) + allowance, lo, hi)
        if climb:
            return new_demand << INTEGRAL_FRAC, new_demand, 0, SETTLE_FIRST, "snap"
        return new_demand << INTEGRAL_FRAC, new_demand, 0, SETTLE_SECOND, "snap2"

    # Plain PI towards the idle setpoint plus the allowance
    new_integral, new_demand, branch = pi_step(integral, lo, hi, idle_error, kp, ki)
    return new_integral, new_demand, 0, SETTLE_NONE, branch


def lane(x: LaneIn) -> LaneOut:
    """One T-CONT through the PI lane."""
    _, assured_scaled, lo, hi = figures(x.fixed_size, x.fixed_interval,
                                        x.assured, x.maximum, x.scale)
    integral, demand, climb, settle = x.integral, x.demand, x.climb, x.settle
    branch = "pass"
    if x.init:
        integral, demand, climb, settle = lo << INTEGRAL_FRAC, lo, 0, 0
    if x.update:
        received, idle = averages(x.gsum, x.isum, x.count)
        integral, demand, climb, settle, branch = pi_update(
            integral, demand, lo, hi, received, idle, x.freeze, x.idle_setpoint,
            x.saturation_setpoint, x.kp, x.ki, climb, settle, x.header)
    # The lane's As output is a unit field, saturated like every other figure
    return LaneOut(integral=integral, demand=demand,
                   assured_scaled=min(assured_scaled, UNIT_MAX), lo=lo, hi=hi,
                   branch=branch, climb=climb, settle=settle)
