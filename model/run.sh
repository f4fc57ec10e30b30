#!/usr/bin/env bash
# Check the LSU protocol models
set -u

here="$(cd "$(dirname "$0")" && pwd)"
out="${MODEL_BUILD:-$here/../build/model}"
limit="${MODEL_TIME_LIMIT:-300}"
threads="${MODEL_THREADS:-4}"
mkdir -p "$out"

for tool in rumur gcc timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "model: $tool not found" >&2
    exit 1
  fi
done

# Report the machine's load, because the times depend on it
load() {
  if [ -r /proc/loadavg ]; then
    cut -d' ' -f1-3 /proc/loadavg
  else
    echo unknown
  fi
}

start=$(date +%s)
echo "model: load average $(load) at the start"

# Generate, build and run one verifier within what is left of the limit
check() {
  local name=$1
  local left
  local rc

  echo "model: $name: generating verifier"
  if ! rumur --threads "$threads" --pack-state off --output "$out/$name.c" "$here/$name.m"; then
    echo "model: $name: rumur failed" >&2
    return 1
  fi
  if ! gcc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread; then
    echo "model: $name: compile failed" >&2
    return 1
  fi

  left=$((limit - ($(date +%s) - start)))
  if [ "$left" -le 0 ]; then
    echo "model: $name: FAIL, out of time before checking" >&2
    return 1
  fi
  echo "model: $name: checking (${left}s left)"
  timeout "$left" "$out/$name" > "$out/$name.log" 2>&1
  rc=$?
  if [ "$rc" -eq 124 ]; then
    echo "model: $name: FAIL, past the ${limit}s limit" >&2
    return 1
  fi
  echo "model: $name: $(grep -A2 '^State Space Explored' "$out/$name.log" | tail -1 | sed 's/^\s*//')"
  echo "model: $name: load average $(load)"
  if [ "$rc" -ne 0 ] || ! grep -q "No error found" "$out/$name.log"; then
    echo "model: $name: FAIL (log in $out/$name.log)" >&2
    grep -A3 "error trace for" "$out/$name.log" >&2
    return 1
  fi
  echo "model: $name: PASS after $(($(date +%s) - start))s"
  return 0
}

# Run both models side by side
check lsu_msg &
msg_pid=$!
check lsu_pipe &
pipe_pid=$!

status=0
wait "$msg_pid" || status=1
wait "$pipe_pid" || status=1

echo "model: done in $(($(date +%s) - start))s"
exit $status
