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
# eqcheck also refuses a port that is a single bit in one design and a vector
# of one bit ([0:0]) in the other, which a parameter of one element gives, so
# every port of one bit is written as a single bit in both copies and in the
# synthesis stages, which eqcheck otherwise leaves out as hints.
# EQUIV_RENAMES holds pairs OLD=NEW of name prefixes, for an instance that one
# version places in a generate loop of one element. eqcheck pairs the
# registers by name, and without the pairs a large unit gives no answer, so
# every copy, the stages included, takes the new prefix.
# EQUIV_TIED_OUTPUTS names outputs that one version has and ties to a
# constant. They are taken off both copies in the same way, with the pins that
# drive them left open in the netlist, and the run stops if the reference
# gives them anything but a constant.
# EQUIV_MODE names another mode than replace, and EQUIV_RESET the reset input
# and its active value (i_rst_n=0), which modes twoway and reset need.

set -euo pipefail

work=$(realpath -m "$1")
top=$2
old_list=$(realpath "$3")
new_list=$(realpath "$4")
shift 4
libs=("$@")
tools=$(dirname "$(realpath "$0")")

drop_unread_inputs() {
  python3 - "$1" ${EQUIV_UNREAD_INPUTS:-} << 'EOF'
import re
import sys

path, names = sys.argv[1], sys.argv[2:]
text = open(path).read()
for name in names:
    word = re.compile(r'\b' + re.escape(name) + r'\b')
    if not word.search(text):
        continue
    head_end = text.index(';', text.index('module ')) + 1
    head = re.sub(r',\s*' + re.escape(name) + r'\b', '', text[:head_end])
    body = re.sub(r'^\s*(input|wire)\s+' + re.escape(name) + r'\s*;\n', '',
                  text[head_end:], flags=re.M)
    text = head + body
    if word.search(text):
        sys.exit(f'{path}: {name} is read, not only declared')
open(path, 'w').write(text)
EOF
}

drop_tied_outputs() {
  python3 - "$1" ${EQUIV_TIED_OUTPUTS:-} << 'EOF'
import re
import sys

path, names = sys.argv[1], sys.argv[2:]
text = open(path).read()
for name in names:
    word = re.compile(r'\b' + re.escape(name) + r'\b')
    if not word.search(text):
        continue
    head_end = text.index(';', text.index('module ')) + 1
    head = re.sub(r',\s*' + re.escape(name) + r'\b', '', text[:head_end])
    body = re.sub(r'^\s*(output|wire)\s+(\[[0-9:]+\]\s*)?' + re.escape(name) + r'\s*;\n', '',
                  text[head_end:], flags=re.M)
    tie = re.compile(r'^\s*assign\s+' + re.escape(name) + r"\s*=\s*(.*);\n", re.M)
    for value in tie.findall(body):
        if not re.fullmatch(r"[0-9]+'[bhd][0-9a-fA-F_]+", value.strip()):
            sys.exit(f'{path}: {name} is given {value}, not a constant')
    body = tie.sub('', body)
    body = re.sub(r'\.(\w+)\(\s*' + re.escape(name) + r'(\s*\[[0-9]+\])?\s*\)', r'.\1()', body)
    text = head + body
    if word.search(text):
        sys.exit(f'{path}: {name} is read or driven by more than a constant')
open(path, 'w').write(text)
EOF
}

single_bit_ports() {
  python3 - "$1" << 'EOF'
import re
import sys

path = sys.argv[1]
text = open(path).read()
names = re.findall(r'^\s*(?:input|output)\s+\[0:0\]\s*(\w+)\s*;', text, flags=re.M)
for name in names:
    text = re.sub(r'^(\s*(?:input|output|wire)\s+)\[0:0\]\s*(' + name + r'\s*;)', r'\1\2', text,
                  flags=re.M)
    text = re.sub(r'\b' + name + r'\s*\[\s*0\s*\]', name, text)
    if re.search(r'\b' + name + r'\s*\[', text):
        sys.exit(f'{path}: {name} is still indexed')
open(path, 'w').write(text)
EOF
}

rename_prefixes() {
  python3 - "$1" ${EQUIV_RENAMES:-} << 'EOF'
import sys

path, pairs = sys.argv[1], sys.argv[2:]
text = open(path).read()
for pair in pairs:
    old, new = pair.split('=', 1)
    text = text.replace(old, new)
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
  single_bit_ports "$eq/in/ref.v"
  single_bit_ports "$eq/in/net.v"
  drop_unread_inputs "$eq/in/ref.v"
  drop_unread_inputs "$eq/in/net.v"
  for stage in "$eq"/in/st/*.v; do single_bit_ports "$stage"; done
  for copy in "$eq/in/ref.v" "$eq/in/net.v" "$eq"/in/st/*; do rename_prefixes "$copy"; done
  drop_tied_outputs "$eq/in/ref.v"
  drop_tied_outputs "$eq/in/net.v"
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
