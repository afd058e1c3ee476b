"""Backlogged best-effort T-CONTs at full population."""

import pyuvm

from cqenv import CbrSource, CqBaseTest, TcontSpec
from cqmodel import regs

from top.topcommon import FAST_GAINS, check_states, grants_by_frame, measure_utilization

PERIOD = 16000
SHARE_LOW = 2.5
SHARE_HIGH = 3.5


def best_effort_port(params, first_alloc_id, maximum, weights):
    return [TcontSpec(index, first_alloc_id + index, index % params.onus,
                      weight=weights[index % len(weights)], maximum=maximum,
                      source=CbrSource(2 * maximum + 100))
            for index in range(params.tconts)]


@pyuvm.test()
class BestEffortFullPopulation(CqBaseTest):
    """Port 0: 1,024 best-effort T-CONTs with a maximum of 50 words each on 256 ONUs with 32-word
    gaps, so the 512 records of a frame cannot serve every T-CONT. Port 1: 1,024 best-effort
    T-CONTs with maximum 3,000 and weights 3 and 1 on alternate indices. Polls start every T-CONT.
    Both ports grant at least 95% of CAPACITY_UNITS in every list after the fourth, no T-CONT is
    starved, and on port 1 the weight-3 T-CONTs get between 2.5 and 3.5 times the units of the
    weight-1 T-CONTs over the window.

    Second design-review row S3 (port 0) and first design-review row 2 (port 1).
    """

    SEED = 171
    WATCHDOG_CYCLES = 2500000
    LISTS = 16
    WARMUP = 4
    WINDOW_FROM = 7

    async def body(self):
        params = self.params
        ports = [0, params.num_ports // 2]
        setups = {
            ports[0]: dict(maximum=50, weights=(1,), gaps=(32, 32, 32, 32), poll=50),
            ports[1]: dict(maximum=3000, weights=(3, 1), gaps=(16, 16, 16, 16), poll=64),
        }
        specs = {}
        for port, setup in setups.items():
            specs[port] = best_effort_port(params, 0x100, setup["maximum"], setup["weights"])
            await self.configure_port(port, gaps=setup["gaps"], gains=FAST_GAINS)
            await self.regs.write_port(port, regs.POLL, 4 << 16 | setup["poll"])
            await self.provision(port, specs[port], onu_profiles={onu: 0 for onu in range(params.onus)})
            await self.regs.commit(1 << port)
            await self.enable(port)
            self.logger.info(f"port {port}: {params.tconts} best-effort T-CONTs, maximum "
                             f"{setup['maximum']}, weights {setup['weights']}, by cycle {self.ticker.cycle}")
        grants = {port: grants_by_frame(self, port) for port in ports}
        self.start_syncs({port: PERIOD for port in ports}, {})
        # Run the share and starvation checks even when a start-up list misses the target
        try:
            await measure_utilization(self, ports, self.LISTS, self.WARMUP)
            utilization_failure = None
        except AssertionError as failure:
            utilization_failure = failure

        # Units per T-CONT and the longest run of lists without a grant, over the window
        for port in ports:
            frames = sorted(frame for frame in grants[port] if frame >= self.WINDOW_FROM)
            totals = {spec.alloc_id: 0 for spec in specs[port]}
            last = {spec.alloc_id: frames[0] - 1 for spec in specs[port]}
            longest = 0
            for frame in frames:
                for alloc_id, units in grants[port][frame].items():
                    totals[alloc_id] += units
                    longest = max(longest, frame - last[alloc_id])
                    last[alloc_id] = frame
            longest = max([longest] + [frames[-1] + 1 - frame for frame in last.values()])
            starved = [alloc_id for alloc_id, units in totals.items() if not units]
            self.logger.info(f"port {port}: lists {frames[0]} to {frames[-1]}, longest run without "
                             f"a grant {longest} lists, {len(starved)} T-CONTs never served")
            self.scoreboard.check(not starved, f"port {port}: T-CONTs never served in lists "
                                               f"{frames[0]} to {frames[-1]}: {starved[:8]}")
            weights = setups[port]["weights"]
            if len(weights) > 1:
                heavy = [totals[spec.alloc_id] for spec in specs[port] if spec.entry.weight == 3]
                light = [totals[spec.alloc_id] for spec in specs[port] if spec.entry.weight == 1]
                share = (sum(heavy) / len(heavy)) / (sum(light) / len(light))
                self.logger.info(f"port {port}: weight-3 T-CONTs got {share:.2f} times the units of "
                                 f"weight-1 T-CONTs")
                self.scoreboard.check(SHARE_LOW <= share <= SHARE_HIGH,
                                      f"port {port}: weight-3 to weight-1 share {share:.2f}, "
                                      f"expected {SHARE_LOW} to {SHARE_HIGH}")
        for port in ports:
            await check_states(self, port, range(0, params.tconts, 131))
            await self.check_counters(port)
        if utilization_failure is not None:
            raise utilization_failure
