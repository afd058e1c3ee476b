#!/usr/bin/env python3
"""Idle-word figures of the on-off idle test over several seeds."""

import argparse
import re
import statistics
import sys
from pathlib import Path
from xml.etree import ElementTree

FIGURE = re.compile(r"(every T-CONT|on-off T-CONTs), (all|converged) cycles: (\d+) idle of "
                    r"(\d+) granted words")
COLUMNS = (("every T-CONT", "converged"), ("every T-CONT", "all"),
           ("on-off T-CONTs", "converged"), ("on-off T-CONTs", "all"))


def seed_figures(folder):
    """Return ({column: idle share}, passed, problem) of one seed's run."""
    log = folder / "sim.log"
    results = folder / "results.xml"
    if not log.is_file() or not results.is_file():
        return {}, False, f"no {log.name} or {results.name} in {folder}"
    shares = {}
    for match in FIGURE.finditer(log.read_text(errors="replace")):
        idle, granted = int(match.group(3)), int(match.group(4))
        if granted == 0:
            return shares, False, f"no granted words for {match.group(1)}, {match.group(2)} cycles"
        shares[(match.group(1), match.group(2))] = idle / granted
    failures = [case for case in ElementTree.parse(results).getroot().iter("testcase")
                if case.find("failure") is not None or case.find("error") is not None]
    missing = [column for column in COLUMNS if column not in shares]
    if missing:
        return shares, False, f"figures missing from {log}: {missing}"
    return shares, not failures, "idle check failed" if failures else ""


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--row", default="top_idle", help="registry row run on each seed")
    parser.add_argument("out", type=Path, help="folder of the seeded runs")
    parser.add_argument("seeds", type=int, nargs="+")
    args = parser.parse_args()
    out = args.out
    seeds = args.seeds
    print("seed  " + "".join(f"{name + ', ' + kind:>28s}" for name, kind in COLUMNS))
    passed = failed = 0
    table = {column: [] for column in COLUMNS}
    for seed in seeds:
        shares, ok, problem = seed_figures(out / f"{args.row}_seed{seed}")
        cells = "".join(f"{shares[column]:28.2%}" if column in shares else f"{'-':>28s}"
                        for column in COLUMNS)
        print(f"{seed:4d}  {cells}  {'PASS' if ok else 'FAIL ' + problem}")
        for column in COLUMNS:
            if column in shares:
                table[column].append(shares[column])
        passed += ok
        failed += not ok
    for name, pick in (("worst", max), ("median", statistics.median)):
        cells = "".join(f"{pick(table[column]):28.2%}" if len(table[column]) == len(seeds)
                        else f"{'-':>28s}" for column in COLUMNS)
        print(f"{name:6s}{cells}")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
