#!/usr/bin/env bash
# Run every registered test
set -uo pipefail

build_dir=${1:-build/test}
known_file=dv/known_issues.txt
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

passed=0
failed=0
known_failed=0
known_passed=0
failures=()

shopt -s nullglob
lists=(dv/tests/*.list)
if [ ${#lists[@]} -eq 0 ]; then
  echo "run_tests: no test lists in dv/tests" >&2
  exit 1
fi

for list in "${lists[@]}"; do
  line_number=0
  while IFS= read -r line || [ -n "$line" ]; do
    line_number=$((line_number + 1))
    line=${line%%#*}
    read -r -a words <<<"$line"
    [ ${#words[@]} -eq 0 ] && continue

    # Refuse a line that names too little
    if [ ${#words[@]} -lt 4 ]; then
      echo "FAIL  $list:$line_number: expected name, file list, top and seed"
      failed=$((failed + 1))
      failures+=("$list:$line_number")
      continue
    fi

    name=${words[0]}
    start=$(date +%s)
    if tools/sim.sh "$name" "${words[1]}" "${words[2]}" "${words[3]}" \
      "$build_dir/$name" "${words[@]:4}"; then
      result=pass
    else
      result=fail
    fi
    seconds=$(($(date +%s) - start))

    # Report and count
    if [ -n "${known[$name]:-}" ]; then
      if [ $result = pass ]; then
        echo "PASS  $name (${seconds} s, listed as a known issue)"
        known_passed=$((known_passed + 1))
        passed=$((passed + 1))
      else
        echo "KNOWN $name (${seconds} s, log $build_dir/$name/$name.log)"
        known_failed=$((known_failed + 1))
      fi
    elif [ $result = pass ]; then
      echo "PASS  $name (${seconds} s)"
      passed=$((passed + 1))
    else
      echo "FAIL  $name (${seconds} s, log $build_dir/$name/$name.log)"
      failed=$((failed + 1))
      failures+=("$name")
    fi
  done <"$list"
done

if [ $known_failed -gt 0 ]; then
  echo "$known_failed known issue(s) failed as listed in $known_file"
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
echo "$passed passed, $((failed + known_failed)) failed"

if [ $total -eq 0 ] || [ $failed -gt 0 ]; then
  exit 1
fi
exit 0
