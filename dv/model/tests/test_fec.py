"""Burst profile and FEC arithmetic against hand-worked figures."""

import pytest

from cqmodel import fec
from cqmodel.arith import rescale
from cqmodel.entries import StateEntry


def plain_length(data, block, parity):
    """L(x) with the codewords counted one by one."""
    total = 0
    while data > 0:
        piece = min(data, block)
        total += piece + parity
        data -= piece
    return total


def test_profile_figures_of_each_variant():
    # Codewords and PLOAMu of the table, 2^s times in the 25G/50G variant
    assert [fec.codeword(0, 0), fec.codeword(1, 0)] == [(54, 8), (239, 16)]
    assert [fec.codeword(2, shift) for shift in range(3)] == [(114, 21), (228, 42), (456, 84)]
    assert [fec.ploamu(0, 0), fec.ploamu(1, 0)] == [12, 13]
    assert [fec.ploamu(2, shift) for shift in range(3)] == [3, 6, 12]
    assert [fec.header_units(0, 0), fec.header_units(1, 0)] == [2, 5]
    assert [fec.header_units(2, shift) for shift in range(3)] == [1, 1, 2]

    # COST = round(256 x P / K): 37.9, 17.1 and 47.2
    for variant, cost in ((0, 38), (1, 17), (2, 47)):
        block, parity = fec.codeword(variant, 0)
        assert cost == int(256 * parity / block + 0.5)
        assert fec.cost_factor(variant, 1) == 256 + cost
        assert fec.cost_factor(variant, 0) == 256
    with pytest.raises(ValueError):
        fec.ploamu(0, 1)
    with pytest.raises(ValueError):
        fec.codeword(2, 3)


def test_length_and_fit_at_codeword_boundaries():
    # XGS-PON RS(248,216): 54 data words and 8 parity words
    assert [fec.length(0, 0, 1, x) for x in (0, 1, 53, 54, 55, 108, 109)] == \
        [0, 9, 61, 62, 71, 124, 133]
    assert fec.length(0, 0, 0, 109) == 109

    # GPON RS(255,239) in bytes, 25G/50G LDPC at s = 2 in quanta
    assert [fec.length(1, 0, 1, x) for x in (239, 240)] == [255, 272]
    assert [fec.length(2, 2, 1, x) for x in (456, 457)] == [540, 625]

    # FIT(R) = n x 54 + max(m - 8, 0) with n = R // 62
    assert [fec.fit(0, 0, 1, room) for room in (0, 8, 9, 61, 62, 70, 71, 190)] == \
        [0, 0, 1, 53, 54, 54, 55, 162]
    assert fec.fit(0, 0, 0, 190) == 190

    # FIT is the largest x with L(x) <= R, by search on every variant and shift
    for variant, shift in ((0, 0), (1, 0), (2, 0), (2, 1), (2, 2)):
        block, parity = fec.codeword(variant, shift)
        for room in range(0, 3 * (block + parity) + 5):
            best = max(x for x in range(room + 1) if plain_length(x, block, parity) <= room)
            assert fec.fit(variant, shift, 1, room) == best
            assert fec.length(variant, shift, 1, best) == plain_length(best, block, parity)


def test_cost_and_afford_from_a_running_total():
    # From d = 12 (PLOAMu) a grant of 1000 words: L(1012) - L(12) = (1012 + 19 x 8) - 20
    assert fec.cost(0, 0, 1, 12, 1000) == 1144
    assert fec.open_charge(0, 0, 1, 100, 1) == 100 + 20
    assert fec.open_charge(0, 0, 0, 100, 1) == 112

    # From d = 160 (L = 184) an allowance of 4 reaches L = 188: FIT(188) = 162, so 2 words
    assert fec.afford(0, 0, 1, 160, 4) == 2
    assert fec.cost(0, 0, 1, 160, 2) == 2

    # From d = 162 (L = 186) an allowance of 4 buys nothing: the next word opens a codeword
    assert fec.afford(0, 0, 1, 162, 4) == 0
    assert fec.afford(0, 0, 1, 162, 9) == 1
    assert fec.afford(0, 0, 0, 162, 4) == 4

    # AFFORD is the largest g with cost(g) <= A
    for total in (0, 12, 53, 54, 100):
        for allowance in range(0, 200):
            best = max(g for g in range(allowance + 1)
                       if plain_length(total + g, 54, 8) - plain_length(total, 54, 8) <= allowance)
            assert fec.afford(0, 0, 1, total, allowance) == best


def test_record_starts_and_commit_overhead():
    # 25G/50G at s = 1: K = 228, P = 42; records after 0, 228 and 528 data quanta
    assert [fec.record_start(2, 1, 1, 100, 20, x) for x in (0, 227, 228, 528)] == \
        [120, 347, 390, 732]
    assert fec.record_start(2, 1, 0, 100, 20, 528) == 648

    # OH_o = gap + PLOAMu + P + ceil((S + PLOAMu) x P / K): 104,096 / 54 and 85,008 / 456
    assert fec.commit_overhead(0, 0, 0, 300, 5000) == 312
    assert fec.commit_overhead(0, 0, 1, 200, 13000) == 200 + 12 + 8 + 1928
    assert fec.commit_overhead(2, 2, 1, 10, 1000) == 10 + 12 + 84 + 187


def test_conversions_to_quanta():
    # Words at s = 0, 1 and 2: four, two and one per quantum, rounded up
    assert [fec.words_to_quanta(shift, 1001) for shift in range(3)] == [251, 501, 1001]
    assert fec.words_to_quanta(0, 0) == 0
    assert [fec.forecast_blocks(nbytes) for nbytes in (0, 1, 16, 17)] == [0, 1, 1, 2]
    assert [fec.forecast_quanta(shift, 20000) for shift in range(3)] == [20000, 40000, 65535]


def test_rescale_saturates_and_drops_bits():
    state = StateEntry(demand=20000, carry=100, unserved=16384, backlog=3, integral=5_000_000,
                       remaining=(1 << 22) + 1, deficit_na=-3_000_000, deficit_be=1_000_000,
                       valid=1, rate_shift=0, last_grant=77)
    rescale(state, 2)

    # Left by 2: 80000 and 65536 saturate at 65535, 20,000,000 and 2^24 + 4 at 2^24 - 1,
    # -12,000,000 at -2^23 and 4,000,000 stays
    assert (state.demand, state.carry, state.unserved, state.backlog) == (65535, 400, 65535, 12)
    assert (state.integral, state.remaining) == ((1 << 24) - 1, (1 << 24) - 1)
    assert (state.deficit_na, state.deficit_be) == (-(1 << 23), 4_000_000)
    assert (state.rate_shift, state.rescale_hold, state.last_grant) == (2, 1, 77)

    # Right by 1 drops the bits shifted out, rounding negative deficits down
    state = StateEntry(demand=7, carry=1, integral=301, remaining=5, deficit_na=-5, deficit_be=5,
                       valid=1, rate_shift=2)
    rescale(state, 1)
    assert (state.demand, state.carry, state.integral, state.remaining) == (3, 0, 150, 2)
    assert (state.deficit_na, state.deficit_be, state.rate_shift) == (-3, 2, 1)
