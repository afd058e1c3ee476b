"""Estimate arithmetic against hand-worked examples."""

import dataclasses
import random

import pytest

import pi_ref
from cqmodel.arith import figures, pi_update, recip, rescale
from cqmodel import SlaEntry, StateEntry
from pi_cases import CASES, FIELDS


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


def model_update(item):
    state = StateEntry(**item.state_before())
    settings = item.settings
    name = pi_update(state, item.lo, item.hi, *item.observation[:2], item.freeze,
                     item.observation[2], settings["idle_setpoint"], settings["kp"],
                     settings["ki"], settings["header"])
    return {field: getattr(state, field) for field in FIELDS}, name


@pytest.mark.parametrize("item", CASES, ids=[item.title for item in CASES])
def test_pi_case(item):
    after, name = model_update(item)
    assert after == item.state_after()
    assert name == item.case[0]


def test_pi_update_matches_the_lane_reference():
    # both implementations of the update agree over random states and observations
    rng = random.Random(0x5E78)
    names = set()
    for _ in range(20000):
        high = rng.choice((0, 1, 30, 1000, 10000, 65535, rng.randint(0, 65535)))
        low = rng.choice((0, high // 20, rng.randint(0, high)))
        frames = rng.choice((0, 1, 2, 8, rng.randint(0, 31)))
        data = rng.choice((0, rng.randint(0, 40), rng.randint(0, (1 << 20) - 1)))
        idle = rng.choice((0, rng.randint(0, 6 * max(frames, 1)), rng.randint(0, 40),
                           rng.randint(0, (1 << 20) - 1 - data)))
        fields = dict(integral=rng.randint(0, (1 << 24) - 1), demand=rng.randint(0, 65535),
                      epoch_mean=rng.randint(0, 65535),
                      epoch_count=rng.choice((0, 1, rng.randint(0, 31))),
                      low=rng.randint(0, 1), probe=rng.randint(0, 1), caution=rng.randint(0, 3),
                      fresh=rng.randint(0, 1))
        freeze = int(rng.random() < 0.05)
        header = rng.choice((2, 5, 1))
        settings = rng.choice(((0x0080, 0x0100, 0x0100), tuple(rng.randint(0, 0xFFFF)
                                                              for _ in range(3))))
        state = StateEntry(**fields)
        name = pi_update(state, low, max(high, low), data, idle, freeze, frames, *settings, header)
        received, idle_rate = pi_ref.averages(data + idle, idle, frames)
        lane, case = pi_ref.pi_update(pi_ref.PiState(**fields), low, max(high, low), received,
                                      idle_rate, freeze, *settings, header)
        assert {field: getattr(state, field) for field in FIELDS} == dataclasses.asdict(lane), \
            (fields, low, high, data, idle, frames, freeze, settings, header)
        assert name == case.name
        names.add(name)
    assert names == {"freeze", "hold", "full", "epoch", "low", "plain"}


def test_rescale_takes_the_epoch_mean():
    # Left shifts saturate at 16 bits, right shifts drop the bits shifted out
    state = StateEntry(valid=1, rate_shift=0, epoch_mean=20000, epoch_count=5, demand=300,
                       integral=300 << 8, caution=2, probe=1, low=0, fresh=1)
    rescale(state, 2)
    assert (state.epoch_mean, state.demand, state.integral) == (65535, 1200, 1200 << 8)
    assert (state.epoch_count, state.caution, state.probe, state.fresh, state.rate_shift,
            state.rescale_hold) == (5, 2, 1, 1, 2, 1)
    state = StateEntry(valid=1, rate_shift=2, epoch_mean=20003, epoch_count=5)
    rescale(state, 0)
    assert (state.epoch_mean, state.epoch_count) == (5000, 5)
    state = StateEntry(valid=1, rate_shift=1, epoch_mean=16383)
    rescale(state, 2)
    assert state.epoch_mean == 32766


def test_state_entry_layout():
    # Every PI field in its bits of the 256-bit entry
    state = StateEntry(caution=3, probe=1, fresh=1, epoch_mean=0xFFFF, epoch_count=31, low=1)
    assert state.pack() == (3 << 200) | (1 << 202) | (1 << 203) | (0xFFFF << 234) \
        | (31 << 250) | (1 << 255)
    assert StateEntry.WIDTH == 256
    value = (2 << 200) | (0xABCD << 234) | (17 << 250) | (1 << 131)
    entry = StateEntry.unpack(value)
    assert (entry.caution, entry.probe, entry.fresh, entry.epoch_mean, entry.epoch_count,
            entry.low, entry.valid) == (2, 0, 0, 0xABCD, 17, 0, 1)
    # no two fields share a bit, and together they fill the entry
    covered = 0
    for _, low, width in StateEntry.LAYOUT:
        bits = ((1 << width) - 1) << low
        assert covered & bits == 0
        covered |= bits
    assert covered == (1 << 256) - 1
