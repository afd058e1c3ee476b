"""Burst packer: record slots of a trimmed burst with FEC and the burst after it."""

import cocotb

import packer_ref as ref
from test_burst_packer import WATCHDOG_MS, Bench


def trim_request(bench, room):
    """ONU 1 on a profile with FEC, trimmed to a room of its own after the gap."""
    gaps = [30, 44, 1, 70]
    return ref.Request(gaps, 0, 0, bench.frame - gaps[1] - room, 1, [0] * 4, [False, True, False, False])


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def test_fec_trim_slot_hole(dut):
    """A trimmed burst with FEC that leaves record slots unused, and the burst after it deferred."""
    bench = Bench(dut, 1)
    await bench.start()
    data, parity = ref.codeword(bench.variant, 0)
    await bench.write_config(0, 1, 1, False)
    await bench.write_config(0, 2, 2, False)

    # Trim ONU 1 to one of its two records, ending P - 1 units before the frame end
    room = 2 * (data + parity) + parity - 1
    request = trim_request(bench, room)
    tconts = [
        ref.TCont(1, 3000, 1, 11, True),
        ref.TCont(2, 1, 1, 12, False),
        ref.TCont(1, 500, 1, 13, False),
    ]
    dut._log.info("room %d after the gap, K %d, P %d", room, data, parity)
    result = await bench.computation(0, request, tconts, "slot after a trimmed burst")
    trimmed = result.bursts[1]
    assert trimmed.trimmed and trimmed.placed < trimmed.count, "case built wrong"
    assert result.bursts[2].deferred, "the burst after the trim was placed"
    slots = sorted(record.slot for record in result.records)
    assert slots == list(range(trimmed.placed)), f"slots {slots} leave a hole"


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def test_fec_trim_then_burst(dut):
    """A burst that would fit in the room a trimmed burst with FEC leaves is deferred."""
    bench = Bench(dut, 2)
    await bench.start()
    data, parity = ref.codeword(bench.variant, 0)
    await bench.write_config(0, 1, 1, False)
    await bench.write_config(0, 2, 2, False)
    room = 2 * (data + parity) + parity - 1
    request = trim_request(bench, room)
    tconts = [ref.TCont(1, 3000, 1, 11, True), ref.TCont(2, 1, 1, 12, False)]
    result = await bench.computation(0, request, tconts, "burst after a trimmed burst")
    trimmed, after = result.bursts[1], result.bursts[2]
    assert trimmed.trimmed and bench.frame - trimmed.end >= after.length, "case built wrong"
    assert after.deferred and result.deferred_count == 1, "the burst after the trim was placed"
