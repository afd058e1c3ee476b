#!/usr/bin/env bash
# Run named checks in parallel and count them
set -u

if [ $# -ne 2 ]; then
  echo "usage: $0 OUT_DIR JOBS (standard input: one check a line, label and command tab separated)" >&2
  exit 2
fi
out=$1
jobs=$2
mkdir -p "$out"
mapfile -t checks
if [ ${#checks[@]} -eq 0 ]; then
  echo "run_checks: no checks given"
  echo "0 passed, 1 failed"
  exit 1
fi

# Run one check, its output to its own log
run_one() {
  local label=${1%%$'\t'*} command=${1#*$'\t'} start=$SECONDS
  rm -f "$out/$label.status"
  if (bash -c "$command") >"$out/$label.log" 2>&1; then
    echo pass >"$out/$label.status"
  else
    echo fail >"$out/$label.status"
  fi
  echo "done  $label: $(cat "$out/$label.status"), $((SECONDS - start)) s"
}
export -f run_one
export out
printf '%s\n' "${checks[@]}" | xargs -d '\n' -P "$jobs" -I{} bash -c 'run_one "$1"' run_one {}

# Count the checks in the order given
passed=0
failed=0
for check in "${checks[@]}"; do
  label=${check%%$'\t'*}
  if [ "$(cat "$out/$label.status" 2>/dev/null)" = pass ]; then
    echo "PASS   $label"
    passed=$((passed + 1))
  else
    echo "FAIL   $label ($out/$label.log)"
    sed 's/^/       /' "$out/$label.log" 2>/dev/null | tail -n 40
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
