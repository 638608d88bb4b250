#!/usr/bin/env bash
set -euo pipefail

work=$1
netlist=$2
stages=$3
filelist=$4
top=$5
params=$6
shift 6
libs=("$@")

# eqcheck refuses links and inputs in its own folder, so copies go one folder below.
rm -rf "$work"
mkdir -p "$work/in"
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"

# REFERENCE
ref_args=(--top "$top" -f "$filelist" -D BW_USE_MACROS -o "$work/in/ref.v" --findings "$work/ref.found")
for param in $params; do
  ref_args+=(-G "$param")
done
for lib in "${libs[@]}"; do
  ref_args+=(--lib "$lib")
done
gatesyn ref "${ref_args[@]}"

# JOB
lib_list=$(printf "'%s', " "${libs[@]}")
cat > "$work/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: ${EQ_WALL_S:-1800}
report_json: 'report.json'
log_file: 'eqcheck.log'
EOF

cd "$work"
eqcheck --config job.yaml
