#!/usr/bin/env python3
"""Closed-loop step response of the PI demand loop, in floating point and bit-exact."""

import argparse
import sys
from dataclasses import dataclass

import numpy as np
from scipy import signal

import pi_ref

SETPOINT_ONE = 1 << pi_ref.SETPOINT_FRAC
GAIN_ONE = 1 << pi_ref.GAIN_FRAC
LOOP_DELAY = 2
SETTLE_BAND = 0.05
SETTLE_TARGET = 16


@dataclass
class Loop:
    """One non-reporting T-CONT and its PI parameters, all in register units."""
    kp: int = 0x0400
    ki: int = 0x0400
    idle_setpoint: int = 0x0080
    saturation_setpoint: int = 0x1000
    maximum: int = 10000
    lo: int = 500
    frames: int = 1
    buffer_cycles: int = 0


def settled_grant(loop, offered):
    """Grant at rest, G = M / (1 - s), inside [lo, maximum]."""
    s = loop.idle_setpoint / SETPOINT_ONE
    return min(max(offered / (1.0 - s), loop.lo), loop.maximum)


def characteristic_roots(loop):
    """Poles of the small-signal loop with idle present.

    With a = 1 - s, e(k) = M - a G(k - 2), D = Kp e + x and x += Ki e, the
    loop polynomial is z^3 - z^2 + a Kp z + a (Ki - Kp).
    """
    a = 1.0 - loop.idle_setpoint / SETPOINT_ONE
    kp = loop.kp / GAIN_ONE
    ki = loop.ki / GAIN_ONE
    return np.roots([1.0, -1.0, a * kp, a * (ki - kp)])


def linear_step(loop, cycles):
    """Small-signal demand response to a unit step of the offered load."""
    a = 1.0 - loop.idle_setpoint / SETPOINT_ONE
    kp = loop.kp / GAIN_ONE
    ki = loop.ki / GAIN_ONE
    # D(z)/M(z) = (Kp z - Kp + Ki) z^2 / (z^3 - z^2 + a Kp z + a (Ki - Kp))
    system = signal.dlti([kp, ki - kp, 0.0, 0.0], [1.0, -1.0, a * kp, a * (ki - kp)], dt=1)
    _, (response,) = signal.dstep(system, n=cycles)
    return response[:, 0]


class Plant:
    """ONU with a finite queue, filling the rest of every grant with idle."""

    def __init__(self, loop, exact):
        self.loop = loop
        self.exact = exact
        self.backlog = 0
        self.limit = loop.buffer_cycles * loop.frames * loop.maximum

    def cycle(self, grant, offered):
        """Return (received, idle) units of one DBA cycle."""
        frames = self.loop.frames
        arriving = offered * frames
        if self.exact:
            arriving = int(round(arriving))
        received = grant * frames
        data = min(received, self.backlog + arriving)
        self.backlog = min(self.backlog + arriving - data, self.limit)
        return received, received - data


def float_update(loop, integral, received, idle):
    """The PI update on real numbers, integral in units."""
    lo, hi = loop.lo, loop.maximum
    s = (loop.idle_setpoint if idle > 0 else loop.saturation_setpoint) / SETPOINT_ONE
    error = s * received - idle
    control = loop.kp / GAIN_ONE * error + integral
    demand = min(max(control, lo), hi)
    if lo <= control <= hi or (control > hi and error < 0) or (control < lo and error > 0):
        integral += loop.ki / GAIN_ONE * error
    return min(max(integral, lo), hi), demand


def run(loop, offered, exact):
    """Iterate the loop over the offered load of each DBA cycle, return the grants.

    The observation of cycle t is read by the update at the start of cycle t + 1,
    whose demand is the grant of cycle t + 2.
    """
    plant = Plant(loop, exact)
    start = settled_grant(loop, offered[0])
    if exact:
        start = int(start)
        integral = start << pi_ref.INTEGRAL_FRAC
    else:
        integral = start
    demand = start
    pending = [demand] * LOOP_DELAY
    grants = []
    for load in offered:
        grants.append(pending[0])
        received, idle = plant.cycle(pending[0], load)
        if exact:
            g, i = pi_ref.averages(received, idle, loop.frames)
            integral, demand, _ = pi_ref.pi_update(
                integral, demand, loop.lo, loop.maximum, g, i, False,
                loop.idle_setpoint, loop.saturation_setpoint, loop.kp, loop.ki)
        else:
            integral, demand = float_update(loop, integral, received / loop.frames,
                                            idle / loop.frames)
        pending = pending[1:] + [demand]
    return np.array(grants, dtype=float)


def settling_cycles(grants, final):
    """DBA cycles until the grant stays within the band around its final value."""
    outside = np.nonzero(np.abs(grants - final) > SETTLE_BAND * final)[0]
    return 0 if outside.size == 0 else int(outside[-1]) + 1


def describe(settle, length):
    if settle >= length:
        return f"not within the {length} cycles run"
    return f"after {settle} cycles"


def scenarios(loop):
    """Offered-load profiles, with the cycle of the step and the load after it."""
    m = loop.maximum
    before = 60
    after = 60
    return {
        "20% -> 80% of maximum": ([0.2 * m] * before + [0.8 * m] * after, before, 0.8 * m),
        "80% -> 20% of maximum": ([0.8 * m] * before + [0.2 * m] * after, before, 0.2 * m),
        "pinned 100 cycles, then 20%": ([1.5 * m] * 100 + [0.2 * m] * after, 100, 0.2 * m),
    }


def evaluate(loop, verbose, rows):
    """Return the worst settling of the bit-exact loop over every scenario."""
    worst = 0
    for name, (offered, step, load) in scenarios(loop).items():
        final = settled_grant(loop, load)
        floating = run(loop, offered, exact=False)[step:]
        exact = run(loop, offered, exact=True)[step:]
        float_settle = settling_cycles(floating, final)
        exact_settle = settling_cycles(exact, final)
        worst = max(worst, exact_settle)
        if verbose:
            print(f"\n{name}: final grant {final:.1f} units per frame")
            print("cycle  offered  floating    exact")
            for cycle in range(rows):
                print(f"{cycle:5d} {offered[step + cycle]:8.0f} {floating[cycle]:9.1f} "
                      f"{exact[cycle]:8.0f}")
            print(f"settles within {SETTLE_BAND:.0%}: "
                  f"{describe(float_settle, len(floating))} (floating), "
                  f"{describe(exact_settle, len(exact))} (bit-exact)")
    return worst


SATURATION_CHOICES = (0x0400, 0x0800, 0x1000, 0x2000, 0x4000)


def search(base):
    """Gains in steps of 1/16 and saturation setpoints, by worst bit-exact settling."""
    found = []
    for saturation in SATURATION_CHOICES:
        for kp in range(0x0100, 0x2001, 0x0100):
            for ki in range(0x0100, 0x2001, 0x0100):
                loop = Loop(**{**base.__dict__, "kp": kp, "ki": ki,
                               "saturation_setpoint": saturation})
                radius = float(np.max(np.abs(characteristic_roots(loop))))
                worst = evaluate(loop, verbose=False, rows=0)
                found.append((worst, radius, kp, ki, saturation))
    found.sort()
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--kp", type=lambda v: int(v, 0), default=0x0400)
    parser.add_argument("--ki", type=lambda v: int(v, 0), default=0x0400)
    parser.add_argument("--idle-setpoint", type=lambda v: int(v, 0), default=0x0080)
    parser.add_argument("--saturation-setpoint", type=lambda v: int(v, 0), default=0x1000)
    parser.add_argument("--maximum", type=int, default=10000)
    parser.add_argument("--lo", type=int, default=500)
    parser.add_argument("--frames", type=int, default=1, help="frames per DBA cycle")
    parser.add_argument("--buffer-cycles", type=int, default=0,
                        help="ONU queue in DBA cycles at the maximum, 0 drops the excess")
    parser.add_argument("--rows", type=int, default=24)
    parser.add_argument("--search", action="store_true", help="search the gain grid")
    args = parser.parse_args()

    loop = Loop(kp=args.kp, ki=args.ki, idle_setpoint=args.idle_setpoint,
                saturation_setpoint=args.saturation_setpoint, maximum=args.maximum,
                lo=args.lo, frames=args.frames, buffer_cycles=args.buffer_cycles)
    print(f"Kp 0x{loop.kp:04x} ({loop.kp / GAIN_ONE:.4f}), Ki 0x{loop.ki:04x} "
          f"({loop.ki / GAIN_ONE:.4f}), idle setpoint 0x{loop.idle_setpoint:04x}, "
          f"saturation setpoint 0x{loop.saturation_setpoint:04x}, maximum {loop.maximum}, "
          f"lo {loop.lo}, {loop.frames} frames per DBA cycle, "
          f"queue {loop.buffer_cycles} DBA cycles")
    roots = characteristic_roots(loop)
    print("small-signal poles: " + ", ".join(f"{abs(r):.3f}" for r in roots)
          + f" (magnitude), largest {np.max(np.abs(roots)):.3f}")
    linear = linear_step(loop, 40)
    final = linear[-1]
    print(f"small-signal step: final {final:.3f} x offered, settles within "
          f"{SETTLE_BAND:.0%} after {settling_cycles(linear, final)} cycles")

    worst = evaluate(loop, verbose=True, rows=args.rows)
    print(f"\nworst bit-exact settling {worst} cycles, target {SETTLE_TARGET}")

    if args.search:
        print("\nbest settings (worst settling, largest pole, Kp, Ki, saturation setpoint):")
        for worst_pair, radius, kp, ki, saturation in search(loop)[:20]:
            print(f"  {worst_pair:3d} cycles  pole {radius:.3f}  Kp 0x{kp:04x}  Ki 0x{ki:04x}"
                  f"  saturation 0x{saturation:04x}")
    return 0 if worst <= SETTLE_TARGET else 1


if __name__ == "__main__":
    sys.exit(main())
