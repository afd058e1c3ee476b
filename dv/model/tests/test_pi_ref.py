"""PI lane reference against the estimate arithmetic of the model."""

import random

import pi_ref
from cqmodel import arith

REC = dict(idle_setpoint=0x0080, saturation_setpoint=0x1000, kp=0x0C00, ki=0x0600)


def lane_update(integral, demand, low, high, data, idle, frames, freeze, climb, settle,
                setpoints, header=pi_ref.HEADER_UNITS[0]):
    received, idle_rate = pi_ref.averages(data + idle, idle, frames)
    return pi_ref.pi_update(integral, demand, low, high, received, idle_rate, freeze,
                            setpoints["idle_setpoint"], setpoints["saturation_setpoint"],
                            setpoints["kp"], setpoints["ki"], climb, settle, header)


def test_branch_of_each_case():
    # (data, idle, freeze, climb, settle) -> branch, new climb, new settle
    cases = (
        ((400, 100, 1, 2, 2), "freeze", 2, 1),
        ((0, 0, 0, 1, 3), "hold", 1, 0),
        ((9000, 0, 0, 0, 2), "settle", 0, 1),
        ((9000, 0, 0, 0, 3), "settle", 0, 0),
        ((9000, 0, 0, 0, 1), "inside_integrate_full", 1, 0),
        ((9000, 0, 0, 1, 0), "above_boost1", 2, 0),
        ((9000, 0, 0, 2, 0), "above_boost2", 2, 0),
        ((7400, 600, 0, 2, 0), "snap", 0, 2),
        ((7400, 600, 0, 0, 1), "snap2", 0, 3),
        ((7400, 600, 0, 0, 0), "inside_integrate", 0, 0),
        ((7400, 600, 0, 1, 0), "snap", 0, 2),
        ((7400, 2, 0, 2, 0), "pad", 2, 0),
        ((7400, 1, 0, 1, 0), "pad", 1, 0),
        ((7400, 2, 0, 0, 1), "inside_integrate", 0, 0),
        ((7400, 3, 0, 2, 0), "snap", 0, 2),
        ((7400, 3, 0, 0, 1), "snap2", 0, 3),
    )
    for (data, idle, freeze, climb, settle), branch, new_climb, new_settle in cases:
        out = lane_update(8000 << 8, 8000, 500, 10000, data, idle, 1, freeze, climb, settle, REC)
        assert out[2:] == (new_climb, new_settle, branch), (data, idle, freeze, climb, settle)


def test_snap_values():
    # D = 7400: 7400 + 231 + H + 1, 7634 for XGS-PON and 7637 for GPON, the second snap alike
    for variant, snapped in ((0, 7634), (1, 7637)):
        header = pi_ref.HEADER_UNITS[variant]
        for climb, settle in ((2, 0), (0, 1)):
            assert lane_update(9000 << 8, 9000, 500, 10000, 7400, 600, 1, 0, climb, settle, REC,
                               header)[:2] == (snapped << 8, snapped)


def test_lane_takes_the_header():
    # GPON lane with I = 5 during a climb: the pad holds, I = 6: snap to 7400 + 231 + 6 = 7637
    fields = dict(init=False, update=True, freeze=False, gsum=7405, isum=5, count=1,
                  fixed_size=0, fixed_interval=0, assured=500, maximum=10000, scale=65536,
                  integral=7500 << 8, demand=7500, climb=2, settle=0,
                  header=pi_ref.HEADER_UNITS[1], **REC)
    out = pi_ref.lane(pi_ref.LaneIn(**fields))
    assert (out.integral, out.demand, out.climb, out.settle, out.branch) \
        == (7500 << 8, 7500, 2, 0, "pad")
    out = pi_ref.lane(pi_ref.LaneIn(**{**fields, "gsum": 7406, "isum": 6}))
    assert (out.integral, out.demand, out.climb, out.settle, out.branch) \
        == (7637 << 8, 7637, 0, 2, "snap")


def test_lane_initializes_climb_and_settle():
    x = pi_ref.LaneIn(init=True, update=False, freeze=False, gsum=0, isum=0, count=0,
                      fixed_size=0, fixed_interval=0, assured=300, maximum=2000, scale=65536,
                      integral=5, demand=5, climb=2, settle=3, **REC)
    out = pi_ref.lane(x)
    assert (out.integral, out.demand, out.climb, out.settle) == (300 << 8, 300, 0, 0)


def test_matches_the_model_arithmetic():
    # both implementations of the update agree over random states and observations
    rng = random.Random(0x5E77)
    for _ in range(20000):
        high = rng.choice((0, 1, 30, 1000, 10000, 65535, rng.randint(0, 65535)))
        low = rng.choice((0, high // 20, rng.randint(0, high)))
        high = max(high, low)
        frames = rng.choice((0, 1, 2, 8, rng.randint(0, 31)))
        data = rng.choice((0, rng.randint(0, 40), rng.randint(0, (1 << 20) - 1)))
        idle = rng.choice((0, 1, rng.randint(0, 7), rng.randint(0, 40), rng.randint(0, (1 << 20) - 1 - data)))
        integral = rng.randint(0, (1 << 24) - 1)
        demand = rng.randint(0, 65535)
        freeze = int(rng.random() < 0.1)
        climb, settle = rng.randint(0, 3), rng.randint(0, 3)
        header = rng.choice(pi_ref.HEADER_UNITS)
        setpoints = REC if rng.random() < 0.5 else dict(
            idle_setpoint=rng.randint(0, 0xFFFF), saturation_setpoint=rng.randint(0, 0xFFFF),
            kp=rng.randint(0, 0xFFFF), ki=rng.randint(0, 0xFFFF))
        lane = lane_update(integral, demand, low, high, data, idle, frames, freeze, climb,
                           settle, setpoints, header)
        model = arith.pi_update(integral, demand, low, high, data, idle, freeze, frames,
                                setpoints["idle_setpoint"], setpoints["saturation_setpoint"],
                                setpoints["kp"], setpoints["ki"], climb, settle, header)
        assert lane[:4] == model, (integral, demand, low, high, data, idle, frames, freeze,
                                   climb, settle, setpoints)
        assert low << 8 <= lane[0] <= high << 8 and low <= lane[1] <= high
        assert lane[2] <= max(climb, 2) and lane[3] <= 3
