"""DBRu intake unit tests against a report-level reference with a map model."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

CLOCK_NS = 10
RAM_LATENCY = 2
LOOKUP_LATENCY = 3
LOCAL_W = 10
SEQ_W = 4
OCCUPANCY_W = 24
OCCUPANCY_MAX = (1 << OCCUPANCY_W) - 1
VARIANT_GPON = 1
GPON_BLOCK_BYTES = 48
# A report in clock cycle c is seen by engine reads from c + 8 on.
REPORT_VISIBLE = 8
CRC_PULSE = 1
UNMAPPED_PULSE = 5
REPORT_LOOKUP = 1


class IntakeReference:
    """Report entries as the interface specification defines them."""

    def __init__(self, tconts, variant):
        self.variant = variant
        self.entries = [(0, 0)] * tconts
        self.pending = []
        self.accepted = {}

    def units(self, occupancy):
        if self.variant == VARIANT_GPON:
            return min(occupancy * GPON_BLOCK_BYTES, OCCUPANCY_MAX)
        return occupancy

    def accept(self, cycle, index, occupancy):
        """A report of a mapped alloc-ID, in the order reports arrive."""
        self.pending.append((cycle + REPORT_VISIBLE, index, self.units(occupancy)))
        self.accepted[index] = self.accepted.get(index, 0) + 1

    def entry(self, read_cycle, index):
        while self.pending and self.pending[0][0] <= read_cycle:
            _, written, units = self.pending.pop(0)
            sequence = (self.entries[written][0] + 1) % (1 << SEQ_W)
            self.entries[written] = (sequence, units)
        return self.entries[index]


def unpack_report(value):
    """cq_report_t: sequence above the occupancy."""
    return (value >> OCCUPANCY_W) & ((1 << SEQ_W) - 1), value & OCCUPANCY_MAX


class IntakeBench:
    """Report source, descriptor lookup source, map model and an engine reader, every cycle."""

    def __init__(self, dut, seed, mapped=40, unmapped=12):
        self.dut = dut
        self.rng = random.Random(seed)
        self.tconts = int(dut.TCONTS_PER_PORT.value)
        self.variant = int(dut.VARIANT.value)
        self.id_w = len(dut.i_dbru_alloc_id)
        ids = self.rng.sample(range(1 << self.id_w), mapped + unmapped)
        indices = self.rng.sample(range(self.tconts), min(mapped, self.tconts))
        self.mapping = dict(zip(ids[:mapped], indices))
        self.unmapped_ids = ids[mapped:]
        self.ref = IntakeReference(self.tconts, self.variant)
        self.cycle = 0
        self.init_at = None
        self.init_delay = 3

        # Reports
        self.reports = []
        self.last_report = -10
        self.report_lookups = {}
        self.report_answers = {}
        self.crc_due = set()
        self.unmapped_due = set()
        self.landing = []
        self.stats = {"reports": 0, "crc": 0, "unmapped": 0, "accepted": 0, "ignored": 0,
                      "early_reads": 0, "late_reads": 0, "blocked": 0, "acct": 0,
                      "acct_waits": 0, "collisions": 0}

        # Descriptor lookups
        self.acct_ids = []
        self.acct_rate = 0.0
        self.acct_every = None
        self.offer = None
        self.offer_wait = 0
        self.acct_answers = {}

        # Map model and engine reader
        self.map_answers = {}
        self.read_rate = 0.0
        self.target_rate = 0.5
        self.forced_reads = {}
        self.expected_reads = {}
        self.last_read_half = None
        self.read_log = {}
        self.reads_checked = 0
        self.errors = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start())
        dut.i_rst_n.value = 0
        for name in ("i_init_done", "i_dbru_valid", "i_dbru_alloc_id", "i_dbru_occupancy",
                     "i_dbru_crc_error", "i_acct_lookup_valid", "i_acct_lookup_alloc_id",
                     "i_map_lookup_valid", "i_map_lookup_found", "i_map_lookup_index",
                     "i_eng_rd_en", "i_eng_rd_index"):
            getattr(dut, name).value = 0
        await ClockCycles(dut.i_clk, 3)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        cocotb.start_soon(self.run())

    async def wait_init(self):
        waited = 0
        while self.init_at is None or self.cycle < self.init_at:
            await FallingEdge(self.dut.i_clk)
            waited += 1
            assert waited <= self.tconts // 2 + 64, "init sweep did not finish"
        self.dut._log.info("init done in clock cycle %d", self.init_at)

    # Stimulus of one clock cycle
    def next_report(self):
        if self.reports and self.reports[0][0] <= self.cycle and self.cycle - self.last_report >= 3:
            self.last_report = self.cycle
            return self.reports.pop(0)[1:]
        return None

    def next_offer(self):
        if self.offer is not None or not self.acct_ids:
            return
        if self.acct_every is not None:
            due = self.cycle % self.acct_every[0] == self.acct_every[1]
        else:
            due = self.rng.random() < self.acct_rate
        if due:
            self.offer = self.acct_ids.pop(0)
            self.offer_wait = 0

    def next_read(self):
        if self.cycle in self.forced_reads:
            return self.forced_reads.pop(self.cycle)
        if self.init_at is None or self.rng.random() >= self.read_rate:
            return None
        allowed = [0, 1] if self.last_read_half is None else [1 - self.last_read_half]
        if self.landing and self.rng.random() < self.target_rate:
            # Aim at a report being written, or at its half
            _, index = self.rng.choice(self.landing)
            if index % 2 in allowed:
                return index if self.rng.random() < 0.6 else self.random_index(index % 2)
        return self.random_index(self.rng.choice(allowed))

    def random_index(self, half):
        if self.rng.random() < 0.5 and self.mapping:
            candidates = [i for i in self.mapping.values() if i % 2 == half]
            if candidates:
                return self.rng.choice(candidates)
        return self.rng.randrange(half, self.tconts, 2)

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.i_clk)
            self.cycle += 1
            cycle = self.cycle
            init = self.init_at is not None and cycle >= self.init_at

            report = self.next_report()
            dut.i_init_done.value = int(init)
            dut.i_dbru_valid.value = int(report is not None)
            if report is not None:
                alloc_id, occupancy, crc = report
                dut.i_dbru_alloc_id.value = alloc_id
                dut.i_dbru_occupancy.value = occupancy
                dut.i_dbru_crc_error.value = crc
            self.next_offer()
            dut.i_acct_lookup_valid.value = int(self.offer is not None)
            dut.i_acct_lookup_alloc_id.value = self.offer if self.offer is not None else 0
            answer = self.map_answers.pop(cycle, None)
            dut.i_map_lookup_valid.value = int(answer is not None)
            dut.i_map_lookup_found.value = int(answer is not None and answer[0])
            dut.i_map_lookup_index.value = answer[1] if answer is not None else 0
            read = self.next_read()
            dut.i_eng_rd_en.value = int(read is not None)
            dut.i_eng_rd_index.value = read if read is not None else 0
            self.last_read_half = None if read is None else read % 2

            await ReadOnly()
            self.check_cycle(report, read)

    def check_cycle(self, report, read):
        dut = self.dut
        cycle = self.cycle
        init = self.init_at is not None and cycle >= self.init_at
        if self.init_at is None and int(dut.o_init_done.value):
            self.init_at = cycle + self.init_delay

        # Event pulses
        for name, due in (("o_crc_error", self.crc_due), ("o_unmapped", self.unmapped_due)):
            expected = int(cycle in due)
            due.discard(cycle)
            if int(getattr(dut, name).value) != expected:
                self.errors.append(f"cycle {cycle}: {name} {1 - expected}, expected {expected}")

        # Lookup port: the report of the last clock cycle goes first
        report_lookup = self.report_lookups.pop(cycle, None)
        ready = int(dut.o_acct_lookup_ready.value)
        map_valid = int(dut.o_map_lookup_valid.value)
        map_id = int(dut.o_map_lookup_alloc_id.value) if map_valid else None
        if report_lookup is not None:
            expected_id = report_lookup[0]
            if self.offer is not None:
                self.stats["collisions"] += 1
        else:
            expected_id = self.offer
        if ready != int(report_lookup is None):
            self.errors.append(f"cycle {cycle}: descriptor lookup ready {ready}")
        if map_id != expected_id:
            self.errors.append(f"cycle {cycle}: map lookup of {map_id}, expected {expected_id}")
        if map_valid:
            found = map_id in self.mapping
            self.map_answers[cycle + LOOKUP_LATENCY] = (found, self.mapping.get(map_id, 0))
        if report_lookup is not None:
            self.report_answers[cycle + LOOKUP_LATENCY] = report_lookup
        if self.offer is not None:
            if ready:
                self.acct_answers[cycle + LOOKUP_LATENCY] = (
                    self.offer in self.mapping, self.mapping.get(self.offer, 0))
                self.stats["acct"] += 1
                self.stats["acct_waits"] += self.offer_wait
                self.offer = None
            else:
                self.offer_wait += 1
                if self.offer_wait > 1:
                    self.errors.append(f"cycle {cycle}: descriptor lookup waited twice")

        # Descriptor answers
        due = self.acct_answers.pop(cycle, None)
        got_valid = int(dut.o_acct_lookup_valid.value)
        if got_valid != int(due is not None):
            self.errors.append(f"cycle {cycle}: descriptor answer valid {got_valid}")
        elif due is not None:
            found = int(dut.o_acct_lookup_found.value)
            index = int(dut.o_acct_lookup_index.value)
            if found != int(due[0]) or (found and index != due[1]):
                self.errors.append(f"cycle {cycle}: descriptor answer {found} {index}, "
                                   f"expected {due}")

        # Report answers
        answer = self.report_answers.pop(cycle, None)
        if answer is not None:
            alloc_id, occupancy, report_cycle = answer
            if alloc_id in self.mapping:
                index = self.mapping[alloc_id]
                self.ref.accept(report_cycle, index, occupancy)
                self.landing.append((report_cycle, index))
                self.stats["accepted"] += 1
            else:
                self.unmapped_due.add(report_cycle + UNMAPPED_PULSE)
                self.stats["unmapped"] += 1
        self.landing = [(c, i) for c, i in self.landing if cycle <= c + REPORT_VISIBLE + 1]

        # Reports of this clock cycle
        if report is not None:
            alloc_id, occupancy, crc = report
            self.stats["reports"] += 1
            if not init:
                self.stats["ignored"] += 1
            elif crc:
                self.crc_due.add(cycle + CRC_PULSE)
                self.stats["crc"] += 1
            else:
                self.report_lookups[cycle + REPORT_LOOKUP] = (alloc_id, occupancy, cycle)

        # Engine reads
        due = self.expected_reads.pop(cycle, None)
        if due is not None:
            index, expected = due
            got = unpack_report(int(self.dut.o_eng_rd_data.value))
            self.reads_checked += 1
            if got != expected:
                self.errors.append(f"cycle {cycle}: entry {index} read {got}, expected "
                                   f"{expected}")
        if read is not None:
            if not int(dut.o_init_done.value):
                raise AssertionError("testbench error: engine read during the init sweep")
            previous = self.read_log.get(cycle - 1)
            if previous is not None and previous % 2 == read % 2:
                raise AssertionError("testbench error: one half read twice in a row")
            self.read_log[cycle] = read
            self.expected_reads[cycle + RAM_LATENCY] = (read, self.ref.entry(cycle, read))
            for report_cycle, index in self.landing:
                if read == index and cycle == report_cycle + REPORT_VISIBLE - 1:
                    self.stats["early_reads"] += 1
                if read == index and cycle == report_cycle + REPORT_VISIBLE:
                    self.stats["late_reads"] += 1
                if read % 2 == index % 2 and cycle == report_cycle + REPORT_VISIBLE - 1:
                    self.stats["blocked"] += 1

    # Scenario helpers
    def queue_reports(self, count, spacing=3, crc_rate=0.1, unmapped_rate=0.15, hot=None,
                      jitter=True):
        rng = self.rng
        cycle = max(self.cycle + 2, self.reports[-1][0] + spacing if self.reports else 0)
        mapped = list(self.mapping)
        for _ in range(count):
            if rng.random() < unmapped_rate:
                alloc_id = rng.choice(self.unmapped_ids)
            elif hot and rng.random() < 0.7:
                alloc_id = rng.choice(hot)
            else:
                alloc_id = rng.choice(mapped)
            occupancy = rng.choice((rng.randrange(1 << OCCUPANCY_W), rng.randrange(4096),
                                    OCCUPANCY_MAX, 0, rng.randrange(340000, 360000)))
            crc = int(rng.random() < crc_rate)
            self.reports.append((cycle, alloc_id, occupancy, crc))
            cycle += spacing + (rng.choice((0, 0, 0, 1, 4)) if jitter else 0)

    async def drain(self, limit=100000):
        waited = 0
        while (self.reports or self.report_lookups or self.report_answers or self.acct_ids or
               self.offer is not None or self.acct_answers or self.map_answers):
            await FallingEdge(self.dut.i_clk)
            waited += 1
            assert waited <= limit, "bench did not drain"
        await ClockCycles(self.dut.i_clk, REPORT_VISIBLE + 4)

    async def read_all(self):
        """Read every entry once, alternating halves, and check it."""
        saved = self.read_rate
        self.read_rate = 0.0
        first = self.cycle + 4
        for offset in range(self.tconts):
            self.forced_reads[first + offset] = offset
        while self.forced_reads:
            await FallingEdge(self.dut.i_clk)
        await ClockCycles(self.dut.i_clk, RAM_LATENCY + 3)
        self.read_rate = saved

    def finish(self, name):
        dut = self.dut
        stats = self.stats
        dut._log.info("%s: %d reports, %d accepted, %d CRC errors, %d unmapped, %d ignored, "
                      "%d descriptor lookups (%d waits, %d collisions), %d reads checked, "
                      "%d early, %d late and %d blocked reads at a landing write", name,
                      stats["reports"], stats["accepted"], stats["crc"], stats["unmapped"],
                      stats["ignored"], stats["acct"], stats["acct_waits"], stats["collisions"],
                      self.reads_checked, stats["early_reads"], stats["late_reads"],
                      stats["blocked"])
        leftover = [due for due in (self.crc_due, self.unmapped_due) if due]
        if leftover:
            self.errors.append(f"event pulses never seen: {leftover}")
        if self.expected_reads:
            self.errors.append(f"{len(self.expected_reads)} reads never checked")
        if self.errors:
            for line in self.errors[:20]:
                dut._log.error(line)
            raise AssertionError(f"{len(self.errors)} mismatches, first: {self.errors[0]}")


@cocotb.test(timeout_time=60, timeout_unit="ms")
@cocotb.parametrize(seed=[11, 12])
async def test_random_traffic(dut, seed):
    """Reports at up to the peak rate, descriptor lookups, and an alternating engine reader."""
    bench = IntakeBench(dut, seed)
    await bench.start()
    await bench.wait_init()
    await bench.read_all()
    hot = bench.rng.sample(list(bench.mapping), 3)
    bench.read_rate = 0.8
    bench.acct_rate = 0.4
    bench.acct_ids = [bench.rng.choice(list(bench.mapping) + bench.unmapped_ids)
                      for _ in range(1500)]
    bench.queue_reports(1500, hot=hot)
    await bench.drain()
    bench.read_rate = 0.0
    await bench.read_all()
    stats = bench.stats
    assert stats["accepted"] > 1000 and stats["crc"] > 50 and stats["unmapped"] > 100
    assert stats["early_reads"] > 0 and stats["late_reads"] > 0 and stats["blocked"] > 0
    assert stats["collisions"] > 0
    wraps = sum(1 for count in bench.ref.accepted.values() if count > 16)
    dut._log.info("%d entries took more than 16 reports", wraps)
    assert wraps >= 2, "no sequence wrapped"
    bench.finish(f"seed {seed}")


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_both_peak_rates(dut):
    """A report every three clock cycles against a descriptor lookup every three, at every phase."""
    bench = IntakeBench(dut, 21)
    await bench.start()
    await bench.wait_init()
    bench.read_rate = 1.0
    bench.target_rate = 0.7
    for phase in range(3):
        start = bench.cycle + 4
        bench.acct_every = (3, (start + phase) % 3)
        bench.acct_ids = [bench.rng.choice(list(bench.mapping)) for _ in range(300)]
        bench.queue_reports(300, crc_rate=0.0, unmapped_rate=0.1, jitter=False)
        await bench.drain()
        dut._log.info("phase %d: %d collisions so far", phase, bench.stats["collisions"])
    bench.acct_every = None

    # Descriptor lookups offered in every clock cycle still pass at two in three
    bench.acct_rate = 1.0
    bench.acct_ids = [bench.rng.choice(list(bench.mapping)) for _ in range(900)]
    bench.queue_reports(300, crc_rate=0.0, unmapped_rate=0.0, jitter=False)
    start = bench.cycle
    await bench.drain()
    dut._log.info("900 descriptor lookups beside 300 reports in %d clock cycles",
                  bench.cycle - start)
    bench.read_rate = 0.0
    await bench.read_all()
    assert bench.stats["collisions"] >= 300
    bench.finish("peak rates")


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_write_waits_for_reader(dut):
    """The reader takes the written half in the landing cycle; the write goes one cycle later."""
    bench = IntakeBench(dut, 31, mapped=8, unmapped=0)
    await bench.start()
    await bench.wait_init()
    alloc_id = next(iter(bench.mapping))
    index = bench.mapping[alloc_id]
    other = index ^ 1
    rounds = 40
    for round_number in range(rounds):
        # One report, then reads of its entry and its half around the landing
        report_cycle = bench.cycle + 4
        bench.reports.append((report_cycle, alloc_id, 1000 + round_number, 0))
        landing = report_cycle + REPORT_VISIBLE - 1
        if round_number % 2:
            pattern = [other, index, other, index, other]
        else:
            pattern = [other, None, index, other, index]
        for offset, read in enumerate(pattern):
            if read is not None:
                bench.forced_reads[landing - 1 + offset] = read
        while bench.cycle < landing + len(pattern) + 4:
            await FallingEdge(dut.i_clk)
    await bench.drain()
    await bench.read_all()
    assert bench.stats["blocked"] == rounds // 2, f"{bench.stats['blocked']} writes met the reader"
    assert bench.stats["early_reads"] == rounds // 2 and bench.stats["late_reads"] == rounds // 2
    assert bench.ref.entries[index][0] == rounds % 16
    bench.finish("write wait")


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_init_and_map_changes(dut):
    """Reports before init done are ignored; a deleted alloc-ID counts as unmapped until remapped."""
    bench = IntakeBench(dut, 41, mapped=6, unmapped=2)
    bench.init_delay = 40
    await bench.start()

    # Reports while the sweep runs and before init done
    bench.queue_reports(8, crc_rate=0.3, unmapped_rate=0.3, jitter=False)
    await bench.wait_init()
    assert bench.stats["ignored"] == 8, "reports were not all sent before init done"
    await bench.drain()
    assert bench.stats["accepted"] == 0 and bench.stats["crc"] == 0
    await bench.read_all()

    # Delete an alloc-ID between two of its reports, then map it at another index
    alloc_id, index = next(iter(bench.mapping.items()))
    free = next(i for i in range(bench.tconts) if i not in bench.mapping.values())
    bench.reports.append((bench.cycle + 2, alloc_id, 77, 0))
    await bench.drain()
    del bench.mapping[alloc_id]
    bench.reports.append((bench.cycle + 2, alloc_id, 88, 0))
    await bench.drain()
    bench.mapping[alloc_id] = free
    bench.reports.append((bench.cycle + 2, alloc_id, 99, 0))
    await bench.drain()
    await bench.read_all()
    assert bench.ref.entries[index] == (1, bench.ref.units(77))
    assert bench.ref.entries[free] == (1, bench.ref.units(99))
    assert bench.stats["unmapped"] == 1
    bench.finish("init and map changes")
