#!/usr/bin/env bash
# Equivalence of a unit against its RTL at an earlier revision
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
SRC_ROOT=$(cd "${SRC_ROOT:-$here/..}" && pwd)
BUILD=${BUILD:-small}
: "${TOP:?TOP must name the unit}"
: "${BASE:?BASE must name the revision of the unit before the change}"
: "${OUT:?OUT must name an output folder}"
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow folder}"
WALL=${WALL:-3600}

fail() {
  echo "equiv $TOP $BUILD: $1"
  echo "0 passed, 1 failed"
  exit 1
}

mkdir -p "$OUT"
OUT=$(cd "$OUT" && pwd)
rm -rf "$OUT/base" "$OUT/golden" "$OUT/candidate" "$OUT/check"

# Take the RTL of the earlier revision
mkdir -p "$OUT/base"
git -C "$SRC_ROOT" archive "$BASE" rtl syn/constraints.sdc | tar -x -C "$OUT/base" || fail "cannot read rtl/ and the constraints at $BASE"

# Reference of the earlier unit, netlist of the current one
echo "equiv $TOP $BUILD: reference at $BASE"
SRC_ROOT="$OUT/base" OUT="$OUT/golden" "$here/synth.sh" >"$OUT/golden.log" 2>&1 ||
  fail "synthesis of the earlier unit failed ($OUT/golden.log)"
echo "equiv $TOP $BUILD: netlist of the current sources"
OUT="$OUT/candidate" "$here/synth.sh" >"$OUT/candidate.log" 2>&1 ||
  fail "synthesis of the current unit failed ($OUT/candidate.log)"

# The job, inputs one folder below, as eqcheck requires
mkdir -p "$OUT/check/in"
cp "$OUT/golden/ref.v" "$OUT/golden/ref.v.boxes" "$OUT/check/in/"
cp "$OUT/candidate/net.v" "$OUT/check/in/net.v"
cp -r "$OUT/candidate/stages" "$OUT/check/in/stages"
# Name the candidate's registers, nets and macros as before a split: drop the prefixes of the
# instances that the split added, refusing a rename that would join two names
if [ -n "${PREFIXES:-}" ]; then
  python3 "$here/strip_prefixes.py" "$PREFIXES" "$OUT/check/in/net.v" ||
    fail "cannot strip the prefixes $PREFIXES"
  python3 "$here/strip_prefixes.py" --hints "$PREFIXES" "$OUT/check/in/stages"/*.v >/dev/null ||
    fail "cannot strip the prefixes $PREFIXES from the hints"
fi
care=free
if grep -qE '^(x|undriven|full_case|parallel_case)\b' "$OUT/golden/ref.findings"; then
  care=dont_care
fi
nldm=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=$(for lib in "$nldm"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_*.lib.gz \
  "$nldm"/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib "$nldm"/fakeram7_*.lib; do
  printf "'%s', " "$lib"
done | sed 's/, $//')
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$TOP'"
  echo "verilog_design2_top: '$TOP'"
  echo "liberty_files: [$libs]"
  echo "mode: replace"
  echo "golden_x: $care"
  echo "coarse_cells: true"
  echo "clock: ['i_clk']"
  echo "hints: ['in/stages']"
  echo "report_json: 'report.json'"
  echo "budget_wall_s: $WALL"
} >"$OUT/check/job.yaml"

echo "equiv $TOP $BUILD: eqcheck, log in $OUT/check/eqcheck.log"
start=$(date +%s)
status=0
(cd "$OUT/check" && eqcheck --config job.yaml) >"$OUT/check/eqcheck.log" 2>&1 || status=$?
elapsed=$(($(date +%s) - start))
case $status in
  0) echo "PASS   $TOP $BUILD: equal to $BASE (golden_x $care, ${elapsed}s)" ;;
  1) fail "NOT equal to $BASE (${elapsed}s, $OUT/check/eqcheck.log)" ;;
  2) fail "no answer after ${elapsed}s, counted as a failure ($OUT/check/eqcheck.log)" ;;
  *) fail "eqcheck could not run (exit $status, $OUT/check/eqcheck.log)" ;;
esac
echo "1 passed, 0 failed"
