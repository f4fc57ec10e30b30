#!/usr/bin/env bash
# Run the formal jobs
set -uo pipefail

build_dir=${1:-build/formal}
jobs=(fifo rr_arb sched)
job_timeout=${GJ_FORMAL_TIMEOUT:-1800}

command -v sby >/dev/null || { echo "formal: sby not found" >&2; exit 1; }
command -v yosys >/dev/null || { echo "formal: yosys not found" >&2; exit 1; }

rm -rf "$build_dir"
mkdir -p "$build_dir"
passed=0
failed=0

for job in "${jobs[@]}"; do
  echo "formal: $job"
  start=$(date +%s)
  timeout "$job_timeout" sby -f --prefix "$build_dir/$job" "dv/formal/$job.sby" \
    >"$build_dir/$job.log" 2>&1
  status=$?
  seconds=$(($(date +%s) - start))
  if [ "$status" -eq 124 ]; then
    echo "FAIL  $job timed out after $job_timeout s"
    failed=$((failed + 1))
    continue
  fi

  # Read every task's own status, so that an error or an unknown counts as a failure
  tasks=$(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^$/d;s/ .*//;p}' "dv/formal/$job.sby")
  for task in $tasks; do
    result=missing
    if [ -f "$build_dir/${job}_$task/status" ]; then
      read -r result _ <"$build_dir/${job}_$task/status"
    fi
    if [ "$result" = PASS ]; then
      echo "PASS  $job $task"
      passed=$((passed + 1))
    else
      echo "FAIL  $job $task ($result, log $build_dir/${job}_$task/logfile.txt)"
      failed=$((failed + 1))
    fi
  done
  echo "formal: $job took $seconds s"
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
