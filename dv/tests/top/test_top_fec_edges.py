"""Bursts with FEC trimmed at the frame end, and commit checks with FEC near the capacity edges."""

import pyuvm

from cqenv import CbrSource, CqBaseTest, TcontSpec
from cqenv.profiles import VARIANT_50G, shift_max
from cqmodel import regs

from top.profilecommon import (LAYOUT_EVENTS, BurstWatch, check_figures, check_outcome,
                               event_line, profile_port, require_events, require_profile_input,
                               scale_sources, shift_events, vary_between)

PERIOD = 4000
CYCLE_LOG2 = 1
LARGEST = 0xFFFF

# Every profile with FEC: each rate shift of the variant, and gaps from small to a twentieth of
# the frame, so that a burst often finds too little room before the frame end
TRIM_PROFILES = {0: [(0, 1)] * 4, 1: [(0, 1)] * 4,
                 VARIANT_50G: [(0, 1), (1, 1), (2, 1), (2, 1)]}
TRIM_GAPS = {0: (16, 96, 200, 1944), 1: (8, 48, 100, 972), VARIANT_50G: (16, 96, 240, 2430)}

# Guaranteed units a frame asked for, as a share of the frame
TRIM_LOAD = 1.3

# Clock cycles that the register writes between two computations take at most
VARY_CYCLES = 400

# Commit checks: groups of back-to-back commits, and the edge each one is built for
COMMIT_GROUPS = 10
BACK_TO_BACK = 4
EDGES = ("fits", "fits above", "scaled by one", "scaled", "scaled to zero", "refused by one")


def overfull_population(rng, params, load=TRIM_LOAD, first_alloc_id=0x600):
    """Every T-CONT of the port guaranteed, its adjacent T-CONTs on one ONU, asking together for
    `load` frames of units a frame: a third with fixed sizes every one or two frames, the rest
    assured figures, each 0.3 to 1.7 times its even share."""
    share = params.frame * load / params.tconts
    specs = []
    for index in range(params.tconts):
        onu = index * params.onus // params.tconts
        figure = max(1, int(share * rng.uniform(0.3, 1.7)))
        if rng.random() < 1 / 3:
            interval = rng.randint(1, 2)
            spec = TcontSpec(index, first_alloc_id + index, onu, fixed_size=figure * interval,
                             interval=interval, source=CbrSource(figure))
        else:
            spec = TcontSpec(index, first_alloc_id + index, onu, assured=figure, maximum=figure,
                             source=CbrSource(figure))
        specs.append(spec)
    return specs


@pyuvm.test()
class TrimsEveryFrame(CqBaseTest):
    """Two ports, one per engine, whose guaranteed T-CONTs ask for more than the frame, every
    profile with FEC at each rate shift of the variant and gaps up to a twentieth of the frame, so
    that in almost every list a burst with FEC reaches the frame end and is trimmed, at a changing
    place in its codewords, or finds too little room and is deferred. Between every two
    computations PLOAM requests change and, in most frames, a quiet window of random place and
    length is armed, some running past the frame end. Every list is compared with the model and
    its invariants checked; the model's counts of trims per rate shift, with a PLOAMu and with a
    quiet window, and of deferrals for too little room are printed and must be reached."""

    SEED = 461
    LISTS = 150
    REPORT_EVERY = 10
    WATCHDOG_CYCLES = 1200000

    async def body(self):
        require_profile_input(self)
        params = self.params
        profiles = TRIM_PROFILES[params.variant]
        gaps = TRIM_GAPS[params.variant]
        setups = {}
        for port in (0, params.num_ports // 2):
            specs = overfull_population(self.rng, params, first_alloc_id=0x600 + 0x100 * port)
            onu_profiles = {onu: self.rng.randrange(4) for onu in range(params.onus)}
            ploam = {onu for onu in range(params.onus) if self.rng.random() < 0.5}
            scale_sources(params, specs, lambda onu: profiles[onu_profiles[onu]][0])
            await profile_port(self, port, specs, profiles, gaps, onu_profiles, ploam=ploam,
                               capacity=LARGEST)
            refused = await self.regs.read(regs.COMMIT_REFUSED) >> port & 1
            self.scoreboard.check(not refused, f"stimulus: port {port} commit refused")
            setups[port] = (onu_profiles, ploam)
        watch = BurstWatch(self, setups)
        self.start_syncs({port: PERIOD for port in setups}, {})
        for done in range(1, self.LISTS + 1):
            await self.frames_all(list(setups), 1)
            await vary_between(self, setups, VARY_CYCLES, toggles=2,
                               longest=params.frame // 4)
            if done % self.REPORT_EVERY == 0:
                self.logger.info(f"{done} of {self.LISTS} lists: "
                                 f"{event_line(self, LAYOUT_EVENTS)}")
        lists = self.LISTS * len(setups)
        wanted = {"fec_trim": lists * 3 // 4, "fec_trim_ploam": lists // 8,
                  "fec_trim_quiet": lists // 2, "fec_late_deferral": lists // 40}
        wanted.update(shift_events(params, profiles, "fec_trim", lists // 20))
        require_events(self, wanted)
        watch.reached("a record placed after a whole codeword", watch.parity_records > 0)
        for port in setups:
            await self.check_counters(port)


def guarantee_share(params):
    """Even share of the guaranteed T-CONTs of a port in 60% of the frame."""
    return params.frame * 3 // (5 * 2 * params.onus)


def guaranteed_population(rng, params, first_alloc_id):
    """Guaranteed T-CONTs, two adjacent ones on each ONU, with assured figures of 0.2 to 1.8 times
    their share of 60% of the frame, fixed sizes on a third of them, and on one ONU an assured
    figure of five shares, so the FEC term of that ONU's overhead is large."""
    share = guarantee_share(params)
    specs = []
    count = 2 * params.onus
    large = rng.randrange(count)
    for index in range(count):
        fixed = int(share * rng.uniform(0.2, 1.0)) if index % 3 == 0 else 0
        assured = 5 * share if index == large else int(share * rng.uniform(0.2, 1.8))
        specs.append(TcontSpec(index, first_alloc_id + index, index // 2, fixed_size=fixed,
                               interval=rng.randint(1, 4), assured=assured, maximum=assured + 500,
                               weight=rng.randint(1, 20), source=CbrSource(assured + fixed)))
    return specs


def random_profiles(rng, variant):
    """Four (rate shift, FEC enable) pairs, most with FEC, each shift the variant takes."""
    return [(rng.randint(0, shift_max(variant)), int(rng.random() < 0.75)) for _ in range(4)]


@pyuvm.test()
class CommitsNearCapacity(CqBaseTest):
    """Both ports with guaranteed ONUs on FEC profiles of random rate shifts and gaps, one ONU of
    each port holding a large assured figure. In each of ten groups, a few shadow entries and ONU
    profile indices change, both ports are committed together, and then a chain of commits
    alternates between the ports back to back: each port's new profile set, gaps and capacity
    are written while the other port's check runs, and its commit lands one clock cycle before,
    in or one after the cycle in which that check's results appear, or after reads across the
    end of that check. Each capacity sits at an edge: fits exactly or above, scaled by one unit,
    scaled inside, scaled to zero, or refused by one unit. A profile write lands inside some
    checks and waits for the next one. Every register read is compared with the model, and each
    outcome also with the figures worked out from the specification; the last commit of a group
    takes effect at the next boundary, where ASSURED_SCALE and the lists follow the model."""

    SEED = 462
    WATCHDOG_CYCLES = 600000

    async def body(self):
        require_profile_input(self)
        params = self.params
        ports = (0, params.num_ports // 2)
        state = {}
        for port in ports:
            specs = guaranteed_population(self.rng, params, 0x700 + 0x100 * port)
            profiles = random_profiles(self.rng, params.variant)
            onu_profiles = {onu: self.rng.randrange(4) for onu in range(params.onus)}
            ploam = [onu for onu in range(params.onus) if self.rng.random() < 0.5]
            scale_sources(params, specs, lambda onu: profiles[onu_profiles[onu]][0])
            await profile_port(self, port, specs, profiles, (20, 40, 60, 80), onu_profiles,
                               ploam=ploam, cycle_log2=CYCLE_LOG2, capacity=LARGEST)
            state[port] = (specs, onu_profiles)
        watch = BurstWatch(self, ports)
        self.start_syncs({port: PERIOD for port in ports}, {ports[1]: PERIOD // 3})
        await self.frames_all(list(ports), 2)
        self.outcomes = {}
        self.landings = {}
        self.delay = None
        self.inside = 0
        for group in range(COMMIT_GROUPS):
            await self.change_tables(state)
            built = {port: await self.prepare_edge(port, *state[port]) for port in ports}
            cycle = await self.regs.commit(sum(1 << port for port in ports), wait=False)
            await self.read_across(cycle)
            await self.check_built(built, state)
            port = self.rng.choice(ports)
            built = {port: await self.prepare_edge(port, *state[port])}
            cycle = await self.regs.commit(1 << port, wait=False)
            await self.write_inside(port, cycle)
            for _ in range(BACK_TO_BACK):
                other = ports[1] if port == ports[0] else ports[0]
                following = {other: await self.prepare_edge(other, *state[other])}
                cycle_next = await self.follow(cycle, 1 << other)
                await self.write_inside(other, cycle_next)
                await self.check_built(built, state)
                port, built, cycle = other, following, cycle_next
            await self.ticker.until(cycle + params.check_cycles + 1)
            await self.check_built(built, state)
            self.logger.info(f"group {group + 1} of {COMMIT_GROUPS}: outcomes {self.outcomes}, "
                             f"commits landed at {self.landings} clock cycles from the end of "
                             f"the check before")

            # The last commits of the group take effect at the next boundary
            await self.frames_all(list(ports), (1 << CYCLE_LOG2) + 1)
            for port in ports:
                await self.regs.read_counter(port, regs.ASSURED_SCALE)
            await self.regs.read(regs.IRQ_STATUS)
            await self.regs.write(regs.IRQ_STATUS, 0x18)
        for outcome in ("fits", "scaled", "refused"):
            self.scoreboard.check(self.outcomes.get(outcome, 0) >= 3,
                                  f"stimulus: commit outcomes {self.outcomes}")
        for offset in (-1, 0, 1):
            self.scoreboard.check(self.landings.get(offset, 0) > 0,
                                  f"stimulus: commits landed at {self.landings} clock cycles "
                                  f"from the end of the check before")
        self.scoreboard.check(self.inside > 0, "stimulus: no profile write inside a check")
        watch.reached("a FEC burst", watch.fec_bursts > 0)
        for port in ports:
            await self.check_counters(port)

    async def change_tables(self, state):
        """Out of every commit window, change a few shadow entries and ONU profile indices."""
        while any(self.model.ports[port].commit_busy for port in state):
            await self.ticker.wait(64)
        for port, (specs, onu_profiles) in state.items():
            for spec in self.rng.sample(specs, 4):
                spec.entry.assured = int(guarantee_share(self.params) * self.rng.uniform(0.2, 1.8))
                spec.entry.maximum = spec.entry.assured + 500
                result = await self.regs.shadow_write(port, spec.index, spec.entry)
                self.scoreboard.check(result == 0, f"shadow write answered {result}")
            for onu in self.rng.sample(sorted(onu_profiles), 3):
                onu_profiles[onu] = self.rng.randrange(4)
                result = await self.regs.onu_write(port, onu, profile=onu_profiles[onu])
                self.scoreboard.check(result == 0, f"ONU {onu} write answered {result}")

    async def prepare_edge(self, port, specs, onu_profiles):
        """Write a new shadow profile set, gaps and a capacity at a random edge for `port`;
        return the outcome the capacity is built for and the capacity."""
        params = self.params
        await self.regs.write_profiles(port, random_profiles(self.rng, params.variant))
        await self.regs.write_gaps(port, [self.rng.randint(0, 300) for _ in range(4)])
        shadow = self.scoreboard.profiles.shadow(port)
        _, _, overhead = check_figures(params, shadow, onu_profiles, specs, LARGEST)
        fixed = sum(spec.entry.fixed_size for spec in specs)
        assured = sum(spec.entry.assured for spec in specs)
        edge = self.rng.choice(EDGES)
        capacity = {
            "fits": fixed + overhead + assured,
            "fits above": fixed + overhead + assured + self.rng.randint(1, 200),
            "scaled by one": fixed + overhead + assured - 1,
            "scaled": fixed + overhead + self.rng.randint(1, assured - 1),
            "scaled to zero": fixed + overhead,
            "refused by one": fixed + overhead - 1,
        }[edge]
        self.scoreboard.check(0 <= capacity <= LARGEST,
                              f"stimulus: capacity {capacity} for {edge} out of range")
        await self.regs.write_port(port, regs.GUARANTEE, capacity | 32 << 16)
        return edge.split()[0], capacity

    async def read_across(self, cycle):
        """Read the commit registers from three clock cycles before the end of the check that
        started in `cycle` to after it."""
        await self.regs.read(regs.COMMIT_PENDING)
        await self.ticker.until(cycle + self.params.check_cycles - 3)
        for address in (regs.COMMIT_PENDING, regs.COMMIT_REFUSED, regs.COMMIT_SCALED,
                        regs.COMMIT_PENDING):
            await self.regs.read(address)

    async def follow(self, cycle, port_set):
        """Commit `port_set` after the check that started in `cycle`: after reads across its end,
        or landing one clock cycle before, in or after the cycle of its results. A commit that
        lands while the check runs is ignored, as the next read shows, and is written again.
        Return the cycle of the commit that started a check."""
        end = cycle + self.params.check_cycles
        if self.rng.random() < 0.25:
            await self.read_across(cycle)
            return await self.regs.commit(port_set, wait=False)
        offset = self.rng.choice((-1, 0, 1))
        if self.delay is not None:
            await self.ticker.until(end + offset - self.delay)
        issued = self.ticker.cycle
        landed = await self.regs.commit(port_set, wait=False)
        self.delay = landed - issued
        self.landings[landed - end] = self.landings.get(landed - end, 0) + 1
        await self.regs.read(regs.COMMIT_PENDING)
        if landed >= end:
            return landed
        await self.ticker.until(end + 1)
        return await self.regs.commit(port_set, wait=False)

    async def write_inside(self, port, cycle):
        """In half the checks, write a new profile set of `port` right after its commit in
        `cycle`, inside the check, where it must wait for the next commit."""
        if self.rng.random() < 0.5:
            return
        _, landed = await self.regs.write_profiles(port, random_profiles(self.rng,
                                                                         self.params.variant))
        self.inside += 1
        self.scoreboard.check(cycle < landed < cycle + self.params.check_cycles,
                              f"stimulus: a profile write meant for the check of cycle {cycle} "
                              f"landed in cycle {landed}")

    async def check_built(self, built, state):
        """Compare each port's outcome with the one its capacity was built for."""
        for port, (expect, capacity) in built.items():
            specs, onu_profiles = state[port]
            await check_outcome(self, port, expect, specs, onu_profiles, capacity)
            self.outcomes[expect] = self.outcomes.get(expect, 0) + 1
