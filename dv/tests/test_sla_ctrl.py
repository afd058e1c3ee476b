"""SLA control smoke tests: shadow sums, commit check timing and results, commit window."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

# Port count is taken from the build under test
NUM_PORTS = 2
CHECK_CYCLES_PER_PORT = 24
CHECK_CYCLES = CHECK_CYCLES_PER_PORT * NUM_PORTS
SCALE_ONE = 65536
UNIT_W = 16
SCALE_W = 17


def expected_check(fixed_sum, assured_sum, cap):
    """Result of one port's check as the interface specification states it."""
    if fixed_sum > cap:
        return {"refused": 1, "scaled": 0, "scale": None}
    if fixed_sum + assured_sum > cap:
        return {"refused": 0, "scaled": 1, "scale": (cap - fixed_sum) * 65536 // assured_sum}
    return {"refused": 0, "scaled": 0, "scale": SCALE_ONE}


def lane(handle, index, width):
    return int(handle.value) >> (index * width) & ((1 << width) - 1)


class Bench:
    def __init__(self, dut):
        global NUM_PORTS, CHECK_CYCLES
        NUM_PORTS = len(dut.o_armed)
        CHECK_CYCLES = CHECK_CYCLES_PER_PORT * NUM_PORTS
        self.dut = dut
        self.fixed = [0] * NUM_PORTS
        self.assured = [0] * NUM_PORTS

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
        for name in ["i_sum_valid", "i_sum_port", "i_sum_sub_fixed", "i_sum_sub_assured",
                     "i_sum_add_fixed", "i_sum_add_assured", "i_guar_cap", "i_commit_valid",
                     "i_commit_ports", "i_commit_taken", "i_copy_done", "i_copy_port"]:
            getattr(dut, name).value = 0
        dut.i_rst_n.value = 0
        for _ in range(3):
            await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1

    def set_caps(self, caps):
        self.dut.i_guar_cap.value = sum(cap << (UNIT_W * port) for port, cap in enumerate(caps))

    async def sum_update(self, port, add_fixed, add_assured, sub_fixed=0, sub_assured=0):
        dut = self.dut
        dut.i_sum_valid.value = 1
        dut.i_sum_port.value = port
        dut.i_sum_add_fixed.value = add_fixed
        dut.i_sum_add_assured.value = add_assured
        dut.i_sum_sub_fixed.value = sub_fixed
        dut.i_sum_sub_assured.value = sub_assured
        self.fixed[port] += add_fixed - sub_fixed
        self.assured[port] += add_assured - sub_assured
        await FallingEdge(dut.i_clk)
        dut.i_sum_valid.value = 0

    async def load_sums(self, port, fixed, assured):
        """Bring a port's sums to the given totals through updates of at most 65,535."""
        while self.fixed[port] != fixed or self.assured[port] != assured:
            step_fixed = max(min(fixed - self.fixed[port], 65535), -65535)
            step_assured = max(min(assured - self.assured[port], 65535), -65535)
            await self.sum_update(port, max(step_fixed, 0), max(step_assured, 0),
                                  max(-step_fixed, 0), max(-step_assured, 0))

    async def commit(self, ports, caps, extra=None):
        """Pulse a commit and follow every clock cycle up to and past the arming."""
        dut = self.dut
        mask = sum(1 << port for port in ports)
        before = {"armed": int(dut.o_armed.value), "refused": int(dut.o_refused.value),
                  "scaled": int(dut.o_scaled.value)}
        expected = {port: expected_check(self.fixed[port], self.assured[port], caps[port])
                    for port in ports}
        dut.i_commit_valid.value = 1
        dut.i_commit_ports.value = mask
        trace = []
        for cycle in range(CHECK_CYCLES + 3):
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            trace.append({"cycle": cycle + 1, "checking": int(dut.o_checking.value),
                          "armed": int(dut.o_armed.value), "refused": int(dut.o_refused.value),
                          "scaled": int(dut.o_scaled.value), "busy": int(dut.o_shadow_busy.value),
                          "pending": int(dut.o_pending.value),
                          "irq_refused": int(dut.o_irq_refused.value),
                          "irq_scaled": int(dut.o_irq_scaled.value),
                          "scales": [lane(dut.o_pending_scale, port, SCALE_W)
                                     for port in range(NUM_PORTS)]})
            await FallingEdge(dut.i_clk)
            dut.i_commit_valid.value = 0
            if extra is not None:
                await extra(cycle + 1)
        return before, expected, trace


def check_trace(before, expected, trace, ports):
    mask = sum(1 << port for port in ports)
    for row in trace:
        cycle = row["cycle"]
        running = 1 <= cycle < CHECK_CYCLES
        assert row["checking"] == int(running), f"checking {row['checking']} at cycle {cycle}"
        if cycle < CHECK_CYCLES:
            assert row["armed"] & mask == before["armed"] & mask, f"armed early at cycle {cycle}"
            assert row["irq_refused"] == 0 and row["irq_scaled"] == 0
            assert row["busy"] & mask == mask, f"shadow busy low at cycle {cycle}"
            assert row["pending"] & mask == mask
        else:
            for port in ports:
                result = expected[port]
                assert row["armed"] >> port & 1 == 1 - result["refused"], \
                    f"port {port} armed {row['armed'] >> port & 1} at cycle {cycle}"
                assert row["refused"] >> port & 1 == result["refused"]
                assert row["scaled"] >> port & 1 == result["scaled"]
                assert row["busy"] >> port & 1 == 1 - result["refused"]
                if result["scale"] is not None:
                    assert row["scales"][port] == result["scale"], \
                        f"port {port} scale {row['scales'][port]} != {result['scale']}"
    at_arming = trace[CHECK_CYCLES - 1]
    assert at_arming["irq_refused"] == int(any(expected[p]["refused"] for p in ports))
    assert at_arming["irq_scaled"] == int(any(expected[p]["scaled"] for p in ports))
    assert trace[CHECK_CYCLES]["irq_refused"] == 0 and trace[CHECK_CYCLES]["irq_scaled"] == 0


@cocotb.test()
async def test_commit_timing_and_results(dut):
    """A check arms exactly CHECK_CYCLES_PER_PORT x NUM_PORTS clock cycles after the pulse."""
    bench = Bench(dut)
    await bench.start()
    caps = [38880] * NUM_PORTS
    caps[1] = 19440
    bench.set_caps(caps)

    # Port 0 scaled, port 1 refused
    await bench.load_sums(0, 10000, 40000)
    await bench.load_sums(1, 20000, 100)
    dut._log.info("commit of ports 0 and 1, expecting scale %s",
                  expected_check(10000, 40000, 38880)["scale"])
    before, expected, trace = await bench.commit([0, 1], caps)
    check_trace(before, expected, trace, [0, 1])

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
    await bench.load_sums(1, 5000, 1000)

    async def second_pulse(cycle):
        dut.i_commit_valid.value = int(cycle == 5)
        dut.i_commit_ports.value = 0b1

    before, expected, trace = await bench.commit([1], caps, second_pulse)
    check_trace(before, expected, trace, [1])
    assert trace[-1]["armed"] & 1 == 0, "ignored commit armed port 0"


@cocotb.test()
async def test_sum_update_in_commit_cycle(dut):
    """A sum update in the clock cycle of the commit pulse counts in the check."""
    bench = Bench(dut)
    await bench.start()
    caps = [1000] * NUM_PORTS
    bench.set_caps(caps)
    await bench.load_sums(0, 900, 0)
    dut.i_sum_valid.value = 1
    dut.i_sum_port.value = 0
    dut.i_sum_add_fixed.value = 200
    dut.i_sum_add_assured.value = 0
    dut.i_sum_sub_fixed.value = 0
    dut.i_sum_sub_assured.value = 0
    bench.fixed[0] += 200

    async def stop_update(cycle):
        dut.i_sum_valid.value = 0

    before, expected, trace = await bench.commit([0], caps, stop_update)
    assert expected[0]["refused"] == 1
    check_trace(before, expected, trace, [0])


@cocotb.test()
async def test_random_checks(dut):
    """Random sums and capacities against the formula of the specification."""
    bench = Bench(dut)
    await bench.start()
    for trial in range(6):
        caps = [random.randint(0, 65535) for _ in range(NUM_PORTS)]
        bench.set_caps(caps)
        for port in range(NUM_PORTS):
            choice = random.random()
            fixed = random.randint(0, caps[port]) if choice < 0.7 else \
                random.randint(caps[port], caps[port] + 70000)
            assured = random.randint(0, 300000) if choice < 0.5 else random.randint(0, 2000)
            await bench.load_sums(port, fixed, assured)
        ports = [port for port in range(NUM_PORTS) if random.random() < 0.7] or [0]
        dut._log.info("trial %d: caps %s fixed %s assured %s ports %s", trial, caps, bench.fixed,
                      bench.assured, ports)
        before, expected, trace = await bench.commit(ports, caps)
        check_trace(before, expected, trace, ports)

        # Take and copy every armed port, so the next trial starts closed
        armed = int(dut.o_armed.value)
        await FallingEdge(dut.i_clk)
        dut.i_commit_taken.value = armed
        await FallingEdge(dut.i_clk)
        dut.i_commit_taken.value = 0
        for port in range(NUM_PORTS):
            if armed >> port & 1:
                dut.i_copy_done.value = 0b10 if port >= NUM_PORTS // 2 else 0b01
                dut.i_copy_port.value = port << 4 if port >= NUM_PORTS // 2 else port
                await FallingEdge(dut.i_clk)
        dut.i_copy_done.value = 0
        await FallingEdge(dut.i_clk)
        assert int(dut.o_shadow_busy.value) == 0, "shadow busy after every copy"
