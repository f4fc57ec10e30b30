#!/usr/bin/env bash
# Equivalence of a routed netlist with its RTL
set -euo pipefail

if [ $# -lt 5 ]; then
  echo "usage: $0 TOP FILELIST NETLIST WORK_DIR LIBS [PARAMETER ...]" >&2
  exit 2
fi

top=$1
filelist=$2
netlist=$3
work_dir=$4
libs=$5
shift 5

for tool in gatesyn eqcheck; do
  command -v $tool >/dev/null || { echo "pnr_equiv.sh: $tool not found" >&2; exit 2; }
done
[ -f "$netlist" ] || { echo "pnr_equiv.sh: no netlist $netlist" >&2; exit 1; }
[ -d "$work_dir/in/st" ] || { echo "pnr_equiv.sh: no synthesis stages in $work_dir/in/st" >&2; exit 1; }

# Flatten the file list
list_files() {
  local line
  while read -r line; do
    case "$line" in
      ''|'#'*|'//'*) ;;
      '-f '*) list_files "${line#-f }" ;;
      *) echo "$line" ;;
    esac
  done < "$1"
}
mapfile -t sources < <(list_files "$filelist")

parameters=()
for parameter in "$@"; do
  parameters+=(-G "$parameter")
done

# Read the libraries so that the RAM macros stay black boxes
library_args=()
for lib in $libs; do
  library_args+=(--lib "$lib")
done

# Write the reference
echo "pnr_equiv.sh: reference of $top"
cp "$netlist" "$work_dir/in/net.v"
if ! gatesyn ref --top "$top" -D GJ_ASAP7_MACROS "${parameters[@]}" "${library_args[@]}" \
  -o "$work_dir/in/ref.v" --findings "$work_dir/in/findings.txt" "${sources[@]}" \
  > "$work_dir/ref.log" 2>&1; then
  echo "pnr_equiv.sh: no reference of $top, see $work_dir/ref.log" >&2
  exit 1
fi

# Refuse a reference that holds x, z, an undriven net or a case taken as full or parallel
[ -f "$work_dir/in/findings.txt" ] || { echo "pnr_equiv.sh: gatesyn ref wrote no findings" >&2; exit 1; }
if grep '^\(x\|z\|undriven\|full_case\|parallel_case\|stop\) ' "$work_dir/in/findings.txt" \
  > "$work_dir/x_findings.txt"; then
  sed 's/^/pnr_equiv.sh: finding: /' "$work_dir/x_findings.txt" | head -20 >&2
  echo "pnr_equiv.sh: the reference of $top holds values that are not 0 or 1, so it is not proved" >&2
  exit 1
fi

# Write the job
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  printf "liberty_files: ["
  first=1
  for lib in $libs; do
    [ $first -eq 1 ] || printf ", "
    printf "'%s'" "$lib"
    first=0
  done
  echo "]"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['clk_i']"
  echo "hints: ['in/st']"
  echo "report_json: 'report.json'"
  echo "log_file: 'eqcheck.log'"
  echo "budget_wall_s: ${GJ_EQUIV_WALL:-1800}"
} > "$work_dir/job.yaml"

# Prove from the real folder, because the checker refuses links
echo "pnr_equiv.sh: proving $netlist against the RTL of $top"
status=0
(cd "$(realpath "$work_dir")" && eqcheck --config job.yaml) > "$work_dir/equiv.log" 2>&1 || status=$?
grep 'Verdict:' "$work_dir/equiv.log" | tail -1 | cut -c1-200 || true
case $status in
  0) ;;
  2) echo "pnr_equiv.sh: $top undecided (exit 2, no answer within the budget), see $work_dir/equiv.log" >&2
     exit 1 ;;
  *) echo "pnr_equiv.sh: $top not proved equal (exit $status), see $work_dir/equiv.log" >&2
     exit 1 ;;
esac
echo "pnr_equiv.sh: $top equal to its RTL"
