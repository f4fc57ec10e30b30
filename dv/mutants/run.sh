#!/usr/bin/env bash
# Run the mutant table
set -uo pipefail

build_dir=${1:-build/mutants}
shift || true
only_rows=("$@")
table=dv/mutants/table.rst
waivers=dv/mutants/waivers.txt

[ -f "$table" ] || { echo "mutants: no $table" >&2; exit 1; }
command -v git >/dev/null || { echo "mutants: git not found" >&2; exit 1; }

rm -rf "$build_dir"
mkdir -p "$build_dir"
results=$build_dir/results.txt
: >"$results"

# Read the rows: number, unit, file, line, class, operator, old, new, test
python3 - "$table" >"$build_dir/rows.tsv" <<'PY' || exit 1
import re, sys
rows, row = [], None
for text in open(sys.argv[1]).read().splitlines():
    if text.startswith("   * - "):
        row = [text[7:]]
        rows.append(row)
    elif text.startswith("     - ") and row is not None:
        row.append(text[7:])
for row in rows[1:]:
    if len(row) != 9:
        sys.exit(f"mutants: row {row[0]} has {len(row)} fields")
    row[6] = re.sub(r"^``(.*)``$", r"\1", row[6])
    row[7] = re.sub(r"^``(.*)``$", r"\1", row[7])
    print("\t".join(row))
PY

# Take the product as committed, never the working tree
clean=$build_dir/clean
mkdir -p "$clean"
git archive HEAD | tar -x -C "$clean"

test_line() {
  grep -h -E "^$1[[:space:]]" dv/tests/*.list | head -n 1
}

run_test() {
  # run_test TREE TEST LOG_DIR: prints the classification
  local tree=$1 name=$2 log_dir=$3 words status
  read -r -a words <<<"$(test_line "$name")"
  (cd "$tree" && GJ_SIM_TIMEOUT=$sim_timeout tools/sim.sh "${words[0]}" "${words[1]}" \
    "${words[2]}" "${words[3]}" "$log_dir" "${words[@]:4}") >/dev/null 2>&1
  status=$?
  (cd "$tree" && tools/sim_result.sh "$log_dir/${words[0]}.log" "$status")
}

sim_timeout=${GJ_MUTANT_TIMEOUT:-600}
jobs=${GJ_TEST_JOBS:-$(nproc)}
export build_dir sim_timeout clean

# Give each run one thread, as make test does
export GJ_SIM_THREADS=${GJ_SIM_THREADS:-1}
export GJ_SIM_BUILD_THREADS=${GJ_SIM_BUILD_THREADS:-1}

# Run the unmutated test of each row once
baseline() {
  local name=$1
  run_test "$clean" "$name" "$(pwd)/$build_dir/baseline/$name" >"$build_dir/baseline/$name.result"
  echo "baseline $name: $(cat "$build_dir/baseline/$name.result")"
}

# Apply one row to a copy and run its test, leaving the verdict and the message in files
mutate_row() {
  local number=$1 unit file line kind operator old new test_name tree target found result verdict
  IFS=$'\t' read -r number unit file line kind operator old new test_name \
    < <(awk -F'\t' -v row="$number" '$1 == row' "$build_dir/rows.tsv")
  tree=$build_dir/row_$number
  cp -a "$clean" "$tree"
  target=$tree/rtl/$file

  # Find the old text at its line, or where edits above it have moved it
  found=$(OLD_TEXT=$old python3 - "$target" "$line" <<'PY'
import os, re, sys
path, line = sys.argv[1], int(sys.argv[2])
try:
    lines = open(path).read().split("\n")
except OSError:
    sys.exit()
def code(text):
    return re.sub(r"//.*$", "", text).strip()
matches = [i + 1 for i, text in enumerate(lines) if code(text) == os.environ["OLD_TEXT"]]
if matches:
    print(min(matches, key=lambda number: abs(number - line)))
PY
)
  if [ -z "$found" ]; then
    echo "row $number: line gone ($file no longer holds the table's old text)"
    printf '%s\t%s\t%s\tline gone\n' "$number" "$unit" "$test_name" >"$build_dir/row_$number.result"
    rm -rf "$tree"
    return
  fi
  if [ "$found" != "$line" ]; then
    echo "row $number: old text moved from line $line to line $found"
  fi
  NEW_TEXT=$new python3 - "$target" "$found" <<'PY'
import os, sys
path, line = sys.argv[1], int(sys.argv[2])
lines = open(path).read().split("\n")
indent = lines[line - 1][:len(lines[line - 1]) - len(lines[line - 1].lstrip())]
lines[line - 1] = indent + os.environ["NEW_TEXT"]
open(path, "w").write("\n".join(lines))
PY

  # Run the row's test on the copy
  result=$(run_test "$tree" "$test_name" "$(pwd)/$build_dir/logs/row_$number")
  case $result in
    fail) verdict=killed ;;
    pass) verdict=survived ;;
    build-error) verdict="does not build" ;;
    *) verdict="no verdict ($result)" ;;
  esac
  echo "row $number: $verdict, $test_name ($unit $kind $operator, $file:$line)"
  printf '%s\t%s\t%s\t%s\n' "$number" "$unit" "$test_name" "$verdict" \
    >"$build_dir/row_$number.result"
  if [ "$verdict" = killed ]; then rm -rf "$tree"; fi
}

# Choose the rows, skipping those whose unit has no registered test
rows=()
tests=()
while IFS=$'\t' read -r number unit file line kind operator old new test_name; do
  if [ ${#only_rows[@]} -gt 0 ] && [[ ! " ${only_rows[*]} " =~ " $number " ]]; then
    continue
  fi
  if [ "$test_name" = none ] || [ -z "$(test_line "$test_name")" ]; then
    printf '%s\t%s\t%s\tskipped (no unit test)\n' "$number" "$unit" "$test_name" \
      >"$build_dir/row_$number.result"
    echo "row $number: skipped, no registered test for $unit" >"$build_dir/row_$number.note"
  else
    tests+=("$test_name")
  fi
  rows+=("$number")
done <"$build_dir/rows.tsv"

# Run the baselines, then the rows, each on its own copy and several at a time
mkdir -p "$build_dir/baseline"
echo "mutants: ${#rows[@]} rows, $jobs at a time"
start=$(date +%s)
export -f test_line run_test baseline mutate_row
printf '%s\n' "${tests[@]}" | sort -u | xargs -r -P "$jobs" -I{} bash -c 'baseline "$1"' _ {}
runnable=()
for number in "${rows[@]}"; do
  [ -f "$build_dir/row_$number.result" ] && continue
  test_name=$(awk -F'\t' -v row="$number" '$1 == row {print $9}' "$build_dir/rows.tsv")
  unit=$(awk -F'\t' -v row="$number" '$1 == row {print $2}' "$build_dir/rows.tsv")
  base=$(cat "$build_dir/baseline/$test_name.result")
  if [ "$base" != pass ]; then
    printf '%s\t%s\t%s\tskipped (test fails unmutated)\n' "$number" "$unit" "$test_name" \
      >"$build_dir/row_$number.result"
    echo "row $number: skipped, $test_name fails on the product ($base)" \
      >"$build_dir/row_$number.note"
  else
    runnable+=("$number")
  fi
done
printf '%s\n' "${runnable[@]}" | xargs -r -P "$jobs" -I{} bash -c 'mutate_row "$1"' _ {}

# Count the verdicts in the table's order
killed=0
survived=0
skipped=0
broken=0
for number in "${rows[@]}"; do
  [ -f "$build_dir/row_$number.note" ] && cat "$build_dir/row_$number.note"
  if [ ! -f "$build_dir/row_$number.result" ]; then
    printf '%s\t\t\tno verdict (the row did not run)\n' "$number" >"$build_dir/row_$number.result"
  fi
  cat "$build_dir/row_$number.result" >>"$results"
  case $(cut -f4 "$build_dir/row_$number.result") in
    killed) killed=$((killed + 1)) ;;
    survived) survived=$((survived + 1)) ;;
    skipped*) skipped=$((skipped + 1)) ;;
    *) broken=$((broken + 1)) ;;
  esac
done

# Waived survivors, each with its reason
waived=0
if [ -f "$waivers" ]; then
  while IFS= read -r waiver; do
    case "$waiver" in '' | '#'*) continue ;; esac
    row=${waiver%%:*}
    if grep -qP "^$row\t.*\tsurvived$" "$results"; then
      echo "row $row: survivor waived: ${waiver#*:}"
      waived=$((waived + 1))
    fi
  done <"$waivers"
fi

echo "$killed killed, $survived survived ($waived waived), $broken without a verdict, $skipped skipped"
# Fail on a skipped row too, because a row without a working test was not judged
failed=$((survived - waived + broken + skipped))
echo "$killed passed, $failed failed in $(($(date +%s) - start)) s"
ran=$((killed + survived + broken))
[ "$ran" -gt 0 ] && [ "$failed" -eq 0 ] && [ "$waived" -le 2 ]
