"""Computation, layout and sequencer against hand-worked lists."""

import pytest

from cqmodel import ModelAmbiguity, Params, Record
from cqmodel import regs

from helpers import Bench, fixed_entry


def make_bench(tconts=64, onus=16, latency=(1, 5)):
    bench = Bench(Params(0, 2, tconts, onus))
    bench.model.latency_min, bench.model.latency_max = latency
    return bench


def test_layout_with_quiet_window():
    bench = make_bench()
    bench.port(0, regs.GAPS01, 100)
    bench.onu(0, 0, ploam=1)
    bench.onu(0, 1)
    bench.onu(0, 2)
    assert bench.shadow(0, 0, fixed_entry(100, 0, 1000)) == 0
    assert bench.shadow(0, 1, fixed_entry(101, 1, 2000)) == 0
    assert bench.shadow(0, 2, fixed_entry(102, 2, 500)) == 0
    bench.commit(1)
    bench.port(0, regs.QUIET_FRAME, 1)
    bench.port(0, regs.QUIET_WINDOW, 1000 << 16 | 2000)
    bench.port(0, regs.PORT_CTRL, 1)
    first = bench.sync(0)
    assert first.missed == 1 and first.records == []
    listed = bench.sync(0)
    assert listed.frame == 1 and listed.missed == 0
    # ONU 0 at 0 with PLOAMu, ONU 1 pushed past the window at 3000, ONU 2 behind it
    assert listed.records == [
        Record(100, 100, 1012, 0, 1, 0),
        Record(101, 3100, 2000, 0, 0, 0),
        Record(102, 5200, 500, 0, 0, 0),
    ]
    assert bench.model.ports[0].counters["DEFERRED_BURSTS"] == 0
    assert bench.read(regs.port_register(0, regs.QUIET_STATUS)) == 0b010


def test_capacity_units_of_window_list():
    bench = make_bench()
    bench.port(0, regs.GAPS01, 100)
    for onu in range(3):
        bench.onu(0, onu)
        bench.shadow(0, onu, fixed_entry(200 + onu, onu, 100))
    bench.commit(1)
    bench.port(0, regs.QUIET_FRAME, 1)
    bench.port(0, regs.QUIET_WINDOW, 1000 << 16 | 2000)
    bench.port(0, regs.PORT_CTRL, 1)
    bench.sync(0)
    # 38880 - 1000 quiet - 3 gaps of 100
    assert bench.read(regs.counter_register(0, regs.CAPACITY_UNITS)) == 37580
    assert bench.read(regs.counter_register(0, regs.GRANTED_UNITS)) == 300


def test_scaled_commit_and_split_records():
    bench = make_bench()
    bench.onu(0, 0)
    bench.onu(0, 1)
    bench.shadow(0, 0, fixed_entry(300, 0, 0, assured=30000))
    bench.shadow(0, 1, fixed_entry(301, 1, 0, assured=20000))
    bench.commit(1)
    # scale = floor(38880 x 65536 / 50000) = 50960
    assert bench.read(regs.COMMIT_SCALED) == 1
    assert bench.model.ports[0].pending_scale == 50960
    assert bench.shadow(0, 2, fixed_entry(302, 2, 10)) == 1
    bench.port(0, regs.PORT_CTRL, 1)
    bench.sync(0)
    assert bench.read(regs.counter_register(0, regs.ASSURED_SCALE)) == 50960
    listed = bench.sync(0)
    # As = 23327 (split 16371 + 6956) and 15551
    assert listed.records == [
        Record(300, 0, 16371),
        Record(300, 16371, 6956),
        Record(301, 23327, 15551),
    ]
    assert bench.shadow(0, 2, fixed_entry(302, 2, 10)) == 0


def test_three_records_with_ploam():
    bench = make_bench()
    bench.onu(0, 0, ploam=1)
    bench.shadow(0, 0, fixed_entry(400, 0, 16383, assured=20000))
    bench.commit(1)
    bench.port(0, regs.PORT_CTRL, 1)
    bench.sync(0)
    listed = bench.sync(0)
    # T = 16383 + 20000 = 36383 = 16371 + 16371 + 3641, PLOAMu on the first
    assert listed.records == [
        Record(400, 0, 16383, 0, 1, 0),
        Record(400, 16383, 16371),
        Record(400, 32754, 3641),
    ]


def test_cap_and_carry():
    bench = make_bench()
    bench.onu(0, 0)
    bench.shadow(0, 0, fixed_entry(500, 0, 0, assured=65535))
    bench.port(0, regs.GUARANTEE, 32 << 16 | 0xFFFF)
    bench.commit(1)
    assert bench.read(regs.COMMIT_SCALED) == 0
    bench.port(0, regs.PORT_CTRL, 1)
    bench.sync(0)
    state = bench.model.state_of(0, 0)
    # g = 38880 - 0 - 12 = 38868, carry = 65535 - 38868
    assert state.last_grant == 38868
    assert state.carry == 26667
    bench.sync(0)
    # T = 65535 + 26667 = 92202, carry = min(92202 - 38868, 38880)
    assert bench.model.state_of(0, 0).carry == 38880


def test_deferred_by_window_served_next_frame():
    bench = make_bench()
    bench.port(0, regs.GAPS01, 100)
    bench.onu(0, 0)
    bench.shadow(0, 0, fixed_entry(600, 0, 0, assured=20000))
    bench.commit(1)
    bench.port(0, regs.QUIET_FRAME, 1)
    bench.port(0, regs.QUIET_WINDOW, 20000 << 16 | 10000)
    bench.port(0, regs.PORT_CTRL, 1)
    bench.sync(0)
    assert bench.model.ports[0].counters["DEFERRED_BURSTS"] == 1
    assert bench.model.state_of(0, 0).carry == 20000
    listed = bench.sync(0)
    assert listed.records == []
    # T = 40000, g = 38880 - 100 - 12 = 38768 in three records, carry 1232
    assert bench.model.state_of(0, 0).carry == 1232
    listed = bench.sync(0)
    assert [record.size for record in listed.records] == [16371, 16371, 6026]
    assert listed.records[0].start == 100


def test_start_pointer_moves_to_first_refused():
    bench = make_bench()
    bench.onu(0, 0)
    bench.port(0, regs.GUARANTEE, 510 << 16 | 38880)
    bench.shadow(0, 0, fixed_entry(700, 0, 0, maximum=100))
    for index in (1, 2, 3, 4):
        bench.shadow(0, index, fixed_entry(700 + index, 0, 10))
    bench.commit(1)
    bench.port(0, regs.PORT_CTRL, 1)
    bench.sync(0)
    # budget 2: T-CONT 0 has no guarantee, 1 and 2 take, 3 is the first refused
    assert bench.model.ports[0].start_pointer == 3
    assert bench.model.state_of(0, 3).carry == 10
    listed = bench.sync(0)
    assert [record.alloc_id for record in listed.records] == [701, 702]
    assert bench.model.ports[0].start_pointer == 1
    listed = bench.sync(0)
    assert [record.alloc_id for record in listed.records] == [703, 704]


def test_replaced_request_inherits_commit_flag():
    bench = make_bench(latency=(50, 60))
    bench.onu(0, 0)
    bench.shadow(0, 0, fixed_entry(800, 0, 100))
    bench.port(0, regs.PORT_CTRL, 1 | 1 << 4)
    model = bench.model
    bench.sync(0)
    bench.tick(200)
    bench.sync(0)
    bench.tick(200)
    assert model.ports[0].frame_counter == 2
    bench.commit(1)
    bench.tick(200)
    # frame 3 request runs, frame 4 (opens a cycle, takes the commit) waits and is replaced
    bench.sync(0)
    late = bench.model.sync(0, bench.tick(10))
    assert late.missed == 1
    assert model.ports[0].counters["MISSES"] == 1
    replaced = bench.model.sync(0, bench.tick(10))
    assert replaced.missed == 1
    assert model.ports[0].counters["MISSES"] == 3
    bench.tick(200)
    listed = bench.sync(0)
    assert listed.frame == 5
    assert listed.records == [Record(800, 0, 100)]


def test_ambiguous_finish_is_reported():
    bench = make_bench(latency=(50, 60))
    bench.port(0, regs.PORT_CTRL, 1)
    bench.sync(0)
    with pytest.raises(ModelAmbiguity):
        bench.model.sync(0, bench.cycle + 55)


def test_descriptors_feed_pi_update():
    bench = make_bench()
    bench.onu(0, 0)
    bench.shadow(0, 0, fixed_entry(900, 0, 0, assured=100, maximum=1000))
    bench.write(regs.TBL_DATA[0], 900)
    assert bench.command(regs.TABLE_MAP, regs.OP_INSERT, 0, 0) == 0
    assert bench.command(regs.TABLE_MAP, regs.OP_INSERT, 0, 5) == 3
    bench.commit(1)
    bench.port(0, regs.PORT_CTRL, 1)
    bench.sync(0)
    model = bench.model
    # one allocation of 400 data and 200 idle units in frame 1, one unmapped
    model.descriptor(0, bench.tick(), 900, 400, burst_start=1)
    model.descriptor(0, bench.tick(), 900, 200, idle=1, burst_end=1)
    model.descriptor(0, bench.tick(), 901, 50, burst_start=1, burst_end=1)
    assert model.ports[0].counters["UNMAPPED"] == 1
    bench.sync(0)
    # Default gains Kp = Ki = 0.25: G = 600, I = 200, e = 18 - 200 = -182
    # P = 1024 x -182 >> 12 = -46, u = 54 below lo = 100 with a negative error: no integration
    state = model.state_of(0, 0)
    assert state.demand == 100 and state.integral == 100 << 8
