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
    integral, demand, climb, settle = pi_update(200 << 8, 200, 100, 1000, 3000, 0, 0, 2,
                                                IDLE_SETPOINT, SATURATION_SETPOINT, KP, KI)
    assert demand == 1000
    assert integral == 200 << 8
    assert (climb, settle) == (1, 0)


def test_idle_setpoint_inside_range_integrates():
    # G = 600, I = 200, e = (128 x 600 >> 12) - 200 = 18 - 200 = -182
    # P = 2048 x -182 >> 12 = -91, u = -91 + 300 = 209
    # integral = 76800 + (1024 x -182 >> 4) = 76800 - 11648 = 65152
    integral, demand, climb, settle = pi_update(300 << 8, 300, 100, 1000, 400, 200, 0, 1,
                                                IDLE_SETPOINT, SATURATION_SETPOINT, KP, KI)
    assert demand == 209
    assert integral == 65152
    assert (climb, settle) == (0, 0)


def test_negative_shift_floors():
    # G = 1, I = 1, e = 0 - 1 = -1, P = floor(-0.5) = -1, Ki term floor(-64) = -64
    integral, demand, _, _ = pi_update(300 << 8, 300, 100, 1000, 0, 1, 0, 1,
                                       IDLE_SETPOINT, SATURATION_SETPOINT, KP, KI)
    assert demand == 299
    assert integral == (300 << 8) - 64


def test_freeze_and_hold_clamp_only():
    # invalid entry freezes, zero frame count holds; both keep the climb and clear the settle
    assert pi_update(50 << 8, 50, 100, 1000, 400, 200, 1, 1,
                     IDLE_SETPOINT, SATURATION_SETPOINT, KP, KI) == (100 << 8, 100, 0, 0)
    assert pi_update(2000 << 8, 2000, 100, 1000, 400, 200, 0, 0,
                     IDLE_SETPOINT, SATURATION_SETPOINT, KP, KI) == (1000 << 8, 1000, 0, 0)
    assert pi_update(50 << 8, 50, 100, 1000, 400, 200, 1, 1, IDLE_SETPOINT,
                     SATURATION_SETPOINT, KP, KI, climb=2, settle=1) == (100 << 8, 100, 2, 0)
    assert pi_update(2000 << 8, 2000, 100, 1000, 0, 0, 0, 1, IDLE_SETPOINT,
                     SATURATION_SETPOINT, KP, KI, climb=1, settle=1) == (1000 << 8, 1000, 1, 0)


def test_below_low_with_positive_error_integrates():
    # G = 10, I = 0, e = 4.0 x 10 = 40, P = 20, u = 20 + 50 = 70 below lo = 100
    # integral = clamp(12800 + (1024 x 40 >> 4) = 15360, 25600, 256000) = 25600
    integral, demand, _, _ = pi_update(50 << 8, 50, 100, 1000, 10, 0, 0, 1,
                                       IDLE_SETPOINT, SATURATION_SETPOINT, KP, KI)
    assert demand == 100
    assert integral == 100 << 8


# Climb boost, snap and settle, with the recommended gains
REC_IDLE = 0x0080
REC_SATURATION = 0x1000
REC_KP = 0x0C00
REC_KI = 0x0600


def test_climb_boosts_error_by_eight_then_sixty_four():
    # G = 2000, I = 0, e0 = 1.0 x 2000 = 2000
    # climb 0: e = 2000, P = 3072 x 2000 >> 12 = 1500, u = 1500 + 2000 = 3500
    #          integral = 512000 + (1536 x 2000 >> 4) = 512000 + 192000 = 704000
    assert pi_update(2000 << 8, 2000, 100, 60000, 2000, 0, 0, 1, REC_IDLE, REC_SATURATION,
                     REC_KP, REC_KI, climb=0) == (704000, 3500, 1, 0)
    # climb 1: e = 16000, P = 12000, u = 14000, integral = 512000 + 1536000
    assert pi_update(2000 << 8, 2000, 100, 60000, 2000, 0, 0, 1, REC_IDLE, REC_SATURATION,
                     REC_KP, REC_KI, climb=1) == (2048000, 14000, 2, 0)
    # climb 2 stays at 2: e = 128000, P = 96000, u above hi = 60000 with e > 0, no integration
    assert pi_update(2000 << 8, 2000, 100, 60000, 2000, 0, 0, 1, REC_IDLE, REC_SATURATION,
                     REC_KP, REC_KI, climb=2) == (2000 << 8, 60000, 2, 0)


def test_boosted_error_saturates_at_24_bits():
    # G = 65535 at saturation setpoint 16.0: e0 = 0xFFFF0 >> 0 = 1048560, << 6 above 2^23 - 1
    # P = 1 x 8388607 >> 12 = 2047, u = 2047 + 100, integral += 1 x 8388607 >> 4 = 524287
    integral, demand, climb, _ = pi_update(100 << 8, 100, 0, 65535, 65535, 0, 0, 1, REC_IDLE,
                                           0xFFFF, 1, 1, climb=2)
    assert demand == 2047 + 100
    assert integral == (100 << 8) + 524287
    assert climb == 2


def test_first_idle_after_climb_snaps():
    # 7400 data and 600 idle units: G = 8000, I = 600, e = (128 x 8000 >> 12) - 600 = -350
    # demand = G + e = 7650, integral = demand << 8, settle set, climb cleared
    assert pi_update(9000 << 8, 9000, 500, 10000, 7400, 600, 0, 1, REC_IDLE, REC_SATURATION,
                     REC_KP, REC_KI, climb=2) == (7650 << 8, 7650, 0, 1)
    # the snap clamps into [lo, hi]
    assert pi_update(9000 << 8, 9000, 7800, 10000, 7400, 600, 0, 1, REC_IDLE, REC_SATURATION,
                     REC_KP, REC_KI, climb=1) == (7800 << 8, 7800, 0, 1)


def test_settle_skips_one_observation():
    # the observation after a snap only clamps, then the plain PI resumes
    assert pi_update(7650 << 8, 7650, 500, 7000, 9000, 0, 0, 1, REC_IDLE, REC_SATURATION,
                     REC_KP, REC_KI, climb=0, settle=1) == (7000 << 8, 7000, 0, 0)
    assert pi_update(7650 << 8, 7650, 500, 10000, 9000, 10, 0, 1, REC_IDLE, REC_SATURATION,
                     REC_KP, REC_KI, climb=0, settle=1) == (7650 << 8, 7650, 0, 0)


def test_plain_update_with_idle_clears_nothing_else():
    # climb 0 with idle: the plain PI, G = 8000, I = 600, e = -350
    # P = 3072 x -350 >> 12 = -263 (floor of -262.5), u = 7237
    # integral = 1920000 + (1536 x -350 >> 4) = 1920000 - 33600
    assert pi_update(7500 << 8, 7500, 500, 10000, 7400, 600, 0, 1, REC_IDLE, REC_SATURATION,
                     REC_KP, REC_KI) == (1920000 - 33600, 7237, 0, 0)
