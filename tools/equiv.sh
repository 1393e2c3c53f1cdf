#!/usr/bin/env bash
# ============================================================================
# equiv.sh : eqcheck of one routed netlist against its RTL
# ============================================================================

set -euo pipefail

work=$1
top=$2
netlist=$3
shift 3

# eqcheck refuses inputs in its working folder and paths through links, so
# everything is copied one folder below a fresh one.
eq=$(realpath -m "$work/eq")
rm -rf "$eq"
mkdir -p "$eq/in"
cp "$work/syn/ref/$top.ref.v" "$eq/in/ref.v"
cp "$netlist" "$eq/in/net.v"
cp -r "$work/syn/stages" "$eq/in/st"
boxes=""
if [ -f "$work/syn/ref/$top.ref.v.boxes" ]; then
  cp "$work/syn/ref/$top.ref.v.boxes" "$eq/in/ref.v.boxes"
  boxes=", 'in/ref.v.boxes'"
fi

# Job
{
  echo "input_paths:"
  echo "  - ['in/ref.v'$boxes]"
  echo "  - ['in/net.v'$boxes]"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: [$(printf "'%s', " "$@" | sed 's/, $//')]"
  echo "mode: replace"
  if [ "${EQUIV_X_AS_ANY:-0}" = 1 ]; then
    echo "golden_x: dont_care"
  else
    echo "golden_x: free"
  fi
  echo "coarse_cells: true"
  echo "clock: ['i_clk']"
  echo "hints: ['in/st']"
  echo "threads: ${EQUIV_THREADS:-2}"
  echo "report_json: 'report.json'"
  echo "log_file: 'eqcheck.log'"
  echo "budget_wall_s: ${EQUIV_WALL_S:-1800}"
} > "$eq/job.yaml"

cd "$eq"
eqcheck --config job.yaml
