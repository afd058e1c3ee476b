"""Observation store unit tests against a transaction-level reference."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from cqmodel.arith import FRAME_COUNT_MAX, OBS_MAX
from cqmodel.model import ObsBank

CLOCK_NS = 10
RAM_LATENCY = 2
UNIT_W = 16
OBS_W = 20
# The engine leaves the closed bank alone while updates taken before a swap finish.
SWAP_GUARD = 4


class ObsReference:
    """Two banks, frame counts and the unread bit, as the interface specification states."""

    def __init__(self, tconts):
        self.banks = [ObsBank(tconts), ObsBank(tconts)]
        self.open = 0
        self.unread = 0
        self.saturated = 0
        self.swaps = 0
        self.skipped = 0

    @property
    def closed(self):
        return self.banks[1 - self.open]

    def take(self, index, data, idle, invalid):
        bank = self.banks[self.open]
        for field, amount in (("data", data), ("idle", idle)):
            values = getattr(bank, field)
            total = values[index] + amount
            if total > OBS_MAX:
                self.saturated += 1
            values[index] = min(total, OBS_MAX)
        bank.invalid[index] |= invalid

    def sync(self, opens_cycle, read_done):
        bank = self.banks[self.open]
        bank.count = min(bank.count + 1, FRAME_COUNT_MAX)
        if opens_cycle and (not self.unread or read_done):
            self.open = 1 - self.open
            self.banks[self.open].count = 0
            self.unread = 1
            self.swaps += 1
            return True
        if opens_cycle:
            self.skipped += 1
        if read_done:
            self.unread = 0
        return False

    def entry(self, index):
        bank = self.closed
        return bank.data[index], bank.idle[index], bank.invalid[index]


def pack_update(index, data, idle, invalid):
    """cq_obs_update_t: index, data units, idle units, invalid (lowest bit)."""
    return (((index << UNIT_W | data) << UNIT_W | idle) << 1) | invalid


def unpack_entry(value):
    """cq_obs_t: invalid (highest bit), data units, idle units."""
    idle = value & OBS_MAX
    data = (value >> OBS_W) & OBS_MAX
    invalid = (value >> (2 * OBS_W)) & 1
    return data, idle, invalid


class ObsBench:
    """Cycle driver: update source, sync source and engine passes, all checked every cycle."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.tconts = int(dut.TCONTS_PER_PORT.value)
        self.ref = ObsReference(self.tconts)
        self.cycle = 0
        self.updates = []
        self.offer = None
        self.refused_before = False
        self.accepted = 0
        self.offered_cycles = 0
        self.syncs = []
        self.engine_ops = []
        self.expected_reads = {}
        self.reads_checked = 0
        self.last_swap = -100
        self.errors = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start())
        dut.i_rst_n.value = 0
        for name in ("i_update_valid", "i_update", "i_sync", "i_opens_cycle", "i_eng_rd_en",
                     "i_eng_rd_index", "i_eng_clr_en", "i_eng_clr_index", "i_eng_read_done"):
            getattr(dut, name).value = 0
        await ClockCycles(dut.i_clk, 3)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        waited = 0
        while not int(dut.o_init_done.value):
            await FallingEdge(dut.i_clk)
            waited += 1
            assert waited <= self.tconts // 2 + 8, "init sweep did not finish"
        dut._log.info("init sweep done after %d cycles", waited)
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.i_clk)
            self.cycle += 1
            self.check_status()

            # Engine read data due now
            due = self.expected_reads.pop(self.cycle, None)
            if due is not None:
                index, expected = due
                got = unpack_entry(int(dut.o_eng_rd_data.value))
                self.reads_checked += 1
                if got != expected:
                    self.errors.append(f"cycle {self.cycle}: closed entry {index} read "
                                       f"{got}, expected {expected}")

            # Offer the next update, holding a refused one
            if self.offer is None and self.updates:
                self.offer = self.updates.pop(0)
            if self.offer is None:
                dut.i_update_valid.value = 0
            else:
                dut.i_update_valid.value = 1
                dut.i_update.value = pack_update(*self.offer)
            ready = int(dut.o_update_ready.value)

            # Sync and engine inputs of this clock cycle
            sync = self.syncs.pop(0) if self.syncs and self.syncs[0][0] <= self.cycle else None
            dut.i_sync.value = int(sync is not None)
            dut.i_opens_cycle.value = int(sync is not None and sync[1])
            read_index, clear_index, read_done = (self.engine_ops.pop(0) if self.engine_ops
                                                  else (None, None, False))
            dut.i_eng_rd_en.value = int(read_index is not None)
            dut.i_eng_rd_index.value = read_index or 0
            dut.i_eng_clr_en.value = int(clear_index is not None)
            dut.i_eng_clr_index.value = clear_index or 0
            dut.i_eng_read_done.value = int(read_done)
            if (read_index is not None or clear_index is not None) and (
                    self.cycle - self.last_swap < SWAP_GUARD):
                raise AssertionError("testbench error: engine access inside the swap guard")

            # Apply this clock cycle to the reference in the order of the specification
            if self.offer is not None:
                self.offered_cycles += 1
                if ready:
                    self.ref.take(*self.offer)
                    self.accepted += 1
                    self.offer = None
                    self.refused_before = False
                else:
                    if self.refused_before:
                        self.errors.append(f"cycle {self.cycle}: update refused twice in a row")
                    self.refused_before = True
            if read_index is not None:
                self.expected_reads[self.cycle + RAM_LATENCY] = (read_index,
                                                                 self.ref.entry(read_index))
            if clear_index is not None:
                self.ref.closed.clear_entry(clear_index)
            if sync is not None:
                if self.ref.sync(sync[1], read_done):
                    self.last_swap = self.cycle
            elif read_done:
                self.ref.unread = 0

    def check_status(self):
        dut = self.dut
        count = int(dut.o_closed_count.value)
        unread = int(dut.o_closed_unread.value)
        if count != self.ref.closed.count or unread != self.ref.unread:
            self.errors.append(f"cycle {self.cycle}: closed count {count} unread {unread}, "
                               f"expected {self.ref.closed.count} {self.ref.unread}")

    def random_update(self, hot):
        rng = self.rng
        index = rng.choice(hot) if rng.random() < 0.6 else rng.randrange(self.tconts)
        large = rng.random() < 0.5
        data = rng.randrange(0xC000, 0x10000) if large else rng.randrange(0x400)
        idle = rng.randrange(0x10000) if rng.random() < 0.5 else 0
        invalid = int(rng.random() < 0.03)
        return index, data, idle, invalid

    def engine_pass(self, gaps=False):
        """Read every closed entry, clear it one clock cycle later on the other half, finish."""
        ops = []
        for index in range(self.tconts):
            ops.append((index, index - 1 if index else None, False))
            if gaps and self.rng.random() < 0.1:
                ops.append((None, None, False))
        ops.append((None, self.tconts - 1, False))
        ops.append((None, None, True))
        return ops

    async def wait_idle(self, limit):
        waited = 0
        while self.updates or self.offer is not None or self.syncs or self.engine_ops:
            await FallingEdge(self.dut.i_clk)
            waited += 1
            assert waited <= limit, "bench did not drain"
        await ClockCycles(self.dut.i_clk, 6)

    async def read_both_banks(self):
        """Swap twice with passes so every entry of both banks is read and checked."""
        for _ in range(2):
            await self.wait_idle(100000)
            if self.ref.unread:
                self.engine_ops = self.engine_pass()
                await self.wait_idle(100000)
            self.syncs = [(self.cycle + 1, True)]
            await self.wait_idle(100)
            assert self.ref.unread, "final sync did not swap"
            await ClockCycles(self.dut.i_clk, SWAP_GUARD)
            self.engine_ops = self.engine_pass()
            await self.wait_idle(100000)

    def raise_errors(self):
        if self.errors:
            for line in self.errors[:20]:
                self.dut._log.error(line)
            raise AssertionError(f"{len(self.errors)} mismatches, first: {self.errors[0]}")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_same_entry_bursts(dut):
    """Back-to-back updates to a few entries at the full rate, with saturation."""
    bench = ObsBench(dut, 1)
    await bench.start()
    for round_number in range(4):
        hot = bench.rng.sample(range(bench.tconts), 3)
        bench.updates = [bench.random_update(hot) for _ in range(400)]
        start = bench.cycle
        await bench.wait_idle(5000)
        cycles = bench.cycle - start
        dut._log.info("round %d: 400 updates in %d clock cycles", round_number, cycles)
        assert cycles <= 2 * 400 + 20, f"update rate too low: {cycles} cycles for 400"
    await bench.read_both_banks()
    dut._log.info("%d updates, %d field saturations, %d reads checked",
                  bench.accepted, bench.ref.saturated, bench.reads_checked)
    assert bench.ref.saturated > 0, "no field reached saturation"
    assert bench.reads_checked == 2 * bench.tconts
    bench.raise_errors()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_invalid_sticky(dut):
    """An invalid update marks the entry until it is cleared, whatever follows."""
    bench = ObsBench(dut, 2)
    await bench.start()
    index = bench.tconts // 2 + 1
    bench.updates = ([(index, 5, 6, 0), (index, 1, 1, 1)] + [(index, 7, 0, 0)] * 6 +
                     [(index ^ 1, 3, 3, 0), (index, 0, 0, 0)])
    await bench.read_both_banks()
    assert bench.reads_checked == 2 * bench.tconts
    # After the passes cleared it, a valid update leaves the entry valid
    bench.updates = [(index, 9, 9, 0)] * 3
    await bench.read_both_banks()
    bench.raise_errors()


@cocotb.test(timeout_time=60, timeout_unit="ms")
@cocotb.parametrize(seed=[3, 4])
async def test_swap_under_traffic(dut, seed):
    """Syncs and swaps while updates stream, with engine passes on the closed bank."""
    bench = ObsBench(dut, seed)
    await bench.start()
    rng = bench.rng
    hot = rng.sample(range(bench.tconts), 4)
    passes = 0
    for _ in range(3000):
        if len(bench.updates) < 8:
            bench.updates.extend(bench.random_update(hot) for _ in range(8))
        if not bench.syncs and rng.random() < 0.02:
            bench.syncs.append((bench.cycle + 1, rng.random() < 0.6))
        if (bench.ref.unread and not bench.engine_ops and
                bench.cycle - bench.last_swap >= SWAP_GUARD and rng.random() < 0.05):
            bench.engine_ops = bench.engine_pass(gaps=True)
            passes += 1
        await FallingEdge(dut.i_clk)
    bench.syncs = []
    await bench.read_both_banks()
    dut._log.info("seed %d: %d updates, %d swaps, %d skipped, %d passes, %d reads checked",
                  seed, bench.accepted, bench.ref.swaps, bench.ref.skipped, passes,
                  bench.reads_checked)
    assert bench.ref.swaps >= 4 and bench.ref.skipped >= 1, "too few swaps or skips"
    bench.raise_errors()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_swap_skip_and_counts(dut):
    """Frame counts saturate, a sync skips the swap while the closed bank is unread."""
    bench = ObsBench(dut, 5)
    await bench.start()

    # Count frames without a boundary, then swap
    for _ in range(5):
        bench.syncs.append((bench.cycle + 2, False))
        await bench.wait_idle(50)
    bench.syncs.append((bench.cycle + 2, True))
    await bench.wait_idle(50)
    assert bench.ref.closed.count == 6 and bench.ref.unread == 1

    # Boundaries while unread only count, up to saturation
    for _ in range(40):
        bench.syncs.append((bench.cycle + 1, True))
        await bench.wait_idle(50)
    assert bench.ref.skipped == 40 and bench.ref.banks[bench.ref.open].count == FRAME_COUNT_MAX

    # Read done in the clock cycle of a boundary sync lets the swap go ahead
    bench.syncs.append((bench.cycle + 1, True))
    bench.engine_ops = [(None, None, True)]
    await bench.wait_idle(50)
    assert bench.ref.swaps == 2 and bench.ref.closed.count == FRAME_COUNT_MAX

    # Read done alone, then a sync without a boundary keeps the banks
    bench.engine_ops = [(None, None, True)]
    await bench.wait_idle(50)
    bench.syncs.append((bench.cycle + 1, False))
    await bench.wait_idle(50)
    assert bench.ref.swaps == 2 and bench.ref.unread == 0
    bench.raise_errors()
