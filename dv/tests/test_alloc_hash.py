"""Alloc-ID hashes against the reference model."""

import random
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import Timer, with_timeout

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from cqmodel.hash import bucket0, bucket1  # noqa: E402
from map_capacity import measure  # noqa: E402

EXHAUSTIVE_LIMIT_W = 16
SAMPLES = 20000


def parameters(dut):
    id_w = int(dut.ID_W.value)
    bucket_w = int(dut.BUCKET_W.value)
    assert len(dut.i_alloc_id) == id_w
    assert len(dut.o_bucket0) == bucket_w and len(dut.o_bucket1) == bucket_w
    return id_w, bucket_w


async def check_ids(dut, alloc_ids, id_w, bucket_w):
    checked = 0
    for alloc_id in alloc_ids:
        dut.i_alloc_id.value = alloc_id
        await Timer(1, "ns")
        for port, model in ((dut.o_bucket0, bucket0), (dut.o_bucket1, bucket1)):
            value = port.value
            expected = model(alloc_id, id_w, bucket_w)
            assert value.is_resolvable, f"alloc-ID {alloc_id:#x}: {port._name} {value} unknown"
            assert int(value) == expected, (
                f"alloc-ID {alloc_id:#x}: {port._name} {int(value)}, expected {expected}"
            )
        checked += 1
        if checked % 4096 == 0:
            dut._log.info("%d alloc-IDs checked", checked)
    return checked


@cocotb.test(timeout_time=1, timeout_unit="sec")
async def every_alloc_id(dut):
    """Both buckets of every alloc-ID, or of a random sample on wide IDs."""
    id_w, bucket_w = parameters(dut)
    if id_w <= EXHAUSTIVE_LIMIT_W:
        alloc_ids = list(range(1 << id_w))
    else:
        rng = random.Random(0x5EED0401)
        alloc_ids = [rng.getrandbits(id_w) for _ in range(SAMPLES)]
    dut._log.info("checking %d alloc-IDs of %d bits into %d-bit buckets", len(alloc_ids), id_w, bucket_w)
    checked = await with_timeout(check_ids(dut, alloc_ids, id_w, bucket_w), len(alloc_ids) + 10, "ns")
    assert checked == len(alloc_ids)


@cocotb.test(timeout_time=1, timeout_unit="sec")
async def buckets_balanced(dut):
    """Each hash gives every bucket the same share of the alloc-ID space."""
    id_w, bucket_w = parameters(dut)
    if id_w > EXHAUSTIVE_LIMIT_W:
        raise AssertionError(f"ID_W {id_w} too wide for the balance count")
    share = 1 << (id_w - bucket_w)
    for model in (bucket0, bucket1):
        counts = [0] * (1 << bucket_w)
        for alloc_id in range(1 << id_w):
            counts[model(alloc_id, id_w, bucket_w)] += 1
        assert min(counts) == share and max(counts) == share, (
            f"{model.__name__}: buckets hold {min(counts)} to {max(counts)} alloc-IDs, expected {share}"
        )
    pairs = {(bucket0(a, id_w, bucket_w), bucket1(a, id_w, bucket_w)) for a in range(1 << id_w)}
    dut._log.info("%d distinct bucket pairs over %d alloc-IDs", len(pairs), 1 << id_w)
    assert len(pairs) >= min(1 << id_w, 1 << (2 * bucket_w)) // 2
    await Timer(1, "ns")


@cocotb.test(timeout_time=1, timeout_unit="sec")
async def full_population_fits(dut):
    """Random sets of distinct alloc-IDs always reach the full population."""
    id_w, bucket_w = parameters(dut)
    population = 4 << bucket_w
    sets = 200
    dut._log.info("inserting %d sets of %d alloc-IDs", sets, population)
    result = measure(population, id_w, bucket_w, sets, seed=0x5EED0402)
    dut._log.info(
        "stash worst %d, mean %.4f, refused %d",
        result.worst_stash,
        result.mean_stash,
        result.refused,
    )
    assert result.refused == 0, f"{result.refused} inserts refused in {result.sets_refused} sets"
    await Timer(1, "ns")
