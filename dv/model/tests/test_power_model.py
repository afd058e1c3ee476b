"""ONU doze and cyclic sleep against hand-worked cases."""

import pytest

from cqmodel import ModelAmbiguity, Params, Record, SlaEntry
from cqmodel import regs

from helpers import Bench

DOZE = regs.MODE_DOZE
SLEEP = regs.MODE_SLEEP
AWAKE = regs.MODE_AWAKE
IRQ_ONU_WAKE = 1 << 9


def make_bench(variant=0, stale_limit=0):
    bench = Bench(Params(variant, 2, 64, 16))
    bench.model.latency_min, bench.model.latency_max = 1, 5
    bench.port(0, regs.POLL, stale_limit << 24)
    return bench


def entry(alloc_id, onu, fixed=0, assured=0, maximum=0, probe=0, reporting=0, weight=0,
          nonassured=0):
    return SlaEntry(weight=weight, maximum=maximum, nonassured=nonassured, assured=assured,
                    fixed_size=fixed, reporting=reporting, onu=onu, alloc_id=alloc_id, active=1,
                    probe=probe)


def provision(bench, index, sla):
    assert bench.shadow(0, index, sla) == 0
    bench.write(regs.TBL_DATA[0], sla.alloc_id)
    assert bench.command(regs.TABLE_MAP, regs.OP_INSERT, 0, index) == 0


def mode(bench, onu, value, port=0):
    """Write an ONU's mode well clear of any computation."""
    bench.write(regs.TBL_DATA[0], value << 8)
    result = bench.command(regs.TABLE_ONU, regs.OP_MODE, port, onu)
    bench.tick(200)
    return result


def onu_word(bench, onu, port=0):
    assert bench.command(regs.TABLE_ONU, regs.OP_READ, port, onu) == 0
    return bench.read(regs.TBL_DATA[0])


def power(probe_size, doze_log2, sleep_log2):
    return probe_size | doze_log2 << 16 | sleep_log2 << 20


def answer(bench, alloc_id, data, idle=0):
    """One allocation of `data` data units and `idle` idle units."""
    model = bench.model
    model.descriptor(0, bench.tick(), alloc_id, data, burst_start=1, burst_end=not idle)
    if idle:
        model.descriptor(0, bench.tick(), alloc_id, idle, idle=1, burst_end=1)


def utilization(bench, offset):
    """A utilization register read after the last computation has surely finished."""
    bench.tick(10)
    return bench.read(regs.utilization_register(0, offset))


def test_registers_identification_and_table_four():
    bench = make_bench()
    model = bench.model
    assert bench.read(regs.ID) == 0x4351_0103
    assert bench.read(regs.port_register(0, regs.POWER)) == 0x0033_0008
    assert bench.read(regs.port_register(1, regs.WAKE)) == 0

    # A probe size of 0 is stored as 1; unused bits read as zero
    bench.port(0, regs.POWER, 0xFFFF_0000)
    assert bench.read(regs.port_register(0, regs.POWER)) == 0x0077_0001
    bench.write(regs.port_register(0, regs.POWER), 0x1234, strobe=0x3)
    assert bench.read(regs.port_register(0, regs.POWER)) == 0x0077_1234
    bench.port(0, regs.WAKE, 0xFFFF_FFFF)
    assert bench.read(regs.port_register(0, regs.WAKE)) == 0xFFFF
    assert model.axi_read(regs.port_register(0, 0x3C), bench.tick())[0] == 2
    assert utilization(bench, regs.PROBES) == 0 and utilization(bench, regs.WAKES) == 0
    assert bench.write(regs.utilization_register(0, regs.WAKES), 5) == 0
    assert model.axi_read(regs.utilization_register(0, 0x2C), bench.tick())[0] == 2
    bench.write(regs.IRQ_ENABLE, 0xFFFF_FFFF)
    assert bench.read(regs.IRQ_ENABLE) == 0x3FF

    # Operation 2 writes the mode alone and clears nothing else; 3 is refused
    bench.onu(0, 5, profile=2, ploam=1)
    assert mode(bench, 5, SLEEP) == 0
    assert onu_word(bench, 5) == 2 | 1 << 2 | SLEEP << 8
    assert mode(bench, 5, 3) == 6
    assert onu_word(bench, 5) == 2 | 1 << 2 | SLEEP << 8
    assert mode(bench, 16, DOZE) == 6
    bench.onu(0, 5, profile=1, ploam=0)
    assert onu_word(bench, 5) == 1 | SLEEP << 8

    # Operation 2 is never busy in a commit window, operation 1 is
    bench.write(regs.COMMIT, 1)
    assert mode(bench, 5, DOZE) == 0
    assert bench.onu(0, 5, profile=3) == 1
    bench.tick(bench.model.params.check_cycles)
    assert onu_word(bench, 5) == 1 | DOZE << 8

    # Busy during the init sweep
    fresh = Bench(Params(0, 2, 64, 16))
    fresh.model.init_done = False
    fresh.write(regs.TBL_DATA[0], DOZE << 8)
    assert fresh.command(regs.TABLE_ONU, regs.OP_MODE, 0, 1) == 1


def test_sla_and_state_entry_fields():
    sla = entry(0x77, 3, probe=1)
    assert sla.pack() >> 106 == 1 | 0 << 1
    assert SlaEntry.unpack(sla.pack()).probe == 1
    bench = make_bench()
    bench.port(0, regs.POWER, power(100, 0, 0))
    provision(bench, 0, entry(0x70, 0, fixed=1000, probe=1))
    bench.onu(0, 0)
    bench.commit(1)
    mode(bench, 0, DOZE)
    bench.port(0, regs.PORT_CTRL, 1)
    bench.sync(0)
    state = bench.model.state_of(0, 0)
    assert (state.lp_last, state.lp_prior, state.lp_cycle, state.awake_cycle, state.lp_edge) == \
        (1, 0, 1, 0, 0)
    assert state.pack() >> 229 == 0b00101


def test_probe_service_in_doze():
    bench = make_bench()
    model = bench.model
    bench.port(0, regs.POWER, power(100, 1, 3))
    bench.onu(0, 0)
    bench.onu(0, 1)
    provision(bench, 0, entry(0x70, 0, fixed=1000, probe=1, reporting=1))
    provision(bench, 1, entry(0x71, 0, assured=500, maximum=900, weight=10, nonassured=400))
    provision(bench, 2, entry(0x72, 1, fixed=2000))
    provision(bench, 3, entry(0x73, 3, fixed=300, probe=1))
    bench.commit(1)
    mode(bench, 0, DOZE)
    mode(bench, 3, SLEEP)
    bench.port(0, regs.PORT_CTRL, 1)

    # Frame 1: ONU 0 dozes with kd = 1, (1 + 0) mod 2 = 1, no probe; ONU 3 sleeps with ks = 3,
    # (1 + 3) mod 8 = 4, no probe. Only ONU 1 is granted, and the surplus goes to it alone.
    listed = bench.sync(0)
    assert listed.frame == 0 and listed.missed
    assert model.expected_list(0, 1).records == [Record(0x72, 0, 2000)]
    state = model.state_of(0, 0)
    assert (state.last_grant, state.carry, state.countdown) == (0, 0, 0)
    assert (model.state_of(0, 1).deficit_na, model.state_of(0, 1).unserved) == (0, 0)
    assert model.ports[0].last_computation.lowpower[0] == dict(probed=False, grant=0, allowance=0)

    # Frame 2: ONU 0 is probed, its burst carries the PLOAMu and the DBRu flag; the layout
    # starts at ONU 1
    bench.sync(0)
    assert model.expected_list(0, 2).records == [Record(0x72, 0, 2000),
                                                 Record(0x70, 2000, 112, 1, 1, 0)]
    state = model.state_of(0, 0)
    assert (state.last_grant, state.carry, state.countdown, state.lp_last, state.lp_prior) == \
        (100, 0, 0, 1, 1)

    # PROBES counts the probe when its list finishes before its sync
    assert utilization(bench, regs.PROBES) == 1
    bench.sync(0)
    assert utilization(bench, regs.PROBES) == 1

    # ONU 3 is probed in frame 5 with ks = 3, after ONU 1 from the layout start at ONU 4; its
    # fixed services are skipped, not owed
    bench.sync(0)
    bench.sync(0)
    assert model.expected_list(0, 5).records == [Record(0x72, 0, 2000),
                                                 Record(0x73, 2000, 112, 0, 1, 0)]
    assert model.state_of(0, 3).carry == 0


def test_probe_records_from_the_reserve():
    bench = make_bench()
    model = bench.model
    bench.port(0, regs.POWER, power(100, 0, 0))
    bench.port(0, regs.GUARANTEE, 38880 | 512 << 16)
    bench.onu(0, 0)
    bench.onu(0, 1)
    provision(bench, 0, entry(0x70, 0, probe=1))
    provision(bench, 1, entry(0x71, 1, fixed=2000))
    bench.commit(1)
    mode(bench, 0, SLEEP)
    bench.port(0, regs.PORT_CTRL, 1)
    bench.sync(0)

    # The awake fixed grant finds no record in the step 9 budget and waits in the carry
    assert model.expected_list(0, 1).records == [Record(0x70, 0, 112, 0, 1, 0)]
    assert model.state_of(0, 1).carry == 2000
    assert model.ports[0].start_pointer == 1


def test_probe_larger_than_the_grant_cap_keeps_no_carry():
    bench = make_bench()
    model = bench.model
    bench.port(0, regs.POWER, power(0xFFFF, 0, 0))
    bench.onu(0, 0)
    provision(bench, 0, entry(0x70, 0, probe=1))
    bench.commit(1)
    mode(bench, 0, DOZE)
    bench.port(0, regs.PORT_CTRL, 1)
    bench.sync(0)

    # g = min(65535, 38880 - 0 - 12) in three records, the carry untouched and nothing dropped
    records = model.expected_list(0, 1).records
    assert [record.size for record in records] == [16371 + 12, 16371, 38868 - 2 * 16371]
    assert model.state_of(0, 0).carry == 0
    assert model.ports[0].counters["GUARANTEE_DROPS"] == 0


def wake_bench(threshold=10, kd=0):
    bench = make_bench()
    bench.port(0, regs.POWER, power(100, kd, 0))
    bench.port(0, regs.WAKE, threshold)
    bench.write(regs.IRQ_ENABLE, IRQ_ONU_WAKE)
    bench.onu(0, 0)
    provision(bench, 0, entry(0x70, 0, fixed=1000, probe=1))
    bench.commit(1)
    mode(bench, 0, DOZE)
    bench.port(0, regs.PORT_CTRL, 1)
    return bench


def test_list_that_misses_its_sync_adds_no_probe():
    bench = make_bench()
    model = bench.model
    bench.port(0, regs.POWER, power(100, 0, 0))
    bench.onu(0, 0)
    provision(bench, 0, entry(0x70, 0, probe=1))
    bench.commit(1)
    mode(bench, 0, DOZE)
    bench.port(0, regs.PORT_CTRL, 1)
    model.latency_min, model.latency_max = 20, 30
    bench.sync(0)
    bench.sync(0)
    assert utilization(bench, regs.PROBES) == 0
    assert model.ports[0].counters["MISSES"] == 1


def test_wake_rule_one_waits_for_a_wholly_low_power_bank():
    bench = wake_bench()
    model = bench.model
    bench.sync(0)
    answer(bench, 0x70, 50, 50)
    bench.sync(0)

    # The bank read by frame 2 may hold allocations of awake lists: no wake, the PI holds
    assert utilization(bench, regs.WAKES) == 0
    state = model.state_of(0, 0)
    assert (state.lp_edge, state.lp_cycle, state.awake_cycle) == (1, 1, 0)
    answer(bench, 0x70, 50, 50)
    bench.sync(0)

    # Frame 3 wakes the ONU, which frame 4 serves in full
    assert utilization(bench, regs.WAKES) == 1
    assert bench.read(regs.IRQ_STATUS) & IRQ_ONU_WAKE
    assert model.irq_line() == 1
    assert onu_word(bench, 0) == DOZE << 8 | 1 << 12
    assert model.expected_list(0, 3).records == [Record(0x70, 0, 112, 0, 1, 0)]
    bench.sync(0)
    assert model.expected_list(0, 4).records == [Record(0x70, 0, 1000)]

    # A mode write clears the flag, and the ONU dozes again from the next computation
    mode(bench, 0, DOZE)
    assert onu_word(bench, 0) == DOZE << 8
    bench.sync(0)
    assert model.expected_list(0, 5).records == [Record(0x70, 0, 112, 0, 1, 0)]


def test_data_at_the_threshold_does_not_wake():
    bench = wake_bench(threshold=50)
    for _ in range(4):
        bench.sync(0)
        answer(bench, 0x70, 50, 50)
    assert utilization(bench, regs.WAKES) == 0
    assert bench.model.expected_list(0, 4).records == [Record(0x70, 0, 112, 0, 1, 0)]


def test_wake_rule_two_by_a_report_of_a_low_power_allocation():
    bench = make_bench(stale_limit=4)
    model = bench.model
    bench.port(0, regs.POWER, power(100, 0, 0))
    bench.onu(0, 0)
    provision(bench, 0, entry(0x70, 0, probe=1, reporting=1, maximum=1000))
    bench.commit(1)
    mode(bench, 0, DOZE)
    bench.port(0, regs.PORT_CTRL, 1)
    bench.sync(0)

    # A report after one low-power computation only: lp_prior is clear, no wake
    bench.tick(20)
    model.dbru(0, bench.tick(), 0x70, 300)
    bench.tick(20)
    bench.sync(0)
    assert utilization(bench, regs.WAKES) == 0
    state = model.state_of(0, 0)
    assert (state.remaining, state.demand, state.last_grant) == (200, 300, 100)

    # A report of occupancy 0 never wakes; one above 0 after two low-power computations does
    bench.tick(20)
    model.dbru(0, bench.tick(), 0x70, 0)
    bench.tick(20)
    bench.sync(0)
    assert utilization(bench, regs.WAKES) == 0
    bench.tick(20)
    model.dbru(0, bench.tick(), 0x70, 5)
    bench.tick(20)
    bench.sync(0)
    assert utilization(bench, regs.WAKES) == 1
    assert model.state_of(0, 0).remaining == 0
    bench.sync(0)
    assert model.ports[0].last_computation.lowpower == {}


def test_estimator_holds_through_low_power():
    bench = make_bench()
    model = bench.model
    bench.port(0, regs.POWER, power(100, 0, 0))
    bench.port(0, regs.GAINS, 0x1000_1000)
    bench.onu(0, 0)
    provision(bench, 0, entry(0x70, 0, assured=200, maximum=3000))
    bench.commit(1)
    bench.port(0, regs.PORT_CTRL, 1)
    for _ in range(3):
        bench.sync(0)
        answer(bench, 0x70, 200, 0)
    mode(bench, 0, SLEEP)

    # The first low-power computation still updates from the awake observation
    bench.sync(0)
    answer(bench, 0x70, 0, 100)
    # Three fully used readings, the second of which started a probe at hi
    held = model.state_of(0, 0)
    assert (held.demand, held.probe, held.epoch_count, held.lp_cycle) == (3000, 1, 3, 1)
    # The low-power hold keeps the probing T-CONT at its maximum and keeps its epoch
    for _ in range(6):
        bench.sync(0)
        answer(bench, 0x70, 0, 100)
        state = model.state_of(0, 0)
        assert (state.demand, state.integral, state.epoch_mean, state.epoch_count, state.probe) \
            == (3000, held.integral, held.epoch_mean, held.epoch_count, held.probe)
    assert model.expected_list(0, model.ports[0].frame_counter).records == []

    # Awake again: the first opening still holds (lp_cycle), the next one too (lp_edge)
    mode(bench, 0, AWAKE)
    bench.sync(0)
    state = model.state_of(0, 0)
    assert (state.demand, state.lp_last, state.lp_cycle, state.lp_edge) == (3000, 0, 0, 1)
    answer(bench, 0x70, 0, 100)
    bench.sync(0)
    assert model.state_of(0, 0).demand == 3000
    answer(bench, 0x70, 0, 500)
    bench.sync(0)
    state = model.state_of(0, 0)
    # The epoch closes: mean 150 needs no rise, n = 4 = K + 2, so the PI, clamped at lo = 200,
    # and the probe raises caution
    assert (state.probe, state.epoch_count, state.caution, state.demand) == (0, 0, 1, 200)


def test_mode_write_meeting_a_computation_start():
    bench = make_bench()
    model = bench.model
    bench.port(0, regs.POWER, power(100, 0, 0))
    bench.onu(0, 0)
    provision(bench, 0, entry(0x70, 0, fixed=1000, probe=1))
    bench.commit(1)
    bench.port(0, regs.PORT_CTRL, 1)
    bench.write(regs.TBL_DATA[0], DOZE << 8)
    bench.command(regs.TABLE_ONU, regs.OP_MODE, 0, 0)
    with pytest.raises(ModelAmbiguity):
        bench.sync(0)

    for choice, grant in (("old", Record(0x70, 0, 1000)), ("new", Record(0x70, 0, 112, 0, 1, 0))):
        bench = make_bench()
        model = bench.model
        bench.port(0, regs.POWER, power(100, 0, 0))
        bench.onu(0, 0)
        provision(bench, 0, entry(0x70, 0, fixed=1000, probe=1))
        bench.commit(1)
        bench.port(0, regs.PORT_CTRL, 1)
        bench.write(regs.TBL_DATA[0], DOZE << 8)
        model.mode_order = {"start": choice}
        bench.command(regs.TABLE_ONU, regs.OP_MODE, 0, 0)
        bench.sync(0)
        assert model.expected_list(0, 1).records == [grant]


@pytest.mark.parametrize("choice,flag,wakes", [("before", 1, 1), ("same", 0, 0), ("after", 0, 1)])
def test_mode_write_meeting_a_wake(choice, flag, wakes):
    bench = wake_bench()
    model = bench.model
    model.latency_max = 300
    bench.sync(0)
    bench.tick(400)
    answer(bench, 0x70, 50, 50)
    bench.sync(0)
    bench.tick(400)
    answer(bench, 0x70, 50, 50)
    bench.sync(0)
    assert model.ports[0].power.counters["WAKES"] == 1

    # A mode write inside the window of the pass that woke the ONU
    bench.write(regs.TBL_DATA[0], DOZE << 8)
    with pytest.raises(ModelAmbiguity):
        model.clone().axi_write(regs.TBL_CMD, regs.table_command(4, 2, 0, 0), 0xF, bench.cycle)
    branch = model.clone()
    branch.mode_order = {"wake": choice}
    branch.axi_write(regs.TBL_CMD, regs.table_command(4, 2, 0, 0), 0xF, bench.tick())
    assert branch.onu_mode(0, 0) == (DOZE, flag)
    assert branch.ports[0].power.counters["WAKES"] == wakes
    assert bool(branch.irq_status & IRQ_ONU_WAKE) == bool(wakes)


def test_sleeping_forecast_waits_in_the_backlog():
    bench = make_bench()
    model = bench.model
    bench.port(0, regs.POWER, power(100, 0, 0))
    bench.port(0, regs.FORECAST, 1)
    bench.onu(0, 0)
    provision(bench, 0, SlaEntry(maximum=400, assured=100, onu=0, alloc_id=0x70, active=1,
                                 channel_valid=1, channel=2))
    bench.commit(1)
    bench.port(0, regs.PORT_CTRL, 1)
    bench.sync(0)
    mode(bench, 0, SLEEP)

    # Bytes for frames 3 and 4: 1000 bytes are 250 words, above hi = 400 with the backlog
    model.forecast(0, 2, 3, 1000, bench.tick())
    model.forecast(0, 2, 4, 800, bench.tick())
    bench.tick(200)
    bench.sync(0)
    bench.sync(0)
    state = model.state_of(0, 0)
    assert (state.backlog, state.fc_last, state.carry) == (250, 1, 0)
    assert model.expected_list(0, 3).records == []
    bench.sync(0)
    # U + B = 200 + 250, N = 400, 50 dropped
    assert model.state_of(0, 0).backlog == 400
    assert utilization(bench, regs.FC_DROPPED_UNITS) == 50
    assert model.expected_list(0, 4).records == []


def test_dozing_forecast_frame_is_served_and_wakes():
    bench = make_bench()
    model = bench.model
    bench.port(0, regs.POWER, power(100, 0, 0))
    bench.port(0, regs.FORECAST, 1)
    bench.port(0, regs.WAKE, 300)
    bench.onu(0, 0)
    provision(bench, 0, SlaEntry(maximum=400, assured=100, onu=0, alloc_id=0x70, active=1,
                                 channel_valid=1, channel=2, weight=10, nonassured=400))
    provision(bench, 1, entry(0x71, 0, probe=1))
    bench.commit(1)
    bench.port(0, regs.PORT_CTRL, 1)
    bench.sync(0)
    mode(bench, 0, DOZE)
    model.forecast(0, 2, 3, 1000, bench.tick())
    model.forecast(0, 2, 4, 1204, bench.tick())
    bench.tick(200)
    bench.sync(0)
    bench.sync(0)

    # Frame 3: the forecast T-CONT takes its need of 250 as if awake (As 100 and 150 of
    # surplus), the probe its 100, in one burst with the PLOAMu of the probe frame
    assert model.expected_list(0, 3).records == [Record(0x70, 0, 262, 0, 1, 0),
                                                 Record(0x71, 262, 100)]
    assert model.ports[0].last_computation.lowpower == {
        1: dict(probed=True, grant=100, allowance=100)}
    assert utilization(bench, regs.WAKES) == 0

    # Frame 4: U = 301 is above Wt = 300 and wakes the ONU
    bench.sync(0)
    assert utilization(bench, regs.WAKES) == 1
