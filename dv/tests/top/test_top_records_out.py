"""Backlogged best-effort T-CONTs past the record limit."""

import pyuvm

from cqenv import CqBaseTest
from cqmodel import regs

from top.loopcommon import (SHARE_TARGET, GrantLog, group_share_errors, records_out_population,
                            share_errors, slot_holder)

# Keep the period above the longest computation of 1,024 T-CONTs (7,236 clock cycles with every
# round, extra record and slot). The model cannot tell whether a list that may finish around
# its sync is in time.
PERIOD = 7500
GAPS = (8, 8, 16, 16)
POLL = 64 | 8 << 16
# Every T-CONT starts from a poll at once, and the takings of free records settle into their
# turn after about 40 lists; measured after 32 lists, one T-CONT was 2.3% below its share.
CONVERGE = 48
MEASURED = 256
RESERVE = 32


@pyuvm.test()
class RecordsRunOut(CqBaseTest):
    """Design-review rows 2 and S5: 1,024 backlogged best-effort T-CONTs with weights 3 and 1 on
    alternate indices, half of them slot holders through a small assured figure, so records run
    out in every frame. Over 256 DBA cycles every T-CONT's surplus is within 2% of its weight
    share, and so is each weight group's, slot holders and the others apart. No T-CONT starves:
    each gets surplus within twice the cycles that the free records need to go round the T-CONTs
    without a guaranteed record."""

    SEED = 142
    WATCHDOG_CYCLES = 3300000

    async def body(self):
        params = self.params
        specs = records_out_population(params.tconts, params.onus)
        grants = GrantLog(0, params.ploamu)
        self.scoreboard.list_hooks.append(grants.on_list)
        self.env.framer.set_ready(0, "high")
        await self.configure_port(0, gaps=GAPS, reserve=RESERVE)
        await self.regs.write_port(0, regs.POLL, POLL)
        await self.provision(0, specs, onu_profiles={onu: onu % 4 for onu in range(params.onus)})
        await self.regs.commit(1)
        await self.enable(0)
        self.logger.info(f"provisioned {len(specs)} T-CONTs at cycle {self.ticker.cycle}")
        self.start_syncs({0: PERIOD}, {})
        await self.frames(0, CONVERGE + MEASURED)
        first = min(grants.grants) + CONVERGE
        frames = list(range(first, first + MEASURED))
        while not grants.has(frames):
            await self.ticker.wait(64)
        records = [grants.records[frame] for frame in frames]
        self.logger.info(f"records per list {min(records)} to {max(records)}")
        self.scoreboard.check(min(records) == params.records,
                              f"stimulus: records did not run out in every frame ({min(records)})")

        # Surplus of every T-CONT, without its assured grant
        surplus = {spec.index: sum(grants.series(spec.alloc_id, frames))
                   - MEASURED * spec.entry.assured for spec in specs}
        weights = {spec.index: spec.entry.weight for spec in specs}
        errors = share_errors(surplus, weights)
        worst_single = max(errors, key=lambda index: abs(errors[index]))
        self.logger.info(f"single T-CONT shares {min(errors.values()):+.2%} to "
                         f"{max(errors.values()):+.2%} off their weight, worst T-CONT "
                         f"{worst_single} (weight {weights[worst_single]})")

        # Weight groups, and slot holders against the others
        by_index = {spec.index: spec for spec in specs}
        groups, units, group_errors = group_share_errors(
            surplus, weights,
            lambda index: (by_index[index].entry.weight, slot_holder(by_index[index])))
        for (weight, holder), error in sorted(group_errors.items()):
            self.logger.info(f"weight {weight}, {'slot holders' if holder else 'others'}: "
                             f"{units[(weight, holder)] / MEASURED / len(groups[(weight, holder)]):.1f}"
                             f" units per T-CONT and frame, {error:+.2%} off the weights")
        worst = max(group_errors.values(), key=abs)

        # No T-CONT waits long for surplus
        budget = params.records - RESERVE
        holders = sum(1 for spec in specs if slot_holder(spec))
        contenders = len(specs) - holders + max(holders - budget, 0)
        limit = 2 * -(-contenders // (params.records - budget))
        longest = 0
        for spec in specs:
            waited = 0
            for frame in frames:
                if grants.grant(frame, spec.alloc_id) > spec.entry.assured:
                    waited = 0
                else:
                    waited += 1
                    longest = max(longest, waited)
        self.logger.info(f"longest wait for surplus {longest} DBA cycles, limit {limit}")

        # Check once every figure is in the log
        self.scoreboard.check(abs(errors[worst_single]) <= SHARE_TARGET,
                              f"T-CONT {worst_single} share {errors[worst_single]:+.2%} off its "
                              f"weight, target {SHARE_TARGET:.0%}")
        self.scoreboard.check(abs(worst) <= SHARE_TARGET,
                              f"group share {worst:+.2%} off the weights, target {SHARE_TARGET:.0%}")
        self.scoreboard.check(longest <= limit,
                              f"a T-CONT got no surplus for {longest} DBA cycles, limit {limit}")
