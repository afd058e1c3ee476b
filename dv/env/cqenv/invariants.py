"""List invariants that hold whatever the estimates are."""


def list_violations(frame_list, params, gaps, onu_of, quiet_start=0, quiet_end=0, spill=0):
    """Return a list of messages, one per broken invariant of one streamed list."""
    problems = []
    records = frame_list.records
    if len(records) > params.records:
        problems.append(f"{len(records)} records, more than {params.records}")
    if frame_list.missed and records:
        problems.append("missed list with records")

    def quiet_overlap(start, end):
        hit_window = quiet_end > quiet_start and start < quiet_end and end > quiet_start
        return hit_window or start < spill

    # Every grant on its own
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

    # Bursts: one run per ONU, contiguous grants, one gap ahead
    seen = set()
    previous_end = spill
    number = 0
    while number < len(records):
        onu = onu_of(records[number].alloc_id)
        first = number
        while number + 1 < len(records) and onu_of(records[number + 1].alloc_id) == onu:
            if records[number + 1].start != records[number].end:
                problems.append(f"ONU {onu} grants not contiguous at record {number + 1}")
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
        burst_start = records[first].start - gaps[profile]
        if burst_start < previous_end:
            problems.append(f"ONU {onu} burst at {records[first].start} lacks its gap of "
                            f"{gaps[profile]} after {previous_end}")
        if gaps[profile] and quiet_overlap(burst_start, records[first].start):
            problems.append(f"ONU {onu} gap [{burst_start}, {records[first].start}) in the quiet region")
        previous_end = records[last].end
    return problems
