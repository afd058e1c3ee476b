"""Guarantee accounting of the commit check at the default capacity."""

import pyuvm

from cqenv import CbrSource, CqBaseTest, TcontSpec
from cqmodel import regs

from top.topcommon import check_states

PERIOD = 4000
ONUS = 6
PER_ONU = 2
FRAMES = 10
IRQ_GUARANTEE_DROP = 1 << 6


def guarantee_specs(rng, params, gaps_charged, surplus=0, onus=ONUS, first_alloc_id=0x300):
    """Fixed and assured figures on `onus` ONUs that sum to the frame less the charged overhead,
    plus `surplus` units."""
    room = params.frame - onus * gaps_charged + surplus
    count = onus * PER_ONU
    cuts = sorted(rng.sample(range(1, room), count - 1))
    shares = [high - low for low, high in zip([0] + cuts, cuts + [room])]
    specs = []
    for number, share in enumerate(shares):
        onu = number // PER_ONU
        fixed_size = 0
        interval = 1
        if number % 2 == 0:
            interval = rng.randrange(1, 9)
            fixed_size = min(share // 2, params.max_grant)
        # A fixed T-CONT's assured part is what its share leaves over the fixed size
        assured = share - fixed_size
        specs.append(TcontSpec(number, first_alloc_id + number, onu, fixed_size=fixed_size,
                               interval=interval, assured=assured, maximum=0,
                               source=CbrSource(max(1, assured))))
    return specs


class GuaranteeBase(CqBaseTest):
    """Commit a guarantee set against the default capacity and reserve, then check that every
    T-CONT gets its fixed size at its interval and its assured figure in every frame."""

    WATCHDOG_CYCLES = 160000
    GAPS = (0, 0, 0, 0)

    def charged(self):
        return max(self.GAPS) + self.params.ploamu

    async def setup(self, specs):
        """Write gaps, ONUs on the largest-gap profile with PLOAM requests, and the shadow bank."""
        profile = max(range(4), key=lambda number: self.GAPS[number])
        onus = sorted({spec.onu for spec in specs})
        await self.regs.write_port(0, regs.GAPS01, self.GAPS[0] | self.GAPS[1] << 16)
        await self.regs.write_port(0, regs.GAPS23, self.GAPS[2] | self.GAPS[3] << 16)
        await self.provision(0, specs, onu_profiles={onu: profile for onu in onus}, ploam=onus)
        await self.regs.read_port(0, regs.GUARANTEE)

    async def commit(self, expect):
        await self.regs.commit(1)
        await self.regs.read(regs.IRQ_STATUS)
        await self.regs.read_counter(0, regs.ASSURED_SCALE)
        model = self.model
        outcome = ("refused" if model.commit_refused & 1 else
                   "scaled" if model.commit_scaled & 1 else "plain")
        self.scoreboard.check(outcome == expect, f"stimulus: the model's check gave {outcome}, "
                                                 f"the case needs {expect}")
        self.logger.info(f"commit {outcome}, assured scale {model.ports[0].pending_scale}")

    def watch(self, specs):
        """Collect the units each alloc-ID gets per list, PLOAMu excluded."""
        self.granted = []
        ploamu = self.params.ploamu

        def collect(port, frame_list, start, end):
            if port != 0 or frame_list.missed:
                return
            units = {}
            for record in frame_list.records:
                units[record.alloc_id] = units.get(record.alloc_id, 0) + record.size - (
                    ploamu if record.ploam else 0)
            self.granted.append((frame_list.frame, units))

        self.scoreboard.list_hooks.append(collect)

    def check_honored(self, specs, scale):
        """Every T-CONT gets its scaled assured figure in every list and its fixed size exactly
        every interval lists."""
        lists = self.granted
        self.scoreboard.check(len(lists) >= FRAMES, f"only {len(lists)} lists collected")
        for spec in specs:
            entry = spec.entry
            assured = (entry.assured * scale) >> 16
            due = []
            for number, (frame, units) in enumerate(lists):
                extra = units.get(entry.alloc_id, 0) - assured
                self.scoreboard.check(extra in (0, entry.fixed_size),
                                      f"list {frame}: alloc-ID {entry.alloc_id} got {assured + extra}, "
                                      f"expected {assured} or {assured + entry.fixed_size}")
                if entry.fixed_size and extra:
                    due.append(number)
            if entry.fixed_size:
                interval = entry.fixed_interval + 1
                spacing = {later - earlier for earlier, later in zip(due, due[1:])}
                self.scoreboard.check(due and due[0] < interval and spacing <= {interval},
                                      f"alloc-ID {entry.alloc_id} fixed size in lists {due}, "
                                      f"interval {interval}")
        self.logger.info(f"{len(specs)} guarantees honored in each of {len(lists)} lists")

    async def check_no_drop(self):
        await self.regs.read_counter(0, regs.GUARANTEE_DROPS)
        await self.regs.read_counter(0, regs.DEFERRED_BURSTS)
        status = await self.regs.read(regs.IRQ_STATUS)
        self.scoreboard.check(not status & IRQ_GUARANTEE_DROP, "guarantee drop raised")

    async def run_frames(self, specs, scale):
        self.watch(specs)
        if not self.env.sync.periods:
            self.start_syncs({0: PERIOD}, {})
        while len(self.granted) < FRAMES:
            await self.frames(0, 1)
        self.check_honored(specs, scale)
        await self.check_no_drop()
        await check_states(self, 0, [spec.index for spec in specs])
        await self.check_counters(0)


class GuaranteeInside(GuaranteeBase):
    """Fixed and assured figures that fill the frame exactly with the charged overhead: the check
    passes unscaled and every guarantee is honored in every frame."""

    SEED = 141

    async def body(self):
        specs = guarantee_specs(self.rng, self.params, self.charged())
        self.logger.info(f"{len(specs)} T-CONTs on {ONUS} ONUs, "
                         f"{sum(spec.entry.fixed_size + spec.entry.assured for spec in specs)} "
                         f"units of guarantees, {ONUS * self.charged()} charged overhead")
        await self.setup(specs)
        await self.commit("plain")
        await self.enable(0)
        await self.run_frames(specs, 65536)


class GuaranteeOutsideScaled(GuaranteeBase):
    """One assured unit more than the frame holds: the assured figures are scaled, and the scaled
    guarantees are honored in every frame."""

    SEED = 142

    async def body(self):
        specs = guarantee_specs(self.rng, self.params, self.charged(), surplus=1)
        await self.setup(specs)
        await self.commit("scaled")
        await self.enable(0)
        await self.run_frames(specs, self.model.ports[0].pending_scale)


class GuaranteeOutsideRefused(GuaranteeBase):
    """Fixed sizes alone that fill the frame with the charged overhead pass; one fixed unit more
    is refused and the committed bank stays in force. A guaranteed T-CONT on one more ONU is
    refused as well, while a best-effort T-CONT on one more ONU is charged nothing."""

    SEED = 143

    async def body(self):
        params = self.params
        charged = self.charged()
        room = params.frame - ONUS * charged
        specs = []
        for onu in range(ONUS):
            size = room // ONUS + (1 if onu < room % ONUS else 0)
            specs.append(TcontSpec(onu, 0x340 + onu, onu, fixed_size=size, interval=1 + onu % 3,
                                   source=CbrSource(size // 2)))
        await self.setup(specs)
        await self.commit("plain")
        await self.enable(0)
        self.start_syncs({0: PERIOD}, {})
        await self.frames(0, 2)

        # One fixed unit over
        await self.settle(0)
        specs[0].entry.fixed_size += 1
        result = await self.regs.shadow_write(0, specs[0].index, specs[0].entry)
        self.scoreboard.check(result == 0, f"shadow write answered {result}")
        await self.commit("refused")
        specs[0].entry.fixed_size -= 1
        await self.regs.shadow_write(0, specs[0].index, specs[0].entry)

        # A guaranteed T-CONT on a new ONU, then the same T-CONT best-effort only
        await self.settle(0)
        extra = TcontSpec(ONUS, 0x340 + ONUS, ONUS, assured=1, maximum=0, source=CbrSource(1))
        await self.provision(0, [extra], onu_profiles={ONUS: 0}, ploam=(ONUS,))
        await self.commit("refused")
        extra.entry.assured = 0
        extra.entry.maximum = 10
        await self.regs.shadow_write(0, extra.index, extra.entry)
        await self.commit("plain")
        self.logger.info("refusals leave the committed bank in force")
        await self.run_frames(specs, 65536)


class GuaranteeInsideGaps(GuaranteeInside):
    """As GuaranteeInside with burst-profile gaps, every ONU on the largest-gap profile."""

    SEED = 144
    GAPS = (40, 64, 100, 128)


class GuaranteeOutsideScaledGaps(GuaranteeOutsideScaled):
    """As GuaranteeOutsideScaled with burst-profile gaps."""

    SEED = 145
    GAPS = (40, 64, 100, 128)


for _case in (GuaranteeInside, GuaranteeOutsideScaled, GuaranteeOutsideRefused, GuaranteeInsideGaps,
              GuaranteeOutsideScaledGaps):
    pyuvm.test()(_case)
