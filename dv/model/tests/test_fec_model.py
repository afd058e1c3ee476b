"""Burst profiles, FEC and the 25G/50G variant through whole computations."""

import sys
from collections import Counter
from pathlib import Path

from cqmodel import Params, Record, SlaEntry, StateEntry
from cqmodel import regs
from cqmodel.charges import OnuBurst
from cqmodel.surplus import BE, Claim, first_round, later_round

from helpers import Bench, fixed_entry

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "env"))
from cqenv.invariants import list_violations  # noqa: E402

# Kp = 1.0 with an idle setpoint of 1.0: D data units and one idle unit lift demand to lo + D + 3
FAST_GAINS = 0x0400_1000
FAST_SETPOINTS = 0x0000_1000
XGS_FRAME = 38880
SPLIT = 16371


def fec_length(data, block, parity):
    """L(x) = x + ceil(x / K) x P, written out for the expected values."""
    return data + (data + block - 1) // block * parity


def make_bench(variant=0):
    bench = Bench(Params(variant, 2, 64, 16))
    bench.model.latency_min, bench.model.latency_max = 1, 5
    return bench


def entry(alloc_id, onu, weight=0, maximum=0, nonassured=0, assured=0, fixed=0, reporting=0):
    return SlaEntry(weight=weight, maximum=maximum, nonassured=nonassured, assured=assured,
                    fixed_size=fixed, onu=onu, alloc_id=alloc_id, active=1, reporting=reporting)


def provision(bench, index, sla):
    assert bench.shadow(0, index, sla) == 0
    bench.write(regs.TBL_DATA[0], sla.alloc_id)
    assert bench.command(regs.TABLE_MAP, regs.OP_INSERT, 0, index) == 0


def profiles(*nibbles):
    """PROFILES value from (shift, fec) per profile, profile 0 first."""
    return sum((shift | fec << 2) << (4 * number) for number, (shift, fec) in enumerate(nibbles))


def outcome(bench, port=0):
    bit = 1 << port
    if bench.read(regs.COMMIT_REFUSED) & bit:
        return "refused", None
    scaled = bool(bench.read(regs.COMMIT_SCALED) & bit)
    return ("scaled" if scaled else "plain"), bench.model.ports[port].pending_scale


# Charges

def test_estimate_and_first_round_charge_fec_on_a_small_port():
    bench = make_bench()
    bench.port(0, regs.GAINS, FAST_GAINS)
    bench.port(0, regs.SETPOINTS, FAST_SETPOINTS)
    bench.port(0, regs.GAPS01, 100 << 16 | 100)
    bench.port(0, regs.PROFILES, profiles((0, 0), (0, 1)))
    bench.onu(0, 0, profile=0)
    bench.onu(0, 1, profile=1)
    provision(bench, 0, entry(0x20, 0, fixed=1000))
    provision(bench, 1, entry(0x21, 1, weight=1, maximum=3000))
    bench.commit(1)
    bench.port(0, regs.PORT_CTRL, 1)
    bench.sync(0)
    bench.model.descriptor(0, bench.tick(), 0x21, 3000, burst_start=1)
    bench.model.descriptor(0, bench.tick(), 0x21, 1, idle=1, burst_end=1)
    bench.sync(0)

    # Estimate: demand = min(3000 + 3, 3000); ONU 0 opens at 100 and its 1000 words cost 1000, C = 37780
    # BE1: W = 1 x (256 + 38), q = floor(37780 x 65536 / 294), want 3000
    # ONU 1 opens at 100, A = 37680 affords all 3000 at L(3000) = 3000 + 56 x 8 = 3448
    port = bench.model.ports[0]
    work = port.last_computation
    assert work.capacity == 37780
    assert work.rounds[2].quantum == 37780 * 65536 // 294
    assert fec_length(3000, 54, 8) == 3448
    assert work.capacity_left == 37680 - 3448
    assert port.surplus_charges == [0, 100]

    # ONU 1 comes first: its burst holds 3000 words and 448 of parity before ONU 0's gap
    assert bench.sync(0).records == [Record(0x21, 100, 3000, profile=1),
                                     Record(0x20, 100 + 3448 + 100, 1000)]
    assert bench.read(regs.counter_register(0, regs.GRANTED_UNITS)) == 4000
    assert bench.read(regs.counter_register(0, regs.CAPACITY_UNITS)) == XGS_FRAME - 200


def test_first_round_charges_follow_the_running_total():
    # ONU 5 has profile gap 10 with FEC and no PLOAM request; it does not hold records yet
    burst = OnuBurst(0, 1, 10, 0, 1, 0)
    a = Claim(0, 5, 1, 0, 0, (0, 500), (0, 0))
    b = Claim(1, 5, 1, 0, 0, (0, 3), (0, 0))
    for claim in (a, b):
        claim.factor = 294
    holding = set()
    outcome = first_round([a, b], BE, 200, 4, 588, holding, None, SPLIT, 0, {5: burst}.get,
                          factored=True)

    # q = floor(200 x 65536 / 588) = 22291: a wants 87, b wants 3
    # a: A = 200 - 10 = 190 affords 162, takes 87 at L(87) = 87 + 2 x 8 = 103, C = 87
    # b: d = 87, A = 87 reaches L = 190, FIT(190) - 87 = 75, takes 3 at L(90) - L(87) = 3
    assert outcome.quantum == 22291
    assert (a.given[BE], b.given[BE]) == (87, 3)
    assert outcome.capacity == 190 - fec_length(90, 54, 8) == 84
    assert (burst.total, outcome.charged, outcome.free, holding) == (90, 10, 2, {5})


def test_codeword_edge_leaves_nothing_affordable():
    # ONU 6 holds records with d = 162 (L = 186): C = 4 reaches L = 190, FIT(190) = 162
    burst = OnuBurst(0, 1, 10, 0, 1, 0)
    burst.grow(162)
    c = Claim(2, 6, 1, 162, 1, (0, 400), (0, 0))
    d = Claim(3, 6, 1, 0, 0, (0, 3), (0, 0))
    for claim in (c, d):
        claim.factor = 294
    outcome = first_round([c, d], BE, 4, 4, 588, {6}, None, SPLIT, 0, {6: burst}.get,
                          factored=True)

    # q = floor(4 x 65536 / 588) = 445: both want 1; c fills its own record with the 0 it can
    # afford, d has a free record but AFFORD(4) = 0, so it is refused
    assert outcome.quantum == 445
    assert (c.given[BE], c.unmet[BE], c.deficit[BE]) == (0, True, 445)
    assert (d.given[BE], d.refused[BE], d.records, d.deficit[BE]) == (0, True, 0, 445)
    assert (outcome.capacity, outcome.free, outcome.first_unmet) == (4, 4, 2)
    assert (outcome.later_weight, outcome.later_factored) == (1, 294)

    # The later round gives c nothing either: floor(4 x 65536 / 294) = 891, 891 >> 8 = 3
    later = later_round([c], BE, 4, 4, 294, SPLIT, {6: burst}.get, factored=True)
    assert later.quantum == 891
    assert (c.given[BE], later.capacity, burst.total) == (0, 4, 162)


def test_first_round_shortfall_with_afford():
    # From d = 0 with gap 10: A = 200 - 10 = 190 affords FIT(190) = 162 of a want of 174
    burst = OnuBurst(0, 1, 10, 0, 1, 0)
    a = Claim(0, 5, 1, 0, 0, (0, 500), (0, 0))
    a.factor = 294
    outcome = first_round([a], BE, 200, 4, 294, set(), None, SPLIT, 0, {5: burst}.get,
                          factored=True)
    # q = floor(200 x 65536 / 294) = 44582
    quantum = 44582
    assert outcome.quantum == quantum
    assert quantum >> 8 == 174
    assert (a.given[BE], a.unmet[BE], a.deficit[BE]) == (162, True, quantum - 162 * 256)

    # It pays L(162) = 162 + 3 x 8 = 186 and leaves C = 4
    assert (outcome.capacity, outcome.free, outcome.first_unmet) == (4, 3, 0)
    assert outcome.later_factored == 294


# Burst layout and placement

def test_trimmed_fec_burst_defers_the_burst_after_it():
    bench = make_bench()
    bench.port(0, regs.PROFILES, profiles((0, 0), (0, 1)))
    bench.port(0, regs.GUARANTEE, 32 << 16 | 65535)
    bench.onu(0, 0, profile=1)
    bench.onu(0, 1, profile=0)
    for index, size in enumerate((16000, 16000, 6866, 500)):
        provision(bench, index, entry(0x40 + index, 0, fixed=size))
    provision(bench, 4, entry(0x44, 1, fixed=6))
    bench.commit(1)

    # ONU 0 carries 39366 = 729 x 54 words: OH_0 = 12 + 8 + ceil(39378 x 8 / 54) = 5854
    assert outcome(bench) == ("plain", 65536)
    bench.port(0, regs.PORT_CTRL, 1)
    bench.sync(0)
    model = bench.model
    carries = [model.state_of(0, index).carry for index in range(5)]
    assert bench.read(regs.counter_register(0, regs.DEFERRED_BURSTS)) == 1
    assert bench.read(regs.counter_register(0, regs.GRANTED_UNITS)) == 33858
    listed = bench.sync(0)

    # B = L(39366) = 45198 > 38880: Dl = FIT(38880) = 627 x 54 + max(6 - 8, 0) = 33858,
    # E = L(33858) = 38874, 6 words before the frame end
    assert fec_length(39366, 54, 8) == 45198
    assert fec_length(33858, 54, 8) == 38874

    # Records after 0, 16000 and 32000 words: 296 and 592 codewords of parity before them.
    # Index 3 gets nothing, and ONU 1 is deferred although its 6 words would fit before the
    # frame end, because the cursor is FRAME after a trimmed burst
    assert listed.records == [
        Record(0x40, 0, 16000, profile=1),
        Record(0x41, 16000 + 296 * 8, 16000, profile=1),
        Record(0x42, 32000 + 592 * 8, 33858 - 32000, profile=1),
    ]
    assert carries == [0, 0, 6866 - 1858, 500, 6]

    # The list checker finds it clean with the profiles and flags the same list without FEC
    gaps = [0, 0, 0, 0]
    onu_of = {0x40: 0, 0x41: 0, 0x42: 0, 0x43: 0, 0x44: 1}.get
    figures = [(0, 0, 0), (0, 0, 1), (0, 0, 0), (0, 0, 0)]
    assert list_violations(listed, model.params, gaps, onu_of, profiles=figures) == []
    assert list_violations(listed, model.params, gaps, onu_of)

    # Next frame ONU 1 leads with 6 + 6 words. ONU 0 wants 16000 + 16000 + (6866 + 5008) +
    # (500 + 500) = 44874 = 831 x 54 words, L = 51522 from 12, so Dl = FIT(38868) =
    # 626 x 54 + (56 - 8) = 33852
    assert fec_length(44874, 54, 8) == 51522
    assert bench.sync(0).records == [
        Record(0x44, 0, 12),
        Record(0x40, 12, 16000, profile=1),
        Record(0x41, 12 + 16000 + 296 * 8, 16000, profile=1),
        Record(0x42, 12 + 32000 + 592 * 8, 33852 - 32000, profile=1),
    ]

    # The list after it starts its layout at ONU 2, so ONU 0 is trimmed ahead of ONU 1 again
    assert bench.read(regs.counter_register(0, regs.DEFERRED_BURSTS)) == 2


def test_record_starts_across_codeword_boundaries():
    bench = make_bench(variant=2)
    bench.port(0, regs.GAPS01, 20 << 16 | 5)
    bench.port(0, regs.PROFILES, profiles((0, 0), (1, 1)))
    bench.onu(0, 0, profile=1, ploam=1)
    bench.onu(0, 1, profile=0)
    for index, size in enumerate((222, 300, 100)):
        provision(bench, index, entry(0x50 + index, 0, fixed=size))
    provision(bench, 3, entry(0x53, 1, fixed=50))
    bench.commit(1)
    bench.port(0, regs.PORT_CTRL, 1)
    bench.sync(0)
    listed = bench.sync(0)

    # s = 1: PLOAMu 6, K = 228, P = 42. The first record carries 222 + 6 = 228 quanta, one
    # whole codeword, so the second starts after its parity; the third after two codewords
    # D = 628, B = 20 + 628 + 3 x 42 = 774, then ONU 1's gap of 5
    assert listed.records == [
        Record(0x50, 20, 228, ploam=1, profile=1),
        Record(0x51, 20 + 228 + 42, 300, profile=1),
        Record(0x52, 20 + 528 + 2 * 42, 100, profile=1),
        Record(0x53, 774 + 5, 50),
    ]
    figures = [(5, 0, 0), (20, 1, 1), (0, 0, 0), (0, 0, 0)]
    onu_of = {0x50: 0, 0x51: 0, 0x52: 0, 0x53: 1}.get
    params = bench.model.params
    assert list_violations(listed, params, [5, 20, 0, 0], onu_of, profiles=figures) == []

    # A record one quantum early, or a burst placed into the one before, is caught
    moved = type(listed)(listed.frame, 0, list(listed.records))
    moved.records[2] = Record(0x52, 631, 100, profile=1)
    assert any("starts at 631" in problem for problem in
               list_violations(moved, bench.model.params, [5, 20, 0, 0], onu_of, profiles=figures))
    moved.records[2] = listed.records[2]
    moved.records[3] = Record(0x53, 778, 50)
    assert any("lacks its gap" in problem for problem in
               list_violations(moved, bench.model.params, [5, 20, 0, 0], onu_of, profiles=figures))


# Commit check and profile registers

def test_commit_check_with_onus_on_fec_and_plain_profiles():
    bench = make_bench()
    bench.port(0, regs.GAPS01, 200 << 16 | 100)
    bench.port(0, regs.GAPS23, 50)
    bench.port(0, regs.PROFILES, profiles((0, 0), (0, 1), (0, 1)))
    bench.onu(0, 1, profile=1)
    bench.onu(0, 2, profile=2)
    bench.shadow(0, 0, fixed_entry(0x10, 0, 5000))
    bench.shadow(0, 1, fixed_entry(0x11, 1, 10000, assured=2000))
    bench.shadow(0, 2, fixed_entry(0x12, 1, 0, assured=1000))
    bench.shadow(0, 3, fixed_entry(0x13, 2, 0, assured=4000))
    bench.shadow(0, 4, SlaEntry(weight=5, maximum=900, onu=3, alloc_id=0x14, active=1))

    # OH_0 = 100 + 12, OH_1 = 200 + 12 + 8 + ceil(13012 x 8 / 54) = 220 + 1928,
    # OH_2 = 50 + 12 + 8 + ceil(4012 x 8 / 54) = 70 + 595; OH = 2925
    assert (13012 * 8 + 53) // 54 == 1928 and (4012 * 8 + 53) // 54 == 595
    bench.commit(1)
    assert outcome(bench) == ("plain", 65536)
    for capacity, expected in ((20000, ("scaled", 2075 * 65536 // 7000)),
                               (17925, ("scaled", 0)), (17924, ("refused", None))):
        bench.port(0, regs.GUARANTEE, 32 << 16 | capacity)
        bench.commit(1)
        assert outcome(bench) == expected

    # With FEC off every ONU pays its gap and PLOAMu only: OH = 112 + 212 + 62 = 386
    bench.port(0, regs.PROFILES, 0)
    bench.port(0, regs.GUARANTEE, 32 << 16 | (15000 + 386))
    bench.commit(1)
    assert outcome(bench) == ("scaled", 0)
    bench.port(0, regs.GUARANTEE, 32 << 16 | (15000 + 385))
    bench.commit(1)
    assert outcome(bench) == ("refused", None)


def test_profile_writes_before_and_after_check_cycle_one():
    bench = make_bench()
    model = bench.model
    bench.port(0, regs.GAPS01, 100)
    bench.port(0, regs.GUARANTEE, 32 << 16 | 1312)
    bench.onu(0, 0, profile=0)
    provision(bench, 0, entry(0x60, 0, fixed=1000))

    # The write in cycle 0 of the check counts, the one in cycle 1 waits
    commit_cycle = bench.tick()
    model.axi_write(regs.COMMIT, 1, 0xF, commit_cycle)
    model.axi_write(regs.port_register(0, regs.GAPS01), 300, 0xF, commit_cycle)
    model.axi_write(regs.port_register(0, regs.GAPS01), 1000, 0xF, commit_cycle + 1)
    bench.tick(model.params.check_cycles + 2)

    # OH = 300 + 12 fits 1312 - 1000 exactly; 1000 + 12 would not
    assert outcome(bench) == ("plain", 65536)
    assert bench.read(regs.port_register(0, regs.GAPS01)) == 1000
    bench.port(0, regs.PORT_CTRL, 1)
    bench.sync(0)
    assert bench.sync(0).records == [Record(0x60, 300, 1000)]

    # The next commit takes gap 1000, and its first list shows it
    bench.port(0, regs.GUARANTEE, 32 << 16 | 2012)
    bench.commit(1)
    assert outcome(bench) == ("plain", 65536)
    assert bench.sync(0).records == [Record(0x60, 300, 1000)]
    assert bench.sync(0).records == [Record(0x60, 1000, 1000)]


def test_profile_registers_refusal_and_onu_table():
    bench = make_bench()
    model = bench.model

    # XGS-PON accepts shift 0 only: the write is refused whole and flagged
    bench.port(0, regs.PROFILES, profiles((0, 1), (0, 0), (0, 1)))
    assert bench.read(regs.port_register(0, regs.PROFILES)) == 0x404
    assert bench.port(1, regs.PROFILES, profiles((0, 0), (1, 1))) == 0
    assert bench.read(regs.port_register(1, regs.PROFILES)) == 0
    assert bench.read(regs.PROFILE_REFUSED) == 0b10
    bench.write(regs.PROFILE_REFUSED, 0b10)
    assert bench.read(regs.PROFILE_REFUSED) == 0
    assert bench.read(regs.port_register(0, regs.PROFILES)) == 0x404
    assert model.axi_read(regs.port_register(0, 0x3C), bench.tick())[0] == 2

    # Table 4 reads the shadow index, the PLOAM request and the active index
    bench.onu(0, 3, profile=2, ploam=1)
    assert bench.command(regs.TABLE_ONU, regs.OP_READ, 0, 3) == 0
    assert bench.read(regs.TBL_DATA[0]) == 2 | 1 << 2
    bench.shadow(0, 0, fixed_entry(0x70, 3, 100))
    bench.write(regs.COMMIT, 1)

    # Inside the commit window a write answers busy and writes nothing
    bench.write(regs.TBL_DATA[0], 1)
    assert bench.command(regs.TABLE_ONU, regs.OP_WRITE, 0, 3) == 1
    assert bench.command(regs.TABLE_ONU, regs.OP_READ, 0, 3) == 0
    assert bench.read(regs.TBL_DATA[0]) == 2 | 1 << 2
    bench.tick(model.params.check_cycles + 2)
    bench.port(0, regs.PORT_CTRL, 1)
    bench.sync(0)
    assert bench.command(regs.TABLE_ONU, regs.OP_READ, 0, 3) == 0
    assert bench.read(regs.TBL_DATA[0]) == 2 | 1 << 2 | 2 << 4

    # The 25G/50G variant takes shifts up to 2 and refuses 3
    bench = make_bench(variant=2)
    assert bench.read(regs.CONFIG0) == 2 | 2 << 8
    assert bench.read(regs.ID) == 0x4351_0103
    bench.port(0, regs.PROFILES, profiles((2, 1), (1, 0)))
    assert bench.read(regs.port_register(0, regs.PROFILES)) == 0x16
    bench.port(0, regs.PROFILES, profiles((3, 0)))
    assert bench.read(regs.port_register(0, regs.PROFILES)) == 0x16
    assert bench.read(regs.PROFILE_REFUSED) == 1


# 25G/50G conversions and rate changes

def stats_entry(bench, index):
    assert bench.command(6, 0, 0, index) == 0
    words = [bench.read(address) for address in regs.TBL_DATA]
    value = sum(word << (32 * number) for number, word in enumerate(words))
    mask = (1 << 48) - 1
    return value & mask, (value >> 64) & mask, (value >> 128) & mask


def test_observation_and_report_conversions():
    bench = make_bench(variant=2)
    model = bench.model
    bench.port(0, regs.PROFILES, profiles((0, 0), (1, 0), (2, 0)))
    bench.port(0, regs.POLL, 15 << 24)
    for onu in range(3):
        bench.onu(0, onu, profile=onu)
    for index in range(3):
        provision(bench, index, entry(0x80 + index, index, weight=1, maximum=10000, reporting=1))
    provision(bench, 3, entry(0x83, 0, maximum=100))
    bench.commit(1)
    bench.port(0, regs.PORT_CTRL, 1)
    bench.sync(0)

    # Words to quanta at the burst's profile: ceil(1001 / 4), ceil(1001 / 2) and 1001;
    # the second allocation of a burst keeps the burst's profile, idle counts apart
    for profile in range(3):
        model.descriptor(0, bench.tick(), 0x80 + profile, 1001, burst_start=1, profile=profile)
        model.descriptor(0, bench.tick(), 0x83, 7, idle=1, burst_end=1)

    # Reports of 1001 words each, read at the ONU's rate
    for index in range(3):
        model.dbru(0, bench.tick(), 0x80 + index, 1001)
    bench.tick(20)
    bench.sync(0)
    assert [stats_entry(bench, index)[1] for index in range(3)] == [251, 501, 1001]
    assert stats_entry(bench, 3)[2] == 2 + 4 + 7

    # A fresh report sets the demand, all of it best-effort, granted in one record each
    assert [model.state_of(0, index).demand for index in range(3)] == [251, 501, 1001]
    assert [model.state_of(0, index).remaining for index in range(3)] == [0, 0, 0]
    listed = bench.sync(0)
    assert sorted(record.size for record in listed.records) == [251, 501, 1001]
    assert all(record.dbru for record in listed.records)


def test_rate_change_rescale_and_two_pi_holds():
    bench = make_bench(variant=2)
    model = bench.model
    bench.port(0, regs.PROFILES, profiles((0, 0), (2, 0)))
    bench.port(0, regs.POLL, 15 << 24)
    bench.onu(0, 0, profile=0)
    provision(bench, 1, entry(0x91, 0, maximum=5000))
    provision(bench, 2, entry(0x92, 0, maximum=100))
    bench.commit(1)
    bench.port(0, regs.PORT_CTRL, 1)

    def state(index):
        assert bench.command(regs.TABLE_STATE, regs.OP_READ, 0, index) == 0
        words = [bench.read(address) for address in regs.TBL_DATA]
        return StateEntry.unpack(sum(word << (32 * number) for number, word in enumerate(words)))

    # Frame 1 initializes at s = 0; 3200 words then read as 800 quanta, and a report of
    # 2^24 - 1 words as ceil((2^24 - 1) / 4) = 2^22 quanta
    bench.sync(0)
    bench.tick(20)
    model.descriptor(0, bench.tick(), 0x91, 3200, burst_start=1, burst_end=1, profile=0)
    model.dbru(0, bench.tick(), 0x92, (1 << 24) - 1)
    bench.tick(20)
    bench.sync(0)

    # Full case: the 800 quanta open an epoch and lie above E + (E >> 2) + A = 3 at E = lo = 0,
    # so the T-CONT probes at hi with the integral held at 0
    first = state(1)
    assert (first.demand, first.integral, first.epoch_mean, first.epoch_count, first.probe,
            first.rate_shift) == (5000, 0, 800, 1, 1, 0)
    assert state(2).remaining == 1 << 22

    # ONU 0 moves to s = 2 with the next commit: x 4, and the PI update holds
    bench.onu(0, 0, profile=1)
    bench.commit(1)
    model.descriptor(0, bench.tick(), 0x91, 3200, burst_start=1, burst_end=1, profile=0)
    bench.sync(0)
    rescaled = state(1)
    assert (rescaled.demand, rescaled.integral, rescaled.epoch_mean,
            rescaled.epoch_count) == (5000, 0, 3200, 1)
    assert (rescaled.rate_shift, rescaled.rescale_hold) == (2, 1)
    assert state(2).remaining == (1 << 24) - 1

    # The next opening holds again and clears the hold
    model.descriptor(0, bench.tick(), 0x91, 800, burst_start=1, burst_end=1, profile=1)
    bench.sync(0)
    held = state(1)
    assert (held.demand, held.epoch_mean, held.epoch_count, held.rescale_hold) == (5000, 3200, 1, 0)

    # Then the loop runs: 800 words read as 800 quanta at s = 2 with 100 idle end the probe's
    # epoch. n = 2, r = 3200 + (-2400 x 32768 >> 16) = 2000; H = 2 at s = 2, T(r) = 2000 + 62 + 3
    # = 2065 lies above E + (E >> 2) = 0, so the probe snaps to 2065
    model.descriptor(0, bench.tick(), 0x91, 800, burst_start=1, profile=1)
    model.descriptor(0, bench.tick(), 0x91, 100, idle=1, burst_end=1)
    bench.sync(0)
    running = state(1)
    assert (running.demand, running.integral, running.epoch_mean, running.epoch_count,
            running.probe, running.fresh) == (2065, 2065 << 8, 0, 0, 0, 1)


def test_forecast_blocks_read_at_the_onu_rate():
    from test_forecast_model import ALLOC, bound_bench

    # 100 bytes are ceil(100 / 16) = 7 blocks, read as 7 quanta at s = 0
    bench = bound_bench(variant=2)
    frame = bench.counter_now + 1
    bench.record(frame, 100)
    assert bench.units(frame) == 7
    bench.frame()
    assert bench.frame().records == [Record(ALLOC, 0, 7)]

    # After a commit that moves profile 0 to s = 1, 1000 bytes are 63 blocks and 126 quanta
    bench.port(0, regs.PROFILES, profiles((1, 0)))
    bench.commit(1)
    frame = bench.counter_now + 1
    bench.record(frame, 1000)
    assert bench.units(frame) == 63
    bench.frame()
    assert bench.model.state_of(0, 3).rate_shift == 1
    assert bench.frame().records == [Record(ALLOC, 0, 126)]


def test_placed_grant_leaves_out_the_onu_ploamu():
    from cqmodel import Profile, placed_grant

    params = Params(2, 2, 64, 16)
    figures = [Profile(0, 0, 0), Profile(20, 1, 1), Profile(0, 2, 0), Profile(0, 0, 0)]
    assert placed_grant(params, Record(1, 20, 228, ploam=1, profile=1), figures) == 222
    assert placed_grant(params, Record(1, 20, 228, ploam=1, profile=2), figures) == 216
    assert placed_grant(params, Record(1, 20, 228, profile=1), figures) == 228
    assert placed_grant(Params(0, 2, 64, 16), Record(1, 0, 100, ploam=1)) == 88


# Reset values, register strobes, wrapped ONU fields and the grant cap

def test_onu_config_after_reset():
    bench = make_bench()
    model = bench.model

    # Shadow and active index 0 and no PLOAM request, all of it known
    assert bench.command(regs.TABLE_ONU, regs.OP_READ, 0, 5) == 0
    assert model.axi_read(regs.TBL_DATA[0], bench.tick()) == (0, 0, 0xFFFFFFFF)

    # An ONU never written sends its burst on profile 0 without the PLOAMu
    bench.port(0, regs.GAPS01, 40 << 16 | 30)
    provision(bench, 0, entry(0xA0, 5, fixed=100))
    bench.commit(1)
    bench.port(0, regs.PORT_CTRL, 1)
    bench.sync(0)
    assert bench.sync(0).records == [Record(0xA0, 30, 100)]
    assert bench.read(regs.counter_register(0, regs.CAPACITY_UNITS)) == XGS_FRAME - 30


def test_profiles_write_checked_after_its_strobes():
    bench = make_bench(variant=2)
    address = regs.port_register(0, regs.PROFILES)
    bench.write(address, 0x21)

    # Byte 1 would hold shift 3 for profile 2, but only byte 0 is written
    assert bench.write(address, 0x0300, strobe=0x1) == 0
    assert (bench.read(address), bench.read(regs.PROFILE_REFUSED)) == (0x00, 0)
    bench.write(address, 0x21)

    # Byte 0 would hold shift 3 for profile 0, but only byte 1 is written, as 0
    assert bench.write(address, 0x0033, strobe=0x2) == 0
    assert (bench.read(address), bench.read(regs.PROFILE_REFUSED)) == (0x21, 0)

    # Byte 1 written with shift 3 for profile 2 is refused, and with shift 2 and FEC it is taken
    assert bench.write(address, 0x0733, strobe=0x2) == 0
    assert (bench.read(address), bench.read(regs.PROFILE_REFUSED)) == (0x21, 1)
    bench.write(regs.PROFILE_REFUSED, 1)
    assert bench.write(address, 0x0600, strobe=0x2) == 0
    assert (bench.read(address), bench.read(regs.PROFILE_REFUSED)) == (0x621, 0)


def test_onu_field_wraps_in_the_burst_and_the_check():
    bench = make_bench()
    bench.port(0, regs.GAPS01, 50 << 16)
    bench.port(0, regs.PROFILES, profiles((0, 0), (0, 0)))
    bench.onu(0, 3, profile=1, ploam=1)

    # ONU fields 3 and 19 both name ONU 3 of 16: one guaranteed ONU with OH = 50 + 12
    provision(bench, 0, entry(0xB0, 3, fixed=100))
    provision(bench, 1, entry(0xB1, 19, fixed=200))
    bench.port(0, regs.GUARANTEE, 32 << 16 | (300 + 62 - 1))
    bench.commit(1)
    assert outcome(bench) == ("refused", None)
    bench.port(0, regs.GUARANTEE, 32 << 16 | (300 + 62))
    bench.commit(1)
    assert outcome(bench) == ("plain", 65536)

    # One burst with one gap: the PLOAMu on the first record, then the T-CONT of field 19
    bench.port(0, regs.PORT_CTRL, 1)
    bench.sync(0)
    listed = bench.sync(0)
    assert listed.records == [Record(0xB0, 50, 112, ploam=1, profile=1),
                              Record(0xB1, 162, 200, profile=1)]
    assert bench.read(regs.counter_register(0, regs.CAPACITY_UNITS)) == XGS_FRAME - 50

    # The list checker takes the ONU fields modulo ONUS_PER_PORT as well
    figures = [(0, 0, 0), (50, 0, 0), (0, 0, 0), (0, 0, 0)]
    onu_of = {0xB0: 3, 0xB1: 19}.get
    assert list_violations(listed, bench.model.params, [0, 50, 0, 0], onu_of,
                           profiles=figures) == []


def test_grant_cap_takes_the_variant_ploamu():
    bench = make_bench(variant=2)
    bench.port(0, regs.GAPS01, 100 << 16 | 20)
    bench.port(0, regs.GUARANTEE, 32 << 16 | 65535)
    provision(bench, 0, entry(0xC0, 0, assured=60000))
    bench.commit(1)
    assert outcome(bench) == ("plain", 65536)
    bench.port(0, regs.PORT_CTRL, 1)
    bench.sync(0)

    # ONU 0 at s = 0 has PLOAMU_o = 3, but the cap is 48600 - 100 - 12 = 48488, not 48497.
    # It takes ceil(48488 / 16371) = 3 records and carries 60000 - 48488 = 11512.
    # C = 48600 - 20 - 48488 = 92
    model = bench.model
    assert model.state_of(0, 0).carry == 11512
    assert model.ports[0].last_computation.capacity == 92
    assert bench.sync(0).records == [Record(0xC0, 20, 16371), Record(0xC0, 20 + 16371, 16371),
                                     Record(0xC0, 20 + 32742, 48488 - 32742)]


def test_profile_after_a_burst_end_is_the_last_burst_start():
    bench = make_bench(variant=2)
    model = bench.model
    bench.port(0, regs.PROFILES, profiles((1, 0), (0, 0), (2, 0)))
    for index in range(4):
        provision(bench, index, entry(0xD0 + index, index, weight=1, maximum=10000))
    bench.commit(1)
    bench.port(0, regs.PORT_CTRL, 1)
    bench.sync(0)

    # No burst start since reset: profile 0 at s = 1 gives ceil(1001 / 2) = 501 quanta
    model.descriptor(0, bench.tick(), 0xD0, 1001, burst_end=1)

    # A burst on profile 1 (s = 0), then an allocation opened after its end keeps profile 1
    model.descriptor(0, bench.tick(), 0xD1, 1001, burst_start=1, burst_end=1, profile=1)
    model.descriptor(0, bench.tick(), 0xD2, 1001, burst_end=1)

    # Likewise after a burst on profile 2 (s = 2), whose words are quanta already
    model.descriptor(0, bench.tick(), 0xD1, 8, burst_start=1, burst_end=1, profile=2)
    model.descriptor(0, bench.tick(), 0xD3, 1001, burst_end=1, profile=1)
    bench.tick(20)
    bench.sync(0)
    assert [stats_entry(bench, index)[1] for index in range(4)] == [501, 251 + 8, 251, 1001]


def test_round_events_count_far_shortfalls_and_stale_records():
    # ONU 2 holds one record with d = 100 (L = 116, open codeword room 8); C = 1000 affords
    # FIT(1116) - 100 = 872 of the 1,000 its credit wants, and 1,000 >= 8 + 54 + 8 is a far
    # shortfall
    events = Counter()
    burst = OnuBurst(0, 1, 0, 0, 1, 0)
    burst.grow(100)
    a = Claim(0, 2, 1, 100, 1, (0, 5000), (0, 0))
    first_round([a], BE, 1000, 0, 1, {2}, None, SPLIT, 0, {2: burst}.get, events=events)
    assert a.given[BE] == 872
    assert (events["fec_shortfall"], events["fec_shortfall_far"]) == (1, 1)
    assert events["fec_shortfall_far_residual"] == 0

    # The same ONU with residuals of 900 and 995: cost(900) = L(1000) - L(100) = 1036 and
    # cost(995) = L(1095) - 116 = 1147 exceed C, both are far shortfalls given 872, and only
    # the residual 900 lies below A - P = 992
    for residual, past in ((900, 1), (995, 0)):
        events = Counter()
        burst = OnuBurst(0, 1, 0, 0, 1, 0)
        burst.grow(100)
        a = Claim(0, 2, 1, 100, 1, (0, residual), (0, 0))
        first_round([a], BE, 1000, 0, 1, {2}, None, SPLIT, 0, {2: burst}.get, events=events)
        assert a.given[BE] == 872
        assert (events["fec_shortfall_far"], events["fec_shortfall_far_residual"]) == (1, past)

    # One free record: ONU 0 takes it, so both T-CONTs of ONU 1 need a record that was still
    # free three places before them and are stale, and the second one follows the first
    events = Counter()
    bursts = {onu: OnuBurst(0, 1, 0, 0, 1, 0) for onu in range(2)}
    b = Claim(1, 0, 1, 0, 0, (0, 10), (0, 0))
    c = Claim(2, 1, 1, 0, 0, (0, 10), (0, 0))
    d = Claim(3, 1, 1, 0, 0, (0, 10), (0, 0))
    outcome = first_round([b, c, d], BE, 5000, 1, 3, set(), None, SPLIT, 0, bursts.get,
                          events=events)
    assert (b.given[BE], c.given[BE], d.given[BE], outcome.free) == (10, 0, 0, 0)
    assert (events["stale_records"], events["stale_followers"]) == (2, 1)
