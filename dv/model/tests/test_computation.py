"""Computation, layout and sequencer against hand-worked lists."""

import pytest

from cqmodel import ModelAmbiguity, Params, Record
from cqmodel import regs

from helpers import Bench, fixed_entry


def make_bench(tconts=64, onus=16, latency=(1, 5), variant=0):
    bench = Bench(Params(variant, 2, tconts, onus))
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
    # Two guaranteed ONUs with no gaps: OH = 2 x 12,
    # scale = floor((38880 - 24) x 65536 / 50000) = 50929
    assert bench.read(regs.COMMIT_SCALED) == 1
    assert bench.model.ports[0].pending_scale == 50929
    assert bench.shadow(0, 2, fixed_entry(302, 2, 10)) == 1
    bench.port(0, regs.PORT_CTRL, 1)
    bench.sync(0)
    assert bench.read(regs.counter_register(0, regs.ASSURED_SCALE)) == 50929
    listed = bench.sync(0)
    # As = 23313 (split 16371 + 6942) and 15542
    assert listed.records == [
        Record(300, 0, 16371),
        Record(300, 16371, 6942),
        Record(301, 23313, 15542),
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
    # OH = 12 scales to floor(65523 x 65536 / 65535) = 65523, As = 65522
    assert bench.read(regs.COMMIT_SCALED) == 1
    bench.port(0, regs.PORT_CTRL, 1)
    bench.sync(0)
    state = bench.model.state_of(0, 0)
    # g = 38880 - 0 - 12 = 38868, carry = 65522 - 38868
    assert state.last_grant == 38868
    assert state.carry == 26654
    bench.sync(0)
    # T = 65522 + 26654 = 92176, carry = min(92176 - 38868, 38880)
    assert bench.model.state_of(0, 0).carry == 38880


def test_carry_dropped_after_a_window():
    bench = make_bench()
    bench.onu(0, 0)
    bench.shadow(0, 0, fixed_entry(500, 0, 0, assured=65535))
    bench.port(0, regs.GUARANTEE, 32 << 16 | 0xFFFF)
    bench.commit(1)
    bench.port(0, regs.PORT_CTRL, 1)
    counters = bench.model.ports[0].counters
    # As = 65522 and g = 38868 every frame: the cap drops 14428 in the second computation and
    # 26654 in each of the next six
    for computation in range(1, 9):
        bench.sync(0)
        state = bench.model.state_of(0, 0)
        assert state.carry_age == computation - 1
        assert state.carry == (26654 if computation == 1 else 38880)
    assert counters["GUARANTEE_DROPS"] == 14428 + 6 * 26654
    # The ninth finds the carry held at the end of eight: all 38880 go, T = 65522
    bench.sync(0)
    state = bench.model.state_of(0, 0)
    assert (state.carry, state.carry_age, state.last_grant) == (26654, 0, 38868)
    assert counters["GUARANTEE_DROPS"] == 14428 + 6 * 26654 + 38880
    assert bench.model.irq_status & (1 << 6)
    bench.sync(0)
    state = bench.model.state_of(0, 0)
    assert (state.carry, state.carry_age) == (38880, 1)
    assert counters["GUARANTEE_DROPS"] == 2 * 14428 + 6 * 26654 + 38880


def test_carry_age_restarts_when_empty():
    bench = make_bench()
    bench.port(0, regs.GAPS01, 100)
    bench.onu(0, 0)
    bench.shadow(0, 0, fixed_entry(600, 0, 0, assured=20000))
    bench.commit(1)
    bench.port(0, regs.QUIET_FRAME, 1)
    bench.port(0, regs.QUIET_WINDOW, 10000 << 16 | 20000)
    bench.port(0, regs.PORT_CTRL, 1)
    ages = []
    for _ in range(3):
        bench.sync(0)
        state = bench.model.state_of(0, 0)
        ages.append((state.carry, state.carry_age))
    # The trimmed burst leaves 11220, which the second computation finds and grants
    assert ages == [(11220, 0), (0, 1), (0, 0)]
    assert bench.model.ports[0].counters["GUARANTEE_DROPS"] == 0


def test_window_trims_burst_and_carries():
    bench = make_bench()
    bench.port(0, regs.GAPS01, 100)
    bench.onu(0, 0)
    bench.shadow(0, 0, fixed_entry(600, 0, 0, assured=20000))
    bench.commit(1)
    bench.port(0, regs.QUIET_FRAME, 1)
    bench.port(0, regs.QUIET_WINDOW, 10000 << 16 | 20000)
    bench.port(0, regs.PORT_CTRL, 1)
    bench.sync(0)
    # B = 20100 pushed to 30000 passes the frame end: p = 38880 - 30100 = 8780, carry 11220
    assert bench.model.ports[0].counters["DEFERRED_BURSTS"] == 0
    state = bench.model.state_of(0, 0)
    assert (state.carry, state.last_grant) == (11220, 8780)
    listed = bench.sync(0)
    assert listed.records == [Record(600, 30100, 8780)]
    # T = 31220 in two records, nothing carried
    state = bench.model.state_of(0, 0)
    assert (state.carry, state.last_grant) == (0, 31220)
    listed = bench.sync(0)
    assert listed.records == [Record(600, 100, 16371), Record(600, 16471, 14849)]


def window_to_frame_end(quiet_end):
    """One ONU with gap 100 and a PLOAM request behind a window from 100 to `quiet_end`."""
    bench = make_bench()
    bench.port(0, regs.GAPS01, 100)
    bench.onu(0, 0, ploam=1)
    bench.shadow(0, 0, fixed_entry(610, 0, 500))
    bench.commit(1)
    bench.port(0, regs.QUIET_FRAME, 1)
    bench.port(0, regs.QUIET_WINDOW, (quiet_end - 100) << 16 | 100)
    bench.port(0, regs.PORT_CTRL, 1)
    bench.sync(0)
    return bench


def test_room_for_gap_and_ploam_only_defers():
    # FRAME - start = 112 = gap + PLOAMU
    bench = window_to_frame_end(38768)
    assert bench.model.ports[0].counters["DEFERRED_BURSTS"] == 1
    state = bench.model.state_of(0, 0)
    assert (state.carry, state.last_grant) == (500, 0)
    assert bench.sync(0).records == []
    assert bench.sync(0).records == [Record(610, 100, 1012, 0, 1, 0)]


def test_one_unit_past_gap_and_ploam_is_placed():
    # FRAME - start = 113: the first T-CONT gets p = 1 with the PLOAMu
    bench = window_to_frame_end(38767)
    assert bench.model.ports[0].counters["DEFERRED_BURSTS"] == 0
    state = bench.model.state_of(0, 0)
    assert (state.carry, state.last_grant) == (499, 1)
    assert bench.sync(0).records == [Record(610, 38867, 13, 0, 1, 0)]


def test_several_tconts_trimmed():
    bench = make_bench()
    model = bench.model
    bench.port(0, regs.GAPS01, 200)
    bench.port(0, regs.GUARANTEE, 32 << 16 | 0xFFFF)
    bench.onu(0, 0)
    bench.onu(0, 1, ploam=1)
    bench.onu(0, 2, profile=1)
    bench.shadow(0, 0, fixed_entry(0x10, 0, 8000))
    bench.shadow(0, 1, fixed_entry(0x11, 1, 0, assured=15000))
    bench.shadow(0, 2, fixed_entry(0x12, 1, 0, assured=20000))
    bench.shadow(0, 3, fixed_entry(0x13, 1, 3000))
    bench.shadow(0, 4, fixed_entry(0x14, 1, 100))
    bench.shadow(0, 5, fixed_entry(0x15, 2, 50))
    bench.commit(1)
    assert bench.read(regs.COMMIT_SCALED) == 0
    bench.port(0, regs.PORT_CTRL, 1)

    def states():
        return [(model.state_of(0, index).carry, model.state_of(0, index).last_grant)
                for index in range(6)]

    def counter(name):
        return bench.read(regs.counter_register(0, name))

    # Frame 1: ONU 0 at 0, ONU 1 at 8200 trimmed, ONU 2 finds no room
    bench.sync(0)
    assert states() == [(0, 8000), (0, 15000), (4532, 15468), (3000, 0), (100, 0), (50, 0)]
    assert counter(regs.DEFERRED_BURSTS) == 1
    assert counter(regs.GRANTED_UNITS) == 38480
    assert counter(regs.CAPACITY_UNITS) == 38480

    # List 1 streams; frame 2 puts ONU 1 first at 0, so ONU 2 and ONU 0 are deferred
    listed = bench.sync(0)
    assert listed.frame == 1
    assert listed.records == [
        Record(0x10, 200, 8000),
        Record(0x11, 8400, 15012, 0, 1, 0),
        Record(0x12, 23412, 15468),
    ]
    assert states() == [(8000, 0), (0, 15000), (864, 23668), (6000, 0), (200, 0), (100, 0)]
    assert counter(regs.DEFERRED_BURSTS) == 3
    assert counter(regs.GRANTED_UNITS) == 38680

    # List 2 streams; frame 3 places ONU 2, ONU 0, then ONU 1 with T-CONT 2 trimmed to one record
    listed = bench.sync(0)
    assert listed.records == [
        Record(0x11, 200, 15012, 0, 1, 0),
        Record(0x12, 15212, 16371),
        Record(0x12, 31583, 7297),
    ]
    assert states() == [(0, 16000), (0, 15000), (13546, 7318), (9000, 0), (300, 0), (0, 150)]
    assert counter(regs.DEFERRED_BURSTS) == 3
    assert counter(regs.GRANTED_UNITS) == 38480
    listed = bench.sync(0)
    assert listed.records == [
        Record(0x15, 0, 150, 0, 0, 1),
        Record(0x10, 350, 16000),
        Record(0x11, 16550, 15012, 0, 1, 0),
        Record(0x12, 31562, 7318),
    ]
    assert listed.header().count == 4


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


def feed_one_allocation(bench, data, idle):
    """Map T-CONT 0 of port 0 to Alloc-ID 900 and close one DBA cycle on one allocation."""
    bench.onu(0, 0)
    bench.shadow(0, 0, fixed_entry(900, 0, 0, assured=100, maximum=1000))
    bench.write(regs.TBL_DATA[0], 900)
    assert bench.command(regs.TABLE_MAP, regs.OP_INSERT, 0, 0) == 0
    assert bench.command(regs.TABLE_MAP, regs.OP_INSERT, 0, 5) == 3
    bench.commit(1)
    bench.port(0, regs.PORT_CTRL, 1)
    bench.sync(0)
    model = bench.model
    # Send one allocation in frame 1 and one unmapped
    model.descriptor(0, bench.tick(), 900, data, burst_start=1)
    model.descriptor(0, bench.tick(), 900, idle, idle=1, burst_end=1)
    model.descriptor(0, bench.tick(), 901, 50, burst_start=1, burst_end=1)
    assert model.ports[0].counters["UNMAPPED"] == 1
    bench.sync(0)
    return model.state_of(0, 0)


def test_descriptors_feed_pi_update():
    # one allocation of 400 data and 200 idle units in frame 1, one unmapped
    # Plain case with the default gains Kp = Ki = 0.25: E = 100, D = 400,
    # e = (128 x 100 >> 12) + 3 - (100 - 400) = 306, P = 1024 x 306 >> 12 = 76, u = 176,
    # integral = 25600 + (1024 x 306 >> 4) = 25600 + 19584
    state = feed_one_allocation(make_bench(), 400, 200)
    assert (state.demand, state.integral, state.epoch_count, state.low) == (176, 45184, 0, 0)


@pytest.mark.parametrize("variant, demand, integral", [(0, 221, 56640), (1, 222, 56832)])
def test_pi_update_takes_the_variant_header(variant, demand, integral):
    # D = 579, e = 3 + H + 1 - (100 - 579): 485 for XGS-PON, 488 for GPON
    # P = 1024 x e >> 12: 121 and 122; integral = 25600 + (1024 x e >> 4): + 31040 and + 31232
    state = feed_one_allocation(make_bench(variant=variant), 579, 21)
    assert state.demand == demand and state.integral == integral


def test_setpoints_register_holds_the_idle_setpoint_alone():
    # Reset 0x0000_0080; bits 31:16 read 0 whatever is written, GAINS resets to 0x0400_0400
    bench = make_bench()
    setpoints = regs.port_register(1, regs.SETPOINTS)
    assert bench.read(setpoints) == 0x0000_0080
    assert bench.read(regs.port_register(1, regs.GAINS)) == 0x0400_0400
    bench.write(setpoints, 0xFFFF_FFFF)
    assert bench.read(setpoints) == 0x0000_FFFF
    bench.write(setpoints, 0x1234_5678, strobe=0b1100)
    assert bench.read(setpoints) == 0x0000_FFFF
    bench.write(setpoints, 0x1234_5678, strobe=0b0010)
    assert bench.read(setpoints) == 0x0000_56FF
    assert bench.model.ports[1].snapshot_cfg()["idle_setpoint"] == 0x56FF
    assert "saturation_setpoint" not in bench.model.ports[1].snapshot_cfg()
