#!/usr/bin/env python3
"""Test registry rows and results summary."""

import argparse
import re
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

NAME_PATTERN = re.compile(r"^[A-Za-z0-9_.-]+$")
PARAMETER_PATTERN = re.compile(r"^[A-Z][A-Z0-9_]*=\S+$")
SIMULATORS = ("simulator", "verilator")

# Exit codes of the report
ALL_PASSED = 0
TEST_FAILED = 1
NOT_RUN = 2


class RegistryError(Exception):
    pass


def read_registry(path, only=None, simulator=None):
    """Return [(name, toplevel, module, parameters, timeout, simulator)]."""
    rows = []
    names = set()
    for number, line in enumerate(Path(path).read_text().splitlines(), start=1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = line.split("\t")
        where = f"{path}:{number}"
        if len(fields) == 5:
            fields.append("simulator")
        if len(fields) != 6:
            raise RegistryError(f"{where}: expected 5 or 6 tab-separated columns, found {len(fields)}")
        name, toplevel, module, parameters, timeout, runs_on = (field.strip() for field in fields)
        if runs_on not in SIMULATORS:
            raise RegistryError(f"{where}: bad simulator {runs_on!r} (want one of {', '.join(SIMULATORS)})")
        if not NAME_PATTERN.match(name):
            raise RegistryError(f"{where}: bad test name {name!r}")
        if name in names:
            raise RegistryError(f"{where}: test name {name!r} appears twice")
        if not toplevel or not module:
            raise RegistryError(f"{where}: toplevel and test module are required")
        if parameters == "-":
            parameters = ""
        for assignment in parameters.split():
            if not PARAMETER_PATTERN.match(assignment):
                raise RegistryError(f"{where}: bad parameter {assignment!r} (want NAME=VALUE)")
        if not timeout.isdigit() or int(timeout) == 0:
            raise RegistryError(f"{where}: bad timeout {timeout!r} (want whole seconds)")
        names.add(name)
        rows.append((name, toplevel, module, parameters, timeout, runs_on))
    if only:
        rows = [row for row in rows if row[0] == only]
        if not rows:
            raise RegistryError(f"{path}: no row named {only!r}")
    if simulator:
        rows = [row for row in rows if row[5] == simulator]
        if not rows:
            return rows
    if not rows:
        raise RegistryError(f"{path}: no test rows")
    return rows


def read_known_failures(path):
    """Return {(row, case)} of a known-failures file; case "-" is the row as a whole."""
    known = set()
    if not path:
        return known
    for number, line in enumerate(Path(path).read_text().splitlines(), start=1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 3 or not all(field.strip() for field in fields):
            raise RegistryError(f"{path}:{number}: expected row, case and reason, tab separated")
        known.add((fields[0].strip(), fields[1].strip()))
    return known


def read_status(folder):
    try:
        words = (folder / "status").read_text().split()
        return words[0], int(words[1])
    except (OSError, IndexError, ValueError):
        return None, None


def read_cases(results):
    """Return [(case name, outcome, message)] with outcome pass, fail or skip."""
    cases = []
    for testcase in ElementTree.parse(results).getroot().iter("testcase"):
        name = f"{testcase.get('classname')}.{testcase.get('name')}"
        failure = testcase.find("failure")
        if failure is None:
            failure = testcase.find("error")
        if failure is not None:
            message = (failure.get("message") or failure.text or "").strip().splitlines()
            cases.append((name, "fail", message[0] if message else ""))
        elif testcase.find("skipped") is not None:
            cases.append((name, "skip", ""))
        else:
            cases.append((name, "pass", ""))
    return cases


def row_problem(folder):
    """Describe why a row as a whole failed, or return None."""
    state, code = read_status(folder)
    if state is None:
        return f"no run status in {folder}"
    if state == "timeout":
        return f"timed out after {code} s"
    if state == "build-error":
        return f"sources did not build (status {code}, see {folder}/build.log)"
    if code != 0:
        return f"simulator exited with status {code} (see {folder}/sim.log)"
    return None


def report(rows, out, known):
    passed = failed = skipped = known_failed = 0
    worst = ALL_PASSED
    for name, *_ in rows:
        folder = Path(out) / name
        results = folder / "results.xml"
        cases = []
        problem = None
        if results.is_file():
            try:
                cases = read_cases(results)
            except ElementTree.ParseError as error:
                problem = f"unreadable {results}: {error}"
        else:
            problem = f"no {results}"
        status_problem = row_problem(folder)
        if status_problem:
            problem = status_problem if problem is None else f"{status_problem}; {problem}"
        if not cases and problem is None:
            problem = f"no test case ran ({results})"

        # Report each test case; a listed case that passes fails, so the list cannot go stale
        for case, outcome, message in cases:
            listed = (name, case) in known
            if outcome == "skip":
                skipped += 1
                print(f"SKIP   {name}: {case}")
            elif outcome == "pass" and listed:
                failed += 1
                worst = max(worst, TEST_FAILED)
                print(f"FAIL   {name}: {case} passes but is listed as a known failure")
            elif outcome == "pass":
                passed += 1
                print(f"PASS   {name}: {case}")
            elif listed:
                known_failed += 1
                print(f"KNOWN  {name}: {case} (known failure): {message}")
            else:
                failed += 1
                worst = max(worst, TEST_FAILED)
                print(f"FAIL   {name}: {case}: {message}")

        # Report a listed case that did not run, once the row ran to its end
        ran = {case for case, *_ in cases}
        if problem is None:
            for row, case in sorted(known):
                if row == name and case != "-" and case not in ran:
                    failed += 1
                    worst = max(worst, TEST_FAILED)
                    print(f"FAIL   {name}: {case} is listed as a known failure but did not run")

        # Report a failure of the row as a whole
        if problem is None:
            if (name, "-") in known:
                failed += 1
                worst = max(worst, TEST_FAILED)
                print(f"FAIL   {name}: the row runs to its end but is listed as a known failure")
            continue
        state, _ = read_status(folder)
        if (name, "-") in known:
            known_failed += 1
            print(f"KNOWN  {name}: {problem} (known failure)")
        else:
            failed += 1
            ran = cases and state == "exit"
            worst = max(worst, TEST_FAILED if ran else NOT_RUN)
            print(f"FAIL   {name}: {problem}")

    if known_failed:
        plural = "s" if known_failed != 1 else ""
        print(f"{known_failed} known failure{plural}, not counted below")
    if passed + failed == 0:
        print("no test case passed or failed")
        worst = max(worst, NOT_RUN)
    line = f"{passed} passed, {failed} failed"
    if skipped:
        line += f", {skipped} skipped"
    print(line)
    return worst


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("command", choices=["rows", "report"])
    parser.add_argument("--registry", required=True)
    parser.add_argument("--only", default="", help="one row by name")
    parser.add_argument("--simulator", default="", choices=("",) + SIMULATORS,
                        help="only the rows that run on this simulator")
    parser.add_argument("--tagged", action="store_true",
                        help="rows: start each row with the simulator it runs on")
    parser.add_argument("--out", help="folder that holds one folder per row")
    parser.add_argument("--known", help="known failures list")
    args = parser.parse_args()

    try:
        rows = read_registry(args.registry, args.only or None, args.simulator or None)
    except (OSError, RegistryError) as error:
        print(f"test registry: {error}", file=sys.stderr)
        if args.command == "report":
            print("0 passed, 1 failed")
        return NOT_RUN

    if args.command == "rows":
        for name, toplevel, module, parameters, timeout, runs_on in rows:
            fields = (name, toplevel, module, parameters or "-", timeout)
            print("\t".join(((runs_on,) if args.tagged else ()) + fields))
        return ALL_PASSED

    if not args.out:
        parser.error("report needs --out")
    try:
        known = read_known_failures(args.known)
    except (OSError, RegistryError) as error:
        print(f"known failures: {error}", file=sys.stderr)
        print("0 passed, 1 failed")
        return NOT_RUN
    return report(rows, args.out, known)


if __name__ == "__main__":
    sys.exit(main())
