#!/usr/bin/env bash
# Proves a synthesized or routed netlist equal to the RTL of its top.
# usage: equiv.sh TOP FILELIST NETLIST STAGES_DIR WORK_DIR "CLOCKS" "LIBS" BUDGET_S ["PARAMS" ["BOXES"]]
# PARAMS holds NAME=VALUE words for parameters of the top, and BOXES names
# modules (the macros' simulation models) that the reference keeps as black
# boxes, compared at their pins. The exit status is eqcheck's: 0 equal,
# anything else fails.
set -euo pipefail

if [ $# -lt 8 ] || [ $# -gt 10 ]; then
  echo "usage: equiv.sh TOP FILELIST NETLIST STAGES_DIR WORK_DIR CLOCKS LIBS BUDGET_S [PARAMS [BOXES]]" >&2
  exit 5
fi
top=$1
filelist=$2
netlist=$3
stages=$4
work=$5
clocks=($6)
libs=($7)
budget=$8
params=(${9:-})
boxes=(tmw_clk_gate ${10:-})

# eqcheck refuses inputs in its working folder and paths through symbolic
# links, so the inputs go one folder below a real working folder.
rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"

# REFERENCE
ref_options=()
for lib in "${libs[@]}"; do
  ref_options+=(--lib "$lib")
done
for box in "${boxes[@]}"; do
  ref_options+=(--blackbox "$box")
done
for parameter in "${params[@]}"; do
  ref_options+=(-G "$parameter")
done
gatesyn ref --top "$top" "${ref_options[@]}" \
  -o "$work/in/ref.v" --findings "$work/in/ref.found" -f "$filelist"

# An x of the reference (such as a read past the end of a RAM that is not a
# power of two deep) may take any value in the netlist.
golden_x=free
if grep -Eq '^(x|undriven|full_case|parallel_case) ' "$work/in/ref.found"; then
  golden_x=dont_care
fi

# With several clocks, pulses and crossings are left to the timing checks.
control_rule=""
if [ ${#clocks[@]} -gt 1 ]; then
  control_rule="control_rule: off"
fi

# JOB
quoted_libs=$(printf "'%s', " "${libs[@]}")
quoted_clocks=$(printf "'%s', " "${clocks[@]}")
cat > "$work/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${quoted_libs%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: [${quoted_clocks%, }]
hints: ['in/stages']
budget_wall_s: $budget
report_json: 'report.json'
log_file: 'eqcheck.log'
$control_rule
EOF

cd "$work"
status=0
eqcheck --config job.yaml || status=$?
echo "equivalence $top: exit $status (golden_x $golden_x)"
exit $status
