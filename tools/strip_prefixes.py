#!/usr/bin/env python3
"""Drop instance prefixes from the escaped names of a netlist, refusing a rename that joins names.

With --hints, a name whose bare form is taken keeps its prefix, because hints are not believed."""

import re
import sys


def strip(path, pattern, hints):
    text = open(path).read()
    names = {name.lstrip("\\") for name in re.findall(r"\\\S+|[A-Za-z_][A-Za-z0-9_$]*", text)}
    counts = {"renamed": 0, "kept": 0}

    def rename(match):
        bare = match.group(1)
        if bare in names:
            if not hints:
                sys.exit(f"{path}: stripping the prefix of {match.group(0)} joins it with {bare}")
            counts["kept"] += 1
            return match.group(0)
        counts["renamed"] += 1
        return "\\" + bare

    open(path, "w").write(pattern.sub(rename, text))
    print(f"{path}: {counts['renamed']} names renamed, {counts['kept']} kept")


def main():
    args = sys.argv[1:]
    hints = bool(args) and args[0] == "--hints"
    if hints:
        args = args[1:]
    if len(args) < 2:
        sys.exit("usage: strip_prefixes.py [--hints] PREFIX[,PREFIX..] FILE..")
    prefixes = args[0].split(",")
    pattern = re.compile(r"\\(?:" + "|".join(re.escape(p) + r"\." for p in prefixes) + r")(\S+)")
    for path in args[1:]:
        strip(path, pattern, hints)


if __name__ == "__main__":
    main()
