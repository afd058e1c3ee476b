#!/usr/bin/env bash
# Planted fault run of one proof
#
# Usage: fault.sh OUT_DIR NAME
#
# Takes row NAME of faults.tsv, copies the RTL and the harnesses into
# OUT_DIR, plants the fault in the copy and runs the proof on it with the
# row's engine. Exits 0 only when the proof finds a counterexample.
set -euo pipefail

if [ $# -ne 2 ]; then
  echo "usage: $0 OUT_DIR NAME" >&2
  exit 2
fi

out=$1
name=$2
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/.." && pwd)

# Read the row
row=$(awk -F '\t' -v name="$name" '$1 == name' "$here/faults.tsv")
if [ -z "$row" ]; then
  echo "fault: no row named $name in faults.tsv" >&2
  exit 2
fi
IFS=$'\t' read -r _ sby_file task engine depth defines rtl_file pattern replacement <<<"$row"

# Copy the sources
rm -rf "$out"
mkdir -p "$out/rtl" "$out/formal"
cp "$root"/rtl/*.sv "$out/rtl/"
cp "$here"/*.sv "$here"/*.sby "$out/formal/"

# Plant the fault
echo "fault $name: in $rtl_file, '$pattern' becomes '$replacement'"
PATTERN=$pattern REPLACEMENT=$replacement python3 - "$out/rtl/$rtl_file" <<'PY'
import os
import sys

path = sys.argv[1]
text = open(path).read()
count = text.count(os.environ["PATTERN"])
if count != 1:
    sys.exit(f"fault: pattern found {count} times in {path}, expected once")
open(path, "w").write(text.replace(os.environ["PATTERN"], os.environ["REPLACEMENT"]))
PY

# Set the engine and the defines
python3 - "$out/formal/$sby_file" "$engine" "$depth" "$defines" <<'PY'
import sys

path, engine, depth, defines = sys.argv[1:5]
flags = "" if defines == "-" else "".join(" -D " + d for d in defines.split(","))
mode = "prove" if depth == "0" else "bmc"
lines = []
section = None
for line in open(path).read().splitlines():
    if line.startswith("["):
        section = line
        lines.append(line)
        if section == "[options]":
            lines.append("mode " + mode)
            if mode == "bmc":
                lines.append("depth " + depth)
            # Skip the waveform of an SMT counterexample, since only its failed assertion is
            # checked; the other engines need the waveform to report that assertion
            if engine.startswith("smtbmc"):
                lines.append("vcd off")
        if section == "[engines]":
            lines.append(engine)
        continue
    if section in ("[options]", "[engines]"):
        if line.strip().startswith("timeout") or line.strip().startswith("multiclock"):
            lines.append(line)
        continue
    if section == "[script]":
        line = line.replace("read_slang ", "read_slang" + flags + " ", 1)
    lines.append(line)
open(path, "w").write("\n".join(lines) + "\n")
PY

# Run and expect a counterexample
cd "$out/formal"
status=0
sby -f -d "$out/run" "$sby_file" "$task" >"$out/sby.log" 2>&1 || status=$?
grep -E "failed assertion|DONE" "$out/sby.log" || true
if [ "$status" -eq 2 ] && grep -q "failed assertion" "$out/sby.log"; then
  echo "fault $name: counterexample found, as expected"
  exit 0
fi
echo "fault $name: no counterexample (status $status), the proof missed the fault"
exit 1
