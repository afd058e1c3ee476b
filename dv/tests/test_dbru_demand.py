"""Status-reporting demand stage against the reported-demand rule, with stalls.

The stage also applies the freeze case of the PI update that a rate change asks for, and in the
25G/50G variant reads a new report's occupancy in words as ceil(words / 2^(2 - s)) quanta at the
ONU's rate shift s.
"""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from cqmodel.dbru import report_demand
from cqmodel.entries import StateEntry

CLOCK_NS = 10
SEQ_MAX = 15
AGE_MAX = 15
UNIT_MAX = 0xFFFF
OCCUPANCY_MAX = (1 << 24) - 1
INTEGRAL_MAX = (1 << 24) - 1
INTEGRAL_FRAC = 8
VARIANT_50G = 2

# PI fields of i_pi, i_stored_pi and o_pi (cq_pi_state_t), (name, width) from bit 0 upwards
PI_FIELDS = (("fresh", 1), ("caution", 2), ("probe", 1), ("low", 1), ("epoch_count", 5),
             ("epoch_mean", 16))

INPUTS = ("i_valid", "i_active", "i_init", "i_reporting", "i_opens_cycle", "i_stale_limit",
          "i_report_seq", "i_report_occupancy", "i_dbru_seq", "i_dbru_age", "i_remaining", "i_lo",
          "i_hi", "i_demand", "i_integral", "i_pi", "i_forecast", "i_need", "i_shift",
          "i_freeze", "i_stored_demand", "i_stored_integral", "i_stored_pi", "i_assured_scaled")
OUTPUTS = ("o_demand", "o_integral", "o_dbru_seq", "o_dbru_age", "o_remaining", "o_pi",
           "o_alloc_demand", "o_assured_grant")


def pack_pi(values):
    word, shift = 0, 0
    for name, width in PI_FIELDS:
        word |= (values.get(name, 0) & ((1 << width) - 1)) << shift
        shift += width
    return word


def unpack_pi(word):
    values, shift = {}, 0
    for name, width in PI_FIELDS:
        values[name] = (word >> shift) & ((1 << width) - 1)
        shift += width
    return values


def random_pi(rng):
    """Packed PI fields: none open, an epoch, a low run, or any bits at all."""
    pick = rng.random()
    values = dict(caution=rng.randrange(4), fresh=rng.randrange(2))
    if pick < 0.3:
        values.update(epoch_count=rng.randrange(1, 32), epoch_mean=rng.randrange(UNIT_MAX + 1),
                      probe=rng.randrange(2))
    elif pick < 0.5:
        values.update(epoch_count=1, epoch_mean=rng.randrange(UNIT_MAX + 1), low=1)
    elif pick < 0.7:
        values = {name: rng.randrange(1 << width) for name, width in PI_FIELDS}
    return pack_pi(values)


def occupancy_units(item, variant):
    """A report's occupancy in the units the estimate pass reads."""
    if variant != VARIANT_50G:
        return item["i_report_occupancy"]
    per_quantum = 1 << (2 - item["i_shift"])
    return -(-item["i_report_occupancy"] // per_quantum)


def pi_results(item, counts):
    """Demand, integral and PI fields after the PI update, a rate freeze holding the stored
    figures: demand and integral inside [lo, hi] when the update runs, a probe's demand
    included, unchanged otherwise, and every other PI field kept."""
    if not item["i_freeze"]:
        return item["i_demand"], item["i_integral"], item["i_pi"]
    lo, hi = item["i_lo"], item["i_hi"]
    demand, integral = item["i_stored_demand"], item["i_stored_integral"]
    if item["i_active"] and item["i_opens_cycle"]:
        counts["freeze_update"] += 1
        if unpack_pi(item["i_stored_pi"])["probe"]:
            counts["freeze_probe"] += 1
        demand = min(max(demand, lo), hi)
        integral = min(max(integral, lo << INTEGRAL_FRAC), hi << INTEGRAL_FRAC)
    else:
        counts["freeze_kept"] += 1
    return demand, integral, item["i_stored_pi"]


def model_demand(item, variant, counts):
    """The same fields from the reference model's reported-demand step, for an active T-CONT."""
    demand, integral, pi = pi_results(item, dict.fromkeys(counts, 0))
    state = StateEntry(dbru_seq=item["i_dbru_seq"], dbru_age=item["i_dbru_age"],
                       remaining=item["i_remaining"], demand=demand,
                       integral=integral, valid=1, **unpack_pi(pi))
    report_demand(state, item["i_reporting"], item["i_init"], item["i_opens_cycle"],
                  item["i_stale_limit"], item["i_report_seq"], occupancy_units(item, variant),
                  item["i_lo"], item["i_hi"])
    return (state.demand, state.integral, state.dbru_seq, state.dbru_age, state.remaining,
            pack_pi({name: getattr(state, name) for name, _ in PI_FIELDS}))


def reported_demand(item, counts, variant):
    """Reported demand of the estimate pass for one T-CONT; returns the output fields.

    The allocator's demand is the forecast need's lack in a forecast frame and the demand
    otherwise, and its assured grant is As up to that demand.
    """
    fields = rule_demand(item, counts, variant)
    if item["i_active"]:
        model = model_demand(item, variant, counts)
        assert fields == model, f"rule {fields} and reference model {model} disagree for {item}"
    if item.get("i_forecast"):
        counts["forecast"] += 1
    alloc_demand = item["i_need"] if item.get("i_forecast") else fields[0]
    assured = item["i_assured_scaled"]
    key = "assured_part" if assured < alloc_demand else "assured_whole"
    counts[key] = counts.get(key, 0) + 1
    return (*fields, alloc_demand, min(assured, alloc_demand))


def rule_demand(item, counts, variant):
    """The reported-demand rule written out, with its branches counted."""
    seq, age, remaining = item["i_dbru_seq"], item["i_dbru_age"], item["i_remaining"]
    demand, integral, pi = pi_results(item, counts)
    if not item["i_active"]:
        counts["inactive"] += 1
        return demand, integral, seq, age, remaining, pi
    if item["i_init"]:
        seq, age, remaining = item["i_report_seq"], AGE_MAX, 0
        counts["init"] += 1
    elif item["i_report_seq"] != seq:
        seq, age, remaining = item["i_report_seq"], 0, occupancy_units(item, variant)
        counts["new"] += 1
    elif item["i_opens_cycle"]:
        if age == AGE_MAX:
            counts["age_saturated"] += 1
        age = min(age + 1, AGE_MAX)
    if item["i_reporting"] and age < item["i_stale_limit"]:
        demand = min(max(remaining, item["i_lo"]), item["i_hi"])
        counts["clamp_lo" if remaining < item["i_lo"] else
               "clamp_hi" if remaining > item["i_hi"] else "reported"] += 1
        # A fresh report closes the epoch and the low run and keeps caution
        caution = unpack_pi(pi)["caution"]
        if caution:
            counts["caution_kept"] += 1
        return demand, demand << INTEGRAL_FRAC, seq, age, remaining, pack_pi(dict(caution=caution))
    counts["stale" if item["i_reporting"] else "estimated"] += 1
    return demand, integral, seq, age, remaining, pi


def random_item(rng, variant):
    lo = rng.choice((0, rng.randrange(UNIT_MAX + 1), rng.randrange(2000)))
    hi = max(lo, rng.choice((UNIT_MAX, rng.randrange(UNIT_MAX + 1), lo + rng.randrange(3000))))
    hi = min(hi, UNIT_MAX)
    seq = rng.randrange(SEQ_MAX + 1)
    item = {
        "i_valid": 1,
        "i_active": int(rng.random() < 0.92),
        "i_init": int(rng.random() < 0.1),
        "i_reporting": int(rng.random() < 0.75),
        "i_opens_cycle": int(rng.random() < 0.4),
        "i_stale_limit": rng.choice((0, 1, 2, 4, 8, 15, rng.randrange(16))),
        "i_report_seq": seq if rng.random() < 0.55 else rng.randrange(SEQ_MAX + 1),
        "i_report_occupancy": rng.choice((rng.randrange(OCCUPANCY_MAX + 1), rng.randrange(4000),
                                          rng.randrange(UNIT_MAX + 1), OCCUPANCY_MAX)),
        "i_dbru_seq": seq,
        "i_dbru_age": rng.choice((0, 1, 3, 14, 15, rng.randrange(16))),
        "i_remaining": rng.choice((0, rng.randrange(OCCUPANCY_MAX + 1), rng.randrange(4000),
                                   rng.randrange(UNIT_MAX + 1))),
        "i_lo": lo,
        "i_hi": hi,
        "i_assured_scaled": rng.choice((0, rng.randrange(lo + 1), rng.randrange(UNIT_MAX + 1),
                                        UNIT_MAX)),
        "i_demand": rng.randrange(lo, hi + 1),
        "i_integral": rng.randrange(INTEGRAL_MAX + 1),
        "i_pi": random_pi(rng),
        "i_forecast": int(rng.random() < 0.25),
        "i_need": rng.randrange(UNIT_MAX + 1),
        "i_shift": rng.randrange(3 if variant == VARIANT_50G else 4),
        "i_freeze": int(rng.random() < 0.2),
        "i_stored_demand": rng.choice((rng.randrange(UNIT_MAX + 1), rng.randrange(3000), 0,
                                       UNIT_MAX)),
        "i_stored_integral": rng.choice((rng.randrange(INTEGRAL_MAX + 1),
                                         rng.randrange(3000 << INTEGRAL_FRAC), INTEGRAL_MAX)),
        "i_stored_pi": random_pi(rng),
    }
    # A rate freeze holds a valid state only
    if not item["i_active"] or item["i_init"]:
        item["i_freeze"] = 0
    return item


@cocotb.test(timeout_time=20, timeout_unit="ms")
@cocotb.parametrize(seed=[1, 2])
async def test_random_items(dut, seed):
    """Random T-CONTs through both stages, gaps and stalls, checked against the rule."""
    rng = random.Random(seed)
    variant = int(dut.VARIANT.value)
    cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start())
    dut.i_rst_n.value = 0
    dut.i_stall.value = 0
    for name in INPUTS:
        getattr(dut, name).value = 0
    await ClockCycles(dut.i_clk, 3)
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1

    counts = {key: 0 for key in ("inactive", "init", "new", "age_saturated", "clamp_lo",
                                 "clamp_hi", "reported", "stale", "estimated", "forecast",
                                 "freeze_update", "freeze_kept", "freeze_probe", "assured_part",
                                 "assured_whole", "caution_kept")}
    stages = [None, None]
    checked = 0
    errors = []
    for cycle in range(6000):
        # Outputs of the item two unstalled edges back
        expected = stages[1]
        got_valid = int(dut.o_valid.value)
        if got_valid != int(expected is not None):
            errors.append(f"cycle {cycle}: valid {got_valid}")
        elif expected is not None:
            got = tuple(int(getattr(dut, name).value) for name in OUTPUTS)
            checked += 1
            if got != expected:
                errors.append(f"cycle {cycle}: got {got}, expected {expected}")

        # Drive this clock cycle
        stall = int(rng.random() < 0.2)
        item = random_item(rng, variant) if rng.random() < 0.85 else None
        dut.i_stall.value = stall
        if item is None:
            dut.i_valid.value = 0
        else:
            for name in INPUTS:
                getattr(dut, name).value = item[name]
        if not stall:
            stages = [None if item is None else reported_demand(item, counts, variant),
                      stages[0]]
        await FallingEdge(dut.i_clk)

    dut._log.info("seed %d: %d items checked, %s", seed, checked, counts)
    if errors:
        for line in errors[:20]:
            dut._log.error(line)
        raise AssertionError(f"{len(errors)} mismatches, first: {errors[0]}")
    assert all(count > 0 for count in counts.values()), f"a rule branch was not reached: {counts}"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_report_lifetime(dut):
    """One T-CONT over DBA cycles: init, a report, ageing to stale, a new report, remaining kept."""
    variant = int(dut.VARIANT.value)
    cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start())
    dut.i_rst_n.value = 0
    dut.i_stall.value = 0
    for name in INPUTS:
        getattr(dut, name).value = 0
    await ClockCycles(dut.i_clk, 3)
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1

    counts = {key: 0 for key in ("inactive", "init", "new", "age_saturated", "clamp_lo",
                                 "clamp_hi", "reported", "stale", "estimated", "freeze_update",
                                 "freeze_kept", "freeze_probe", "caution_kept")}
    state = {"seq": 0, "age": 0, "remaining": 0, "demand": 100, "integral": 100 << 8}
    store_seq, store_occupancy = 5, 0
    limit, lo, hi = 3, 100, 9000
    log = []

    # Frames: (store sequence change, occupancy, opens a DBA cycle, state initialized)
    frames = [(0, 0, 1, 1), (1, 5000, 1, 0), (0, 0, 0, 0), (0, 0, 1, 0), (0, 0, 1, 0),
              (0, 0, 1, 0), (1, 50, 0, 0), (1, 20000, 1, 0), (16, 700, 1, 0)]
    for change, occupancy, opens, init in frames:
        if change:
            store_seq = (store_seq + change) % 16
            store_occupancy = occupancy
        item = {"i_valid": 1, "i_active": 1, "i_init": init, "i_reporting": 1,
                "i_opens_cycle": opens, "i_stale_limit": limit, "i_report_seq": store_seq,
                "i_report_occupancy": store_occupancy, "i_dbru_seq": state["seq"],
                "i_dbru_age": state["age"], "i_remaining": state["remaining"], "i_lo": lo,
                "i_hi": hi, "i_demand": state["demand"], "i_integral": state["integral"],
                "i_pi": pack_pi(dict(epoch_mean=300 + len(log), epoch_count=len(log) % 4,
                                     low=len(log) % 4 == 1, probe=len(log) % 2,
                                     caution=len(log) % 4, fresh=len(log) % 3 == 0)),
                "i_forecast": 0, "i_need": 0, "i_shift": 2, "i_freeze": 0,
                "i_stored_demand": 0, "i_stored_integral": 0, "i_stored_pi": 0,
                "i_assured_scaled": 60}
        expected = reported_demand(item, counts, variant)
        for name in INPUTS:
            getattr(dut, name).value = item[name]
        await FallingEdge(dut.i_clk)
        dut.i_valid.value = 0
        await FallingEdge(dut.i_clk)
        got = tuple(int(getattr(dut, name).value) for name in OUTPUTS)
        assert int(dut.o_valid.value) == 1
        assert got == expected, f"frame {len(log)}: got {got}, expected {expected}"
        demand, integral, seq, age, remaining, pi, _, _ = got
        if item["i_reporting"] and age < limit:
            assert pi == pack_pi(dict(caution=unpack_pi(item["i_pi"])["caution"])), \
                f"frame {len(log)}: PI fields {unpack_pi(pi)} not cleared with caution kept"
        state = {"seq": seq, "age": age, "remaining": max(remaining - 1000, 0),
                 "demand": demand, "integral": integral}
        log.append((demand, age))
        dut._log.info("frame %d: demand %d, age %d, remaining %d", len(log) - 1, demand, age,
                      remaining)

    # Initialized state is stale until a report; a sequence that wrapped by 16 is not new
    assert log[0] == (100, AGE_MAX)
    assert log[1] == (5000, 0) and log[2] == (4000, 0)
    assert log[5][1] == 3 and log[5][0] == log[4][0]
    assert log[6] == (lo, 0) and log[7] == (hi, 0)
    assert log[8][1] == 1


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_rates(dut):
    """Reports read at every rate shift, and a rate freeze at and between DBA-cycle openings."""
    variant = int(dut.VARIANT.value)
    cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start())
    dut.i_rst_n.value = 0
    dut.i_stall.value = 0
    for name in INPUTS:
        getattr(dut, name).value = 0
    await ClockCycles(dut.i_clk, 3)
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1

    counts = dict.fromkeys(("inactive", "init", "new", "age_saturated", "clamp_lo", "clamp_hi",
                            "reported", "stale", "estimated", "freeze_update", "freeze_kept",
                            "freeze_probe", "caution_kept"), 0)
    base = {"i_valid": 1, "i_active": 1, "i_init": 0, "i_reporting": 1, "i_opens_cycle": 0,
            "i_stale_limit": 8, "i_dbru_seq": 0, "i_dbru_age": 0, "i_remaining": 0, "i_lo": 0,
            "i_hi": UNIT_MAX, "i_demand": 77, "i_integral": 77 << INTEGRAL_FRAC,
            "i_pi": pack_pi(dict(epoch_mean=70, epoch_count=2, probe=1, caution=1)),
            "i_forecast": 0, "i_need": 0, "i_freeze": 0, "i_stored_demand": 0,
            "i_stored_integral": 0, "i_stored_pi": 0, "i_assured_scaled": 30}
    cases = []
    # Every rate with occupancies around the rounding steps and at the top of the range
    for shift in (0, 1, 2):
        for occupancy in (0, 1, 2, 3, 4, 5, 7, 8, 9, 1001, OCCUPANCY_MAX - 1, OCCUPANCY_MAX):
            cases.append(dict(base, i_shift=shift, i_report_seq=1, i_report_occupancy=occupancy))
    # A freeze with and without an update, stored figures outside and inside the bounds
    for opens in (0, 1):
        for stored_demand, stored_integral in ((50, 60000), (500, 500 << INTEGRAL_FRAC),
                                               (9000, 100)):
            for stored_pi in (dict(), dict(epoch_mean=4100, epoch_count=31, probe=1, caution=3),
                              dict(epoch_mean=90, epoch_count=1, low=1, fresh=1)):
                cases.append(dict(base, i_shift=1, i_report_seq=0, i_report_occupancy=0,
                                  i_reporting=0, i_opens_cycle=opens, i_lo=100, i_hi=4000,
                                  i_demand=200, i_integral=200 << INTEGRAL_FRAC, i_freeze=1,
                                  i_stored_demand=stored_demand,
                                  i_stored_integral=stored_integral,
                                  i_stored_pi=pack_pi(stored_pi)))
    for item in cases:
        expected = reported_demand(item, counts, variant)
        for name in INPUTS:
            getattr(dut, name).value = item[name]
        await FallingEdge(dut.i_clk)
        dut.i_valid.value = 0
        await FallingEdge(dut.i_clk)
        got = tuple(int(getattr(dut, name).value) for name in OUTPUTS)
        assert got == expected, f"{item}: got {got}, expected {expected}"
    dut._log.info("%d cases in variant %d, %s", len(cases), variant, counts)
    assert counts["freeze_update"] and counts["freeze_kept"] and counts["new"]
    assert counts["caution_kept"], "no fresh report with caution to keep"
    assert counts["freeze_probe"], "no rate freeze of a probing T-CONT at an update"
