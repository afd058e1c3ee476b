"""FEC length arithmetic against the profile figures, written from the interface specification."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

PERIOD_NS = 10
LATENCY = 3
VARIANT_GPON = 1
VARIANT_50G = 2


def profile_figures(variant, shift):
    """Codeword data K and parity P, in units at a rate shift."""
    if variant == VARIANT_GPON:
        return 239, 16
    if variant == VARIANT_50G:
        return 114 << shift, 21 << shift
    return 54, 8


def rate_shift_max(variant):
    return 2 if variant == VARIANT_50G else 0


def ceil_div(a, b):
    return -(-a // b)


def fec_length(x, data, parity, fec):
    """L(x) = x + ceil(x / K) x P with FEC, x without."""
    return x + ceil_div(x, data) * parity if fec else x


def parity_before(x, data, parity, fec):
    """floor(x / K) x P, the parity of the codewords completed before x."""
    return (x // data) * parity if fec else 0


def fit(room, data, parity, fec):
    """FIT(R), the largest x with L(x) <= R."""
    if not fec:
        return room
    words = room // (data + parity)
    rest = room - words * (data + parity)
    return words * data + max(rest - parity, 0)


def points(data, parity, top):
    """Every x of the first codewords, then every neighbour of a multiple of K and of K + P."""
    chosen = set(range(min(top, 3 * (data + parity) + 2) + 1))
    for step in (data, data + parity):
        for multiple in range(step, top + step, step):
            for delta in (-2, -1, 0, 1, 2):
                if 0 <= multiple + delta <= top:
                    chosen.add(multiple + delta)
    chosen.update({top, top - 1, top - data, top - data - parity})
    return sorted(value for value in chosen if 0 <= value <= top)


async def reset(dut):
    cocotb.start_soon(Clock(dut.i_clk, PERIOD_NS, unit="ns").start())
    dut.i_rst_n.value = 0
    dut.i_valid.value = 0
    dut.i_units.value = 0
    dut.i_shift.value = 0
    dut.i_fec.value = 0
    for _ in range(3):
        await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    await FallingEdge(dut.i_clk)


async def run_stream(dut, stimulus):
    """Drive one input per clock cycle and compare each result LATENCY clock cycles later."""
    width = len(dut.i_units)
    pending = []
    checked = 0
    stream = list(stimulus) + [None] * (LATENCY + 1)
    for item in stream:
        if item is None:
            dut.i_valid.value = 0
        else:
            units, shift, fec = item
            dut.i_valid.value = 1
            dut.i_units.value = units
            dut.i_shift.value = shift
            dut.i_fec.value = int(fec)
        pending.append(item)
        await FallingEdge(dut.i_clk)
        valid = int(dut.o_valid.value)
        if len(pending) >= LATENCY:
            due = pending.pop(0)
            assert valid == int(due is not None), f"o_valid {valid} for input {due}"
            if due is not None:
                units, shift, fec = due
                data, parity = profile_figures(int(dut.VARIANT.value), shift)
                want = (
                    fec_length(units, data, parity, fec),
                    parity_before(units, data, parity, fec) & ((1 << width) - 1),
                    fit(units, data, parity, fec),
                )
                got = (int(dut.o_length.value), int(dut.o_parity.value), int(dut.o_fit.value))
                assert got == want, (
                    f"x {units}, shift {shift}, FEC {int(fec)}: (L, parity, FIT) {got}, expected {want}"
                )
                checked += 1
        else:
            assert valid == 0, "o_valid before the first result"
    return checked


@cocotb.test()
async def test_every_profile(dut):
    """Every rate shift with FEC on and off, over the codeword points of the whole input range."""
    await reset(dut)
    variant = int(dut.VARIANT.value)
    top = (1 << len(dut.i_units)) - 1
    for shift in range(rate_shift_max(variant) + 1):
        data, parity = profile_figures(variant, shift)
        for fec in (True, False):
            values = points(data, parity, top)
            checked = await run_stream(dut, [(units, shift, fec) for units in values])
            dut._log.info(
                "variant %d, shift %d, FEC %d: K %d, P %d, %d values checked", variant, shift, fec, data, parity, checked
            )


@cocotb.test()
async def test_mixed_stream(dut):
    """Shift and FEC enable changing on every clock cycle, so no result leans on its neighbour."""
    await reset(dut)
    variant = int(dut.VARIANT.value)
    top = (1 << len(dut.i_units)) - 1
    stimulus = []
    shifts = rate_shift_max(variant) + 1
    for index in range(4000):
        shift = index % shifts
        fec = (index // shifts) % 2 == 0
        data, parity = profile_figures(variant, shift)
        units = (index * 7919 + (index % 5) * data) % (top + 1)
        stimulus.append((units, shift, fec))
    checked = await run_stream(dut, stimulus)
    dut._log.info("variant %d: %d mixed values checked", variant, checked)
