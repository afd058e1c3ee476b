#!/usr/bin/env python3
"""Summary of one synthesis run."""

import argparse
import re
import sys
from pathlib import Path

COLUMNS = (
    "top",
    "build",
    "cells",
    "registers",
    "macros",
    "area_um2",
    "wns_estimate_ps",
    "wns_netlist_ps",
    "tns_netlist_ps",
    "near_150ps",
    "seconds",
)


def fail(message):
    print(f"synth_summary: {message}", file=sys.stderr)
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text(errors="replace")


def field(pattern, text, what):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        fail(f"no {what} in the reports")
    return match.group(1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top")
    parser.add_argument("--build")
    parser.add_argument("--seconds")
    parser.add_argument("--header", action="store_true")
    parser.add_argument("--columns", action="store_true", help="print the header line alone")
    parser.add_argument("out", type=Path, nargs="?")
    args = parser.parse_args()
    if args.columns:
        print("\t".join(COLUMNS))
        return
    if not (args.top and args.build and args.seconds and args.out):
        parser.error("--top, --build, --seconds and the output folder are needed")

    log = read(args.out / "synth.log")
    results = read(args.out / "results.txt")
    cells_report = read(args.out / "cells.txt")
    near = read(args.out / "near.txt")

    # Take the layout estimate of the result note
    note = field(r"\[FLOW-040\] (.*)$", log, "FLOW-040 result note")
    met = re.search(r"met with (-?[0-9.]+) ps to spare", note)
    missed = re.search(r"missed by (-?[0-9.]+) ps", note)
    untimed = "no timed path has logic on it" in note
    if met:
        wns_estimate = float(met.group(1))
    elif missed:
        wns_estimate = -float(missed.group(1))
    elif untimed:
        wns_estimate = None
    else:
        fail(f"unparsed slack in the result note: {note}")

    cells = int(field(r"^cells\s+(\d+)", results, "cell count"))
    registers = int(field(r"^registers\s+(\d+)", results, "register count"))
    area = float(field(r"^area\s+([0-9.]+)", results, "area"))
    wns_netlist = field(r"^worst slack\s+(\S+)", results, "worst slack")
    tns_netlist = field(r"^total negative slack\s+(\S+)", results, "total negative slack")
    near_count = 0
    for line in near.splitlines():
        if not line.strip() or line.startswith("#") or line.strip() == "no path is found":
            continue
        match = re.match(r"^Endpoint \S+, slack (-?[0-9.]+), from \S+$", line)
        if not match:
            fail(f"unparsed line in near.txt: {line}")
        if float(match.group(1)) >= 150.0:
            fail(f"endpoint at or past 150 ps in near.txt: {line}")
        near_count += 1
    macros = sum(
        int(match.group(1))
        for match in re.finditer(r"^\s+(\d+)\s+[0-9.]+\s+fakeram7_\S+", cells_report, re.MULTILINE)
    )

    row = (
        args.top,
        args.build,
        str(cells),
        str(registers),
        str(macros),
        f"{area:.1f}",
        "untimed" if wns_estimate is None else f"{wns_estimate:.0f}",
        wns_netlist,
        tns_netlist,
        str(near_count),
        args.seconds,
    )
    if args.header:
        print("\t".join(COLUMNS))
    print("\t".join(row))


if __name__ == "__main__":
    main()
