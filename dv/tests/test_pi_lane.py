"""PI lane against the PI reference."""

import random
from collections import Counter

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

import pi_ref
from pi_ref import LaneIn

PI_LATENCY = 12
UNIT_MAX = 65535
MAX_GRANT = 19440
SEEDS = (11, 23, 47)
RANDOM_ITEMS = 3000

FIELDS = ("integral", "demand", "assured_scaled", "lo", "hi")
INPUTS = {
    "init": "i_init", "update": "i_update", "freeze": "i_freeze",
    "gsum": "i_gsum", "isum": "i_isum", "count": "i_count",
    "fixed_size": "i_fixed_size", "fixed_interval": "i_fixed_interval",
    "assured": "i_assured", "maximum": "i_maximum", "scale": "i_scale",
    "idle_setpoint": "i_idle_setpoint",
    "saturation_setpoint": "i_saturation_setpoint",
    "kp": "i_kp", "ki": "i_ki", "integral": "i_integral", "demand": "i_demand",
}


def wide_value(rng, width):
    """Pick a value with its edges and small values weighted up."""
    top = (1 << width) - 1
    pick = rng.random()
    if pick < 0.1:
        return 0
    if pick < 0.2:
        return top
    if pick < 0.4:
        return rng.randint(0, 255)
    return rng.randint(0, top)


def random_item(rng):
    """Any operands at all."""
    scale_pick = rng.random()
    if scale_pick < 0.5:
        scale = 65536
    elif scale_pick < 0.9:
        scale = rng.randint(0, 65536)
    else:
        scale = rng.randint(0, (1 << 17) - 1)
    gsum = wide_value(rng, 21)
    return LaneIn(
        init=rng.random() < 0.2, update=rng.random() < 0.7,
        freeze=rng.random() < 0.1, gsum=gsum,
        isum=rng.randint(0, gsum) if rng.random() < 0.8 else wide_value(rng, 21),
        count=rng.randint(0, 31), fixed_size=rng.choice((0, wide_value(rng, 16))),
        fixed_interval=rng.randint(0, 7), assured=wide_value(rng, 16),
        maximum=wide_value(rng, 16), scale=scale,
        idle_setpoint=wide_value(rng, 16), saturation_setpoint=wide_value(rng, 16),
        kp=wide_value(rng, 16), ki=wide_value(rng, 16),
        integral=wide_value(rng, 24), demand=wide_value(rng, 16))


def operating_item(rng):
    """Operands of a T-CONT in service, near its setpoint."""
    lo = rng.randint(0, 4000)
    hi = lo + rng.randint(0, 12000)
    count = rng.choice((1, 2, 4, 8))
    received = rng.randint(1, hi + 2000)
    idle = rng.choice((0, rng.randint(0, max(1, received // 8))))
    integral = rng.randint(max(0, lo - 200) << 8, (hi + 200) << 8)
    return LaneIn(
        init=False, update=True, freeze=rng.random() < 0.05,
        gsum=received * count, isum=idle * count, count=count,
        fixed_size=0, fixed_interval=0, assured=lo, maximum=hi, scale=65536,
        idle_setpoint=rng.choice((0x0080, rng.randint(0, 0x0400))),
        saturation_setpoint=rng.choice((0x4000, rng.randint(0x1000, 0x8000))),
        kp=rng.randint(0, 0x2000), ki=rng.randint(0, 0x2000),
        integral=integral, demand=rng.randint(0, UNIT_MAX))


def directed_items():
    """Cases at the clamps and the table edges."""
    base = dict(init=False, update=True, freeze=False, gsum=8000, isum=0, count=1,
                fixed_size=0, fixed_interval=0, assured=1000, maximum=5000,
                scale=65536, idle_setpoint=0x0080, saturation_setpoint=0x4000,
                kp=0x0800, ki=0x0400, integral=2000 << 8, demand=2000)
    items = []

    def add(**changes):
        fields = dict(base)
        fields.update(changes)
        items.append(LaneIn(**fields))

    # u far above hi, e of each sign
    add(gsum=60000, isum=0, kp=0xFFFF)
    add(gsum=60000, isum=0, integral=0xFFFFFF, kp=0x0010, saturation_setpoint=0x0100)
    add(gsum=60000, isum=59000, integral=0xFFFFFF, kp=0x0001, idle_setpoint=0)
    add(gsum=60000, isum=1, integral=0xFFFFFF, kp=0, idle_setpoint=0x1000)

    # u far below lo, e of each sign
    add(gsum=60000, isum=50000, integral=0, kp=0xFFFF, idle_setpoint=0)
    add(gsum=60000, isum=0, integral=0, kp=0, saturation_setpoint=0x1000)
    add(gsum=60000, isum=0, integral=0, kp=0x0001, saturation_setpoint=0xFFFF)
    add(gsum=100, isum=100, integral=0, kp=0, idle_setpoint=0)

    # integral at the bounds
    for integral in (1000 << 8, 5000 << 8, (1000 << 8) - 1, (5000 << 8) + 1):
        for isum in (0, 4000):
            add(integral=integral, isum=isum, ki=0xFFFF)
            add(integral=integral, isum=isum, ki=0x0001, kp=0)

    # lo above the maximum, so hi = lo
    add(maximum=500)
    add(maximum=0, assured=UNIT_MAX)
    add(maximum=0, assured=0, fixed_size=0)
    add(maximum=999, update=False)

    # every frame count, hold at count 0
    for count in range(32):
        add(count=count, gsum=200000, isum=30000)
        add(count=count, gsum=(1 << 21) - 1, isum=(1 << 21) - 1)

    # assured scale at full and small values
    for scale in (65536, 65535, 32768, 100, 2, 1, 0, 131071):
        add(scale=scale, assured=UNIT_MAX)
        add(scale=scale, assured=12345)

    # every fixed interval, lo saturating
    for interval in range(8):
        add(fixed_interval=interval, fixed_size=MAX_GRANT)
        add(fixed_interval=interval, fixed_size=UNIT_MAX, assured=UNIT_MAX)
        add(fixed_interval=interval, fixed_size=7, assured=0)

    # hold and freeze
    add(gsum=0, isum=0, demand=0, integral=0)
    add(gsum=0, isum=0, demand=UNIT_MAX, integral=0xFFFFFF)
    add(freeze=True, demand=0, integral=0)
    add(freeze=True, demand=UNIT_MAX, integral=0xFFFFFF)

    # init with and without update, pass-through
    add(init=True, update=False, integral=123, demand=456)
    add(init=True, update=True, integral=123, demand=456)
    add(init=True, update=True, gsum=0, integral=123, demand=456)
    add(init=False, update=False, integral=0xFFFFFF, demand=UNIT_MAX)
    add(init=False, update=False, freeze=True, integral=7, demand=0)

    # largest error and gains, widest products
    add(gsum=(1 << 21) - 1, isum=0, saturation_setpoint=0xFFFF, kp=0xFFFF,
        ki=0xFFFF, maximum=UNIT_MAX, integral=0)
    add(gsum=(1 << 21) - 1, isum=(1 << 21) - 1, idle_setpoint=0, kp=0xFFFF,
        ki=0xFFFF, maximum=UNIT_MAX, integral=0xFFFFFF)
    return items


class LaneBench:
    """Drives the lane and checks it cycle by cycle against a model pipeline."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.pipe = [None] * PI_LATENCY
        self.checked = 0
        self.branches = Counter()

    async def reset(self):
        dut = self.dut
        dut.i_rst_n.value = 0
        dut.i_stall.value = 0
        dut.i_valid.value = 0
        self.drive(random_item(self.rng))
        for _ in range(3):
            await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1

    def drive(self, item):
        for field, port in INPUTS.items():
            getattr(self.dut, port).value = int(getattr(item, field))

    def check_outputs(self, advanced):
        dut = self.dut
        expected = self.pipe[-1]
        valid = int(dut.o_valid.value)
        assert valid == (expected is not None), \
            f"o_valid {valid}, expected {int(expected is not None)} after {self.checked} items"
        if expected is None:
            return
        item, want = expected
        for field in FIELDS:
            got = int(getattr(dut, f"o_{field}").value)
            assert got == getattr(want, field), \
                f"o_{field} {got}, expected {getattr(want, field)} for {item}"
        # Held outputs of a stalled clock cycle are checked again, counted once
        if advanced:
            self.checked += 1

    async def run(self, items, stall_rate=0.0, bubble_rate=0.0):
        """Send items one per unstalled cycle and check every output cycle."""
        dut = self.dut
        pending = list(items)
        while pending or any(entry is not None for entry in self.pipe):
            stall = self.rng.random() < stall_rate
            bubble = not stall and self.rng.random() < bubble_rate
            dut.i_stall.value = int(stall)
            if stall or bubble or not pending:
                # Inputs seen while stalled or idle must not matter
                dut.i_valid.value = int(stall and self.rng.random() < 0.5)
                self.drive(random_item(self.rng))
                entry = None
            else:
                item = pending.pop(0)
                dut.i_valid.value = 1
                self.drive(item)
                want = pi_ref.lane(item)
                self.branches[want.branch] += 1
                entry = (item, want)
            await RisingEdge(dut.i_clk)
            if not stall:
                self.pipe = [entry] + self.pipe[:-1]
            await FallingEdge(dut.i_clk)
            self.check_outputs(not stall)
        dut.i_stall.value = 0
        dut.i_valid.value = 0


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_directed(dut):
    """Clamp, table and init cases, back to back."""
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    bench = LaneBench(dut, random.Random(1))
    await bench.reset()
    items = directed_items()
    await bench.run(items)
    dut._log.info("directed: %d items checked, branches %s",
                  bench.checked, dict(bench.branches))
    assert bench.checked == len(items)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_random_full_rate(dut):
    """Random operands at one T-CONT per clock cycle."""
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    for seed in SEEDS:
        rng = random.Random(seed)
        bench = LaneBench(dut, rng)
        await bench.reset()
        items = [random_item(rng) if rng.random() < 0.5 else operating_item(rng)
                 for _ in range(RANDOM_ITEMS)]
        await bench.run(items)
        dut._log.info("seed %d: %d items checked, branches %s",
                      seed, bench.checked, dict(bench.branches))
        assert bench.checked == len(items)
        for branch in ("hold", "freeze", "pass", "inside_integrate", "above",
                       "above_integrate", "below", "below_integrate"):
            assert bench.branches[branch] > 0, f"seed {seed}: no {branch} case"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_random_stalls(dut):
    """Random operands with stalls and bubbles, order and latency kept."""
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    for seed in SEEDS:
        rng = random.Random(seed + 1000)
        bench = LaneBench(dut, rng)
        await bench.reset()
        items = [random_item(rng) if rng.random() < 0.5 else operating_item(rng)
                 for _ in range(RANDOM_ITEMS)]
        items += directed_items()
        await bench.run(items, stall_rate=0.25, bubble_rate=0.2)
        dut._log.info("seed %d with stalls: %d items checked", seed, bench.checked)
        assert bench.checked == len(items)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_latency(dut):
    """One T-CONT appears exactly PI_LATENCY clock cycles after it is taken."""
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    bench = LaneBench(dut, random.Random(5))
    await bench.reset()
    item = directed_items()[0]
    dut.i_valid.value = 1
    bench.drive(item)
    await RisingEdge(dut.i_clk)
    await FallingEdge(dut.i_clk)
    dut.i_valid.value = 0
    cycles = 1
    while not int(dut.o_valid.value):
        assert cycles < 3 * PI_LATENCY, "no output"
        await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        cycles += 1
    dut._log.info("output after %d clock cycles", cycles)
    assert cycles == PI_LATENCY
    want = pi_ref.lane(item)
    assert int(dut.o_demand.value) == want.demand
    await RisingEdge(dut.i_clk)
    await FallingEdge(dut.i_clk)
    assert not int(dut.o_valid.value), "o_valid longer than one clock cycle"
