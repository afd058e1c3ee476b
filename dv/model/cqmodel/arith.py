"""Estimate arithmetic of the computation."""

UNIT_MAX = 0xFFFF
OBS_MAX = (1 << 20) - 1
FRAME_COUNT_MAX = 31
ERROR_MAX = (1 << 23) - 1
COUNT_MAX = 31
CAUTION_MAX = 3
GAIN_ONE = 1 << 12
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


def pi_update(state, low, high, data, idle, invalid, frames, idle_setpoint, kp, ki,
              header=XGS_HEADER):
    """Run the PI update of one T-CONT at a DBA-cycle boundary on the PI fields of `state`
    (demand, integral, epoch_mean, epoch_count, low, probe, caution, fresh) and return the name
    of the case taken.

    `data` and `idle` are the sums of the closed observation entry over `frames` frames, and
    `header` is one XGEM header in the units of the T-CONT's rate.
    """
    received = min(((data + idle) * recip(frames)) >> 16, UNIT_MAX)
    idle_rate = min((idle * recip(frames)) >> 16, UNIT_MAX)
    rate = received - idle_rate
    estimate = state.integral >> 8
    allowance = header + 1
    epoch_open = state.epoch_count > 0 and state.low == 0
    fully_used = idle_rate <= header
    jump = estimate <= low + allowance and rate > estimate + (estimate >> 2) + allowance
    threshold = 2 << (max(state.caution - 1, 0) if state.fresh else state.caution)

    def hold():
        state.demand = clamp(state.demand, low, high)
        state.integral = clamp(state.integral, low << 8, high << 8)

    def snap(value):
        state.demand = clamp(value + ((idle_setpoint * value) >> 12) + allowance, low, high)
        state.integral = state.demand << 8

    def add_reading():
        state.epoch_count = min(state.epoch_count + 1, COUNT_MAX)
        state.epoch_mean += ((rate - state.epoch_mean) * recip(state.epoch_count)) >> 16

    def control(value, weight):
        error = signed(((idle_setpoint * estimate) >> 12) + allowance - estimate + value, 24)
        output = ((min(weight * kp, GAIN_ONE) * error) >> 12) + estimate
        state.demand = clamp(output, low, high)
        if low <= output <= high or (output > high and error < 0) or (output < low and error > 0):
            state.integral += (min(weight * ki, GAIN_ONE) * error) >> 4
        state.integral = clamp(state.integral, low << 8, high << 8)

    def close():
        state.epoch_count = 0
        state.epoch_mean = 0

    # Keep the epoch, the low run and the probe on a freeze or a hold
    if invalid:
        hold()
        return "freeze"
    if received == 0:
        hold()
        return "hold"

    # Add a fully used reading to the epoch and probe from the threshold or a jump on
    if fully_used:
        if state.low:
            state.epoch_count = 0
            state.low = 0
        add_reading()
        hold()
        if state.probe or state.epoch_count >= threshold or jump:
            if not state.probe:
                start = max(estimate, rate)
                state.demand = high if state.caution == 0 else \
                    clamp(start << (4 - state.caution), low, high)
            elif received >= state.demand - (state.demand >> 4):
                state.demand = min(high, 2 * state.demand)
            state.probe = 1
        return "full"

    # Close the epoch, the queue having run empty
    if epoch_open:
        add_reading()
        needed = state.epoch_mean + ((idle_setpoint * state.epoch_mean) >> 12) + allowance
        rose = needed > estimate + (estimate >> 2)
        if state.probe and (state.epoch_count > threshold + 2 or rose):
            snap(state.epoch_mean)
            state.fresh = 1
        else:
            control(state.epoch_mean, state.epoch_count)
            if state.probe:
                state.caution = min(state.caution + 1, CAUTION_MAX)
            state.fresh = 0
        state.probe = 0
        close()
        return "epoch"

    # Snap a run of readings below three quarters of the estimate at its second reading, or at
    # the threshold while the run has carried no data
    if 4 * rate < 3 * estimate:
        if not state.low:
            close()
            state.low = 1
        add_reading()
        if state.epoch_count >= (threshold if state.epoch_mean == 0 else 2):
            snap(state.epoch_mean)
            state.low = 0
            close()
            if state.fresh:
                state.caution = min(state.caution + 1, CAUTION_MAX)
                state.fresh = 0
        else:
            control(rate, 1)
        return "low"

    # Take the plain PI
    state.low = 0
    close()
    control(rate, 1)
    return "plain"


def records_needed(grant, split):
    return -(-grant // split)


# Rate-change rescale: the state fields in units per frame and their widths
RESCALED_UNSIGNED = (("demand", 16), ("carry", 16), ("unserved", 16), ("backlog", 16),
                     ("epoch_mean", 16), ("integral", 24), ("remaining", 24))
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
