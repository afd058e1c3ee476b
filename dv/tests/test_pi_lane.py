"""PI lane against the PI reference."""

import dataclasses
import random
from collections import Counter

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

import pi_ref
from pi_ref import LaneIn

PI_LATENCY = 16
UNIT_MAX = 65535
CLIMB_MAX = pi_ref.CLIMB_MAX
MAX_GRANT = 19440
SEEDS = (11, 23, 47)
RANDOM_ITEMS = 3000

# Variant of the lane under test, read from its parameter at the start of each test
variant = 0

FIELDS = ("integral", "demand", "assured_scaled", "lo", "hi", "climb", "settle")
INPUTS = {
    "init": "i_init", "update": "i_update", "freeze": "i_freeze",
    "gsum": "i_gsum", "isum": "i_isum", "count": "i_count",
    "fixed_size": "i_fixed_size", "fixed_interval": "i_fixed_interval",
    "assured": "i_assured", "maximum": "i_maximum", "scale": "i_scale",
    "idle_setpoint": "i_idle_setpoint",
    "saturation_setpoint": "i_saturation_setpoint",
    "kp": "i_kp", "ki": "i_ki", "integral": "i_integral", "demand": "i_demand",
    "climb": "i_climb", "settle": "i_settle",
}


def bind_variant(dut):
    """Take the variant from the lane's parameter."""
    global variant
    variant = int(dut.VARIANT.value)
    dut._log.info("variant %d, XGEM header %d units", variant, header())


def header():
    """One XGEM header of the variant under test, in units."""
    return pi_ref.HEADER_UNITS[variant]


def reference(item):
    """Expected lane output of `item` for the variant under test."""
    return pi_ref.lane(dataclasses.replace(item, header=header()))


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


def climb_state(rng):
    """A climb count and settle state that a state can hold: settle only with no climb."""
    pick = rng.random()
    if pick < 0.4:
        return 0, pi_ref.SETTLE_NONE
    if pick < 0.6:
        return 0, rng.choice((pi_ref.SETTLE_DUE, pi_ref.SETTLE_FIRST, pi_ref.SETTLE_SECOND))
    return rng.randint(1, CLIMB_MAX), pi_ref.SETTLE_NONE


def idle_sum(rng, gsum):
    """An idle sum that the received sum holds, edges weighted up."""
    pick = rng.random()
    if pick < 0.1:
        return gsum
    if pick < 0.2:
        return 0
    return rng.randint(0, gsum)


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
    climb, settle = climb_state(rng)
    return LaneIn(
        init=rng.random() < 0.2, update=rng.random() < 0.7,
        freeze=rng.random() < 0.1, gsum=gsum,
        isum=idle_sum(rng, gsum),
        count=rng.randint(0, 31), fixed_size=rng.choice((0, wide_value(rng, 16))),
        fixed_interval=rng.randint(0, 7), assured=wide_value(rng, 16),
        maximum=wide_value(rng, 16), scale=scale,
        idle_setpoint=wide_value(rng, 16), saturation_setpoint=wide_value(rng, 16),
        kp=wide_value(rng, 16), ki=wide_value(rng, 16),
        integral=wide_value(rng, 24), demand=wide_value(rng, 16), climb=climb, settle=settle)


def operating_item(rng):
    """Operands of a T-CONT in service, near its setpoint."""
    lo = rng.randint(0, 4000)
    hi = lo + rng.randint(0, 12000)
    count = rng.choice((1, 2, 4, 8))
    received = rng.randint(1, hi + 2000)
    idle = rng.choice((0, rng.randint(0, max(1, received // 8))))
    integral = rng.randint(max(0, lo - 200) << 8, (hi + 200) << 8)
    climb, settle = climb_state(rng)
    return LaneIn(
        init=False, update=True, freeze=rng.random() < 0.05,
        gsum=received * count, isum=idle * count, count=count,
        fixed_size=0, fixed_interval=0, assured=lo, maximum=hi, scale=65536,
        idle_setpoint=rng.choice((0x0080, rng.randint(0, 0x0400))),
        saturation_setpoint=rng.choice((0x4000, rng.randint(0x1000, 0x8000))),
        kp=rng.randint(0, 0x2000), ki=rng.randint(0, 0x2000),
        integral=integral, demand=rng.randint(0, UNIT_MAX), climb=climb, settle=settle)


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
    add(gsum=100, isum=99, integral=0, kp=0, idle_setpoint=0)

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


# Recommended settings of the interface specification
RECOMMENDED = dict(idle_setpoint=0x0080, saturation_setpoint=0x1000, kp=0x0C00, ki=0x0600)


def follow(item, **observation):
    """The next update of the T-CONT of `item`, its state taken from the reference's output."""
    out = reference(item)
    fields = dict(vars(item))
    fields.update(init=False, update=True, freeze=False, integral=out.integral,
                  demand=out.demand, climb=out.climb, settle=out.settle)
    fields.update(observation)
    return LaneIn(**fields)


def chain(first, observations):
    """Items of one T-CONT over consecutive updates, each starting from the last one's state."""
    items = [first]
    for observation in observations:
        items.append(follow(items[-1], **observation))
    return items


def boost_saturates(item):
    """True when the boosted error of a fully used update hits the 24-bit limit."""
    received, idle = pi_ref.averages(item.gsum, item.isum, item.count)
    holding = item.settle in (pi_ref.SETTLE_FIRST, pi_ref.SETTLE_SECOND)
    if not item.update or item.freeze or received == 0 or holding or idle > 0 or item.climb == 0:
        return False
    target = (item.saturation_setpoint * received) >> pi_ref.SETPOINT_FRAC
    shift = pi_ref.BOOST_SHIFT * min(item.climb, CLIMB_MAX)
    return (target << shift) > pi_ref.ERROR_MAX


def estimator_items():
    """Climb runs, boost saturation, snap, settle, and freeze or hold around them."""
    base = dict(init=False, update=True, freeze=False, gsum=2000, isum=0, count=1,
                fixed_size=0, fixed_interval=0, assured=500, maximum=20000, scale=65536,
                integral=500 << 8, demand=500, climb=0, settle=0, **RECOMMENDED)
    items = []

    def item(**changes):
        fields = dict(base)
        fields.update(changes)
        return LaneIn(**fields)

    # Fully used runs of 1, 2, 3 and 5 updates, each grant used in full, then idle, then plain
    for run, count in ((1, 1), (2, 1), (3, 2), (5, 8)):
        start = item(count=count, gsum=600 * count)
        observations = []
        grant = 600
        for step in range(run - 1):
            grant = min(grant * 2 + step * 100, 20000)
            observations.append(dict(gsum=grant * count, isum=0))
        observations += [dict(gsum=9000 * count, isum=1500 * count),
                         dict(gsum=12000 * count, isum=3000 * count),
                         dict(gsum=8000 * count, isum=400 * count),
                         dict(gsum=8000 * count, isum=0)]
        items += chain(start, observations)

    # Each shift at small and large received rates, and at the largest gains
    for climb in range(CLIMB_MAX + 1):
        for received in (1, 37, 1000, 16383, 65535):
            items.append(item(climb=climb, gsum=received, maximum=65535))
        items.append(item(climb=climb, gsum=(1 << 21) - 1, count=1, maximum=65535,
                          saturation_setpoint=0xFFFF, kp=0xFFFF, ki=0xFFFF, integral=0))
        items.append(item(climb=climb, gsum=30000, maximum=65535, integral=0xFFFFFF,
                          kp=0x0001, ki=0xFFFF))

    # The 24-bit limit of the boosted error, below, at and past it
    for setpoint, received in ((0x8000, 16383), (0x8000, 16384), (0x4000, 40000),
                               (0xFFFF, 65535), (0x1000, 65535), (0x2000, 65535)):
        for climb in (1, 2):
            items.append(item(climb=climb, gsum=received, saturation_setpoint=setpoint,
                              maximum=65535, integral=1000 << 8))

    # First snap (after a climb) and second snap (settle 1): inside, at hi, at lo, D = 0
    for climb, settle in ((1, 0), (2, 0), (0, 1)):
        state = dict(climb=climb, settle=settle)
        items.append(item(gsum=8000, isum=800, **state))
        items.append(item(gsum=8000, isum=800, maximum=3000, **state))
        items.append(item(gsum=8000, isum=7990, assured=6000, **state))
        items.append(item(gsum=100, isum=100, **state))
        items.append(item(gsum=100, isum=100, assured=0, **state))
        items.append(item(gsum=30, isum=header() + 1, assured=0, **state))
        items.append(item(gsum=65535, isum=header() + 1, idle_setpoint=0xFFFF, maximum=65535,
                          **state))
        items.append(item(gsum=65535, isum=header() + 1, idle_setpoint=0xFFFF, maximum=0,
                          assured=0, **state))
        items.append(item(gsum=(1 << 21) - 1, isum=(1 << 20), count=3, maximum=65535,
                          **state))

    # Settle states 1, 2 and 3 under each kind of observation
    for settle in (pi_ref.SETTLE_DUE, pi_ref.SETTLE_FIRST, pi_ref.SETTLE_SECOND):
        for observation in (dict(gsum=8000, isum=0), dict(gsum=8000, isum=800),
                            dict(gsum=0, isum=0), dict(gsum=0, isum=0, count=0),
                            dict(freeze=True), dict(freeze=True, gsum=8000, isum=0),
                            dict(update=False), dict(init=True)):
            items.append(item(settle=settle, demand=7000, integral=7000 << 8, **observation))
            items.append(item(settle=settle, demand=9, integral=30000 << 8, **observation))

    # The whole snap sequence, with a freeze or a hold at each settle state
    climb_run = [dict(gsum=4000, isum=0), dict(gsum=9000, isum=0)]
    sequence = [dict(gsum=20000, isum=6000), dict(gsum=9000, isum=1000),
                dict(gsum=7000, isum=400), dict(gsum=7300, isum=300),
                dict(gsum=7400, isum=250), dict(gsum=7400, isum=230)]
    items += chain(item(gsum=2000), climb_run + sequence)
    for position in range(1, 5):
        for skip in (dict(freeze=True), dict(gsum=0, isum=0),
                     dict(freeze=True, gsum=0, isum=0)):
            observations = climb_run + sequence[:position] + [skip] + sequence[position:]
            items += chain(item(gsum=2000), observations)

    # Plain updates around the idle setpoint's share plus the allowance, at low and high rates
    for received in (30, 31, 300, 1000, 8000, 65535):
        share = (RECOMMENDED["idle_setpoint"] * received) >> pi_ref.SETPOINT_FRAC
        for idle in range(share, share + header() + 2):
            if 0 < idle <= received:
                items.append(item(gsum=received, isum=idle, assured=0, maximum=65535,
                                  integral=received << 8, demand=received))

    # A low rate that the first rule drove to a limit cycle, with idle of one header and one more
    items += chain(item(gsum=30, isum=0, assured=0, maximum=1000, integral=30 << 8, demand=30),
                   [dict(gsum=30, isum=0), dict(gsum=60, isum=30), dict(gsum=31, isum=1),
                    dict(gsum=31, isum=1), dict(gsum=31, isum=1), dict(gsum=31, isum=1)])
    padded = 31 + header()
    items += chain(item(gsum=30, isum=0, assured=0, maximum=1000, integral=30 << 8, demand=30),
                   [dict(gsum=30, isum=0), dict(gsum=padded, isum=header()),
                    dict(gsum=padded, isum=header()), dict(gsum=padded + 1, isum=header() + 1),
                    dict(gsum=padded, isum=header())])

    # Idle of exactly one header and of one unit more, after a climb and with settle 1,
    # as one frame and as an average over four
    for climb, settle in ((1, 0), (2, 0), (0, 1)):
        state = dict(climb=climb, settle=settle)
        for idle in (1, header(), header() + 1):
            items.append(item(gsum=8000, isum=idle, **state))
            items.append(item(gsum=90, isum=idle, assured=0, **state))
            items.append(item(gsum=8000, isum=idle, maximum=3000, assured=3000, **state))
        items.append(item(gsum=32000, count=4, isum=4 * header() + 3, **state))
        items.append(item(gsum=32000, count=4, isum=4 * header() + 4, **state))

    # A backlogged climb padded by one header, then by one unit more
    for padding in (header(), header() + 1):
        items += chain(item(gsum=2000), [dict(gsum=4000, isum=0), dict(gsum=9000, isum=0),
                                         dict(gsum=9000, isum=padding),
                                         dict(gsum=9000, isum=padding),
                                         dict(gsum=9000, isum=0)])

    # Freeze and hold in the middle of a climb and right after a snap
    for climb in (1, 2):
        for observation in (dict(freeze=True), dict(gsum=0, isum=0), dict(gsum=0, isum=0),
                            dict(gsum=5, isum=5)):
            items += chain(item(climb=climb - 1, gsum=3000),
                           [observation, dict(gsum=6000, isum=0)])
    for observation in (dict(freeze=True), dict(gsum=0, isum=0)):
        items += chain(item(climb=2, gsum=8000, isum=900),
                       [observation, dict(gsum=5000, isum=300), dict(gsum=5000, isum=0)])

    # Pass-through and init with a climb or settle held
    for climb, settle in ((1, 0), (2, 0), (0, 1), (0, 2), (0, 3)):
        items.append(item(update=False, climb=climb, settle=settle))
        items.append(item(init=True, update=False, climb=climb, settle=settle))
        items.append(item(init=True, climb=climb, settle=settle))
    return items


def snap_clamps(items):
    """Count the snaps of `items` by branch and by the bound that clamped them, if any."""
    counts = Counter()
    for x in items:
        out = reference(x)
        if out.branch not in ("snap", "snap2"):
            continue
        received, idle = pi_ref.averages(x.gsum, x.isum, x.count)
        rate = received - idle
        raw = rate + ((x.idle_setpoint * rate) >> pi_ref.SETPOINT_FRAC) + header()
        side = "lo" if raw < out.lo else "hi" if raw > out.hi else "inside"
        counts[(out.branch, side)] += 1
    return counts


def allowance_cases(items):
    """Count the updates after a climb or with settle 1 whose idle is one header or one more."""
    counts = Counter()
    for x in items:
        if x.init or not x.update or x.freeze or not (x.climb or x.settle == pi_ref.SETTLE_DUE):
            continue
        received, idle = pi_ref.averages(x.gsum, x.isum, x.count)
        if received and idle - header() in (0, 1):
            kind = "climb" if x.climb else "settle"
            counts[(kind, idle - header(), reference(x).branch.startswith("snap"))] += 1
    return counts


def branch_states(items):
    """Count the (branch, settle before) pairs that the reference gives for `items`."""
    return Counter((reference(x).branch, x.settle if not x.init else 0) for x in items)


class LaneBench:
    """Drives the lane and checks it cycle by cycle against a model pipeline."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.pipe = [None] * PI_LATENCY
        self.checked = 0
        self.branches = Counter()
        # Look up the handles once; every clock cycle writes every input and reads every output.
        # The outputs are looked up at their first check, where the simulator warns about them.
        self.inputs = [(field, getattr(dut, port)) for field, port in INPUTS.items()]
        self.outputs = None

    async def reset(self):
        dut = self.dut
        dut.i_rst_n.value = 0
        dut.i_stall.value = 0
        dut.i_valid.value = 0
        # Rate shift 0, the only one of the XGS-PON and GPON variants
        dut.i_shift.value = 0
        self.drive(random_item(self.rng))
        for _ in range(3):
            await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1

    def drive(self, item):
        for field, handle in self.inputs:
            handle.value = int(getattr(item, field))

    def check_outputs(self, advanced):
        dut = self.dut
        expected = self.pipe[-1]
        valid = int(dut.o_valid.value)
        assert valid == (expected is not None), \
            f"o_valid {valid}, expected {int(expected is not None)} after {self.checked} items"
        if expected is None:
            return
        item, want = expected
        if self.outputs is None:
            self.outputs = [(field, getattr(dut, f"o_{field}")) for field in FIELDS]
        for field, handle in self.outputs:
            got = int(handle.value)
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
                want = reference(item)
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
    bind_variant(dut)
    bench = LaneBench(dut, random.Random(1))
    await bench.reset()
    items = directed_items()
    await bench.run(items)
    dut._log.info("directed: %d items checked, branches %s",
                  bench.checked, dict(bench.branches))
    assert bench.checked == len(items)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_estimator(dut):
    """Climb runs, boost saturation, snap, settle, freeze and hold, back to back."""
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    bind_variant(dut)
    bench = LaneBench(dut, random.Random(2))
    await bench.reset()
    items = estimator_items()
    await bench.run(items)
    dut._log.info("estimator: %d items checked, branches %s",
                  bench.checked, dict(bench.branches))
    assert bench.checked == len(items)
    saturated = sum(boost_saturates(item) for item in items)
    dut._log.info("estimator: %d items with the boosted error saturated", saturated)
    assert saturated >= 4, "too few saturated boosts"
    for branch in ("freeze", "hold", "settle", "snap", "snap2", "pass"):
        assert bench.branches[branch] > 0, f"no {branch} case"
    states = branch_states(items)
    for settle in (pi_ref.SETTLE_DUE, pi_ref.SETTLE_FIRST, pi_ref.SETTLE_SECOND):
        for branch in ("freeze", "hold"):
            assert states[(branch, settle)] > 0, f"no {branch} with settle {settle}"
    for settle in (pi_ref.SETTLE_FIRST, pi_ref.SETTLE_SECOND):
        assert states[("settle", settle)] > 0, f"no settle hold from settle {settle}"
    assert states[("snap2", pi_ref.SETTLE_DUE)] > 0, "no second snap"
    clamps = snap_clamps(items)
    dut._log.info("estimator: snaps by bound %s", dict(clamps))
    for branch in ("snap", "snap2"):
        for side in ("lo", "hi", "inside"):
            assert clamps[(branch, side)] > 0, f"no {branch} {side}"
    for climb in range(1, CLIMB_MAX + 1):
        assert any(branch.endswith(f"_boost{climb}") for branch in bench.branches), \
            f"no update with a climb of {climb}"
    allowance = allowance_cases(items)
    dut._log.info("estimator: idle of one header (0) or one more (1) by kind and snap %s",
                  dict(allowance))
    for kind in ("climb", "settle"):
        assert allowance[(kind, 0, False)] > 0, f"no plain update after {kind} at idle H"
        assert allowance[(kind, 1, True)] > 0, f"no snap after {kind} at idle H + 1"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_random_full_rate(dut):
    """Random operands at one T-CONT per clock cycle."""
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    bind_variant(dut)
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
                       "above_integrate", "below", "below_integrate", "settle", "snap"):
            assert bench.branches[branch] > 0, f"seed {seed}: no {branch} case"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_random_stalls(dut):
    """Random operands with stalls and bubbles, order and latency kept."""
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    bind_variant(dut)
    for seed in SEEDS:
        rng = random.Random(seed + 1000)
        bench = LaneBench(dut, rng)
        await bench.reset()
        items = [random_item(rng) if rng.random() < 0.5 else operating_item(rng)
                 for _ in range(RANDOM_ITEMS)]
        items += directed_items() + estimator_items()
        await bench.run(items, stall_rate=0.25, bubble_rate=0.2)
        dut._log.info("seed %d with stalls: %d items checked", seed, bench.checked)
        assert bench.checked == len(items)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_latency(dut):
    """One T-CONT appears exactly PI_LATENCY clock cycles after it is taken."""
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    bind_variant(dut)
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
    want = reference(item)
    assert int(dut.o_demand.value) == want.demand
    await RisingEdge(dut.i_clk)
    await FallingEdge(dut.i_clk)
    assert not int(dut.o_valid.value), "o_valid longer than one clock cycle"
