"""Statistics unit against a reference written from the specification."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

STATS_W = 48
STATS_MASK = (1 << STATS_W) - 1
LANE_W = 64
FIGURE_MASK = (1 << 32) - 1
OBS_MAX = (1 << 20) - 1
CYCLE_UNITS_MAX = (1 << 20) - 1
SLOT_STATS_READ, SLOT_STATS_TAKE, SLOT_STATS_CLEAR = 4, 5, 6
SLOT_STATE_READ = 2
SLOT_DONE_DELAY = 3
STATS_LATENCY = 3
INIT_SLACK = 64
SEEDS = (5, 17, 29)
MACRO_SHAPES = ((64, 21), (64, 25), (64, 28), (64, 256), (128, 64), (256, 32), (256, 34),
                (256, 256), (2048, 39))


class StatsRef:
    """Granted, used and idle counters per entry, and the port sums of a computation."""

    def __init__(self, entries):
        self.entries = [[0, 0, 0] for _ in range(entries)]
        self.opens_cycle = 0
        self.sum_used = 0
        self.sum_idle = 0

    def start(self, opens_cycle):
        self.opens_cycle = opens_cycle
        self.sum_used = 0
        self.sum_idle = 0

    def add(self, index, granted, used, idle):
        entry = self.entries[index]
        for field, amount in enumerate((granted, used, idle)):
            entry[field] = (entry[field] + amount) & STATS_MASK
        self.sum_used = (self.sum_used + used) & FIGURE_MASK
        self.sum_idle = (self.sum_idle + idle) & FIGURE_MASK

    def read(self, index):
        return tuple(self.entries[index])

    def read_and_clear(self, index):
        value = self.read(index)
        self.entries[index] = [0, 0, 0]
        return value


def unpack(rdata):
    """Split a table entry into its three lanes, the lane tops and the bits above zero."""
    fields = []
    for lane in range(3):
        word = rdata >> (LANE_W * lane) & ((1 << LANE_W) - 1)
        assert word >> STATS_W == 0, f"lane {lane} has bits set above bit {STATS_W - 1}"
        fields.append(word & STATS_MASK)
    assert rdata >> (3 * LANE_W) == 0, "bits set above the third lane"
    return tuple(fields)


def preset(ram, address, word, width):
    """Write one word straight into a RAM wrapper's flop array or macro models."""
    if hasattr(ram, "g_flop"):
        ram.g_flop.mem[address].value = word
        return
    for depth, macro_width in MACRO_SHAPES:
        name = f"g_{depth}x{macro_width}"
        if not hasattr(ram.g_macro.g_row[0].g_column[0], name):
            continue
        row, macro_address = divmod(address, depth)
        for column in range((width + macro_width - 1) // macro_width):
            part = word >> (column * macro_width) & ((1 << macro_width) - 1)
            block = getattr(ram.g_macro.g_row[row].g_column[column], name)
            block.u_macro.mem[macro_address].value = part
        return
    raise AssertionError("no known RAM shape to preset")


def units(rng, top):
    pick = rng.random()
    if pick < 0.1:
        return 0
    if pick < 0.15:
        return top
    if pick < 0.5:
        return rng.randint(0, 40000)
    return rng.randint(0, top)


class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.index_w = len(dut.i_index)
        self.num_ports = int(dut.NUM_PORTS.value)
        self.tconts = int(dut.TCONTS_PER_PORT.value)
        self.ppe = self.num_ports // 2
        self.local_w = (self.tconts - 1).bit_length()
        self.entries = self.ppe * self.tconts
        self.ref = StatsRef(self.entries)
        self.recent = deque([None] * (STATS_LATENCY + 1), maxlen=STATS_LATENCY + 1)
        self.slot_pending = None
        self.take_open = None
        self.slots_checked = 0
        self.items = 0
        self.cycle = 0

    def entry_index(self, pie, local):
        return pie << self.local_w | local

    async def reset(self, start_clock=True):
        dut = self.dut
        if start_clock:
            cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
        for name in ("i_stall", "i_comp_start", "i_opens_cycle", "i_valid", "i_index",
                     "i_granted", "i_used", "i_idle", "i_slot_go", "i_slot_op", "i_slot_index"):
            getattr(dut, name).value = 0
        dut.i_rst_n.value = 0
        await Timer(1, "ns")
        for _ in range(3):
            await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        bound = self.tconts * self.num_ports // 4 + INIT_SLACK
        for cycles in range(bound + 1):
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            if int(dut.o_init_done.value):
                break
        assert int(dut.o_init_done.value), f"init sweep longer than {bound} clock cycles"
        dut._log.info("init sweep done after %d clock cycles (bound %d)", cycles + 1, bound)
        await FallingEdge(dut.i_clk)

    # One clock cycle of the emulated engine, inputs set after the falling edge
    async def step(self, stall=0, item=None, slot=None):
        dut = self.dut
        dut.i_stall.value = stall
        dut.i_valid.value = 0
        dut.i_slot_go.value = 0
        if item is not None:
            index, granted, used, idle = item
            dut.i_valid.value = 1
            dut.i_index.value = index
            dut.i_granted.value = granted
            dut.i_used.value = used
            dut.i_idle.value = idle
        if slot is not None:
            op, index = slot
            dut.i_slot_go.value = 1
            dut.i_slot_op.value = op
            dut.i_slot_index.value = index
        await RisingEdge(dut.i_clk)
        await ReadOnly()
        self.cycle += 1
        if not stall:
            self.recent.append(None if item is None else item[0])
        if item is not None and not stall:
            self.ref.add(*item)
            self.items += 1
        if slot is not None and slot[0] in (SLOT_STATS_READ, SLOT_STATS_TAKE, SLOT_STATS_CLEAR):
            op, index = slot
            expected = (0, 0, 0)
            if op == SLOT_STATS_READ:
                expected = self.ref.read(index)
            elif op == SLOT_STATS_TAKE:
                expected = self.ref.read_and_clear(index)
            self.slot_pending = [SLOT_DONE_DELAY - 1, op, index, expected]
        elif self.slot_pending is not None and slot is None:
            self.slot_pending[0] -= 1
        self.check_slot_done()
        await FallingEdge(dut.i_clk)

    def check_slot_done(self):
        done = int(self.dut.o_slot_done.value)
        if self.slot_pending is None or self.slot_pending[0] > 0:
            assert not done, f"slot done without a slot in cycle {self.cycle}"
            return
        _, op, index, expected = self.slot_pending
        assert done, f"slot {op} on entry {index} not done {SLOT_DONE_DELAY} cycles after it"
        if op != SLOT_STATS_CLEAR:
            got = unpack(int(self.dut.o_slot_rdata.value))
            assert got == expected, f"slot {op} of entry {index}: {got} != {expected}"
        self.slots_checked += 1
        self.slot_pending = None

    def in_flight(self, index):
        return index in self.recent

    def slot_choice(self, upcoming):
        """Pick the next slot: the clear of an open read and clear, or a read near the pass."""
        if self.take_open is not None:
            index = self.take_open
            if self.in_flight(index):
                return None
            self.take_open = None
            return SLOT_STATS_CLEAR, index
        candidates = [index for index in upcoming[:3] if index is not None]
        candidates += [index for index in self.recent if index is not None]
        if not candidates or self.rng.random() < 0.3:
            candidates = [self.rng.randrange(self.entries)]
        index = self.rng.choice(candidates)
        if self.in_flight(index):
            return None
        if self.rng.random() < 0.5:
            self.take_open = index
            return SLOT_STATS_TAKE, index
        return SLOT_STATS_READ, index

    async def computation(self, pie, opens_cycle, start, stall_rate=0.0, slot_rate=0.0,
                          other_op_rate=0.0):
        """Emulate one computation's estimate pass on port pie of the engine."""
        dut = self.dut
        dut.i_comp_start.value = 1
        dut.i_opens_cycle.value = opens_cycle
        await self.step()
        dut.i_comp_start.value = 0
        self.ref.start(opens_cycle)
        order = [self.entry_index(pie, (start + k) % self.tconts) for k in range(self.tconts)]
        pending = order if opens_cycle else []
        position = 0
        drain = STATS_LATENCY + 1
        while position < len(pending) or drain > 0:
            upcoming = pending[position:]
            slot_free = self.slot_pending is None
            if slot_free and self.rng.random() < slot_rate:
                if self.rng.random() < other_op_rate:
                    slot = (SLOT_STATE_READ, self.rng.randrange(self.entries))
                else:
                    slot = self.slot_choice(upcoming)
                if slot is not None:
                    await self.step(stall=1, slot=slot)
                    continue
            if self.rng.random() < stall_rate:
                await self.step(stall=1)
                continue
            if position < len(pending):
                item = (pending[position], units(self.rng, CYCLE_UNITS_MAX),
                        units(self.rng, OBS_MAX), units(self.rng, OBS_MAX))
                position += 1
                await self.step(item=item)
            else:
                drain -= 1
                await self.step()
        self.check_sums()

    def check_sums(self):
        dut = self.dut
        got = (int(dut.o_sum_opens_cycle.value), int(dut.o_sum_used.value),
               int(dut.o_sum_idle.value))
        expected = (self.ref.opens_cycle, self.ref.sum_used, self.ref.sum_idle)
        assert got == expected, f"port sums {got} != {expected}"

    async def idle_slot(self, op, index):
        """Run one slot between passes and wait for its answer."""
        await self.step(slot=(op, index))
        while self.slot_pending is not None:
            await self.step()

    async def read_all(self):
        for index in range(self.entries):
            await self.idle_slot(SLOT_STATS_READ, index)

    async def read_and_clear(self, index):
        await self.idle_slot(SLOT_STATS_TAKE, index)
        await self.idle_slot(SLOT_STATS_CLEAR, index)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_init_clears(dut):
    """Every entry reads zero after the init sweep, whatever the RAM held."""
    bench = Bench(dut, random.Random(1))
    await bench.reset()
    await bench.read_all()
    dut._log.info("%d entries read zero after reset", bench.slots_checked)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_full_rate(dut):
    """Back-to-back computations of every port without stalls, read back between them."""
    rng = random.Random(3)
    bench = Bench(dut, rng)
    await bench.reset()
    for round_number in range(6):
        for pie in range(bench.ppe):
            opens = 1 if round_number % 3 != 1 else 0
            await bench.computation(pie, opens, rng.randrange(bench.tconts))
        for _ in range(8):
            await bench.idle_slot(SLOT_STATS_READ, rng.randrange(bench.entries))
    await bench.read_all()
    dut._log.info("%d items added, %d slots checked", bench.items, bench.slots_checked)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_stalls_and_slots(dut):
    """Random stalls, reads and read-and-clears racing the pass, then a full read-back."""
    for seed in SEEDS:
        rng = random.Random(seed)
        bench = Bench(dut, rng)
        await bench.reset(start_clock=seed == SEEDS[0])
        for _ in range(10):
            pie = rng.randrange(bench.ppe)
            await bench.computation(pie, int(rng.random() < 0.8), rng.randrange(bench.tconts),
                                    stall_rate=rng.choice((0.05, 0.2, 0.5)),
                                    slot_rate=rng.choice((0.1, 0.3)), other_op_rate=0.2)
            for _ in range(rng.randint(0, 6)):
                await bench.step()
        while bench.take_open is not None or bench.slot_pending is not None:
            slot = bench.slot_choice([]) if bench.slot_pending is None else None
            await bench.step(slot=slot)
        await bench.read_all()
        dut._log.info("seed %d: %d items added, %d slots checked", seed, bench.items,
                      bench.slots_checked)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_read_and_clear(dut):
    """A read and clear returns the entry once, then counts start from zero."""
    rng = random.Random(7)
    bench = Bench(dut, rng)
    await bench.reset()
    await bench.computation(0, 1, 0)
    target = bench.entry_index(0, 3)
    await bench.read_and_clear(target)
    await bench.idle_slot(SLOT_STATS_READ, target)
    assert bench.ref.read(target) == (0, 0, 0)
    await bench.computation(0, 1, 5)
    await bench.idle_slot(SLOT_STATS_READ, target)

    # Take an entry just ahead of the pass, clear it after the pass has added to it
    bench.take_open = None
    dut.i_comp_start.value = 1
    dut.i_opens_cycle.value = 1
    await bench.step()
    dut.i_comp_start.value = 0
    bench.ref.start(1)
    order = [bench.entry_index(0, k) for k in range(bench.tconts)]
    for position, index in enumerate(order):
        if position == 4:
            await bench.step(stall=1, slot=(SLOT_STATS_TAKE, order[6]))
        await bench.step(item=(index, 1000 + position, 2000 + position, 3000 + position))
    for _ in range(STATS_LATENCY + 1):
        await bench.step()
    await bench.idle_slot(SLOT_STATS_CLEAR, order[6])
    await bench.idle_slot(SLOT_STATS_READ, order[6])
    bench.check_sums()
    assert bench.ref.read(order[6]) == (1006, 2006, 3006)
    await bench.read_all()
    dut._log.info("read and clear checked, %d slots", bench.slots_checked)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_wrap(dut):
    """Counters wrap at 2^48, started near the top through the RAM arrays."""
    rng = random.Random(9)
    bench = Bench(dut, rng)
    await bench.reset()
    halves = [dut.g_half[0].u_ram, dut.g_half[1].u_ram]
    for index in range(bench.entries):
        values = [STATS_MASK - rng.randint(0, 3 * OBS_MAX) for _ in range(3)]
        bench.ref.entries[index] = list(values)
        word = values[0] | values[1] << STATS_W | values[2] << (2 * STATS_W)
        preset(halves[index & 1], index >> 1, word, 3 * STATS_W)
    await bench.step()
    for pie in range(bench.ppe):
        for _ in range(2):
            await bench.computation(pie, 1, rng.randrange(bench.tconts))
    await bench.read_all()
    wrapped = sum(1 for entry in bench.ref.entries for value in entry if value < (1 << 40))
    assert wrapped > 0, "no counter wrapped"
    dut._log.info("%d counters wrapped past 2^48", wrapped)
