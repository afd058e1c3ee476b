"""Non-assured and best-effort shares at full population."""

import pyuvm

from cqenv import CbrSource, CqBaseTest, TcontSpec
from cqmodel import regs

from top.loopcommon import (SHARE_TARGET, GrantLog, group_share_errors, guarantee_shortfalls,
                            share_errors)

# Keep the period above the longest computation of 1,024 T-CONTs with every round running
PERIOD = 7500
GAPS = (8, 8, 16, 16)
POLL = 64 | 8 << 16
RESERVE = 32
BATCH = 224
BATCH_LISTS = 12
SETTLE = 48
MEASURED = 256


def mixed_population(tconts, onus):
    """Non-assured T-CONTs on even indices, best-effort ones on odd indices, weights 1 to 4.

    Every fourth index holds a busy non-assured T-CONT whose need is its non-assured figure of
    20 units per weight, half of them with an assured figure of 24 and a quarter with a fixed
    grant of 64 every second frame too. The other even indices hold non-assured T-CONTs with
    no traffic. Every best-effort T-CONT is backlogged and one in four has an assured figure
    of 16.
    """
    specs = []
    for index in range(tconts):
        weight = 1 + (index // 8) % 4
        onu = index % onus
        if index % 2 == 0:
            assured = 24 if index % 8 == 0 else 0
            fixed = 64 if index % 16 == 0 else 0
            interval = 2 if fixed else 1
            low = (fixed * (65536 // interval) >> 16) + assured
            rate = 4000 if index % 4 == 0 else 0
            specs.append(TcontSpec(index, 0x400 + index, onu, fixed_size=fixed, interval=interval,
                                   assured=assured, maximum=low + 20 * weight,
                                   nonassured=20 * weight, weight=weight, source=CbrSource(rate)))
        else:
            assured = 16 if index % 8 == 1 else 0
            specs.append(TcontSpec(index, 0x400 + index, onu, assured=assured, maximum=2000,
                                   weight=weight, source=CbrSource(4000)))
    return specs


def guaranteed(spec):
    return spec.entry.assured > 0 or spec.entry.fixed_size > 0


def idle(spec):
    return spec.index % 4 == 2


@pyuvm.test()
class MixedTiersFull(CqBaseTest):
    """1,024 T-CONTs on one port, non-assured and best-effort on alternate indices, 256 of them
    with guarantees, so records run out in every frame. The T-CONTs without a guarantee are
    brought up in batches of 224 twelve lists apart, each started by polls of 64 units every 8
    frames, so the polls of one batch never take more than the guaranteed record budget leaves
    and never fall in the frames of another batch's. Polling is switched off before the
    non-assured T-CONTs without traffic are added, because polls would be due for them in every
    eighth frame, and before the window, because the busy non-assured T-CONTs of weights 1 to 3
    stay below the poll size. Every fixed and assured figure is met in every DBA cycle from the first list.
    Over 256 DBA cycles every busy non-assured T-CONT's surplus is within 2% of its weight
    share among them, and every best-effort T-CONT's within 2% of its weight share among them."""

    SEED = 161
    WATCHDOG_CYCLES = 6000000

    async def body(self):
        params = self.params
        specs = mixed_population(params.tconts, params.onus)
        profiles = {onu: onu % 4 for onu in range(params.onus)}
        grants = GrantLog(0, params.ploamu)
        self.scoreboard.list_hooks.append(grants.on_list)
        self.env.framer.set_ready(0, "high")
        await self.configure_port(0, gaps=GAPS, reserve=RESERVE)
        await self.regs.write_port(0, regs.POLL, POLL)

        # Guarantees first, then the T-CONTs that a poll starts, in batches
        holders = [spec for spec in specs if guaranteed(spec)]
        polled = [spec for spec in specs if not guaranteed(spec) and not idle(spec)]
        quiet = [spec for spec in specs if idle(spec)]
        batches = [holders + polled[:BATCH]] + [polled[start:start + BATCH]
                                               for start in range(BATCH, len(polled), BATCH)]
        for number, batch in enumerate(batches):
            if number:
                await self.frames(0, BATCH_LISTS)
            await self.provision(0, batch, onu_profiles=profiles)
            await self.regs.commit(1)
            if not number:
                await self.enable(0)
                self.start_syncs({0: PERIOD}, {})
            self.logger.info(f"batch {number}: {len(batch)} T-CONTs committed at cycle "
                             f"{self.ticker.cycle}")

        # Polling off, then the non-assured T-CONTs without traffic
        await self.frames(0, BATCH_LISTS)
        await self.regs.write_port(0, regs.POLL, 0)
        await self.provision(0, quiet, onu_profiles=profiles)
        await self.regs.commit(1)
        mark = max(grants.grants)
        self.logger.info(f"{len(quiet)} T-CONTs without traffic committed after list {mark}")
        await self.frames(0, SETTLE + MEASURED + 2)
        frames = list(range(mark + SETTLE, mark + SETTLE + MEASURED))
        while not grants.has(frames):
            await self.ticker.wait(64)
        records = [grants.records[frame] for frame in frames]
        self.logger.info(f"records per list {min(records)} to {max(records)}")

        # Guarantees in every DBA cycle from the first list
        lists = sorted(grants.grants)
        shortfalls = guarantee_shortfalls(grants, lists, holders)
        self.logger.info(f"{len(holders)} guaranteed T-CONTs over lists {lists[0]} to {lists[-1]}: "
                         f"{len(shortfalls)} shortfalls")
        problems = []

        # Shares inside each tier, without the fixed and assured grants
        tiers = (("non-assured", [spec for spec in specs if spec.index % 4 == 0]),
                 ("best-effort", [spec for spec in specs if spec.index % 2 == 1]))
        for tier, members in tiers:
            surplus = {}
            for spec in members:
                entry = spec.entry
                interval = entry.fixed_interval + 1
                surplus[spec.index] = (sum(grants.series(spec.alloc_id, frames))
                                       - MEASURED * entry.assured
                                       - MEASURED // interval * entry.fixed_size)
            weights = {spec.index: spec.entry.weight for spec in members}
            errors = share_errors(surplus, weights)
            worst = max(errors, key=lambda index: abs(errors[index]))
            self.logger.info(f"{tier}: {len(members)} T-CONTs, {sum(surplus.values()) / MEASURED:.1f} "
                             f"units per frame, single shares {min(errors.values()):+.2%} to "
                             f"{max(errors.values()):+.2%} off their weight")
            if abs(errors[worst]) > SHARE_TARGET:
                problems.append(f"{tier} T-CONT {worst} share {errors[worst]:+.2%} off its weight, "
                                f"target {SHARE_TARGET:.0%}")

            # Weight groups, guaranteed and not apart
            by_index = {spec.index: spec for spec in members}
            _, _, group_errors = group_share_errors(
                surplus, weights,
                lambda index: (by_index[index].entry.weight, guaranteed(by_index[index])))
            for (weight, holder), error in sorted(group_errors.items()):
                self.logger.info(f"{tier} weight {weight}, {'guaranteed' if holder else 'others'}: "
                                 f"{error:+.2%} off the weights")
            worst_group = max(group_errors.values(), key=abs)
            if abs(worst_group) > SHARE_TARGET:
                problems.append(f"{tier} group share {worst_group:+.2%} off the weights, target "
                                f"{SHARE_TARGET:.0%}")

        # Check once every figure is in the log
        self.scoreboard.check(min(records) == params.records,
                              f"stimulus: records did not run out in every frame ({min(records)})")
        self.scoreboard.check(not shortfalls, "guarantee missed: " + "; ".join(shortfalls[:4]))
        self.scoreboard.check(not problems, "; ".join(problems))
