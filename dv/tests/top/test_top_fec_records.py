"""Surplus rounds with FEC when the free records or the capacity run out."""

import pyuvm

from cqenv import CbrSource, CqBaseTest, TcontSpec
from cqenv.env import longest_computation
from cqenv.profiles import VARIANT_50G
from cqenv.reports import REPORT_SPACING
from cqmodel import regs

from top.profilecommon import (BurstWatch, event_line, profile_port, require_events,
                               require_profile_input, scale_sources, shift_events, vary_between)
from top.topcommon import FAST_GAINS, check_states

# Reports stay fresh for two DBA cycles
STALENESS = 2
POLL = 64 | 8 << 16 | STALENESS << 24
RESERVE = 32
GAPS = (8, 40, 24, 16)

# FEC at every rate shift of the variant, and one profile without FEC
PROFILES = {0: [(0, 1), (0, 1), (0, 0), (0, 1)], VARIANT_50G: [(0, 1), (1, 1), (2, 1), (0, 0)]}

# Shares of the T-CONTs that hold a guaranteed record and that have a small non-assured figure,
# and runs of adjacent T-CONTs that start with two heavy ones
HOLDER_SHARE = 0.35
SMALL_NONASSURED_SHARE = 0.8
HEAVY_RUNS = 6
HEAVY_PER_RUN = 2
HEAVY_WEIGHT = 255

# Clock cycles that the register writes between two computations take at most
VARY_CYCLES = 400

# Reports a port sends between two computations, the list after which they start, and the clock
# cycles they leave before the next sync
REPORT_BATCH = 128
REPORT_FROM = 2
REPORT_ROOM = 100


def records_population(rng, params, first_alloc_id=0x400):
    """Every T-CONT of the port backlogged, in runs of 1 to 8 adjacent T-CONTs per ONU, with
    weights of 1 or 2. About a third hold a guaranteed record through a small assured figure, and
    most have a small non-assured figure, so the free records run out in the non-assured first
    round and the T-CONTs of an ONU behind the one that found none may still fill their held
    records. A few runs start with two heavy T-CONTs of weight 255 and large non-assured
    figures: while the records run out before their turn they are refused and keep their
    credit, and when their turn comes they ask for more than the capacity left. Every T-CONT is
    status-reporting."""
    runs = []
    while sum(runs) < params.tconts:
        runs.append(min(rng.randint(1, 8), params.tconts - sum(runs)))
    heavy = set(rng.sample([number for number, run in enumerate(runs) if run >= HEAVY_PER_RUN],
                           HEAVY_RUNS))
    specs = []
    for number, run in enumerate(runs):
        for place in range(run):
            index = len(specs)
            assured = 0
            weight = rng.randint(1, 2)
            nonassured = rng.randint(5, 60) if rng.random() < SMALL_NONASSURED_SHARE else 0
            if number in heavy and place < HEAVY_PER_RUN:
                maximum = rng.randint(30000, 60000)
                weight = HEAVY_WEIGHT
                nonassured = maximum
            elif rng.random() < HOLDER_SHARE:
                assured = rng.randint(8, 60)
                maximum = assured + rng.randint(50, 400)
            else:
                maximum = rng.choice((rng.randint(50, 400), rng.randint(400, 3000)))
            specs.append(TcontSpec(index, first_alloc_id + index, number % params.onus,
                                   assured=assured, maximum=maximum, nonassured=nonassured,
                                   weight=weight, reporting=1,
                                   source=CbrSource(2 * maximum + 100)))
    return specs


@pyuvm.test()
class RecordsAndCapacityOut(CqBaseTest):
    """Two ports, one per engine, on ONUs with FEC at every rate shift of the build, every T-CONT
    backlogged, several T-CONTs of one ONU adjacent in T-CONT order and a third of them holding
    guaranteed records. The free records run out inside a first surplus round in most lists,
    and in the others heavy T-CONTs that waited for a record run the capacity out, so some ONU's
    shortfall reaches past the codeword after its open one. Every T-CONT reports its backlog
    once in the first lists, so its demand starts from its maximum. Between every two
    computations PLOAM requests change and a quiet window of random place and length is armed.
    Every list is compared with the model and its invariants checked; the model's counts of
    these cases are printed and must be reached."""

    SEED = 451
    LISTS = 60
    REPORT_EVERY = 6

    @property
    def WATCHDOG_CYCLES(self):
        return (self.LISTS + 10) * self.period(self.params) + 200 * self.params.tconts

    @staticmethod
    def period(params):
        """The longest computation, with room after it for the writes that vary the stimulus."""
        return longest_computation(params) + VARY_CYCLES + 300

    async def body(self):
        require_profile_input(self)
        params = self.params
        self.scoreboard.check(params.tconts >= 2 * params.records,
                              f"stimulus: {params.tconts} T-CONTs a port cannot run out of "
                              f"{params.records} free records")
        profiles = PROFILES[params.variant]
        populations = {port: records_population(self.rng, params)
                       for port in (0, params.num_ports // 2)}
        fec_profiles = [number for number, (_, fec) in enumerate(profiles) if fec]
        setups = {}
        for port, specs in populations.items():
            onus = sorted({spec.onu for spec in specs})
            onu_profiles = {onu: self.rng.choice(fec_profiles * 2 + [3]) for onu in onus}

            # Spread the ONUs of heavy T-CONTs over the FEC profiles, so each rate shift has some
            heavy = sorted({spec.onu for spec in specs if spec.entry.weight == HEAVY_WEIGHT})
            for number, onu in enumerate(heavy):
                onu_profiles[onu] = fec_profiles[number % len(fec_profiles)]
            ploam = {onu for onu in onus if self.rng.random() < 0.3}
            scale_sources(params, specs, lambda onu: profiles[onu_profiles[onu]][0])
            await self.regs.write_port(port, regs.POLL, POLL)
            await profile_port(self, port, specs, profiles, GAPS, onu_profiles, ploam=ploam,
                               gains=FAST_GAINS, reserve=RESERVE)
            setups[port] = (onu_profiles, ploam)
            self.logger.info(f"port {port}: {len(specs)} backlogged T-CONTs on {len(onus)} ONUs, "
                             f"{sum(1 for spec in specs if spec.entry.assured)} with guaranteed "
                             f"records, provisioned by cycle {self.ticker.cycle}")
        watch = BurstWatch(self, setups)
        self.start_syncs({port: self.period(params) for port in setups}, {})
        unreported = {port: list(specs) for port, specs in populations.items()}
        for done in range(1, self.LISTS + 1):
            await self.frames_all(list(setups), 1)
            await vary_between(self, setups, VARY_CYCLES)
            if done >= REPORT_FROM:
                self.report_backlogs(unreported)
            if done % self.REPORT_EVERY == 0:
                self.logger.info(f"{done} of {self.LISTS} lists: {event_line(self)}")
                self.logger.info("T-CONTs whose demand is their maximum: " + ", ".join(
                    f"port {port} {self.at_maximum(port, specs)} of {len(specs)}"
                    for port, specs in populations.items()))
        watch.reached("a record placed after a whole codeword", watch.parity_records > 0)
        wanted = {"stale_records": self.LISTS // 2, "stale_followers": self.LISTS // 4,
                  "fec_shortfall_far": self.LISTS // 4}
        wanted.update(shift_events(params, profiles, "fec_shortfall_far", 2))
        require_events(self, wanted)
        for port, specs in populations.items():
            await check_states(self, port, range(0, len(specs), 37))
            await self.check_counters(port)

    def at_maximum(self, port, specs):
        states = self.model.ports[port].state
        return sum(1 for spec in specs if states[spec.index] is not None
                   and states[spec.index].demand >= spec.entry.maximum)

    def report_backlogs(self, unreported):
        """Report the queues of the next REPORT_BATCH T-CONTs of each port that have not reported,
        in 4-byte words, all before the port's next sync.

        A report above the maximum sets the demand and the integral to the maximum, and the PI
        update keeps them there once the report goes stale, because the queue never runs empty.
        Without it a probing T-CONT that gets no grant in a frame falls back to its estimate,
        which has stayed at lo since its state was initialized.
        """
        for port, specs in unreported.items():
            batch = specs[:REPORT_BATCH]
            del specs[:REPORT_BATCH]
            if not batch:
                continue
            queues = self.env.deframer.population(port).tconts
            first = self.ticker.cycle + 10
            reports = [(spec.alloc_id, min(queues[spec.alloc_id].queue, (1 << 24) - 1), 0)
                       for spec in batch]
            self.env.reports.send_many(port, reports, first)
            last = first + REPORT_SPACING * (len(reports) - 1)
            sync = self.env.sync.upcoming(port)
            self.scoreboard.check(last + REPORT_ROOM <= sync,
                                  f"stimulus: port {port} reports run to cycle {last}, within "
                                  f"{REPORT_ROOM} cycles of the sync at {sync}")
            self.logger.info(f"port {port}: {len(reports)} DBRu reports from cycle {first}, "
                             f"{len(specs)} T-CONTs still to report")
