"""A first-round taking of an FEC ONU held for its fit while its allowance exceeds its residual."""

import pyuvm

from cqenv import CbrSource, CqBaseTest, TcontSpec
from cqmodel import regs

from top.profilecommon import event_line, require_events
from top.topcommon import FAST_GAINS, check_states

PERIOD = 4000
GAPS = (100, 2000, 300, 3000)
PROFILES = [(0, 0), (0, 1), (0, 1), (0, 0)]
ONU_PROFILES = {0: 0, 1: 1, 2: 2, 3: 3}
POLL = 4 << 16 | 64
WARMUP_LISTS = 10
LISTS = 8

# The non-assured T-CONT of the FEC ONU on profile 1: its residual lies between its share of
# the capacity and the capacity left less one codeword's parity, but its burst with parity
# does not fit, once a frame without surplus rounds has let its credit grow
NONASSURED = 24500
REPORTED_ALLOC_ID = 0x503
REPORTED_OCCUPANCY = 60000
NAMES = ("fec_shortfall_far", "fec_shortfall_far_residual")


def fit_population():
    """Four T-CONTs on four ONUs, two of them with FEC: one hungry in the non-assured tier and
    three with assured figures, one of them status-reporting; every source backlogged."""
    specs = [
        TcontSpec(0, 0x500, 1, maximum=40000, nonassured=NONASSURED, weight=1),
        TcontSpec(1, 0x501, 0, assured=3000, maximum=20000),
        TcontSpec(2, 0x502, 2, assured=2000, maximum=25000),
        TcontSpec(3, REPORTED_ALLOC_ID, 3, assured=1000, maximum=22000, reporting=1),
    ]
    for spec in specs:
        spec.source = CbrSource(2 * spec.entry.maximum + 100)
    return specs


@pyuvm.test()
class FitPastResidual(CqBaseTest):
    """XGS-PON port with gaps up to 3,000 words and FEC on two profiles. After a frame that is
    quiet from start to end, so that no surplus round runs and the next non-assured first round
    charges nothing for the last one, the non-assured T-CONT of the FEC ONU keeps a credit above
    its residual. In every later list its taking wants the whole residual, whose burst with
    parity does not fit the capacity left, and the allowance reaches past the codeword after the
    open one, so the allocator holds the round for the fit while the allowance, less one
    codeword's parity, still exceeds the residual. Every list is compared with the model, the
    assertions stay on, and the model must count the case in most lists."""

    SEED = 81
    WATCHDOG_CYCLES = (WARMUP_LISTS + LISTS + 10) * PERIOD

    async def body(self):
        await self.regs.write_port(0, regs.POLL, POLL)
        await self.configure_port(0, gaps=GAPS, gains=FAST_GAINS, profiles=PROFILES)
        await self.provision(0, fit_population(), onu_profiles=ONU_PROFILES)
        await self.regs.commit(1)
        self.scoreboard.check(not self.model.commit_refused, "stimulus: commit refused")
        await self.enable(0)
        self.start_syncs({0: PERIOD}, {})
        for _ in range(WARMUP_LISTS):
            await self.next_list()

        # A frame without room leaves the next non-assured first round without last charges
        await self.wait_sync(0, 100)
        frame = (self.model.ports[0].frame_counter + 1) & 0xFFFF
        await self.regs.write_port(0, regs.QUIET_FRAME, frame)
        await self.regs.write_port(0, regs.QUIET_WINDOW, self.params.frame << 16)
        self.logger.info(f"list {frame} quiet from start to end")
        for number in range(LISTS):
            await self.next_list()
            claim = self.model.ports[0].last_computation.claims[0]
            self.logger.info(f"list {self.model.ports[0].last_computation.request.frame}: "
                             f"{claim}; {event_line(self, NAMES)}")
        require_events(self, {"fec_shortfall_far_residual": LISTS - 3})
        await check_states(self, 0, range(4))
        await self.check_counters(0)

    async def next_list(self):
        """Wait for the next list, then send the status-reporting T-CONT's report between the
        computations."""
        await self.frames(0, 1)
        await self.settle(0)
        self.env.reports.send(0, REPORTED_ALLOC_ID, REPORTED_OCCUPANCY, self.ticker.cycle + 10)
