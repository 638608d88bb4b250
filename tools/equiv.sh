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
# An x constant ("x Const") is what the reference writes as the unused default of every if-else
# chain that it turns into a parallel mux, and it passes under golden_x: free unless it can reach a
# compare point. An index that can pass the end of an array also reads as x, and the netlist gives
# any value there. With golden_x: free the check must first prove every such read unreachable,
# which left bw_dma undecided at its budget when it had one, so only a reference with x findings
# of another kind is checked with dont_care.
golden_x=free
if grep '^x ' "$work/ref.found" | grep -v -q '^x Const in '; then
  golden_x=dont_care
  echo "equiv.sh: the reference has x findings other than if-else defaults, golden_x: dont_care:"
  grep '^x ' "$work/ref.found"
else
  echo "equiv.sh: golden_x: free"
fi
lib_list=$(printf "'%s', " "${libs[@]}")
cat > "$work/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: ${EQ_WALL_S:-1800}
threads: ${EQ_THREADS:-2}
report_json: 'report.json'
log_file: 'eqcheck.log'
EOF

cd "$work"
eqcheck --config job.yaml
