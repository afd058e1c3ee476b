"""Guaranteed allocator against its reference."""

import math
import random
from collections import Counter
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

GUAR_LATENCY = 2
CARRY_WINDOW = 8
UNIT_MAX = 65535
BUDGET_MAX = 1023
RECORDS_PER_FRAME = 512
SEEDS = (3, 19, 71)

# Variant figures: FRAME, MAX_GRANT, PLOAMU
VARIANTS = {0: (38880, 16383, 12), 1: (19440, 19440, 13)}

OUTPUTS = ("countdown", "grant", "records", "took", "carry", "last_grant", "poll_countdown",
           "carry_age", "dropped")


@dataclass
class Tcont:
    index: int
    active: bool
    fixed_size: int
    fixed_interval: int
    countdown: int
    assured_scaled: int
    demand: int
    carry: int
    grant_cap: int
    poll_size: int = 0
    poll_interval: int = 0
    poll_countdown: int = 0
    carry_age: int = 0
    forecast: bool = False
    lowpower: bool = False
    probe: bool = False
    probe_size: int = 0


class GuarRef:
    """Fixed grant, guaranteed total and record budget of one estimate pass.

    The budget is 512 - SURPLUS_RESERVE, loaded at the pass start, and a T-CONT takes r records
    when taken + r is within it; a probe takes them when taken + r is within the frame's 512
    (interface specification, Estimate pass step 9 and Low-power service).
    """

    def __init__(self, variant):
        self.frame, max_grant, ploamu = VARIANTS[variant]
        self.split = max_grant - ploamu
        self.budget = 0
        self.taken = 0
        self.refused_any = False
        self.first_refused = 0

    def pass_start(self, budget):
        self.budget = budget
        self.taken = 0
        self.refused_any = False
        self.first_refused = 0

    def refuse(self, index):
        if not self.refused_any:
            self.refused_any = True
            self.first_refused = index

    def step(self, x):
        if not x.active:
            return dict(countdown=x.countdown, grant=0, records=0, took=0,
                        carry=x.carry, last_grant=0, poll_countdown=x.poll_countdown,
                        carry_age=x.carry_age, dropped=0)
        if x.lowpower:
            return self.step_lowpower(x)

        # Carry age
        carry, aged = x.carry, 0
        if carry == 0:
            carry_age = 0
        elif x.carry_age + 1 == CARRY_WINDOW:
            carry, aged, carry_age = 0, carry, 0
        else:
            carry_age = x.carry_age + 1

        # Fixed grant
        if x.fixed_size == 0:
            fixed, countdown = 0, 0
        elif x.countdown == 0:
            fixed, countdown = x.fixed_size, x.fixed_interval
        else:
            fixed, countdown = 0, x.countdown - 1

        # Poll, never in a forecast frame, whose demand is what its need lacks
        poll_due = False
        if x.forecast:
            poll_countdown = 0
        elif x.poll_size > 0 and x.poll_interval > 0 and x.demand < x.poll_size:
            if x.poll_countdown == 0:
                poll_due, poll_countdown = True, x.poll_interval - 1
            else:
                poll_countdown = x.poll_countdown - 1
        else:
            poll_countdown = 0

        # Grant and records
        total = fixed + min(x.assured_scaled, x.demand) + carry
        if poll_due:
            total = max(total, x.poll_size)
        grant = min(total, x.grant_cap)
        records = math.ceil(grant / self.split)
        assert records <= 3

        # Record budget
        if grant > 0 and self.taken + records <= self.budget:
            self.taken += records
            return dict(countdown=countdown, grant=grant, records=records, took=1,
                        carry=min(total - grant, self.frame), last_grant=grant,
                        poll_countdown=poll_countdown, carry_age=carry_age,
                        dropped=max(total - grant - self.frame, 0) + aged)
        if grant > 0:
            self.refuse(x.index)
        return dict(countdown=countdown, grant=grant, records=records, took=0,
                    carry=min(total, self.frame), last_grant=0, poll_countdown=poll_countdown,
                    carry_age=carry_age, dropped=max(total - self.frame, 0) + aged)

    def step_lowpower(self, x):
        """Service in low power: countdowns step, no fixed, assured or poll grant, the carry and
        its age wait, and a probe's total is the probe size."""
        if x.fixed_size == 0:
            countdown = 0
        elif x.countdown == 0:
            countdown = x.fixed_interval
        else:
            countdown = x.countdown - 1
        if x.poll_size > 0 and x.poll_interval > 0 and x.demand < x.poll_size:
            poll_countdown = x.poll_interval - 1 if x.poll_countdown == 0 \
                else x.poll_countdown - 1
        else:
            poll_countdown = 0
        total = x.probe_size if x.probe else 0
        grant = min(total, x.grant_cap)
        records = math.ceil(grant / self.split)
        took = grant > 0 and self.taken + records <= RECORDS_PER_FRAME
        if took:
            self.taken += records
        elif grant > 0:
            self.refuse(x.index)
        return dict(countdown=countdown, grant=grant, records=records, took=int(took),
                    carry=x.carry, last_grant=grant if took else 0,
                    poll_countdown=poll_countdown, carry_age=x.carry_age, dropped=0)


def random_tcont(rng, index, variant):
    frame, max_grant, ploamu = VARIANTS[variant]
    gap_pick = rng.random()
    if gap_pick < 0.5:
        gap = rng.randint(0, 64)
    elif gap_pick < 0.85:
        gap = rng.randint(0, frame - ploamu)
    elif gap_pick < 0.95:
        gap = frame - ploamu
    else:
        # Caps up to three records, beyond what the gaps of a GPON port allow
        gap = frame - ploamu - rng.randint(0, min(3 * (max_grant - ploamu), UNIT_MAX))
    value = lambda: rng.choice((0, rng.randint(0, 300), rng.randint(0, UNIT_MAX)))
    lowpower = rng.random() < 0.25
    return Tcont(
        index=index, active=rng.random() < 0.9,
        fixed_size=rng.choice((0, rng.randint(1, 100), rng.randint(0, UNIT_MAX))),
        fixed_interval=rng.randint(0, 7), countdown=rng.randint(0, 7),
        assured_scaled=value(), demand=value(), carry=value(),
        grant_cap=frame - gap - ploamu,
        poll_size=rng.choice((0, rng.randint(1, 400), rng.randint(0, UNIT_MAX))),
        poll_interval=rng.choice((0, 1, rng.randint(1, 8), rng.randint(0, 255))),
        poll_countdown=rng.choice((0, rng.randint(0, 3), rng.randint(0, 255))),
        carry_age=rng.choice((0, rng.randint(0, CARRY_WINDOW - 1), CARRY_WINDOW - 1)),
        forecast=not lowpower and rng.random() < 0.25, lowpower=lowpower,
        probe=rng.random() < 0.5,
        probe_size=rng.choice((0, rng.randint(1, 400), rng.randint(0, UNIT_MAX))))


def check_split_cases(counts):
    for name in ("r0", "r1", "r2", "r3", "took", "refused", "dropped", "poll", "aged",
                 "aged_with_cap", "forecast_poll", "probe_took", "probe_past_budget",
                 "lowpower_carry_waits", "lowpower_fixed_skipped"):
        assert counts[name] > 0, f"no {name} case"


class GuarBench:
    """Drives the allocator and checks it cycle by cycle."""

    def __init__(self, dut, rng, variant):
        self.dut = dut
        self.rng = rng
        self.ref = GuarRef(variant)
        self.variant = variant
        # Registers ahead of the output register
        self.stage = [None] * (GUAR_LATENCY - 1)
        self.result = None
        self.checked = 0
        self.last_checked = None
        self.counts = Counter()

    async def reset(self):
        dut = self.dut
        dut.i_rst_n.value = 0
        dut.i_stall.value = 0
        dut.i_valid.value = 0
        dut.i_pass_start.value = 0
        dut.i_budget.value = 0
        self.drive(random_tcont(self.rng, 0, self.variant))
        for _ in range(3):
            await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        assert int(dut.o_valid.value) == 0, "o_valid high in reset"
        dut.i_rst_n.value = 1

    def drive(self, x):
        dut = self.dut
        dut.i_index.value = x.index
        dut.i_active.value = int(x.active)
        dut.i_fixed_size.value = x.fixed_size
        dut.i_fixed_interval.value = x.fixed_interval
        dut.i_countdown.value = x.countdown
        # The demand stage ahead of the allocator forms the assured grant min(As, demand)
        dut.i_assured_grant.value = min(x.assured_scaled, x.demand)
        dut.i_demand.value = x.demand
        dut.i_forecast.value = int(x.forecast)
        dut.i_carry.value = x.carry
        dut.i_grant_cap.value = x.grant_cap
        dut.i_poll_size.value = x.poll_size
        dut.i_poll_interval.value = x.poll_interval
        dut.i_poll_countdown.value = x.poll_countdown
        dut.i_carry_age.value = x.carry_age
        dut.i_lowpower.value = int(x.lowpower)
        dut.i_probe.value = int(x.probe)
        dut.i_probe_size.value = x.probe_size

    def check(self, advanced):
        dut = self.dut
        valid = int(dut.o_valid.value)
        assert valid == (self.result is not None), f"o_valid {valid} after {self.checked}"
        if self.result is not None:
            x, want = self.result
            for field in OUTPUTS:
                got = int(getattr(dut, f"o_{field}").value)
                assert got == want[field], f"o_{field} {got}, expected {want[field]} for {x}"
            assert int(dut.o_index.value) == x.index
            if advanced:
                self.checked += 1
                self.last_checked = want
        refused_any = int(dut.o_refused_any.value)
        assert refused_any == int(self.ref.refused_any), \
            f"o_refused_any {refused_any}, expected {int(self.ref.refused_any)}"
        if self.ref.refused_any:
            assert int(dut.o_first_refused.value) == self.ref.first_refused, \
                f"o_first_refused {int(dut.o_first_refused.value)}, " \
                f"expected {self.ref.first_refused}"

    async def clock(self, stall, entry, pass_budget=None):
        """One clock cycle: the model takes the T-CONT entering the output register."""
        dut = self.dut
        await RisingEdge(dut.i_clk)
        if not stall:
            leaving = self.stage[-1]
            taken_before = self.ref.taken
            self.result = None if leaving is None else (leaving, self.ref.step(leaving))
            if self.result is not None:
                want = self.result[1]
                self.counts[f"r{want['records']}"] += 1
                self.counts["took" if want["took"] else "not_taken"] += 1
                if leaving.active and want["grant"] and not want["took"]:
                    self.counts["refused"] += 1
                if want["dropped"]:
                    self.counts["dropped"] += 1
                aged = leaving.active and leaving.carry and leaving.carry_age == CARRY_WINDOW - 1
                if aged and not leaving.lowpower:
                    self.counts["aged"] += 1
                    if want["dropped"] > leaving.carry:
                        self.counts["aged_with_cap"] += 1
                if leaving.active and leaving.poll_size and leaving.poll_interval \
                        and leaving.demand < leaving.poll_size and leaving.poll_countdown == 0 \
                        and not leaving.lowpower:
                    self.counts["forecast_poll" if leaving.forecast else "poll"] += 1
                if leaving.active and leaving.lowpower:
                    if want["took"]:
                        self.counts["probe_took"] += 1
                        if taken_before + want["records"] > self.ref.budget:
                            self.counts["probe_past_budget"] += 1
                    if aged:
                        self.counts["lowpower_carry_waits"] += 1
                    if leaving.fixed_size and leaving.countdown == 0:
                        self.counts["lowpower_fixed_skipped"] += 1
            self.stage = [entry] + self.stage[:-1]
        if pass_budget is not None:
            self.ref.pass_start(pass_budget)
        await FallingEdge(dut.i_clk)
        self.check(not stall)

    async def run_pass(self, tconts, budget, stall_rate, bubble_rate):
        """One estimate pass, the budget loaded with the first T-CONT."""
        dut = self.dut
        pending = list(tconts)
        first = True
        while pending:
            stall = self.rng.random() < stall_rate
            bubble = not first and not stall and self.rng.random() < bubble_rate
            dut.i_stall.value = int(stall)
            dut.i_pass_start.value = 0
            if stall or bubble:
                dut.i_valid.value = int(stall and self.rng.random() < 0.5)
                self.drive(random_tcont(self.rng, 0, self.variant))
                await self.clock(stall, None)
                continue
            x = pending.pop(0)
            dut.i_valid.value = 1
            self.drive(x)
            if first:
                dut.i_pass_start.value = 1
                dut.i_budget.value = budget
            await self.clock(False, x, budget if first else None)
            first = False
        dut.i_valid.value = 0
        dut.i_pass_start.value = 0
        dut.i_stall.value = 0
        for _ in range(GUAR_LATENCY + 1):
            await self.clock(False, None)


def variant_of(dut):
    return int(dut.VARIANT.value)


async def start(dut, seed):
    variant = variant_of(dut)
    bench = GuarBench(dut, random.Random(seed), variant)
    await bench.reset()
    return bench


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_passes(dut):
    """Random passes with budget exhaustion and split grants."""
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    for seed in SEEDS:
        bench = await start(dut, seed)
        rng = bench.rng
        for number in range(40):
            size = rng.randint(1, 120)
            tconts = [random_tcont(rng, (number * 7 + i) % 1024, bench.variant)
                      for i in range(size)]
            budget = rng.choice((0, rng.randint(1, 20), rng.randint(0, 300), BUDGET_MAX))
            await bench.run_pass(tconts, budget, stall_rate=0.0, bubble_rate=0.0)
        dut._log.info("variant %d seed %d: %d T-CONTs checked, %s",
                      bench.variant, seed, bench.checked, dict(bench.counts))
        check_split_cases(bench.counts)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_passes_with_stalls(dut):
    """Random passes with stalls and bubbles."""
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    for seed in SEEDS:
        bench = await start(dut, seed + 500)
        rng = bench.rng
        for number in range(40):
            size = rng.randint(1, 120)
            tconts = [random_tcont(rng, (number * 13 + i) % 1024, bench.variant)
                      for i in range(size)]
            budget = rng.choice((rng.randint(1, 20), rng.randint(0, 300)))
            await bench.run_pass(tconts, budget, stall_rate=0.25, bubble_rate=0.2)
        dut._log.info("variant %d seed %d with stalls: %d T-CONTs checked, %s",
                      bench.variant, seed, bench.checked, dict(bench.counts))
        check_split_cases(bench.counts)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_exhaustion(dut):
    """Budget runs out exactly, then every grant is refused and the first is held."""
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    bench = await start(dut, 9)
    frame, max_grant, ploamu = VARIANTS[bench.variant]
    split = max_grant - ploamu
    cap = frame - ploamu
    tconts = []
    for index, units in enumerate((split, split + 1, 2 * split, 2 * split + 1, 1, 0, split)):
        tconts.append(Tcont(index=index + 40, active=True, fixed_size=0, fixed_interval=0,
                            countdown=0, assured_scaled=0, demand=0,
                            carry=min(units, UNIT_MAX), grant_cap=cap))
    tconts.append(Tcont(index=99, active=False, fixed_size=0, fixed_interval=0, countdown=5,
                        assured_scaled=UNIT_MAX, demand=UNIT_MAX, carry=777, grant_cap=cap))
    for budget in (0, 1, 2, 3, 4, 6, 9, 12):
        await bench.run_pass(tconts, budget, stall_rate=0.0, bubble_rate=0.0)
        dut._log.info("budget %d: refused %d, first refused %d", budget,
                      int(dut.o_refused_any.value), int(dut.o_first_refused.value))
    assert bench.checked == 8 * len(tconts)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_carry_ages_out(dut):
    """A carry fed back pass after pass is dropped whole when it has aged through a window."""
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    bench = await start(dut, 11)
    frame, max_grant, ploamu = VARIANTS[bench.variant]
    tcont = Tcont(index=5, active=True, fixed_size=0, fixed_interval=0, countdown=0,
                  assured_scaled=3000, demand=3000, carry=0, grant_cap=1000)
    drops = []
    for number in range(2 * CARRY_WINDOW + 2):
        await bench.run_pass([tcont], 1023, stall_rate=0.0, bubble_rate=0.0)
        seen = bench.last_checked
        carry, carry_age = seen["carry"], seen["carry_age"]
        drops.append(seen["dropped"])
        dut._log.info("pass %d: carry %d, age %d, dropped %d", number, carry, carry_age,
                      drops[-1])
        tcont = Tcont(**{**tcont.__dict__, "carry": carry, "carry_age": carry_age})
    # Each pass grants 1000 of 3000 more, so the carry grows by 2000 until it is dropped at the
    # ninth pass, which finds it held by the eight before
    carried = [2000 * number for number in range(1, CARRY_WINDOW + 1)]
    assert drops[CARRY_WINDOW] == carried[-1], f"drops {drops}"
    assert drops[2 * CARRY_WINDOW] == carried[-1], f"drops {drops}"
    assert sum(drops) == 2 * carried[-1], f"drops {drops}"
    assert bench.checked == len(drops)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_probe_reserve(dut):
    """Probes take the reserve that the budget leaves, up to the frame's 512 records."""
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    bench = await start(dut, 13)
    frame, max_grant, ploamu = VARIANTS[bench.variant]
    split = max_grant - ploamu
    cap = frame - ploamu
    reserve = 32
    probe_size = min(split + 1, cap)
    probe_records = math.ceil(probe_size / split)
    probes = reserve // probe_records
    plain = dict(active=True, fixed_size=0, fixed_interval=0, countdown=0, assured_scaled=0,
                 demand=0, grant_cap=cap)
    # Fill the budget with grants of one record, then offer probes, a plain one-record grant
    # and T-CONTs in low power that are not probed
    fill = RECORDS_PER_FRAME - reserve
    tconts = [Tcont(index=i, carry=split, **plain) for i in range(fill)]
    tconts.append(Tcont(index=fill, carry=1, **plain))
    for i in range(probes + 2):
        tconts.append(Tcont(index=fill + 1 + 2 * i, carry=5, carry_age=CARRY_WINDOW - 1,
                            lowpower=True, probe=True, probe_size=probe_size, **plain))
        tconts.append(Tcont(index=fill + 2 + 2 * i, carry=7, carry_age=CARRY_WINDOW - 1,
                            lowpower=True, probe=False, probe_size=probe_size,
                            **{**plain, "fixed_size": 40}))
    await bench.run_pass(tconts, RECORDS_PER_FRAME - reserve, stall_rate=0.0, bubble_rate=0.0)
    assert bench.checked == len(tconts)
    # The plain grant after the budget is refused first, the probes take the records of the
    # reserve, and the rest of them are refused
    assert bench.ref.taken == RECORDS_PER_FRAME
    assert int(dut.o_refused_any.value) == 1
    assert int(dut.o_first_refused.value) == fill
    assert bench.counts["probe_took"] == probes
    assert bench.counts["probe_past_budget"] == probes
    assert bench.counts["lowpower_carry_waits"] == 2 * (probes + 2)
    assert bench.counts["lowpower_fixed_skipped"] == probes + 2
