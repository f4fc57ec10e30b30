#!/usr/bin/env bash
# Run one testbench in the simulator
set -euo pipefail

if [ $# -lt 5 ]; then
  echo "usage: $0 NAME FILELIST TOP SEED BUILD_DIR [+plusarg ...]" >&2
  exit 2
fi

name=$1
filelist=$2
top=$3
seed=$4
build_dir=$5
shift 5

# Take the design under test from +dut=, not passed on
dut=u_dut
plusargs=()
for word in "$@"; do
  case "$word" in
    +dut=*) dut=${word#+dut=} ;;
    *) plusargs+=("$word") ;;
  esac
done
random_state=(--two-state=random:"$seed" --two-state-scope "$top.$dut")
if [ "$dut" = none ]; then
  random_state=()
fi

sim_timeout=${GJ_SIM_TIMEOUT:-900}

# Cap the simulator's threads when a runner shares the cores among several tests
threads=()
if [ -n "${GJ_SIM_THREADS:-}" ]; then
  threads+=(--threads "$GJ_SIM_THREADS")
fi
if [ -n "${GJ_SIM_BUILD_THREADS:-}" ]; then
  threads+=(--build-threads "$GJ_SIM_BUILD_THREADS")
fi

command -v poppy >/dev/null || { echo "sim.sh: poppy not found" >&2; exit 2; }
[ -f "$filelist" ] || { echo "sim.sh: no file list $filelist" >&2; exit 2; }

mkdir -p "$build_dir"
log=$build_dir/$name.log

# Run from the repository root so that list paths resolve
status=0
timeout "$sim_timeout" poppy sim -f "$filelist" --top "$top" --seed "$seed" \
  "${random_state[@]}" "${threads[@]}" --cache "$build_dir/cache" "${plusargs[@]}" \
  >"$log" 2>&1 || status=$?

if [ "$status" -eq 124 ]; then
  echo "sim.sh: $name timed out after $sim_timeout s" >>"$log"
  exit 1
fi
if [ "$status" -ne 0 ]; then
  exit 1
fi
if ! grep -q '^TEST PASSED' "$log"; then
  echo "sim.sh: $name ended without TEST PASSED" >>"$log"
  exit 1
fi
exit 0
