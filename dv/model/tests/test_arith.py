"""Estimate arithmetic against hand-worked examples."""

from cqmodel.arith import figures, pi_update, recip
from cqmodel import SlaEntry

IDLE_SETPOINT = 0x0080
SATURATION_SETPOINT = 0x4000
KP = 0x0800
KI = 0x0400


def test_reciprocal_table():
    assert recip(0) == 0
    assert recip(1) == 65536
    assert recip(3) == 21845
    assert recip(31) == 2114


def test_figures_fixed_and_scaled_assured():
    # 1000 units every 3 frames: 1000 x 21845 >> 16 = 333
    # 5000 assured at scale 0.5: 2500
    entry = SlaEntry(maximum=2000, assured=5000, fixed_size=1000, fixed_interval=2, active=1)
    assert figures(entry, 32768) == (333, 2500, 2833, 2833)
    entry.maximum = 4000
    assert figures(entry, 32768)[3] == 4000


def test_saturated_output_above_high_does_not_integrate():
    # G = 3000 / 2 = 1500, I = 0, e = 4.0 x 1500 = 6000, P = 3000, u = 3200 above hi
    integral, demand = pi_update(200 << 8, 200, 100, 1000, 3000, 0, 0, 2,
                                 IDLE_SETPOINT, SATURATION_SETPOINT, KP, KI)
    assert demand == 1000
    assert integral == 200 << 8


def test_idle_setpoint_inside_range_integrates():
    # G = 600, I = 200, e = (128 x 600 >> 12) - 200 = 18 - 200 = -182
    # P = 2048 x -182 >> 12 = -91, u = -91 + 300 = 209
    # integral = 76800 + (1024 x -182 >> 4) = 76800 - 11648 = 65152
    integral, demand = pi_update(300 << 8, 300, 100, 1000, 400, 200, 0, 1,
                                 IDLE_SETPOINT, SATURATION_SETPOINT, KP, KI)
    assert demand == 209
    assert integral == 65152


def test_negative_shift_floors():
    # G = 1, I = 1, e = 0 - 1 = -1, P = floor(-0.5) = -1, Ki term floor(-64) = -64
    integral, demand = pi_update(300 << 8, 300, 100, 1000, 0, 1, 0, 1,
                                 IDLE_SETPOINT, SATURATION_SETPOINT, KP, KI)
    assert demand == 299
    assert integral == (300 << 8) - 64


def test_freeze_and_hold_clamp_only():
    # invalid entry freezes, zero frame count holds
    assert pi_update(50 << 8, 50, 100, 1000, 400, 200, 1, 1,
                     IDLE_SETPOINT, SATURATION_SETPOINT, KP, KI) == (100 << 8, 100)
    assert pi_update(2000 << 8, 2000, 100, 1000, 400, 200, 0, 0,
                     IDLE_SETPOINT, SATURATION_SETPOINT, KP, KI) == (1000 << 8, 1000)


def test_below_low_with_positive_error_integrates():
    # G = 10, I = 0, e = 4.0 x 10 = 40, P = 20, u = 20 + 50 = 70 below lo = 100
    # integral = clamp(12800 + (1024 x 40 >> 4) = 15360, 25600, 256000) = 25600
    integral, demand = pi_update(50 << 8, 50, 100, 1000, 10, 0, 0, 1,
                                 IDLE_SETPOINT, SATURATION_SETPOINT, KP, KI)
    assert demand == 100
    assert integral == 100 << 8
