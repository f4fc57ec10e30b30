#!/usr/bin/env bash
# Run the formal jobs
set -uo pipefail

build_dir=${1:-build/formal}
jobs=(sched lsu ctrl dec_sb dma dma_streams fifo rr_arb)
task_timeout=${GJ_FORMAL_TIMEOUT:-1800}
parallel=${GJ_FORMAL_JOBS:-$(nproc)}

command -v sby >/dev/null || { echo "formal: sby not found" >&2; exit 1; }
command -v yosys >/dev/null || { echo "formal: yosys not found" >&2; exit 1; }

# Run one task and leave its verdict in a file
if [ "${1:-}" = --one ]; then
  build_dir=$2
  job=$3
  task=$4
  start=$(date +%s)
  # Give every task a folder of its own, because tasks of one job that start together
  # can collide in the status database that the prover keeps beside its prefix.
  mkdir -p "$build_dir/$job.$task"
  timeout "$task_timeout" sby -f --prefix "$build_dir/$job.$task/$job" "dv/formal/$job.sby" "$task" \
    >"$build_dir/${job}_$task.log" 2>&1
  status=$?
  seconds=$(($(date +%s) - start))
  result=missing
  if [ "$status" -eq 124 ]; then
    result="TIMEOUT after $task_timeout s"
  elif [ -f "$build_dir/$job.$task/${job}_$task/status" ]; then
    read -r result _ <"$build_dir/$job.$task/${job}_$task/status"
  fi
  echo "$result" >"$build_dir/${job}_$task.verdict"
  echo "done  $job $task: $result in $seconds s"
  exit 0
fi

rm -rf "$build_dir"
mkdir -p "$build_dir"

# Check that the load-store proof's package still follows the shared one
dv/formal/lsu_pkg.sh rtl/gj_pkg.sv "$build_dir/gj_pkg_lsu.sv" >/dev/null || exit 1
if ! cmp -s "$build_dir/gj_pkg_lsu.sv" dv/formal/gj_pkg_lsu.sv; then
  echo "FAIL  dv/formal/gj_pkg_lsu.sv is out of date, run dv/formal/lsu_pkg.sh"
  exit 1
fi

# List every task of every job, the slowest jobs first
pairs=()
for job in "${jobs[@]}"; do
  tasks=$(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^$/d;s/ .*//;p}' "dv/formal/$job.sby")
  [ -n "$tasks" ] || { echo "FAIL  $job has no tasks"; exit 1; }
  for task in $tasks; do
    pairs+=("$job $task")
  done
done

echo "formal: ${#pairs[@]} tasks, $parallel at a time"
start=$(date +%s)
printf '%s\n' "${pairs[@]}" | xargs -P "$parallel" -L 1 "$0" --one "$build_dir"

# Read every task's own status, so that an error, a time-out or an unknown counts as a failure
passed=0
failed=0
for pair in "${pairs[@]}"; do
  read -r job task <<<"$pair"
  result=missing
  [ -f "$build_dir/${job}_$task.verdict" ] && result=$(cat "$build_dir/${job}_$task.verdict")
  if [ "$result" = PASS ]; then
    echo "PASS  $job $task"
    passed=$((passed + 1))
  else
    echo "FAIL  $job $task ($result, log $build_dir/${job}_$task.log)"
    failed=$((failed + 1))
  fi
done

echo "formal: $passed passed, $failed failed in $(($(date +%s) - start)) s"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
