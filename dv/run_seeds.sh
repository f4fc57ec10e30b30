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
if [ ${#words[@]} -lt 4 ]; then
  echo "run_seeds: line $name has fewer than four words" >&2
  exit 2
fi

# Run the seeds one after another, each with its own log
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
  echo "start $name seed $seed"
  start=$(date +%s)
  if tools/sim.sh "${name}_s$seed" "${words[1]}" "${words[2]}" "$seed" "$build_dir/$name" "${args[@]}"; then
    result=pass
  else
    result=fail
    failed=$((failed + 1))
  fi
  echo "$result $name seed $seed $(($(date +%s) - start)) s, log $build_dir/$name/${name}_s$seed.log"
done

echo "$name: $failed of $# seed(s) failed"
[ $failed -eq 0 ]
