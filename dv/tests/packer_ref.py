"""Burst layout and placement reference for one port's computation."""

from dataclasses import dataclass, field

VARIANT_XGS = 0
VARIANT_GPON = 1
VARIANT_50G = 2
RECORDS_PER_FRAME = 512


def frame_units(variant):
    return {VARIANT_GPON: 19440, VARIANT_50G: 48600}.get(variant, 38880)


def max_grant(variant):
    return 19440 if variant == VARIANT_GPON else 16383


def ploamu_units(variant):
    return 13 if variant == VARIANT_GPON else 12


def split_units(variant):
    return max_grant(variant) - ploamu_units(variant)


def rate_shift_max(variant):
    return 2 if variant == VARIANT_50G else 0


def ploamu_at(variant, shift):
    """PLOAMU_o of an ONU at a rate shift."""
    return 3 << shift if variant == VARIANT_50G else ploamu_units(variant)


def codeword(variant, shift):
    """Codeword data K and parity P at a rate shift."""
    if variant == VARIANT_GPON:
        return 239, 16
    if variant == VARIANT_50G:
        return 114 << shift, 21 << shift
    return 54, 8


def fec_length(x, data, parity, fec):
    """L(x) = x + ceil(x / K) x P with FEC, x without."""
    return x + -(-x // data) * parity if fec else x


def fec_fit(room, data, parity, fec):
    """FIT(R), the largest x >= 0 with L(x) <= R."""
    if not fec:
        return room
    words = room // (data + parity)
    rest = room - words * (data + parity)
    return words * data + max(rest - parity, 0)


def fec_position(x, data, parity, fec):
    """Offset from the end of the gap of the data unit x, with the parity of the codewords before it."""
    return x + (x // data) * parity if fec else x


def records_needed(grant, variant):
    """Records a grant needs, ceil(g / SPLIT), zero for no grant."""
    split = split_units(variant)
    return (grant + split - 1) // split


@dataclass
class TCont:
    onu: int
    grant: int
    records: int
    alloc_id: int
    dbru: bool


@dataclass
class Request:
    gaps: list
    quiet_start: int
    quiet_end: int
    spill: int
    onu_start: int
    shifts: list = field(default_factory=lambda: [0] * 4)
    fecs: list = field(default_factory=lambda: [False] * 4)


@dataclass
class Burst:
    onu: int
    length: int
    count: int
    gap: int
    profile: int
    ploam: bool
    first: int = 0
    data: int = 0
    shift: int = 0
    fec: bool = False
    codeword: tuple = (1, 0)
    start: int = 0
    end: int = 0
    base: int = 0
    limit: int = 0
    deferred: bool = False
    trimmed: bool = False
    placed: int = 0


@dataclass
class Record:
    slot: int
    alloc_id: int
    start: int
    size: int
    dbru: bool
    ploam: bool
    profile: int

    def key(self):
        return (self.slot, self.alloc_id, self.start, self.size, self.dbru, self.ploam, self.profile)


@dataclass
class Result:
    bursts: dict = field(default_factory=dict)
    layout_order: list = field(default_factory=list)
    deferred_count: int = 0
    moved_count: int = 0
    trimmed_count: int = 0
    gap_total: int = 0
    records_used: int = 0
    tcont_deferred: list = field(default_factory=list)
    tcont_placed: list = field(default_factory=list)
    tcont_records: list = field(default_factory=list)
    records: list = field(default_factory=list)
    granted_units: int = 0


def compute(variant, onus_per_port, request, onu_config, tconts):
    """Lay out and place one computation.

    onu_config maps an ONU to (active profile, ploam_request); tconts lists the
    T-CONTs that took records, in visiting order. The profile's rate shift and
    FEC enable come from the request.
    """
    frame = frame_units(variant)
    split = split_units(variant)
    result = Result()

    # Data total, burst length and record count of every ONU that holds records
    units = {}
    counts = {}
    for tcont in tconts:
        if tcont.records == 0:
            continue
        units[tcont.onu] = units.get(tcont.onu, 0) + tcont.grant
        counts[tcont.onu] = counts.get(tcont.onu, 0) + tcont.records
    for onu, total in units.items():
        profile, ploam = onu_config.get(onu, (0, False))
        gap = request.gaps[profile]
        shift = request.shifts[profile] if variant == VARIANT_50G else 0
        fec = bool(request.fecs[profile])
        first = ploamu_at(variant, shift) if ploam else 0
        data, parity = codeword(variant, shift)
        length = gap + fec_length(first + total, data, parity, fec)
        result.bursts[onu] = Burst(
            onu, length, counts[onu], gap, profile, ploam, first=first, data=first + total, shift=shift, fec=fec,
            codeword=(data, parity),
        )

    # Burst layout in ONU order from onu_start
    cursor = request.spill
    used = 0
    for step in range(onus_per_port):
        onu = (request.onu_start + step) % onus_per_port
        burst = result.bursts.get(onu)
        if burst is None:
            continue
        data, parity = burst.codeword
        result.layout_order.append(onu)
        result.gap_total += burst.gap
        start = cursor
        if start < request.quiet_end and start + burst.length > request.quiet_start:
            start = request.quiet_end
            result.moved_count += 1
        limit = burst.data
        deferred = used + burst.count > RECORDS_PER_FRAME
        if not deferred and start + burst.length > frame:
            room = frame - start - burst.gap
            limit = fec_fit(room, data, parity, burst.fec) if room >= 0 else 0
            deferred = limit <= burst.first
        if deferred:
            burst.deferred = True
            result.deferred_count += 1
            continue
        burst.start = start
        burst.limit = limit
        burst.trimmed = start + burst.length > frame
        burst.end = start + burst.gap + fec_length(limit, data, parity, burst.fec)
        result.trimmed_count += burst.trimmed
        burst.base = used
        used += burst.count
        # Move the cursor to the frame end after a trim, so every later burst is deferred
        cursor = frame if burst.trimmed else burst.end
    result.records_used = used

    # Placement in T-CONT visiting order, each T-CONT gets what fits of the burst's data limit
    next_slot = {onu: burst.base for onu, burst in result.bursts.items()}
    placed_data = {onu: 0 for onu in result.bursts}
    ploam_owed = {onu: burst.ploam for onu, burst in result.bursts.items()}
    first_tcont = {onu: True for onu in result.bursts}
    for tcont in tconts:
        if tcont.records == 0:
            continue
        burst = result.bursts[tcont.onu]
        data, parity = burst.codeword
        result.tcont_deferred.append(burst.deferred)
        if burst.deferred:
            result.tcont_placed.append(0)
            result.tcont_records.append(0)
            continue
        head = burst.first if first_tcont[tcont.onu] else 0
        placed = max(0, min(tcont.grant, burst.limit - placed_data[tcont.onu] - head))
        if first_tcont[tcont.onu] and placed == 0:
            raise AssertionError(f"ONU {tcont.onu}: the first T-CONT of a placed burst got nothing")
        first_tcont[tcont.onu] = False
        count = records_needed(placed, variant)
        result.tcont_placed.append(placed)
        result.tcont_records.append(count)
        burst.placed += count
        for index in range(count):
            if index < count - 1:
                size = split
            else:
                size = placed - split * (count - 1)
            ploam = False
            if ploam_owed[tcont.onu]:
                size += burst.first
                ploam = True
                ploam_owed[tcont.onu] = False
            x = placed_data[tcont.onu]
            record = Record(
                slot=next_slot[tcont.onu],
                alloc_id=tcont.alloc_id,
                start=burst.start + burst.gap + fec_position(x, data, parity, burst.fec),
                size=size,
                dbru=tcont.dbru and index == 0,
                ploam=ploam,
                profile=burst.profile,
            )
            result.records.append(record)
            result.granted_units += size
            next_slot[tcont.onu] += 1
            placed_data[tcont.onu] += size
    return result


def check_list(variant, request, result):
    """Return the invariant violations of a placed list, an empty list when clean."""
    frame = frame_units(variant)
    problems = []
    records = sorted(result.records, key=lambda record: record.slot)
    slots = [record.slot for record in records]
    if slots != list(range(len(records))):
        problems.append(f"slots are not 0..{len(records) - 1}: {slots[:8]}...")
    previous_end = request.spill
    for record in records:
        end = record.start + record.size
        if record.start < previous_end:
            problems.append(f"slot {record.slot} starts at {record.start} before {previous_end}")
        if end > frame:
            problems.append(f"slot {record.slot} ends at {end} past the frame")
        if record.start < request.quiet_end and end > request.quiet_start:
            problems.append(f"slot {record.slot} [{record.start}, {end}) meets the quiet region")
        if record.size == 0:
            problems.append(f"slot {record.slot} has size 0")
        previous_end = end

    # Each burst is one gap then contiguous records, clear of the quiet region
    previous_end = request.spill
    for burst in sorted(result.bursts.values(), key=lambda burst: burst.base):
        if burst.deferred:
            continue
        own = [record for record in records if burst.base <= record.slot < burst.base + burst.count]
        if len(own) != burst.placed:
            problems.append(f"ONU {burst.onu} has {len(own)} records, expected {burst.placed}")
            continue
        if not own:
            problems.append(f"ONU {burst.onu} is placed without records")
            continue
        # Each record starts after the data before it and the parity of the codewords that data completed
        data, parity = burst.codeword
        burst_start = own[0].start - burst.gap
        placed_data = 0
        for record in own:
            position = burst_start + burst.gap + fec_position(placed_data, data, parity, burst.fec)
            if record.start != position:
                problems.append(
                    f"ONU {burst.onu} slot {record.slot} starts at {record.start}, not {position}"
                )
            placed_data += record.size
        position = burst_start + burst.gap + fec_length(placed_data, data, parity, burst.fec)
        if burst.fec:
            span = burst.gap + fec_length(burst.limit, data, parity, True)
        else:
            span = min(burst.length, frame - burst_start)
        if position - burst_start != span:
            problems.append(f"ONU {burst.onu} burst spans {position - burst_start}, not {span}")
        if burst_start < previous_end:
            problems.append(f"ONU {burst.onu} burst starts at {burst_start} before {previous_end}")
        if burst_start < request.quiet_end and position > request.quiet_start:
            problems.append(f"ONU {burst.onu} burst [{burst_start}, {position}) meets the quiet region")
        if position > frame:
            problems.append(f"ONU {burst.onu} burst ends at {position} past the frame")
        previous_end = position
    return problems
