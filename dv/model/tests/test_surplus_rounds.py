"""Surplus round rules against hand-worked examples."""

from cqmodel.surplus import (BE, DEFICIT_MAX, DEFICIT_MIN, NA, Claim, first_round, later_round,
                             surplus_rounds)

SPLIT = 16371


def claim(index, onu, weight, grant, records, residual, deficit=0, tier=BE):
    """A claim with `residual` and `deficit` in one tier and nothing in the other."""
    residuals = [0, 0]
    deficits = [0, 0]
    residuals[tier] = residual
    deficits[tier] = deficit
    return Claim(index, onu, weight, grant, records, residuals, deficits)


def charges(table):
    return lambda onu: table[onu]


def test_first_round_takes_and_charges_a_new_onu():
    a = claim(0, 0, 2, 0, 0, 500)
    b = claim(1, 1, 1, 1000, 1, 300, deficit=-2560)
    holding = {1}
    outcome = first_round([a, b], BE, 1000, 5, 3, holding, charges({0: 50}), SPLIT)

    # q = 1000 x 256 / 3 = 85333
    # a: c = 170666, want = min(666, 500) = 500, one extra record, charge 50: C = 450, Fr = 4
    # b: c = 82773, want = min(323, 300) = 300 inside its record: C = 150
    assert outcome.quantum == 85333
    assert (outcome.capacity, outcome.free, outcome.later_weight) == (150, 4, 0)
    assert outcome.first_unmet is None
    assert (a.grant, a.records, a.residual[BE], a.deficit[BE], a.given[BE]) == (500, 1, 0, 0, 500)
    assert (b.grant, b.records, b.residual[BE], b.deficit[BE], b.given[BE]) == (1300, 1, 0, 0, 300)
    assert holding == {0, 1}


def test_refusal_keeps_credit_and_moves_pointer():
    a = claim(3, 2, 1, 0, 0, 1000)
    b = claim(4, 0, 1, 0, 0, 10)
    holding = {0}
    outcome = first_round([a, b], BE, 150, 2, 2, holding, charges({2: 200}), SPLIT)

    # q = 150 x 256 / 2 = 19200
    # a: want 75, but C = 150 does not exceed the charge 200 and it holds no record: refused
    # b: ONU 0 holds records, want = min(75, 10) = 10, one extra record
    assert a.refused[BE] and a.unmet[BE]
    assert (a.grant, a.records, a.residual[BE], a.deficit[BE]) == (0, 0, 1000, 19200)
    assert (b.grant, b.records, b.residual[BE], b.deficit[BE]) == (10, 1, 0, 0)
    assert (outcome.capacity, outcome.free, outcome.first_unmet) == (140, 1, 3)
    assert holding == {0}


def test_no_free_record_fills_the_held_one():
    a = claim(7, 0, 1, 16000, 1, 5000)
    outcome = first_round([a], BE, 10000, 0, 1, {0}, charges({}), SPLIT)

    # q = 2,560,000, want = min(10000, 5000, 49113 - 16000) = 5000 needs one extra record
    # Fr = 0, so it gets what fits its record: 16371 - 16000 = 371
    assert (a.grant, a.records, a.residual[BE]) == (16371, 1, 4629)
    assert a.deficit[BE] == 2560000 - 371 * 256
    assert a.unmet[BE] and not a.refused[BE]
    assert (outcome.capacity, outcome.free, outcome.later_weight, outcome.first_unmet) == (9629, 0, 0, 7)


def test_charge_leaves_a_taking_short():
    a = claim(2, 5, 1, 0, 0, 4000, tier=NA)
    outcome = first_round([a], NA, 1000, 10, 1, set(), charges({5: 100}), SPLIT)

    # want = min(1000, 4000) = 1000, given = C - charge = 900, credit 100 units left
    assert (a.grant, a.records, a.residual[NA], a.given[NA]) == (900, 1, 3100, 900)
    assert a.deficit[NA] == 100 * 256
    assert (outcome.capacity, outcome.free, outcome.first_unmet, outcome.later_weight) == (0, 9, 2, 1)


def test_met_residual_clears_the_deficit():
    a = claim(0, 0, 1, 100, 1, 100, deficit=5000 * 256)
    first_round([a], BE, 2000, 4, 1, {0}, charges({}), SPLIT)
    assert (a.grant, a.residual[BE], a.deficit[BE]) == (200, 0, 0)


def test_negative_credit_wants_nothing():
    a = claim(0, 0, 1, 100, 1, 500, deficit=-100000)
    outcome = first_round([a], BE, 10, 4, 1, {0}, charges({}), SPLIT)

    # c = -100000 + 2560 = -97440: want 0, not unmet, the debt shrinks by the quantum
    assert (a.grant, a.deficit[BE], a.unmet[BE], a.refused[BE]) == (100, -97440, False, False)
    assert outcome.first_unmet is None
    assert outcome.later_weight == 1


def test_deficit_saturates_both_ways():
    a = claim(0, 3, 1, 0, 0, 1000, deficit=DEFICIT_MAX - 100)
    first_round([a], BE, 100, 4, 1, set(), charges({3: 500}), SPLIT)
    assert a.refused[BE] and a.deficit[BE] == DEFICIT_MAX == (1 << 23) - 1

    b = claim(1, 0, 1, 1000, 1, 5000, deficit=DEFICIT_MIN + 10)
    later_round([b], BE, 100, 4, 1, SPLIT)
    assert b.grant == 1100 and b.deficit[BE] == DEFICIT_MIN == -(1 << 23)


def test_later_round_books_debt():
    a = claim(0, 0, 1, 1000, 1, 9000, deficit=300)
    b = claim(1, 0, 3, 2000, 1, 500)
    no_record = claim(2, 0, 5, 0, 0, 900)
    full = claim(3, 0, 5, SPLIT, 1, 900)
    outcome = later_round([a, b, no_record, full], BE, 1000, 7, 4, SPLIT)

    # q = 1000 x 256 / 4 = 64000: a gets 250 as debt, b gets min(750, 500) and its deficit clears
    assert outcome.quantum == 64000
    assert (a.grant, a.records, a.residual[BE], a.deficit[BE]) == (1250, 1, 8750, 300 - 250 * 256)
    assert (b.grant, b.residual[BE], b.deficit[BE]) == (2500, 0, 0)
    assert (no_record.grant, full.grant) == (0, SPLIT)
    assert (outcome.capacity, outcome.free, outcome.first_unmet) == (250, 7, None)


def test_later_round_hands_on_the_remainder():
    a = claim(0, 0, 2, 100, 1, 1000)
    no_record = claim(1, 0, 4, 0, 0, 1000)
    b = claim(2, 0, 2, 100, 1, 1000)
    c = claim(3, 0, 3, 100, 1, 1000)
    outcome = later_round([a, no_record, b, c], BE, 100, 7, 7, SPLIT)

    # q = 100 x 256 / 7 = 3657
    # a: s = 7314, given 28, f = 146; the T-CONT without a record leaves f alone
    # b: s = 146 + 7314 = 7460, given 29, f = 36
    # c: s = 36 + 10971 = 11007, given 42, f = 255; 99 of 100 units given, 98 without f
    assert outcome.quantum == 3657
    assert [x.given[BE] for x in (a, no_record, b, c)] == [28, 0, 29, 42]
    assert [x.deficit[BE] for x in (a, b, c)] == [-28 * 256, -29 * 256, -42 * 256]
    assert (outcome.capacity, outcome.free) == (1, 7)


def test_first_round_quantum_leaves_out_last_charges():
    a = claim(0, 4, 1, 0, 0, 5000)
    b = claim(1, 0, 1, 100, 1, 5000)
    holding = {0}
    outcome = first_round([a, b], BE, 1000, 3, 2, holding, charges({4: 50}), SPLIT,
                          last_charges=200)

    # q = (1000 - 200) x 256 / 2 = 102400, each wants 400
    # a takes a record on ONU 4 and pays its charge 50, b fills its record: C = 150
    assert outcome.quantum == 102400
    assert (a.given[BE], b.given[BE], a.deficit[BE], b.deficit[BE]) == (400, 400, 0, 0)
    assert (outcome.capacity, outcome.free, outcome.charged) == (150, 2, 50)

    # Charges above C leave a quantum of 0: only the deficit is credit
    d = claim(2, 0, 1, 100, 1, 5000, deficit=2560)
    outcome = first_round([d], BE, 100, 3, 1, holding, charges({}), SPLIT, last_charges=300)
    assert outcome.quantum == 0 and outcome.charged == 0
    assert (d.given[BE], d.deficit[BE]) == (10, 0)


def test_rounds_do_not_run_without_capacity_or_weight():
    a = claim(0, 0, 1, 0, 0, 1000, deficit=777)
    for capacity, weight_sum in ((0, 1), (1000, 0)):
        outcome = first_round([a], BE, capacity, 4, weight_sum, set(), charges({0: 0}), SPLIT)
        assert not outcome.ran
        assert (a.grant, a.deficit[BE], a.residual[BE]) == (0, 777, 1000)
        outcome = later_round([a], BE, capacity, 4, weight_sum, SPLIT)
        assert not outcome.ran


def test_four_rounds_with_per_tier_pointers():
    # Local indices 2 and 6 hold records on ONU 0; index 5 is alone on ONU 9
    claims = {
        2: Claim(2, 0, 1, 100, 1, (1000, 0), (0, 0)),
        5: Claim(5, 9, 1, 0, 0, (1000, 50), (0, 0)),
        6: Claim(6, 0, 1, 100, 1, (1000, 0), (0, 0)),
    }
    holding = {0}
    capacity, free, pointers, outcomes = surplus_rounds(
        claims, 300, 10, (0, 4), holding, charges({9: 400}), SPLIT, 8)

    # NA1 from 0: q = 300 x 256 / 3 = 25600, each wants 100
    #   2 gets 100 (C 200), 5 is refused (C 200 does not exceed 400), 6 gets 100 (C 100)
    # NA2 from 5: W = 2, q = 12800, 6 and 2 get 50 each (C 0)
    # BE1 and BE2 do not run (C = 0)
    assert [outcome.ran for outcome in outcomes] == [True, True, False, False]
    assert outcomes[0].first_unmet == 5 and outcomes[0].later_weight == 2
    assert pointers == [5, 4]
    assert (capacity, free) == (0, 10)
    assert (claims[2].grant, claims[2].residual[NA], claims[2].deficit[NA]) == (250, 850, -50 * 256)
    assert (claims[6].grant, claims[6].residual[NA], claims[6].deficit[NA]) == (250, 850, -50 * 256)
    assert (claims[5].grant, claims[5].deficit[NA], claims[5].deficit[BE]) == (0, 25600, 0)
    assert claims[5].refused[NA] and claims[5].residual[BE] == 50
    assert [claims[index].given for index in (2, 5, 6)] == [[150, 0], [0, 0], [150, 0]]


def test_best_effort_refusal_moves_only_its_pointer():
    claims = {
        1: Claim(1, 3, 2, 0, 0, (0, 400), (0, 0)),
        4: Claim(4, 0, 1, 500, 1, (200, 0), (0, 0)),
    }
    capacity, free, pointers, outcomes = surplus_rounds(
        claims, 300, 0, (2, 2), {0}, charges({3: 0}), SPLIT, 8)

    # NA1 from 2: index 4 alone, q = 76800, want = min(300, 200) = 200 inside its record
    # BE1 from 2: index 1, W = 2, C = 100, q = 12800, want = 100, no free record: refused
    assert (claims[4].grant, claims[4].deficit[NA]) == (700, 0)
    assert claims[1].refused[BE] and claims[1].deficit[BE] == 25600
    assert pointers == [2, 1]
    assert (capacity, free) == (100, 0)
    assert [outcome.ran for outcome in outcomes] == [True, False, True, False]
