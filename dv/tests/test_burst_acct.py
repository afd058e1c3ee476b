"""Burst accounting unit tests with a stub map and a descriptor-level reference.

In the 25G/50G variant a closed allocation's word sums are converted to quanta at the rate
shift s of its burst's profile, ceil(words / 2^(2 - s)). The profile set only changes while no
allocation is open or queued, so the set in force when an allocation closes is known here.
"""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

CLOCK_NS = 10
LOOKUP_LATENCY = 3
UNIT_W = 16
UNIT_MAX = (1 << UNIT_W) - 1
LOCAL_W = 10
PROFILE_W = 2
NUM_PROFILES = 4
SHIFT_W = 2
VARIANT_50G = 2


class Descriptor:
    def __init__(self, alloc_id, length, idle=0, header_error=0, burst_start=0, burst_end=0,
                 lost=0, profile=0):
        self.alloc_id = alloc_id
        self.profile = profile
        self.shifts = (0,) * NUM_PROFILES
        self.length = length
        self.idle = idle
        self.header_error = header_error
        self.burst_start = burst_start
        self.burst_end = burst_end
        self.lost = lost
        self.marked = 0


def words_to_quanta(words, shift):
    """Quanta that carry the words at a rate shift, rounded up."""
    per_quantum = 1 << (2 - shift)
    return -(-words // per_quantum)


class AcctReference:
    """Allocation rules of the descriptor stream, applied to the accepted descriptors."""

    def __init__(self, mapping, variant):
        self.mapping = mapping
        self.variant = variant
        self.burst_profile = 0
        self.open = None
        self.updates = []
        self.unmapped = 0
        self.header_errors = 0
        self.lost = 0

    def close(self, shifts):
        alloc_id, data, idle, invalid, profile = self.open
        self.open = None
        if self.variant == VARIANT_50G:
            data = words_to_quanta(data, shifts[profile])
            idle = words_to_quanta(idle, shifts[profile])
        if alloc_id in self.mapping:
            self.updates.append((self.mapping[alloc_id], data, idle, invalid))
        else:
            self.unmapped += 1

    def take(self, desc):
        if self.open is None or self.open[0] != desc.alloc_id or desc.burst_start:
            if self.open is not None:
                self.close(desc.shifts)
            if desc.burst_start:
                self.burst_profile = desc.profile
            self.open = [desc.alloc_id, 0, 0, 0, self.burst_profile]
        allocation = self.open
        if desc.header_error:
            allocation[3] = 1
            self.header_errors += 1
        if desc.lost:
            allocation[3] = 1
            self.lost += 1
        if desc.marked:
            allocation[3] = 1
        if not desc.header_error and not desc.lost:
            field = 2 if desc.idle else 1
            allocation[field] = min(allocation[field] + desc.length, UNIT_MAX)
        if desc.burst_end or desc.lost:
            self.close(desc.shifts)


def unpack_update(value):
    """cq_obs_update_t: index, data units, idle units, invalid (lowest bit)."""
    invalid = value & 1
    idle = (value >> 1) & UNIT_MAX
    data = (value >> (1 + UNIT_W)) & UNIT_MAX
    index = (value >> (1 + 2 * UNIT_W)) & ((1 << LOCAL_W) - 1)
    return index, data, idle, invalid


class AcctBench:
    """Descriptor source, stub map with the fixed lookup latency, update sink, event counters."""

    def __init__(self, dut, seed, id_w):
        self.dut = dut
        self.rng = random.Random(seed)
        self.id_w = id_w
        self.variant = int(dut.VARIANT.value)
        self.shifts = (0,) * NUM_PROFILES
        ids = self.rng.sample(range(1 << id_w), 48)
        self.mapping = {alloc_id: self.rng.randrange(1 << LOCAL_W) for alloc_id in ids[:32]}
        self.pool = ids
        self.cycle = 0
        self.schedule = []
        self.presented = {}
        self.lookups = {}
        self.lookup_count = 0
        self.lookup_busy_rate = 0.3
        self.lookup_busy_last = -3
        self.lookup_refused = 0
        self.ready_probability = 1.0
        self.ready_never_twice_low = True
        self.last_ready = 1
        self.updates = []
        self.events = {"unmapped": 0, "header_error": 0, "lost_burst": 0, "fifo_overflow": 0}
        self.dropped = []
        self.overflow_clear = False
        self.init_at = 0
        self.queue_peak = 0
        self.errors = []

    async def start(self, init_delay=20):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start())
        dut.i_rst_n.value = 0
        for name in ("i_init_done", "i_desc_valid", "i_desc_alloc_id", "i_desc_length",
                     "i_desc_idle", "i_desc_header_error", "i_desc_burst_start",
                     "i_desc_burst_end", "i_desc_lost", "i_desc_profile", "i_profile_shift",
                     "i_lookup_ready", "i_lookup_valid",
                     "i_lookup_found",
                     "i_lookup_index", "i_update_ready", "i_overflow_clear"):
            getattr(dut, name).value = 0
        await ClockCycles(dut.i_clk, 3)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        self.init_at = init_delay
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.i_clk)
            self.cycle += 1

            # Registered event pulses describe the previous clock cycle
            for name in self.events:
                if int(getattr(dut, "o_" + name).value):
                    self.events[name] += 1
                    if name == "fifo_overflow":
                        self.dropped.append(self.cycle - 1)

            # Queue depth seen through the hierarchy
            self.queue_peak = max(self.queue_peak, int(dut.u_queue.o_count.value))

            # Shared lookup port, taken by a report at most one clock cycle in three
            busy = (self.cycle - self.lookup_busy_last >= 3 and
                    self.rng.random() < self.lookup_busy_rate)
            if busy:
                self.lookup_busy_last = self.cycle
            dut.i_lookup_ready.value = int(not busy)

            # Stub map answers
            if int(dut.o_lookup_valid.value):
                if busy:
                    self.lookup_refused += 1
                else:
                    alloc_id = int(dut.o_lookup_alloc_id.value)
                    self.lookups[self.cycle + LOOKUP_LATENCY] = alloc_id
                    self.lookup_count += 1
            answer = self.lookups.pop(self.cycle, None)
            dut.i_lookup_valid.value = int(answer is not None)
            dut.i_lookup_found.value = int(answer in self.mapping)
            dut.i_lookup_index.value = self.mapping.get(answer, 0)

            # Update sink
            ready = int(self.rng.random() < self.ready_probability)
            if self.ready_never_twice_low and not self.last_ready:
                ready = 1
            self.last_ready = ready
            dut.i_update_ready.value = ready
            if int(dut.o_update_valid.value) and ready:
                self.updates.append(unpack_update(int(dut.o_update.value)))

            # Descriptor source
            dut.i_init_done.value = int(self.cycle >= self.init_at)
            desc = None
            if self.schedule and self.schedule[0][0] <= self.cycle:
                desc = self.schedule.pop(0)[1]
                self.presented[self.cycle] = desc
            dut.i_desc_valid.value = int(desc is not None)
            if desc is not None:
                dut.i_desc_alloc_id.value = desc.alloc_id
                dut.i_desc_length.value = desc.length
                dut.i_desc_idle.value = desc.idle
                dut.i_desc_header_error.value = desc.header_error
                dut.i_desc_burst_start.value = desc.burst_start
                dut.i_desc_burst_end.value = desc.burst_end
                dut.i_desc_lost.value = desc.lost
                dut.i_desc_profile.value = desc.profile
                desc.shifts = self.shifts
            dut.i_profile_shift.value = sum(
                shift << (SHIFT_W * k) for k, shift in enumerate(self.shifts))
            dut.i_overflow_clear.value = int(self.overflow_clear)
            self.overflow_clear = False

    def set_shifts(self, shifts):
        """Rate shifts of the four profiles, changed only with no allocation in flight."""
        assert not self.schedule and not self.lookups
        self.shifts = tuple(shifts)

    def random_shifts(self):
        top = 2 if self.variant == VARIANT_50G else 3
        return [self.rng.randint(0, top) for _ in range(NUM_PROFILES)]

    def random_bursts(self, count, lost_probability=0.1):
        """Descriptors of whole bursts; a lost burst sends lost descriptors from the cut on.

        Every descriptor carries a random profile index, of which only the burst start's counts.
        """
        rng = self.rng
        stream = []
        for _ in range(count):
            allocations = [rng.choice(self.pool) for _ in range(rng.randint(1, 4))]
            cut = rng.randrange(len(allocations)) if rng.random() < lost_probability else None
            burst = []
            for position, alloc_id in enumerate(allocations):
                if cut is not None and position >= cut:
                    if position == cut and rng.random() < 0.5:
                        burst.append(Descriptor(alloc_id, rng.randrange(1, 2000)))
                    burst.append(Descriptor(alloc_id, rng.randrange(1, 2000), lost=1))
                    continue
                for _ in range(rng.randint(1, 5)):
                    large = rng.random() < 0.2
                    burst.append(Descriptor(
                        alloc_id, rng.randrange(20000, 65536) if large else rng.randrange(1, 3000),
                        idle=int(rng.random() < 0.3), header_error=int(rng.random() < 0.05)))
            for desc in burst:
                desc.profile = rng.randrange(NUM_PROFILES)
            burst[0].burst_start = 1
            if not burst[-1].lost:
                burst[-1].burst_end = 1
            stream.extend(burst)
        return stream

    def queue_stream(self, stream, spacing=3, jitter=True):
        cycle = max(self.cycle + 1, self.schedule[-1][0] + spacing if self.schedule else 0)
        for desc in stream:
            self.schedule.append((cycle, desc))
            cycle += spacing + (self.rng.choice((0, 0, 0, 1, 5)) if jitter else 0)

    async def drain(self, limit):
        waited = 0
        while self.schedule or self.lookups:
            await FallingEdge(self.dut.i_clk)
            waited += 1
            assert waited <= limit, "descriptor stream did not drain"
        await ClockCycles(self.dut.i_clk, 200)

    def reference(self):
        """Apply the accepted descriptors, marking the one after each drop."""
        ref = AcctReference(self.mapping, self.variant)
        dropped = set(self.dropped)
        mark = False
        for cycle in sorted(self.presented):
            desc = self.presented[cycle]
            if cycle < self.init_at:
                continue
            if cycle in dropped:
                mark = True
                continue
            desc.marked = int(mark)
            mark = False
            ref.take(desc)
        return ref

    def check(self):
        ref = self.reference()
        dut = self.dut
        if self.updates != ref.updates:
            for position, (got, expected) in enumerate(zip(self.updates, ref.updates)):
                if got != expected:
                    self.errors.append(f"update {position}: got {got}, expected {expected}")
                    break
            self.errors.append(f"{len(self.updates)} updates, expected {len(ref.updates)}")
        for name, expected in (("unmapped", ref.unmapped), ("header_error", ref.header_errors),
                               ("lost_burst", ref.lost)):
            if self.events[name] != expected:
                self.errors.append(f"{name} pulses {self.events[name]}, expected {expected}")
        dut._log.info("%d updates, %d unmapped, %d header errors, %d lost, %d drops, "
                      "%d lookups, %d refused once at the shared port", len(self.updates),
                      ref.unmapped, ref.header_errors, ref.lost, len(self.dropped),
                      self.lookup_count, self.lookup_refused)
        if self.errors:
            for line in self.errors[:20]:
                dut._log.error(line)
            raise AssertionError(f"{len(self.errors)} mismatches, first: {self.errors[0]}")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_stream_rate(dut):
    """Bursts at one descriptor every three clock cycles, sink ready at least every other cycle."""
    bench = AcctBench(dut, 7, len(dut.i_desc_alloc_id))
    await bench.start(init_delay=60)
    bench.set_shifts(bench.random_shifts())
    bench.ready_probability = 0.5
    early = bench.random_bursts(3)[:5]
    bench.queue_stream(early, jitter=False)
    await ClockCycles(dut.i_clk, 50)
    assert bench.lookup_count == 0, "descriptors before init done were not ignored"
    bench.queue_stream(bench.random_bursts(600), jitter=False)
    await bench.drain(40000)
    assert bench.events["fifo_overflow"] == 0, "queue overflowed at the stated rate"
    dut._log.info("queue peak %d of 8 at one descriptor every three clock cycles",
                  bench.queue_peak)
    assert bench.queue_peak <= 2, f"queue grew to {bench.queue_peak} at the stated rate"
    assert not int(dut.o_overflow_sticky.value)
    assert bench.lookup_count > 0
    bench.check()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_corner_sequences(dut):
    """Close and open in one descriptor, reopen by burst start, lost for another alloc-ID."""
    bench = AcctBench(dut, 8, len(dut.i_desc_alloc_id))
    await bench.start(init_delay=5)
    bench.set_shifts((0, 1, 2, 0))
    mapped = list(bench.mapping)
    unmapped = [alloc_id for alloc_id in bench.pool if alloc_id not in bench.mapping]
    a, b, c = mapped[:3]
    stream = [
        # A then B with burst end: closes A, opens and closes B
        Descriptor(a, 100, burst_start=1), Descriptor(a, 50, idle=1),
        Descriptor(b, 70, burst_end=1),
        # burst start on the same alloc-ID reopens
        Descriptor(c, 10, burst_start=1), Descriptor(c, 11, burst_start=1),
        Descriptor(c, 12, burst_end=1),
        # lost for another alloc-ID: closes C, opens and closes an invalid one
        Descriptor(a, 5, burst_start=1), Descriptor(b, 9, lost=1), Descriptor(c, 9, lost=1),
        # header error marks invalid, length not counted
        Descriptor(a, 300, burst_start=1), Descriptor(a, 40, header_error=1),
        Descriptor(unmapped[0], 8), Descriptor(unmapped[0], 8, burst_end=1),
        # saturation of one allocation
        Descriptor(b, 40000, burst_start=1), Descriptor(b, 40000), Descriptor(b, 65535, idle=1),
        Descriptor(b, 1, idle=1, burst_end=1),
        # saturation at the slowest and the fastest rate of the variant
        Descriptor(c, 65535, burst_start=1, profile=2), Descriptor(c, 3, burst_end=1),
        Descriptor(c, 65535, idle=1, burst_start=1, profile=3), Descriptor(c, 2, burst_end=1),
    ]
    bench.queue_stream(stream, jitter=False)
    await bench.drain(2000)
    bench.check()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_overflow(dut):
    """A stalled sink backs the queue up; drops mark the next accepted descriptor's allocation."""
    bench = AcctBench(dut, 9, len(dut.i_desc_alloc_id))
    await bench.start()
    bench.set_shifts(bench.random_shifts())
    bench.ready_probability = 0.0
    bench.ready_never_twice_low = False
    bench.queue_stream(bench.random_bursts(40, lost_probability=0.0), spacing=1, jitter=False)
    await ClockCycles(dut.i_clk, 150)
    assert bench.events["fifo_overflow"] > 0, "no drop with the sink stalled"
    assert int(dut.o_overflow_sticky.value), "overflow sticky not set"
    bench.ready_probability = 1.0
    bench.ready_never_twice_low = True
    await bench.drain(5000)
    bench.overflow_clear = True
    await ClockCycles(dut.i_clk, 3)
    assert not int(dut.o_overflow_sticky.value), "overflow sticky not cleared"
    bench.queue_stream(bench.random_bursts(50), jitter=False)
    await bench.drain(5000)
    assert not int(dut.o_overflow_sticky.value)
    bench.check()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_profile_rates(dut):
    """Profiles taken at burst start, kept by later allocations, word sums rounded up to quanta."""
    bench = AcctBench(dut, 10, len(dut.i_desc_alloc_id))
    await bench.start(init_delay=5)
    mapped = list(bench.mapping)
    a, b, c = mapped[:3]

    # Allocations before any burst start use profile 0, whatever their descriptors carry
    bench.set_shifts((1, 2, 0, 2))
    bench.queue_stream([
        Descriptor(a, 7, profile=2), Descriptor(a, 2, idle=1, profile=3),
        Descriptor(b, 5, profile=1, burst_end=1),
    ], jitter=False)
    await bench.drain(2000)

    # Every length from 1 to 9 at each profile, later allocations of a burst keep its profile
    for shifts in ((0, 1, 2, 0), (2, 0, 1, 1), (1, 2, 0, 2)):
        bench.set_shifts(shifts)
        stream = []
        for profile in range(NUM_PROFILES):
            for length in range(1, 10):
                stream += [
                    Descriptor(a, length, burst_start=1, profile=profile),
                    Descriptor(a, length + 1, idle=1, profile=(profile + 1) % NUM_PROFILES),
                    Descriptor(b, length + 2, profile=(profile + 2) % NUM_PROFILES),
                    Descriptor(c, 4 * length, idle=1),
                    Descriptor(c, length, burst_end=1, profile=(profile + 3) % NUM_PROFILES),
                ]
            # A burst start on the open alloc-ID reopens it at the new burst's profile
            stream += [
                Descriptor(b, 13, burst_start=1, profile=profile),
                Descriptor(b, 17, burst_start=1, profile=(profile + 1) % NUM_PROFILES),
                Descriptor(b, 19, lost=1),
            ]
        bench.queue_stream(stream, jitter=False)
        await bench.drain(20000)

    # Random bursts under random profile sets
    for _ in range(4):
        bench.set_shifts(bench.random_shifts())
        bench.queue_stream(bench.random_bursts(60))
        await bench.drain(20000)
    bench.check()
