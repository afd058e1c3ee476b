"""SLA control tests: shadow sums, guaranteed ONUs, commit check timing and results, commit window."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

CHECK_CYCLES_PER_PORT = 24
SCALE_ONE = 65536
UNIT_W = 16
SCALE_W = 17
NUM_PROFILES = 4
PLOAMU = {0: 12, 1: 13}
FRAME = {0: 38880, 1: 19440}
# Sum updates from the table engine are at least this many clock cycles apart
SUM_SPACING = 4


def expected_check(fixed_sum, assured_sum, onus, gaps, cap, ploamu):
    """Result of one port's check as the interface specification states it."""
    overhead = onus * (max(gaps) + ploamu)
    if fixed_sum + overhead > cap:
        return {"refused": 1, "scaled": 0, "scale": None}
    if fixed_sum + overhead + assured_sum > cap:
        return {"refused": 0, "scaled": 1,
                "scale": (cap - fixed_sum - overhead) * 65536 // assured_sum}
    return {"refused": 0, "scaled": 0, "scale": SCALE_ONE}


def lane(handle, index, width):
    return int(handle.value) >> (index * width) & ((1 << width) - 1)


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
        self.ploamu = PLOAMU[self.variant]
        self.check_cycles = CHECK_CYCLES_PER_PORT * self.num_ports
        self.entries = [dict() for _ in range(self.num_ports)]
        self.gaps = [[0] * NUM_PROFILES for _ in range(self.num_ports)]
        self.caps = [FRAME[self.variant]] * self.num_ports
        self.spare_onu = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
        for name in ["i_sum_valid", "i_sum_port", "i_sum_sub_fixed", "i_sum_sub_assured",
                     "i_sum_sub_onu", "i_sum_sub_guaranteed", "i_sum_add_fixed",
                     "i_sum_add_assured", "i_sum_add_onu", "i_sum_add_guaranteed", "i_guar_cap",
                     "i_gap", "i_commit_valid", "i_commit_ports", "i_commit_taken", "i_copy_done",
                     "i_copy_port"]:
            getattr(dut, name).value = 0
        dut.i_rst_n.value = 0
        for _ in range(3):
            await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        self.apply_caps()
        self.apply_gaps()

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

    def apply_caps(self):
        self.dut.i_guar_cap.value = sum(cap << (UNIT_W * port) for port, cap in
                                        enumerate(self.caps))

    def apply_gaps(self):
        value = 0
        for port, gaps in enumerate(self.gaps):
            for profile, gap in enumerate(gaps):
                value |= gap << (UNIT_W * (port * NUM_PROFILES + profile))
        self.dut.i_gap.value = value

    def reference(self, port):
        """Sums and guaranteed ONUs recounted from the shadow entries."""
        entries = self.entries[port].values()
        fixed = sum(e.fixed for e in entries if e.active)
        assured = sum(e.assured for e in entries if e.active)
        onus = len({e.onu for e in entries if e.guaranteed})
        return fixed, assured, onus

    def expected(self, port):
        fixed, assured, onus = self.reference(port)
        return expected_check(fixed, assured, onus, self.gaps[port], self.caps[port],
                              self.ploamu)

    def drive_update(self, port, index, new):
        """Drive one sum update as the table engine sends it for a shadow write."""
        dut = self.dut
        old = self.entries[port].get(index, Entry())
        self.entries[port][index] = new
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

    async def write(self, port, index, new):
        self.drive_update(port, index, new)
        await FallingEdge(self.dut.i_clk)
        self.dut.i_sum_valid.value = 0
        await ClockCycles(self.dut.i_clk, SUM_SPACING - 1, rising=False)

    async def deactivate(self, port, index):
        old = self.entries[port].get(index, Entry())
        await self.write(port, index, Entry(False, old.onu, old.fixed, old.assured))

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
                          "scales": [lane(dut.o_pending_scale, port, SCALE_W)
                                     for port in range(self.num_ports)]})
            await FallingEdge(dut.i_clk)
            dut.i_commit_valid.value = 0
            if extra is not None:
                await extra(cycle + 1)
        return before, expected, trace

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
            fixed, assured, onus = self.reference(port)
            self.dut._log.info("port %d: fixed %d assured %d ONUs %d gaps %s cap %d -> %s", port,
                               fixed, assured, onus, self.gaps[port], self.caps[port],
                               self.expected(port))
        before, expected, trace = await self.commit(ports, extra)
        check_trace(self, before, expected, trace, ports)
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
    """Hand-worked cases of the rule, so the reference itself is checked."""
    # 3 ONUs, largest gap 300, PLOAMu 12: overhead 936; room 38880 - 30936 = 7944
    assert expected_check(30000, 10000, 3, [100, 300, 200, 50], 38880, 12) == \
        {"refused": 0, "scaled": 1, "scale": 52061}
    # The same sums fit without the overhead
    assert expected_check(30000, 8000, 0, [100, 300, 200, 50], 38880, 12)["scale"] == SCALE_ONE
    # The overhead alone refuses: 2 x (19427 + 13) > 19440 + 19439
    assert expected_check(0, 0, 2, [19427, 0, 0, 0], 38879, 13)["refused"] == 1
    # Exactly at the capacity is not scaled: 38000 + 556 + 2 x 162 = 38880
    assert expected_check(38000, 556, 2, [0, 0, 0, 150], 38880, 12)["scale"] == SCALE_ONE
    assert expected_check(38000, 557, 2, [0, 0, 0, 150], 38880, 12)["scaled"] == 1


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_commit_timing_and_results(dut):
    """A check arms exactly CHECK_CYCLES_PER_PORT x NUM_PORTS clock cycles after the pulse."""
    reference_self_check()
    bench = Bench(dut)
    await bench.start()
    frame = FRAME[bench.variant]
    bench.caps = [frame] * bench.num_ports
    bench.caps[1] = frame // 2
    bench.apply_caps()
    bench.gaps[0] = [40, 200, 0, 120]
    bench.gaps[1] = [0, 0, 0, 0]
    bench.apply_gaps()

    # Port 0 scaled with three guaranteed ONUs, port 1 refused by its fixed sizes
    await bench.write(0, 0, Entry(True, 1, 5000, 20000))
    await bench.write(0, 1, Entry(True, 1, 5000, 0))
    await bench.write(0, 2, Entry(True, 2, 0, 20000))
    await bench.write(0, 3, Entry(True, 3, 0, 100))
    await bench.write(0, 4, Entry(True, 4, 0, 0))
    await bench.write(1, 0, Entry(True, 0, 16000, 0))
    await bench.write(1, 1, Entry(True, 0, 16000, 100))
    await bench.check([0, 1])
    dut._log.info("port 0 scaled with %d ONUs, port 1 refused", bench.reference(0)[2])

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


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_overhead_rule(dut):
    """Guaranteed ONUs counted across moves, deactivations and entries without a guarantee."""
    bench = Bench(dut)
    await bench.start()
    port = bench.num_ports - 1
    onus = bench.onus
    bench.gaps[port] = [300, 100, 50, 200]
    bench.apply_gaps()
    frame = FRAME[bench.variant]
    per_onu = 300 + bench.ploamu

    # Two guaranteed T-CONTs of one ONU are charged once
    await bench.write(port, 5, Entry(True, 1, 1000, 0))
    await bench.write(port, 6, Entry(True, 1, 0, 1000))
    assert bench.reference(port)[2] == 1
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
    assert bench.reference(port)[2] == 1
    result = await bench.check([port])
    assert result[port]["scaled"] == 1
    await bench.close_window()

    # Move a T-CONT to an ONU of the same count word, then to another word, then back
    await bench.write(port, 6, Entry(True, 2, 0, 1000))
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
    assert bench.reference(port) == (2000, 0, 1)
    bench.caps[port] = frame
    bench.apply_caps()
    result = await bench.check([port])
    assert result[port]["scale"] == SCALE_ONE
    await bench.close_window()

    # Many ONUs: the overhead alone refuses
    count = min(onus, frame // per_onu + 1)
    for onu in range(count):
        await bench.write(port, 100 + onu, Entry(True, onu, 0, 1))
    dut._log.info("%d guaranteed ONUs of %d units each", bench.reference(port)[2], per_onu)
    result = await bench.check([port])
    assert result[port]["refused"] or 2000 + onus * per_onu <= frame, "overhead not charged"
    await bench.close_window()

    # Remove them again, the count returns
    for onu in range(count):
        await bench.deactivate(port, 100 + onu)
    assert bench.reference(port)[2] == 1
    result = await bench.check([port])
    assert result[port]["scale"] == SCALE_ONE


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_sum_update_in_commit_cycle(dut):
    """Sum updates in the clock cycle of the commit pulse and the next one count in the check."""
    bench = Bench(dut)
    await bench.start()
    bench.caps = [1000] * bench.num_ports
    bench.apply_caps()
    bench.gaps[0] = [0, 0, 88, 0]
    bench.apply_gaps()
    await bench.write(0, 0, Entry(True, 0, 800, 0))

    # A new ONU in the commit cycle refuses: 800 + 100 + 2 x 100 > 1000
    bench.drive_update(0, 1, Entry(True, 1, 100, 0))

    async def stop_update(cycle):
        bench.dut.i_sum_valid.value = 0

    before, expected, trace = await bench.commit([0], stop_update)
    assert expected[0]["refused"] == 1
    check_trace(bench, before, expected, trace, [0])

    # The same in the clock cycle after the pulse
    await bench.write(0, 1, Entry(False, 1, 100, 0))
    expected_after = expected_check(800 + 100, 0, 2, [0, 0, 88, 0], 1000, bench.ploamu)
    assert expected_after["refused"] == 1

    async def late_update(cycle):
        if cycle == 1:
            bench.drive_update(0, 1, Entry(True, 1, 100, 0))
        else:
            bench.dut.i_sum_valid.value = 0

    dut.i_commit_valid.value = 0
    before, _, trace = await bench.commit([0], late_update)
    check_trace(bench, before, {0: expected_after}, trace, [0])


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_random_checks(dut):
    """Random entries, gaps and capacities against the rule of the specification."""
    bench = Bench(dut)
    await bench.start()
    frame = FRAME[bench.variant]
    onu_choices = list(range(min(bench.onus, 24))) + [bench.onus - 1]
    index_choices = list(range(min(bench.tconts, 64)))
    for trial in range(8):
        for port in range(bench.num_ports):
            bench.gaps[port] = [random.choice([0, random.randint(0, 400), random.randint(0, 3000)])
                                for _ in range(NUM_PROFILES)]
            bench.caps[port] = random.choice([frame, random.randint(0, 65535),
                                              random.randint(frame // 2, frame)])
        bench.apply_gaps()
        bench.apply_caps()
        for _ in range(random.randint(4, 24)):
            port = random.randrange(bench.num_ports)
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
