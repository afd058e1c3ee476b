"""Burst profile and FEC arithmetic."""

XGS_PON = 0
GPON = 1
HIGH_SPEED = 2
VARIANTS = (XGS_PON, GPON, HIGH_SPEED)

# Largest rate shift a profile may hold
SHIFT_MAX = {XGS_PON: 0, GPON: 0, HIGH_SPEED: 2}

# Codeword data and parity at shift 0, and the weight cost round(256 x P / K)
CODEWORD = {XGS_PON: (54, 8), GPON: (239, 16), HIGH_SPEED: (114, 21)}
COST = {XGS_PON: 38, GPON: 17, HIGH_SPEED: 47}
WEIGHT_ONE = 256

# PLOAMu of the variant, and of the 25G/50G variant at shift 0
PLOAMU = {XGS_PON: 12, GPON: 13, HIGH_SPEED: 12}
HIGH_SPEED_PLOAMU = 3

# Observation words per quantum at shift 0
WORDS_PER_QUANTUM_LOG2 = 2
FORECAST_BLOCK_BYTES = 16
FORECAST_MAX = 0xFFFF


def check_shift(variant, shift):
    """Raise ValueError for a variant or shift that no profile of the variant can hold."""
    if variant not in VARIANTS:
        raise ValueError(f"variant {variant} is not 0, 1 or 2")
    if not 0 <= shift <= SHIFT_MAX[variant]:
        raise ValueError(f"rate shift {shift} above {SHIFT_MAX[variant]} in variant {variant}")


def ploamu(variant, shift):
    """PLOAMU_o: 12, 13, or 3 x 2^s quanta."""
    check_shift(variant, shift)
    if variant == HIGH_SPEED:
        return HIGH_SPEED_PLOAMU << shift
    return PLOAMU[variant]


def codeword(variant, shift):
    """(K_o, P_o): codeword data and parity, scaled by 2^s in the 25G/50G variant."""
    check_shift(variant, shift)
    data, parity = CODEWORD[variant]
    return data << shift, parity << shift


def cost_factor(variant, fec):
    """cf_o in 1/256 weight units: 256 + COST with FEC, 256 without."""
    return WEIGHT_ONE + (COST[variant] if fec else 0)


def length(variant, shift, fec, data):
    """L_o(x): x data units with the parity of every codeword, the last one shortened."""
    if not fec:
        return data
    block, parity = codeword(variant, shift)
    return data + -(-data // block) * parity


def fit(variant, shift, fec, room):
    """FIT_o(R): the largest data total whose FEC length is at most `room` (room >= 0)."""
    if not fec:
        return room
    block, parity = codeword(variant, shift)
    words = room // (block + parity)
    rest = room - words * (block + parity)
    return words * block + max(rest - parity, 0)


def cost(variant, shift, fec, total, grant):
    """cost_o(g) = L_o(d + g) - L_o(d), growing the ONU's data total `total` by `grant`."""
    return length(variant, shift, fec, total + grant) - length(variant, shift, fec, total)


def afford(variant, shift, fec, total, allowance):
    """AFFORD_o(A): the largest grant whose cost from data total `total` is at most `allowance`."""
    return fit(variant, shift, fec, length(variant, shift, fec, total) + allowance) - total


def first_data(variant, shift, ploam):
    """d0_o: the PLOAMu when the ONU's PLOAM request is set, else 0."""
    return ploamu(variant, shift) if ploam else 0


def open_charge(variant, shift, fec, gap, ploam):
    """open_o = gap_o + L_o(d0_o), the charge of an ONU that first holds records."""
    return gap + length(variant, shift, fec, first_data(variant, shift, ploam))


def burst_length(variant, shift, fec, gap, data):
    """B = gap_o + L_o(D_o) for a burst carrying `data` units, PLOAMu included."""
    return gap + length(variant, shift, fec, data)


def record_offset(variant, shift, fec, placed):
    """x + floor(x / K_o) x P_o: a record's start after the burst's gap, with `placed` data
    units of its burst before it (PLOAMu included)."""
    if not fec:
        return placed
    block, parity = codeword(variant, shift)
    return placed + (placed // block) * parity


def record_start(variant, shift, fec, burst_start, gap, placed):
    """Start time of a record: burst start + gap_o + x + floor(x / K_o) x P_o."""
    return burst_start + gap + record_offset(variant, shift, fec, placed)


def commit_overhead(variant, shift, fec, gap, guaranteed):
    """OH_o of the commit check for an ONU whose guaranteed shadow entries sum to `guaranteed`
    (fixed sizes and assured figures): gap_o + PLOAMU_o, plus P_o + ceil((S_o + PLOAMU_o) x P_o
    / K_o) with FEC."""
    plo = ploamu(variant, shift)
    overhead = gap + plo
    if fec:
        block, parity = codeword(variant, shift)
        overhead += parity + -(-(guaranteed + plo) * parity // block)
    return overhead


def header_units(variant, shift):
    """H of the PI update: one XGEM header, 2 words, 5 bytes, or 1, 1 and 2 quanta."""
    check_shift(variant, shift)
    if variant == HIGH_SPEED:
        return 2 if shift == 2 else 1
    return 2 if variant == XGS_PON else 5


def words_to_quanta(shift, words):
    """4-byte words as quanta at rate shift `shift`: ceil(words / 2^(2 - s))."""
    divisor = 1 << (WORDS_PER_QUANTUM_LOG2 - shift)
    return -(-words // divisor)


def forecast_blocks(nbytes):
    """Bytes of a forecast record as 16-byte blocks, rounded up."""
    return -(-nbytes // FORECAST_BLOCK_BYTES)


def forecast_quanta(shift, blocks):
    """A forecast amount in blocks as quanta at rate shift `shift`: min(blocks x 2^s, 65535)."""
    return min(blocks << shift, FORECAST_MAX)
