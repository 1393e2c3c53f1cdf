#!/usr/bin/env bash
# ============================================================================
# equiv_split.sh : eqcheck of a reworked RTL against an earlier one
# ============================================================================

# Arguments: WORK_DIR TOP OLD_LIST NEW_LIST LIBERTY...
# eqcheck takes only a netlist as its candidate, so the two RTL versions are
# never compared directly. Each is synthesized, and each netlist is proved
# against the reference of the other version, which checks both directions
# of mode replace.
# EQUIV_UNREAD_INPUTS names inputs that one version has and never reads.
# eqcheck refuses a port that the other design lacks (unmatched-top-ports),
# so they are taken off the copies of both files, and the run stops if
# anything but their declarations names them.
# EQUIV_TIED_OUTPUTS names outputs that one version adds and ties to a
# constant. They leave the port lists of both copies and stay as wires, and
# the run stops unless the reference of that version assigns them 1'h0 or
# 1'h1.

set -euo pipefail

work=$(realpath -m "$1")
top=$2
old_list=$(realpath "$3")
new_list=$(realpath "$4")
shift 4
libs=("$@")
tools=$(dirname "$(realpath "$0")")

drop_added_ports() {
  python3 - "$1" "$2" "${EQUIV_UNREAD_INPUTS:-}" "${EQUIV_TIED_OUTPUTS:-}" << 'EOF'
import re
import sys

path, kind, inputs, outputs = sys.argv[1], sys.argv[2], sys.argv[3].split(), sys.argv[4].split()
text = open(path).read()
ranged = r'\s+(\[[^\]]*\]\s*)?'


def split_head(text):
    head_end = text.index(';', text.index('module ')) + 1
    return text[:head_end], text[head_end:]


def drop_from_head(head, name):
    return re.sub(r',\s*' + re.escape(name) + r'\b', '', head)


for name in inputs:
    word = re.compile(r'\b' + re.escape(name) + r'\b')
    if not word.search(text):
        continue
    head, body = split_head(text)
    body = re.sub(r'^\s*(input|wire)' + ranged + re.escape(name) + r'\s*;\n', '', body,
                  flags=re.M)
    text = drop_from_head(head, name) + body
    if word.search(text):
        sys.exit(f'{path}: {name} is read, not only declared')

for name in outputs:
    word = re.compile(r'\b' + re.escape(name) + r'\b')
    if not word.search(text):
        continue
    head, body = split_head(text)
    if kind == 'ref':
        tie = re.compile(r'^\s*assign\s+' + re.escape(name) + r"\s*=\s*1'h[01]\s*;", re.M)
        if not tie.search(body):
            sys.exit(f'{path}: {name} is not tied to a constant')
    declared = re.compile(r'^(\s*)output' + ranged + re.escape(name) + r'\s*;\n', re.M)
    wire = re.compile(r'^\s*wire' + ranged + re.escape(name) + r'\s*;', re.M)
    if wire.search(body):
        body = declared.sub('', body)
    else:
        body = declared.sub(lambda m: m.group(1) + 'wire ' + (m.group(2) or '') + name + ';\n',
                            body)
    text = drop_from_head(head, name) + body
open(path, 'w').write(text)
EOF
}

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
  drop_added_ports "$eq/in/ref.v" ref
  drop_added_ports "$eq/in/net.v" net
  {
    echo "input_paths: ['in/ref.v', 'in/net.v']"
    echo "verilog_design1_top: '$top'"
    echo "verilog_design2_top: '$top'"
    echo "liberty_files: [$(printf "'%s', " "${libs[@]}" | sed 's/, $//')]"
    echo "mode: replace"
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
