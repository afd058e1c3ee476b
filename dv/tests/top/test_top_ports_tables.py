"""Smoke address map and table commands on the port rows' own builds."""

import pyuvm

from top.test_top_smoke import SmokeAddressMap, SmokeTables


# Run these on the port rows' builds that no smoke row shares, because their register file and
# table engine are built with their own parameters
@pyuvm.test()
class PortsAddressMap(SmokeAddressMap):
    """SLVERR, read-only and strobed writes and back-to-back accesses on this build."""


@pyuvm.test()
class PortsTables(SmokeTables):
    """Bad commands, map, ONU configuration and SLA table commands on this build."""
