#!/usr/bin/env bash
# Run one test registry row under Verilator with coverage
set -u

repo_root=$(cd "$(dirname "$0")/.." && pwd)
src_root=${SRC_ROOT:-$repo_root}
file_lists=${FILE_LISTS:-rtl/cq_dba.f rtl/macros.f}
waivers=${WAIVERS:-$repo_root/rtl/lint_waivers.vlt}
seed=${SEED:-1}
build_jobs=${COVERAGE_BUILD_JOBS:-2}
# Clang builds the models in about 60% of the CPU time of g++, and they run faster. Link-time
# optimization with clang's linker costs about a quarter more build time and runs the models
# about a quarter faster, mostly because it inlines the runtime's assertion-control queries
# that every assertion makes in every evaluation.
compiler=${COVERAGE_CXX:-clang++-14}
lto=
if [[ $compiler == clang++* ]]; then
  lto="-flto=thin -fuse-ld=lld-${compiler#clang++-}"
fi
ports_only=${COVERAGE_PORTS_ONLY:-cq_dba_top}
# The coverage build runs slower than the simulator the registry's timeouts are set for
timeout_scale=${COVERAGE_TIMEOUT_SCALE:-3}

if [ $# -ne 2 ]; then
  echo "usage: $0 ROW OUT_DIR (ROW: name, toplevel, module, parameters, timeout; tab separated)" >&2
  exit 2
fi
row=$1
out_base=$2

IFS=$'\t' read -r name toplevel module params timeout_s extra <<<"$row"
if [ -z "${timeout_s:-}" ] || [ -n "${extra:-}" ] || ! [[ $timeout_s =~ ^[0-9]+$ ]]; then
  echo "run_coverage: malformed registry row: $row" >&2
  exit 2
fi

lists=()
for list in $file_lists; do
  lists+=(-f "$list")
done

# Every model takes its start values at run time: zero, or random for INIT=random:S. A row with
# COVERAGE=points counts its cover points only: the builds of full-size ports run long rows, and
# their lines and branches are those of the reduced builds.
coverage=(--coverage-line --coverage-user)
kind=
gparams=()
run_args=()
test_parameters=()
if [ "$params" != "-" ]; then
  for assignment in $params; do
    if [[ $assignment == INIT=random:* ]]; then
      run_args+=(+verilator+rand+reset+2 "+verilator+seed+${assignment#INIT=random:}")
      continue
    fi
    if [ "$assignment" = COVERAGE=points ]; then
      coverage=(--coverage-user)
      kind=points
      continue
    fi
    gparams+=("-G$assignment")
    test_parameters+=("$assignment")
  done
fi
export TEST_PARAMETERS="${test_parameters[*]}"

# Share one model between rows with the same toplevel, parameters and sources, so an edited
# source never runs on an old model
sources=$(cd "$src_root" && cat $file_lists | grep -v '^\s*\(#\|//\|$\)' | xargs cat "$waivers" \
  "$repo_root/dv/cover/cq_cover_bind.sv" $file_lists | sha256sum | cut -c1-16)
key=$(echo "$toplevel ${gparams[*]} $compiler${lto:+ lto} $sources${kind:+ $kind}" | sha256sum | cut -c1-16)
model=$out_base/models/$toplevel-$key
runtime=$out_base/models/runtime
mkdir -p "$out_base/models"
out=$out_base/$name
rm -rf "$out"
mkdir -p "$out"
shown_params=${params#-}
echo "start $name ($module on $toplevel${shown_params:+ $shown_params})"

python_bin=$(python3 -c 'import sys; print(sys.executable)')
libs_dir=$(cocotb-config --lib-dir) && main_cpp=$(cocotb-config --share)/lib/verilator/verilator.cpp || {
  echo "build-error 1" >"$out/status"
  echo "done  $name: cocotb-config failed"
  exit 1
}

# Bind the cover points into the top-level builds
cover_files=()
if [ "$toplevel" = cq_dba_top ]; then
  cover_files+=("$repo_root/dv/cover/cq_cover_bind.sv")
fi

# Open every signal to the tests, but only the ports and parameters of the tops in ports_only:
# their tests look at nothing inside, and the model runs several times faster
public=(--public-flat-rw)
if [[ " $ports_only " == *" $toplevel "* ]]; then
  public=(--public-depth 1 --public-params)
fi

# Build the model once
(
  flock 9
  if [ -f "$model.failed" ]; then
    exit 1
  fi
  if [ ! -f "$model/built" ]; then
    echo "build $toplevel-$key for $name"
    if (cd "$src_root" &&
      verilator -cc --exe -Mdir "$model" --top-module "$toplevel" \
        --vpi "${public[@]}" --prefix Vtop -o Vtop \
        -LDFLAGS "-Wl,-rpath,$libs_dir -L$libs_dir -lcocotbvpi_verilator $lto" \
        --timescale 1ns/1ps --assert -Wno-fatal --x-initial unique --x-assign unique \
        "${coverage[@]}" --output-split-cfuncs 2000 \
        "${gparams[@]}" "$main_cpp" "$waivers" "${lists[@]}" "${cover_files[@]}" &&
      { [ ! -d "$runtime" ] || cp "$runtime"/* "$model"/; } &&
      make -j "$build_jobs" -C "$model" -f Vtop.mk OPT_FAST="-O1 ${lto%% *}" OPT_SLOW="${lto%% *}" \
        OPT_GLOBAL="-Os ${lto%% *}" CXX="$compiler" LINK="$compiler") \
      >"$model.log" 2>&1; then
      # Keep Verilator's runtime objects for the next models, which take the same options. A
      # copy is newer than the model's make file, so make takes it as built.
      if [ ! -d "$runtime" ] && mkdir "$runtime.$$" &&
        cp -p "$model"/verilated*.o "$model"/verilated*.d "$runtime.$$"/; then
        mv -T "$runtime.$$" "$runtime" 2>/dev/null
      fi
      rm -rf "$runtime.$$"
      touch "$model/built"
    else
      touch "$model.failed"
      exit 1
    fi
  fi
) 9>"$model.lock"
if [ $? -ne 0 ]; then
  cp "$model.log" "$out/build.log" 2>/dev/null
  echo "build-error 1" >"$out/status"
  echo "done  $name: build failed (see $model.log)"
  exit 1
fi

# Run the tests
cd "$out" || exit 2
export COCOTB_TEST_MODULES=$module
export COCOTB_TOPLEVEL=$toplevel
export COCOTB_RANDOM_SEED=$seed
export COCOTB_TRUST_INERTIAL_WRITES=1
# Rewrite the assertions of the test modules only; rewriting every imported module costs
# seconds of start-up in each row
export COCOTB_REWRITE_ASSERTION_FILES='test_*.py'
export PYGPI_PYTHON_BIN=$python_bin
GPI_USERS="$(cocotb-config --libpython);$("$python_bin" -m cocotb_tools.config --pygpi-entry-point)"
export GPI_USERS
start=$SECONDS
timeout_s=$((timeout_s * timeout_scale))
timeout --kill-after=10 "$timeout_s" "$model/Vtop" "${run_args[@]}" >sim.log 2>&1
rc=$?
if [ $rc -eq 124 ] || [ $rc -eq 137 ]; then
  echo "timeout $timeout_s" >status
  echo "done  $name: timed out after $timeout_s s"
  exit 1
fi
echo "exit $rc" >status
echo "done  $name: exit status $rc, $((SECONDS - start)) s"
[ $rc -eq 0 ]
