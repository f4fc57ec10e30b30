#!/usr/bin/env bash
# Run one list line over several seeds
set -uo pipefail

if [ $# -lt 3 ]; then
  echo "usage: $0 BUILD_DIR NAME SEED [SEED ...]" >&2
  exit 2
fi
build_dir=$1
name=$2
shift 2

# Find the line by its name
line=$(awk -v name="$name" '{ sub(/#.*/, "") } $1 == name { print; exit }' dv/tests/*.list)
if [ -z "$line" ]; then
  echo "run_seeds: no line named $name in dv/tests" >&2
  exit 2
fi
read -r -a words <<<"$line"

# Run the seeds one after another through the test runner, each under a name of its own
mkdir -p "$build_dir/$name"
failed=0
for seed in "$@"; do
  args=()
  for word in "${words[@]:4}"; do
    case "$word" in
      +seed=*) args+=("+seed=$seed") ;;
      +outdir=*) args+=("+outdir=$build_dir/$name/out_s$seed") ;;
      *) args+=("$word") ;;
    esac
  done
  run="${name}_s$seed"
  echo "start $name seed $seed"
  dv/run_tests.sh --one "$build_dir/$name" "$run ${words[1]} ${words[2]} $seed ${args[*]}" >/dev/null
  read -r result seconds <"$build_dir/$name/$run.verdict"
  [ "$result" = pass ] || failed=$((failed + 1))
  echo "$result $name seed $seed $seconds s, log $build_dir/$name/$run/$run.log"
done

echo "$name: $failed of $# seed(s) failed"
[ $failed -eq 0 ]
