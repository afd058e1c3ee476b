"""Floating-point PI update of the loop model against the bit-exact reference."""

import pi_loop
import pi_ref

LOOP = pi_loop.Loop(maximum=10000, lo=500)


def both_held(probe):
    """Run a hold (no units received) on both updates from one probing or settled state."""
    exact = pi_ref.PiState(integral=700 << pi_ref.INTEGRAL_FRAC, demand=LOOP.maximum,
                           epoch_mean=2000, epoch_count=5, probe=probe, caution=1)
    exact, case = pi_ref.pi_update(exact, LOOP.lo, LOOP.maximum, 0, 0, False, LOOP.idle_setpoint,
                                   LOOP.kp, LOOP.ki, LOOP.header)
    floating = pi_loop.FloatState(integral=700.0, demand=float(LOOP.maximum), epoch_mean=2000.0,
                                  epoch_count=5, probe=probe, caution=1)
    pi_loop.float_update(LOOP, floating, 0.0, 0.0)
    return exact, case, floating


def test_hold_during_a_probe_keeps_the_maximum():
    exact, case, floating = both_held(probe=1)
    assert case == ("hold", "held", "")
    assert exact.demand == LOOP.maximum
    assert floating.demand == float(LOOP.maximum)
    assert (floating.epoch_count, floating.probe, floating.caution) == (5, 1, 1)


def test_hold_outside_a_probe_keeps_the_demand():
    exact, case, floating = both_held(probe=0)
    assert case == ("hold", "held", "")
    assert exact.demand == LOOP.maximum
    assert floating.demand == float(LOOP.maximum)
