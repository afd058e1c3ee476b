"""List invariants that hold whatever the estimates are."""

from cqmodel import fec


def burst_profiles(gaps, profiles=None):
    """(gap, shift, fec) of the four profiles, from `profiles` or from plain gaps."""
    if profiles is not None:
        return [tuple(profile) for profile in profiles]
    return [tuple(gap) if isinstance(gap, tuple) else (gap, 0, 0) for gap in gaps]


def list_violations(frame_list, params, gaps, onu_of, quiet_start=0, quiet_end=0, spill=0,
                    profiles=None, lowpower=None):
    """Return a list of messages, one per broken invariant of one streamed list.

    `profiles` gives the (gap, shift, fec) of each profile in force for the list; without it
    `gaps` gives the gaps and no profile has FEC. `onu_of` may give the SLA entry's ONU field,
    which names ONU ``field mod ONUS_PER_PORT``. `lowpower` names the ONUs in low power in the
    list's computation (see lowpower_violations).
    """
    problems = []

    def onu_named(alloc_id):
        onu = onu_of(alloc_id)
        return onu % params.onus if isinstance(onu, int) else onu

    records = frame_list.records
    figures = burst_profiles(gaps, profiles)
    if len(records) > params.records:
        problems.append(f"{len(records)} records, more than {params.records}")
    if frame_list.missed and records:
        problems.append("missed list with records")

    def quiet_overlap(start, end):
        hit_window = quiet_end > quiet_start and start < quiet_end and end > quiet_start
        return hit_window or start < spill

    # Every grant on its own, data units only
    for number, record in enumerate(records):
        if not 0 < record.size <= params.max_grant:
            problems.append(f"record {number} size {record.size} outside 1..{params.max_grant}")
        if record.end > params.frame:
            problems.append(f"record {number} [{record.start}, {record.end}) leaves the frame")
        if quiet_overlap(record.start, record.end):
            problems.append(f"record {number} [{record.start}, {record.end}) in the quiet region")
        if number and record.start < records[number - 1].end:
            problems.append(f"record {number} starts at {record.start} before the end "
                            f"{records[number - 1].end} of the previous one")

    # Bursts: one run per ONU, one gap ahead, records after the parity of each codeword
    seen = set()
    previous_end = spill
    number = 0
    while number < len(records):
        onu = onu_named(records[number].alloc_id)
        first = number
        while number + 1 < len(records) and onu_named(records[number + 1].alloc_id) == onu:
            number += 1
        last = number
        number += 1
        if onu in seen:
            problems.append(f"ONU {onu} has more than one burst")
        seen.add(onu)
        profile = records[first].profile
        if any(records[index].profile != profile for index in range(first, last + 1)):
            problems.append(f"ONU {onu} records carry different profiles")
        if any(records[index].ploam for index in range(first + 1, last + 1)):
            problems.append(f"ONU {onu} PLOAM flag after the first record of its burst")
        gap, shift, fec_on = figures[profile]

        # Record starts: burst start + gap + x + floor(x / K) x P
        burst_start = records[first].start - gap
        placed = 0
        for index in range(first, last + 1):
            expected = fec.record_start(params.variant, shift, fec_on, burst_start, gap, placed)
            if index > first and records[index].start != expected:
                problems.append(f"ONU {onu} record {index} starts at {records[index].start}, "
                                f"not {expected} after {placed} data units of its burst")
            placed += records[index].size
        burst_end = burst_start + fec.burst_length(params.variant, shift, fec_on, gap, placed)

        # The burst with its gap and parity
        if burst_start < previous_end:
            problems.append(f"ONU {onu} burst at {records[first].start} lacks its gap of "
                            f"{gap} after {previous_end}")
        if burst_end > params.frame:
            problems.append(f"ONU {onu} burst [{burst_start}, {burst_end}) leaves the frame")
        if (gap or fec_on) and quiet_overlap(burst_start, burst_end):
            problems.append(f"ONU {onu} burst [{burst_start}, {burst_end}) with its gap and "
                            f"parity in the quiet region")
        previous_end = burst_end
    if lowpower:
        problems += lowpower_violations(frame_list, params, onu_named, lowpower, figures)
    return problems


def lowpower_violations(frame_list, params, onu_named, lowpower, figures=None):
    """No grant to an ONU in low power but its probes and a dozing ONU's forecast frames.

    `lowpower` holds the ONUs that doze and sleep in the list's computation (``doze``,
    ``sleep``), the exponents ``doze_log2`` and ``sleep_log2``, the probe size ``probe_size``,
    the alloc-IDs of the port's probe T-CONTs (``probes``) and those with a forecast frame in
    the computation (``forecasts``). A probe is a record of a probe T-CONT in a probe frame of
    its ONU, ``(frame + onu) mod 2^k = 0``, whose grant, PLOAMu left out, is at most ``Pz``; a
    probe T-CONT of a dozing ONU in its forecast frame is granted as an awake one.
    """
    problems = []
    frame = frame_list.frame
    probe_size = lowpower["probe_size"]
    granted = {}
    for number, record in enumerate(frame_list.records):
        onu = onu_named(record.alloc_id)
        dozes = onu in lowpower["doze"]
        if not dozes and onu not in lowpower["sleep"]:
            continue
        if dozes and record.alloc_id in lowpower["forecasts"]:
            continue
        exponent = lowpower["doze_log2"] if dozes else lowpower["sleep_log2"]
        mode = "dozing" if dozes else "sleeping"
        if record.alloc_id not in lowpower["probes"]:
            problems.append(f"record {number} alloc-ID {record.alloc_id} granted to {mode} ONU "
                            f"{onu}, not a probe T-CONT")
            continue
        if (frame + onu) % (1 << exponent):
            problems.append(f"record {number} alloc-ID {record.alloc_id} of {mode} ONU {onu} "
                            f"outside its probe frames (frame {frame}, exponent {exponent})")
            continue
        ploamu = 0
        if record.ploam:
            shift = figures[record.profile][1] if figures is not None else 0
            ploamu = fec.ploamu(params.variant, shift)
        granted[record.alloc_id] = granted.get(record.alloc_id, 0) + record.size - ploamu
    for alloc_id, units in granted.items():
        if units > probe_size:
            problems.append(f"probe of alloc-ID {alloc_id} granted {units} units, above the "
                            f"probe size {probe_size}")
    return problems
