"""Surplus allocator against the model's round function."""

import random
from collections import Counter

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from cqmodel.surplus import BE, DEFICIT_MAX, DEFICIT_MIN, Claim, Round, records_for

SURPLUS_LATENCY = 6
SEEDS = (5, 23, 97)
UNIT_MAX = 65535

# Variant figures: FRAME, SPLIT
VARIANTS = {0: (38880, 16371), 1: (19440, 19427)}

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

    def __init__(self, index, active, weight, residual, deficit, grant, onu, charge):
        self.index = index
        self.active = active
        self.weight = weight
        self.residual = residual
        self.deficit = deficit
        self.grant = grant
        self.onu = onu
        self.charge = charge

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

    # Inputs
    def idle_inputs(self):
        dut = self.dut
        for name in ("comp_start", "mark_valid", "load", "round_start", "later", "stall", "valid"):
            getattr(dut, "i_" + name).value = 0
        dut.i_mark_onu.value = 0
        dut.i_mark_charge.value = 0
        dut.i_capacity.value = 0
        dut.i_free_records.value = 0
        dut.i_quantum.value = 0
        self.drive(self.random_tcont(0))

    def drive(self, tcont):
        dut = self.dut
        dut.i_index.value = tcont.index
        dut.i_active.value = int(tcont.active)
        dut.i_weight.value = tcont.weight
        dut.i_residual.value = tcont.residual
        dut.i_deficit.value = tcont.deficit & ((1 << self.deficit_w) - 1)
        dut.i_grant.value = tcont.grant
        dut.i_records.value = records_for(tcont.grant, self.split)
        dut.i_onu.value = tcont.onu
        dut.i_charge.value = tcont.charge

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
            weight = int(dut.o_later_weight.value)
            assert weight == step.later_weight, f"o_later_weight {weight}, expected {step.later_weight}"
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
            await self.control(mark_valid=1, mark_onu=onu, mark_charge=charge)
            if onu not in self.holding:
                self.holding.add(onu)
                self.overhead += charge
        await self.control()
        await self.control()
        overhead = int(self.dut.o_overhead.value)
        assert overhead == self.overhead, f"o_overhead {overhead}, expected {self.overhead}"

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
