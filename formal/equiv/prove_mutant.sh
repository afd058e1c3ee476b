#!/usr/bin/env bash
# Prove a surviving mutant equal to the design
set -u

here=$(cd "$(dirname "$0")" && pwd)
repo_root=$(cd "$here/../.." && pwd)
src_root=${SRC_ROOT:-$repo_root}
table=${MUTANTS_TABLE:-$repo_root/dv/mutants/mutants.tsv}
registry=${REGISTRY:-$repo_root/dv/tests/tests.tsv}
file_lists="$src_root/rtl/cq_dba.f $src_root/rtl/macros.f"
limit=${PROOF_TIME_LIMIT:-600}

if [ $# -ne 2 ]; then
  echo "usage: $0 MUTANT_ID OUT_DIR" >&2
  exit 2
fi
id=$1
out=$2

fail() {
  echo "prove_mutant $id: $1"
  echo "0 passed, 1 failed"
  exit 1
}

# Read the row
IFS=$'\t' read -r _ file line old new test_name _ < <(awk -F'\t' -v id="$id" '!/^#/ && $1 == id' "$table")
[ -n "${file:-}" ] || fail "no row $id in $table"
module=$(basename "$file" .sv)

# Parameter sets: every registry row that runs the row's test module on the same unit, or for a
# part of a unit, on the unit that the row's test runs, the miter then being of that unit
test_module=$(awk -F'\t' -v name="$test_name" '!/^#/ && $1 == name { print $3 }' "$registry")
[ -n "$test_module" ] || fail "no registry row $test_name"
top=$module
if ! awk -F'\t' -v top="$top" '!/^#/ && $2 == top { found = 1 } END { exit !found }' "$registry"; then
  top=$(awk -F'\t' -v name="$test_name" '!/^#/ && $1 == name { print $2 }' "$registry")
fi
mapfile -t builds < <(awk -F'\t' -v top="$top" -v mod="$test_module" \
  '!/^#/ && $2 == top && $3 == mod { print $1 "\t" $4 }' "$registry")
[ ${#builds[@]} -gt 0 ] || fail "no registry row runs $test_module on $top"

# Write a copy of the file with line `line` changed from `old` to `text`
# The line may have moved: take the one place the old text stands, nearest the row's number.
rm -rf "$out"
mkdir -p "$out"
out=$(cd "$out" && pwd)
found=$(awk -v old="$old" '{ text = $0; sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text)
  if (text == old) print FNR }' "$src_root/$file")
[ -n "$found" ] || fail "the text of $file:$line is gone: $old"
at=$(for number in $found; do echo "$(((number - line) * (number - line))) $number"; done |
  sort -n | head -n 1 | cut -d ' ' -f 2)
[ "$at" = "$line" ] || echo "prove_mutant $id: the line has moved from $line to $at"

apply() {
  mkdir -p "$out/$1"
  TEXT=$2 awk -v line="${3:-$at}" 'FNR == line { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["TEXT"] }
    { print }' "$src_root/$file" >"$out/$1/$module.sv"
}

negate() {
  printf '%s\n' "$1" | sed -E 's/(^|[^a-z_])if \((.*)\) begin$/\1if (!(\2)) begin/
    s/^([a-z_]+ <= )([^;]* (<|<=|>|>=|==|!=) [^;]*);$/\1!(\2);/'
}

# The mutant, and a control fault that negates the line's condition and must be told apart
apply gate "$new"
control=$(negate "$old")
control_at=$at
if [ "$control" = "$old" ]; then
  # Take the nearest line below that carries a condition, within the same block of code
  control_at=$(awk -v from="$at" 'FNR > from && /^[ \t]*$/ { exit }
    FNR > from && /(^|[^a-z_])if \(.*\) begin[ \t]*$/ { print FNR; exit }' "$src_root/$file")
  [ -n "$control_at" ] || fail "no condition on the line or below it in its block to negate for the control"
  control=$(negate "$(sed -n "${control_at}p" "$src_root/$file" | sed -E 's/^[ \t]+//; s/[ \t]+$//')")
  echo "prove_mutant $id: the control negates the condition at $file:$control_at"
fi
apply control "$control" "$control_at"

# A row with a sequential proof of its own, ID.sby in this folder, runs that on the unit and each
# copy renamed, in place of the miter below; its task NAME proves the registry row NAME, and
# NAME_control must find the control's counterexample
sequential=""
if [ -f "$here/$id.sby" ]; then
  sequential=$here/$id.sby
  for copy in gate control; do
    mkdir -p "$out/$copy/sby"
    cp "$src_root"/rtl/*.sv "$here"/*.sv "$sequential" "$out/$copy/sby/"
    sed -E "s/^module $module([ #(]|\$)/module ${module}_mutant\1/" "$out/$copy/$module.sv" \
      >"$out/$copy/sby/${module}_mutant.sv"
    grep -q "^module ${module}_mutant" "$out/$copy/sby/${module}_mutant.sv" ||
      fail "no module $module to rename in $file"
  done
fi

# Sources with the unit's file replaced by a copy
sources() {
  # shellcheck disable=SC2086
  cat $file_lists | sed '/^[ \t]*$/d; /^#/d' | while read -r source; do
    if [ "$source" = "$file" ]; then echo "$1"; else echo "$src_root/$source"; fi
  done | tr '\n' ' '
}

# RAM macros stay out of the miter: their outputs become inputs shared by both sides and their
# inputs outputs that must agree, since their arrays as flip-flops make the larger builds too big
macro_options=""
macro_cells=""
for macro in $(sed '/^[ \t]*$/d; /^#/d' "$src_root/rtl/macros.f"); do
  name=$(basename "$macro" .sv)
  macro_options+=" --blackboxed-module $name"
  macro_cells+=" t:$name"
done

# Read one side, every flip-flop turned into a state input and a next-state output
read_side() {
  local name=$1 path=$2 params=$3
  cat <<YS
read_slang -D SYNTHESIS --no-implicit-memories --top $top $params $macro_options $(sources "$path")
hierarchy -top $top
proc
flatten
opt_clean
select -assert-none t:\$mem* t:\$mem_v2 t:*latch* t:\$adff* t:\$aldff* t:\$dffsr*
splitnets -driver
expose -dff -evert-dff
select -set macros $macro_cells
expose -cut @macros %co1 @macros %d
expose @macros %ci1 @macros %d
delete @macros
opt_clean
select -assert-none t:*dff*
rename $top $name
design -stash $name
YS
}

# Miter of the design and one copy: outputs and next state equal for every input and state
miter_script() {
  local copy=$1 params=$2
  echo "plugin -i slang"
  read_side gold "$src_root/$file" "$params"
  read_side "$copy" "$out/$copy/$module.sv" "$params"
  cat <<YS
design -copy-from gold -as gold gold
design -copy-from $copy -as $copy $copy
miter -equiv -flatten -make_assert gold $copy miter
hierarchy -top miter
opt -fast
techmap
opt -fast
abc -g AND
opt_clean
stat
sat -verify -prove-asserts -show-inputs
YS
}

# Prove each build, and tell the control apart on the first
passed=0
failed=0
start=$SECONDS
copies="gate control"
for build in "${builds[@]}"; do
  name=${build%%$'\t'*}
  params=${build#*$'\t'}
  gparams=""
  if [ "$params" != "-" ]; then
    for assignment in $params; do
      gparams+=" -G $assignment"
    done
  fi
  for copy in $copies; do
    label=$copy.$name
    where=$at
    [ $copy = control ] && where=$control_at
    echo "prove_mutant $id: $label ($top ${params#-}) at $file:$where"
    if [ -n "$sequential" ]; then
      task=$name
      [ $copy = control ] && task=${name}_control
      (cd "$out/$copy/sby" && timeout --kill-after=10 "$limit" sby -f -d "$out/$label" "$id.sby" "$task") \
        >"$out/$label.log" 2>&1
      rc=$?
      pass='DONE (PASS, rc=0)'
      model='DONE (FAIL, rc=2)'
    else
      miter_script "$copy" "$gparams" >"$out/$label.ys"
      timeout --kill-after=10 "$limit" yosys -q -l "$out/$label.log" "$out/$label.ys" >/dev/null 2>&1
      rc=$?
      pass='SAT proof finished - no model found: SUCCESS'
      model='SAT proof finished - model found: FAIL'
    fi
    if [ $rc -eq 124 ] || [ $rc -eq 137 ]; then
      result="timed out after $limit s"
    elif [ $rc -eq 0 ] && grep -q -F "$pass" "$out/$label.log"; then
      result=equal
    elif grep -q -F "$model" "$out/$label.log"; then
      result=different
    else
      result="no verdict (exit $rc, see $out/$label.log)"
    fi
    want=equal
    [ $copy = control ] && want=different
    if [ "$result" = "$want" ]; then
      echo "PASS   $label: $result"
      passed=$((passed + 1))
    else
      echo "FAIL   $label: $result, expected $want"
      failed=$((failed + 1))
    fi
  done
  copies=gate
done
echo "prove_mutant $id: $((SECONDS - start)) s"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ] && echo "Equivalence successfully proven!"
[ $failed -eq 0 ]
