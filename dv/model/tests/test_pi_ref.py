"""PI lane reference against hand-worked updates."""

import dataclasses
import random

import pytest

import pi_ref
from pi_cases import CASES, FIELDS, REC


def reference_update(item):
    received, idle = pi_ref.averages(item.observation[0] + item.observation[1],
                                     item.observation[1], item.observation[2])
    state = pi_ref.PiState(**item.state_before())
    settings = item.settings
    return pi_ref.pi_update(state, item.lo, item.hi, received, idle, item.freeze,
                            settings["idle_setpoint"], settings["kp"], settings["ki"],
                            settings["header"]), state


@pytest.mark.parametrize("item", CASES, ids=[item.title for item in CASES])
def test_case(item):
    (new, case), old = reference_update(item)
    assert dataclasses.asdict(new) == item.state_after()
    assert case[:len(item.case)] == item.case
    # the state passed in is left as it was
    assert dataclasses.asdict(old) == item.state_before()


def test_every_case_and_action_is_worked():
    taken = {item.case[:2] for item in CASES}
    assert taken == {("freeze", "held"), ("hold", "held"), ("full", "held"), ("full", "probe"),
                     ("epoch", "snap"), ("epoch", "pi"), ("low", "snap"), ("low", "pi"),
                     ("plain", "pi")}
    branches = {item.case[2] for item in CASES if len(item.case) > 2}
    assert branches == {"inside_integrate", "above", "above_integrate", "below",
                        "below_integrate"}


def test_figures_and_averages():
    # 1000 units every 3 frames: 1000 x 21845 >> 16 = 333; 5000 assured at 0.5
    assert pi_ref.figures(1000, 2, 5000, 2000, 32768) == (333, 2500, 2833, 2833)
    assert pi_ref.figures(1000, 2, 5000, 4000, 32768)[3] == 4000
    assert pi_ref.figures(0, 0, 65535, 0, 131071)[2] == 65535
    # 3 frames: 3000 x 21845 >> 16 = 999, capped at 65535 on a large sum
    assert pi_ref.averages(3000, 300, 3) == (999, 99)
    assert pi_ref.averages((1 << 20) - 1, 0, 1) == (65535, 0)
    assert pi_ref.averages(400, 200, 0) == (0, 0)
    assert [pi_ref.recip(n) for n in (0, 1, 3, 31)] == [0, 65536, 21845, 2114]


def test_threshold_and_target():
    assert [pi_ref.threshold(caution, 0) for caution in range(4)] == [2, 4, 8, 16]
    assert [pi_ref.threshold(caution, 1) for caution in range(4)] == [2, 2, 4, 8]
    # T(1599) = 1599 + 49 + 3; T(0) is the allowance alone
    assert pi_ref.target(1599, 0x0080, 2) == 1651
    assert pi_ref.target(0, 0x0080, 5) == 6


def test_mean_step():
    # the first reading sets the mean, whatever the field held
    assert pi_ref.mean_step(777, 0, 1200) == (1200, 1)
    # floor of a negative step: -5 x 32768 >> 16 = -3
    assert pi_ref.mean_step(1000, 1, 995) == (997, 2)
    # the count saturates at 31
    assert pi_ref.mean_step(2000, 31, 2310) == (2009, 31)
    assert pi_ref.mean_step(65535, 1, 0) == (32767, 2)


def test_error_is_24_bits_wide():
    # The error of legal operands lies within 24 bits, so the wrap never changes it
    assert pi_ref.idle_error(65535 << 8, 65535, 0xFFFF, 5) == 1048544 + 6
    assert pi_ref.idle_error(65535 << 8, 0, 0, 2) == -65532
    assert pi_ref.wrap_signed(1 << 23, 24) == -(1 << 23)
    assert pi_ref.wrap_signed((1 << 24) + 5, 24) == 5
    assert pi_ref.wrap_signed(-1, 24) == -1


def test_initial_state():
    assert pi_ref.PiState.initial(300) == pi_ref.PiState(integral=300 << 8, demand=300)


def lane_in(**changes):
    fields = dict(init=False, update=True, freeze=False, gsum=1000, isum=0, count=1,
                  fixed_size=0, fixed_interval=0, assured=100, maximum=5000, scale=65536,
                  idle_setpoint=REC["idle_setpoint"], kp=REC["kp"], ki=REC["ki"],
                  integral=1000 << 8, demand=1000)
    fields.update(changes)
    return pi_ref.LaneIn(**fields)


def test_lane_initializes_every_field():
    # init clears caution too; an update in the same pass then reads D = 1000, above
    # E + (E >> 2) + A = 128 at the floor E = lo = 100, and probes at once
    out = pi_ref.lane(lane_in(init=True, update=False, integral=5, demand=5, epoch_mean=9,
                              epoch_count=9, low=1, probe=1, caution=3, fresh=1))
    assert (out.integral, out.demand, out.epoch_mean, out.epoch_count, out.low, out.probe,
            out.caution, out.fresh, out.case) == (100 << 8, 100, 0, 0, 0, 0, 0, 0,
                                                   pi_ref.Case("pass", ""))
    out = pi_ref.lane(lane_in(init=True, caution=3))
    assert (out.integral, out.demand, out.epoch_mean, out.epoch_count, out.probe, out.caution) \
        == (100 << 8, 5000, 1000, 1, 1, 0)
    assert out.case == pi_ref.Case("full", "probe")


def test_lane_takes_the_header():
    # I = 5 inside an epoch: a pad on GPON (probe at K = 2), the end of the epoch on XGS-PON
    item = lane_in(gsum=1000, isum=5, epoch_mean=1000, epoch_count=1)
    assert pi_ref.lane(dataclasses.replace(item, header=5)).case == pi_ref.Case("full", "probe")
    assert pi_ref.lane(item).case[:2] == ("epoch", "pi")


def test_lane_figures():
    out = pi_ref.lane(lane_in(update=False, fixed_size=1000, fixed_interval=2, assured=5000,
                              maximum=2000, scale=32768))
    assert (out.assured_scaled, out.lo, out.hi) == (2500, 2833, 2833)
    # As saturates to a unit field
    out = pi_ref.lane(lane_in(update=False, assured=65535, scale=131071))
    assert out.assured_scaled == 65535


def test_random_updates_keep_their_fields_in_range():
    rng = random.Random(0x5E77)
    cases = set()
    for _ in range(20000):
        hi = rng.choice((0, 1, 30, 1000, 10000, 65535, rng.randint(0, 65535)))
        lo = rng.choice((0, hi // 20, rng.randint(0, hi)))
        state = pi_ref.PiState(integral=rng.randint(0, (1 << 24) - 1),
                               demand=rng.randint(0, 65535),
                               epoch_mean=rng.randint(0, 65535), epoch_count=rng.randint(0, 31),
                               low=rng.randint(0, 1), probe=rng.randint(0, 1),
                               caution=rng.randint(0, 3), fresh=rng.randint(0, 1))
        received = rng.choice((0, rng.randint(0, 40), rng.randint(0, 65535)))
        idle = rng.choice((0, rng.randint(0, min(received, 6)), rng.randint(0, received)))
        header = rng.choice(pi_ref.HEADER_UNITS)
        new, case = pi_ref.pi_update(state, lo, hi, received, idle, rng.random() < 0.05,
                                     rng.randint(0, 0xFFFF), rng.randint(0, 0xFFFF),
                                     rng.randint(0, 0xFFFF), header)
        cases.add(case[:2])
        # Check the probe grant: hi or E and D scaled at its start, doubled while filled
        if case.action == "probe":
            grant, rate = state.integral >> 8, received - idle
            demand = min(max(state.demand, lo), hi)
            if not state.probe:
                expected = hi if state.caution == 0 \
                    else min(max(max(grant, rate) << (4 - state.caution), lo), hi)
            elif received >= demand - (demand >> 4):
                expected = min(hi, demand << 1)
            else:
                expected = demand
            assert new.demand == expected and new.probe == 1
        assert lo << 8 <= new.integral <= hi << 8 and lo <= new.demand <= hi, \
            (state, lo, hi, received, idle, case)
        assert 0 <= new.epoch_mean <= 65535 and 0 <= new.epoch_count <= 31
        assert new.caution >= state.caution and new.caution <= 3
        assert new.low in (0, 1) and new.probe in (0, 1) and new.fresh in (0, 1)
        # Check that a low run snaps at 2, or at K while its mean is 0, and what fresh does
        limit = 2 << (max(state.caution - 1, 0) if state.fresh else state.caution)
        if case[:2] == ("low", "pi"):
            assert new.low == 1 and new.epoch_count < (limit if new.epoch_mean == 0 else 2)
        if case[:2] == ("low", "snap"):
            count = min((state.epoch_count if state.low else 0) + 1, 31)
            assert count >= 2 and new.low == 0 and new.fresh == 0
            assert new.caution == (min(state.caution + 1, 3) if state.fresh else state.caution)
        if case.name in ("freeze", "hold"):
            assert dataclasses.asdict(new) | {"integral": 0, "demand": 0} \
                == dataclasses.asdict(state) | {"integral": 0, "demand": 0}
    assert len(cases) == 9
    assert all(name in FIELDS for name in dataclasses.asdict(pi_ref.PiState()))
