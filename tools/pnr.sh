#!/usr/bin/env bash
# Layout, timing and equivalence check of the small build
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
SRC_ROOT=$(cd "${SRC_ROOT:-$here/..}" && pwd)
NUM_CORES=${NUM_CORES:-$(nproc)}
FLOW_TARGET=${FLOW_TARGET:-finish}
: "${NETLIST_DIR:?NETLIST_DIR must name the synthesis output}"
: "${OUT:?OUT must name an output folder}"
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow folder}"

laypnr_exe=$(command -v laypnr)
config=$SRC_ROOT/syn/config.mk
mkdir -p "$OUT"
OUT=$(cd "$OUT" && pwd)
NETLIST_DIR=$(cd "$NETLIST_DIR" && pwd)
for file in net.v ref.v ref.v.boxes ref.findings; do
  if [ ! -f "$NETLIST_DIR/$file" ]; then
    echo "pnr: missing $NETLIST_DIR/$file; run synthesis first" >&2
    exit 1
  fi
done

flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$OUT/flow"
  FLOW_HOME="$FLOW_HOME" OPENROAD_EXE="$laypnr_exe" SYNTH_NETLIST_FILES="$NETLIST_DIR/net.v"
  NUM_CORES="$NUM_CORES")
results=$OUT/flow/results/asap7/cq_dba_small/base
reports=$OUT/flow/reports/asap7/cq_dba_small/base

# Start from a clean flow folder so that every step is redone
rm -rf "$OUT/flow" "$OUT/timing" "$OUT/equivalence"
mkdir -p "$OUT/flow" "$OUT/timing" "$OUT/equivalence"

echo "pnr: OpenROAD flow on laypnr to '$FLOW_TARGET', log in $OUT/flow.log"
start=$(date +%s)
status=0
(cd "$OUT/flow" && "${flow[@]}" "$FLOW_TARGET") >"$OUT/flow.log" 2>&1 || status=$?
echo "pnr: flow ended with exit $status after $(($(date +%s) - start))s"
if [ $status -ne 0 ]; then
  tail -n 30 "$OUT/flow.log" >&2
  exit 1
fi

# Time the routed design at each corner
corners=$(cd "$OUT/flow" && "${flow[@]}" --no-print-directory print-CORNERS | sed -n 's/^CORNERS: //p')
if [ -z "$corners" ]; then
  echo "pnr: the flow names no corners" >&2
  exit 1
fi
export TIMING_CORNERS="$corners"
for corner in $corners; do
  libs=$(cd "$OUT/flow" && "${flow[@]}" --no-print-directory "print-${corner}_LIB_FILES" |
    sed -n "s/^${corner}_LIB_FILES: //p")
  export "TIMING_LIBS_$corner=$libs"
done
export TIMING_ODB=$results/6_final.odb TIMING_SDC=$results/6_final.sdc TIMING_SPEF=$results/6_final.spef
export TIMING_OUT=$OUT/timing
for file in "$TIMING_ODB" "$TIMING_SDC" "$TIMING_SPEF" "$results/6_final.v"; do
  if [ ! -f "$file" ]; then
    echo "pnr: the flow left no $file" >&2
    exit 1
  fi
done
echo "pnr: timing at corners $corners"

# Time with the layout's own script, then check every net for opens
{
  echo "source {$SRC_ROOT/syn/pnr_timing.tcl}"
  echo 'set wiring [open $out/wiring.txt w]'
  echo 'puts $wiring [check_wiring]'
  echo 'close $wiring'
} >"$OUT/timing/run.tcl"
status=0
laypnr -exit "$OUT/timing/run.tcl" >"$OUT/timing/timing.log" 2>&1 || status=$?
if [ $status -ne 0 ] || [ ! -f "$OUT/timing/timing.tsv" ] || [ ! -f "$OUT/timing/wiring.txt" ]; then
  echo "pnr: timing FAILED (exit $status, $OUT/timing/timing.log)" >&2
  tail -n 20 "$OUT/timing/timing.log" >&2
  exit 1
fi

# Prove the routed netlist against the RTL, inputs one folder below the job
echo "pnr: equivalence check of the routed netlist against the RTL"
eq=$OUT/equivalence
mkdir -p "$eq/in"
cp "$NETLIST_DIR/ref.v" "$NETLIST_DIR/ref.v.boxes" "$eq/in/"
cp "$results/6_final.v" "$eq/in/final.v"
cp -r "$NETLIST_DIR/stages" "$eq/in/stages"
care=free
if grep -qE '^(x|undriven|full_case|parallel_case)\b' "$NETLIST_DIR/ref.findings"; then
  care=dont_care
fi
wc_libs=$(printenv TIMING_LIBS_WC)
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/final.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: 'cq_dba_top'"
  echo "verilog_design2_top: 'cq_dba_top'"
  echo "liberty_files: [$(printf "'%s', " $wc_libs | sed 's/, $//')]"
  echo "mode: replace"
  echo "golden_x: $care"
  echo "coarse_cells: true"
  echo "clock: ['i_clk']"
  echo "hints: ['in/stages']"
  echo "report_json: 'report.json'"
  echo "budget_wall_s: 1800"
} >"$eq/job.yaml"
status=0
(cd "$eq" && eqcheck --config job.yaml) >"$eq/eqcheck.log" 2>&1 || status=$?
case $status in
  0) eq_result="equivalent" ;;
  1) eq_result="NOT equivalent" ;;
  2) eq_result="no answer (counts as a failure)" ;;
  *) eq_result="could not run (exit $status)" ;;
esac
echo "pnr: equivalence check: $eq_result ($eq/eqcheck.log)"

# Summarize
logs=$OUT/flow/logs/asap7/cq_dba_small/base
echo "pnr: summary"
column -t "$OUT/timing/timing.tsv"
grep -h 'Design area' "$logs/6_report.log" | tail -n 1 || true
grep -h 'period_min' "$reports/6_finish.rpt" | tail -n 1 || true
fail=0
if [ $status -ne 0 ]; then
  fail=1
fi
route_violations=$(sed -n 's/.*Number of violations = \([0-9]*\).*/\1/p' "$logs/5_2_route.log" | tail -n 1)
echo "pnr: routing violations ${route_violations:-unknown}"
if [ "${route_violations:-unknown}" != 0 ]; then
  fail=1
fi
faults=$(tr -d ' \n' <"$OUT/timing/wiring.txt")
echo "pnr: wiring faults ${faults:-unknown}"
if [ "${faults:-unknown}" != 0 ]; then
  fail=1
fi
rows=$(($(wc -l <"$OUT/timing/timing.tsv") - 1))
if [ $rows -ne $(echo $corners | wc -w) ]; then
  echo "pnr: timing rows for $rows of the corners $corners"
  fail=1
fi
number='^-?[0-9]+(\.[0-9]+)?$'
if ! awk -F'\t' -v number="$number" 'NR > 1 { for (i = 2; i <= 5; i++) if ($i !~ number) bad = 1 }
  END { exit bad }' "$OUT/timing/timing.tsv"; then
  echo "pnr: unparsed slack in $OUT/timing/timing.tsv"
  fail=1
fi
if awk -F'\t' 'NR > 1 && ($2 < 0 || $4 < 0) { bad = 1 } END { exit !bad }' "$OUT/timing/timing.tsv"; then
  echo "pnr: timing not met at one corner or more"
  fail=1
fi
if [ $fail -eq 0 ]; then
  echo "pnr: PASS"
else
  echo "pnr: FAIL"
fi
exit $fail
