"""Serial divider against integer division."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, with_timeout

PERIOD_NS = 10


def parameters(dut):
    num_w = int(dut.NUM_W.value)
    den_w = int(dut.DEN_W.value)
    quo_w = int(dut.QUO_W.value)
    assert len(dut.i_num) == num_w and len(dut.i_den) == den_w and len(dut.o_quotient) == quo_w
    return num_w, den_w, quo_w


def expected_quotient(num, den, quo_w):
    limit = (1 << quo_w) - 1
    if den == 0:
        return limit
    return min(num // den, limit)


async def reset(dut):
    cocotb.start_soon(Clock(dut.i_clk, PERIOD_NS, unit="ns").start())
    dut.i_rst_n.value = 0
    dut.i_start.value = 0
    dut.i_num.value = 0
    dut.i_den.value = 0
    for _ in range(4):
        await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1


def operands(rng, num_w, den_w, quo_w):
    """Random operands weighted toward the edges."""
    num_max = (1 << num_w) - 1
    den_max = (1 << den_w) - 1
    kind = rng.randrange(8)
    if kind == 0:
        return rng.choice([0, 1, num_max]), rng.choice([0, 1, den_max])
    if kind == 1:
        return rng.randrange(num_max + 1), 0
    if kind == 2:
        den = rng.randrange(1, den_max + 1)
        quotient = rng.choice([(1 << quo_w) - 1, 1 << quo_w, (1 << quo_w) - 2])
        num = quotient * den + rng.randrange(den)
        if num <= num_max:
            return num, den
    if kind == 3:
        den = rng.randrange(1, den_max + 1)
        return min(num_max, rng.randrange(den * 4)), den
    return rng.randrange(num_max + 1), rng.randrange(den_max + 1)


async def divide(dut, num, den, quo_w, finished):
    """Start one division and check busy, done and the quotient cycle by cycle."""
    dut.i_start.value = 1
    dut.i_num.value = num
    dut.i_den.value = den
    await FallingEdge(dut.i_clk)
    dut.i_start.value = 0
    dut.i_num.value = 0
    dut.i_den.value = 0
    for cycle in range(1, quo_w + 1):
        assert int(dut.o_busy.value) == 1, f"o_busy low {cycle} cycles after start"
        assert int(dut.o_done.value) == 0, f"o_done high {cycle} cycles after start"
        await FallingEdge(dut.i_clk)
    assert int(dut.o_busy.value) == 0, f"o_busy high {quo_w + 1} cycles after start"
    assert int(dut.o_done.value) == 1, f"o_done low {quo_w + 1} cycles after start"
    expected = expected_quotient(num, den, quo_w)
    value = dut.o_quotient.value
    assert value.is_resolvable, f"{num} / {den}: o_quotient {value} unknown"
    assert int(value) == expected, f"{num} / {den}: o_quotient {int(value)}, expected {expected}"
    finished.append((num, den))


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def random_divisions(dut):
    """Random operands, back to back and with gaps, checked with the exact latency."""
    num_w, den_w, quo_w = parameters(dut)
    rng = random.Random(0x5EED0301)
    divisions = 2000
    await reset(dut)
    await FallingEdge(dut.i_clk)
    finished = []
    saturated = 0

    async def body():
        nonlocal saturated
        for count in range(divisions):
            num, den = operands(rng, num_w, den_w, quo_w)
            saturated += expected_quotient(num, den, quo_w) == (1 << quo_w) - 1
            await divide(dut, num, den, quo_w, finished)
            # Start the next one in the done cycle or after a gap
            gap = rng.choice([0, 0, 0, 1, 3])
            for _ in range(gap):
                await FallingEdge(dut.i_clk)
                assert int(dut.o_done.value) == 0, "o_done longer than one cycle"
                assert int(dut.o_busy.value) == 0, "o_busy while idle"
                assert int(dut.o_quotient.value) == expected_quotient(num, den, quo_w), (
                    "o_quotient did not hold"
                )
            if count % 500 == 499:
                dut._log.info("%d divisions checked", count + 1)

    await with_timeout(body(), divisions * (quo_w + 5) * PERIOD_NS, "ns")
    assert len(finished) == divisions
    assert saturated > divisions // 20, f"only {saturated} saturated quotients"
    dut._log.info("%d divisions, %d saturated, latency %d cycles", divisions, saturated, quo_w + 1)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def edge_operands(dut):
    """Operands at the edges of every width and around the saturation point."""
    num_w, den_w, quo_w = parameters(dut)
    num_max = (1 << num_w) - 1
    den_max = (1 << den_w) - 1
    rng = random.Random(0x5EED0302)
    dens = {0, 1, 2, 3, den_max, den_max >> 1, rng.randrange(1, den_max + 1)}
    dens = sorted(den for den in dens if den <= den_max)
    cases = []
    for den in dens:
        nums = {0, 1, 2, num_max, num_max - 1, den, den - 1, den + 1}
        for multiple in ((1 << quo_w) - 1, 1 << quo_w):
            nums |= {multiple * den - 1, multiple * den, multiple * den + 1}
        cases += [(num, den) for num in sorted(nums) if 0 <= num <= num_max]
    await reset(dut)
    await FallingEdge(dut.i_clk)
    finished = []

    async def body():
        dut._log.info("running %d edge divisions", len(cases))
        for num, den in cases:
            await divide(dut, num, den, quo_w, finished)

    await with_timeout(body(), (len(cases) + 2) * (quo_w + 2) * PERIOD_NS, "ns")
    assert len(finished) == len(cases)
