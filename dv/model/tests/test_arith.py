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
    # climb 1: G = 3000 / 2 = 1500, I = 0, e = (4.0 x 1500) << 3 = 48000, P = 24000,
    # u = 24200 above hi
    integral, demand, climb, settle = pi_update(200 << 8, 200, 100, 1000, 3000, 0, 0, 2,
                                                IDLE_SETPOINT, SATURATION_SETPOINT, KP, KI,
                                                climb=1)
    assert demand == 1000
    assert integral == 200 << 8
    assert (climb, settle) == (2, 0)


def test_idle_setpoint_inside_range_integrates():
    # G = 600, I = 200, e = (128 x 600 >> 12) + 3 - 200 = 18 + 3 - 200 = -179
    # P = 2048 x -179 >> 12 = -90 (floor of -89.5), u = -90 + 300 = 210
    # integral = 76800 + (1024 x -179 >> 4) = 76800 - 11456 = 65344
    integral, demand, climb, settle = pi_update(300 << 8, 300, 100, 1000, 400, 200, 0, 1,
                                                IDLE_SETPOINT, SATURATION_SETPOINT, KP, KI)
    assert demand == 210
    assert integral == 65344
    assert (climb, settle) == (0, 0)


def test_negative_shift_floors():
    # G = 4, I = 4, e = 0 + 3 - 4 = -1, P = floor(-0.5) = -1, Ki term floor(-64) = -64
    integral, demand, _, _ = pi_update(300 << 8, 300, 100, 1000, 0, 4, 0, 1,
                                       IDLE_SETPOINT, SATURATION_SETPOINT, KP, KI)
    assert demand == 299
    assert integral == (300 << 8) - 64


def test_freeze_and_hold_clamp_only():
    # invalid entry freezes, zero frame count holds; both clamp and keep the climb
    assert pi_update(50 << 8, 50, 100, 1000, 400, 200, 1, 1,
                     IDLE_SETPOINT, SATURATION_SETPOINT, KP, KI) == (100 << 8, 100, 0, 0)
    assert pi_update(2000 << 8, 2000, 100, 1000, 400, 200, 0, 0,
                     IDLE_SETPOINT, SATURATION_SETPOINT, KP, KI) == (1000 << 8, 1000, 0, 0)
    assert pi_update(50 << 8, 50, 100, 1000, 400, 200, 1, 1, IDLE_SETPOINT,
                     SATURATION_SETPOINT, KP, KI, climb=2) == (100 << 8, 100, 2, 0)
    assert pi_update(2000 << 8, 2000, 100, 1000, 0, 0, 0, 1, IDLE_SETPOINT,
                     SATURATION_SETPOINT, KP, KI, climb=1) == (1000 << 8, 1000, 1, 0)


def test_freeze_and_hold_step_the_settle():
    # settle 0 and 1 keep their value, 2 becomes 1 and 3 becomes 0, the climb is kept
    for settle, stepped in ((0, 0), (1, 1), (2, 1), (3, 0)):
        for climb in (0, 2):
            # freeze: the entry is invalid, whatever it holds
            assert pi_update(700 << 8, 700, 100, 1000, 400, 0, 1, 1, IDLE_SETPOINT,
                             SATURATION_SETPOINT, KP, KI, climb, settle) \
                == (700 << 8, 700, climb, stepped)
            # hold: G = 0, here with a frame count of 0 and with no units at all
            assert pi_update(700 << 8, 700, 100, 1000, 400, 200, 0, 0, IDLE_SETPOINT,
                             SATURATION_SETPOINT, KP, KI, climb, settle) \
                == (700 << 8, 700, climb, stepped)
            assert pi_update(700 << 8, 700, 100, 1000, 0, 0, 0, 1, IDLE_SETPOINT,
                             SATURATION_SETPOINT, KP, KI, climb, settle) \
                == (700 << 8, 700, climb, stepped)


def test_below_low_with_positive_error_integrates():
    # first fully used reading: G = 10, I = 0, e = 0 + 3 = 3, P = 1, u = 51 below lo = 100
    # integral = clamp(12800 + (1024 x 3 >> 4) = 12992, 25600, 256000) = 25600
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
    # climb 0, plain with no idle: e = 62 + 3 = 65, P = 3072 x 65 >> 12 = 48, u = 2048
    #          integral = 512000 + (1536 x 65 >> 4) = 512000 + 6240 = 518240
    assert pi_update(2000 << 8, 2000, 100, 60000, 2000, 0, 0, 1, REC_IDLE, REC_SATURATION,
                     REC_KP, REC_KI, climb=0) == (518240, 2048, 1, 0)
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


def test_climb_of_three_shifts_as_two():
    assert pi_update(2000 << 8, 2000, 100, 60000, 2000, 0, 0, 1, REC_IDLE, REC_SATURATION,
                     REC_KP, REC_KI, climb=3) == (2000 << 8, 60000, 2, 0)


def test_fully_used_clears_a_due_second_snap():
    # settle 1 with I = 0: the first fully used reading as for climb 0, settle cleared
    assert pi_update(2000 << 8, 2000, 100, 60000, 2000, 0, 0, 1, REC_IDLE, REC_SATURATION,
                     REC_KP, REC_KI, climb=0, settle=1) == (518240, 2048, 1, 0)


def test_first_idle_after_climb_snaps_to_the_data_rate():
    # 7400 data and 600 idle units: G = 8000, I = 600, D = 7400
    # demand = D + (128 x 7400 >> 12) + 3 = 7400 + 231 + 3 = 7634, settle 2, climb cleared
    for climb in (1, 2):
        assert pi_update(9000 << 8, 9000, 500, 10000, 7400, 600, 0, 1, REC_IDLE, REC_SATURATION,
                         REC_KP, REC_KI, climb=climb) == (7634 << 8, 7634, 0, 2)
    # a climb makes it a first snap even with a second snap due
    assert pi_update(9000 << 8, 9000, 500, 10000, 7400, 600, 0, 1, REC_IDLE, REC_SATURATION,
                     REC_KP, REC_KI, climb=2, settle=1) == (7634 << 8, 7634, 0, 2)
    # over 4 frames: G = 32000 x 16384 >> 16 = 8000, I = 600, the same snap
    assert pi_update(9000 << 8, 9000, 500, 10000, 29600, 2400, 0, 4, REC_IDLE, REC_SATURATION,
                     REC_KP, REC_KI, climb=2) == (7634 << 8, 7634, 0, 2)
    # GPON allowance of 6: 7400 + 231 + 6 = 7637
    assert pi_update(9000 << 8, 9000, 500, 10000, 7400, 600, 0, 1, REC_IDLE, REC_SATURATION,
                     REC_KP, REC_KI, climb=2, header=5) == (7637 << 8, 7637, 0, 2)



def test_snap_ignores_the_grant_in_force():
    # pinned at 1000 with 200 offered: G = 1000, I = 800, D = 200
    # demand = 200 + (128 x 200 >> 12) + 3 = 200 + 6 + 3 = 209, not G + e = 232
    assert pi_update(1000 << 8, 1000, 0, 1000, 200, 800, 0, 1, REC_IDLE, REC_SATURATION,
                     REC_KP, REC_KI, climb=2) == (209 << 8, 209, 0, 2)


def test_snap_clamps_into_lo_and_hi():
    # lo 7800 above the snap of 7634
    assert pi_update(9000 << 8, 9000, 7800, 10000, 7400, 600, 0, 1, REC_IDLE, REC_SATURATION,
                     REC_KP, REC_KI, climb=2) == (7800 << 8, 7800, 0, 2)
    # hi 7000 below it
    assert pi_update(6000 << 8, 6000, 500, 7000, 7400, 600, 0, 1, REC_IDLE, REC_SATURATION,
                     REC_KP, REC_KI, climb=2) == (7000 << 8, 7000, 0, 2)
    # the second snap clamps the same way
    assert pi_update(7000 << 8, 7000, 500, 7000, 7400, 600, 0, 1, REC_IDLE, REC_SATURATION,
                     REC_KP, REC_KI, climb=0, settle=1) == (7000 << 8, 7000, 0, 3)


def test_snap_of_a_low_rate_is_one_allowance_up():
    # maximum 1000, lo 0, 30 data and 3 idle: D = 30, (128 x 30) >> 12 = 0, demand 33
    assert pi_update(1000 << 8, 1000, 0, 1000, 30, 3, 0, 1, REC_IDLE, REC_SATURATION,
                     REC_KP, REC_KI, climb=2) == (33 << 8, 33, 0, 2)
    # GPON: 30 data and 6 idle, demand 36
    assert pi_update(1000 << 8, 1000, 0, 1000, 30, 6, 0, 1, REC_IDLE, REC_SATURATION,
                     REC_KP, REC_KI, climb=2, header=5) == (36 << 8, 36, 0, 2)
    # no data at all still snaps to the allowance
    assert pi_update(1000 << 8, 1000, 0, 1000, 0, 1000, 0, 1, REC_IDLE, REC_SATURATION,
                     REC_KP, REC_KI, climb=2) == (3 << 8, 3, 0, 2)
    assert pi_update(1000 << 8, 1000, 0, 1000, 0, 1000, 0, 1, REC_IDLE, REC_SATURATION,
                     REC_KP, REC_KI, climb=2, header=5) == (6 << 8, 6, 0, 2)


def test_settle_holds_after_each_snap():
    # settle 2 holds the reading of a grant decided before the first snap and makes the
    # second snap due; settle 3 holds once more and ends the sequence
    for observation in ((9000, 0), (7400, 600), (0, 10)):
        assert pi_update(7632 << 8, 7632, 500, 10000, *observation, 0, 1, REC_IDLE,
                         REC_SATURATION, REC_KP, REC_KI, climb=0, settle=2) \
            == (7632 << 8, 7632, 0, 1)
        assert pi_update(7632 << 8, 7632, 500, 10000, *observation, 0, 1, REC_IDLE,
                         REC_SATURATION, REC_KP, REC_KI, climb=0, settle=3) \
            == (7632 << 8, 7632, 0, 0)
    # the hold clamps and clears a climb that the state holds
    assert pi_update(7650 << 8, 7650, 500, 7000, 9000, 0, 0, 1, REC_IDLE, REC_SATURATION,
                     REC_KP, REC_KI, climb=2, settle=2) == (7000 << 8, 7000, 0, 1)
    assert pi_update(400 << 8, 400, 500, 7000, 9000, 0, 0, 1, REC_IDLE, REC_SATURATION,
                     REC_KP, REC_KI, climb=1, settle=3) == (500 << 8, 500, 0, 0)


def test_second_snap_takes_the_data_rate_again():
    # settle 1, climb 0: G = 2100, I = 100, D = 2000, demand = 2000 + 62 + 3 = 2065, settle 3
    assert pi_update(8300 << 8, 8300, 500, 10000, 2000, 100, 0, 1, REC_IDLE, REC_SATURATION,
                     REC_KP, REC_KI, climb=0, settle=1) == (2065 << 8, 2065, 0, 3)
    # GPON: 2000 + 62 + 6 = 2068
    assert pi_update(8300 << 8, 8300, 500, 10000, 2000, 100, 0, 1, REC_IDLE, REC_SATURATION,
                     REC_KP, REC_KI, climb=0, settle=1, header=5) == (2068 << 8, 2068, 0, 3)


def test_snap_sequence_then_plain():
    # climb 2 -> first snap -> hold -> second snap -> hold -> plain PI
    step = dict(low=500, high=10000, invalid=0, frames=1, idle_setpoint=REC_IDLE,
                saturation_setpoint=REC_SATURATION, kp=REC_KP, ki=REC_KI)
    # D = 3000 with backlog in it: 3000 + 93 + 3 = 3096
    state = pi_update(9000 << 8, 9000, data=3000, idle=6000, climb=2, **step)
    assert state == (3096 << 8, 3096, 0, 2)
    state = pi_update(*state[:2], data=2500, idle=6500, climb=state[2], settle=state[3], **step)
    assert state == (3096 << 8, 3096, 0, 1)
    # D = 2000 read from the grant of the first snap: 2000 + 62 + 3 = 2065
    state = pi_update(*state[:2], data=2000, idle=1096, climb=state[2], settle=state[3], **step)
    assert state == (2065 << 8, 2065, 0, 3)
    state = pi_update(*state[:2], data=2000, idle=1096, climb=state[2], settle=state[3], **step)
    assert state == (2065 << 8, 2065, 0, 0)
    # plain: G = 2064, I = 64, e = 64 + 3 - 64 = 3, P = 2, u = 2067, integral += 288
    state = pi_update(*state[:2], data=2000, idle=64, climb=state[2], settle=state[3], **step)
    assert state == ((2065 << 8) + 288, 2067, 0, 0)


def test_plain_update_aims_one_allowance_above_the_idle_setpoint():
    # climb 0 with idle: G = 8000, I = 600, e = 250 + 3 - 600 = -347
    # P = 3072 x -347 >> 12 = -261 (floor of -260.25), u = 7239
    # integral = 1920000 + (1536 x -347 >> 4) = 1920000 - 33312
    assert pi_update(7500 << 8, 7500, 500, 10000, 7400, 600, 0, 1, REC_IDLE, REC_SATURATION,
                     REC_KP, REC_KI) == (1920000 - 33312, 7239, 0, 0)
    # GPON: e = 250 + 6 - 600 = -344, P = -258, u = 7242
    # integral = 1920000 + (1536 x -344 >> 4) = 1920000 - 33024
    assert pi_update(7500 << 8, 7500, 500, 10000, 7400, 600, 0, 1, REC_IDLE, REC_SATURATION,
                     REC_KP, REC_KI, header=5) == (1920000 - 33024, 7242, 0, 0)
    # 28 units on a maximum of 1000 settled at 31: G = 31, I = 3, e = 0 + 3 - 3 = 0
    assert pi_update(31 << 8, 31, 0, 1000, 28, 3, 0, 1, REC_IDLE, REC_SATURATION,
                     REC_KP, REC_KI) == (31 << 8, 31, 0, 0)
    # one data unit less pulls it down: G = 31, I = 4, e = -1, P = -1, integral - 96
    assert pi_update(31 << 8, 31, 0, 1000, 27, 4, 0, 1, REC_IDLE, REC_SATURATION,
                     REC_KP, REC_KI) == ((31 << 8) - 96, 30, 0, 0)
    # GPON settled at 35 with 29 data: G = 35, I = 6, e = 1 + 6 - 6 = 1, P = 0, integral + 96
    assert pi_update(35 << 8, 35, 0, 1000, 29, 6, 0, 1, REC_IDLE, REC_SATURATION,
                     REC_KP, REC_KI, header=5) == ((35 << 8) + 96, 35, 0, 0)
    # a backlogged pad of one header with no climb raises the grant: G = 31, I = 2, e = 1
    assert pi_update(31 << 8, 31, 0, 1000, 29, 2, 0, 1, REC_IDLE, REC_SATURATION,
                     REC_KP, REC_KI) == ((31 << 8) + 96, 31, 0, 0)


def test_idle_of_one_header_during_a_climb_holds():
    # 7400 data and I = H idle during a climb: the pad holds demand, integral and climb
    for header in (2, 5):
        for climb in (1, 2):
            assert pi_update(7500 << 8, 7500, 500, 10000, 7400, header, 0, 1, REC_IDLE,
                             REC_SATURATION, REC_KP, REC_KI, climb=climb,
                             header=header) == (7500 << 8, 7500, climb, 0), (header, climb)


def test_idle_of_one_header_with_a_second_snap_due_is_plain():
    # settle 1, I = H: G = 7400 + H, (128 x G) >> 12 = 231, e = 231 + H + 1 - H = 232
    # P = 3072 x 232 >> 12 = 174, u = 7500 + 174 = 7674
    # integral = 1920000 + (1536 x 232 >> 4) = 1920000 + 22272
    for header in (2, 5):
        assert pi_update(7500 << 8, 7500, 500, 10000, 7400, header, 0, 1, REC_IDLE,
                         REC_SATURATION, REC_KP, REC_KI, climb=0, settle=1,
                         header=header) == (1920000 + 22272, 7674, 0, 0), header


def test_idle_of_one_header_and_one_unit_after_a_climb_snaps():
    # I = H + 1: D = 7400, demand = 7400 + 231 + H + 1, 7634 for XGS-PON and 7637 for GPON
    for header, snapped in ((2, 7634), (5, 7637)):
        for climb, settle, new_settle in ((1, 0, 2), (2, 0, 2), (0, 1, 3)):
            assert pi_update(7500 << 8, 7500, 500, 10000, 7400, header + 1, 0, 1, REC_IDLE,
                             REC_SATURATION, REC_KP, REC_KI, climb=climb, settle=settle,
                             header=header) == (snapped << 8, snapped, 0, new_settle), \
                (header, climb, settle)
