"""Low-power decisions of the estimate pass against the rules of ONU doze and cyclic sleep.

The reference follows the interface specification: the low-power hold of Estimator, wake rules
1 to 3 of Wake, the service of Low-power service and Forecasts in low power, and the update of
the five low-power flags of Estimator.
"""

import random
from collections import Counter

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

CLOCK_NS = 10
OBS_MAX = (1 << 20) - 1
UNIT_MAX = (1 << 16) - 1
OCCUPANCY_MAX = (1 << 24) - 1
SEEDS = (5, 23, 97)
ROUNDS = 4000

READ_IN = ("known", "lp_last", "lp_prior", "lp_cycle", "awake_cycle", "lp_edge", "dbru_seq",
           "obs_invalid", "obs_data")
FC_IN = ("known", "evidence", "lowpower", "doze", "probe_frame", "probe", "hit", "units")
WRITE_IN = ("lowpower", "lp_last", "lp_cycle", "awake_cycle", "lp_edge")
FLAGS = ("lp_last", "lp_prior", "lp_cycle", "awake_cycle", "lp_edge")


def reference(x):
    """Outputs of the three stages for one set of inputs."""
    threshold = x["threshold"]
    opens = x["opens"]
    out = {}

    # Read stage: the hold and the evidence of rules 1 and 2
    r = x["read"]
    out["read_hold"] = r["lp_cycle"] or r["lp_edge"]
    observed = opens and not r["obs_invalid"] and r["obs_data"] > threshold \
        and r["lp_edge"] and not r["awake_cycle"]
    reported = x["report_seq"] != r["dbru_seq"] and x["report_occupancy"] > 0 \
        and r["lp_last"] and r["lp_prior"]
    out["read_evidence"] = r["known"] and (observed or reported)

    # Forecast stage: service, probe and rule 3
    f = x["fc"]
    served = f["lowpower"] and not (f["doze"] and f["hit"])
    out["fc_lowpower"] = served
    out["fc_probe"] = served and f["probe"] and f["probe_frame"]
    out["fc_forecast"] = f["hit"] and not served
    out["fc_wake"] = f["known"] and f["lowpower"] and (
        f["evidence"] or (f["doze"] and f["hit"] and f["units"] > threshold))

    # Write stage: the boundary, then this computation
    w = x["write"]
    edge, cycle, awake = w["lp_edge"], w["lp_cycle"], w["awake_cycle"]
    if opens:
        edge, cycle, awake = w["lp_last"], False, False
    out["write_lp_edge"] = edge
    out["write_lp_prior"] = w["lp_last"]
    out["write_lp_last"] = w["lowpower"]
    out["write_lp_cycle"] = cycle or w["lowpower"]
    out["write_awake_cycle"] = awake or not w["lowpower"]
    return {name: int(bool(value)) for name, value in out.items()}


def near(rng, threshold, top):
    return rng.choice((0, threshold, min(threshold + 1, top), max(threshold - 1, 0),
                       rng.randint(0, top)))


def random_inputs(rng):
    threshold = rng.choice((0, 1, rng.randint(0, 400), rng.randint(0, UNIT_MAX), UNIT_MAX))
    bit = lambda: rng.random() < 0.5
    seq = rng.randint(0, 15)
    read = {name: bit() for name in READ_IN}
    read["dbru_seq"] = seq if rng.random() < 0.5 else rng.randint(0, 15)
    read["obs_data"] = near(rng, threshold, OBS_MAX)
    fc = {name: bit() for name in FC_IN}
    fc["units"] = near(rng, threshold, UNIT_MAX)
    return dict(threshold=threshold, opens=bit(), read=read, fc=fc,
                write={name: bit() for name in WRITE_IN}, report_seq=seq,
                report_occupancy=rng.choice((0, 1, rng.randint(0, OCCUPANCY_MAX))))


def drive(dut, x):
    dut.i_opens_cycle.value = int(x["opens"])
    dut.i_wake_threshold.value = x["threshold"]
    for name in READ_IN:
        getattr(dut, f"i_read_{name}").value = int(x["read"][name])
    dut.i_read_report.value = (x["report_seq"] << 24) | x["report_occupancy"]
    for name in FC_IN:
        getattr(dut, f"i_fc_{name}").value = int(x["fc"][name])
    for name in WRITE_IN:
        getattr(dut, f"i_write_{name}").value = int(x["write"][name])


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_rules(dut):
    """Random inputs, biased to the threshold, against the reference."""
    cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start())
    dut.i_rst_n.value = 0
    dut.i_fc_valid.value = 1
    dut.i_write_valid.value = 1
    drive(dut, random_inputs(random.Random(0)))
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    counts = Counter()
    for seed in SEEDS:
        rng = random.Random(seed)
        for _ in range(ROUNDS):
            x = random_inputs(rng)
            drive(dut, x)
            await Timer(1, unit="ns")
            want = reference(x)
            for name, value in want.items():
                got = int(getattr(dut, f"o_{name}").value)
                assert got == value, f"o_{name} {got}, expected {value} for {x}"
                counts[f"{name}={value}"] += 1
            await FallingEdge(dut.i_clk)
    dut._log.info("checked %d input sets: %s", len(SEEDS) * ROUNDS, dict(counts))
    for name in ("read_hold", "read_evidence", "fc_lowpower", "fc_probe", "fc_forecast",
                 "fc_wake") + tuple(f"write_{flag}" for flag in FLAGS):
        assert counts[f"{name}=0"] and counts[f"{name}=1"], f"o_{name} never changes"


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_threshold_edges(dut):
    """Data and forecast units at the threshold do not wake, one unit above does."""
    cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start())
    dut.i_rst_n.value = 1
    dut.i_fc_valid.value = 1
    dut.i_write_valid.value = 1
    rng = random.Random(7)
    for threshold in (0, 1, 300, UNIT_MAX - 1):
        for above in (False, True):
            x = random_inputs(rng)
            x.update(threshold=threshold, opens=True, report_seq=0, report_occupancy=0)
            x["read"].update(known=True, obs_invalid=False, lp_edge=True, awake_cycle=False,
                             dbru_seq=0, obs_data=threshold + int(above))
            x["fc"].update(known=True, evidence=False, lowpower=True, doze=True, hit=True,
                           units=threshold + int(above))
            drive(dut, x)
            await Timer(1, unit="ns")
            assert int(dut.o_read_evidence.value) == int(above)
            assert int(dut.o_fc_wake.value) == int(above)
            # A dozing forecast frame is served as awake, a sleeping one in low power
            assert int(dut.o_fc_lowpower.value) == 0 and int(dut.o_fc_forecast.value) == 1
            dut.i_fc_doze.value = 0
            await Timer(1, unit="ns")
            assert int(dut.o_fc_lowpower.value) == 1 and int(dut.o_fc_forecast.value) == 0
            assert int(dut.o_fc_wake.value) == 0
            await FallingEdge(dut.i_clk)
