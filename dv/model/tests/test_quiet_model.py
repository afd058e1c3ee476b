"""Quiet windows at the frame end, windows of length 0 and windows inside a spill."""

import pytest

from cqmodel import Params, Record
from cqmodel import regs

from helpers import Bench, fixed_entry

FRAME = 38880
GPON_FRAME = 19440
APPLIED = 0b010


def window_bench(variant=0, fec=False):
    """ONU 0 on profile 0 (gap 100, FEC when `fec`) with one fixed T-CONT of 1000 units."""
    bench = Bench(Params(variant, 2, 64, 16))
    bench.model.latency_min, bench.model.latency_max = 1, 5
    bench.port(0, regs.GAPS01, 100)
    if fec:
        bench.port(0, regs.PROFILES, 1 << 2)
    bench.onu(0, 0)
    assert bench.shadow(0, 0, fixed_entry(0x50, 0, 1000)) == 0
    bench.commit(1)
    bench.port(0, regs.PORT_CTRL, 1)
    return bench


def arm(bench, frame, start, length):
    bench.port(0, regs.QUIET_FRAME, frame)
    bench.port(0, regs.QUIET_WINDOW, length << 16 | start)


def capacity_units(bench):
    return bench.read(regs.counter_register(0, regs.CAPACITY_UNITS))


def quiet_figures(bench):
    """Quiet start, quiet end and spill of the last computation's request, and its C."""
    work = bench.model.ports[0].last_computation
    request = work.request
    return request.quiet_start, request.quiet_end, request.spill, work.capacity


@pytest.mark.parametrize("length", [1, 1000, 20000])
def test_window_at_the_frame_end_spills_whole(length):
    bench = window_bench()
    arm(bench, 1, FRAME, length)
    assert bench.sync(0).missed == 1
    assert bench.read(regs.port_register(0, regs.QUIET_STATUS)) == APPLIED

    # Frame 1 has no window: burst at 0, C = 38880 - 100 - 1000
    assert capacity_units(bench) == FRAME - 100
    assert quiet_figures(bench) == (0, 0, 0, FRAME - 1100)
    assert bench.sync(0).records == [Record(0x50, 100, 1000)]

    # Frame 2 starts with the whole window as spill
    assert capacity_units(bench) == FRAME - length - 100
    assert quiet_figures(bench) == (0, 0, length, FRAME - length - 1100)
    assert bench.sync(0).records == [Record(0x50, length + 100, 1000)]


def test_window_of_a_whole_frame_at_the_frame_end():
    bench = window_bench()
    arm(bench, 1, FRAME, FRAME)
    bench.sync(0)
    assert bench.sync(0).records == [Record(0x50, 100, 1000)]

    # Frame 2 is all spill: the burst finds no room and is deferred, its gap still counts
    assert capacity_units(bench) == (-100) & 0xFFFFFFFF
    assert quiet_figures(bench) == (0, 0, FRAME, 0)
    assert bench.model.ports[0].counters["DEFERRED_BURSTS"] == 1
    state = bench.model.state_of(0, 0)
    assert (state.carry, state.last_grant) == (1000, 0)
    assert bench.sync(0).records == []

    # Frame 3: fixed 1000 and the carry of 1000 at the frame start
    assert capacity_units(bench) == FRAME - 100
    assert bench.sync(0).records == [Record(0x50, 100, 2000)]


def test_window_one_unit_before_the_frame_end():
    bench = window_bench()
    arm(bench, 1, FRAME - 1, 1000)
    bench.sync(0)

    # Window [38879, 38880) in frame 1, spill 999 into frame 2
    assert capacity_units(bench) == FRAME - 1 - 100
    assert quiet_figures(bench) == (FRAME - 1, FRAME, 0, FRAME - 1 - 1100)
    assert bench.sync(0).records == [Record(0x50, 100, 1000)]
    assert capacity_units(bench) == FRAME - 999 - 100
    assert bench.sync(0).records == [Record(0x50, 1099, 1000)]


def test_window_of_length_zero_is_no_window():
    bench = window_bench()
    arm(bench, 1, 500, 0)
    bench.sync(0)
    assert bench.read(regs.port_register(0, regs.QUIET_STATUS)) == APPLIED

    # The burst [0, 1100) stays at 0 and nothing spills
    assert quiet_figures(bench) == (0, 0, 0, FRAME - 1100)
    assert capacity_units(bench) == FRAME - 100
    assert bench.sync(0).records == [Record(0x50, 100, 1000)]
    assert quiet_figures(bench) == (0, 0, 0, FRAME - 1100)
    assert bench.sync(0).records == [Record(0x50, 100, 1000)]


def spill_then_window(first, second, variant=0, fec=False):
    """Window `first` (start, length) in frame 1 and `second` in frame 2; return the bench after
    list 1 with the computation of list 2 done."""
    bench = window_bench(variant, fec)
    arm(bench, 1, *first)
    bench.sync(0)
    arm(bench, 2, *second)
    bench.sync(0)
    bench.read(regs.STATUS)
    return bench


@pytest.mark.parametrize("start", [4860, 7000, 9720])
def test_window_inside_the_spill_counts_once(start):
    # Spill 19440 into frame 2 and a window [start, start + 9720) inside it: Q = 19440
    bench = spill_then_window((19440, FRAME), (start, 9720))
    assert quiet_figures(bench) == (start, start + 9720, 19440, FRAME - 19440 - 1100)
    assert capacity_units(bench) == FRAME - 19440 - 100
    assert bench.sync(0).records == [Record(0x50, 19540, 1000)]


def test_window_overlapping_the_spill_end():
    # Spill 19440 and window [15000, 25000): Q = 25000, the burst goes behind the window
    bench = spill_then_window((19440, FRAME), (15000, 10000))
    assert quiet_figures(bench) == (15000, 25000, 19440, FRAME - 25000 - 1100)
    assert capacity_units(bench) == FRAME - 25000 - 100
    assert bench.sync(0).records == [Record(0x50, 25100, 1000)]


@pytest.mark.parametrize("start, quiet", [(19440, 20440), (30000, 20440)])
def test_window_beside_the_spill_adds_its_length(start, quiet):
    # Spill 19440 and a window of 1000 at its end or apart from it: Q = 20440
    bench = spill_then_window((19440, FRAME), (start, 1000))
    assert quiet_figures(bench)[3] == FRAME - quiet - 1100
    assert capacity_units(bench) == FRAME - quiet - 100


def test_frame_end_spill_with_a_window_inside_it():
    # A window at the frame end spills 10000 into frame 2, whose window [2000, 6000) lies inside
    bench = spill_then_window((FRAME, 10000), (2000, 4000))
    assert quiet_figures(bench) == (2000, 6000, 10000, FRAME - 10000 - 1100)
    assert capacity_units(bench) == FRAME - 10000 - 100
    assert bench.sync(0).records == [Record(0x50, 10100, 1000)]


def test_window_inside_the_spill_with_fec():
    # FEC on profile 0: OH = 100, CG = L(1000) = 1000 + 19 x 8 = 1152, Q = 19440
    bench = spill_then_window((19440, FRAME), (4860, 9720), fec=True)
    assert quiet_figures(bench) == (4860, 14580, 19440, FRAME - 19440 - 100 - 1152)
    assert capacity_units(bench) == FRAME - 19440 - 100
    assert bench.sync(0).records == [Record(0x50, 19540, 1000)]


def test_gpon_window_inside_the_spill_and_at_the_frame_end():
    # Spill 9720 and window [2430, 7290) inside it: Q = 9720
    bench = spill_then_window((9720, GPON_FRAME), (2430, 4860), variant=1)
    assert quiet_figures(bench) == (2430, 7290, 9720, GPON_FRAME - 9720 - 1100)
    assert capacity_units(bench) == GPON_FRAME - 9720 - 100

    # A window at the frame end of length 5000 gives frame 3 no window and frame 4 the spill
    arm(bench, 3, GPON_FRAME, 5000)
    assert bench.sync(0).records == [Record(0x50, 9820, 1000)]
    assert quiet_figures(bench)[:3] == (0, 0, 0)
    assert bench.sync(0).records == [Record(0x50, 100, 1000)]
    assert quiet_figures(bench) == (0, 0, 5000, GPON_FRAME - 5000 - 1100)
    assert capacity_units(bench) == GPON_FRAME - 5000 - 100
