"""Estimate arithmetic of the computation."""

UNIT_MAX = 0xFFFF
OBS_MAX = (1 << 20) - 1
FRAME_COUNT_MAX = 31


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


def pi_update(integral, demand, low, high, data, idle, invalid, frames,
              idle_setpoint, saturation_setpoint, kp, ki):
    """Return the new (integral, demand) of one T-CONT at a DBA-cycle boundary."""
    g_sum = data + idle
    i_sum = idle
    served = min((g_sum * recip(frames)) >> 16, UNIT_MAX)
    idle_rate = min((i_sum * recip(frames)) >> 16, UNIT_MAX)

    # Freeze or hold
    if invalid or served == 0:
        return clamp(integral, low << 8, high << 8), clamp(demand, low, high)

    # Proportional and integral terms
    setpoint = idle_setpoint if idle_rate > 0 else saturation_setpoint
    error = signed(((setpoint * served) >> 12) - idle_rate, 24)
    proportional = (kp * error) >> 12
    output = proportional + (integral >> 8)
    new_demand = clamp(output, low, high)
    integrates = (low <= output <= high) or (output > high and error < 0) or (output < low and error > 0)
    if integrates:
        new_integral = clamp(integral + ((ki * error) >> 4), low << 8, high << 8)
    else:
        new_integral = clamp(integral, low << 8, high << 8)
    return new_integral, new_demand


def records_needed(grant, split):
    return -(-grant // split)
