#!/usr/bin/env bash
# Run every registered test
set -uo pipefail

build_dir=${1:-build/test}
jobs=${GJ_TEST_JOBS:-$(nproc)}
known_file=dv/known_issues.txt

# Give each test one thread, because parallel tests fill the cores better than threads do
export GJ_SIM_THREADS=${GJ_SIM_THREADS:-1}
export GJ_SIM_BUILD_THREADS=${GJ_SIM_BUILD_THREADS:-1}

# Run one list line and leave its verdict in a file
if [ "${1:-}" = --one ]; then
  build_dir=$2
  line=$3
  read -r -a words <<<"$line"
  name=${words[0]}
  start=$(date +%s)
  if [ ${#words[@]} -lt 4 ]; then
    result=fail
  elif tools/sim.sh "$name" "${words[1]}" "${words[2]}" "${words[3]}" \
    "$build_dir/$name" "${words[@]:4}"; then
    result=pass
  else
    result=fail
  fi
  echo "$result $(($(date +%s) - start))" >"$build_dir/$name.verdict"
  echo "done  $name: $result"
  exit 0
fi

mkdir -p "$build_dir"

# Read the known issues
declare -A known
if [ -f "$known_file" ]; then
  while IFS= read -r line; do
    case "$line" in
      '' | '#'*) continue ;;
    esac
    known[${line%%:*}]=1
  done <"$known_file"
fi

# Collect the list lines
shopt -s nullglob
lists=(dv/tests/*.list)
if [ ${#lists[@]} -eq 0 ]; then
  echo "run_tests: no test lists in dv/tests" >&2
  exit 1
fi
lines=()
names=()
for list in "${lists[@]}"; do
  while IFS= read -r line || [ -n "$line" ]; do
    line=${line%%#*}
    read -r -a words <<<"$line"
    [ ${#words[@]} -eq 0 ] && continue
    lines+=("$line")
    names+=("${words[0]}")
  done <"$list"
done
echo "run_tests: ${#lines[@]} tests from ${#lists[@]} lists, $jobs at a time with" \
  "$GJ_SIM_THREADS simulation and $GJ_SIM_BUILD_THREADS build thread(s) each"
start=$(date +%s)

# Run them in parallel, the top-level testbench's first because they take longest
rm -f "$build_dir"/*.verdict
first=()
rest=()
for line in "${lines[@]}"; do
  read -r -a words <<<"$line"
  if [ "${words[1]}" = dv/tb/tb_top.f ]; then first+=("$line"); else rest+=("$line"); fi
done
printf '%s\0' "${first[@]}" "${rest[@]}" | xargs -0 -P "$jobs" -I{} "$0" --one "$build_dir" {}

# Report and count
passed=0
failed=0
known_failed=0
known_passed=0
failures=()
for name in "${names[@]}"; do
  verdict=fail
  seconds=0
  if [ -f "$build_dir/$name.verdict" ]; then
    read -r verdict seconds <"$build_dir/$name.verdict"
  fi
  if [ -n "${known[$name]:-}" ]; then
    if [ "$verdict" = pass ]; then
      echo "PASS  $name (${seconds} s, listed as a known issue)"
      known_passed=$((known_passed + 1))
      passed=$((passed + 1))
    else
      echo "KNOWN $name (${seconds} s, log $build_dir/$name/$name.log)"
      known_failed=$((known_failed + 1))
    fi
  elif [ "$verdict" = pass ]; then
    echo "PASS  $name (${seconds} s)"
    passed=$((passed + 1))
  else
    echo "FAIL  $name (${seconds} s, log $build_dir/$name/$name.log)"
    failed=$((failed + 1))
    failures+=("$name")
  fi
done

if [ $known_failed -gt 0 ]; then
  echo "known issues: $known_failed test(s) failed as listed in $known_file, which does not fail the run"
fi
if [ $known_passed -gt 0 ]; then
  echo "$known_passed test(s) listed as known issues now pass"
fi
if [ $failed -gt 0 ]; then
  echo "failing tests not listed as known: ${failures[*]}"
fi
total=$((passed + failed + known_failed))
if [ $total -eq 0 ]; then
  echo "no test ran"
fi
echo "$passed passed, $failed failed in $(($(date +%s) - start)) s"

if [ $total -eq 0 ] || [ $failed -gt 0 ]; then
  exit 1
fi
exit 0
