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
COUNT_MAX = pi_ref.COUNT_MAX
CAUTION_MAX = pi_ref.CAUTION_MAX
MAX_GRANT = 19440
SEEDS = (11, 23, 47)
RANDOM_ITEMS = 3000

# Variant of the lane under test, read from its parameter at the start of each test
variant = 0

# PI fields of i_pi and o_pi (cq_pi_state_t), (name, width) from bit 0 upwards
PI_FIELDS = (("fresh", 1), ("caution", 2), ("probe", 1), ("low", 1), ("epoch_count", 5),
             ("epoch_mean", 16))
PI_NAMES = tuple(name for name, _ in PI_FIELDS)
FIELDS = ("integral", "demand", "assured_scaled", "lo", "hi")
INPUTS = {
    "init": "i_init", "update": "i_update", "freeze": "i_freeze",
    "gsum": "i_gsum", "isum": "i_isum", "count": "i_count",
    "fixed_size": "i_fixed_size", "fixed_interval": "i_fixed_interval",
    "assured": "i_assured", "maximum": "i_maximum", "scale": "i_scale",
    "idle_setpoint": "i_idle_setpoint",
    "kp": "i_kp", "ki": "i_ki", "integral": "i_integral", "demand": "i_demand",
}

# Every case and action the update table gives, and the branches of the PI
TABLE_CASES = (("freeze", "held"), ("hold", "held"), ("full", "held"), ("full", "probe"),
               ("epoch", "snap"), ("epoch", "pi"), ("low", "snap"), ("low", "pi"),
               ("plain", "pi"))
BRANCHES = ("inside_integrate", "above", "above_integrate", "below", "below_integrate")


def pack_pi(values):
    word, shift = 0, 0
    for name, width in PI_FIELDS:
        word |= (int(values[name]) & ((1 << width) - 1)) << shift
        shift += width
    return word


def unpack_pi(word):
    values, shift = {}, 0
    for name, width in PI_FIELDS:
        values[name] = (word >> shift) & ((1 << width) - 1)
        shift += width
    return values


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


def pi_fields(rng, near=None):
    """PI fields a state can hold: none open, an epoch (probing or not) or a low run, and now and
    then any bits at all. `near` is a rate the open mean lies close to."""
    mean = wide_value(rng, 16) if near is None else max(0, min(UNIT_MAX, near + rng.randint(
        -near // 4 - 2, near // 4 + 2)))
    caution = rng.randint(0, CAUTION_MAX)
    fresh = int(rng.random() < 0.3)
    pick = rng.random()
    if pick < 0.3:
        return dict(epoch_mean=0, epoch_count=0, low=0, probe=0, caution=caution, fresh=fresh)
    if pick < 0.7:
        count = rng.choice((rng.randint(1, 4), rng.randint(1, COUNT_MAX), COUNT_MAX))
        probe = int(count >= pi_ref.threshold(caution, fresh) or rng.random() < 0.2)
        return dict(epoch_mean=mean, epoch_count=count, low=0, probe=probe, caution=caution,
                    fresh=fresh)
    if pick < 0.9:
        return dict(epoch_mean=mean, epoch_count=1, low=1, probe=0, caution=caution, fresh=fresh)
    return dict(epoch_mean=wide_value(rng, 16), epoch_count=rng.randint(0, COUNT_MAX),
                low=rng.randint(0, 1), probe=rng.randint(0, 1), caution=caution, fresh=fresh)


def idle_sum(rng, gsum, count):
    """An idle sum that the received sum holds: none, a pad of up to one header a frame, or any,
    edges weighted up."""
    pick = rng.random()
    if pick < 0.1:
        return gsum
    if pick < 0.25:
        return 0
    if pick < 0.45:
        return min(gsum, rng.randint(1, (header() + 1) * max(count, 1)))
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
    count = rng.randint(0, 31)
    return LaneIn(
        init=rng.random() < 0.2, update=rng.random() < 0.7,
        freeze=rng.random() < 0.1, gsum=gsum,
        isum=idle_sum(rng, gsum, count),
        count=count, fixed_size=rng.choice((0, wide_value(rng, 16))),
        fixed_interval=rng.randint(0, 7), assured=wide_value(rng, 16),
        maximum=wide_value(rng, 16), scale=scale,
        idle_setpoint=wide_value(rng, 16), kp=wide_value(rng, 16), ki=wide_value(rng, 16),
        integral=wide_value(rng, 24), demand=wide_value(rng, 16), **pi_fields(rng))


def operating_item(rng):
    """Operands of a T-CONT in service, its readings near its grant estimate."""
    lo = rng.randint(0, 4000)
    hi = lo + rng.randint(0, 12000)
    count = rng.choice((1, 2, 4, 8))
    integral = rng.randint(max(0, lo - 200) << 8, (hi + 200) << 8)
    grant = integral >> 8
    received = max(1, grant + rng.randint(-grant // 2 - 1, grant // 8 + 2))
    idle = rng.choice((0, 0, rng.randint(1, header()), rng.randint(0, max(1, received // 8)),
                       rng.randint(0, received)))
    idle = min(idle, received)
    return LaneIn(
        init=False, update=True, freeze=rng.random() < 0.05,
        gsum=received * count, isum=idle * count, count=count,
        fixed_size=0, fixed_interval=0, assured=lo, maximum=hi, scale=65536,
        idle_setpoint=rng.choice((0x0080, rng.randint(0, 0x0400))),
        kp=rng.choice((0x0100, rng.randint(0, 0x1400))),
        ki=rng.choice((0x0100, rng.randint(0, 0x1400))),
        integral=integral, demand=rng.randint(0, UNIT_MAX),
        **pi_fields(rng, near=received - idle))


def directed_items():
    """Cases at the clamps and the table edges."""
    base = dict(init=False, update=True, freeze=False, gsum=8000, isum=0, count=1,
                fixed_size=0, fixed_interval=0, assured=1000, maximum=5000,
                scale=65536, idle_setpoint=0x0080, kp=0x0800, ki=0x0400,
                integral=2000 << 8, demand=2000)
    items = []

    def add(**changes):
        fields = dict(base)
        fields.update(changes)
        items.append(LaneIn(**fields))

    # u far above hi, e of each sign
    add(gsum=60000, isum=50000, kp=0xFFFF)
    add(gsum=60000, isum=59000, integral=0xFFFFFF, kp=0x0001, idle_setpoint=0)
    add(gsum=60000, isum=1000, integral=0xFFFFFF, kp=0, idle_setpoint=0x1000)
    add(gsum=60000, isum=30000, integral=0xFFFFFF, kp=0x1000, idle_setpoint=0)

    # u far below lo, e of each sign
    add(gsum=60000, isum=50000, integral=0, kp=0xFFFF, idle_setpoint=0)
    add(gsum=60000, isum=100, integral=0, kp=0, idle_setpoint=0)
    add(gsum=100, isum=100, integral=0, kp=0, idle_setpoint=0)
    add(gsum=100, isum=99, integral=0, kp=0, idle_setpoint=0)
    add(gsum=100, isum=99, integral=300 << 8, kp=0xFFFF, idle_setpoint=0)

    # integral at the bounds
    for integral in (1000 << 8, 5000 << 8, (1000 << 8) - 1, (5000 << 8) + 1):
        for isum in (0, 100, 4000):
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

    # init with and without update, pass-through, with every PI field set
    full_fields = dict(epoch_mean=UNIT_MAX, epoch_count=COUNT_MAX, low=1, probe=1,
                       caution=CAUTION_MAX, fresh=1)
    add(init=True, update=False, integral=123, demand=456, **full_fields)
    add(init=True, update=True, integral=123, demand=456, **full_fields)
    add(init=True, update=True, gsum=0, integral=123, demand=456, **full_fields)
    add(init=True, update=True, gsum=8000, isum=7000, integral=123, demand=456, **full_fields)
    add(init=False, update=False, integral=0xFFFFFF, demand=UNIT_MAX, **full_fields)
    add(init=False, update=False, freeze=True, integral=7, demand=0)

    # largest error and gains, widest products
    add(gsum=(1 << 21) - 1, isum=(1 << 20), idle_setpoint=0xFFFF, kp=0xFFFF,
        ki=0xFFFF, maximum=UNIT_MAX, integral=0xFFFFFF)
    add(gsum=(1 << 21) - 1, isum=(1 << 21) - 1, idle_setpoint=0, kp=0xFFFF,
        ki=0xFFFF, maximum=UNIT_MAX, integral=0)
    add(gsum=(1 << 21) - 1, isum=(1 << 20), idle_setpoint=0xFFFF, kp=0xFFFF, ki=0xFFFF,
        maximum=UNIT_MAX, integral=0xFFFFFF, epoch_mean=UNIT_MAX, epoch_count=COUNT_MAX)
    add(gsum=(1 << 21) - 1, isum=(1 << 20), idle_setpoint=0xFFFF, kp=0xFFFF, ki=0xFFFF,
        maximum=UNIT_MAX, integral=0xFFFFFF, epoch_mean=0, epoch_count=COUNT_MAX, probe=1)
    return items


# Recommended settings of the interface specification
RECOMMENDED = dict(idle_setpoint=0x0080, kp=0x0100, ki=0x0100)


def follow(item, **observation):
    """The next update of the T-CONT of `item`, its state taken from the reference's output."""
    out = reference(item)
    fields = dict(vars(item))
    fields.update(init=False, update=True, freeze=False, integral=out.integral,
                  demand=out.demand, **{name: getattr(out, name) for name in PI_NAMES})
    fields.update(observation)
    return LaneIn(**fields)


def chain(first, observations):
    """Items of one T-CONT over consecutive updates, each starting from the last one's state."""
    items = [first]
    for observation in observations:
        items.append(follow(items[-1], **observation))
    return items


def table_items():
    """Epochs, probes at each caution with and without fresh, probe sizes, snaps, low runs, pads,
    and freeze and hold in the middle of them."""
    base = dict(init=False, update=True, freeze=False, gsum=2000, isum=0, count=1,
                fixed_size=0, fixed_interval=0, assured=500, maximum=20000, scale=65536,
                integral=2000 << 8, demand=2000, **RECOMMENDED)
    items = []

    def item(**changes):
        fields = dict(base)
        fields.update(changes)
        return LaneIn(**fields)

    def used(grant, count=1):
        return dict(gsum=grant * count, isum=0, count=count)

    def emptied(data, idle, count=1):
        return dict(gsum=(data + idle) * count, isum=idle * count, count=count)

    # A rate step up: fully used readings until the probe, the probe, then the queue empties
    # after a short or a long probe, at each caution with and without fresh
    for caution in range(CAUTION_MAX + 1):
        for fresh in (0, 1):
            limit = pi_ref.threshold(caution, fresh)
            for extra in (0, 1, 2, 3, 5):
                readings = [used(2000 + 40 * k) for k in range(limit + extra)]
                start = item(caution=caution, fresh=fresh)
                items += chain(start, readings + [emptied(2600, 900), emptied(2500, 300),
                                                  emptied(2480, 100)])

    # Probe lengths past the threshold up to the count limit, and a long probe over four frames
    for run in (12, 20, 30, 31, 34):
        items += chain(item(caution=3), [used(3000 + 11 * k) for k in range(run)]
                       + [emptied(3100, 1500)])
    items += chain(item(caution=1, **used(2000, count=4)),
                   [used(2100 + 50 * k, count=4) for k in range(9)]
                   + [emptied(2300, 700, count=4)])

    # Epochs that end before any probe, with n from 1 to 31 and gains that n pushes to the cap
    for count in range(1, COUNT_MAX + 1):
        for kp, ki in ((0x0100, 0x0100), (0x0C00, 0x0600), (0x0001, 0xFFFF)):
            items.append(item(epoch_mean=1990 + count, epoch_count=count, caution=3, kp=kp,
                              ki=ki, **emptied(2050, 400)))
    for count in (1, 2, 15, 16, 17, 30, 31):
        items.append(item(epoch_mean=65000, epoch_count=count, caution=CAUTION_MAX, probe=0,
                          **emptied(60000, 40, count=1), maximum=UNIT_MAX))
        items.append(item(epoch_mean=0, epoch_count=count, **emptied(1, 3000)))

    # Probes that end within K + 2 readings on a rate whose grant lies just below, at and above
    # 5/4 of the estimate, and a held probe that keeps its maximum
    for caution, fresh, count in ((0, 0, 2), (1, 0, 4), (3, 1, 3), (2, 0, 6)):
        for data in (2300, 2400, 2430, 2500, 3000):
            items.append(item(probe=1, caution=caution, fresh=fresh, epoch_count=count,
                              epoch_mean=data, demand=20000, **emptied(data, 600)))
        for skip in (dict(freeze=True), dict(gsum=0, isum=0)):
            items.append(item(probe=1, caution=caution, fresh=fresh, epoch_count=count,
                              epoch_mean=2100, demand=20000, **skip))

    # A probe at caution 3 that raises no further, and a snap that keeps caution
    items += chain(item(caution=3, probe=1, epoch_count=2, epoch_mean=2000),
                   [emptied(2000, 600)])
    items += chain(item(caution=3, fresh=1, probe=1, epoch_count=7, epoch_mean=2400),
                   [emptied(2500, 800), used(2600), used(2600), used(2600), used(2600),
                    used(2600), emptied(2550, 900)])

    # Pads: a pad of one header counts as fully used inside and outside an epoch, one unit more
    # ends an epoch
    for pad in (1, header(), header() + 1):
        items += chain(item(), [used(2000), emptied(1990, pad), emptied(1990, pad),
                                emptied(1990, pad), emptied(1990, pad)])
        items.append(item(**emptied(2000, pad)))
        items.append(item(epoch_count=3, epoch_mean=2000, **emptied(2000, pad)))
        items.append(item(epoch_count=1, low=1, epoch_mean=600, **emptied(2000, pad)))
        items.append(item(epoch_count=2, epoch_mean=2000, **emptied(2000, pad, count=4)))

    # Jumps: at the floor E <= lo + A a fully used reading above E + (E >> 2) + A probes at once,
    # one at the bound holds, and above the floor none jumps; also from a demand of 0
    for estimate in (500, 500 + header() + 1, 500 + header() + 2):
        bound = estimate + (estimate >> 2) + header() + 1
        for data in (bound, bound + 1, UNIT_MAX):
            floor = dict(integral=estimate << 8, demand=estimate)
            items.append(item(**floor, **used(data)))
            items.append(item(**floor, **emptied(data - header(), header())))
            items.append(item(**floor, caution=3, epoch_count=1, epoch_mean=600, **used(data)))
    items += chain(item(integral=0, demand=0, assured=0, maximum=50),
                   [used(50), used(50), emptied(30, 20), emptied(30, 20)])

    # A rate step down: two low readings snap to their mean, one low reading takes the PI, and a
    # low run ends with a plain or a fully used reading
    for first, second in ((800, 820), (1400, 1300), (100, 0), (1499, 1499), (1500, 1500)):
        items += chain(item(), [emptied(first, 1000), emptied(second, 1000),
                                emptied(second, 300), emptied(second, 200)])
    items += chain(item(), [emptied(800, 1200), emptied(1900, 150), emptied(800, 1200),
                            used(2100), emptied(700, 1300), emptied(700, 1300)])
    items += chain(item(), [emptied(800, 1200), used(2000), used(2000), emptied(1900, 200)])

    # Snaps at the bounds: a low snap and a probe snap clamped to lo and to hi
    for assured, maximum in ((900, 20000), (100, 850), (3000, 20000), (100, 2500)):
        items += chain(item(assured=assured, maximum=maximum, integral=2000 << 8),
                       [emptied(800, 1200), emptied(810, 1200)])
        items += chain(item(assured=assured, maximum=maximum, integral=2000 << 8,
                            probe=1, epoch_count=6, epoch_mean=2500, caution=0),
                       [emptied(2600, 500)])

    # A low run whose first reading lay above the maximum snaps to hi
    items.append(item(maximum=1000, integral=1000 << 8, demand=1000, low=1, epoch_count=1,
                      epoch_mean=1400, **emptied(700, 1300)))

    # Freeze and hold in the middle of an epoch, of a probe and of a low run
    for skip in (dict(freeze=True), dict(gsum=0, isum=0), dict(gsum=500, isum=500, count=0)):
        items += chain(item(), [used(2100), skip, used(2150), skip, used(2200), used(2200),
                                skip, emptied(2200, 300)])
        items += chain(item(), [emptied(900, 1100), skip, emptied(950, 1100), emptied(950, 100)])

    # Low readings and PI branches against the bounds, from estimates inside and outside them
    for assured, maximum in ((1900, 20000), (100, 2100), (0, 0), (2300, 20000), (100, 1700)):
        for data, idle in ((1400, 800), (1600, 500), (2050, 60), (10, 2000)):
            items.append(item(assured=assured, maximum=maximum, **emptied(data, idle)))

    # Probe starts at each caution: max(E, D) times 8, 4 or 2 below hi, at it and capped, E or D
    # the larger, and hi at caution 0
    for caution in range(CAUTION_MAX + 1):
        limit = pi_ref.threshold(caution, 0)
        for maximum in (20000, 16000, 9000, 8000, 4500, 4000):
            for data in (1800, 2600):
                items.append(item(caution=caution, maximum=maximum, epoch_count=limit - 1,
                                  epoch_mean=2000, **used(data)))

    # A probe start from an estimate below lo, after lo rose, is raised to lo
    items.append(item(caution=2, assured=3000, integral=500 << 8, demand=3000, epoch_count=7,
                      epoch_mean=400, **used(400)))

    # A probe on: a reading that filled the grant, G >= H - (H >> 4) of the held demand H,
    # doubles H up to hi, and one unit less keeps H; demands inside, below lo and above hi
    for demand in (3200, 12000, 20000, 25000, 400, 17):
        held = min(max(demand, base["assured"]), base["maximum"])
        fill = held - (held >> 4)
        for received in (fill - 1, fill, held):
            items.append(item(probe=1, caution=1, epoch_count=3, epoch_mean=2000, demand=demand,
                              **used(received)))

    # A probe that starts at 4 x D and doubles on each filled grant up to hi, then ends
    items += chain(item(caution=2, epoch_count=7, epoch_mean=2000, **used(2100)),
                   [used(8400), used(16000), used(20000), used(19000), emptied(4000, 10000)])

    # Low runs of no data keep their mean at 0 and snap at K, at each caution with and without
    # fresh, then start again
    for caution in range(CAUTION_MAX + 1):
        for fresh in (0, 1):
            limit = pi_ref.threshold(caution, fresh)
            items += chain(item(caution=caution, fresh=fresh, **emptied(0, 1200)),
                           [emptied(0, 1200)] * limit)

    # A low run of no data that a step leaves at mean 0, then data that snaps it past 2 readings
    items += chain(item(caution=3, **emptied(0, 1200)),
                   [emptied(0, 1200)] * 2 + [emptied(1, 1200), emptied(300, 1200)])
    items.append(item(low=1, epoch_count=5, epoch_mean=700, **emptied(800, 1200)))

    # Low snaps with fresh set raise caution up to its maximum and clear fresh
    for caution in range(CAUTION_MAX + 1):
        items += chain(item(caution=caution, fresh=1, **emptied(800, 1200)),
                       [emptied(820, 1200), emptied(820, 1200)])

    # Pass-through and init with every kind of PI fields held
    for fields in (dict(epoch_count=3, epoch_mean=700), dict(low=1, epoch_count=1),
                   dict(probe=1, epoch_count=9, caution=2, fresh=1)):
        items.append(item(update=False, **fields))
        items.append(item(init=True, update=False, **fields))
        items.append(item(init=True, **fields))
    return items


class LaneBench:
    """Drives the lane and checks it cycle by cycle against a model pipeline."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.pipe = [None] * PI_LATENCY
        self.checked = 0
        self.cases = Counter()
        self.branches = Counter()
        # Look up the handles once; every clock cycle writes every input and reads every output.
        # The outputs are looked up at their first check, where the simulator warns about them.
        self.inputs = [(field, getattr(dut, port)) for field, port in INPUTS.items()]
        self.pi_input = dut.i_pi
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
        self.pi_input.value = pack_pi(vars(item))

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
                f"o_{field} {got}, expected {getattr(want, field)} ({want.case}) for {item}"
        got_pi = unpack_pi(int(dut.o_pi.value))
        for name in PI_NAMES:
            assert got_pi[name] == getattr(want, name), \
                f"o_pi.{name} {got_pi[name]}, expected {getattr(want, name)} ({want.case}) " \
                f"for {item}"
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
                self.cases[want.case.name, want.case.action] += 1
                self.branches[want.case.branch] += 1
                entry = (item, want)
            await RisingEdge(dut.i_clk)
            if not stall:
                self.pipe = [entry] + self.pipe[:-1]
            await FallingEdge(dut.i_clk)
            self.check_outputs(not stall)
        dut.i_stall.value = 0
        dut.i_valid.value = 0


def expect_table(log, bench, where):
    """Every case and action of the update table and every PI branch was met."""
    log.info("%s: cases %s", where, dict(bench.cases))
    log.info("%s: PI branches %s", where, dict(bench.branches))
    for name, action in TABLE_CASES:
        assert bench.cases[name, action] > 0, f"{where}: no {name} case with {action}"
    assert bench.cases["pass", ""] > 0, f"{where}: no pass-through"
    for branch in BRANCHES:
        assert bench.branches[branch] > 0, f"{where}: no PI branch {branch}"


def table_coverage(items):
    """Count what the reference does with `items`: epoch PI updates by n, probe decisions by
    caution and fresh, probe sizes, low snaps by cause, caution raised at its limit, and weighted
    gains at the cap."""
    counts = Counter()
    for x in items:
        if x.init or not x.update:
            continue
        out = reference(x)
        name, action = out.case.name, out.case.action
        received, idle = pi_ref.averages(x.gsum, x.isum, x.count)
        rate = received - idle
        if name == "full" and action == "probe" and not x.probe:
            units = max(pi_ref.estimate(x.integral), rate)
            if x.caution == 0:
                counts["probe_start", 0, "hi"] += 1
            else:
                scaled = units << (4 - x.caution)
                side = "capped" if scaled > out.hi else "at_hi" if scaled == out.hi else "scaled"
                counts["probe_start", x.caution, side] += 1
            if x.caution > 0 and units << (4 - x.caution) < out.lo:
                counts["probe_start_lo"] += 1
        if name == "full" and action == "probe" and x.probe:
            held = pi_ref.clamp(x.demand, out.lo, out.hi)
            if received >= held - (held >> 4):
                counts["probe_grow", "capped" if held << 1 > out.hi else "doubled"] += 1
            else:
                counts["probe_grow", "kept"] += 1
        if name == "low":
            if x.low:
                mean, count = pi_ref.mean_step(x.epoch_mean, x.epoch_count, rate)
            else:
                mean, count = pi_ref.mean_step(0, 0, rate)
            if action == "snap":
                cause = "zero_mean" if mean == 0 else "count_2" if count == 2 else "past_2"
                counts["low_snap", cause] += 1
                if x.fresh:
                    counts["low_snap_fresh", x.caution] += 1
            elif mean == 0 and count >= 2:
                counts["low_wait"] += 1
        if name == "epoch" and action == "pi":
            weight = min(x.epoch_count + 1, COUNT_MAX)
            counts["epoch_n", weight] += 1
            if weight * x.kp > pi_ref.GAIN_CAP:
                counts["gain_capped"] += 1
            if x.probe:
                counts["caution_raised", x.caution] += 1
        if name == "full":
            counts["threshold", x.caution, x.fresh, action] += 1
            if x.epoch_count == COUNT_MAX:
                counts["count_saturated"] += 1
        if name == "epoch" and action == "snap":
            counts["snap_caution", x.caution] += 1
            weight = min(x.epoch_count + 1, COUNT_MAX)
            long_probe = weight > pi_ref.threshold(x.caution, x.fresh) + 2
            counts["snap_cause", "long" if long_probe else "rise"] += 1
        if name in ("freeze", "hold") and x.probe:
            counts["held_probe"] += 1
        if action == "snap":
            received, idle = pi_ref.averages(x.gsum, x.isum, x.count)
            mean, _ = pi_ref.mean_step(x.epoch_mean, x.epoch_count, received - idle)
            raw = pi_ref.target(mean, x.idle_setpoint, header())
            side = "lo" if raw < out.lo else "hi" if raw > out.hi else "inside"
            counts["snap_bound", name, side] += 1
        if 0 < idle <= header() and name == "full":
            opened = x.epoch_count > 0 and not x.low
            counts["pad_in_epoch" if opened else "pad_opens_epoch"] += 1
        if name == "full" and action == "probe" and not x.probe:
            count = 1 if x.low else min(x.epoch_count + 1, COUNT_MAX)
            if count < pi_ref.threshold(x.caution, x.fresh):
                counts["jump"] += 1
    return counts


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_directed(dut):
    """Clamp and init cases, back to back."""
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    bind_variant(dut)
    bench = LaneBench(dut, random.Random(1))
    await bench.reset()
    items = directed_items()
    await bench.run(items)
    dut._log.info("directed: %d items checked, cases %s", bench.checked, dict(bench.cases))
    assert bench.checked == len(items)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_table(dut):
    """Epochs, probes, snaps, low runs, pads, freeze and hold, back to back."""
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    bind_variant(dut)
    bench = LaneBench(dut, random.Random(2))
    await bench.reset()
    items = table_items()
    await bench.run(items)
    dut._log.info("table: %d items checked", bench.checked)
    assert bench.checked == len(items)
    expect_table(dut._log, bench, "table")
    counts = table_coverage(items)
    dut._log.info("table: coverage %s", dict(sorted(counts.items(), key=str)))
    for weight in range(2, COUNT_MAX + 1):
        assert counts["epoch_n", weight] > 0, f"no epoch PI with n = {weight}"
    for caution in range(CAUTION_MAX + 1):
        for fresh in (0, 1):
            for action in ("held", "probe"):
                assert counts["threshold", caution, fresh, action] > 0, \
                    f"no full reading {action} at caution {caution} fresh {fresh}"
        assert counts["caution_raised", caution] > 0, f"no short probe at caution {caution}"
        assert counts["snap_caution", caution] > 0, f"no probe snap at caution {caution}"
    for name in ("epoch", "low"):
        for side in ("lo", "hi", "inside"):
            assert counts["snap_bound", name, side] > 0, f"no {name} snap at {side}"
    for cause in ("long", "rise"):
        assert counts["snap_cause", cause] > 0, f"no probe snap after a {cause} probe"
    assert counts["probe_start", 0, "hi"] > 0, "no probe start at caution 0"
    for caution in range(1, CAUTION_MAX + 1):
        for side in ("scaled", "at_hi", "capped"):
            assert counts["probe_start", caution, side] > 0, \
                f"no probe start at caution {caution} {side.replace('_', ' ')}"
    for grow in ("doubled", "capped", "kept"):
        assert counts["probe_grow", grow] > 0, f"no probe on whose demand was {grow}"
    for cause in ("zero_mean", "count_2", "past_2"):
        assert counts["low_snap", cause] > 0, f"no low snap by {cause.replace('_', ' ')}"
    for caution in range(CAUTION_MAX + 1):
        assert counts["low_snap_fresh", caution] > 0, f"no fresh low snap at caution {caution}"
    for key in ("gain_capped", "count_saturated", "pad_in_epoch", "pad_opens_epoch", "jump",
                "held_probe", "probe_start_lo", "low_wait"):
        assert counts[key] > 0, f"no {key.replace('_', ' ')} case"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_random_full_rate(dut):
    """Random operands and PI fields at one T-CONT per clock cycle."""
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    bind_variant(dut)
    for seed in SEEDS:
        rng = random.Random(seed)
        bench = LaneBench(dut, rng)
        await bench.reset()
        items = [random_item(rng) if rng.random() < 0.5 else operating_item(rng)
                 for _ in range(RANDOM_ITEMS)]
        await bench.run(items)
        dut._log.info("seed %d: %d items checked", seed, bench.checked)
        assert bench.checked == len(items)
        expect_table(dut._log, bench, f"seed {seed}")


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
        items += directed_items() + table_items()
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
