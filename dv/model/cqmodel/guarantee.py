"""Guarantee accounting of the commit check."""

from . import fec


def guaranteed(entry):
    return entry is not None and entry.active and (entry.fixed_size > 0 or entry.assured > 0)


def guaranteed_onus(shadow, onus):
    """ONUs (the entry's ONU field modulo `onus`) named by at least one active shadow entry with
    a fixed size or an assured figure."""
    return {entry.onu % onus for entry in shadow if guaranteed(entry)}


def onu_sums(shadow, onus):
    """S_o of every guaranteed ONU: the fixed sizes and assured figures of its guaranteed shadow
    entries."""
    sums = {}
    for entry in shadow:
        if guaranteed(entry):
            onu = entry.onu % onus
            sums[onu] = sums.get(onu, 0) + entry.fixed_size + entry.assured
    return sums


def commit_overhead(port, params, profiles=None, sums=None, indices=None):
    """OH of the check: OH_o of every guaranteed ONU on its shadow profile.

    `profiles` is the port's shadow profile set as the check takes it, `sums` the S_o of
    onu_sums and `indices` the ONUs' shadow profile indices; each defaults to the port's now.
    """
    profiles = port.shadow_profiles() if profiles is None else profiles
    sums = onu_sums(port.shadow, params.onus) if sums is None else sums
    indices = port.onu_shadow if indices is None else indices
    overhead = 0
    for onu, total in sums.items():
        gap, shift, fec_on = profiles[indices[onu]]
        overhead += fec.commit_overhead(params.variant, shift, fec_on, gap, total)
    return overhead


def check_port(capacity, fixed_sum, assured_sum, overhead, scale_one):
    """Outcome of one port's check: ("refused", None), ("scaled", scale) or ("plain", scale_one)."""
    if fixed_sum + overhead > capacity:
        return "refused", None
    if fixed_sum + overhead + assured_sum > capacity:
        return "scaled", (capacity - fixed_sum - overhead) * scale_one // assured_sum
    return "plain", scale_one
