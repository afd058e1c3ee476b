"""Weighted best-effort shares under oversubscription."""

import pyuvm

from cqenv import CqBaseTest
from cqmodel import regs

from top.loopcommon import (SHARE_TARGET, GrantLog, group_share_errors, guarantee_shortfalls,
                            share_errors, share_population)

PERIOD = 2500
GAPS = (32, 48, 64, 64)
POLL = 64 | 8 << 16
CONVERGE = 48
MEASURED = 256


@pyuvm.test()
class WeightedShares(CqBaseTest):
    """Eight backlogged best-effort T-CONTs with weights 1 to 8 (ratios up to 8:1) share what
    eight guaranteed T-CONTs leave. Every fixed and assured figure is met in every DBA cycle,
    and each best-effort T-CONT's units over 256 DBA cycles, and each weight group's, are within
    2% of the weight share.
    Polling starts the best-effort T-CONTs, which have no guarantee."""

    SEED = 141
    WATCHDOG_CYCLES = 900000

    async def body(self):
        params = self.params
        specs = share_population()
        grants = GrantLog(0, params.ploamu)
        self.scoreboard.list_hooks.append(grants.on_list)
        await self.configure_port(0, gaps=GAPS)
        await self.regs.write_port(0, regs.POLL, POLL)
        await self.provision(0, specs, onu_profiles={onu: onu % 4 for onu in range(16)})
        await self.regs.commit(1)
        await self.enable(0)
        self.start_syncs({0: PERIOD}, {})
        await self.frames(0, CONVERGE + MEASURED)
        first = min(grants.grants) + CONVERGE
        frames = list(range(first, first + MEASURED))
        while not grants.has(frames):
            await self.ticker.wait(64)

        # Guarantees in every DBA cycle
        guaranteed = [spec for spec in specs if spec.entry.assured or spec.entry.fixed_size]
        shortfalls = guarantee_shortfalls(grants, sorted(grants.grants), guaranteed)
        self.scoreboard.check(not shortfalls, "guarantee missed: " + "; ".join(shortfalls[:4]))

        # Best-effort shares against the weights
        best_effort = [spec for spec in specs if spec not in guaranteed]
        totals = {spec.index: sum(grants.series(spec.alloc_id, frames)) for spec in best_effort}
        weights = {spec.index: spec.entry.weight for spec in best_effort}
        errors = share_errors(totals, weights)
        for spec in best_effort:
            self.logger.info(f"T-CONT {spec.index} weight {spec.entry.weight}: "
                             f"{totals[spec.index] / MEASURED:.1f} units per frame, share "
                             f"{errors[spec.index]:+.2%} off its weight")
        worst = max(errors.values(), key=abs)
        self.logger.info(f"largest share error {worst:+.2%} over {MEASURED} DBA cycles, target "
                         f"{SHARE_TARGET:.0%}")
        self.scoreboard.check(abs(worst) <= SHARE_TARGET,
                              f"best-effort share {worst:+.2%} off its weight, target "
                              f"{SHARE_TARGET:.0%}")

        # Weight groups
        groups, _, group_errors = group_share_errors(totals, weights, weights.get)
        for weight, error in sorted(group_errors.items()):
            self.logger.info(f"weight {weight}, {len(groups[weight])} T-CONTs: share {error:+.2%} "
                             f"off the weights")
        worst_group = max(group_errors.values(), key=abs)
        self.scoreboard.check(abs(worst_group) <= SHARE_TARGET,
                              f"weight group share {worst_group:+.2%} off the weights, target "
                              f"{SHARE_TARGET:.0%}")
