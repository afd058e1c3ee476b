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

# Pair every cell of the two netlists and prove each pair
cat >"$out/prove.ys" <<YS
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
equiv_simple
equiv_induct -seq 2
tee -o $out/status.txt equiv_status -assert
YS
yosys -q "$out/prove.ys" >"$out/prove.log" 2>&1
tail -n 2 "$out/status.txt"
