#!/usr/bin/env bash
# Run one tagged test registry row on its simulator
set -u

if [ $# -ne 2 ]; then
  echo "usage: $0 TAGGED_ROW OUT_DIR (TAGGED_ROW: simulator or verilator, then the row; tab separated)" >&2
  exit 2
fi
runs_on=${1%%$'\t'*}
row=${1#*$'\t'}

case $runs_on in
  verilator) exec "$(dirname "$0")/run_coverage.sh" "$row" "$2" ;;
  simulator) exec "${SIM_RUN_ROW:?set SIM_RUN_ROW to the row script of the simulator}" "$row" "$2" ;;
  *)
    echo "run_row: unknown simulator $runs_on" >&2
    exit 2
    ;;
esac
