"""Weighted best-effort shares on ONUs of the 25G/50G rates, with and without FEC."""

import pyuvm

from cqenv import CqBaseTest
from cqmodel import regs

from top.loopcommon import (SHARE_TARGET, GrantLog, group_share_errors, guarantee_shortfalls,
                            share_errors, share_population)
from top.profilecommon import check_outcome, require_profile_input, scale_sources

PERIOD = 3000
GAPS = (32, 48, 64, 64)
POLL = 64 | 8 << 16
CONVERGE = 48
MEASURED = 256

# ONU n names profile n mod 4: 12.4416 Gb/s, 49.7664 Gb/s with FEC, 24.8832 Gb/s with FEC and
# 49.7664 Gb/s without
PROFILES = [(2, 0), (0, 1), (1, 1), (0, 0)]
ONU_PROFILES = {onu: onu % 4 for onu in range(16)}

# Every weight from 1 to 8 once, a low and a high one on each profile
BE_WEIGHTS = (1, 8, 2, 7, 3, 6, 4, 5)


@pyuvm.test()
class HsWeightedShares(CqBaseTest):
    """Eight backlogged best-effort T-CONTs with weights 1 to 8 on ONUs at 12.4416, 24.8832 and
    49.7664 Gb/s, with and without FEC, share what eight guaranteed T-CONTs leave. Every fixed
    and assured figure is met in every DBA cycle, and each best-effort T-CONT's data quanta over
    256 DBA cycles, and each profile group's, are within 2% of the weight share.
    Polling starts the best-effort T-CONTs, which have no guarantee."""

    SEED = 177
    WATCHDOG_CYCLES = 1200000

    async def body(self):
        require_profile_input(self)
        params = self.params
        specs = scale_sources(params, share_population(BE_WEIGHTS),
                              lambda onu: PROFILES[ONU_PROFILES[onu]][0])
        grants = GrantLog(0, params.ploamu)
        self.scoreboard.list_hooks.append(grants.on_list)

        # Provision the port with its profile set and commit it
        await self.configure_port(0, gaps=GAPS, profiles=PROFILES)
        await self.regs.write_port(0, regs.POLL, POLL)
        await self.provision(0, specs, onu_profiles=ONU_PROFILES)
        await self.regs.commit(1)
        await check_outcome(self, 0, "fits", specs, ONU_PROFILES, params.frame)
        await self.enable(0)
        self.start_syncs({0: PERIOD}, {})
        for done in range(0, CONVERGE + MEASURED, 32):
            await self.frames(0, min(32, CONVERGE + MEASURED - done))
            self.logger.info(f"{done + 32} of {CONVERGE + MEASURED} DBA cycles")
        first = min(grants.grants) + CONVERGE
        frames = list(range(first, first + MEASURED))
        while not grants.has(frames):
            await self.ticker.wait(64)

        # Check that every best-effort queue stays backlogged
        best_effort = [spec for spec in specs if not (spec.entry.assured or spec.entry.fixed_size)]
        queues = self.env.deframer.population(0).tconts
        drained = [spec.index for spec in best_effort
                   if queues[spec.alloc_id].queue < queues[spec.alloc_id].queue_limit // 2]
        self.scoreboard.check(not drained, f"stimulus: best-effort T-CONTs {drained} ran out of "
                                           f"backlog, the port is not oversubscribed")

        # Check the guarantees in every DBA cycle
        guaranteed = [spec for spec in specs if spec not in best_effort]
        shortfalls = guarantee_shortfalls(grants, sorted(grants.grants), guaranteed)
        self.scoreboard.check(not shortfalls, "guarantee missed: " + "; ".join(shortfalls[:4]))

        # Compare the shares of data quanta with the weights
        totals = {spec.index: sum(grants.series(spec.alloc_id, frames)) for spec in best_effort}
        weights = {spec.index: spec.entry.weight for spec in best_effort}
        errors = share_errors(totals, weights)
        for spec in best_effort:
            shift, fec = PROFILES[ONU_PROFILES[spec.onu]]
            self.logger.info(f"T-CONT {spec.index} weight {spec.entry.weight}, shift {shift}, FEC "
                             f"{fec}: {totals[spec.index] / MEASURED:.1f} quanta per frame, share "
                             f"{errors[spec.index]:+.2%} off its weight")
        worst = max(errors.values(), key=abs)
        self.logger.info(f"largest share error {worst:+.2%} over {MEASURED} DBA cycles, target "
                         f"{SHARE_TARGET:.0%}")
        self.scoreboard.check(abs(worst) <= SHARE_TARGET,
                              f"best-effort share {worst:+.2%} off its weight, target "
                              f"{SHARE_TARGET:.0%}")

        # Compare each profile group with its weights
        onus = {spec.index: spec.onu for spec in best_effort}
        groups, _, group_errors = group_share_errors(
            totals, weights, lambda index: ONU_PROFILES[onus[index]])
        for profile, error in sorted(group_errors.items()):
            self.logger.info(f"profile {profile} {PROFILES[profile]}, T-CONTs "
                             f"{groups[profile]}: share {error:+.2%} off the weights")
        worst_group = max(group_errors.values(), key=abs)
        self.scoreboard.check(abs(worst_group) <= SHARE_TARGET,
                              f"profile group share {worst_group:+.2%} off the weights, target "
                              f"{SHARE_TARGET:.0%}")
