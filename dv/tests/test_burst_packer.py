"""Burst packer testbench."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import packer_ref as ref

CLOCK_NS = 10
PLACE_LATENCY = 4
# The packer states o_layout_done ONUS_PER_PORT + 6 clock cycles after the start, plus 4 when a
# burst with FEC is trimmed
LAYOUT_TURNAROUND = 6
TRIM_CYCLES = 4
WATCHDOG_MS = 40
STROBES = ("i_onu_we", "i_onu_mode", "i_onu_re", "i_comp_start", "i_commit", "i_acc_valid",
           "i_acc_surplus", "i_charge_en", "i_layout_start", "i_place_valid", "i_wake")
ONU_AWAKE, ONU_DOZE, ONU_SLEEP = 0, 1, 2


def field(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def power_view(mode, wake, onu, frame, doze_log2, sleep_log2):
    """(low power, dozes, probe frame) of an ONU in the computation of a frame, as specified."""
    lowpower = mode != ONU_AWAKE and not wake
    k = doze_log2 if mode == ONU_DOZE else sleep_log2
    return lowpower, lowpower and mode == ONU_DOZE, lowpower and (frame + onu) % (1 << k) == 0


def decode_record(slot, value):
    return ref.Record(
        slot=slot,
        alloc_id=field(value, 0, 14),
        start=field(value, 14, 16),
        size=field(value, 30, 16),
        dbru=bool(field(value, 46, 1)),
        ploam=bool(field(value, 47, 1)),
        profile=field(value, 48, 2),
    )


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        # Stimulus added with burst profiles draws from its own generator, so the scenarios of the
        # other tests stay as they were
        self.aux_rng = random.Random(seed + 1)
        # and so does the low-power stimulus
        self.power_rng = random.Random(seed + 2)
        self.variant = int(dut.VARIANT.value)
        self.ppe = int(dut.PPE.value)
        self.onus = int(dut.ONUS_PER_PORT.value)
        self.port_bits = len(dut.i_port)
        self.frame = ref.frame_units(self.variant)
        self.split = ref.split_units(self.variant)
        self.ploamu = ref.ploamu_units(self.variant)
        self.alloc_id_mask = (1 << (12 if self.variant == ref.VARIANT_GPON else 14)) - 1
        self.config = {}
        self.active = {}
        self.cycle = 0
        self.records = []
        self.place_out = []
        self.layout_done = []
        self.rdata = []
        self.raised = set()
        self.power = {}
        self.snapshot = {}
        self.running_port = 0
        self.wake_events = []
        self.all_views = False

    async def start(self):
        cocotb.start_soon(Clock(self.dut.i_clk, CLOCK_NS, unit="ns").start())
        self.idle_inputs(every=True)
        self.dut.i_wake_onu.value = 0
        self.dut.i_frame.value = 0
        self.dut.i_doze_log2.value = 0
        self.dut.i_sleep_log2.value = 0
        self.dut.i_rst_n.value = 0
        for _ in range(3):
            await FallingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1
        await FallingEdge(self.dut.i_clk)

    def idle_inputs(self, every=False):
        """Drop the strobes raised since the last clock cycle, or all of them."""
        dut = self.dut
        for name in STROBES if every else self.raised:
            getattr(dut, name).value = 0
        self.raised = set()

    def raise_strobe(self, name, value=1):
        getattr(self.dut, name).value = value
        self.raised.add(name)

    def sample(self):
        dut = self.dut
        if int(dut.o_wake_event.value):
            self.wake_events.append((self.cycle, int(dut.o_wake_port.value)))
        if int(dut.o_rec_valid.value):
            self.records.append((self.cycle, decode_record(int(dut.o_rec_slot.value), int(dut.o_rec.value))))
        if int(dut.o_place_valid.value):
            self.place_out.append(
                (self.cycle, bool(int(dut.o_place_deferred.value)), int(dut.o_place_units.value))
            )
        if int(dut.o_layout_done.value):
            self.layout_done.append(
                (
                    self.cycle,
                    int(dut.o_deferred_count.value),
                    int(dut.o_gap_total.value),
                    int(dut.o_records_used.value),
                )
            )

    async def tick(self):
        """End the current clock cycle and sample the outputs of the next."""
        await FallingEdge(self.dut.i_clk)
        self.idle_inputs()
        self.cycle += 1
        self.sample()

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.tick()

    # ONU config port, cq_onu_cfg_t: [4:3] shadow profile, [2:1] active profile, [0] PLOAM request
    async def write_config(self, port, onu, profile, ploam, active_bits=None):
        """Write the shadow profile and PLOAM request; the active bits of the write are ignored."""
        dut = self.dut
        self.raise_strobe("i_onu_we")
        dut.i_onu_addr.value = (port << (self.onus.bit_length() - 1)) | onu
        if active_bits is None:
            active_bits = self.aux_rng.randrange(4)
        # The mode and wake bits of this write are ignored too
        ignored = self.power_rng.randrange(8)
        dut.i_onu_wdata.value = (ignored << 5) | (profile << 3) | (active_bits << 1) | int(ploam)
        if port < self.ppe:
            self.config[(port, onu)] = (profile, ploam)
        await self.tick()

    # Mode write, cq_onu_cfg_t: [7:6] mode, [5] wake flag
    def raise_mode(self, port, onu, mode):
        """Raise a mode write with random bits in the fields it leaves; returns the model's update."""
        dut = self.dut
        self.raise_strobe("i_onu_we")
        self.raise_strobe("i_onu_mode")
        dut.i_onu_addr.value = (port << (self.onus.bit_length() - 1)) | onu
        dut.i_onu_wdata.value = (mode << 6) | self.power_rng.randrange(1 << 6)

        def update():
            if port < self.ppe:
                self.power[(port, onu)] = (mode, False)
        return update

    async def write_mode(self, port, onu, mode):
        update = self.raise_mode(port, onu, mode)
        await self.tick()
        update()

    def power_of(self, port, onu):
        return self.power.get((port, onu), (ONU_AWAKE, False))

    async def wake(self, onu, mode_write=None):
        """Wake an ONU of the running port, with a mode write (port, ONU, mode) in the same clock cycle."""
        dut = self.dut
        port = self.running_port
        self.raise_strobe("i_wake")
        dut.i_wake_onu.value = onu
        update = self.raise_mode(*mode_write) if mode_write is not None else None
        cycle = self.cycle
        before = len(self.wake_events)
        await self.tick()
        lost = mode_write is not None and mode_write[:2] == (port, onu)
        mode, flag = self.power_of(port, onu)
        event = not lost and not flag
        if not lost:
            self.power[(port, onu)] = (mode, True)
        if update is not None:
            update()
        got = self.wake_events[before:]
        want = [(cycle + 1, port)] if event else []
        assert got == want, f"wake of ONU {onu} on port {port}: events {got}, expected {want}"
        return event

    async def read_power(self, port, onu):
        """Return (mode, wake flag) of an ONU."""
        dut = self.dut
        self.raise_strobe("i_onu_re")
        dut.i_onu_addr.value = (port << (self.onus.bit_length() - 1)) | onu
        await self.tick()
        value = int(dut.o_onu_rdata.value)
        return (value >> 6) & 3, bool((value >> 5) & 1)

    async def read_config(self, port, onu):
        """Return (shadow profile, PLOAM request) and the active profile."""
        dut = self.dut
        self.raise_strobe("i_onu_re")
        dut.i_onu_addr.value = (port << (self.onus.bit_length() - 1)) | onu
        await self.tick()
        value = int(dut.o_onu_rdata.value)
        return ((value >> 3) & 3, bool(value & 1)), (value >> 1) & 3

    def commit(self, port):
        for onu in range(self.onus):
            self.active[(port, onu)] = self.config.get((port, onu), (0, False))[0]

    def port_config(self, port):
        """Active profile and effective PLOAM request of each ONU, with the modes taken at the start."""
        return {
            onu: (
                self.active.get((port, onu), 0),
                self.config.get((port, onu), (0, False))[1] or self.snapshot.get(onu, (False,) * 3)[2],
            )
            for onu in range(self.onus)
        }

    def expected_view(self, port, request, onu):
        """cq_onu_view_t: [24] low power, [23] doze, [22] probe frame, [21:20] profile, [19:4] gap,
        [3:2] shift, [1] FEC, [0] effective PLOAM request."""
        profile, ploam = self.port_config(port)[onu]
        lowpower, doze, probe = self.snapshot[onu]
        return (
            (int(lowpower) << 24) | (int(doze) << 23) | (int(probe) << 22)
            | (profile << 20) | (request.gaps[profile] << 4) | (request.shifts[profile] << 2)
            | (int(request.fecs[profile]) << 1) | int(ploam)
        )

    # One computation, checked against the reference
    async def computation(self, port, request, tconts, label, commit=True, power=None):
        """power: (frame, doze exponent, sleep exponent, mode write in the start's clock cycle or None)."""
        dut = self.dut
        if commit:
            self.commit(port)
        if power is None:
            power = (self.power_rng.randrange(1 << 16), self.power_rng.randrange(8), self.power_rng.randrange(8), None)
        frame, doze_log2, sleep_log2, start_write = power
        self.snapshot = {
            onu: power_view(*self.power_of(port, onu), onu, frame, doze_log2, sleep_log2) for onu in range(self.onus)
        }
        self.running_port = port
        expected = ref.compute(self.variant, self.onus, request, self.port_config(port), tconts)
        self.records = []
        self.place_out = []
        self.layout_done = []

        # Start with the request figures
        self.raise_strobe("i_comp_start")
        self.raise_strobe("i_commit", int(commit))
        dut.i_port.value = port
        dut.i_gap.value = sum(gap << (16 * profile) for profile, gap in enumerate(request.gaps))
        dut.i_shift.value = sum(shift << (2 * profile) for profile, shift in enumerate(request.shifts))
        dut.i_fec.value = sum(int(fec) << profile for profile, fec in enumerate(request.fecs))
        dut.i_quiet_start.value = request.quiet_start
        dut.i_quiet_end.value = request.quiet_end
        dut.i_spill.value = request.spill
        dut.i_onu_start.value = request.onu_start
        dut.i_frame.value = frame
        dut.i_doze_log2.value = doze_log2
        dut.i_sleep_log2.value = sleep_log2
        update = self.raise_mode(*start_write) if start_write is not None else None
        await self.tick()
        if update is not None:
            update()
        dut.i_port.value = self.rng.randrange(1 << self.port_bits)
        dut.i_spill.value = self.rng.randrange(1 << 16)
        dut.i_quiet_end.value = self.rng.randrange(1 << 16)
        dut.i_fec.value = self.aux_rng.randrange(16)
        dut.i_frame.value = self.power_rng.randrange(1 << 16)
        dut.i_doze_log2.value = self.power_rng.randrange(8)
        dut.i_sleep_log2.value = self.power_rng.randrange(8)

        # Look up the figures in force of a few ONUs, or of all, answered one clock cycle later
        for onu in range(self.onus) if self.all_views else [self.aux_rng.randrange(self.onus) for _ in range(3)]:
            self.raise_strobe("i_charge_en")
            dut.i_charge_onu.value = onu
            await self.tick()
            got = int(dut.o_onu_view.value)
            want = self.expected_view(port, request, onu)
            assert got == want, f"{label}: ONU {onu} view {got:#x}, expected {want:#x}"

        # Accumulate one T-CONT per clock cycle, refused ones included
        estimate = list(tconts)
        for _ in range(self.rng.randrange(4)):
            position = self.rng.randrange(len(estimate) + 1)
            refused = ref.TCont(self.rng.randrange(self.onus), self.rng.randrange(1, 2000), 0, 0, False)
            estimate.insert(position, refused)
        for tcont in estimate:
            while self.rng.random() < 0.15:
                await self.tick()
            self.raise_strobe("i_acc_valid")
            dut.i_acc_onu.value = tcont.onu
            dut.i_acc_units.value = tcont.grant
            dut.i_acc_records.value = tcont.records
            await self.tick()
        # The layout may start two clock cycles after the last accumulate at the earliest
        await self.idle(1 + self.rng.randrange(2))

        # Lay out the bursts
        self.raise_strobe("i_layout_start")
        layout_cycle = self.cycle
        limit = 2 * self.onus + 64
        for _ in range(limit):
            await self.tick()
            if self.layout_done:
                break
        assert self.layout_done, f"{label}: no o_layout_done within {limit} clock cycles"
        done_cycle, deferred_count, gap_total, records_used = self.layout_done[0]
        took = done_cycle - layout_cycle
        fec_trims = sum(burst.trimmed and burst.fec for burst in expected.bursts.values() if not burst.deferred)
        stated = self.onus + LAYOUT_TURNAROUND + TRIM_CYCLES * fec_trims
        assert took == stated, f"{label}: layout took {took} clock cycles, stated {stated}"
        assert deferred_count == expected.deferred_count, (
            f"{label}: deferred count {deferred_count}, expected {expected.deferred_count}"
        )
        assert gap_total == expected.gap_total, f"{label}: gap total {gap_total}, expected {expected.gap_total}"
        assert records_used == expected.records_used, (
            f"{label}: records used {records_used}, expected {expected.records_used}"
        )
        await self.idle(self.rng.randrange(3))

        # Place the T-CONTs, r clock cycles apart or more
        place_cycles = []
        for tcont in tconts:
            self.raise_strobe("i_place_valid")
            dut.i_place_onu.value = tcont.onu
            dut.i_place_units.value = tcont.grant
            dut.i_place_records.value = tcont.records
            dut.i_place_alloc_id.value = tcont.alloc_id
            dut.i_place_dbru.value = int(tcont.dbru)
            place_cycles.append(self.cycle)
            await self.tick()
            await self.idle(tcont.records - 1)
            while self.rng.random() < 0.1:
                await self.tick()
        await self.idle(PLACE_LATENCY + 4)

        # Answers exactly PLACE_LATENCY clock cycles after each T-CONT
        answer_cycles = [cycle for cycle, _, _ in self.place_out]
        assert answer_cycles == [cycle + PLACE_LATENCY for cycle in place_cycles], (
            f"{label}: placement answers at {answer_cycles[:6]}..., "
            f"T-CONTs at {place_cycles[:6]}..."
        )
        deferred_flags = [deferred for _, deferred, _ in self.place_out]
        assert deferred_flags == expected.tcont_deferred, f"{label}: deferred flags differ"
        placed_units = [units for _, _, units in self.place_out]
        for index, (mine, theirs) in enumerate(zip(placed_units, expected.tcont_placed)):
            assert mine == theirs, f"{label}: T-CONT {index} placed {mine} units, expected {theirs}"

        # Records in T-CONT order, record k at PLACE_LATENCY + k
        expected_cycles = []
        for cycle, count in zip(place_cycles, expected.tcont_records):
            expected_cycles += [cycle + PLACE_LATENCY + index for index in range(count)]
        got = [record for _, record in self.records]
        assert len(got) == len(expected.records), (
            f"{label}: {len(got)} records, expected {len(expected.records)}"
        )
        for index, (mine, theirs) in enumerate(zip(got, expected.records)):
            assert mine.key() == theirs.key(), f"{label}: record {index} is {mine}, expected {theirs}"
        assert [cycle for cycle, _ in self.records] == expected_cycles, f"{label}: record timing differs"
        granted = int(dut.o_granted_units.value)
        assert granted == expected.granted_units, (
            f"{label}: granted units {granted}, expected {expected.granted_units}"
        )

        # List invariants on the records as written
        placed = ref.Result(bursts=expected.bursts, records=got)
        problems = ref.check_list(self.variant, request, placed)
        assert not problems, f"{label}: " + "; ".join(problems[:5])
        dut._log.info(
            "%s: %d T-CONTs, %d bursts, %d deferred, %d trimmed, %d records, %d units granted",
            label,
            len(tconts),
            len(expected.bursts),
            expected.deferred_count,
            expected.trimmed_count,
            len(got),
            expected.granted_units,
        )
        return expected

    # Scenario pieces
    def random_gaps(self, large=False):
        top = 4000 if large else 300
        return [self.rng.randrange(top) for _ in range(4)]

    def grant_cap(self, gaps):
        return self.frame - max(gaps) - self.ploamu

    def random_grant(self, gaps, mix):
        cap = self.grant_cap(gaps)
        roll = self.rng.random()
        if roll < mix:
            return self.rng.randrange(self.split + 1, cap + 1) if cap > self.split else self.rng.randrange(1, cap + 1)
        if roll < mix + 0.1:
            return self.rng.choice([1, self.split, min(self.split + 1, cap), cap])
        return self.rng.randrange(1, 1500)

    def random_tconts(self, gaps, count, onu_pool, mix=0.1, record_budget=512):
        tconts = []
        used = 0
        for _ in range(count):
            grant = self.random_grant(gaps, mix)
            records = ref.records_needed(grant, self.variant)
            if used + records > record_budget:
                break
            used += records
            tconts.append(
                ref.TCont(
                    onu=self.rng.choice(onu_pool),
                    grant=grant,
                    records=records,
                    alloc_id=self.rng.randrange(self.alloc_id_mask + 1),
                    dbru=self.rng.random() < 0.3,
                )
            )
        return tconts

    def random_quiet(self, spill):
        """Return a request window and the spill it leaves for the next frame."""
        kind = self.rng.random()
        if kind < 0.35:
            return 0, 0, 0
        start = self.rng.randrange(self.frame)
        if kind < 0.7:
            length = self.rng.randrange(1, max(2, self.frame - start))
        else:
            length = self.rng.randrange(self.frame - start, self.frame + 1)
        end = min(start + length, self.frame)
        return start, end, max(start + length - self.frame, 0)

    async def random_config(self, ports, ploam_share=0.3):
        for port in ports:
            for onu in range(self.onus):
                if self.rng.random() < 0.5:
                    await self.write_config(port, onu, self.rng.randrange(4), self.rng.random() < ploam_share)


def seed_of(name):
    return sum(ord(character) * (index + 1) for index, character in enumerate(name))


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def test_onu_config(dut):
    """Reset values, shadow writes, read-back and the commit that makes the shadow profiles active."""
    bench = Bench(dut, seed_of("config"))
    await bench.start()
    ports = 1 << bench.port_bits
    for port in range(ports):
        for onu in range(bench.onus):
            got = await bench.read_config(port, onu)
            assert got == ((0, False), 0), f"config ({port}, {onu}) reads {got} after reset"
    for port in range(ports):
        for onu in range(bench.onus):
            await bench.write_config(port, onu, bench.rng.randrange(4), bench.rng.random() < 0.5)

    async def check_all(when):
        for _ in range(4 * bench.onus):
            port = bench.rng.randrange(ports)
            onu = bench.rng.randrange(bench.onus)
            got = await bench.read_config(port, onu)
            want = (bench.config.get((port, onu), (0, False)), bench.active.get((port, onu), 0))
            assert got == want, f"{when}: config ({port}, {onu}) reads {got}, expected {want}"

    # Writes change only the shadow index and the PLOAM request
    await check_all("before any commit")

    # A computation without commit leaves the active indices, one with commit takes the port's shadow
    request = ref.Request([0, 0, 0, 0], 0, 0, 0, 0)
    await bench.computation(0, request, [], "no commit", commit=False)
    await check_all("after a computation without commit")
    for port in range(bench.ppe):
        await bench.computation(port, request, [], f"commit of port {port}", commit=True)
        await check_all(f"after the commit of port {port}")
        for onu in range(bench.onus):
            await bench.write_config(port, onu, bench.rng.randrange(4), bench.rng.random() < 0.5)
        await check_all(f"after new shadow writes of port {port}")
    dut._log.info("config table of %d ports x %d ONUs checked through %d commits", bench.ppe, bench.onus, bench.ppe)


@cocotb.test(timeout_time=WATCHDOG_MS * 10, timeout_unit="ms")
async def test_power(dut):
    """Modes and wake flags, low power and probe frames taken at the start, and the wake port."""
    bench = Bench(dut, seed_of("power"))
    await bench.start()
    rng = bench.power_rng
    ports = 1 << bench.port_bits
    for port in range(ports):
        for onu in range(bench.onus):
            got = await bench.read_power(port, onu)
            assert got == (ONU_AWAKE, False), f"ONU ({port}, {onu}) mode and wake {got} after reset"
    await bench.random_config(range(bench.ppe), ploam_share=0.2)

    async def check_reads(when, count):
        for _ in range(count):
            port = rng.randrange(ports)
            onu = rng.randrange(bench.onus)
            got = await bench.read_power(port, onu)
            want = bench.power_of(port, onu)
            assert got == want, f"{when}: ONU ({port}, {onu}) mode and wake {got}, expected {want}"
            got = await bench.read_config(port, onu)
            want = (bench.config.get((port, onu), (0, False)), bench.active.get((port, onu), 0))
            assert got == want, f"{when}: config ({port}, {onu}) reads {got}, expected {want}"

    def random_mode():
        return rng.choice([ONU_AWAKE, ONU_DOZE, ONU_DOZE, ONU_SLEEP, ONU_SLEEP])

    # Modes of every ONU, the ports past PPE included
    for port in range(ports):
        for onu in range(bench.onus):
            await bench.write_mode(port, onu, random_mode())
    await check_reads("after the mode writes", 4 * bench.onus)

    seen = {"doze": 0, "sleep": 0, "woken": 0, "probe": 0, "probe PLOAMu": 0, "event": 0, "repeat": 0,
            "lost": 0, "other ONU": 0, "start write": 0}
    for frame in range(30):
        port = rng.randrange(bench.ppe)
        gaps = bench.random_gaps()
        request = ref.Request(gaps, 0, 0, 0, rng.randrange(bench.onus))
        pool = rng.sample(range(bench.onus), min(bench.onus, 24))
        tconts = bench.random_tconts(gaps, rng.randrange(1, 40), pool)
        exponents = [rng.randrange(3), rng.randrange(3)] if frame % 4 else [rng.randrange(8), rng.randrange(8)]
        start_write = None
        if rng.random() < 0.3:
            start_write = (port, rng.randrange(bench.onus), random_mode())
            seen["start write"] += 1
        bench.all_views = True
        result = await bench.computation(
            port, request, tconts, f"power {frame}", power=(rng.randrange(1 << 16), *exponents, start_write)
        )
        for onu, (lowpower, doze, probe) in bench.snapshot.items():
            seen["doze"] += doze
            seen["sleep"] += lowpower and not doze
            seen["probe"] += probe
            burst = result.bursts.get(onu)
            requested = bench.config.get((port, onu), (0, False))[1]
            seen["probe PLOAMu"] += probe and not requested and burst is not None and not burst.deferred
        seen["woken"] += sum(bench.power_of(port, onu)[1] for onu in range(bench.onus))

        # Wakes of the port just computed, some meeting a mode write
        for _ in range(rng.randrange(4, 24)):
            onu = rng.randrange(bench.onus)
            if rng.random() < 0.3:
                onu = rng.choice([other for (where, other), (_, flag) in bench.power.items() if where == port and flag]
                                 or [onu])
            mode_write = None
            roll = rng.random()
            if roll < 0.25:
                mode_write = (port, onu, random_mode())
                seen["lost"] += 1
            elif roll < 0.45:
                mode_write = (rng.randrange(ports), rng.randrange(bench.onus), random_mode())
                seen["other ONU"] += mode_write[:2] != (port, onu)
            flag = bench.power_of(port, onu)[1]
            event = await bench.wake(onu, mode_write)
            seen["event"] += event
            seen["repeat"] += flag and mode_write is None
            if rng.random() < 0.3:
                await bench.write_config(port, onu, rng.randrange(4), rng.random() < 0.2)
            if rng.random() < 0.2:
                await bench.idle(rng.randrange(3))
        await check_reads(f"after the wakes of frame {frame}", 16)
        for _ in range(rng.randrange(bench.onus // 4 + 1)):
            await bench.write_mode(port, rng.randrange(bench.onus), random_mode())

    dut._log.info("low-power cases reached: %s", seen)
    for case, count in seen.items():
        assert count > 0, f"no frame reached the {case} case"


@cocotb.test(timeout_time=WATCHDOG_MS * 10, timeout_unit="ms")
async def test_random_frames(dut):
    """Random grant sets over a run of frames with quiet windows and spills."""
    bench = Bench(dut, seed_of("random"))
    await bench.start()
    await bench.random_config(range(bench.ppe))
    spill = 0
    seen = {"moved": 0, "spill": 0, "deferred": 0, "trimmed": 0, "partial": 0, "ploam": 0, "dbru": 0, "split": 0}
    for frame in range(60):
        port = bench.rng.randrange(bench.ppe)
        gaps = bench.random_gaps(large=frame % 5 == 4)
        quiet_start, quiet_end, next_spill = bench.random_quiet(spill)
        request = ref.Request(gaps, quiet_start, quiet_end, spill, bench.rng.randrange(bench.onus))
        pool = bench.rng.sample(range(bench.onus), bench.rng.randrange(1, min(bench.onus, 40) + 1))
        tconts = bench.random_tconts(gaps, bench.rng.randrange(1, 60), pool, mix=0.15)
        result = await bench.computation(port, request, tconts, f"frame {frame}")
        seen["moved"] += result.moved_count
        seen["spill"] += spill > 0 and len(result.records) > 0
        seen["deferred"] += result.deferred_count
        seen["trimmed"] += result.trimmed_count
        seen["partial"] += sum(0 < placed < tcont.grant for tcont, placed in zip(tconts, result.tcont_placed))
        seen["ploam"] += sum(record.ploam for record in result.records)
        seen["dbru"] += sum(record.dbru for record in result.records)
        seen["split"] += sum(record.size == bench.split for record in result.records)
        spill = next_spill
        if frame % 6 == 5:
            await bench.random_config([port])

    # The run must have reached every case it is meant to cover
    dut._log.info("cases reached: %s", seen)
    needed = ["moved", "spill", "deferred", "trimmed", "partial", "ploam", "dbru"]
    if bench.variant == ref.VARIANT_XGS:
        needed.append("split")
    for case in needed:
        assert seen[case] > 0, f"no frame reached the {case} case"


@cocotb.test(timeout_time=WATCHDOG_MS * 4, timeout_unit="ms")
async def test_same_onu_runs(dut):
    """The same ONU on consecutive clock cycles, in accumulate and placement."""
    bench = Bench(dut, seed_of("same"))
    await bench.start()
    await bench.random_config(range(bench.ppe), ploam_share=0.8)
    shared_ploam = 0
    for frame in range(6):
        port = bench.rng.randrange(bench.ppe)
        gaps = bench.random_gaps()
        pool = bench.rng.sample(range(bench.onus), 2)
        await bench.write_config(port, pool[0], bench.rng.randrange(4), True)
        await bench.write_config(port, pool[1], bench.rng.randrange(4), bench.rng.random() < 0.5)
        tconts = bench.random_tconts(gaps, 30, pool, mix=0.0)
        tconts.sort(key=lambda tcont: tcont.onu)
        request = ref.Request(gaps, 0, 0, bench.rng.randrange(200), bench.rng.randrange(bench.onus))
        result = await bench.computation(port, request, tconts, f"runs {frame}")
        burst = result.bursts.get(pool[0])
        if burst is not None and not burst.deferred and burst.count > 1:
            shared_ploam += 1
    assert shared_ploam > 0, "no placed PLOAM burst held several T-CONTs"


@cocotb.test(timeout_time=WATCHDOG_MS * 4, timeout_unit="ms")
async def test_split_records(dut):
    """Grants above SPLIT that need two or three records."""
    bench = Bench(dut, seed_of("split"))
    await bench.start()
    await bench.random_config(range(bench.ppe), ploam_share=0.5)
    for frame in range(8):
        gaps = bench.random_gaps()
        pool = bench.rng.sample(range(bench.onus), min(bench.onus, 6))
        tconts = bench.random_tconts(gaps, 5, pool, mix=0.7)
        request = ref.Request(gaps, 0, 0, 0, bench.rng.randrange(bench.onus))
        await bench.computation(bench.rng.randrange(bench.ppe), request, tconts, f"split {frame}")
        if bench.variant == ref.VARIANT_XGS and frame == 0:
            assert any(tcont.records > 1 for tcont in tconts), "no grant needed a split"


@cocotb.test(timeout_time=WATCHDOG_MS * 4, timeout_unit="ms")
async def test_frame_end_deferral(dut):
    """Bursts that do not fit before the frame end, with quiet regions."""
    bench = Bench(dut, seed_of("frame end"))
    await bench.start()
    await bench.random_config(range(bench.ppe))
    deferred = 0
    for frame in range(8):
        gaps = bench.random_gaps(large=frame % 2 == 1)
        quiet_start = bench.rng.randrange(bench.frame // 2)
        quiet_end = min(bench.frame, quiet_start + bench.rng.randrange(bench.frame // 3))
        spill = bench.rng.randrange(bench.frame // 4)
        request = ref.Request(gaps, quiet_start, quiet_end, spill, bench.rng.randrange(bench.onus))
        pool = bench.rng.sample(range(bench.onus), min(bench.onus, 12))
        tconts = bench.random_tconts(gaps, 20, pool, mix=0.3)
        result = await bench.computation(bench.rng.randrange(bench.ppe), request, tconts, f"frame end {frame}")
        deferred += result.deferred_count
    assert deferred > 0, "no burst was deferred at the frame end"


@cocotb.test(timeout_time=WATCHDOG_MS * 4, timeout_unit="ms")
async def test_record_limit(dut):
    """More than 512 records asked for, so late bursts defer on the record limit."""
    bench = Bench(dut, seed_of("records"))
    await bench.start()
    for frame in range(3):
        gaps = [bench.rng.randrange(4) for _ in range(4)]
        pool = list(range(bench.onus))
        tconts = [
            ref.TCont(
                onu=bench.rng.choice(pool),
                grant=bench.rng.randrange(1, 40),
                records=1,
                alloc_id=bench.rng.randrange(bench.alloc_id_mask + 1),
                dbru=bench.rng.random() < 0.5,
            )
            for _ in range(560 + 20 * frame)
        ]
        request = ref.Request(gaps, 0, 0, 0, bench.rng.randrange(bench.onus))
        result = await bench.computation(bench.rng.randrange(bench.ppe), request, tconts, f"records {frame}")
        assert result.deferred_count > 0, "no burst was deferred on the record limit"
        assert result.records_used <= ref.RECORDS_PER_FRAME


def single_record_tconts(bench, onu, units):
    """Split a burst's units into single-record T-CONTs of one ONU."""
    tconts = []
    while units > 0:
        grant = min(units, bench.split, bench.rng.randrange(1000, 16000))
        tconts.append(ref.TCont(onu, grant, 1, bench.rng.randrange(bench.alloc_id_mask + 1), False))
        units -= grant
    return tconts


@cocotb.test(timeout_time=WATCHDOG_MS * 4, timeout_unit="ms")
async def test_exact_boundaries(dut):
    """Bursts that end exactly at the frame end, the quiet start and the record limit."""
    bench = Bench(dut, seed_of("boundaries"))
    await bench.start()
    gap = 50
    gaps = [gap, 70, 90, 110]
    frame = bench.frame

    # Case name, request, burst units per ONU, deferred, moved and trimmed bursts expected
    quiet_end = frame // 2
    cases = []
    for extra in (0, 1):
        first = 10000
        second = frame - 1000 - (gap + first) - gap + extra
        cases.append((f"frame end +{extra}", ref.Request(gaps, 0, 0, 1000, 0), [first, second], 0, 0, extra))
    cases.append(("quiet start", ref.Request(gaps, gap + 5000, gap + 6000, 0, 0), [5000, 100], 0, 1, 0))
    for extra in (0, 1):
        units = frame - quiet_end - gap + extra
        cases.append((f"after quiet +{extra}", ref.Request(gaps, 100, quiet_end, 0, 0), [units], 0, 1, extra))
    cases.append(("saturated sum", ref.Request(gaps, 0, 0, 0, 0), [9 * 16000, 500], 1, 0, 1))

    # The second burst starts with exactly its gap left before the frame end, then one unit more
    for extra in (0, 1):
        first = frame - 1000 - 2 * gap - extra
        cases.append((f"gap at frame end +{extra}", ref.Request(gaps, 0, 0, 1000, 0), [first, 300], 1 - extra, 0, extra))

    for label, request, bursts, deferred, moved, trimmed in cases:
        tconts = []
        for onu, units in enumerate(bursts):
            tconts += single_record_tconts(bench, onu, units)
        bench.rng.shuffle(tconts)
        result = await bench.computation(bench.rng.randrange(bench.ppe), request, tconts, label)
        assert result.deferred_count == deferred, f"{label}: case built wrong, {result.deferred_count} deferred"
        assert result.moved_count == moved, f"{label}: case built wrong, {result.moved_count} moved"
        assert result.trimmed_count == trimmed, f"{label}: case built wrong, {result.trimmed_count} trimmed"

    # Exactly 512 records, then one more
    for extra in (0, 1):
        tconts = [
            ref.TCont(index % bench.onus, 5, 1, bench.rng.randrange(bench.alloc_id_mask + 1), False)
            for index in range(ref.RECORDS_PER_FRAME + extra)
        ]
        label = f"records {ref.RECORDS_PER_FRAME + extra}"
        result = await bench.computation(0, ref.Request(gaps, 0, 0, 0, 0), tconts, label)
        assert result.deferred_count == extra, f"{label}: case built wrong, {result.deferred_count} deferred"


def keep_order_merge(bench, first, second):
    """Interleave two T-CONT lists at random, each keeping its own order."""
    merged = []
    first, second = list(first), list(second)
    while first or second:
        if second and (not first or bench.rng.random() < 0.5):
            merged.append(second.pop(0))
        else:
            merged.append(first.pop(0))
    return merged


@cocotb.test(timeout_time=WATCHDOG_MS * 4, timeout_unit="ms")
async def test_trimmed_bursts(dut):
    """Bursts trimmed at the frame end: partial and empty grants, PLOAM and split grants."""
    bench = Bench(dut, seed_of("trimmed"))
    await bench.start()
    frame = bench.frame
    split = bench.split
    ploamu = ref.ploamu_at(bench.variant, 0)
    gaps = [40, 64, 96, 128]
    port = bench.ppe - 1

    def tcont(onu, grant):
        return ref.TCont(
            onu, grant, ref.records_needed(grant, bench.variant), bench.rng.randrange(bench.alloc_id_mask + 1), True
        )

    # Several T-CONTs share a trimmed burst after a filling burst, a third ONU is deferred
    for ploam in (False, True):
        await bench.write_config(port, 1, 1, ploam)
        room = 5500
        head = gaps[1] + (ploamu if ploam else 0)
        fill = frame - gaps[0] - head - room
        trimmed = [tcont(1, grant) for grant in (4000, 3000, 2000, 500)]
        tconts = keep_order_merge(bench, single_record_tconts(bench, 0, fill), trimmed)
        tconts.append(tcont(2, 700))
        label = f"shared trim, PLOAM {int(ploam)}"
        result = await bench.computation(port, ref.Request(gaps, 0, 0, 0, 0), tconts, label)
        placed = [result.tcont_placed[tconts.index(entry)] for entry in trimmed]
        assert placed == [4000, 1500, 0, 0], f"{label}: case built wrong, placed {placed}"
        assert result.trimmed_count == 1 and result.deferred_count == 1, f"{label}: case built wrong"

    # The first T-CONT of a PLOAM burst is trimmed itself
    await bench.write_config(port, 1, 2, True)
    room = 2000
    spill = frame - gaps[2] - ploamu - room
    tconts = [tcont(1, 3000), tcont(1, 800)]
    result = await bench.computation(port, ref.Request(gaps, 0, 0, spill, 1), tconts, "PLOAM first trimmed")
    assert result.tcont_placed == [room, 0], f"case built wrong, placed {result.tcont_placed}"
    assert result.records[0].ploam and result.records[0].size == room + ploamu, "case built wrong"

    # The smallest room that still opens a burst
    await bench.write_config(port, 1, 0, False)
    spill = frame - gaps[0] - 1
    result = await bench.computation(port, ref.Request(gaps, 0, 0, spill, 1), [tcont(1, 900)], "one unit of room")
    assert result.tcont_placed == [1], f"case built wrong, placed {result.tcont_placed}"

    # Split grants trimmed to fewer records, around each SPLIT boundary
    cap = frame - max(gaps) - ploamu
    if cap <= split:
        dut._log.info("no grant above SPLIT fits under the grant cap, split trimming not reachable")
        return
    checked = 0
    for ploam in (False, True):
        await bench.write_config(port, 1, 3, ploam)
        head = gaps[3] + (ploamu if ploam else 0)
        for grant in (min(2 * split + 700, cap), split + 900):
            for room in (1, 500, split - 1, split, split + 1, 2 * split, 2 * split + 1):
                if room >= grant or head + room >= frame:
                    continue
                spill = frame - head - room
                tconts = [tcont(1, grant), tcont(1, 50)]
                label = f"split trim, PLOAM {int(ploam)}, grant {grant}, room {room}"
                result = await bench.computation(port, ref.Request(gaps, 0, 0, spill, 1), tconts, label)
                assert result.tcont_placed == [room, 0], f"{label}: case built wrong, placed {result.tcont_placed}"
                checked += ref.records_needed(room, bench.variant) < tconts[0].records
    assert checked > 0, "no split grant was trimmed to fewer records"


def random_profiles(bench, fec_share=0.6):
    """Rate shifts and FEC enables of the four profiles."""
    shifts = [bench.rng.randrange(ref.rate_shift_max(bench.variant) + 1) for _ in range(4)]
    fecs = [bench.rng.random() < fec_share for _ in range(4)]
    return shifts, fecs


@cocotb.test(timeout_time=WATCHDOG_MS * 10, timeout_unit="ms")
async def test_fec_frames(dut):
    """Random frames with FEC on some profiles and, in the 25G/50G variant, every rate shift."""
    bench = Bench(dut, seed_of("fec frames"))
    await bench.start()
    await bench.random_config(range(bench.ppe))
    spill = 0
    seen = {"fec placed": 0, "fec trimmed": 0, "fec deferred": 0, "parity between records": 0,
            "fec split": 0, "fec ploam": 0, "plain placed": 0}
    for frame in range(60):
        port = bench.rng.randrange(bench.ppe)
        gaps = bench.random_gaps(large=frame % 5 == 4)
        shifts, fecs = random_profiles(bench)
        quiet_start, quiet_end, next_spill = bench.random_quiet(spill)
        request = ref.Request(gaps, quiet_start, quiet_end, spill, bench.rng.randrange(bench.onus), shifts, fecs)
        pool = bench.rng.sample(range(bench.onus), bench.rng.randrange(1, min(bench.onus, 40) + 1))
        tconts = bench.random_tconts(gaps, bench.rng.randrange(10, 60), pool, mix=0.2)
        result = await bench.computation(port, request, tconts, f"FEC frame {frame}")
        for burst in result.bursts.values():
            if not burst.fec:
                seen["plain placed"] += not burst.deferred
                continue
            seen["fec deferred"] += burst.deferred
            seen["fec placed"] += not burst.deferred
            seen["fec trimmed"] += burst.trimmed and not burst.deferred
        records = sorted(result.records, key=lambda record: record.slot)
        for previous, record in zip(records, records[1:]):
            seen["parity between records"] += record.start > previous.start + previous.size
        by_profile = {onu: burst for onu, burst in result.bursts.items()}
        for record in records:
            burst = next(b for b in by_profile.values() if b.base <= record.slot < b.base + b.count and not b.deferred)
            if burst.fec:
                seen["fec split"] += record.size == bench.split
                seen["fec ploam"] += record.ploam
        spill = next_spill
        if frame % 6 == 5:
            await bench.random_config([port])
    dut._log.info("cases reached: %s", seen)
    needed = ["fec placed", "fec trimmed", "fec deferred", "parity between records", "fec ploam", "plain placed"]
    if bench.variant != ref.VARIANT_GPON:
        needed.append("fec split")
    for case in needed:
        assert seen[case] > 0, f"no frame reached the {case} case"


@cocotb.test(timeout_time=WATCHDOG_MS * 10, timeout_unit="ms")
async def test_fec_trim_edges(dut):
    """A burst with FEC trimmed at rooms around each multiple of K + P, and the burst after it deferred."""
    bench = Bench(dut, seed_of("fec trim"))
    await bench.start()
    frame = bench.frame
    port = 0
    gaps = [30, 44, 1, 70]
    trimmed = 0
    deferred = 0
    deferred_after = 0
    for shift in range(ref.rate_shift_max(bench.variant) + 1):
        data, parity = ref.codeword(bench.variant, shift)
        for ploam in (False, True):
            first = ref.ploamu_at(bench.variant, shift) if ploam else 0
            await bench.write_config(port, 1, 1, ploam)
            await bench.write_config(port, 2, 2, False)
            rooms = {first + parity, first + parity + 1}
            for words in (0, 1, 3):
                for rest in (0, 1, parity - 1, parity, parity + 1, parity + 2, data + parity - 1):
                    rooms.add(words * (data + parity) + rest)
            for room in sorted(rooms):
                if room <= 0:
                    continue
                shifts = [0, shift, 0, 0]
                request = ref.Request(gaps, 0, 0, frame - gaps[1] - room, 1, shifts, [False, True, False, True])
                tconts = [
                    ref.TCont(1, 3000, 1, bench.rng.randrange(bench.alloc_id_mask + 1), True),
                    ref.TCont(2, 1, 1, bench.rng.randrange(bench.alloc_id_mask + 1), False),
                ]
                label = f"FEC trim, shift {shift}, PLOAM {int(ploam)}, room {room}"
                result = await bench.computation(port, request, tconts, label)
                burst = result.bursts[1]
                trimmed += burst.trimmed and not burst.deferred
                deferred += burst.deferred
                if burst.trimmed and not burst.deferred:
                    assert result.bursts[2].deferred, f"{label}: the burst after the trim was placed"
                    deferred_after += 1
    dut._log.info("%d trimmed, %d deferred, %d bursts deferred after a trim", trimmed, deferred, deferred_after)
    assert trimmed > 0 and deferred > 0 and deferred_after > 0, "the trim cases were built wrong"

