"""Surplus rounds of one computation."""

from collections import deque

from . import fec
from .charges import PlainCharge

NA = 0
BE = 1
TIERS = (NA, BE)
TIER_NAMES = ("non-assured", "best-effort")

DEFICIT_W = 24
DEFICIT_MIN = -(1 << (DEFICIT_W - 1))
DEFICIT_MAX = (1 << (DEFICIT_W - 1)) - 1
DEFICIT_ONE = 256
WEIGHT_ONE = 256


def saturate(value):
    return min(max(value, DEFICIT_MIN), DEFICIT_MAX)


def records_for(grant, split):
    return -(-grant // split)


class Claim:
    """One active T-CONT from the estimate pass to the placement pass."""

    def __init__(self, index, onu, weight, grant, records, residual, deficit):
        self.index = index
        self.onu = onu
        self.weight = weight
        self.grant = grant
        self.records = records
        self.residual = list(residual)
        self.deficit = list(deficit)
        self.given = [0, 0]
        self.hungry = [residual[tier] > 0 and weight > 0 for tier in TIERS]
        self.unmet = [False, False]
        self.refused = [False, False]
        self.active = True
        self.factor = WEIGHT_ONE

    def room(self, split):
        """Units that fit the records it holds."""
        return self.records * split - self.grant

    def __repr__(self):
        return (f"Claim(index={self.index}, onu={self.onu}, w={self.weight}, Gt={self.grant}, "
                f"Rt={self.records}, L={self.residual}, D={self.deficit}, S={self.given})")


class RoundEvents:
    """Rare cases of one round, added to a Counter for the tests to report; they change nothing.

    * ``fec_shortfall``: a T-CONT of an ONU with FEC is given less than it would take because
      ``AFFORD_o`` of the allowance binds; ``fec_shortfall_far`` counts those whose allowance
      ``A`` reaches ``r + K_o + P_o``, ``r`` being the room left in the ONU's open codeword,
      and ``fec_shortfall_far_shift_s`` those of ONUs at rate shift ``s``.
      ``fec_shortfall_far_residual`` counts the far shortfalls of a first round whose allowance
      less one codeword's parity, ``A - P_o``, still exceeds the T-CONT's residual in the tier.
    * ``stale_records``: a first-round T-CONT of an ONU with FEC needs extra records that the
      free records covered before the last three T-CONTs ahead of it in visiting order were
      handled, but not at its own turn; ``stale_followers`` counts the T-CONTs of the same ONU
      handled in the three places after such a T-CONT.
    """

    LOOKBACK = 3

    def __init__(self, counter, free):
        self.counter = counter
        self.trail = deque([free] * self.LOOKBACK, maxlen=self.LOOKBACK)
        self.earlier = free
        self.position = 0
        self.stale = deque()

    def enter(self, free):
        """A T-CONT's turn starts with `free` records left."""
        self.position += 1
        self.earlier = self.trail[0]
        self.trail.append(free)

    def decide(self, claim, burst, extra, free):
        if getattr(burst, "fec", 0) and free < extra <= self.earlier:
            self.counter["stale_records"] += 1
            self.stale.append((self.position, claim.onu))

    def leave(self, claim, branch):
        while self.stale and self.stale[0][0] < self.position - self.LOOKBACK:
            self.stale.popleft()
        if branch != "passed" and any(onu == claim.onu and position < self.position
                                      for position, onu in self.stale):
            self.counter["stale_followers"] += 1

    def short(self, burst, target, affordable, allowance, residual=None):
        """`target` units wanted, `affordable` of them paid for by `allowance`; `residual` is the
        T-CONT's residual in a first round."""
        if not getattr(burst, "fec", 0) or affordable >= target:
            return
        self.counter["fec_shortfall"] += 1
        block, parity = fec.codeword(burst.variant, burst.shift)
        room = -(-burst.total // block) * block - burst.total
        if allowance >= room + block + parity:
            self.counter["fec_shortfall_far"] += 1
            self.counter[f"fec_shortfall_far_shift_{burst.shift}"] += 1
            if residual is not None and allowance - parity > residual:
                self.counter["fec_shortfall_far_residual"] += 1


class RoundOutcome:
    def __init__(self, ran, capacity, free, later_weight=0, first_unmet=None, quantum=0,
                 charged=0, later_factored=0):
        self.ran = ran
        self.capacity = capacity
        self.free = free
        self.later_weight = later_weight
        self.later_factored = later_factored
        self.first_unmet = first_unmet
        self.quantum = quantum
        self.charged = charged

    def __repr__(self):
        return (f"RoundOutcome(ran={self.ran}, C={self.capacity}, Fr={self.free}, "
                f"later W={self.later_weight}, first unmet={self.first_unmet}, q={self.quantum}, "
                f"charged={self.charged})")


def quantum_of(capacity, weight_sum, factored=False):
    """q of a round; a factored weight sum is in 1/256 weight units."""
    if factored:
        return capacity * DEFICIT_ONE * WEIGHT_ONE // weight_sum
    return capacity * DEFICIT_ONE // weight_sum


class Round:
    """One surplus round with quantum `quantum`, fed one T-CONT at a time in visiting order.

    `holding` is the set of ONUs holding records and grows with every taking;
    `charge(onu)` is the gap and PLOAMu an ONU adds when it first takes a record.
    `bursts(onu)`, when given, replaces it with the ONU's OnuBurst, whose open
    charge, cost and AFFORD follow its profile and running data total.
    `charged` sums the charges of a first round's takings, `fraction` is a
    later round's running remainder. `events`, when given, is a Counter that the
    round adds its rare cases to (see RoundEvents); they change no result.
    """

    def __init__(self, tier, later, capacity, free, quantum, holding, charge, split, bursts=None,
                 events=None):
        self.tier = tier
        self.later = later
        self.capacity = capacity
        self.free = free
        self.quantum = quantum
        self.holding = holding
        self.charge = charge
        self.split = split
        self.later_weight = 0
        self.later_factored = 0
        self.first_unmet = None
        self.branch = None
        self.charged = 0
        self.fraction = 0
        self.bursts = bursts
        self.plain = {}
        self.events = RoundEvents(events, free) if events is not None else None

    def burst(self, onu):
        if self.bursts is not None:
            return self.bursts(onu)
        if onu not in self.plain:
            self.plain[onu] = PlainCharge(self.charge, onu)
        return self.plain[onu]

    def visit(self, claim):
        """Handle one T-CONT; return its given units (0 when the round passes it over)."""
        self.branch = "passed"
        if self.later:
            return self._later(claim)
        if self.events is None:
            return self._first(claim)
        self.events.enter(self.free)
        given = self._first(claim)
        self.events.leave(claim, self.branch)
        return given

    def _first(self, claim):
        tier = self.tier
        split = self.split
        residual = claim.residual[tier]
        if not claim.active or residual <= 0 or claim.weight <= 0:
            return 0

        # Credit and wanted units
        credit = claim.deficit[tier] + self.quantum * claim.weight
        want = min(max(credit, 0) >> 8, residual, 3 * split - claim.grant)
        extra = records_for(claim.grant + want, split) - claim.records

        # Take records, fill held records, or refuse
        events = self.events
        if want == 0:
            given = 0
            self.branch = "want_zero"
        else:
            burst = self.burst(claim.onu)
            onu_charge = 0 if claim.onu in self.holding else burst.open()
            allowance = self.capacity - onu_charge
            affordable = burst.afford(allowance) if allowance >= 0 else 0
            if events is not None:
                events.decide(claim, burst, extra, self.free)
            if extra <= self.free and affordable > 0:
                if events is not None:
                    events.short(burst, want, affordable, allowance, residual)
                given = min(want, affordable)
                self.capacity = allowance - burst.cost(given)
                burst.grow(given)
                self.charged += onu_charge
                self.free -= extra
                self.holding.add(claim.onu)
                self.branch = "took"
            elif claim.records > 0:
                if events is not None:
                    events.short(burst, min(want, claim.room(split)), burst.afford(self.capacity),
                                 self.capacity, residual)
                given = min(want, claim.room(split), burst.afford(self.capacity))
                self.capacity -= burst.cost(given)
                burst.grow(given)
                self.branch = "filled"
            else:
                given = 0
                claim.refused[tier] = True
                self.branch = "refused_records" if extra > self.free else "refused_charge"

        # Book the units
        claim.grant += given
        claim.records = records_for(claim.grant, split)
        claim.residual[tier] = residual - given
        claim.given[tier] += given
        if claim.residual[tier] == 0:
            claim.deficit[tier] = 0
        else:
            claim.deficit[tier] = saturate(credit - given * DEFICIT_ONE)
        if given < want:
            claim.unmet[tier] = True
            if self.first_unmet is None:
                self.first_unmet = claim.index

        # Candidate of the later round
        if claim.records > 0 and claim.residual[tier] > 0 and claim.grant < claim.records * split:
            self.later_weight += claim.weight
            self.later_factored += claim.weight * claim.factor
        return given

    def _later(self, claim):
        tier = self.tier
        residual = claim.residual[tier]
        if not claim.active or claim.weight <= 0 or claim.records <= 0 or residual <= 0 \
                or claim.grant >= claim.records * self.split:
            return 0
        share = self.fraction + self.quantum * claim.weight
        self.fraction = share & (DEFICIT_ONE - 1)
        burst = self.burst(claim.onu)
        if self.events is not None:
            self.events.short(burst, min(share >> 8, residual, claim.room(self.split)),
                              burst.afford(self.capacity), self.capacity)
        given = min(share >> 8, residual, claim.room(self.split), burst.afford(self.capacity))
        self.branch = "later"
        self.capacity -= burst.cost(given)
        burst.grow(given)
        claim.grant += given
        claim.residual[tier] = residual - given
        claim.given[tier] += given
        if claim.residual[tier] == 0:
            claim.deficit[tier] = 0
        else:
            claim.deficit[tier] = saturate(claim.deficit[tier] - given * DEFICIT_ONE)
        return given


def run_round(claims, tier, later, capacity, free, weight_sum, holding, charge, split,
              last_charges=0, bursts=None, factored=False, events=None):
    """Run one round over `claims` in visiting order if it runs (C > 0 and W > 0).

    A first round's quantum leaves out `last_charges`, the charges of the tier's
    first round in the port's previous computation. With `factored` the weight sum
    carries the cost factors, in 1/256 weight units.
    """
    if capacity <= 0 or weight_sum <= 0:
        return RoundOutcome(False, capacity, free)
    base = capacity if later else max(capacity - last_charges, 0)
    quantum = quantum_of(base, weight_sum, factored)
    step = Round(tier, later, capacity, free, quantum, holding, charge, split, bursts, events)
    for claim in claims:
        step.visit(claim)
    return RoundOutcome(True, step.capacity, step.free, step.later_weight, step.first_unmet,
                        quantum, step.charged, step.later_factored)


def first_round(claims, tier, capacity, free, weight_sum, holding, charge, split, last_charges=0,
                bursts=None, factored=False, events=None):
    """Run NA1 or BE1 over `claims` in visiting order."""
    return run_round(claims, tier, False, capacity, free, weight_sum, holding, charge, split,
                     last_charges, bursts, factored, events)


def later_round(claims, tier, capacity, free, weight_sum, split, bursts=None, factored=False,
                events=None):
    """Run NA2 or BE2 over `claims` in visiting order; it fills held records only."""
    return run_round(claims, tier, True, capacity, free, weight_sum, set(), None, split,
                     bursts=bursts, factored=factored, events=events)


def visiting_order(claims, pointer, tconts):
    """Claims keyed by local index, in the order pointer, pointer + 1, ... modulo `tconts`."""
    return [claims[(pointer + step) % tconts] for step in range(tconts)
            if (pointer + step) % tconts in claims]


def surplus_rounds(claims, capacity, free, pointers, holding, charge, split, tconts,
                   last_charges=(0, 0), bursts=None, events=None):
    """Run NA1, NA2, BE1 and BE2; return (C, Fr, new pointers, outcomes of the four rounds).

    `claims` maps local index to Claim, `pointers` holds the NA and BE start pointers and
    `last_charges` the charges of each tier's first round in the port's previous computation.
    The charges of this computation are in the outcomes of the first rounds. The weight sums
    carry each claim's cost factor, and `bursts(onu)` gives the ONU's OnuBurst when the
    charges follow its profile. `events` is an optional Counter of the rare cases of RoundEvents.
    """
    pointers = list(pointers)
    outcomes = []
    for tier in TIERS:
        weight_sum = sum(claim.weight * claim.factor for claim in claims.values()
                         if claim.hungry[tier])
        order = visiting_order(claims, pointers[tier], tconts)
        first = first_round(order, tier, capacity, free, weight_sum, holding, charge, split,
                            last_charges[tier], bursts, True, events)
        capacity, free = first.capacity, first.free
        if first.first_unmet is not None:
            pointers[tier] = first.first_unmet

        # The later round visits from the pointer the first round left
        order = visiting_order(claims, pointers[tier], tconts)
        later = later_round(order, tier, capacity, free, first.later_factored, split, bursts, True,
                            events)
        capacity = later.capacity
        outcomes.extend([first, later])
    return capacity, free, pointers, outcomes
