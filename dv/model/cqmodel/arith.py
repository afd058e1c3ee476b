"""Estimate arithmetic of the computation."""

UNIT_MAX = 0xFFFF
OBS_MAX = (1 << 20) - 1
FRAME_COUNT_MAX = 31
ERROR_MAX = (1 << 23) - 1
CLIMB_MAX = 2
XGS_HEADER = 2


def recip(n):
    return 0 if n == 0 else 65536 // n


def clamp(value, low, high):
    return min(max(value, low), high)


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def figures(sla, assured_scale):
    """Return (F, As, lo, hi) of an active SLA entry."""
    fixed_rate = (sla.fixed_size * recip(sla.fixed_interval + 1)) >> 16
    assured_scaled = (sla.assured * assured_scale) >> 16
    low = min(fixed_rate + assured_scaled, UNIT_MAX)
    high = max(sla.maximum, low)
    return fixed_rate, assured_scaled, low, high


def _pi_terms(integral, low, high, error, kp, ki):
    """Return the (integral, demand) of the plain PI with error `error`."""
    proportional = (kp * error) >> 12
    output = proportional + (integral >> 8)
    new_demand = clamp(output, low, high)
    integrates = (low <= output <= high) or (output > high and error < 0) or (output < low and error > 0)
    if integrates:
        new_integral = clamp(integral + ((ki * error) >> 4), low << 8, high << 8)
    else:
        new_integral = clamp(integral, low << 8, high << 8)
    return new_integral, new_demand


def settle_step(settle):
    """Return the settle state after an update that skips its observation."""
    return {2: 1, 3: 0}.get(settle, settle)


def pi_update(integral, demand, low, high, data, idle, invalid, frames,
              idle_setpoint, saturation_setpoint, kp, ki, climb=0, settle=0, header=XGS_HEADER):
    """Return the new (integral, demand, climb, settle) of one T-CONT at a DBA-cycle boundary.

    `header` is one XGEM header in the variant's units; the idle allowance is one unit more.
    """
    allowance = header + 1
    g_sum = data + idle
    i_sum = idle
    served = min((g_sum * recip(frames)) >> 16, UNIT_MAX)
    idle_rate = min((i_sum * recip(frames)) >> 16, UNIT_MAX)
    held_integral = clamp(integral, low << 8, high << 8)
    held_demand = clamp(demand, low, high)

    # Freeze or hold, the skipped reading was the stale one
    if invalid or served == 0:
        return held_integral, held_demand, climb, settle_step(settle)

    # Hold the reading of a grant decided before a snap
    if settle in (2, 3):
        return held_integral, held_demand, 0, settle_step(settle)

    idle_error = signed(((idle_setpoint * served) >> 12) + allowance - idle_rate, 24)

    # First fully used reading, plain PI with no idle
    if idle_rate == 0 and climb == 0:
        new_integral, new_demand = _pi_terms(integral, low, high, idle_error, kp, ki)
        return new_integral, new_demand, 1, 0

    # Fully used again, boosted by 8 and then 64
    if idle_rate == 0:
        shift = 3 * min(climb, CLIMB_MAX)
        error = min(((saturation_setpoint * served) >> 12) << shift, ERROR_MAX)
        new_integral, new_demand = _pi_terms(integral, low, high, error, kp, ki)
        return new_integral, new_demand, CLIMB_MAX, 0

    # An idle pad of at most one header while climbing
    if idle_rate <= header and climb:
        return held_integral, held_demand, climb, 0

    # Snap to the data rate after a climb, and once more after the hold
    if idle_rate > header and (climb or settle == 1):
        rate = served - idle_rate
        new_demand = clamp(rate + ((idle_setpoint * rate) >> 12) + allowance, low, high)
        return new_demand << 8, new_demand, 0, 2 if climb else 3

    # Plain PI towards the idle setpoint plus the allowance
    new_integral, new_demand = _pi_terms(integral, low, high, idle_error, kp, ki)
    return new_integral, new_demand, 0, 0


def records_needed(grant, split):
    return -(-grant // split)


# Rate-change rescale: the state fields in units per frame and their widths
RESCALED_UNSIGNED = (("demand", 16), ("carry", 16), ("unserved", 16), ("backlog", 16),
                     ("integral", 24), ("remaining", 24))
RESCALED_SIGNED = ("deficit_na", "deficit_be")


def scale_by_shift(value, factor, low, high):
    """value x 2^factor: a left shift saturates to [low, high], a right shift drops the bits
    shifted out (floor, so signed values round down)."""
    if factor >= 0:
        return clamp(value << factor, low, high)
    return value >> -factor


def rescale(state, shift):
    """Rescale a valid state from its rate_shift to `shift` and set rescale_hold."""
    factor = shift - state.rate_shift
    for name, width in RESCALED_UNSIGNED:
        setattr(state, name, scale_by_shift(getattr(state, name), factor, 0, (1 << width) - 1))
    for name in RESCALED_SIGNED:
        value = scale_by_shift(getattr(state, name), factor, -ERROR_MAX - 1, ERROR_MAX)
        setattr(state, name, value)
    state.rate_shift = shift
    state.rescale_hold = 1
