#!/usr/bin/env python3
"""Line, branch and cover point report of merged Verilator coverage data."""

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

RTL_FILE = re.compile(r"(^|/)rtl/[^/]+\.sv$")
COVER_LABEL = re.compile(r"^\s*(\w+)\s*:\s*cover\s+property\b", re.MULTILINE)
PRAGMA_OFF = re.compile(r"/\*\s*verilator\s+coverage_off\s*\*/|//\s*verilator\s+coverage_off\b")
SUMMARY = re.compile(r"^\s*(line|branch)\s*:\s*([0-9.]+)%\s*\(\s*(\d+)\s*/\s*(\d+)\s*\)")
COUNTS = re.compile(r"^(\d+) passed, (\d+) failed")
KINDS = ("pragma", "pattern", "region")


class ReportError(Exception):
    pass


def read_points(path):
    """Return [(fields, count, raw line)] of a coverage data file."""
    points = []
    for number, line in enumerate(Path(path).read_text(errors="replace").splitlines(), start=1):
        if not line.startswith("C "):
            continue
        match = re.match(r"^C '(.*)' (\d+)$", line)
        if not match:
            raise ReportError(f"{path}:{number}: unparsed coverage record")
        fields = {}
        for part in match.group(1).split("\x01")[1:]:
            name, _, value = part.partition("\x02")
            fields[name] = value
        points.append((fields, int(match.group(2)), line))
    if not points:
        raise ReportError(f"{path}: no coverage points")
    return points


def read_exclusions(path):
    rows = []
    for number, line in enumerate(Path(path).read_text().splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 4 or not all(field.strip() for field in fields):
            raise ReportError(f"{path}:{number}: want file, kind, match and reason, tab separated")
        file_name, kind, pattern, reason = (field.strip() for field in fields)
        if kind not in KINDS:
            raise ReportError(f"{path}:{number}: kind {kind!r} is not one of {', '.join(KINDS)}")
        try:
            regex = re.compile(pattern)
        except re.error as error:
            raise ReportError(f"{path}:{number}: bad pattern {pattern!r}: {error}") from None
        rows.append({"where": f"{path}:{number}", "file": file_name, "kind": kind,
                     "regex": regex, "pattern": pattern, "reason": reason, "used": 0})
    return rows


def point_lines(fields):
    """Source lines of a point: its S ranges, else its line."""
    lines = set()
    for part in fields.get("S", "").split(","):
        if "-" in part:
            first, last = part.split("-", 1)
            if first.isdigit() and last.isdigit():
                lines.update(range(int(first), int(last) + 1))
        elif part.isdigit():
            lines.add(int(part))
    if not lines and fields.get("l", "").isdigit():
        lines.add(int(fields["l"]))
    return lines


def region_lines(text, regex):
    """Lines from each line that matches regex and opens a `if block to its own `endif."""
    lines = set()
    for index, line in enumerate(text):
        if not regex.search(line) or not re.match(r"\s*`if", line):
            continue
        depth = 0
        for number in range(index, len(text)):
            if re.match(r"\s*`if", text[number]):
                depth += 1
            elif re.match(r"\s*`endif", text[number]):
                depth -= 1
            lines.add(number + 1)
            if depth == 0:
                break
    return lines


def check_pragmas(src_root, rtl_files, exclusions, problems):
    """Every coverage_off region in the RTL must be listed, and every listed one must exist."""
    for path in rtl_files:
        relative = path.relative_to(src_root).as_posix()
        lines = path.read_text().splitlines()
        for index, text in enumerate(lines):
            if not PRAGMA_OFF.search(text):
                continue
            following = next((line for line in lines[index + 1:]
                              if line.strip() and not line.strip().startswith("//")), "")
            rows = [row for row in exclusions if row["kind"] == "pragma" and
                    row["file"] == relative and row["regex"].search(following)]
            if not rows:
                problems.append(f"{relative}:{index + 1}: coverage_off region not listed "
                                f"in the exclusions (starts with {following.strip()!r})")
            for row in rows:
                row["used"] += 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True, help="merged coverage data")
    parser.add_argument("--src-root", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-sources", nargs="*", default=[])
    parser.add_argument("--readme", required=True, help="README with the known-issues list")
    parser.add_argument("--tests", required=True, help="output of the registry report")
    parser.add_argument("--out", required=True, help="folder for the filtered data and lists")
    parser.add_argument("--min-line", type=float, default=90.0)
    parser.add_argument("--min-branch", type=float, default=90.0)
    args = parser.parse_args()

    src_root = Path(args.src_root).resolve()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    passed = failed = 0
    problems = []

    # Take the test counts of the registry report
    test_counts = None
    try:
        for line in Path(args.tests).read_text().splitlines():
            match = COUNTS.match(line)
            if match:
                test_counts = (int(match.group(1)), int(match.group(2)))
    except OSError as error:
        problems.append(f"registry report: {error}")
    if test_counts is None:
        problems.append(f"registry report: no 'N passed, N failed' line in {args.tests}")
        test_counts = (0, 1)
    passed += test_counts[0]
    failed += test_counts[1]

    try:
        points = read_points(args.data)
        exclusions = read_exclusions(args.exclusions)
    except (OSError, ReportError) as error:
        print(f"FAIL   coverage data: {error}")
        print(f"{passed} passed, {failed + 1} failed")
        return 1

    # Check the in-source exclusions against the list
    rtl_files = sorted((src_root / "rtl").glob("*.sv"))
    check_pragmas(src_root, rtl_files, exclusions, problems)

    # Keep the line and branch points of rtl/*.sv, less the listed patterns
    sources = {}
    kept = []
    excluded = []
    for fields, count, raw in points:
        if fields.get("t") not in ("line", "branch") or not RTL_FILE.search(fields.get("f", "")):
            continue
        file_name = fields["f"]
        relative = re.sub(r"^.*?(rtl/[^/]+\.sv)$", r"\1", file_name)
        if relative not in sources:
            path = src_root / relative
            sources[relative] = path.read_text().splitlines() if path.is_file() else None
        text = sources[relative]
        rows = []
        if text is not None:
            for row in exclusions:
                if row["file"] != relative:
                    continue
                if row["kind"] == "pattern" and any(
                        0 < line <= len(text) and row["regex"].search(text[line - 1])
                        for line in point_lines(fields)):
                    rows.append(row)
                elif row["kind"] == "region":
                    if "lines" not in row:
                        row["lines"] = region_lines(text, row["regex"])
                    if int(fields.get("l", 0)) in row["lines"]:
                        rows.append(row)
        for row in rows:
            row["used"] += 1
        (excluded if rows else kept).append((relative, fields, count, raw))
    # A row that matches nothing in its source file is stale
    for row in exclusions:
        path = src_root / row["file"]
        text = path.read_text().splitlines() if path.is_file() else []
        if row["kind"] == "region":
            found = bool(region_lines(text, row["regex"]))
        elif row["kind"] == "pattern":
            found = any(row["regex"].search(line) for line in text)
        else:
            found = row["used"] > 0
        if not found:
            problems.append(f"{row['where']}: exclusion matches nothing in {row['file']} "
                            f"({row['pattern']!r}); remove or update it")
    if not kept:
        problems.append("no line or branch point of rtl/*.sv in the data")

    # Let the coverage tool count the kept points
    filtered = out / "rtl.dat"
    filtered.write_text("# SystemC::Coverage-3\n" + "".join(raw + "\n" for *_, raw in kept))
    run = subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"),
                          str(filtered.resolve())],
                         cwd=src_root, capture_output=True, text=True, check=False)
    (out / "summary.txt").write_text(run.stdout + run.stderr)
    figures = {}
    for line in run.stdout.splitlines():
        match = SUMMARY.match(line)
        if match:
            figures[match.group(1)] = (int(match.group(3)), int(match.group(4)))

    # Count the same points here as a cross-check of the parsed summary
    own = {"line": [0, 0], "branch": [0, 0]}
    per_file = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    unreached = []
    for relative, fields, count, _ in kept:
        kind = fields["t"]
        own[kind][1] += 1
        per_file[relative][kind][1] += 1
        if count > 0:
            own[kind][0] += 1
            per_file[relative][kind][0] += 1
        else:
            unreached.append(f"{relative}:{fields.get('l')}\t{kind}\t{fields.get('o')}\t"
                             f"{fields.get('h')}")
    (out / "unreached.txt").write_text("\n".join(sorted(unreached)) + "\n")

    print("Per file (points hit/total over every instance)")
    for relative in sorted(per_file):
        entry = per_file[relative]
        print(f"  {relative:28s} lines {entry['line'][0]:6d}/{entry['line'][1]:<6d} "
              f"branches {entry['branch'][0]:6d}/{entry['branch'][1]:<6d}")
    print(f"Excluded points: {len(excluded)}, by the rows of {args.exclusions}:")
    for row in exclusions:
        print(f"  {row['file']} {row['kind']} {row['pattern']!r}: {row['used']} "
              f"{'region' if row['kind'] == 'pragma' else 'point'}(s), {row['reason']}")

    for kind, minimum in (("line", args.min_line), ("branch", args.min_branch)):
        if kind not in figures:
            print(f"FAIL   {kind} coverage: no '{kind}' figure in the output of verilator_coverage "
                  f"({out / 'summary.txt'})")
            failed += 1
            continue
        hit, total = figures[kind]
        if (hit, total) != tuple(own[kind]):
            print(f"FAIL   {kind} coverage: verilator_coverage gives {hit}/{total}, "
                  f"the points give {own[kind][0]}/{own[kind][1]}")
            failed += 1
            continue
        percent = 100.0 * hit / total if total else 0.0
        verdict = "PASS" if total and percent >= minimum else "FAIL"
        print(f"{verdict}   {kind} coverage of rtl/*.sv: {percent:.1f}% ({hit}/{total}), "
              f"target {minimum:g}%")
        if verdict == "PASS":
            passed += 1
        else:
            failed += 1

    # Report each cover point of the bind files
    labels = []
    for source in args.cover_sources:
        labels.extend(COVER_LABEL.findall(Path(source).read_text()))
    if args.cover_sources and not labels:
        problems.append(f"no labelled cover property in {' '.join(args.cover_sources)}")
    hits = defaultdict(int)
    seen = set()
    for fields, count, _ in points:
        if fields.get("t") == "user":
            hits[fields.get("o")] += count
            seen.add(fields.get("o"))
    readme = Path(args.readme).read_text() if Path(args.readme).is_file() else ""
    known_section = readme.split("## Known issues", 1)[1] if "## Known issues" in readme else ""
    for label in labels:
        if hits[label] > 0:
            print(f"PASS   cover {label}: hit {hits[label]} times")
            passed += 1
        elif label not in seen:
            print(f"FAIL   cover {label}: not in the coverage data (not built)")
            failed += 1
        elif f"`{label}`" in known_section:
            print(f"KNOWN  cover {label}: not hit, listed in the README known issues")
        else:
            print(f"FAIL   cover {label}: not hit")
            failed += 1

    for problem in problems:
        print(f"FAIL   {problem}")
        failed += 1
    print(f"coverage: data in {out} (summary.txt, unreached.txt, annotated/)")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
