"""Surplus, poll and guarantee drops through whole computations, against hand-worked lists."""

from cqmodel import Params, Record, SlaEntry, StateEntry
from cqmodel import regs

from helpers import Bench, fixed_entry

# Kp = 1.0 and Ki = 0.25 with an idle setpoint of 1.0: one allocation of D data units and one
# idle unit, with no epoch open, takes the plain PI with e = E + 3 - (E - D) = D + 3 and lifts
# demand from E = lo to lo + D + 3
FAST_GAINS = 0x0400_1000
FAST_SETPOINTS = 0x0000_1000
FRAME = 38880


def make_bench(tconts=64, onus=16):
    bench = Bench(Params(0, 2, tconts, onus))
    bench.model.latency_min, bench.model.latency_max = 1, 5
    bench.port(0, regs.GAINS, FAST_GAINS)
    bench.port(0, regs.SETPOINTS, FAST_SETPOINTS)
    return bench


def entry(alloc_id, onu, weight=0, maximum=0, nonassured=0, assured=0, fixed=0):
    return SlaEntry(weight=weight, maximum=maximum, nonassured=nonassured, assured=assured,
                    fixed_size=fixed, onu=onu, alloc_id=alloc_id, active=1)


def provision(bench, index, sla):
    assert bench.shadow(0, index, sla) == 0
    bench.write(regs.TBL_DATA[0], sla.alloc_id)
    assert bench.command(regs.TABLE_MAP, regs.OP_INSERT, 0, index) == 0


def pump(bench, alloc_id, units):
    """One allocation of `units` data units and one idle unit, seen by the next DBA cycle."""
    bench.model.descriptor(0, bench.tick(), alloc_id, units, burst_start=1)
    bench.model.descriptor(0, bench.tick(), alloc_id, 1, idle=1, burst_end=1)


def quiet(bench, start, length):
    """Arm a quiet window for the request the next sync queues."""
    bench.port(0, regs.QUIET_FRAME, bench.model.ports[0].frame_counter + 1)
    bench.port(0, regs.QUIET_WINDOW, length << 16 | start)


def fixed_and_best_effort_bench():
    """A fixed T-CONT on ONU 0 and a backlogged best-effort one on ONU 1, past two syncs."""
    bench = make_bench()
    bench.port(0, regs.GAPS01, 100)
    bench.onu(0, 0)
    bench.onu(0, 1)
    provision(bench, 0, entry(0x20, 0, fixed=1000))
    provision(bench, 1, entry(0x21, 1, weight=1, maximum=3000))
    bench.commit(1)
    bench.port(0, regs.PORT_CTRL, 1)
    bench.sync(0)
    pump(bench, 0x21, 3000)
    bench.sync(0)
    return bench


def test_first_round_takes_and_charges_a_new_onu():
    bench = fixed_and_best_effort_bench()

    # demand = min(0 + 3000 + 3, 3000): need 3000, all best-effort
    # C = 38880 - 100 - 1000 = 37780, BE1 alone: want 3000, charge 100 for ONU 1
    model = bench.model
    state = model.state_of(0, 1)
    assert (state.demand, state.last_grant, state.deficit_be, state.unserved) == (3000, 3000, 0, 0)
    assert state.cycle_granted == 3000
    assert bench.read(regs.counter_register(0, regs.GRANTED_UNITS)) == 4000
    assert bench.read(regs.counter_register(0, regs.CAPACITY_UNITS)) == FRAME - 200

    # ONU 1 comes first in the second layout
    assert bench.sync(0).records == [Record(0x21, 100, 3000), Record(0x20, 3200, 1000)]
    assert model.ports[0].surplus_pointers == [0, 0]


def test_first_round_charges_lower_the_next_quantum():
    bench = fixed_and_best_effort_bench()
    bench.read(regs.counter_register(0, regs.GRANTED_UNITS))

    # BE1 pays the charge 100 of ONU 1; NA1 does not run, so its charges are 0
    model = bench.model
    port = model.ports[0]
    assert port.last_computation.rounds[2].charged == 100
    assert port.surplus_charges == [0, 100]

    # The next BE1 has C = 38880 - 100 - 1000 = 37780 and W = 1: q = (37780 - 100) x 256
    bench.sync(0)
    bench.read(regs.counter_register(0, regs.GRANTED_UNITS))
    rounds = port.last_computation.rounds
    assert [outcome.ran for outcome in rounds] == [False, False, True, False]
    assert rounds[2].quantum == (37780 - 100) * 256
    assert port.surplus_charges == [0, 100]


def test_refusal_unserved_growth_and_pointer():
    bench = make_bench()
    model = bench.model
    bench.port(0, regs.GAPS01, 500 << 16)
    bench.onu(0, 1, profile=1)
    provision(bench, 3, entry(0x33, 1, weight=1, maximum=30000))
    bench.commit(1)
    bench.port(0, regs.PORT_CTRL, 1)
    quiet(bench, 0, 38500)
    bench.sync(0)
    pump(bench, 0x33, 30000)

    def after(window):
        if window is not None:
            quiet(bench, 0, window)
        listed = bench.sync(0)
        return listed, model.state_of(0, 3)

    # List 2: need 30000, C = 380 does not exceed the charge 500: refused, q = 97280 kept
    _, state = after(38500)
    assert (state.demand, state.deficit_be, state.unserved, state.last_grant) == (30000, 97280, 30000, 0)
    assert model.ports[0].surplus_pointers == [0, 3]

    # List 3: the window covers the frame, C = 0, no round runs; unserved grows to 60000
    _, state = after(FRAME)
    assert (state.deficit_be, state.unserved) == (97280, 60000)

    # List 4: refused again, unserved bounded at 65535
    _, state = after(38500)
    assert (state.deficit_be, state.unserved) == (194560, 65535)

    # List 5 without a window: need 65535, c = 194560 + 38880 x 256, want 39640 in three records,
    # given 38880 - 500 = 38380, deficit 10147840 - 38380 x 256
    listed, state = after(None)
    assert (state.last_grant, state.unserved, state.deficit_be) == (38380, 0, 322560)
    assert model.ports[0].surplus_pointers == [0, 3]
    assert model.ports[0].start_pointer == 0

    # Weight 0 from the next cycle: not hungry, so the deficit clears and nothing is granted
    assert bench.shadow(0, 3, entry(0x33, 1, weight=0, maximum=30000)) == 0
    bench.commit(1)
    listed, state = after(None)
    assert listed.frame == 5
    assert listed.records == [Record(0x33, 500, 16371, 0, 0, 1), Record(0x33, 16871, 16371, 0, 0, 1),
                              Record(0x33, 33242, 5638, 0, 0, 1)]
    assert (state.demand, state.deficit_be, state.unserved, state.last_grant) == (30000, 0, 0, 0)


def test_poll_grants_and_countdown():
    bench = make_bench()
    model = bench.model
    bench.onu(0, 0)
    bench.onu(0, 1)
    bench.onu(0, 2)
    provision(bench, 0, entry(0x40, 0))
    provision(bench, 1, entry(0x41, 1, assured=300))
    provision(bench, 2, entry(0x42, 2, assured=150))
    bench.commit(1)
    bench.port(0, regs.POLL, 3 << 16 | 200)
    bench.port(0, regs.PORT_CTRL, 1)

    def countdowns():
        return [model.state_of(0, index).poll_countdown for index in range(3)]

    def grants():
        return [model.state_of(0, index).last_grant for index in range(3)]

    # Demands 0, 300 and 150 against Ps = 200, Pi = 3
    bench.sync(0)
    assert (grants(), countdowns()) == ([200, 300, 200], [2, 0, 2])
    bench.sync(0)
    assert (grants(), countdowns()) == ([0, 300, 150], [1, 0, 1])
    bench.sync(0)
    assert (grants(), countdowns()) == ([0, 300, 150], [0, 0, 0])
    listed = bench.sync(0)
    assert (grants(), countdowns()) == ([200, 300, 200], [2, 0, 2])
    # List 3 lays out ONU 2 first
    assert listed.records == [Record(0x42, 0, 150), Record(0x41, 150, 300)]

    # Poll size 0 turns polling off and clears the countdown
    bench.port(0, regs.POLL, 3 << 16)
    bench.sync(0)
    assert (grants(), countdowns()) == ([0, 300, 150], [0, 0, 0])

    # Interval 0 turns it off too; turned on again, a poll is due at once
    bench.port(0, regs.POLL, 200)
    bench.sync(0)
    assert (grants(), countdowns()) == ([0, 300, 150], [0, 0, 0])
    bench.port(0, regs.POLL, 2 << 16 | 200)
    bench.sync(0)
    assert (grants(), countdowns()) == ([200, 300, 200], [1, 0, 1])


def test_trimmed_burst_returns_surplus_then_carries():
    bench = make_bench()
    model = bench.model
    bench.port(0, regs.GAPS01, 100)
    bench.onu(0, 0)
    provision(bench, 0, entry(0x50, 0, weight=1, maximum=60000, nonassured=3000, assured=5000))
    bench.commit(1)
    bench.port(0, regs.PORT_CTRL, 1)
    bench.sync(0)
    pump(bench, 0x50, 55000)
    quiet(bench, 34000, 1000)
    bench.sync(0)

    # demand = min(5000 + 55000 + 3, 60000), g = 5000, need = 60000 - 5000 = 55000: Lna 3000,
    # Lbe 52000
    # C = 38880 - 1000 - 100 - 5000 = 32780: NA1 gives 3000, BE1 gives 29780 (two extra records)
    # The burst of 37880 moves behind the window to 35000 and keeps 3780 units:
    # 34000 short, 29780 back to the best-effort deficit, 3000 to the non-assured one, 1220 carried
    state = model.state_of(0, 0)
    assert (state.last_grant, state.carry, state.unserved, state.cycle_granted) == (3780, 1220, 0, 3780)
    assert (state.deficit_be, state.deficit_na) == (29780 * 256, 3000 * 256)
    assert bench.read(regs.counter_register(0, regs.GUARANTEE_DROPS)) == 0

    # Next list: g = 5000 + 1220, C = 32560; NA1 3000 (credit 768000 clears), BE1 wants
    # min((7623680 + 29560 x 256) >> 8, 52000, 49113 - 9220) = 39893 and gets 29560
    listed = bench.sync(0)
    assert listed.records == [Record(0x50, 35100, 3780)]
    state = model.state_of(0, 0)
    assert (state.last_grant, state.carry, state.deficit_na, state.deficit_be) == (38780, 0, 0, 7623680)
    assert model.ports[0].surplus_pointers == [0, 0]
    assert bench.sync(0).records == [Record(0x50, 100, 16371), Record(0x50, 16471, 16371),
                                     Record(0x50, 32842, 6038)]


def test_no_free_record_fills_the_held_one():
    bench = make_bench(tconts=1024)
    model = bench.model
    bench.port(0, regs.GUARANTEE, 0 << 16 | FRAME)
    for onu in range(16):
        bench.onu(0, onu)
    for index in range(510):
        assert bench.shadow(0, index, fixed_entry(0x400 + index, index % 16, 1)) == 0
    provision(bench, 600, entry(0x300, 0, weight=1, maximum=60000, fixed=1000))
    bench.commit(1)
    bench.port(0, regs.PORT_CTRL, 1)
    bench.sync(0)
    pump(bench, 0x300, 59000)
    bench.sync(0)

    # demand = min(1000 + 59000 + 3, 60000); 511 records taken, Fr = 1; C = 38880 - 510 - 1000 = 37370, need 59000
    # want 37370 needs two extra records, so it only fills its own: 16371 - 1000 = 15371
    state = model.state_of(0, 600)
    assert (state.last_grant, state.deficit_be) == (16371, (37370 - 15371) * 256)
    assert model.ports[0].surplus_pointers == [0, 600]
    assert model.ports[0].start_pointer == 0
    assert bench.read(regs.counter_register(0, regs.GRANTED_UNITS)) == 510 + 16371


def test_guarantee_drops_counted_with_interrupt():
    bench = make_bench()
    model = bench.model
    bench.onu(0, 0)
    bench.shadow(0, 0, fixed_entry(500, 0, 0, assured=65535))
    bench.port(0, regs.GUARANTEE, 32 << 16 | 0xFFFF)
    bench.commit(1)

    # The check charges the ONU its PLOAMu: scale = floor(65523 x 65536 / 65535) = 65523,
    # As = floor(65535 x 65523 / 65536) = 65522
    assert bench.read(regs.COMMIT_SCALED) == 1
    assert model.ports[0].pending_scale == 65523
    bench.write(regs.IRQ_ENABLE, 0x40)
    assert bench.read(regs.IRQ_ENABLE) == 0x40
    bench.port(0, regs.PORT_CTRL, 1)
    drops = regs.counter_register(0, regs.GUARANTEE_DROPS)

    # g = 38868 and carry 26654, nothing dropped
    bench.sync(0)
    assert (bench.read(drops), bench.read(regs.IRQ_STATUS) & 0x40, model.irq_line()) == (0, 0, 0)

    # T - g = 65522 + 26654 - 38868 = 53308, capped at 38880: 14428 dropped
    bench.sync(0)
    assert bench.read(drops) == 14428
    assert bench.read(regs.IRQ_STATUS) & 0x40 and model.irq_line() == 1
    bench.write(regs.IRQ_STATUS, 0x7F)
    assert bench.read(regs.IRQ_STATUS) == 0 and model.irq_line() == 0

    # T - g = 65522 + 38880 - 38868 = 65534: 26654 dropped
    bench.sync(0)
    assert bench.read(drops) == 14428 + 26654

    # A window over the whole frame defers the burst: 26654 in the estimate pass and
    # 38880 + 38868 - 38880 in the placement pass
    quiet(bench, 0, FRAME)
    bench.sync(0)
    assert model.ports[0].counters["DEFERRED_BURSTS"] == 1
    assert model.state_of(0, 0).carry == FRAME
    assert bench.read(drops) == 14428 + 26654 + 26654 + 38868
    assert bench.read(regs.IRQ_STATUS) == 0x40


def test_wide_table_data_and_counter_map():
    bench = make_bench()
    model = bench.model
    for word, address in enumerate(regs.TBL_DATA):
        bench.write(address, 0x1111_1111 * (word + 1))
    assert [bench.read(address) for address in regs.TBL_DATA] == [
        0x1111_1111 * (word + 1) for word in range(8)]
    assert model.axi_read(regs.counter_register(0, 0x3C), bench.tick())[0] == 2
    assert model.axi_write(regs.counter_register(0, 0x3C), 0, 0xF, bench.tick()) == 2
    assert model.axi_read(regs.counter_register(1, regs.GUARANTEE_DROPS), bench.tick())[:2] == (0, 0)

    # A state entry fills all eight words
    bench.port(0, regs.GAPS01, 100)
    bench.onu(0, 0)
    provision(bench, 0, entry(0x60, 0, weight=9, maximum=3000, fixed=1000))
    bench.commit(1)
    bench.port(0, regs.PORT_CTRL, 1)
    bench.port(0, regs.POLL, 5 << 16 | 2000)
    bench.sync(0)
    pump(bench, 0x60, 2000)
    bench.sync(0)
    assert bench.command(regs.TABLE_STATE, regs.OP_READ, 0, 0) == 0
    words = [model.axi_read(address, bench.tick()) for address in regs.TBL_DATA]
    assert all(mask == 0xFFFF_FFFF for _, _, mask in words)
    value = sum(word << (32 * number) for number, (_, word, _) in enumerate(words))
    state = StateEntry.unpack(value)

    # demand = min(1000 + 2000 + 3, 3000) is above the poll size, so no poll and countdown 0
    # need 2000 best-effort, C = 38880 - 100 - 1000 = 37780: 2000 more in its record
    assert (state.valid, state.demand, state.last_grant, state.poll_countdown) == (1, 3000, 3000, 0)
    assert (state.cycle_granted, state.unserved, state.remaining, state.deficit_be) == (3000, 0, 0, 0)
    assert state == model.state_of(0, 0)

    # Bit 131 is the valid bit of an entry read before its first computation
    assert bench.command(regs.TABLE_STATE, regs.OP_READ, 0, 5) == 0
    masks = [model.axi_read(address, bench.tick())[2] for address in regs.TBL_DATA]
    # The PI fields end the entry at bit 255, so no bit is known to be zero
    assert masks == [0, 0, 0, 0, 1 << 3, 0, 0, 0]
