"""Surplus allocator against the model's round function."""

import random
from collections import Counter
from types import SimpleNamespace

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from cqmodel.surplus import BE, DEFICIT_MAX, DEFICIT_MIN, Claim, Round, records_for

SURPLUS_LATENCY = 10
SEEDS = (5, 23, 97)
UNIT_MAX = 65535

# Variant figures: FRAME, SPLIT
VARIANTS = {0: (38880, 16371), 1: (19440, 19427), 2: (48600, 16371)}

OUTPUTS = ("given", "grant", "records", "residual", "deficit", "unmet")

# Cases every random run must reach
CASES = ("took_new_onu", "took_held_onu", "took_short", "refused_charge", "refused_records",
         "filled_held", "want_zero", "met_cleared", "saturated_high", "saturated_low",
         "later_given", "later_debt", "later_room", "later_carry", "passed_over", "inactive")


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


class Tcont:
    """One T-CONT as the unit sees it in one round."""

    def __init__(self, index, active, weight, residual, deficit, grant, onu, charge, fec=0,
                 shift=0, ploam=0):
        self.index = index
        self.active = active
        self.weight = weight
        self.residual = residual
        self.deficit = deficit
        self.grant = grant
        self.onu = onu
        self.charge = charge
        self.fec = fec
        self.shift = shift
        self.ploam = ploam

    def __repr__(self):
        return (f"Tcont(index={self.index}, active={self.active}, w={self.weight}, "
                f"L={self.residual}, D={self.deficit}, Gt={self.grant}, onu={self.onu}, "
                f"charge={self.charge})")


class SurplusBench:
    """Drives the allocator and checks it cycle by cycle against cqmodel.surplus.Round."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.variant = int(dut.VARIANT.value)
        self.onus = int(dut.ONUS_PER_PORT.value)
        self.frame, self.split = VARIANTS[self.variant]
        self.local_w = len(dut.i_index)
        self.deficit_w = len(dut.i_deficit)
        self.count_w = len(dut.i_free_records)
        self.quantum_w = len(dut.i_quantum)
        self.charge_w = len(dut.i_charge)
        self.stage = [None] * (SURPLUS_LATENCY - 1)
        self.result = None
        self.round = None
        self.holding = set()
        self.charges = {}
        self.overhead = 0
        self.granted = {}
        self.loaded = (0, 0)
        self.checked = 0
        self.counts = Counter()
        # The T-CONT inputs, looked up once since every clock cycle drives them
        self.tcont_inputs = SimpleNamespace(**{name: getattr(dut, name) for name in (
            "i_index", "i_active", "i_weight", "i_residual", "i_deficit", "i_grant", "i_records",
            "i_onu", "i_charge", "i_fec", "i_shift", "i_ploam")})

    # Inputs
    def idle_inputs(self):
        dut = self.dut
        for name in ("comp_start", "mark_valid", "load", "round_start", "later", "stall", "valid"):
            getattr(dut, "i_" + name).value = 0
        for name in ("onu", "units", "charge", "fec", "shift", "ploam"):
            getattr(dut, "i_mark_" + name).value = 0
        dut.i_capacity.value = 0
        dut.i_free_records.value = 0
        dut.i_quantum.value = 0
        self.drive(self.random_tcont(0))

    def drive(self, tcont):
        handles = self.tcont_inputs
        handles.i_index.value = tcont.index
        handles.i_active.value = int(tcont.active)
        handles.i_weight.value = tcont.weight
        handles.i_residual.value = tcont.residual
        handles.i_deficit.value = tcont.deficit & ((1 << self.deficit_w) - 1)
        handles.i_grant.value = tcont.grant
        handles.i_records.value = records_for(tcont.grant, self.split)
        handles.i_onu.value = tcont.onu
        handles.i_charge.value = tcont.charge
        handles.i_fec.value = tcont.fec
        handles.i_shift.value = tcont.shift
        handles.i_ploam.value = tcont.ploam

    async def reset(self):
        dut = self.dut
        dut.i_rst_n.value = 0
        self.idle_inputs()
        for _ in range(3):
            await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        assert int(dut.o_valid.value) == 0, "o_valid high in reset"
        dut.i_rst_n.value = 1
        await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)

    # Stimulus
    def random_charge(self):
        rng = self.rng
        pick = rng.random()
        if pick < 0.3:
            return 0
        if pick < 0.85:
            return rng.randint(1, 300)
        return rng.randint(0, (1 << self.charge_w) - 1)

    def random_tcont(self, index, onus=None):
        rng = self.rng
        onus = onus or min(self.onus, 6)
        onu = rng.randrange(onus)
        if rng.random() < 0.4:
            grant = 0
        else:
            grant = rng.choice((rng.randint(1, 2000), rng.randint(1, 3 * self.split),
                                self.split, 2 * self.split, 3 * self.split,
                                self.split - rng.randint(0, 50)))
        residual = rng.choice((0, rng.randint(1, 500), rng.randint(1, 500), rng.randint(1, 5000),
                               rng.randint(1, 5000), rng.randint(1, UNIT_MAX)))
        deficit = rng.choice((0, rng.randint(-3000, 3000), rng.randint(-300000, 300000),
                              rng.randint(DEFICIT_MIN, DEFICIT_MAX), DEFICIT_MAX - rng.randint(0, 5000),
                              DEFICIT_MIN + rng.randint(0, 5000)))
        weight = rng.choice((0, 1, rng.randint(1, 255), rng.randint(1, 255), rng.randint(1, 16), 255))
        return Tcont(index, rng.random() < 0.92, weight, residual, deficit, grant, onu,
                     self.charges.get(onu, 0))

    def random_quantum(self, capacity):
        rng = self.rng
        pick = rng.random()
        if pick < 0.6:
            return capacity * 256 // rng.randint(1, 4000)
        if pick < 0.8:
            return rng.randint(0, 4000)
        return rng.randint(0, (1 << self.quantum_w) - 1)

    # Checks
    def check_outputs(self, advanced):
        dut = self.dut
        valid = int(dut.o_valid.value)
        assert valid == (self.result is not None), f"o_valid {valid} after {self.checked} T-CONTs"
        if self.result is None:
            return
        tcont, want = self.result
        got = dict(given=int(dut.o_given.value), grant=int(dut.o_grant.value),
                   records=int(dut.o_records.value), residual=int(dut.o_residual.value),
                   deficit=signed(int(dut.o_deficit.value), self.deficit_w),
                   unmet=int(dut.o_unmet.value))
        for name in OUTPUTS:
            assert got[name] == want[name], \
                f"o_{name} {got[name]}, expected {want[name]} for {tcont} ({self.describe()})"
        assert int(dut.o_index.value) == tcont.index, f"o_index {int(dut.o_index.value)} for {tcont}"
        if advanced:
            self.checked += 1

    def describe(self):
        step = self.round
        kind = "later" if step.later else "first"
        return f"{kind} round, q {step.quantum}, C {step.capacity}, Fr {step.free}"

    def check_held(self):
        """Held outputs after the last T-CONT of a round."""
        dut = self.dut
        step = self.round
        capacity = int(dut.o_capacity.value)
        free = int(dut.o_free_records.value)
        assert capacity == step.capacity, f"o_capacity {capacity}, expected {step.capacity}"
        assert free == step.free, f"o_free_records {free}, expected {step.free}"
        unmet_any = int(dut.o_unmet_any.value)
        assert unmet_any == int(step.first_unmet is not None), \
            f"o_unmet_any {unmet_any}, expected first unmet {step.first_unmet}"
        if step.first_unmet is not None:
            first = int(dut.o_first_unmet.value)
            assert first == step.first_unmet, f"o_first_unmet {first}, expected {step.first_unmet}"
        if not step.later:
            # Without FEC every weight carries the cost factor 256/256
            weight = int(dut.o_later_weight.value)
            assert weight == 256 * step.later_weight, \
                f"o_later_weight {weight}, expected 256 x {step.later_weight}"
            charged = int(dut.o_charged.value)
            assert charged == step.charged, f"o_charged {charged}, expected {step.charged}"

    # Reference step of the T-CONT that enters the pipeline
    def reference(self, tcont):
        step = self.round
        tier = step.tier
        records = records_for(tcont.grant, self.split)
        residual = [0, 0]
        deficit = [0, 0]
        residual[tier] = tcont.residual
        deficit[tier] = tcont.deficit
        claim = Claim(tcont.index, tcont.onu, tcont.weight, tcont.grant, records, residual, deficit)
        claim.active = tcont.active
        held_before = tcont.onu in self.holding
        fraction = step.fraction
        given = step.visit(claim)
        self.granted[tcont.index] = claim.grant
        self.count_case(tcont, claim, given, held_before, fraction)
        return dict(given=given, grant=claim.grant, records=claim.records,
                    residual=claim.residual[tier], deficit=claim.deficit[tier],
                    unmet=int(claim.unmet[tier]))

    def count_case(self, tcont, claim, given, held_before, fraction):
        counts = self.counts
        step = self.round
        tier = step.tier
        branch = step.branch
        if not tcont.active:
            counts["inactive"] += 1
        if branch == "passed":
            counts["passed_over"] += 1
        elif branch == "took":
            counts["took_held_onu" if held_before else "took_new_onu"] += 1
            if claim.unmet[tier]:
                counts["took_short"] += 1
        elif branch == "filled":
            counts["filled_held"] += 1
        elif branch == "later":
            counts["later_given" if given else "later_nothing"] += 1
            if given and claim.deficit[tier] < 0:
                counts["later_debt"] += 1
            if given and claim.grant == claim.records * self.split:
                counts["later_room"] += 1
            share = step.quantum * tcont.weight
            if given and (fraction + share) >> 8 > share >> 8:
                counts["later_carry"] += 1
            if tcont.deficit - given * 256 < DEFICIT_MIN and claim.residual[tier]:
                counts["saturated_low"] += 1
        else:
            counts[branch] += 1
        if branch in ("took", "filled", "want_zero", "refused_records", "refused_charge"):
            unsaturated = tcont.deficit + step.quantum * tcont.weight - given * 256
            if claim.residual[tier] == 0 and unsaturated != 0:
                counts["met_cleared"] += 1
            if claim.residual[tier] and unsaturated > DEFICIT_MAX:
                counts["saturated_high"] += 1

    # One clock cycle; the model takes the T-CONT that enters the pipeline
    async def clock(self, stall, entry):
        dut = self.dut
        hold = int(dut.o_hold.value)
        assert not hold, "o_hold without FEC"
        await RisingEdge(dut.i_clk)
        if not stall:
            leaving = self.stage[-1]
            self.result = leaving
            self.stage = [None if entry is None else (entry, self.reference(entry))] + self.stage[:-1]
        await FallingEdge(dut.i_clk)
        self.check_outputs(not stall)

    async def control(self, **signals):
        """One clock cycle with control inputs and no T-CONT."""
        dut = self.dut
        for name, value in signals.items():
            getattr(dut, "i_" + name).value = value
        dut.i_valid.value = 0
        dut.i_stall.value = 0
        await self.clock(False, None)
        for name in signals:
            if name in ("comp_start", "mark_valid", "load", "round_start"):
                getattr(dut, "i_" + name).value = 0

    async def start_computation(self, marks):
        """Clear the ONU flags, then mark the ONUs of the guaranteed takings."""
        self.holding = set()
        self.overhead = 0
        self.charges = {onu: self.random_charge() for onu in range(self.onus)}
        await self.control(comp_start=1)
        for onu in marks:
            charge = self.charges[onu]
            units = self.rng.choice((0, self.rng.randint(1, 3 * self.split)))
            await self.control(mark_valid=1, mark_onu=onu, mark_units=units, mark_charge=charge)
            if onu not in self.holding:
                self.holding.add(onu)
                self.overhead += charge
            # Without FEC a taking costs its units
            self.overhead += units
        # The charges include the last taking four clock cycles after it
        for _ in range(3):
            await self.control()
        charges = int(self.dut.o_charges.value)
        assert charges == self.overhead, f"o_charges {charges}, expected {self.overhead}"

    async def load(self, capacity, free):
        await self.control(load=1, capacity=capacity, free_records=free)
        self.loaded = (capacity, free)

    async def run_round(self, later, quantum, tconts, stall_rate, bubble_rate, tier=BE):
        """One round over `tconts` in visiting order, then the held outputs."""
        dut = self.dut
        capacity, free = self.loaded
        self.round = Round(tier, later, capacity, free, quantum, self.holding,
                           lambda onu: self.charges[onu], self.split)
        await self.control(round_start=1, later=int(later), quantum=quantum)
        pending = list(tconts)
        while pending:
            stall = self.rng.random() < stall_rate
            bubble = not stall and self.rng.random() < bubble_rate
            dut.i_stall.value = int(stall)
            if stall or bubble:
                dut.i_valid.value = int(stall and self.rng.random() < 0.5)
                self.drive(self.random_tcont(0))
                await self.clock(stall, None)
                continue
            tcont = pending.pop(0)
            dut.i_valid.value = 1
            self.drive(tcont)
            await self.clock(False, tcont)
        dut.i_valid.value = 0
        dut.i_stall.value = 0
        for _ in range(SURPLUS_LATENCY + 1):
            await self.clock(False, None)
        self.check_held()
        self.loaded = (self.round.capacity, self.round.free)

    async def computation(self, rounds, stall_rate, bubble_rate):
        """Marks, load, then `rounds` random rounds over one port's T-CONTs in one order."""
        rng = self.rng
        onus = rng.choice((2, 4, min(self.onus, 8), self.onus))
        count = rng.randint(1, 60)
        first_index = rng.randrange(1 << self.local_w)
        marks = [rng.randrange(onus) for _ in range(rng.choice((0, 1, 3, 8)))]
        await self.start_computation(marks)
        capacity = rng.choice((0, rng.randint(1, 300), rng.randint(1, self.frame), self.frame))
        free = rng.choice((0, 1, 2, 3, rng.randint(0, 40), 512))
        await self.load(capacity, free)
        indices = [(first_index + step) % (1 << self.local_w) for step in range(count)]
        tconts = [self.random_tcont(index, onus) for index in indices]
        for number in range(rounds):
            later = number % 2 == 1
            quantum = self.random_quantum(self.loaded[0] or self.frame)
            await self.run_round(later, quantum, tconts, stall_rate, bubble_rate)

            # The next round starts from this round's grants; the rest is drawn again
            for tcont in tconts:
                fresh = self.random_tcont(tcont.index, onus)
                tcont.residual, tcont.deficit, tcont.weight = fresh.residual, fresh.deficit, fresh.weight
                tcont.grant = self.granted[tcont.index]


async def start(dut, seed):
    bench = SurplusBench(dut, random.Random(seed))
    await bench.reset()
    return bench


def check_cases(counts):
    missing = [name for name in CASES if counts[name] == 0]
    assert not missing, f"cases never reached: {missing} ({dict(counts)})"


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_rounds(dut):
    """Random computations of up to four rounds, no stalls."""
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    total = Counter()
    for seed in SEEDS:
        bench = await start(dut, seed)
        for _ in range(60):
            await bench.computation(4, stall_rate=0.0, bubble_rate=0.0)
        dut._log.info("variant %d seed %d: %d T-CONTs checked, %s", bench.variant, seed,
                      bench.checked, dict(bench.counts))
        total.update(bench.counts)
    check_cases(total)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_rounds_with_stalls(dut):
    """Random computations with stalls and bubbles between T-CONTs."""
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    total = Counter()
    for seed in SEEDS:
        bench = await start(dut, seed + 400)
        for _ in range(40):
            await bench.computation(4, stall_rate=0.3, bubble_rate=0.2)
        dut._log.info("variant %d seed %d with stalls: %d T-CONTs checked, %s", bench.variant,
                      seed, bench.checked, dict(bench.counts))
        total.update(bench.counts)
    check_cases(total)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_one_onu_back_to_back(dut):
    """T-CONTs of one ONU back to back: the first taking drops the charge of every later one."""
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    bench = await start(dut, 3)
    await bench.start_computation([])
    bench.charges = {onu: 100 for onu in range(bench.onus)}
    await bench.load(1000, 10)
    tconts = [Tcont(index, True, 1, 200, 0, 0, 0, 100) for index in range(8)]
    await bench.run_round(False, 200 * 256, tconts, stall_rate=0.0, bubble_rate=0.0)

    # 100 charge once, 200 to each of the first four, the fifth gets the last 100
    assert bench.round.capacity == 0 and bench.round.free == 5
    assert bench.round.first_unmet == 4
    assert [bench.granted[index] for index in range(8)] == [200, 200, 200, 200, 100, 0, 0, 0]


@cocotb.test()
async def test_later_round_remainder(dut):
    """A later round hands the fraction of each share on, so the T-CONTs it gives to get 99 of
    100 units where the plain shares give 98; the first round before it sums its charges."""
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    bench = await start(dut, 7)
    await bench.start_computation([])
    bench.charges = {onu: 40 for onu in range(bench.onus)}
    await bench.load(300, 10)

    # First round, q = 100: two takings on ONUs 1 and 2 pay 40 each, the third rides on ONU 1
    first = [Tcont(0, True, 1, 100, 0, 0, 1, 40), Tcont(1, True, 1, 100, 0, 0, 2, 40),
             Tcont(2, True, 1, 20, 0, 0, 1, 40)]
    await bench.run_round(False, 100 * 256, first, stall_rate=0.0, bubble_rate=0.0)
    assert bench.round.charged == 80 and int(dut.o_charged.value) == 80
    assert bench.round.capacity == 0

    # Later round alone: q = 100 x 256 / 7 = 3657 with weights 2, 2 and 3
    await bench.load(100, 7)
    tconts = [Tcont(10, True, 2, 1000, 0, 100, 3, 0), Tcont(11, True, 4, 1000, 0, 0, 3, 0),
              Tcont(12, True, 2, 1000, 0, 100, 3, 0), Tcont(13, True, 3, 1000, 0, 100, 3, 0)]
    await bench.run_round(True, 3657, tconts, stall_rate=0.0, bubble_rate=0.0)
    assert [bench.granted[index] - tcont.grant for index, tcont in zip(range(10, 14), tconts)] \
        == [28, 0, 29, 42]
    assert bench.round.capacity == 1


# FEC charges, written from the interface specification's Burst profiles and FEC

# Codeword data K and parity P at rate shift 0, the cost COST and the PLOAMu, per variant
FEC_FIGURES = {0: (54, 8, 38, 12), 1: (239, 16, 17, 13), 2: (114, 21, 47, 3)}
SPLITS = {0: 16371, 1: 19427, 2: 16371}
FRAMES = {0: 38880, 1: 19440, 2: 48600}


class Profile:
    """The figures of one ONU: FEC enable, rate shift, PLOAM request and gap."""

    def __init__(self, variant, fec, shift, ploam, gap):
        data, parity, cost, ploamu = FEC_FIGURES[variant]
        self.fec = fec
        self.shift = shift
        self.ploam = ploam
        self.data = data << shift
        self.parity = parity << shift
        self.factor = 256 + cost if fec else 256
        ploamu = ploamu << shift if variant == 2 else ploamu
        self.start = ploamu if ploam else 0
        self.open = gap + self.length(self.start)

    def length(self, units):
        """L(x): the units plus the parity of every codeword they open."""
        if not self.fec:
            return units
        return units + -(-units // self.data) * self.parity

    def fit(self, room):
        """FIT(R): the most data whose length fits R units."""
        if not self.fec:
            return room
        blocks, rest = divmod(room, self.data + self.parity)
        return blocks * self.data + max(rest - self.parity, 0)

    def cost(self, total, units):
        return self.length(total + units) - self.length(total)

    def afford(self, total, capacity):
        return self.fit(self.length(total) + capacity) - total


def check_profile_arithmetic():
    """FIT against a search over L, for every variant and shift, before it is trusted."""
    for variant in FEC_FIGURES:
        for shift in range(3 if variant == 2 else 1):
            profile = Profile(variant, 1, shift, 0, 0)
            # Most units of each length, then the most whose length fits each room in turn
            longest = {}
            for units in range(2000):
                longest[profile.length(units)] = units
            best = None
            for room in range(1500):
                if room in longest and (best is None or longest[room] > best):
                    best = longest[room]
                assert best is not None, f"no length fits {room} at variant {variant} shift {shift}"
                assert profile.fit(room) == best, f"FIT({room}) at variant {variant} shift {shift}"


class FecRound:
    """One round of the surplus rounds with the exact charges of FEC profiles."""

    def __init__(self, bench, later, quantum):
        self.bench = bench
        self.later = later
        self.quantum = quantum
        self.fraction = 0
        self.later_weight = 0
        self.first_unmet = None
        self.charged = 0
        self.shortfalls = 0
        self.fits = 0
        self.short_of_records = 0

    def visit(self, tcont):
        bench = self.bench
        split = bench.split
        profile = bench.profiles[tcont.onu]
        records = records_for(tcont.grant, split)
        result = dict(given=0, grant=tcont.grant, records=records, residual=tcont.residual,
                      deficit=tcont.deficit, unmet=0)
        room = records * split - tcont.grant
        total = bench.totals[tcont.onu]
        if self.later:
            if not tcont.active or tcont.weight == 0 or records == 0 or tcont.residual == 0 \
                    or room == 0:
                return result
            share = self.fraction + self.quantum * tcont.weight
            self.fraction = share & 255
            want = min(share >> 8, tcont.residual, room)
            given = min(want, profile.afford(total, bench.capacity))
            self.note_shortfall(profile, total, bench.capacity, want, given)
            bench.capacity -= profile.cost(total, given)
            credit = tcont.deficit
        else:
            if not tcont.active or tcont.weight == 0 or tcont.residual == 0:
                return result
            credit = tcont.deficit + self.quantum * tcont.weight
            want = min(max(credit, 0) >> 8, tcont.residual, 3 * split - tcont.grant)
            extra = records_for(tcont.grant + want, split) - records
            charge = 0 if tcont.onu in bench.holding else profile.open
            given = 0
            if want and extra > bench.free:
                self.short_of_records += 1
            if want:
                spare = bench.capacity - charge
                if extra <= bench.free and spare >= 0 and profile.afford(total, spare) > 0:
                    given = min(want, profile.afford(total, spare))
                    self.note_shortfall(profile, total, spare, want, given)
                    bench.capacity = spare - profile.cost(total, given)
                    bench.free -= extra
                    bench.holding.add(tcont.onu)
                    self.charged += charge
                elif records:
                    target = min(want, room)
                    given = min(target, profile.afford(total, bench.capacity))
                    self.note_shortfall(profile, total, bench.capacity, target, given)
                    bench.capacity -= profile.cost(total, given)
        bench.trace.append((tcont.index, tcont.onu, profile.fec, profile.shift, total, given,
                            bench.capacity, bench.free))
        bench.totals[tcont.onu] = total + given
        grant = tcont.grant + given
        bench.granted[tcont.index] = grant
        residual = tcont.residual - given
        deficit = 0 if residual == 0 else min(max(credit - given * 256, DEFICIT_MIN), DEFICIT_MAX)
        unmet = int(not self.later and given < want)
        if unmet and self.first_unmet is None:
            self.first_unmet = tcont.index
        records = records_for(grant, split)
        if not self.later and records and residual and grant < records * split:
            self.later_weight += tcont.weight * profile.factor
        result.update(given=given, grant=grant, records=records, residual=residual,
                      deficit=deficit, unmet=unmet)
        return result

    def note_shortfall(self, profile, total, capacity, target, given):
        """Count the shortfalls, and those beyond one codeword past the open one."""
        if given < target:
            self.shortfalls += 1
            room = -(-total // profile.data) * profile.data - total if profile.fec else 0
            if profile.fec and capacity - room >= profile.data + profile.parity:
                self.fits += 1


class FecBench(SurplusBench):
    """The allocator with FEC profiles, against FecRound, holds included."""

    def __init__(self, dut, rng):
        super().__init__(dut, rng)
        self.split = SPLITS[self.variant]
        self.frame = FRAMES[self.variant]
        self.profiles = {}
        self.totals = {}
        self.capacity = 0
        self.free = 0
        self.step = None
        self.holds = 0
        self.events = Counter()
        self.trace = []

    def new_profiles(self, fec_share):
        rng = self.rng
        shifts = 3 if self.variant == 2 else 1
        self.profiles = {onu: Profile(self.variant, int(rng.random() < fec_share),
                                      rng.randrange(shifts), int(rng.random() < 0.3),
                                      rng.choice((0, 1, 8, 40, 200)))
                         for onu in range(self.onus)}
        self.totals = {onu: profile.start for onu, profile in self.profiles.items()}

    def fec_tcont(self, index, onu, grant, residual, deficit, weight, active=True):
        profile = self.profiles[onu]
        return Tcont(index, active, weight, residual, deficit, grant, onu, profile.open,
                     profile.fec, profile.shift, profile.ploam)

    async def clock(self, stall, entry):
        """One clock cycle; a hold of the allocator stalls the model as an input stall does."""
        dut = self.dut
        hold = int(dut.o_hold.value)
        self.holds += hold
        stall = stall or hold
        await RisingEdge(dut.i_clk)
        if not stall:
            self.result = self.stage[-1]
            self.stage = [None if entry is None else (entry, self.step.visit(entry))] \
                + self.stage[:-1]
        await FallingEdge(dut.i_clk)
        self.check_outputs(not stall)
        return not stall

    async def fec_computation(self, tconts):
        """Clear the ONU figures, then take the guaranteed grants of `tconts` as marks."""
        self.holding = set()
        charges = 0
        await self.control(comp_start=1)
        for tcont in tconts:
            if tcont.grant == 0:
                continue
            profile = self.profiles[tcont.onu]
            await self.control(mark_valid=1, mark_onu=tcont.onu, mark_units=tcont.grant,
                               mark_charge=profile.open, mark_fec=profile.fec,
                               mark_shift=profile.shift, mark_ploam=profile.ploam)
            if tcont.onu not in self.holding:
                self.holding.add(tcont.onu)
                charges += profile.open
            charges += profile.cost(self.totals[tcont.onu], tcont.grant)
            self.totals[tcont.onu] += tcont.grant
        for _ in range(3):
            await self.control()
        got = int(self.dut.o_charges.value)
        assert got == charges, f"o_charges {got}, expected {charges}"
        return charges

    async def fec_load(self, capacity, free):
        await self.control(load=1, capacity=capacity, free_records=free)
        self.capacity = capacity
        self.free = free

    async def fec_round(self, later, quantum, tconts, stall_rate=0.0):
        """One round over `tconts`, presenting each T-CONT until the allocator takes it."""
        dut = self.dut
        self.step = FecRound(self, later, quantum)
        holds = self.holds
        await self.control(round_start=1, later=int(later), quantum=quantum)
        pending = list(tconts)
        while pending:
            stall = self.rng.random() < stall_rate
            dut.i_stall.value = int(stall)
            dut.i_valid.value = 1
            self.drive(pending[0])
            if await self.clock(stall, None if stall else pending[0]):
                pending.pop(0)
        dut.i_stall.value = 0
        dut.i_valid.value = 0
        # Drain the pipeline, whose holds may come after the last T-CONT is taken
        advanced = 0
        while advanced < SURPLUS_LATENCY + 8:
            advanced += await self.clock(False, None)
        step = self.step
        checks = dict(o_capacity=self.capacity, o_free_records=self.free,
                      o_unmet_any=int(step.first_unmet is not None))
        if not later:
            checks.update(o_later_weight=step.later_weight, o_charged=step.charged)
        if step.first_unmet is not None:
            checks["o_first_unmet"] = step.first_unmet
        for name, want in checks.items():
            got = int(getattr(dut, name).value)
            if got != want:
                for line in self.trace[-len(tconts):]:
                    dut._log.info("trace %s", line)
            assert got == want, f"{name} {got}, expected {want} after the round"

        # Check that a round holds only after a T-CONT short of records or for a large shortfall
        # Every other prediction is right, or its ONU gets nothing more in the round.
        if step.short_of_records == 0 and step.fits == 0:
            assert self.holds == holds, \
                f"{self.holds - holds} hold cycles in a round with no record shortage or fit"
        self.events.update(shortfalls=step.shortfalls, fits=step.fits)
        for tcont in tconts:
            tcont.grant = self.granted.get(tcont.index, tcont.grant)


async def fec_start(dut, seed):
    bench = FecBench(dut, random.Random(seed))
    await bench.reset()
    return bench


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_fec_directed(dut):
    """Exact FEC charges on hand-made rounds: a large shortfall, the codeword room after it, a
    T-CONT whose older sibling was refused a record, an ONU refused for its opening charge, and
    a mix of profiles."""
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    check_profile_arithmetic()
    bench = await fec_start(dut, 11)
    variant = bench.variant
    data, parity, _, _ = FEC_FIGURES[variant]
    onus = min(bench.onus, 4)

    # One ONU with FEC: 1000 units of capacity buy less than the 2000 wanted
    bench.new_profiles(0.0)
    bench.profiles[0] = Profile(variant, 1, 0, 1, 8)
    bench.totals[0] = bench.profiles[0].start
    first = [bench.fec_tcont(0, 0, 0, 2000, 0, 1), bench.fec_tcont(1, 0, 0, 300, 0, 1)]
    await bench.fec_computation(first)
    await bench.fec_load(1000, 10)
    await bench.fec_round(False, 4000 * 256, first)
    got = [bench.granted[0], bench.granted[1]]
    spare = 1000 - bench.profiles[0].open
    dut._log.info("large shortfall: %s of 2000 and 300, capacity left %d", got, bench.capacity)
    assert got[0] < 2000 and got[1] == 0 and got[0] == bench.profiles[0].afford(
        bench.profiles[0].start, spare)

    # A record refused to the first T-CONT of ONU 1 leaves its sibling's predicted total stale
    bench.new_profiles(1.0)
    tconts = [bench.fec_tcont(10, 0, 0, 100, 0, 1), bench.fec_tcont(11, 1, 0, 100, 0, 1),
              bench.fec_tcont(12, 1, 0, 100, 0, 1), bench.fec_tcont(13, 1, 0, 100, 0, 1),
              bench.fec_tcont(14, 2 % onus, 0, 100, 0, 1)]
    await bench.fec_computation(tconts)
    await bench.fec_load(5000, 1)
    holds = bench.holds
    await bench.fec_round(False, 150 * 256, tconts)
    dut._log.info("record refusal: grants %s, %d hold cycles",
                  [bench.granted[index] for index in range(10, 15)], bench.holds - holds)

    # An ONU refused for its opening charge leaves the predicted totals of its later T-CONTs
    # stale, which the shut ONU must not wait for
    bench.new_profiles(1.0)
    bench.profiles[0] = Profile(variant, 1, 0, 0, 8)
    bench.profiles[1] = Profile(variant, 1, 0, 1, 200)
    bench.totals = {onu: profile.start for onu, profile in bench.profiles.items()}
    tconts = [bench.fec_tcont(20, 1, 0, 100, 0, 1), bench.fec_tcont(21, 0, 0, 20, 0, 1),
              bench.fec_tcont(22, 1, 0, 100, 0, 1), bench.fec_tcont(23, 0, 0, 20, 0, 1),
              bench.fec_tcont(24, 1, 0, 100, 0, 1)]
    await bench.fec_computation(tconts)
    await bench.fec_load(150, 40)
    holds = bench.holds
    await bench.fec_round(False, 150 * 256, tconts)
    got = [bench.granted[index] for index in range(20, 25)]
    dut._log.info("opening charge refused: grants %s, %d hold cycles", got,
                  bench.holds - holds)
    # Check that the case met its conditions, then that it never held
    assert bench.step.short_of_records == 0 and bench.step.fits == 0
    assert bench.profiles[1].open > 150
    assert got[0] == got[2] == got[4] == 0 and got[1] == got[3] == 20
    assert bench.holds == holds

    # Random rounds of mixed profiles, with the marks of their guaranteed grants
    for number in range(40):
        rng = bench.rng
        bench.new_profiles(rng.choice((0.5, 1.0)))
        count = rng.randint(4, 40)
        tconts = []
        granted = {onu: 0 for onu in range(onus)}
        for index in range(count):
            onu = rng.randrange(onus)
            grant = rng.choice((0, 0, rng.randint(1, 300), rng.randint(1, 3000)))
            granted[onu] += grant
            tconts.append(bench.fec_tcont(index, onu, grant, rng.randint(1, 3000),
                                          rng.randint(-3000, 3000), rng.randint(0, 8),
                                          rng.random() < 0.95))

        # The estimate pass leaves the bursts of the ONUs with records inside the frame and C
        # below what they leave, and a T-CONT with records has its ONU holding records
        used = sum(bench.profiles[onu].open + bench.profiles[onu].length(
            bench.profiles[onu].start + units) - bench.profiles[onu].length(
            bench.profiles[onu].start) for onu, units in granted.items() if units)
        if used >= bench.frame:
            continue
        charges = await bench.fec_computation(tconts)
        assert charges == used
        free = rng.choice((0, 1, 2, 5, 40))
        left = bench.frame - used
        await bench.fec_load(rng.choice((rng.randint(1, min(400, left)), rng.randint(1, left))),
                             free)
        for number in range(4):
            later = number % 2 == 1
            quantum = rng.randint(0, 2000) * 256 // 7
            await bench.fec_round(later, quantum, tconts, stall_rate=0.2 * (number % 2))
            for tcont in tconts:
                tcont.residual = rng.randint(0, 3000)
                tcont.deficit = rng.randint(-3000, 3000)
    dut._log.info("variant %d: %d T-CONTs checked, %d hold cycles, %s", variant, bench.checked,
                  bench.holds, dict(bench.events))
    assert bench.events["fits"] > 0 and bench.events["shortfalls"] > bench.events["fits"]
    assert bench.holds > 0


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_fec_fit_above_residual(dut):
    """A large shortfall whose capacity less one parity lies above the T-CONT's residual: the
    round holds the T-CONT for its fit, and the fitted grant, below the residual, goes on."""
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    bench = await fec_start(dut, 13)
    bench.new_profiles(0.0)
    profile = Profile(bench.variant, 1, 0, 0, 8)
    bench.profiles[0] = profile
    bench.totals[0] = profile.start

    # Twenty codewords wanted, and C after the opening charge halfway between them and their cost
    want = 20 * profile.data
    spare = (want + profile.cost(profile.start, want)) // 2
    assert profile.cost(profile.start, want) > spare and spare - profile.parity > want, \
        "case built wrong"
    tconts = [bench.fec_tcont(0, 0, 0, want, 0, 1), bench.fec_tcont(1, 1, 0, 100, 0, 1)]
    await bench.fec_computation(tconts)
    await bench.fec_load(profile.open + spare, 10)
    holds = bench.holds
    await bench.fec_round(False, 2 * want * 256, tconts)

    fitted = profile.afford(profile.start, spare)
    dut._log.info("want %d, C %d after the charge: granted %d (fit %d), %d hold cycles", want,
                  spare, bench.granted[0], fitted, bench.holds - holds)
    assert bench.step.fits == 1 and bench.holds > holds
    assert bench.granted[0] == fitted < want
