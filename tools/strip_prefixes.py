#!/usr/bin/env python3
"""Drop instance prefixes from the escaped names of a netlist, refusing a rename that joins names.

With --hints, a name whose bare form is taken keeps its prefix, because hints are not believed."""

import re
import sys


def strip(path, pattern, hints):
    text = open(path).read()
    names = {name.lstrip("\\") for name in re.findall(r"\\\S+|[A-Za-z_][A-Za-z0-9_$]*", text)}

    # Map each prefixed name to its bare form, unless two names would then meet
    claims = {}
    for match in pattern.finditer(text):
        claims.setdefault(match.group(1), set()).add(match.group(0))
    renames = {}
    for bare, originals in claims.items():
        if bare in names or len(originals) > 1:
            if not hints:
                sys.exit(f"{path}: stripping the prefixes of {sorted(originals)} joins them with {bare}")
            continue
        renames[originals.pop()] = "\\" + bare

    open(path, "w").write(pattern.sub(lambda match: renames.get(match.group(0), match.group(0)), text))
    print(f"{path}: {len(renames)} names renamed, {len(claims) - len(renames)} kept")


def main():
    args = sys.argv[1:]
    hints = bool(args) and args[0] == "--hints"
    if hints:
        args = args[1:]
    if len(args) < 2:
        sys.exit("usage: strip_prefixes.py [--hints] PREFIX[,PREFIX..] FILE..")
    prefixes = args[0].split(",")
    pattern = re.compile(r"\\(?:(?:" + "|".join(re.escape(p) for p in prefixes) + r")\.)+(\S+)")
    for path in args[1:]:
        strip(path, pattern, hints)


if __name__ == "__main__":
    main()
