#!/usr/bin/env bash
# Run mutants against their catching tests
set -u

here=$(cd "$(dirname "$0")" && pwd)
repo_root=$(cd "$here/../.." && pwd)
table=${MUTANTS_TABLE:-$here/mutants.tsv}
registry=${REGISTRY:-$repo_root/dv/tests/tests.tsv}
src_root=${SRC_ROOT:-$repo_root}
out=$(mkdir -p "${BUILD_DIR:-$repo_root/build}/mutants" && cd "${BUILD_DIR:-$repo_root/build}/mutants" && pwd)
jobs=${JOBS:-$(nproc)}
run_row=$repo_root/tools/run_cocotb.sh
report="python3 $repo_root/dv/registry_report.py"

usage() {
  echo "usage: $0 [--enabled UNITS_FILE] [ID...]" >&2
  echo "  Runs the given rows, or those of the units listed in UNITS_FILE, or every row." >&2
  exit 2
}

table_rows() {
  awk -F'\t' '!/^#/ && NF > 0' "$table"
}

row_field() {
  table_rows | awk -F'\t' -v id="$1" -v field="$2" '$1 == id { print $field }'
}

# The registry row of a test, from the rows the selection looked up once where it did
registry_row() {
  if [ -f "$out/rows.tsv" ]; then
    awk -F'\t' -v name="$1" '$1 == name { print; found = 1 } END { exit !found }' "$out/rows.tsv"
  else
    $report rows --registry "$registry" --only "$1"
  fi
}

# Repeat the equivalence proof of a row that records one
prove_one() {
  local id=$1 folder=$out/equiv/$1
  rm -rf "$folder"
  mkdir -p "$folder"
  if "$repo_root/formal/equiv/prove_mutant.sh" "$id" "$folder/proof" >"$folder/equiv.log" 2>&1; then
    echo pass >"$folder/equiv.status"
  else
    echo fail >"$folder/equiv.status"
  fi
  echo "mutant $id: equivalence proof $(cat "$folder/equiv.status")"
}

# Apply one row to a copy of rtl/ and run its test
run_one() {
  local id=$1 file line old new test_name folder target at code status
  file=$(row_field "$id" 2)
  line=$(row_field "$id" 3)
  old=$(row_field "$id" 4)
  new=$(row_field "$id" 5)
  test_name=$(row_field "$id" 6)
  folder=$out/$id
  rm -rf "$folder"
  mkdir -p "$folder"
  cp -r "$src_root/rtl" "$folder/rtl"
  target=$folder/$file
  verdict() {
    echo "$1" >"$folder/verdict"
    echo "mutant $id: $1"
  }

  case $file in
    rtl/*) ;;
    *) verdict "error: $file is outside rtl/"; return ;;
  esac
  if [ ! -f "$target" ]; then
    verdict "gone: no file $file"
    return
  fi

  # Find the line, also if it has moved
  at=$(OLD=$old awk -v line="$line" '
    { text = $0; sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text) }
    text == ENVIRON["OLD"] { found[++count] = FNR; if (FNR == line) exact = 1 }
    END { if (exact) print line; else if (count == 1) print found[1] }
  ' "$target")
  if [ -z "$at" ]; then
    verdict "gone: line $line of $file no longer reads as in the table"
    return
  fi
  [ "$at" = "$line" ] || echo "mutant $id: line moved from $line to $at"
  OLD=$old NEW=$new awk -v line="$at" '
    FNR == line { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] }
    { print }
  ' "$target" >"$target.mutant" && mv "$target.mutant" "$target"
  if cmp -s "$target" "$src_root/$file"; then
    verdict "error: the fault changes nothing"
    return
  fi

  code=$(registry_row "$test_name") || { verdict "error: no registry row $test_name"; return; }
  # The first failed test case kills the mutant, so the rest of the row is not run
  SRC_ROOT=$folder STOP_AT_FAILURE=on "$run_row" "$code" "$folder/test" >/dev/null
  $report report --registry "$registry" --only "$test_name" --out "$folder/test" >"$folder/report.txt"
  case $? in
    0) verdict "survived" ;;
    1) verdict "killed" ;;
    *)
      read -r status _ <"$folder/test/$test_name/status" 2>/dev/null || status=none
      case $status in
        build-error) verdict "build error" ;;
        timeout) verdict "timeout" ;;
        exit)
          if grep -q -x "exit 0" "$folder/test/$test_name/status"; then
            verdict "error: the test left no results"
          else
            verdict "killed"
          fi
          ;;
        *) verdict "error: the test did not run" ;;
      esac
      ;;
  esac
}

if [ "${1:-}" = "--one" ]; then
  run_one "$2"
  exit 0
fi
if [ "${1:-}" = "--prove" ]; then
  prove_one "$2"
  exit 0
fi

# Select rows
ids=()
if [ "${1:-}" = "--enabled" ]; then
  [ $# -eq 2 ] || usage
  if [ ! -f "$2" ]; then
    echo "mutants: no units file $2"
    echo "0 passed, 1 failed"
    exit 1
  fi
  units=$(awk '!/^[ \t]*(#|$)/ { print $1 }' "$2")
  if [ -z "$units" ]; then
    echo "mutants: no unit enabled in $2"
    echo "0 passed, 0 failed"
    exit 0
  fi
  for unit in $units; do
    unit_ids=$(table_rows | awk -F'\t' -v unit="$unit" 'index($1, unit "-") == 1 { print $1 }')
    if [ -z "$unit_ids" ]; then
      echo "mutants: unit $unit has no rows in $table"
      echo "0 passed, 1 failed"
      exit 1
    fi
    ids+=($unit_ids)
  done
elif [ $# -gt 0 ]; then
  case $1 in -*) usage ;; esac
  ids=("$@")
else
  mapfile -t ids < <(table_rows | cut -f1)
fi
if [ ${#ids[@]} -eq 0 ]; then
  echo "mutants: no rows in $table"
  echo "0 passed, 1 failed"
  exit 1
fi
for id in "${ids[@]}"; do
  if [ -z "$(row_field "$id" 1)" ]; then
    echo "mutants: no row $id in $table"
    echo "0 passed, 1 failed"
    exit 1
  fi
done

# Look up the simulator settings and the registry rows of the catching tests once for every run
eval "$("$run_row" --settings)"
mapfile -t tests < <(for id in "${ids[@]}"; do row_field "$id" 6; done | sort -u)
rm -f "$out/rows.tsv"
for test_name in "${tests[@]}"; do
  registry_row "$test_name"
done >"$out/rows.tsv.new" 2>/dev/null
mv "$out/rows.tsv.new" "$out/rows.tsv"

# Check that every catching test passes on the unchanged RTL, taking the simulator's results of
# this RTL from BASELINE_RESULTS where a row has them
echo "mutants: ${#ids[@]} rows, baseline of ${#tests[@]} tests first"
rm -rf "$out/baseline"
mkdir -p "$out/baseline"
broken=()
baseline_rows=()
for test_name in "${tests[@]}"; do
  if ! code=$(registry_row "$test_name"); then
    broken+=("$test_name")
  elif [ -n "${BASELINE_RESULTS:-}" ] && [ -f "$BASELINE_RESULTS/$test_name/results.xml" ]; then
    cp -r "$BASELINE_RESULTS/$test_name" "$out/baseline/$test_name"
    echo "mutants: baseline of $test_name from $BASELINE_RESULTS"
  else
    baseline_rows+=("$code")
  fi
done
if [ ${#baseline_rows[@]} -gt 0 ]; then
  printf '%s\n' "${baseline_rows[@]}" | xargs -d '\n' -P "$jobs" -I{} "$run_row" {} "$out/baseline"
fi
for test_name in "${tests[@]}"; do
  if ! $report report --registry "$registry" --only "$test_name" --out "$out/baseline" >"$out/baseline/$test_name.txt" 2>&1; then
    echo "mutants: test $test_name fails on the unchanged RTL"
    sed 's/^/    /' "$out/baseline/$test_name.txt"
    broken+=("$test_name")
  fi
done

# Run every row whose test passes, with the equivalence proofs of the rows that record one first
# beside them; a proof counts only for a mutant that survives
runnable=()
proofs=()
rm -rf "${out:?}/equiv"
for id in "${ids[@]}"; do
  rm -rf "${out:?}/$id"
  test_name=$(row_field "$id" 6)
  if printf '%s\n' "${broken[@]}" | grep -q -x -F -- "$test_name"; then
    mkdir -p "$out/$id"
    echo "error: the test $test_name fails without the fault" >"$out/$id/verdict"
  else
    runnable+=("$id")
    if [[ $(row_field "$id" 7) == equivalent* ]]; then
      proofs+=("$id")
    fi
  fi
done
if [ ${#runnable[@]} -gt 0 ]; then
  {
    for id in "${proofs[@]}"; do printf -- '--prove\n%s\n' "$id"; done
    for id in "${runnable[@]}"; do printf -- '--one\n%s\n' "$id"; done
  } | BUILD_DIR=$(dirname "$out") xargs -d '\n' -n 2 -P "$jobs" "$here/run.sh"
fi

# Tally the verdicts
passed=0
failed=0
killed=0
waived=0
proved=0
results=$out/results.tsv
: >"$results"
for id in "${ids[@]}"; do
  verdict=$(cat "$out/$id/verdict" 2>/dev/null || echo "error: no verdict")
  status=$(row_field "$id" 7)
  where="$(row_field "$id" 2):$(row_field "$id" 3) ($(row_field "$id" 6))"
  printf '%s\t%s\n' "$id" "$verdict" >>"$results"
  case $verdict in
    killed)
      killed=$((killed + 1))
      passed=$((passed + 1))
      echo "KILLED   $id $where"
      ;;
    survived)
      if [[ $status == waived* ]]; then
        waived=$((waived + 1))
        passed=$((passed + 1))
        echo "WAIVED   $id $where: $status"
      elif [[ $status == equivalent* ]]; then
        if [ "$(cat "$out/equiv/$id/equiv.status" 2>/dev/null)" = pass ]; then
          proved=$((proved + 1))
          passed=$((passed + 1))
          echo "EQUIV    $id $where: $status"
        else
          failed=$((failed + 1))
          echo "FAIL     $id $where: the equivalence proof did not pass ($out/equiv/$id/equiv.log)"
          tail -n 8 "$out/equiv/$id/equiv.log" | sed 's/^/         /'
        fi
      else
        failed=$((failed + 1))
        echo "SURVIVED $id $where"
      fi
      ;;
    *)
      failed=$((failed + 1))
      echo "FAIL     $id $where: $verdict"
      ;;
  esac
done
echo "mutants: $killed killed, $proved proved equivalent, $waived waived survivors, $failed not killed (results in $results)"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
