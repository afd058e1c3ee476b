#!/usr/bin/env bash
# Synthesis of one build or unit
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
SRC_ROOT=$(cd "${SRC_ROOT:-$here/..}" && pwd)
BUILD=${BUILD:-small}
TOP=${TOP:-cq_dba_top}
RTL_F=${RTL_F:-rtl/cq_dba.f}
PARAMS=${PARAMS:-}
THREADS=${THREADS:-$(nproc)}
MEMORY_MAX_BITS=${MEMORY_MAX_BITS:-4096}
: "${OUT:?OUT must name an output folder}"
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow folder}"
export FLOW_HOME

# Take the build's parameters
case "$BUILD" in
  xgs) build_params="" ;;
  gpon) build_params="VARIANT=1" ;;
  hs) build_params="VARIANT=2" ;;
  small) build_params="NUM_PORTS=2 TCONTS_PER_PORT=128 ONUS_PER_PORT=32 FORECAST_CHANNELS=8" ;;
  *)
    echo "synth: unknown BUILD '$BUILD' (xgs, gpon, hs or small)" >&2
    exit 2
    ;;
esac

mkdir -p "$OUT"
OUT=$(cd "$OUT" && pwd)
rm -rf "$OUT/stages" "$OUT/net.v" "$OUT/summary.tsv"

# List the sources of the file list
mapfile -t listed < <(sed -e 's://.*$::' -e 's:#.*$::' "$SRC_ROOT/$RTL_F" | tr -s ' \t' '\n' | grep -v '^$')
rtl_dir=$(dirname "$SRC_ROOT/$RTL_F")

# Take a unit's own sources: the package, its file and those of the units below it
unit_sources() {
  local -A seen=()
  local queue=("$1") module file child
  local files=("$rtl_dir/cq_pkg.sv")
  while [ ${#queue[@]} -gt 0 ]; do
    module=${queue[0]}
    queue=("${queue[@]:1}")
    [ -n "${seen[$module]:-}" ] && continue
    seen[$module]=1
    file="$rtl_dir/$module.sv"
    if [ ! -f "$file" ]; then
      echo "synth: no source $file for module $module" >&2
      return 1
    fi
    [ "$module" != cq_pkg ] && files+=("$file")
    for child in $(grep -oE '^\s*cq_[a-z0-9_]+\s*(#|[a-z_][a-z0-9_]*\s*\()' "$file" |
      grep -oE 'cq_[a-z0-9_]+' | sort -u); do
      [ "$child" != cq_pkg ] && queue+=("$child")
    done
  done
  printf '%s\n' "${files[@]}"
}

if [ "$TOP" = cq_dba_top ]; then
  sources=()
  for file in "${listed[@]}"; do
    sources+=("$SRC_ROOT/$file")
  done
  params="$build_params"
else
  mapfile -t sources < <(unit_sources "$TOP")
  # Pass on the build parameters that the unit declares
  params=""
  for pair in $build_params; do
    name=${pair%%=*}
    if grep -qE "parameter\s+(int\s+)?$name\b" "$rtl_dir/$TOP.sv"; then
      params="$params $pair"
    fi
  done
fi
params="$params $PARAMS"

echo "synth: $TOP, build $BUILD, parameters:${params:- none}"
echo "synth: log in $OUT/synth.log"
start=$(date +%s)
status=0
(cd "$OUT" && gatesyn "$here/synth.tcl" "$TOP" "$OUT" "$SRC_ROOT/syn/constraints.sdc" "$THREADS" "$MEMORY_MAX_BITS" \
  $params -- "${sources[@]}") >"$OUT/synth.log" 2>&1 || status=$?
elapsed=$(($(date +%s) - start))
if [ $status -ne 0 ]; then
  echo "synth: FAILED with exit $status after ${elapsed}s" >&2
  grep -E 'ERROR|Error' "$OUT/synth.log" | head -n 20 >&2 || tail -n 20 "$OUT/synth.log" >&2
  exit 1
fi

# Summarize cells, area and worst setup slack
"$here/synth_summary.py" --header --top "$TOP" --build "$BUILD" --seconds "$elapsed" "$OUT" | tee "$OUT/summary.tsv"

estimate=$(awk -F'\t' 'NR == 2 { print $7 }' "$OUT/summary.tsv")
if [ "$estimate" = untimed ]; then
  echo "synth: no timed path has logic on it"
elif [ "${estimate:-x}" -ge 0 ] 2>/dev/null; then
  echo "synth: the clock is met by the layout estimate, $estimate ps to spare"
else
  echo "synth: the clock is MISSED by the layout estimate ($estimate ps); paths in $OUT/paths.txt"
fi

# Write the reference for the equivalence check
status=0
macro_libs=()
for lib in "$FLOW_HOME"/platforms/asap7/lib/NLDM/fakeram7_*.lib; do
  macro_libs+=(--lib "$lib")
done
(cd "$OUT" && gatesyn ref --top "$TOP" $(for pair in $params; do echo "-G $pair"; done) "${macro_libs[@]}" \
  -o "$OUT/ref.v" --findings "$OUT/ref.findings" --ignore-assertions "${sources[@]}") \
  >"$OUT/ref.log" 2>&1 || status=$?
if [ $status -ne 0 ]; then
  echo "synth: reference for the equivalence check FAILED (exit $status, $OUT/ref.log)" >&2
  exit 1
fi
echo "synth: done in ${elapsed}s"
