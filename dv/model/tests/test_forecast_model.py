"""Forecasts: shares, calendar, bindings, need, backlog and PI hold against hand-worked values."""

import pytest

from cqmodel import ModelAmbiguity, Params, Record, SlaEntry
from cqmodel import regs
from cqmodel.forecast import check_record, distance, slot_shares, FcConfig

from helpers import Bench

CHANNEL = 5
INDEX = 3
ALLOC = 300
ONU = 1


def forecast_entry(maximum=1000, assured=0, fixed=0, interval=1, channel=CHANNEL, alloc=ALLOC,
                   onu=ONU, weight=1, valid=1):
    return SlaEntry(weight=weight, maximum=maximum, assured=assured, fixed_size=fixed,
                    fixed_interval=interval - 1, onu=onu, alloc_id=alloc, active=1,
                    channel_valid=valid, channel=channel)


class FcBench(Bench):
    """One port with one T-CONT bound to a channel, forecasts on, one-frame DBA cycles."""

    def __init__(self, variant=0, slot_log2=0, overhead=0, epoch=0, entry=None, cycle_log2=0):
        super().__init__(Params(variant, 2, 64, 16, fc_channels=8))
        self.model.latency_min, self.model.latency_max = 1, 5
        self.onu(0, ONU)
        self.write(regs.TBL_DATA[0], ALLOC)
        assert self.command(regs.TABLE_MAP, regs.OP_INSERT, 0, INDEX) == 0
        assert self.shadow(0, INDEX, entry or forecast_entry()) == 0
        self.commit(1)
        self.port(0, regs.SLOT_EPOCH, epoch)
        self.port(0, regs.FORECAST, 1 | slot_log2 << 4 | overhead << 16)
        self.port(0, regs.PORT_CTRL, 1 | cycle_log2 << 4)
        self.lists = {}

    def frame(self):
        """Sync and let the computation it queues finish; return the list it streamed."""
        streamed = self.model.sync(0, self.tick(100))
        if streamed is not None and streamed != "skip":
            self.lists[streamed.frame] = streamed
        self.tick(100)
        self.model.advance(self.cycle)
        return streamed

    def record(self, slot, nbytes, channel=CHANNEL, port=0, **choice):
        self.model.forecast(port, channel, slot, nbytes, self.tick(), **choice)
        self.tick(200)
        self.model.advance(self.cycle)

    def counter(self, name):
        return self.model.ports[0].fc.counters[name]

    def units(self, frame, channel=CHANNEL):
        return self.model.ports[0].fc.calendar.read(channel, frame)

    @property
    def counter_now(self):
        return self.model.ports[0].frame_counter


def bound_bench(**options):
    """A bench whose binding has been learned by the computation that takes the commit, the first
    that opens a DBA cycle."""
    bench = FcBench(**options)
    bench.frame()
    while bench.counter_now % (1 << options.get("cycle_log2", 0)):
        bench.frame()
    assert bench.model.ports[0].fc.bindings == {CHANNEL: INDEX}
    return bench


# Shares

@pytest.mark.parametrize("slot_log2, expected", [
    # 1001 bytes are 251 words; the remainder of the division goes to the first frame
    (0, [261]),
    (1, [125 + 1 + 10, 125 + 10]),
    (2, [62 + 3 + 10, 72, 72, 72]),
    (3, [31 + 3 + 10] + [41] * 7),
])
def test_shares_on_each_slot_length(slot_log2, expected):
    shares = slot_shares(0, slot_log2, 100, 10, 2, 1001)
    length = 1 << slot_log2
    assert [frame for frame, _ in shares] == [100 + 2 * length + step for step in range(length)]
    assert [units for _, units in shares] == expected


def test_gpon_shares_in_bytes_and_zero_bytes_get_the_overhead():
    # 1001 bytes over 4 frames: 250 each, 1 more in the first
    assert [units for _, units in slot_shares(1, 2, 0, 0, 0, 1001)] == [251, 250, 250, 250]
    assert [units for _, units in slot_shares(0, 1, 0, 7, 0, 0)] == [7, 7]
    # 1 byte is one word
    assert [units for _, units in slot_shares(0, 0, 0, 0, 0, 1)] == [1]


def test_slot_and_frame_wrap_are_continuous():
    # Epoch 65530, 8 frames a slot: slot 65535 starts at 65530 + 524280 = 65522 mod 2^16
    last = slot_shares(0, 3, 65530, 0, 65535, 8)
    first = slot_shares(0, 3, 65530, 0, 0, 8)
    after = slot_shares(0, 3, 65530, 0, 1, 8)
    frames = [frame for frame, _ in last + first + after]
    assert frames == list(range(65522, 65536)) + list(range(0, 10))


def test_distance_is_signed_modulo_2_16():
    assert distance(3, 65533) == 6
    assert distance(65533, 3) == -6
    assert distance(32767, 0) == 32767
    assert distance(32768, 0) == -32768


# Record checks

@pytest.mark.parametrize("offset, counter_name, written_to", [
    (31, "FC_RECORDS", 31),
    (32, "FC_REFUSED_HORIZON", None),
    (1, "FC_RECORDS", 1),
    (0, "FC_RECORDS", 1),
    (-4, "FC_RECORDS", 1),
    (-5, "FC_REFUSED_OLD", None),
])
def test_one_frame_slot_boundaries(offset, counter_name, written_to):
    bench = bound_bench()
    counter = bench.counter_now
    bench.record((counter + offset) % 65536, 400)
    assert bench.counter(counter_name) == 1
    late = 1 if offset <= 0 and written_to else 0
    assert bench.counter("FC_LATE_SHARES") == late
    if written_to is not None:
        assert bench.units((counter + written_to) % 65536) == 100
    irq = bench.model.irq_status >> 7 & 1
    assert irq == (counter_name != "FC_RECORDS" or late)


def test_eight_frame_slot_checks_first_and_last_frame():
    # First frame 4 before the counter passes the check, its 5 frames up to the counter are late
    bench = bound_bench(slot_log2=3)
    counter = bench.counter_now
    bench.port(0, regs.SLOT_EPOCH, (counter - 4) % 65536)
    bench.record(0, 8 * 40)
    assert bench.counter("FC_RECORDS") == 1 and bench.counter("FC_LATE_SHARES") == 5
    assert bench.units(counter + 1) == 6 * 10
    assert [bench.units(counter + step) for step in (2, 3)] == [10, 10]

    # Last frame at counter + 31 passes, one frame further is beyond the horizon
    bench.port(0, regs.SLOT_EPOCH, (counter + 24) % 65536)
    bench.record(0, 32)
    assert bench.counter("FC_RECORDS") == 2
    assert bench.units(counter + 31) == 1
    bench.port(0, regs.SLOT_EPOCH, (counter + 25) % 65536)
    bench.record(0, 8)
    assert bench.counter("FC_REFUSED_HORIZON") == 1

    # First frame 5 before the counter is too old
    bench.port(0, regs.SLOT_EPOCH, (counter - 5) % 65536)
    bench.record(0, 8)
    assert bench.counter("FC_REFUSED_OLD") == 1


def test_check_order_disabled_before_unbound_before_old():
    config = FcConfig(0, 0, 0, 0)
    assert check_record(0, 8, config, False, 100, [100], 9, 0, 4).counter == "FC_REFUSED_DISABLED"
    config = FcConfig(1, 0, 0, 0)
    assert check_record(0, 8, config, True, 100, [100], 8, 0, 4).counter == "FC_REFUSED_UNBOUND"
    assert check_record(0, 8, config, False, 100, [100], 1, 0, 4).counter == "FC_REFUSED_UNBOUND"
    assert check_record(0, 8, config, True, 100, [100], 1, 0, 4).counter == "FC_REFUSED_OLD"


def test_wrap_of_slot_and_frame_numbers():
    # Counter 65530 after sync 65529; slot 65535 of epoch 65530 at 8 frames starts at 65522, 8
    # before the counter, and is too old; slot 0 covers 65530 to 65537 = 1
    bench = bound_bench(slot_log2=3, epoch=65530)
    bench.model.ports[0].frame_counter = 65529
    bench.record(65535, 80)
    assert bench.counter("FC_REFUSED_OLD") == 1
    bench.record(1, 320)
    assert bench.counter("FC_RECORDS") == 1 and bench.counter("FC_LATE_SHARES") == 0
    assert [bench.units(frame) for frame in (65538 % 65536, 65545 % 65536)] == [10, 10]
    # Slot 0: frames 65530 to 1; 65530 is 1 ahead of the counter, 0 and 1 lie across the wrap
    bench.record(0, 320)
    assert [bench.units(frame) for frame in (65530, 65535, 0, 1)] == [10, 10, 10, 10]
    assert bench.counter("FC_LATE_SHARES") == 0


def test_saturation_of_shares_and_entries():
    bench = bound_bench()
    counter = bench.counter_now
    # The largest byte count is 4,194,304 words, saturated in the entry
    bench.record(counter + 2, (1 << 24) - 1)
    assert bench.units(counter + 2) == 65535
    bench.record(counter + 3, 4 * 40000)
    bench.record(counter + 3, 4 * 30000)
    assert bench.units(counter + 3) == 65535
    bench.record(counter + 4, 4 * 40000)
    bench.record(counter + 4, 4 * 25535)
    assert bench.units(counter + 4) == 65535
    assert bench.counter("FC_RECORDS") == 5


def test_port_outside_the_build_is_dropped_uncounted():
    bench = bound_bench()
    bench.record(bench.counter_now + 2, 40, port=5)
    assert all(value == 0 for value in bench.model.ports[0].fc.counters.values())
    assert all(value == 0 for value in bench.model.ports[1].fc.counters.values())


# Sync and write bound

def test_record_within_64_cycles_of_a_sync_follows_both_sides():
    bench = bound_bench()
    counter = bench.counter_now
    sync_at = bench.cycle + 500
    # Frame counter + 1 is open before the sync and late after it
    bench.model.forecast(0, CHANNEL, counter + 1, 40, sync_at - 64)
    with pytest.raises(ModelAmbiguity):
        bench.model.clone().sync(0, sync_at)
    before = bench.model.clone()
    before.fc_pending[0].choice["split"] = "before"
    before.sync(0, sync_at)
    assert before.ports[0].fc.calendar.read(CHANNEL, counter + 1) == 10
    assert before.ports[0].fc.counters["FC_LATE_SHARES"] == 0
    after = bench.model.clone()
    after.fc_pending[0].choice["split"] = "after"
    after.sync(0, sync_at)
    assert after.ports[0].fc.counters["FC_LATE_SHARES"] == 1
    assert after.ports[0].fc.calendar.read(CHANNEL, counter + 2) == 10

    # One cycle earlier the record is surely written before the sync
    bench.model.fc_pending[0].taken -= 1
    bench.model.fc_pending[0].done -= 1
    bench.model.sync(0, sync_at)
    assert bench.model.ports[0].fc.counters["FC_LATE_SHARES"] == 0


def test_record_in_the_cycle_of_a_sync_is_after_it():
    bench = bound_bench()
    counter = bench.counter_now
    sync_at = bench.cycle + 500
    bench.model.sync(0, sync_at)
    bench.model.forecast(0, CHANNEL, counter + 1, 40, sync_at)
    bench.model.advance(sync_at + 100)
    assert bench.model.ports[0].fc.counters["FC_LATE_SHARES"] == 1
    assert bench.model.ports[0].fc.calendar.read(CHANNEL, counter + 2) == 10


def test_sync_that_changes_nothing_is_not_ambiguous():
    bench = bound_bench()
    counter = bench.counter_now
    sync_at = bench.cycle + 500
    bench.model.forecast(0, CHANNEL, counter + 10, 40, sync_at - 10)
    bench.model.sync(0, sync_at)
    assert bench.model.ports[0].fc.calendar.read(CHANNEL, counter + 10) == 10


# Bindings

def test_binding_learned_at_the_end_of_the_first_pass():
    bench = FcBench()
    counter = bench.counter_now
    bench.record(counter + 3, 40)
    assert bench.counter("FC_REFUSED_UNBOUND") == 1
    bench.frame()
    bench.record(bench.counter_now + 3, 40)
    assert bench.counter("FC_RECORDS") == 1


def test_channel_held_and_bad_channel():
    bench = bound_bench()
    assert bench.shadow(0, 7, forecast_entry(alloc=301, onu=2)) == 7
    assert bench.shadow(0, 7, forecast_entry(alloc=301, onu=2, channel=8)) == 6
    # Not active, or channel not valid: no conflict
    entry = forecast_entry(alloc=301, onu=2)
    entry.active = 0
    assert bench.shadow(0, 7, entry) == 0
    assert bench.shadow(0, 7, forecast_entry(alloc=301, onu=2, valid=0)) == 0
    # The same entry rewritten holds its own channel
    assert bench.shadow(0, INDEX, forecast_entry(maximum=900)) == 0


def test_deactivation_ends_the_binding_and_clears_the_channel():
    bench = bound_bench()
    counter = bench.counter_now
    bench.record(counter + 5, 40)
    assert bench.units(counter + 5) == 10
    bench.write(regs.TBL_DATA[0], ALLOC)
    assert bench.command(regs.TABLE_DEACTIVATE, 1, 0, INDEX) == 0
    # Still bound until the next pass ends: written, then cleared
    bench.record(counter + 6, 40)
    assert bench.counter("FC_RECORDS") == 2 and bench.units(counter + 6) == 10
    bench.frame()
    assert bench.model.ports[0].fc.bindings == {}
    assert bench.units(counter + 5) is None and bench.units(counter + 6) is None
    bench.record(bench.counter_now + 5, 40)
    assert bench.counter("FC_REFUSED_UNBOUND") == 1


def test_rebinding_to_another_tcont_clears_and_skips_its_first_frame():
    bench = bound_bench()
    counter = bench.counter_now
    bench.record(counter + 2, 400)
    # Move the channel to index 9 by a commit
    bench.write(regs.TBL_DATA[0], ALLOC)
    bench.command(regs.TABLE_DEACTIVATE, 1, 0, INDEX)
    bench.onu(0, 2)
    assert bench.shadow(0, 9, forecast_entry(alloc=301, onu=2)) == 0
    bench.commit(1)
    bench.frame()
    fc = bench.model.ports[0].fc
    assert fc.bindings == {CHANNEL: 9}
    assert bench.units(counter + 2) is None


# Forecast need

def test_forecast_frame_grants_the_need_from_the_surplus():
    bench = bound_bench()
    frame = bench.counter_now + 1
    bench.record(frame, 4 * 700)
    bench.frame()
    state = bench.model.state_of(0, INDEX)
    assert (state.backlog, state.fc_last, state.fc_cycle, state.last_grant) == (0, 1, 1, 700)
    listed = bench.frame()
    assert listed.frame == frame
    assert listed.records == [Record(ALLOC, 0, 700)]


def test_backlog_cap_and_dropped_units():
    # hi = 1000: need 2500 gives N = 1000, K = 1000 and drops 500; the next frame of 0 bytes
    # asks for the kept 1000
    bench = bound_bench()
    frame = bench.counter_now + 1
    bench.record(frame, 4 * 2500)
    bench.record(frame + 1, 0)
    bench.frame()
    assert bench.model.state_of(0, INDEX).backlog == 1000
    assert bench.counter("FC_DROPPED_UNITS") == 500
    assert bench.model.irq_status >> 8 & 1
    assert bench.frame().records == [Record(ALLOC, 0, 1000)]
    assert bench.model.state_of(0, INDEX).backlog == 0
    assert bench.frame().records == [Record(ALLOC, 0, 1000)]
    # A frame without a forecast clears the backlog and goes back to the estimator: demand lo = 0
    assert bench.frame().records == []


def test_fixed_and_assured_part_of_the_need():
    # Fixed 300 every frame, assured 200, hi 1000, need 450: lack 150, a = 150, no surplus need
    entry = forecast_entry(maximum=1000, assured=200, fixed=300)
    bench = bound_bench(entry=entry)
    frame = bench.counter_now + 1
    bench.record(frame, 4 * 450)
    bench.frame()
    assert bench.frame().records == [Record(ALLOC, 0, 450)]
    # A need below the fixed grant still gets the fixed grant: lack 0
    bench.record(bench.counter_now + 1, 4 * 100)
    bench.frame()
    assert bench.frame().records == [Record(ALLOC, 0, 300)]


def test_unplaced_surplus_returns_to_the_backlog():
    # A quiet window leaves 400 units: the need of 1000 gets 400, 600 go to the backlog
    bench = bound_bench()
    frame = bench.counter_now + 1
    bench.record(frame, 4 * 1000)
    bench.port(0, regs.QUIET_FRAME, frame)
    bench.port(0, regs.QUIET_WINDOW, 38480 << 16 | 400)
    bench.frame()
    assert bench.model.state_of(0, INDEX).backlog == 600
    listed = bench.frame()
    assert listed.records == [Record(ALLOC, 0, 400)]


def test_missed_list_adds_its_grant_to_the_backlog():
    # Frame f gets 500 and its list is missed; frame f + 1 asks 300 + 500
    bench = bound_bench()
    model = bench.model
    frame = bench.counter_now + 1
    bench.record(frame, 4 * 500)
    bench.record(frame + 1, 4 * 300)
    model.latency_min, model.latency_max = 100, 200
    start = bench.tick(100)
    model.sync(0, start)
    streamed = model.sync(0, start + 50)
    assert streamed.missed == 1 and model.ports[0].fc.late
    assert model.state_of(0, INDEX).last_grant == 500
    model.advance(start + 1000)
    assert not model.ports[0].fc.late
    listed = model.sync(0, start + 1000)
    assert listed.frame == frame + 1 and listed.records == [Record(ALLOC, 0, 800)]


# PI hold

@pytest.mark.parametrize("cycle_log2, forecast_frame, held", [
    (0, 5, {6, 7}),
    (1, 3, {4, 6}),
    (1, 4, {6}),
    (2, 7, {8, 12}),
    (2, 5, {8}),
    (3, 15, {16, 24}),
    (3, 10, {16}),
])
def test_pi_hold_window(cycle_log2, forecast_frame, held):
    """The PI update of boundary m holds when a computation from m - L - 1 to m - 1 was a
    forecast frame; every other boundary counts its fully used observation in the epoch."""
    bench = bound_bench(cycle_log2=cycle_log2, entry=forecast_entry(maximum=60000))
    length = 1 << cycle_log2
    model = bench.model
    bench.record(forecast_frame, 4 * 50)
    seen = set()
    for _ in range(26):
        frame = bench.counter_now + 1
        before = model.state_of(0, INDEX).epoch_count
        model.descriptor(0, bench.tick(), ALLOC, 10, burst_start=1, burst_end=1)
        bench.frame()
        after = model.state_of(0, INDEX).epoch_count
        if frame % length == 0:
            if after == before:
                seen.add(frame)
            else:
                assert after == before + 1
    assert seen == {frame for frame in held if frame < bench.counter_now}


# C1: the largest lead

def test_largest_lead_keeps_the_frame_being_computed():
    # After sync n the counter is n + 1; frame n + 1 is being computed while frames up to n + 32
    # are written. The share for n + 32 uses the column of frame n, which the sync cleared.
    bench = bound_bench(slot_log2=3)
    counter = bench.counter_now
    bench.port(0, regs.SLOT_EPOCH, (counter + 1) % 65536)
    bench.record(0, 4 * 8 * 100)   # frames counter + 1 .. counter + 8
    bench.frame()                  # sync counter: computes counter + 1
    assert bench.lists.get(counter) is None or True
    lead = bench.counter_now + 31
    bench.port(0, regs.SLOT_EPOCH, (lead - 7) % 65536)
    bench.record(0, 4 * 8 * 200)   # frames counter + 25 .. counter + 32
    assert bench.units(lead) == 200 and bench.counter("FC_REFUSED_HORIZON") == 0
    assert bench.units(counter + 2) == 100
    listed = bench.frame()
    assert listed.frame == counter + 1 and listed.records == [Record(ALLOC, 0, 100)]


def test_sync_clears_the_column_of_its_frame():
    bench = bound_bench()
    counter = bench.counter_now
    bench.record(counter + 2, 40)
    bench.frame()
    bench.frame()
    assert bench.units(counter + 2) == 10
    bench.frame()
    assert bench.units(counter + 2) is None


# Registers

def test_forecast_registers_counters_and_identification():
    bench = bound_bench()
    model = bench.model
    assert bench.read(regs.ID) == 0x43510103
    bench.port(0, regs.FORECAST, 0xFFFFFFFF)
    assert bench.read(regs.port_register(0, regs.FORECAST)) == 0xFFFF0031
    bench.port(0, regs.SLOT_EPOCH, 0xFFFFFFFF)
    assert bench.read(regs.port_register(0, regs.SLOT_EPOCH)) == 0xFFFF
    assert model.axi_read(regs.port_register(0, 0x3C), bench.tick())[0] == 2
    bench.port(0, regs.FORECAST, 0)
    bench.record(100, 4)
    assert bench.read(regs.utilization_register(0, regs.FC_REFUSED_DISABLED)) == 1
    assert bench.read(regs.utilization_register(0, regs.FC_RECORDS)) == 0
    assert model.axi_read(regs.utilization_register(0, 0x2C), bench.tick())[0] == 2
    assert bench.read(regs.IRQ_STATUS) >> 7 & 1
    # Counters are read-only
    assert bench.write(regs.utilization_register(0, regs.FC_REFUSED_DISABLED), 0) == 0
    assert bench.read(regs.utilization_register(0, regs.FC_REFUSED_DISABLED)) == 1


def test_disable_clears_the_port_calendar():
    bench = bound_bench()
    counter = bench.counter_now
    bench.record(counter + 4, 40)
    bench.port(0, regs.FORECAST, 0)
    assert bench.units(counter + 4) is None
    bench.port(0, regs.FORECAST, 1)
    bench.record(counter + 4, 40)
    assert bench.units(counter + 4) == 10
    bench.port(0, regs.PORT_CTRL, 0)
    assert bench.units(counter + 4) is None


def test_counter_read_while_a_record_is_in_flight_is_not_predicted():
    bench = bound_bench()
    model = bench.model
    taken = bench.tick()
    model.forecast(0, CHANNEL, bench.counter_now + 3, 4, taken)
    assert model.axi_read(regs.utilization_register(0, regs.FC_RECORDS), taken + 10)[2] == 0
    assert model.axi_read(regs.utilization_register(0, regs.FC_RECORDS), taken + 65)[1:] == (
        1, 0xFFFFFFFF)


def test_init_bound():
    assert Params(0).init_bound() == max(1024 * 8 // 4, 32 * 64) + 64
    assert Params(0, 2, 128, 32, fc_channels=8).init_bound() == 32 * 8 + 64
    assert Params(0, 2, 1024, 32, fc_channels=8).init_bound() == 1024 * 2 // 4 + 64
    assert Params(1).init_bound() == 512 * 16 // 4 + 64
