"""SLA control tests: shadow sums, ONU sums and profiles, commit check timing and results, commit window."""

import itertools
import math
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

CHECK_CYCLES_PER_PORT = 24
SCALE_ONE = 65536
UNIT_W = 16
SCALE_W = 17
SHIFT_W = 2
NUM_PROFILES = 4
FRAME = {0: 38880, 1: 19440, 2: 48600}
# Largest rate shift a profile may hold, per variant
SHIFT_MAX = {0: 0, 1: 0, 2: 2}
# Sum and index updates from the table engine are at least this many clock cycles apart
SUM_SPACING = 4


class Profile:
    """One burst profile of a port: gap, rate shift and FEC enable."""

    def __init__(self, gap=0, shift=0, fec=False):
        self.gap = gap
        self.shift = shift
        self.fec = fec

    def __repr__(self):
        return f"Profile({self.gap}, s={self.shift}, fec={int(self.fec)})"


def ploamu_at(variant, shift):
    """PLOAMU_o of the Profile figures table."""
    return {0: 12, 1: 13}.get(variant, 3 << shift)


def codeword(variant, shift):
    """Codeword data K_o and parity P_o of the Profile figures table."""
    if variant == 0:
        return 54, 8
    if variant == 1:
        return 239, 16
    return 114 << shift, 21 << shift


def ceil_div(numerator, denominator):
    return -(-numerator // denominator)


def onu_overhead(variant, profile, onu_sum):
    """OH_o of an ONU on its shadow profile, as Profiles and the commit states it."""
    ploamu = ploamu_at(variant, profile.shift)
    overhead = profile.gap + ploamu
    if profile.fec:
        data, parity = codeword(variant, profile.shift)
        overhead += parity + ceil_div((onu_sum + ploamu) * parity, data)
    return overhead


def expected_check(fixed_sum, assured_sum, overhead, cap):
    """Result of one port's check as SLA tables and commit states it, for a given OH."""
    if fixed_sum + overhead > cap:
        return {"refused": 1, "scaled": 0, "scale": None}
    if fixed_sum + overhead + assured_sum > cap:
        return {"refused": 0, "scaled": 1,
                "scale": (cap - fixed_sum - overhead) * 65536 // assured_sum}
    return {"refused": 0, "scaled": 0, "scale": SCALE_ONE}


def lane(handle, index, width):
    return int(handle.value) >> (index * width) & ((1 << width) - 1)


def lanes(handle, count, width):
    """Every lane of a packed output, from one read of it."""
    value = int(handle.value)
    mask = (1 << width) - 1
    return [value >> (index * width) & mask for index in range(count)]


class Entry:
    def __init__(self, active=False, onu=0, fixed=0, assured=0):
        self.active = active
        self.onu = onu
        self.fixed = fixed
        self.assured = assured

    @property
    def guaranteed(self):
        return self.active and (self.fixed > 0 or self.assured > 0)


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.num_ports = len(dut.o_armed)
        self.variant = int(dut.VARIANT.value)
        self.onus = int(dut.ONUS_PER_PORT.value)
        self.tconts = int(dut.TCONTS_PER_PORT.value)
        self.check_cycles = (self.onus + CHECK_CYCLES_PER_PORT) * self.num_ports
        self.entries = [dict() for _ in range(self.num_ports)]
        self.profiles = [[Profile() for _ in range(NUM_PROFILES)] for _ in range(self.num_ports)]
        self.indices = [[0] * self.onus for _ in range(self.num_ports)]
        self.caps = [FRAME[self.variant]] * self.num_ports
        self.last_update = -SUM_SPACING
        self.cycle = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
        for name in ["i_sum_valid", "i_sum_port", "i_sum_sub_fixed", "i_sum_sub_assured",
                     "i_sum_sub_onu", "i_sum_sub_guaranteed", "i_sum_add_fixed",
                     "i_sum_add_assured", "i_sum_add_onu", "i_sum_add_guaranteed",
                     "i_index_valid", "i_index_port", "i_index_onu", "i_index_profile",
                     "i_guar_cap", "i_shadow_gap", "i_shadow_shift", "i_shadow_fec",
                     "i_commit_valid", "i_commit_ports", "i_commit_taken", "i_copy_done",
                     "i_copy_port"]:
            getattr(dut, name).value = 0
        dut.i_rst_n.value = 0
        for _ in range(3):
            await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        cocotb.start_soon(self.count_cycles())
        self.apply_caps()
        self.apply_profiles()

        # The sweep ends inside the init bound of the interface specification
        bound = self.tconts * self.num_ports // 4 + 64
        for cycle in range(bound + 1):
            await ReadOnly()
            if int(dut.o_init_done.value):
                dut._log.info("init sweep done after %d clock cycles (bound %d)", cycle, bound)
                break
            await FallingEdge(dut.i_clk)
        else:
            assert False, f"init not done within {bound} clock cycles"
        await FallingEdge(dut.i_clk)

    async def count_cycles(self):
        while True:
            await FallingEdge(self.dut.i_clk)
            self.cycle += 1

    def apply_caps(self):
        self.dut.i_guar_cap.value = sum(cap << (UNIT_W * port) for port, cap in
                                        enumerate(self.caps))

    def apply_profiles(self):
        gaps = shifts = fecs = 0
        for port, profiles in enumerate(self.profiles):
            for number, profile in enumerate(profiles):
                slot = port * NUM_PROFILES + number
                gaps |= profile.gap << (UNIT_W * slot)
                shifts |= profile.shift << (SHIFT_W * slot)
                fecs |= int(profile.fec) << slot
        self.dut.i_shadow_gap.value = gaps
        self.dut.i_shadow_shift.value = shifts
        self.dut.i_shadow_fec.value = fecs

    def random_profile(self, gap_top=3000):
        return Profile(random.choice([0, random.randint(0, 400), random.randint(0, gap_top)]),
                       random.randint(0, SHIFT_MAX[self.variant]), random.random() < 0.5)

    def onu_sums(self, port, entries=None):
        """S_o of every guaranteed ONU, recounted from the shadow entries."""
        sums = {}
        entries = self.entries[port] if entries is None else entries
        for entry in entries.values():
            if entry.guaranteed:
                onu = entry.onu % self.onus
                sums[onu] = sums.get(onu, 0) + entry.fixed + entry.assured
        return sums

    def reference(self, port, profiles=None, entries=None):
        """Shadow sums and the overhead of the port's guaranteed ONUs."""
        profiles = profiles or self.profiles[port]
        entries = self.entries[port] if entries is None else entries
        fixed = sum(e.fixed for e in entries.values() if e.active)
        assured = sum(e.assured for e in entries.values() if e.active)
        overhead = sum(onu_overhead(self.variant, profiles[self.indices[port][onu]], onu_sum)
                       for onu, onu_sum in self.onu_sums(port, entries).items())
        return fixed, assured, overhead

    def expected(self, port, profiles=None):
        fixed, assured, overhead = self.reference(port, profiles)
        return expected_check(fixed, assured, overhead, self.caps[port])

    async def spaced(self):
        """Wait until the next update keeps the table engine's spacing."""
        while self.cycle - self.last_update < SUM_SPACING:
            await FallingEdge(self.dut.i_clk)
        self.last_update = self.cycle

    def drive_update(self, port, index, new):
        """Drive one sum update as the table engine sends it for a shadow write."""
        dut = self.dut
        old = self.entries[port].get(index, Entry())
        self.entries[port][index] = new
        self.last_update = self.cycle
        dut.i_sum_valid.value = 1
        dut.i_sum_port.value = port
        dut.i_sum_sub_fixed.value = old.fixed if old.active else 0
        dut.i_sum_sub_assured.value = old.assured if old.active else 0
        dut.i_sum_sub_onu.value = old.onu
        dut.i_sum_sub_guaranteed.value = int(old.guaranteed)
        dut.i_sum_add_fixed.value = new.fixed if new.active else 0
        dut.i_sum_add_assured.value = new.assured if new.active else 0
        dut.i_sum_add_onu.value = new.onu
        dut.i_sum_add_guaranteed.value = int(new.guaranteed)

    def drive_index(self, port, onu, profile):
        """Drive one shadow index update as the table engine sends it for an ONU write."""
        dut = self.dut
        self.indices[port][onu % self.onus] = profile
        self.last_update = self.cycle
        dut.i_index_valid.value = 1
        dut.i_index_port.value = port
        dut.i_index_onu.value = onu
        dut.i_index_profile.value = profile

    async def write(self, port, index, new):
        await self.spaced()
        self.drive_update(port, index, new)
        await FallingEdge(self.dut.i_clk)
        self.dut.i_sum_valid.value = 0

    async def deactivate(self, port, index):
        old = self.entries[port].get(index, Entry())
        await self.write(port, index, Entry(False, old.onu, old.fixed, old.assured))

    async def set_index(self, port, onu, profile):
        await self.spaced()
        self.drive_index(port, onu, profile)
        await FallingEdge(self.dut.i_clk)
        self.dut.i_index_valid.value = 0

    async def commit(self, ports, extra=None):
        """Pulse a commit and follow every clock cycle up to and past the arming."""
        dut = self.dut
        mask = sum(1 << port for port in ports)
        before = {"armed": int(dut.o_armed.value), "refused": int(dut.o_refused.value),
                  "scaled": int(dut.o_scaled.value)}
        expected = {port: self.expected(port) for port in ports}
        dut.i_commit_valid.value = 1
        dut.i_commit_ports.value = mask
        trace = []
        for cycle in range(self.check_cycles + 3):
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            trace.append({"cycle": cycle + 1, "checking": int(dut.o_checking.value),
                          "armed": int(dut.o_armed.value), "refused": int(dut.o_refused.value),
                          "scaled": int(dut.o_scaled.value), "busy": int(dut.o_shadow_busy.value),
                          "pending": int(dut.o_pending.value),
                          "irq_refused": int(dut.o_irq_refused.value),
                          "irq_scaled": int(dut.o_irq_scaled.value),
                          "scales": lanes(dut.o_pending_scale, self.num_ports, SCALE_W)})
            await FallingEdge(dut.i_clk)
            dut.i_commit_valid.value = 0
            if extra is not None:
                await extra(cycle + 1)
        return before, expected, trace

    def pending_profiles(self, port):
        """The pending profile set of a port as o_pending_* drive it."""
        slots = self.num_ports * NUM_PROFILES
        gaps = lanes(self.dut.o_pending_gap, slots, UNIT_W)
        shifts = lanes(self.dut.o_pending_shift, slots, SHIFT_W)
        fecs = lanes(self.dut.o_pending_fec, slots, 1)
        result = []
        for number in range(NUM_PROFILES):
            slot = port * NUM_PROFILES + number
            result.append(Profile(gaps[slot], shifts[slot], bool(fecs[slot])))
        return result

    async def close_window(self):
        """Take and copy every armed port, so the next commit starts closed."""
        dut = self.dut
        armed = int(dut.o_armed.value)
        dut.i_commit_taken.value = armed
        await FallingEdge(dut.i_clk)
        dut.i_commit_taken.value = 0
        half = self.num_ports // 2
        for port in range(self.num_ports):
            if armed >> port & 1:
                dut.i_copy_done.value = 0b10 if port >= half else 0b01
                dut.i_copy_port.value = port << 4 if port >= half else port
                await FallingEdge(dut.i_clk)
        dut.i_copy_done.value = 0
        await FallingEdge(dut.i_clk)
        assert int(dut.o_shadow_busy.value) == 0, "shadow busy after every copy"

    async def check(self, ports, extra=None):
        for port in ports:
            fixed, assured, overhead = self.reference(port)
            self.dut._log.info("port %d: fixed %d assured %d OH %d (%d ONUs) cap %d -> %s", port,
                               fixed, assured, overhead, len(self.onu_sums(port)),
                               self.caps[port], self.expected(port))
        captured = {port: [Profile(p.gap, p.shift, p.fec) for p in self.profiles[port]]
                    for port in ports}
        before = {port: self.pending_profiles(port) for port in ports}
        before_state, expected, trace = await self.commit(ports, extra)
        check_trace(self, before_state, expected, trace, ports)

        # A port that passed holds the set the check took, a refused one keeps its old set
        for port in ports:
            want = before[port] if expected[port]["refused"] else captured[port]
            got = self.pending_profiles(port)
            assert [vars(p) for p in got] == [vars(p) for p in want], \
                f"port {port} pending profiles {got}, expected {want}"
        return expected


def check_trace(bench, before, expected, trace, ports):
    mask = sum(1 << port for port in ports)
    check_cycles = bench.check_cycles
    for row in trace:
        cycle = row["cycle"]
        running = 1 <= cycle < check_cycles
        assert row["checking"] == int(running), f"checking {row['checking']} at cycle {cycle}"
        if cycle < check_cycles:
            assert row["armed"] & mask == before["armed"] & mask, f"armed early at cycle {cycle}"
            assert row["irq_refused"] == 0 and row["irq_scaled"] == 0
            assert row["busy"] & mask == mask, f"shadow busy low at cycle {cycle}"
            assert row["pending"] & mask == mask
        else:
            for port in ports:
                result = expected[port]
                assert row["armed"] >> port & 1 == 1 - result["refused"], \
                    f"port {port} armed {row['armed'] >> port & 1} at cycle {cycle}"
                assert row["refused"] >> port & 1 == result["refused"], f"port {port} refused"
                assert row["scaled"] >> port & 1 == result["scaled"], f"port {port} scaled"
                assert row["busy"] >> port & 1 == 1 - result["refused"]
                if result["scale"] is not None:
                    assert row["scales"][port] == result["scale"], \
                        f"port {port} scale {row['scales'][port]} != {result['scale']}"
    at_arming = trace[check_cycles - 1]
    assert at_arming["irq_refused"] == int(any(expected[p]["refused"] for p in ports))
    assert at_arming["irq_scaled"] == int(any(expected[p]["scaled"] for p in ports))
    assert trace[check_cycles]["irq_refused"] == 0 and trace[check_cycles]["irq_scaled"] == 0


def reference_self_check():
    """Hand-worked cases of the rules, so the reference itself is checked."""
    # The example of SLA tables and commit: gaps 100, 300 and 300, no FEC, OH 736
    overhead = sum(onu_overhead(0, Profile(gap), 0) for gap in [100, 300, 300])
    assert overhead == 736
    assert expected_check(30000, 10000, overhead, 38880) == \
        {"refused": 0, "scaled": 1, "scale": 53372}
    # The same sums fit without the overhead
    assert expected_check(30000, 8000, 0, 38880)["scale"] == SCALE_ONE
    # Exactly at the capacity is not scaled: 38000 + 556 + 2 x 162 = 38880
    assert expected_check(38000, 556, 2 * 162, 38880)["scale"] == SCALE_ONE
    assert expected_check(38000, 557, 2 * 162, 38880)["scaled"] == 1
    # FEC on XGS-PON: S 1000 with PLOAMu 12 is 1012 units, 19 codewords, the last shortened;
    # 100 + 12 + 8 + ceil(1012 x 8 / 54) = 120 + 150
    assert onu_overhead(0, Profile(100, 0, True), 1000) == 270
    # GPON: 13 + 16 + ceil((239 x 4 - 13 + 13) x 16 / 239) = 29 + 64, a whole number of codewords
    assert onu_overhead(1, Profile(0, 0, True), 239 * 4 - 13) == 93
    # 25G/50G at s = 2: PLOAMu 12, K 456, P 84; (444 + 12) x 84 / 456 = 84, exactly one codeword
    assert onu_overhead(2, Profile(7, 2, True), 444) == 7 + 12 + 84 + 84
    assert onu_overhead(2, Profile(7, 2, True), 445) == 7 + 12 + 84 + 85
    # 25G/50G at s = 1 without FEC charges the gap and the PLOAMu of the rate only
    assert onu_overhead(2, Profile(50, 1, False), 123456) == 56


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_commit_timing_and_results(dut):
    """A check gives its results exactly NUM_PORTS x (ONUS_PER_PORT + 24) clock cycles after the pulse."""
    reference_self_check()
    bench = Bench(dut)
    await bench.start()
    frame = FRAME[bench.variant]
    bench.caps = [frame] * bench.num_ports
    bench.caps[1] = frame // 2
    bench.apply_caps()
    bench.profiles[0] = [Profile(40), Profile(200), Profile(0), Profile(120)]
    bench.apply_profiles()

    # Port 0 scaled with three guaranteed ONUs, port 1 refused by its fixed sizes
    await bench.write(0, 0, Entry(True, 1, 5000, 20000))
    await bench.write(0, 1, Entry(True, 1, 5000, 0))
    await bench.write(0, 2, Entry(True, 2, 0, 20000))
    await bench.write(0, 3, Entry(True, 3, 0, 100))
    await bench.write(0, 4, Entry(True, 4, 0, 0))
    await bench.write(1, 0, Entry(True, 0, 16000, 0))
    await bench.write(1, 1, Entry(True, 0, 16000, 100))
    await bench.check([0, 1])
    dut._log.info("port 0 scaled with %d ONUs, port 1 refused", len(bench.onu_sums(0)))

    # Taking the commit ends arming, the copy ends the window
    await FallingEdge(dut.i_clk)
    dut.i_commit_taken.value = 1
    await FallingEdge(dut.i_clk)
    dut.i_commit_taken.value = 0
    assert int(dut.o_armed.value) & 1 == 0 and int(dut.o_shadow_busy.value) & 1 == 1
    dut.i_copy_done.value = 0b01
    dut.i_copy_port.value = 0
    await FallingEdge(dut.i_clk)
    dut.i_copy_done.value = 0
    assert int(dut.o_shadow_busy.value) & 1 == 0, "shadow busy after the copy"

    # Port 1 fits now, and a second pulse during the check is ignored
    await bench.write(1, 1, Entry(True, 0, 1000, 1000))
    await bench.write(1, 0, Entry(True, 0, 4000, 0))

    async def second_pulse(cycle):
        dut.i_commit_valid.value = int(cycle == 5)
        dut.i_commit_ports.value = 0b1

    await bench.check([1], second_pulse)
    assert int(dut.o_armed.value) & 1 == 0, "ignored commit armed port 0"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_overhead_rule(dut):
    """Guaranteed ONUs counted across moves, deactivations and entries without a guarantee."""
    bench = Bench(dut)
    await bench.start()
    port = bench.num_ports - 1
    onus = bench.onus
    bench.profiles[port] = [Profile(300), Profile(100), Profile(50), Profile(200)]
    bench.apply_profiles()
    frame = FRAME[bench.variant]
    per_onu = 300 + ploamu_at(bench.variant, 0)

    # Two guaranteed T-CONTs of one ONU are charged once
    await bench.write(port, 5, Entry(True, 1, 1000, 0))
    await bench.write(port, 6, Entry(True, 1, 0, 1000))
    assert len(bench.onu_sums(port)) == 1
    bench.caps[port] = 2000 + per_onu
    bench.apply_caps()
    result = await bench.check([port])
    assert result[port]["scale"] == SCALE_ONE, "one ONU charged once fits exactly"
    await bench.close_window()
    bench.caps[port] = 2000 + per_onu - 1
    bench.apply_caps()
    result = await bench.check([port])
    assert result[port]["scaled"] == 1 and result[port]["scale"] == (1000 - 1) * 65536 // 1000
    await bench.close_window()

    # An active entry with neither fixed size nor assured adds no ONU
    await bench.write(port, 7, Entry(True, 2, 0, 0))
    assert len(bench.onu_sums(port)) == 1
    result = await bench.check([port])
    assert result[port]["scaled"] == 1
    await bench.close_window()

    # Move a T-CONT to an ONU of the same RAM word, then to another word, then back
    await bench.write(port, 6, Entry(True, 0, 0, 1000))
    await bench.check([port])
    await bench.close_window()
    await bench.write(port, 6, Entry(True, onus - 1, 0, 1000))
    await bench.check([port])
    await bench.close_window()
    await bench.write(port, 6, Entry(True, 1, 0, 1000))
    await bench.check([port])
    await bench.close_window()

    # Inactive writes, a deactivation and a write with the same ONU
    await bench.write(port, 8, Entry(False, 3, 5000, 5000))
    await bench.write(port, 5, Entry(True, 1, 2000, 0))
    await bench.deactivate(port, 6)
    assert bench.reference(port) == (2000, 0, per_onu)
    bench.caps[port] = frame
    bench.apply_caps()
    result = await bench.check([port])
    assert result[port]["scale"] == SCALE_ONE
    await bench.close_window()

    # Many ONUs: the overhead alone refuses
    count = min(onus, frame // per_onu + 1)
    for onu in range(count):
        await bench.write(port, 100 + onu, Entry(True, onu, 0, 1))
    dut._log.info("%d guaranteed ONUs of %d units each", len(bench.onu_sums(port)), per_onu)
    result = await bench.check([port])
    assert result[port]["refused"] or 2000 + onus * per_onu <= frame, "overhead not charged"
    await bench.close_window()

    # Remove them again, the count returns
    for onu in range(count):
        await bench.deactivate(port, 100 + onu)
    assert len(bench.onu_sums(port)) == 1
    result = await bench.check([port])
    assert result[port]["scale"] == SCALE_ONE


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_sum_update_in_commit_cycle(dut):
    """Sum updates in the clock cycle of the commit pulse and the next one count in the check."""
    bench = Bench(dut)
    await bench.start()
    bench.caps = [1000] * bench.num_ports
    bench.apply_caps()
    bench.profiles[0] = [Profile(0), Profile(0), Profile(88 + 12 - ploamu_at(bench.variant, 0)),
                         Profile(0)]
    bench.apply_profiles()
    await bench.set_index(0, 0, 2)
    await bench.set_index(0, 1, 2)
    await bench.write(0, 0, Entry(True, 0, 800, 0))

    # A new ONU in the commit cycle refuses: 800 + 100 + 2 x 100 > 1000
    await bench.spaced()
    bench.drive_update(0, 1, Entry(True, 1, 100, 0))

    async def stop_update(cycle):
        bench.dut.i_sum_valid.value = 0

    before, expected, trace = await bench.commit([0], stop_update)
    assert expected[0]["refused"] == 1
    check_trace(bench, before, expected, trace, [0])

    # The same in the clock cycle after the pulse
    await bench.write(0, 1, Entry(False, 1, 100, 0))
    expected_after = expected_check(800 + 100, 0, 2 * 100, 1000)
    assert expected_after["refused"] == 1

    async def late_update(cycle):
        if cycle == 1:
            bench.drive_update(0, 1, Entry(True, 1, 100, 0))
        else:
            bench.dut.i_sum_valid.value = 0

    await bench.spaced()
    dut.i_commit_valid.value = 0
    before, _, trace = await bench.commit([0], late_update)
    check_trace(bench, before, {0: expected_after}, trace, [0])
    assert bench.expected(0) == expected_after

    # A shadow index in the clock cycle after the pulse counts as well: profile 0 charges 12
    await bench.write(0, 1, Entry(False, 1, 100, 0))
    await bench.write(0, 1, Entry(True, 1, 100, 0))

    async def late_index(cycle):
        if cycle == 1:
            bench.drive_index(0, 1, 0)
        else:
            bench.dut.i_index_valid.value = 0

    bench.caps[0] = 1050
    bench.apply_caps()
    await bench.spaced()
    expected_index = expected_check(900, 0, 100 + ploamu_at(bench.variant, 0), 1050)
    assert expected_index["refused"] == 0
    before, _, trace = await bench.commit([0], late_index)
    check_trace(bench, before, {0: expected_index}, trace, [0])
    assert bench.expected(0) == expected_index


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_profiles_and_fec(dut):
    """ONUs on several profiles, with FEC on and off, charged their own shadow profile."""
    bench = Bench(dut)
    await bench.start()
    frame = FRAME[bench.variant]
    top = SHIFT_MAX[bench.variant]
    port = 0
    bench.profiles[port] = [Profile(100, 0, False), Profile(250, top, True),
                            Profile(40, min(1, top), True), Profile(600, top, False)]
    bench.apply_profiles()
    onus = [0, 1, 2, 3, min(5, bench.onus - 1), bench.onus - 1]
    for number, onu in enumerate(onus):
        await bench.set_index(port, onu, number % NUM_PROFILES)

    # Sums that end inside a codeword, on its last unit and one past it
    data, _ = codeword(bench.variant, top)
    sizes = [(3000, 1000), (data - ploamu_at(bench.variant, top), 0),
             (data + 1 - ploamu_at(bench.variant, top), 0), (0, 777), (15, 4000), (1, 0)]
    for number, (onu, (fixed, assured)) in enumerate(zip(onus, sizes)):
        await bench.write(port, 10 + number, Entry(True, onu, fixed, assured))
    fixed, assured, overhead = bench.reference(port)
    bench.caps[port] = frame
    bench.apply_caps()
    await bench.check([port])
    await bench.close_window()

    # The same sums scaled, then refused by a capacity just below and at the demand
    for cap in [fixed + overhead + assured // 2, fixed + overhead, fixed + overhead - 1]:
        bench.caps[port] = cap
        bench.apply_caps()
        result = await bench.check([port])
        dut._log.info("cap %d: %s", cap, result[port])
        await bench.close_window()

    # Move ONUs between profiles and switch FEC on the profile of the first
    bench.caps[port] = frame
    bench.apply_caps()
    await bench.set_index(port, onus[0], 1)
    await bench.set_index(port, onus[3], 0)
    bench.profiles[port][0] = Profile(100, top, True)
    bench.apply_profiles()
    await bench.check([port])
    await bench.close_window()

    # An ONU above the largest sum the charge resolves refuses with FEC, not without it
    if bench.tconts < 32:
        return
    big = [Entry(True, onus[1], 0, 65535) for _ in range(17)]
    for number, entry in enumerate(big):
        await bench.write(port, 100 + number, entry)
    assert bench.onu_sums(port)[onus[1]] > 1 << 20
    bench.caps[port] = 65535
    bench.apply_caps()
    result = await bench.check([port])
    assert result[port]["refused"] == 1
    await bench.close_window()
    bench.profiles[port][1] = Profile(250, top, False)
    bench.apply_profiles()
    await bench.check([port])
    await bench.close_window()

    # Step the sum back down across 2^19 with FEC, and charge it where the overhead fits a capacity
    bench.profiles[port][1] = Profile(250, top, True)
    bench.apply_profiles()
    stepped = 0
    while stepped < len(big):
        await bench.deactivate(port, 100 + stepped)
        stepped += 1
        fixed, _, overhead = bench.reference(port)
        if bench.onu_sums(port)[onus[1]] < 1 << 19 and fixed + overhead <= 65535:
            break
    assert stepped < len(big)
    for cap in [fixed + overhead, fixed + overhead - 1]:
        bench.caps[port] = cap
        bench.apply_caps()
        await bench.check([port])
        await bench.close_window()
    bench.profiles[port][1] = Profile(250, top, False)
    bench.apply_profiles()
    bench.caps[port] = 65535
    bench.apply_caps()
    for number in range(stepped, len(big)):
        await bench.deactivate(port, 100 + number)
    await bench.check([port])
    await bench.close_window()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_codeword_boundaries(dut):
    """ONU sums just past a whole number of codewords, from small to near the capacity."""
    bench = Bench(dut)
    await bench.start()
    port = 0
    top = SHIFT_MAX[bench.variant]
    bench.profiles[port] = [Profile(0, top, True), Profile(), Profile(), Profile()]
    bench.apply_profiles()
    bench.caps[port] = 65535
    bench.apply_caps()
    ploamu = ploamu_at(bench.variant, top)
    data, parity = codeword(bench.variant, top)
    step = math.gcd(data, parity)
    largest = 65535 * min(bench.tconts - 1, 8)
    for start in [1000, 9000, 20000, 60000, 120000, 200000, 300000, 330000, 425000, 600000]:
        if start > largest:
            continue

        # First sum from start whose data plus PLOAMu leaves the smallest remainder
        onu_sum = next(value for value in range(start, start + data)
                       if (value + ploamu) * parity % data == step)
        pieces = [65535] * (onu_sum // 65535) + ([onu_sum % 65535] if onu_sum % 65535 else [])
        for number, piece in enumerate(pieces):
            await bench.write(port, number, Entry(True, 2, 0, piece))
        fixed, _, overhead = bench.reference(port)
        dut._log.info("ONU sum %d in %d entries, OH %d", onu_sum, len(pieces), overhead)

        # Check at a capacity that holds the overhead exactly and at one unit less
        for cap in [65535, fixed + overhead, fixed + overhead - 1]:
            if 0 <= cap <= 65535:
                bench.caps[port] = cap
                bench.apply_caps()
                await bench.check([port])
                await bench.close_window()
        for number in range(len(pieces)):
            await bench.deactivate(port, number)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_every_onu_charged(dut):
    """Every ONU of a port guaranteed, on random profiles, at a capacity that holds OH exactly."""
    bench = Bench(dut)
    await bench.start()
    port = bench.num_ports - 1
    count = min(bench.onus, bench.tconts)
    for trial in range(3):
        bench.profiles[port] = [bench.random_profile(40) for _ in range(NUM_PROFILES)]
        bench.profiles[port][trial % NUM_PROFILES].fec = True
        bench.apply_profiles()
        for onu in range(count):
            await bench.set_index(port, onu, random.randrange(NUM_PROFILES))
            data, _ = codeword(bench.variant, bench.profiles[port][bench.indices[port][onu]].shift)
            onu_sum = random.choice([1, random.randint(1, 3 * data), random.randint(1, 600),
                                     data - ploamu_at(bench.variant, 0)])
            await bench.write(port, onu, Entry(True, onu, onu_sum // 3, onu_sum - onu_sum // 3))
        fixed, assured, overhead = bench.reference(port)
        dut._log.info("trial %d: %d ONUs, fixed %d assured %d OH %d", trial, count, fixed,
                      assured, overhead)
        for cap in [fixed + overhead + assured, fixed + overhead, fixed + overhead - 1]:
            if 0 <= cap <= 65535:
                bench.caps[port] = cap
                bench.apply_caps()
                await bench.check([port])
                await bench.close_window()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_profile_capture(dut):
    """The check takes the shadow set in cycle 1; the pending set follows the results only."""
    bench = Bench(dut)
    await bench.start()
    port = bench.num_ports - 1
    other = 0
    bench.profiles[port] = [Profile(500, 0, True), Profile(), Profile(), Profile()]
    bench.apply_profiles()
    await bench.write(port, 1, Entry(True, 2, 1000, 3000))
    await bench.write(port, 2, Entry(True, 3, 0, 5000))
    first = [Profile(p.gap, p.shift, p.fec) for p in bench.profiles[port]]
    assert bench.expected(port)["refused"] == 0

    # A register written in cycle 0 changes in cycle 1 and counts; one written in cycle 1
    # changes in cycle 2 and waits for the next commit
    counted = [Profile(900, SHIFT_MAX[bench.variant], False)] + first[1:]
    late = [Profile(1, 0, True)] * NUM_PROFILES

    async def change_after_commit(cycle):
        if cycle in (1, 2):
            bench.profiles[port] = counted if cycle == 1 else late
            bench.apply_profiles()

    before, expected, trace = await bench.commit([port], change_after_commit)
    expected = {port: bench.expected(port, counted)}
    check_trace(bench, before, expected, trace, [port])
    got = bench.pending_profiles(port)
    assert [vars(p) for p in got] == [vars(p) for p in counted], f"pending {got}"
    await bench.close_window()
    assert first != counted

    # A refused check leaves the pending set, and the other port's set never moves
    bench.profiles[port] = [Profile(38000, 0, False)] * NUM_PROFILES
    bench.apply_profiles()
    bench.caps[port] = 20000
    bench.apply_caps()
    result = await bench.check([port])
    assert result[port]["refused"] == 1
    assert [vars(p) for p in bench.pending_profiles(other)] == [vars(Profile())] * NUM_PROFILES
    await bench.close_window()


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_updates_during_walk(dut):
    """Deactivations of checked ports and any update of other ports while the check walks."""
    bench = Bench(dut)
    await bench.start()
    frame = FRAME[bench.variant]
    checked = [port for port in range(bench.num_ports) if port % 2 == 0]
    free = [port for port in range(bench.num_ports) if port % 2 == 1]
    for port in range(bench.num_ports):
        bench.profiles[port] = [bench.random_profile(400) for _ in range(NUM_PROFILES)]
    bench.apply_profiles()
    bench.caps = [frame] * bench.num_ports
    bench.apply_caps()
    waits = 0
    for round_number in range(6):
        for port in range(bench.num_ports):
            for number in range(12):
                onu = random.randrange(bench.onus)
                await bench.set_index(port, onu, random.randrange(NUM_PROFILES))
                await bench.write(port, number, Entry(True, onu, random.randint(0, 800),
                                                      random.randint(1, 800)))

        # Deactivate three T-CONTs of each checked port at random clock cycles of the check and
        # rewrite those of the other ports. The port's sums are read once, so they take the first
        # few deactivations, while each ONU sum may or may not take its own.
        due = sorted((random.randrange(2, bench.check_cycles - 2), port)
                     for port in checked for _ in range(3))
        plan = {cycle: random.choice(["write", "index"])
                for cycle in range(2, bench.check_cycles - 2, 7)}
        start_entries = {port: dict(bench.entries[port]) for port in checked}
        done = {port: [] for port in checked}

        async def traffic(cycle):
            dut.i_sum_valid.value = 0
            dut.i_index_valid.value = 0
            if due and due[0][0] <= cycle:
                if bench.cycle - bench.last_update >= SUM_SPACING:
                    port = due.pop(0)[1]
                    number = random.choice([n for n in range(12) if n not in done[port]])
                    done[port].append(number)
                    old = bench.entries[port][number]
                    bench.drive_update(port, number,
                                       Entry(False, old.onu, old.fixed, old.assured))
                return
            action = plan.get(cycle)
            if action is None or bench.cycle - bench.last_update < SUM_SPACING:
                return
            if action == "write":
                bench.drive_update(random.choice(free), random.randrange(16),
                                   Entry(True, random.randrange(bench.onus),
                                         random.randint(0, 900), random.randint(0, 900)))
            else:
                bench.drive_index(random.choice(free), random.randrange(bench.onus),
                                  random.randrange(NUM_PROFILES))

        mask = sum(1 << port for port in checked)
        dut.i_commit_valid.value = 1
        dut.i_commit_ports.value = mask
        for cycle in range(bench.check_cycles + 1):
            await FallingEdge(dut.i_clk)
            dut.i_commit_valid.value = 0
            await traffic(cycle + 1)
            await ReadOnly()
            waits += int(dut.u_sums.first_wait.value)
        await FallingEdge(dut.i_clk)
        dut.i_sum_valid.value = 0
        dut.i_index_valid.value = 0
        assert not due, f"deactivations left over: {due}"
        refused = int(dut.o_refused.value)
        for port in checked:
            def without(numbers):
                entries = dict(start_entries[port])
                for number in numbers:
                    old = entries[number]
                    entries[number] = Entry(False, old.onu, old.fixed, old.assured)
                return bench.reference(port, entries=entries)

            options = []
            for taken in range(len(done[port]) + 1):
                sums = without(done[port][:taken])
                for subset in itertools.product([False, True], repeat=len(done[port])):
                    seen_numbers = [n for n, s in zip(done[port], subset) if s]
                    options.append(expected_check(sums[0], sums[1], without(seen_numbers)[2],
                                                  bench.caps[port]))
            scale = lane(dut.o_pending_scale, port, SCALE_W)
            seen = {"refused": refused >> port & 1, "scaled": int(dut.o_scaled.value) >> port & 1}
            matches = [option for option in options if option["refused"] == seen["refused"]
                       and option["scaled"] == seen["scaled"]
                       and option["scale"] in (None, scale)]
            assert matches, f"port {port}: {seen} scale {scale} matches none of {options}"
        await bench.close_window()

        # Every ONU sum and index landed: a second check of every port agrees exactly
        await bench.check(list(range(bench.num_ports)))
        await bench.close_window()
    dut._log.info("word operations held back by the walk: %d", waits)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_random_checks(dut):
    """Random entries, profiles, indices and capacities against the rules of the specification."""
    bench = Bench(dut)
    await bench.start()
    frame = FRAME[bench.variant]
    onu_choices = list(range(min(bench.onus, 24))) + [bench.onus - 1]
    index_choices = list(range(min(bench.tconts, 64)))
    for trial in range(8):
        for port in range(bench.num_ports):
            bench.profiles[port] = [bench.random_profile() for _ in range(NUM_PROFILES)]
            bench.caps[port] = random.choice([frame, random.randint(0, 65535),
                                              random.randint(frame // 2, frame)])
        bench.apply_profiles()
        bench.apply_caps()
        for _ in range(random.randint(4, 24)):
            port = random.randrange(bench.num_ports)
            if random.random() < 0.25:
                await bench.set_index(port, random.choice(onu_choices),
                                      random.randrange(NUM_PROFILES))
                continue
            index = random.choice(index_choices)
            if random.random() < 0.2:
                await bench.deactivate(port, index)
                continue
            kind = random.random()
            fixed = 0 if kind < 0.4 else random.randint(0, 16383)
            assured = 0 if 0.3 < kind < 0.6 else random.choice([random.randint(0, 2000),
                                                                random.randint(0, 65535)])
            await bench.write(port, index, Entry(random.random() < 0.9,
                                                 random.choice(onu_choices), fixed, assured))
        ports = [port for port in range(bench.num_ports) if random.random() < 0.7] or [0]
        dut._log.info("trial %d: ports %s", trial, ports)
        await bench.check(ports)
        await bench.close_window()
