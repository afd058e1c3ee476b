#!/usr/bin/env python3
"""Alloc-ID map capacity with random distinct alloc-IDs."""

import argparse
import random
import sys
from dataclasses import dataclass
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from cqmodel.hash import bucket0, bucket1  # noqa: E402

WAYS = 4
STASH_ENTRIES = 8


@dataclass
class Capacity:
    population: int
    id_w: int
    bucket_w: int
    sets: int
    worst_stash: int
    total_stash: int
    refused: int
    sets_refused: int

    @property
    def mean_stash(self):
        return self.total_stash / self.sets


def fill(alloc_ids, id_w, bucket_w):
    """Insert the alloc-IDs; return (stash entries used, refused inserts)."""
    buckets = 1 << bucket_w
    occupancy = [[0] * buckets, [0] * buckets]
    stash = 0
    refused = 0
    for alloc_id in alloc_ids:
        first = bucket0(alloc_id, id_w, bucket_w)
        second = bucket1(alloc_id, id_w, bucket_w)
        count0 = occupancy[0][first]
        count1 = occupancy[1][second]
        if count0 < WAYS and count0 <= count1:
            occupancy[0][first] += 1
        elif count1 < WAYS:
            occupancy[1][second] += 1
        elif stash < STASH_ENTRIES:
            stash += 1
        else:
            refused += 1
    return stash, refused


def measure(population, id_w, bucket_w, sets, seed):
    """Fill the map with many random sets of distinct alloc-IDs."""
    rng = random.Random(seed)
    result = Capacity(population, id_w, bucket_w, sets, 0, 0, 0, 0)
    for _ in range(sets):
        alloc_ids = rng.sample(range(1 << id_w), population)
        stash, refused = fill(alloc_ids, id_w, bucket_w)
        result.worst_stash = max(result.worst_stash, stash)
        result.total_stash += stash
        result.refused += refused
        result.sets_refused += refused > 0
    return result


CONFIGS = (
    ("XGS-PON", 1024, 14, 8),
    ("GPON", 512, 12, 7),
)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sets", type=int, default=1000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    failed = False
    for name, population, id_w, bucket_w in CONFIGS:
        print(
            f"{name}: {args.sets} sets of {population} distinct {id_w}-bit "
            f"alloc-IDs into 2 x {1 << bucket_w} buckets x {WAYS} ways "
            f"and {STASH_ENTRIES} stash entries",
            flush=True,
        )
        result = measure(population, id_w, bucket_w, args.sets, args.seed)
        print(f"  stash entries used: worst {result.worst_stash}, mean {result.mean_stash:.4f}")
        print(f"  refused inserts: {result.refused} in {result.sets_refused} sets")
        failed |= result.refused > 0

    # Every port must reach its full population
    print("FAIL: some inserts were refused" if failed else "PASS: no insert refused")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
