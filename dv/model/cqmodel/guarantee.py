"""Guarantee accounting of the commit check."""


def guaranteed_onus(shadow, onus):
    """ONUs (the entry's ONU field modulo `onus`) named by at least one active shadow entry with
    a fixed size or an assured figure."""
    return {entry.onu % onus for entry in shadow
            if entry is not None and entry.active and (entry.fixed_size > 0 or entry.assured > 0)}


def commit_overhead(port, params):
    """Burst overhead the check charges: the largest gap plus the PLOAMu per guaranteed ONU."""
    return len(guaranteed_onus(port.shadow, params.onus)) * (max(port.gaps()) + params.ploamu)


def check_port(capacity, fixed_sum, assured_sum, overhead, scale_one):
    """Outcome of one port's check: ("refused", None), ("scaled", scale) or ("plain", scale_one)."""
    if fixed_sum + overhead > capacity:
        return "refused", None
    if fixed_sum + overhead + assured_sum > capacity:
        return "scaled", (capacity - fixed_sum - overhead) * scale_one // assured_sum
    return "plain", scale_one
