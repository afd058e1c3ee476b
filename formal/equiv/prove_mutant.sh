#!/usr/bin/env bash
# Prove a surviving mutant equal to the design with Yosys equivalence passes
set -eu

here=$(cd "$(dirname "$0")" && pwd)
repo_root=$(cd "$here/../.." && pwd)
table=$repo_root/dv/mutants/mutants.tsv

if [ $# -ne 2 ]; then
  echo "usage: $0 MUTANT_ID OUT_DIR" >&2
  exit 2
fi
id=$1
out=$2

# Read the row
IFS=$'\t' read -r _ file line old new _ < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
module=$(basename "$file" .sv)
[ -n "$module" ] || { echo "prove_mutant: no row $id" >&2; exit 2; }

# Apply the fault to a copy
rm -rf "$out"
mkdir -p "$out/gate"
cp "$repo_root/rtl/cq_pkg.sv" "$out/gate/"
OLD=$old NEW=$new awk -v line="$line" '
  FNR == line {
    text = $0; sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text)
    if (text != ENVIRON["OLD"]) { print "prove_mutant: line differs" > "/dev/stderr"; exit 1 }
    match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"]
  }
  { print }' "$repo_root/$file" >"$out/gate/$module.sv"

# Pair every cell of the two netlists
cat >"$out/pair.ys" <<YS
plugin -i slang
read_slang -D SYNTHESIS --top $module $repo_root/rtl/cq_pkg.sv $repo_root/$file
prep -flatten -top $module
memory_map
rename $module gold
design -stash gold
read_slang -D SYNTHESIS --top $module $out/gate/cq_pkg.sv $out/gate/$module.sv
prep -flatten -top $module
memory_map
rename $module gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
YS

# Prove the pairs in JOBS shares, each pair assuming the others, then fold in induction
jobs=${JOBS:-1}
{ cat "$out/pair.ys"; echo "select -write $out/cells.txt t:\$equiv"; } >"$out/list.ys"
yosys -q "$out/list.ys" >"$out/list.log" 2>&1
total=$(wc -l <"$out/cells.txt")
for ((share = 0; share < jobs; share++)); do
  awk -v jobs="$jobs" -v share="$share" '(NR - 1) % jobs == share' "$out/cells.txt" >"$out/cells$share.txt"
  { cat "$out/pair.ys"
    echo "select -read $out/cells$share.txt"
    echo "equiv_simple %"
    [ "$jobs" -eq 1 ] && echo "equiv_induct -seq 2 %"
    echo "tee -o $out/status$share.txt equiv_status %"; } >"$out/prove$share.ys"
  yosys -q "$out/prove$share.ys" >"$out/prove$share.log" 2>&1 &
done
wait
proven=$(cat "$out"/status*.txt 2>/dev/null |
  awk '/are proven and 0 are unproven/ { sum += $4 } END { print sum + 0 }')
echo "$proven of $total paired cells proven"
if [ "$total" -gt 0 ] && [ "$proven" -eq "$total" ]; then
  echo "Equivalence successfully proven!"
else
  exit 1
fi
