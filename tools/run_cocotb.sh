#!/usr/bin/env bash
# Run one test registry row on the simulator
set -u

repo_root=$(cd "$(dirname "$0")/.." && pwd)
src_root=${SRC_ROOT:-$repo_root}
file_lists=${FILE_LISTS:-rtl/cq_dba.f rtl/macros.f}
seed=${SEED:-1}

# Print the cocotb library settings as shell exports, so that a caller that runs many rows
# looks them up once; each lookup starts Python, which costs about a second a row
settings() {
  local python_bin vpi_lib gpi_users
  python_bin=$(python3 -c 'import sys; print(sys.executable)') &&
    vpi_lib=$(cocotb-config --lib-name-path vpi icarus) &&
    gpi_users="$(cocotb-config --libpython);$("$python_bin" -m cocotb_tools.config --pygpi-entry-point)" ||
    return 1
  printf 'export ROW_PYTHON_BIN=%q ROW_VPI_LIB=%q ROW_GPI_USERS=%q\n' "$python_bin" "$vpi_lib" "$gpi_users"
}

if [ "${1:-}" = "--settings" ]; then
  settings
  exit
fi
if [ $# -ne 2 ]; then
  echo "usage: $0 ROW OUT_DIR (ROW: name, toplevel, module, parameters, timeout; tab separated)" >&2
  echo "       $0 --settings (prints the cocotb settings every row takes from the environment)" >&2
  exit 2
fi
row=$1
out_base=$2

# Split the row
IFS=$'\t' read -r name toplevel module params timeout_s extra <<<"$row"
if [ -z "${timeout_s:-}" ] || [ -n "${extra:-}" ] || ! [[ $timeout_s =~ ^[0-9]+$ ]]; then
  echo "run_cocotb: malformed registry row: $row" >&2
  exit 2
fi

out=$out_base/$name
rm -rf "$out"
mkdir -p "$out"
cd "$out" || exit 2

# Mirror the source tree
ln -s "$src_root/rtl" rtl
ln -s "$repo_root/dv" dv

lists=()
for list in $file_lists; do
  lists+=(-f "$list")
done

# Hand the row's parameters to the test as well, since a netlist top has none
gparams=()
test_parameters=()
if [ "$params" != "-" ]; then
  for assignment in $params; do
    # INIT=random:S starts every register and memory from random values
    if [[ $assignment == INIT=* ]]; then
      gparams+=(-initreg "${assignment#INIT=}")
      continue
    fi
    test_parameters+=("$assignment")
    if [ "${SIM_PARAMETERS:-on}" = on ]; then
      gparams+=("-G$assignment")
    fi
  done
fi
export TEST_PARAMETERS="${test_parameters[*]}"

if [ -z "${ROW_PYTHON_BIN:-}" ] || [ -z "${ROW_VPI_LIB:-}" ] || [ -z "${ROW_GPI_USERS:-}" ]; then
  eval "$(settings)"
fi
python_bin=${ROW_PYTHON_BIN:-}
vpi_lib=${ROW_VPI_LIB:-}
export COCOTB_TEST_MODULES=$module
export COCOTB_TOPLEVEL=$toplevel
export COCOTB_RANDOM_SEED=$seed
# Rewrite the assertions of the test modules only; rewriting every imported module costs
# seconds of start-up in each row
export COCOTB_REWRITE_ASSERTION_FILES='test_*.py'
# Stop at the first failed test case where only the row's verdict counts, as for a mutant
if [ "${STOP_AT_FAILURE:-off}" = on ]; then
  export COCOTB_MAX_FAILURES=1
fi
export PYGPI_PYTHON_BIN=$python_bin
export GPI_USERS=${ROW_GPI_USERS:-}

read -r -a sim_flags <<<"${SIM_FLAGS:-}"
common=("${lists[@]}" --top "$toplevel" --timescale 1ns/1ps "${gparams[@]}" "${sim_flags[@]}")
start=$SECONDS
shown_params=${params#-}
echo "start $name ($module on $toplevel${shown_params:+ $shown_params})"

# Check that the sources build
timeout --kill-after=10 "$timeout_s" poppy sim --lint-only "${common[@]}" >build.log 2>&1
rc=$?
if [ $rc -ne 0 ]; then
  if [ $rc -eq 124 ] || [ $rc -eq 137 ]; then
    echo "timeout $timeout_s" >status
  else
    echo "build-error $rc" >status
  fi
  echo "done  $name: build failed (status $rc, see $out/build.log)"
  exit 1
fi

# Run the tests in what is left of the time
remaining=$((timeout_s - (SECONDS - start)))
[ $remaining -ge 1 ] || remaining=1
timeout --kill-after=10 "$remaining" \
  poppy sim "${common[@]}" -vpi "$vpi_lib" >sim.log 2>&1
rc=$?
if [ $rc -eq 124 ] || [ $rc -eq 137 ]; then
  echo "timeout $timeout_s" >status
  echo "done  $name: timed out after $timeout_s s"
  exit 1
fi
echo "exit $rc" >status
echo "done  $name: simulator exit status $rc, $((SECONDS - start)) s"
[ $rc -eq 0 ]
