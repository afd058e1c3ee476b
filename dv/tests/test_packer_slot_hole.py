"""Burst packer: record slots of a trimmed burst with FEC and the burst placed after it."""

import cocotb

import packer_ref as ref
from test_burst_packer import WATCHDOG_MS, Bench


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def test_fec_trim_slot_hole(dut):
    """A burst placed after a trimmed burst with FEC that leaves record slots unused."""
    bench = Bench(dut, 1)
    await bench.start()
    data, parity = ref.codeword(bench.variant, 0)
    gaps = [30, 44, 1, 70]
    await bench.write_config(0, 1, 1, False)
    await bench.write_config(0, 2, 2, False)

    # The trimmed burst ends P - 1 units before the frame end, where a burst of 2 units fits
    room = 2 * (data + parity) + parity - 1
    request = ref.Request(gaps, 0, 0, bench.frame - gaps[1] - room, 1, [0] * 4, [False, True, False, False])
    tconts = [
        ref.TCont(1, 3000, 1, 11, True),
        ref.TCont(2, 1, 1, 12, False),
        ref.TCont(1, 500, 1, 13, False),
    ]
    dut._log.info("room %d after the gap, K %d, P %d", room, data, parity)
    await bench.computation(0, request, tconts, "slot after a trimmed burst")


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def test_fec_trim_then_burst(dut):
    """A burst placed in the parity's room after a trimmed burst with FEC that uses all its slots."""
    bench = Bench(dut, 2)
    await bench.start()
    data, parity = ref.codeword(bench.variant, 0)
    gaps = [30, 44, 1, 70]
    await bench.write_config(0, 1, 1, False)
    await bench.write_config(0, 2, 2, False)
    room = 2 * (data + parity) + parity - 1
    request = ref.Request(gaps, 0, 0, bench.frame - gaps[1] - room, 1, [0] * 4, [False, True, False, False])
    tconts = [ref.TCont(1, 3000, 1, 11, True), ref.TCont(2, 1, 1, 12, False)]
    result = await bench.computation(0, request, tconts, "burst after a trimmed burst")
    assert result.bursts[1].trimmed and not result.bursts[2].deferred, "case built wrong"
