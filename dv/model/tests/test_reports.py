"""DBRu intake and reported demand against hand-worked cases."""

import pytest

from cqmodel import ModelAmbiguity, Params, Record, SlaEntry
from cqmodel import regs

from helpers import Bench


def make_bench(variant=0, stale_limit=4):
    bench = Bench(Params(variant, 2, 64, 16))
    bench.model.latency_min, bench.model.latency_max = 1, 5
    bench.port(0, regs.POLL, stale_limit << 24)
    return bench


def entry(alloc_id, onu, weight=0, maximum=0, assured=0, fixed=0, reporting=1):
    return SlaEntry(weight=weight, maximum=maximum, assured=assured, fixed_size=fixed,
                    reporting=reporting, onu=onu, alloc_id=alloc_id, active=1)


def provision(bench, index, sla):
    assert bench.shadow(0, index, sla) == 0
    bench.write(regs.TBL_DATA[0], sla.alloc_id)
    assert bench.command(regs.TABLE_MAP, regs.OP_INSERT, 0, index) == 0


def report(bench, alloc_id, occupancy, crc_error=0):
    """One report well clear of any pass."""
    bench.tick(20)
    bench.model.dbru(0, bench.tick(), alloc_id, occupancy, crc_error)
    bench.tick(20)


def counter(bench, offset):
    return bench.read(regs.counter_register(0, offset))


def store(bench, index):
    port = bench.model.ports[0]
    entries = bench.model.report_store(port)
    return entries.latest_sequence(index), [write["occupancy"] for write in entries.writes
                                            if write["index"] == index]


def test_intake_counts_and_stores():
    bench = make_bench()
    provision(bench, 5, entry(0x55, 0))
    report(bench, 0x55, 100, crc_error=1)
    assert counter(bench, regs.CRC_ERRORS) == 1
    assert store(bench, 5) == (0, [])

    # An unknown alloc-ID counts once per report
    report(bench, 0x56, 100)
    report(bench, 0x56, 100)
    assert counter(bench, regs.UNMAPPED) == 2
    report(bench, 0x55, 700)
    report(bench, 0x55, 800)
    assert store(bench, 5) == (2, [700, 800])

    # The sequence wraps at 16
    for number in range(14):
        report(bench, 0x55, number)
    assert store(bench, 5)[0] == 0
    assert counter(bench, regs.CRC_ERRORS) == 1


def test_gpon_occupancy_in_bytes():
    bench = make_bench(variant=1)
    provision(bench, 1, entry(0x11, 0))
    report(bench, 0x11, 1000)
    # 1000 blocks of 48 bytes, then a figure past 2^24 - 1 bytes saturates
    report(bench, 0x11, 400000)
    assert store(bench, 1) == (2, [48000, 16777215])


def test_reports_before_init_are_ignored():
    bench = Bench(Params(0, 2, 64, 16))
    bench.model.reset()
    bench.model.dbru(0, bench.tick(), 0x10, 5, crc_error=1)
    bench.model.dbru(0, bench.tick(), 0x10, 5)
    bench.model.finish_init()
    assert counter(bench, regs.CRC_ERRORS) == 0
    assert counter(bench, regs.UNMAPPED) == 0


def test_fresh_report_drives_demand_and_integral():
    bench = make_bench()
    bench.onu(0, 0)
    provision(bench, 0, entry(0x40, 0, assured=100, maximum=3000))
    report(bench, 0x40, 50)
    bench.commit(1)
    bench.port(0, regs.PORT_CTRL, 1)

    # First pass initializes: the earlier report's sequence is adopted and never used
    bench.sync(0)
    state = bench.model.state_of(0, 0)
    assert (state.dbru_seq, state.dbru_age, state.remaining, state.demand) == (1, 15, 0, 100)

    # A new report of 5000: demand = clamp(5000, 100, 3000), integral follows, age 0
    report(bench, 0x40, 5000)
    bench.sync(0)
    state = bench.model.state_of(0, 0)
    assert (state.dbru_seq, state.dbru_age) == (2, 0)
    assert (state.demand, state.integral) == (3000, 3000 << 8)

    # The assured grant of 100 is placed, so 4900 remain
    assert state.last_grant == 100
    assert state.remaining == 4900


def test_non_reporting_tcont_follows_entry_without_using_it():
    bench = make_bench()
    bench.onu(0, 0)
    provision(bench, 0, entry(0x41, 0, assured=100, maximum=3000, reporting=0))
    bench.commit(1)
    bench.port(0, regs.PORT_CTRL, 1)
    bench.sync(0)
    report(bench, 0x41, 2000)
    bench.sync(0)
    state = bench.model.state_of(0, 0)
    # Sequence, age and remaining follow; the demand stays the PI figure lo = 100
    assert (state.dbru_seq, state.dbru_age, state.demand, state.integral) == (1, 0, 100, 100 << 8)
    assert state.remaining == 2000 - 100


def test_staleness_falls_back_from_reported_figure():
    bench = make_bench(stale_limit=2)
    bench.onu(0, 0)
    provision(bench, 0, entry(0x42, 0, assured=10, maximum=4000))
    bench.commit(1)
    bench.port(0, regs.PORT_CTRL, 1)
    bench.sync(0)
    report(bench, 0x42, 1500)
    bench.sync(0)
    state = bench.model.state_of(0, 0)
    assert (state.dbru_age, state.demand, state.remaining) == (0, 1500, 1490)

    # One-frame cycles: age 1 is fresh, demand = remaining 1480 after the next grant of 10
    bench.sync(0)
    state = bench.model.state_of(0, 0)
    assert (state.dbru_age, state.demand, state.integral) == (1, 1490, 1490 << 8)

    # Age 2 reaches the limit: no observation (G = 0) holds the PI at the last reported figure
    bench.sync(0)
    state = bench.model.state_of(0, 0)
    assert (state.dbru_age, state.demand, state.integral) == (2, 1490, 1490 << 8)
    assert state.remaining == 1470


def test_limit_zero_turns_reports_off():
    bench = make_bench(stale_limit=0)
    bench.onu(0, 0)
    provision(bench, 0, entry(0x43, 0, assured=10, maximum=4000))
    bench.commit(1)
    bench.port(0, regs.PORT_CTRL, 1)
    bench.sync(0)
    report(bench, 0x43, 1500)
    bench.sync(0)
    state = bench.model.state_of(0, 0)
    assert (state.dbru_seq, state.dbru_age, state.demand) == (1, 0, 10)


def test_one_report_granted_once_over_eight_frame_cycle():
    bench = make_bench()
    bench.onu(0, 0)
    bench.onu(0, 1)
    provision(bench, 0, entry(0x44, 0, weight=1, maximum=5000))
    provision(bench, 1, entry(0x45, 1, weight=1, maximum=5000, reporting=0))
    bench.commit(1)
    bench.port(0, regs.PORT_CTRL, 1)
    bench.sync(0)

    # Eight-frame cycles from frame 8 on; the report lands ahead of the pass of frame 8
    bench.port(0, regs.PORT_CTRL, 1 | 3 << 4)
    while bench.model.ports[0].frame_counter < 7:
        bench.sync(0)
    report(bench, 0x44, 2000)
    listed = {}
    while bench.model.ports[0].frame_counter < 16:
        frame_list = bench.sync(0)
        listed[frame_list.frame] = frame_list

    # Frame 8 grants the report whole in the best-effort round (C = 38880, W = 1); the other
    # T-CONT has lo = 0 and no observation, so it asks for nothing
    assert listed[8].records == [Record(0x44, 0, 2000, 1, 0, 0)]
    grants = [sum(record.size for record in listed[frame].records) for frame in range(8, 16)]
    assert grants == [2000, 0, 0, 0, 0, 0, 0, 0]
    # The pass of frame 16 opens the next cycle without a new report: age 1, still fresh
    state = bench.model.state_of(0, 0)
    assert (state.dbru_age, state.remaining, state.demand) == (1, 0, 0)


def test_report_meeting_a_pass_needs_an_order():
    bench = make_bench()
    bench.onu(0, 0)
    provision(bench, 0, entry(0x46, 0, assured=10, maximum=4000))
    bench.commit(1)
    bench.port(0, regs.PORT_CTRL, 1)
    bench.sync(0)
    model = bench.model
    passes = model.report_store(model.ports[0]).passes
    sync = bench.tick(10)
    model.sync(0, sync)
    with pytest.raises(ModelAmbiguity):
        model.dbru(0, sync + 2, 0x46, 900)

    # Placed after the pass, the report is new in the next one
    model.dbru(0, sync + 2, 0x46, 900, order="after", after_pass=passes)
    state = model.state_of(0, 0)
    assert (state.dbru_seq, state.dbru_age, state.remaining) == (0, 15, 0)
    bench.tick(20)
    bench.sync(0)
    state = model.state_of(0, 0)
    assert (state.dbru_seq, state.dbru_age, state.demand) == (1, 0, 900)


def test_report_ordered_after_a_pass_not_yet_run():
    bench = make_bench()
    bench.onu(0, 0)
    provision(bench, 0, entry(0x47, 0, assured=10, maximum=4000))
    bench.commit(1)
    bench.port(0, regs.PORT_CTRL, 1)
    bench.sync(0)
    model = bench.model
    passes = model.report_store(model.ports[0]).passes

    # Two clock cycles ahead of the sync, ordered after the pass that sync starts
    sync = bench.tick(30)
    model.dbru(0, sync - 2, 0x47, 700, order="after", after_pass=passes)
    model.sync(0, sync)
    state = model.state_of(0, 0)
    assert (state.dbru_seq, state.dbru_age, state.demand) == (0, 15, 10)
    bench.tick(20)
    bench.sync(0)
    state = model.state_of(0, 0)
    assert (state.dbru_seq, state.dbru_age, state.demand) == (1, 0, 700)


def answer(bench, alloc_id, data, idle):
    """One allocation of `data` data units and `idle` idle units."""
    model = bench.model
    model.descriptor(0, bench.tick(), alloc_id, data, burst_start=1, burst_end=not idle)
    if idle:
        model.descriptor(0, bench.tick(), alloc_id, idle, idle=1, burst_end=1)


def pi_fields(bench, index):
    state = bench.model.state_of(0, index)
    return (state.epoch_mean, state.epoch_count, state.low, state.probe, state.caution,
            state.fresh, state.demand, state.integral)


def test_fresh_report_clears_the_epoch():
    # T-CONT 0 never reports; T-CONT k reports once, in the step that leaves T-CONT 0 with an
    # open epoch (1), a probe (2), fresh set (3), a low run (4) and caution raised (5).
    # Fields: epoch_mean, epoch_count, low, probe, caution, fresh, demand, integral
    bench = make_bench(stale_limit=1)
    bench.port(0, regs.GAINS, 0x0100_0100)
    ids = (0x43, 0x44, 0x45, 0x46, 0x47, 0x48)
    for index, alloc_id in enumerate(ids):
        bench.onu(0, index)
        provision(bench, index, entry(alloc_id, index, assured=100, maximum=3000,
                                      reporting=int(index > 0)))
    bench.commit(1)
    bench.port(0, regs.PORT_CTRL, 1)
    bench.sync(0)
    assert pi_fields(bench, 0) == (0, 0, 0, 0, 0, 0, 100, 100 << 8)

    def step(data, idle, reporter=0, occupancy=0):
        for alloc_id in ids:
            answer(bench, alloc_id, data, idle)
        report(bench, ids[reporter], occupancy)
        bench.sync(0)

    # Fully used, D = 100: the epoch opens, K = 2 not reached; the report clears it
    step(100, 0, 1, 700)
    assert pi_fields(bench, 0) == (100, 1, 0, 0, 0, 0, 100, 100 << 8)
    assert pi_fields(bench, 1) == (0, 0, 0, 0, 0, 0, 700, 700 << 8)

    # The second fully used reading probes at hi; the report ends the probe. Stale, T-CONT 1
    # opens an epoch from its reported figure
    step(100, 0, 2, 600)
    assert pi_fields(bench, 0) == (100, 2, 0, 1, 0, 0, 3000, 100 << 8)
    assert pi_fields(bench, 2) == (0, 0, 0, 0, 0, 0, 600, 600 << 8)
    assert pi_fields(bench, 1) == (100, 1, 0, 0, 0, 0, 700, 700 << 8)
    step(100, 0)
    step(100, 0)
    assert pi_fields(bench, 0) == (100, 4, 0, 1, 0, 0, 3000, 100 << 8)

    # D = 50 ends the epoch at n = 5 > K + 2: mean 100 + (-50 x 13107 >> 16) = 90,
    # T(90) = 90 + 2 + 3 clamped to lo = 100, fresh set; the report clears fresh
    step(50, 50, 3, 500)
    assert pi_fields(bench, 0) == (0, 0, 0, 0, 0, 1, 100, 100 << 8)
    assert pi_fields(bench, 3) == (0, 0, 0, 0, 0, 0, 500, 500 << 8)

    # D = 50 is low against E = 100: e = 3 + 3 - 50 = -44, P = -3, u = 97 below lo with
    # e < 0, so the integral holds; the report clears the low run
    step(50, 50, 4, 400)
    assert pi_fields(bench, 0) == (50, 1, 1, 0, 0, 1, 100, 100 << 8)
    assert pi_fields(bench, 4) == (0, 0, 0, 0, 0, 0, 400, 400 << 8)

    # Fully used after the low run: a new epoch, and with fresh K = 2 again
    step(100, 0)
    assert pi_fields(bench, 0) == (100, 1, 0, 0, 0, 1, 100, 100 << 8)
    step(100, 0)
    assert pi_fields(bench, 0) == (100, 2, 0, 1, 0, 1, 3000, 100 << 8)

    # D = 50 ends the probe at n = 3: r = 100 - 17 = 83, e = 3 + 3 - 17 = -11, Kpn = 768,
    # P = -3, u = 97 below lo, so the integral holds; caution rises and fresh clears. The
    # report keeps caution
    step(50, 50, 5, 300)
    assert pi_fields(bench, 0) == (0, 0, 0, 0, 1, 0, 100, 100 << 8)
    assert pi_fields(bench, 5) == (0, 0, 0, 0, 1, 0, 300, 300 << 8)
