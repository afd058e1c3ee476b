"""Rate-change rescale of the T-CONT state against the Rate changes rule.

The state is packed as the T-CONT state entry of the indirect tables. In the 25G/50G variant a
valid T-CONT whose ONU is at another rate shift has demand, carry, unserved, the forecast
backlog and epoch_mean (16 bits), the integral and the remaining occupancy (24 bits) scaled by
2^(s - rate_shift),
saturating upwards and dropping bits downwards, and both deficits scaled as signed values
saturating to [-2^23, 2^23 - 1]. It then takes rate_shift = s and sets rescale_hold. A held state
freezes its PI update until a DBA-cycle opening clears the hold. Other variants keep the state.
"""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

CLOCK_NS = 10
VARIANT_50G = 2

# T-CONT state entry: name, lowest bit, width
LAYOUT = (
    ("last_grant", 0, 16), ("dbru_age", 16, 4), ("dbru_seq", 20, 4), ("deficit_be", 24, 24),
    ("deficit_na", 48, 24), ("carry", 72, 16), ("countdown", 88, 3), ("demand", 91, 16),
    ("integral", 107, 24), ("valid", 131, 1), ("unserved", 132, 16), ("poll_countdown", 148, 8),
    ("remaining", 156, 24), ("cycle_granted", 180, 20), ("caution", 200, 2), ("probe", 202, 1),
    ("fresh", 203, 1), ("carry_age", 204, 3), ("backlog", 207, 16), ("fc_last", 223, 1),
    ("fc_cycle", 224, 1), ("fc_edge", 225, 1), ("rate_shift", 226, 2), ("rescale_hold", 228, 1),
    ("lp_last", 229, 1), ("lp_prior", 230, 1), ("lp_cycle", 231, 1), ("awake_cycle", 232, 1),
    ("lp_edge", 233, 1), ("epoch_mean", 234, 16), ("epoch_count", 250, 5), ("low", 255, 1),
)
SIGNED = ("deficit_be", "deficit_na")
SCALED_UNSIGNED = {"demand": 16, "carry": 16, "unserved": 16, "backlog": 16, "epoch_mean": 16,
                   "integral": 24, "remaining": 24}
DEFICIT_MAX = (1 << 23) - 1
DEFICIT_MIN = -(1 << 23)


def pack(state):
    value = 0
    for name, low, width in LAYOUT:
        value |= (state[name] & ((1 << width) - 1)) << low
    return value


def unpack(value):
    state = {}
    for name, low, width in LAYOUT:
        field = (value >> low) & ((1 << width) - 1)
        if name in SIGNED and field >> (width - 1):
            field -= 1 << width
        state[name] = field
    return state


def scale_unsigned(value, steps, width):
    if steps >= 0:
        return min(value << steps, (1 << width) - 1)
    return value >> -steps


def scale_signed(value, steps):
    if steps >= 0:
        return min(max(value * (1 << steps), DEFICIT_MIN), DEFICIT_MAX)
    return value >> -steps


def expected(variant, item, counts):
    """State and freeze flag after the rescale step of the estimate pass."""
    state = dict(item["state"])
    shift = item["shift"]
    if variant != VARIANT_50G or not item["active"]:
        counts["kept"] += 1
        return state, 0
    if item["init"]:
        counts["init"] += 1
        state["rate_shift"] = shift
        return state, 0
    if shift != state["rate_shift"]:
        steps = shift - state["rate_shift"]
        counts["up" if steps > 0 else "down"] += 1
        for name, width in SCALED_UNSIGNED.items():
            state[name] = scale_unsigned(state[name], steps, width)
        for name in SIGNED:
            state[name] = scale_signed(state[name], steps)
        state["rate_shift"] = shift
        state["rescale_hold"] = 1
        return state, 1
    if state["rescale_hold"]:
        counts["hold_cleared" if item["opens_cycle"] else "hold_kept"] += 1
        state["rescale_hold"] = 0 if item["opens_cycle"] else 1
        return state, 1
    counts["same_rate"] += 1
    return state, 0


def random_state(rng, variant):
    state = {}
    for name, _, width in LAYOUT:
        top = (1 << width) - 1
        if name in SIGNED:
            half = 1 << (width - 1)
            state[name] = rng.choice((rng.randrange(-half, half), rng.randrange(-3000, 3000),
                                      -half, half - 1, -1, 0, rng.randrange(-half, -half // 4)))
        elif name in SCALED_UNSIGNED:
            state[name] = rng.choice((rng.randrange(top + 1), rng.randrange(5000), top, 0, 1,
                                      rng.randrange(top // 8, top // 2)))
        else:
            state[name] = rng.randrange(top + 1)
    state["valid"] = 1
    state["rate_shift"] = rng.randrange(3) if variant == VARIANT_50G else rng.randrange(4)
    return state


def random_item(rng, variant):
    state = random_state(rng, variant)
    item = {"active": int(rng.random() < 0.9), "init": int(rng.random() < 0.1),
            "opens_cycle": int(rng.random() < 0.5),
            "shift": state["rate_shift"] if rng.random() < 0.4 else rng.randrange(3)}
    if item["init"]:
        state = {name: 0 for name, _, _ in LAYOUT}
    item["state"] = state
    return item


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_random_states(dut):
    """Random states at random rates, the hold at and between DBA-cycle openings."""
    variant = int(dut.VARIANT.value)
    rng = random.Random(11)
    cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start())
    dut.i_rst_n.value = 0
    for name in ("i_valid", "i_active", "i_init", "i_opens_cycle", "i_shift", "i_state"):
        getattr(dut, name).value = 0
    await ClockCycles(dut.i_clk, 3)
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1

    counts = dict.fromkeys(("kept", "init", "up", "down", "hold_cleared", "hold_kept",
                            "same_rate"), 0)
    errors = []
    for number in range(4000):
        item = random_item(rng, variant)
        want_state, want_freeze = expected(variant, item, counts)
        dut.i_valid.value = 1
        dut.i_active.value = item["active"]
        dut.i_init.value = item["init"]
        dut.i_opens_cycle.value = item["opens_cycle"]
        dut.i_shift.value = item["shift"]
        dut.i_state.value = pack(item["state"])
        await Timer(1, unit="ns")
        got_state = unpack(int(dut.o_state.value))
        got_freeze = int(dut.o_freeze.value)
        if (got_state, got_freeze) != (want_state, want_freeze):
            diff = {name: (got_state[name], want_state[name]) for name in want_state
                    if got_state[name] != want_state[name]}
            errors.append(f"item {number} {item}: fields (got, expected) {diff}, freeze "
                          f"{got_freeze} expected {want_freeze}")
        await FallingEdge(dut.i_clk)

    dut._log.info("variant %d: %s", variant, counts)
    if errors:
        for line in errors[:10]:
            dut._log.error(line)
        raise AssertionError(f"{len(errors)} mismatches, first: {errors[0]}")
    if variant == VARIANT_50G:
        assert all(counts.values()), f"a rule branch was not reached: {counts}"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_saturation(dut):
    """Largest figures moved up by two steps and deficits at both ends moved both ways."""
    variant = int(dut.VARIANT.value)
    cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start())
    dut.i_rst_n.value = 0
    await ClockCycles(dut.i_clk, 3)
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    counts = dict.fromkeys(("kept", "init", "up", "down", "hold_cleared", "hold_kept",
                            "same_rate"), 0)
    base = {name: 0 for name, _, _ in LAYOUT}
    cases = []
    for old, new in ((0, 2), (2, 0), (0, 1), (1, 0), (1, 2), (2, 1)):
        for demand, deficit in ((0xFFFF, DEFICIT_MAX), (0x4000, DEFICIT_MIN), (0x3FFF, -1),
                                (3, (1 << 21)), (1, -(1 << 21) - 1)):
            state = dict(base, valid=1, rate_shift=old, demand=demand, carry=demand,
                         unserved=demand, backlog=demand, epoch_mean=demand,
                         integral=demand << 8,
                         remaining=(demand << 8) | 0xFF, deficit_na=deficit,
                         deficit_be=-deficit - 1)
            cases.append({"active": 1, "init": 0, "opens_cycle": 1, "shift": new,
                          "state": state})
    for item in cases:
        want_state, want_freeze = expected(variant, item, counts)
        dut.i_valid.value = 1
        dut.i_active.value = item["active"]
        dut.i_init.value = item["init"]
        dut.i_opens_cycle.value = item["opens_cycle"]
        dut.i_shift.value = item["shift"]
        dut.i_state.value = pack(item["state"])
        await Timer(1, unit="ns")
        got_state = unpack(int(dut.o_state.value))
        assert (got_state, int(dut.o_freeze.value)) == (want_state, want_freeze), \
            f"{item}: got {got_state}, expected {want_state}"
        await FallingEdge(dut.i_clk)
    dut._log.info("%d saturation cases in variant %d, %s", len(cases), variant, counts)
