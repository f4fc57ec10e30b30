#!/usr/bin/env bash
# Run a testbench on a synthesized netlist in the simulator
set -euo pipefail

if [ $# -lt 5 ]; then
  echo "usage: $0 NAME NETLIST TB_FILELIST TOP BUILD_DIR [+plusarg ...]" >&2
  exit 2
fi

name=$1
netlist=$2
tb_filelist=$3
top=$4
build_dir=$5
shift 5

command -v poppy >/dev/null || { echo "gate_sim.sh: poppy not found" >&2; exit 2; }
[ -n "${FLOW_HOME:-}" ] || { echo "gate_sim.sh: FLOW_HOME is not set" >&2; exit 2; }
[ -f "$netlist" ] || { echo "gate_sim.sh: no netlist $netlist" >&2; exit 1; }
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
[ -d "$cells" ] || { echo "gate_sim.sh: no cell models in $cells" >&2; exit 2; }

mkdir -p "$build_dir"
log=$build_dir/$name.log

# List the package, the cell and macro models, the netlist and the testbench
{
  echo rtl/gj_pkg.sv
  ls "$cells"/asap7sc7p5t_*_RVT_TT_*.v
  echo "$cells/empty.v"
  echo "-f rtl/common/asap7_models.f"
  echo "$netlist"
  echo "-f $tb_filelist"
} > "$build_dir/$name.f"

# Start every register unknown, with no delays or timing checks
echo "gate_sim.sh: $name on $netlist, log in $log"
status=0
timeout "${GJ_SIM_TIMEOUT:-3600}" poppy sim -f "$build_dir/$name.f" --top "$top" --seed 1 \
  -nospecify --cache "$build_dir/cache" "$@" > "$log" 2>&1 || status=$?

if [ "$status" -eq 124 ]; then
  echo "gate_sim.sh: $name timed out" | tee -a "$log" >&2
  exit 1
fi
grep "^$top:" "$log" || true
if [ "$status" -ne 0 ] || ! grep -q '^TEST PASSED' "$log"; then
  echo "gate_sim.sh: $name failed (exit $status), see $log" >&2
  exit 1
fi
echo "gate_sim.sh: $name passed"
