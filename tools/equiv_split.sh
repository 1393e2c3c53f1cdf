#!/usr/bin/env bash
# ============================================================================
# equiv_split.sh : eqcheck of a reworked RTL against an earlier one
# ============================================================================

# Arguments: WORK_DIR TOP OLD_LIST NEW_LIST LIBERTY...
# eqcheck takes only a netlist as its candidate, so the two RTL versions are
# never compared directly. Each is synthesized, and each netlist is proved
# against the reference of the other version, which checks both directions
# of mode replace. EQUIV_MODE names another mode, and EQUIV_RESET the reset
# input and its active value (i_rst_n=0), which modes twoway and reset need.

set -euo pipefail

work=$(realpath -m "$1")
top=$2
old_list=$(realpath "$3")
new_list=$(realpath "$4")
shift 4
libs=("$@")
tools=$(dirname "$(realpath "$0")")

rm -rf "$work"
mkdir -p "$work"

# Netlist, reference and stages of each version
for version in old new; do
  list_var=${version}_list
  SYNTH_LIBS="${libs[*]}" SYNTH_DONT_USE="${SYNTH_DONT_USE:-}" SYNTH_RESET=i_rst_n \
    SYNTH_FAIL_ON_SLACK=0 SYNTH_REFERENCE=1 SYNTH_THREADS="${EQUIV_THREADS:-2}" \
    gatesyn "$tools/synth.tcl" "$top" "${!list_var}" "${SYNTH_SDC:-syn/hsd_top.sdc}" \
    "$work/$version" > "$work/$version.synth.log" 2>&1
done

# Each netlist against the other reference
status=0
for pair in new:old old:new; do
  netlist=${pair%%:*}
  golden=${pair#*:}
  eq="$work/eq_${netlist}_net"
  mkdir -p "$eq/in"
  cp "$work/$golden/ref/$top.ref.v" "$eq/in/ref.v"
  cp "$work/$netlist/$top.v" "$eq/in/net.v"
  cp -r "$work/$netlist/stages" "$eq/in/st"
  {
    echo "input_paths: ['in/ref.v', 'in/net.v']"
    echo "verilog_design1_top: '$top'"
    echo "verilog_design2_top: '$top'"
    echo "liberty_files: [$(printf "'%s', " "${libs[@]}" | sed 's/, $//')]"
    echo "mode: ${EQUIV_MODE:-replace}"
    if [[ -n ${EQUIV_RESET:-} ]]; then
      echo "reset: {${EQUIV_RESET%%=*}: ${EQUIV_RESET#*=}}"
      echo "reset_cycles: ${EQUIV_RESET_CYCLES:-2}"
    fi
    echo "golden_x: free"
    echo "coarse_cells: true"
    echo "clock: ['i_clk']"
    echo "hints: ['in/st']"
    echo "threads: ${EQUIV_THREADS:-2}"
    echo "report_json: 'report.json'"
    echo "log_file: 'eqcheck.log'"
    echo "budget_wall_s: ${EQUIV_WALL_S:-1800}"
  } > "$eq/job.yaml"
  if (cd "$eq" && eqcheck --config job.yaml > run.log 2>&1); then
    echo "$top: $netlist netlist equal to the $golden RTL"
  else
    echo "$top: $netlist netlist against the $golden RTL failed (exit $?, $eq/eqcheck.log)"
    status=1
  fi
done
exit $status
