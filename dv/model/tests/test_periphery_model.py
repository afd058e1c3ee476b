"""Guarantee accounting of the commit check and statistics against hand-worked cases."""

from cqmodel import Params, SlaEntry
from cqmodel import regs

from helpers import Bench, fixed_entry

STATS_TABLE = 6


def make_bench(variant=0, onus=16):
    bench = Bench(Params(variant, 2, 64, onus))
    bench.model.latency_min, bench.model.latency_max = 1, 5
    return bench


def outcome(bench, port=0):
    bench.read(regs.COMMIT_PENDING)
    bit = 1 << port
    if bench.read(regs.COMMIT_REFUSED) & bit:
        return "refused", None
    scaled = bool(bench.read(regs.COMMIT_SCALED) & bit)
    return ("scaled" if scaled else "plain"), bench.model.ports[port].pending_scale


def test_example_of_the_specification():
    bench = make_bench()
    bench.port(0, regs.GAPS01, 300 << 16 | 100)
    bench.port(0, regs.GAPS23, 50 << 16 | 200)
    bench.onu(0, 1, profile=1)
    bench.onu(0, 2, profile=1)
    bench.shadow(0, 0, fixed_entry(0x10, 0, 16000))
    bench.shadow(0, 1, fixed_entry(0x11, 1, 14000))
    bench.shadow(0, 2, fixed_entry(0x12, 2, 0, assured=6000))
    bench.shadow(0, 3, fixed_entry(0x13, 2, 0, assured=4000))
    bench.commit(1)
    # Each ONU is charged its own gap: OH = 112 + 312 + 312 = 736,
    # scale = floor(8144 x 65536 / 10000)
    assert outcome(bench) == ("scaled", 53372)
    assert bench.read(regs.IRQ_STATUS) & 1 << 4


def test_refusal_at_one_unit_over():
    bench = make_bench()
    bench.port(0, regs.GAPS01, 40)
    for onu in range(3):
        bench.shadow(0, onu, fixed_entry(0x20 + onu, onu, 12000))
    # fixed_sum + OH = 36000 + 3 x 52 = 36156
    bench.port(0, regs.GUARANTEE, 32 << 16 | 36156)
    bench.commit(1)
    assert outcome(bench) == ("plain", 65536)
    bench.port(0, regs.GUARANTEE, 32 << 16 | 36155)
    bench.commit(1)
    assert outcome(bench) == ("refused", None)
    assert bench.read(regs.IRQ_STATUS) & 1 << 3


def test_best_effort_entries_and_wrapped_onu_field():
    bench = make_bench()
    bench.shadow(0, 0, fixed_entry(0x30, 0, 0, assured=38880 - 12 - 1))
    bench.shadow(0, 1, fixed_entry(0x31, 1, 0, assured=0, maximum=500))
    # ONU field 16 in a build of 16 ONUs names ONU 0
    bench.shadow(0, 3, fixed_entry(0x33, 16, 1))
    bench.commit(1)
    # One guaranteed ONU: 1 + 12 + 38867 = 38880 fits exactly
    assert outcome(bench) == ("plain", 65536)


def test_deactivation_takes_its_onu_out():
    bench = make_bench()
    for index, alloc_id in ((0, 0x30), (1, 0x31)):
        bench.write(regs.TBL_DATA[0], alloc_id)
        assert bench.command(regs.TABLE_MAP, regs.OP_INSERT, 0, index) == 0
    bench.shadow(0, 0, fixed_entry(0x30, 0, 0, assured=38880 - 12))
    bench.shadow(0, 1, fixed_entry(0x31, 1, 0, assured=1))
    bench.commit(1)
    # Two guaranteed ONUs: OH = 24, scale = floor(38856 x 65536 / 38869)
    assert outcome(bench) == ("scaled", 38856 * 65536 // 38869)

    # Deactivation is accepted inside the commit window, and the check that follows sees it
    bench.write(regs.TBL_DATA[0], 0x31)
    assert bench.command(regs.TABLE_DEACTIVATE, regs.OP_DEACTIVATE, 0, 1) == 0
    bench.commit(1)
    assert outcome(bench) == ("plain", 65536)


def test_gpon_charges_its_ploamu():
    bench = make_bench(variant=1)
    bench.port(0, regs.GAPS23, 64 << 16)
    bench.onu(0, 0, profile=3)
    bench.shadow(0, 0, fixed_entry(0x40, 0, 0, assured=19440 - 77))
    bench.commit(1)
    # OH = 64 + 13 = 77 on a frame of 19,440 bytes
    assert outcome(bench) == ("plain", 65536)
    bench.port(0, regs.GUARANTEE, 32 << 16 | 19439)
    bench.commit(1)
    assert outcome(bench) == ("scaled", (19439 - 77) * 65536 // (19440 - 77))


def stats_entry(bench, port, index, operation=0):
    assert bench.command(STATS_TABLE, operation, port, index) == 0
    words = [bench.read(address) for address in regs.TBL_DATA]
    value = sum(word << (32 * number) for number, word in enumerate(words))
    mask = (1 << 48) - 1
    assert value & ~(mask | mask << 64 | mask << 128) == 0
    return value & mask, (value >> 64) & mask, (value >> 128) & mask


def utilization(bench, port):
    return (bench.read(0xC00 + 0x40 * port), bench.read(0xC04 + 0x40 * port))


def pump(bench, alloc_id, data, idle):
    model = bench.model
    model.descriptor(0, bench.tick(), alloc_id, data, burst_start=1)
    model.descriptor(0, bench.tick(), alloc_id, idle, idle=1, burst_end=1)


def test_statistics_of_active_and_inactive_tconts():
    bench = make_bench()
    bench.onu(0, 0)
    bench.shadow(0, 0, fixed_entry(0x50, 0, 1000))
    bench.write(regs.TBL_DATA[0], 0x50)
    assert bench.command(regs.TABLE_MAP, regs.OP_INSERT, 0, 0) == 0
    bench.write(regs.TBL_DATA[0], 0x55)
    assert bench.command(regs.TABLE_MAP, regs.OP_INSERT, 0, 5) == 0
    bench.commit(1)
    bench.port(0, regs.PORT_CTRL, 1)
    assert utilization(bench, 0) == (0, 0)

    # Frame 1 initializes the state: nothing to add yet, 1000 granted in the cycle
    bench.sync(0)
    assert stats_entry(bench, 0, 0) == (0, 0, 0)
    pump(bench, 0x50, 600, 400)
    pump(bench, 0x55, 300, 0)

    # Frame 2 adds the granted units of frame 1 and the raw sums of the closed entries
    bench.sync(0)
    assert stats_entry(bench, 0, 0) == (1000, 600, 400)
    assert stats_entry(bench, 0, 5) == (0, 300, 0)
    assert utilization(bench, 0) == (900, 400)

    # Read and clear returns the entry, then the next pass adds frame 2's grant alone
    assert stats_entry(bench, 0, 0, operation=1) == (1000, 600, 400)
    assert stats_entry(bench, 0, 0) == (0, 0, 0)
    bench.sync(0)
    assert stats_entry(bench, 0, 0) == (1000, 0, 0)
    assert utilization(bench, 0) == (0, 0)


def test_statistics_over_a_two_frame_cycle_and_wrap():
    bench = make_bench()
    model = bench.model
    bench.onu(0, 0)
    bench.shadow(0, 0, fixed_entry(0x60, 0, 700))
    bench.write(regs.TBL_DATA[0], 0x60)
    bench.command(regs.TABLE_MAP, regs.OP_INSERT, 0, 0)
    bench.commit(1)
    bench.port(0, regs.PORT_CTRL, 1)
    bench.sync(0)

    # Two-frame cycles: the pass of frame 2 opens one, frame 3 does not add
    bench.port(0, regs.PORT_CTRL, 1 | 1 << 4)
    bench.sync(0)
    assert stats_entry(bench, 0, 0) == (700, 0, 0)
    model.stats_port(model.ports[0]).counters[0]["granted"] = (1 << 48) - 100
    pump(bench, 0x60, 50, 20)
    bench.sync(0)
    assert stats_entry(bench, 0, 0) == ((1 << 48) - 100, 0, 0)

    # Frame 4 opens the next cycle: 2 x 700 granted wraps, the allocation counts raw
    bench.sync(0)
    assert stats_entry(bench, 0, 0) == (1300, 50, 20)
    assert utilization(bench, 0) == (50, 20)
