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

# gatesyn packs stages with gzip beyond 60 MiB in one file or 400 MiB in all, and this eqcheck
# reads no packed stage. It then leaves the whole ladder out with only a note, so unpack them.
find "$work/in/stages" -name '*.gz' -exec gunzip {} +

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
# An index that can pass the end of an array reads as x in the reference, and the netlist gives any
# value there. The reference also writes an x constant ("x Const") as the unused default of each
# if-else chain that it turns into a parallel mux. With golden_x: free the check must prove every
# such x unreachable, so a reference with x findings is checked with dont_care unless EQ_GOLDEN_X
# names the setting.
golden_x=free
if grep -q '^x ' "$work/ref.found"; then
  golden_x=dont_care
  echo "equiv.sh: the reference has x findings:"
  grep '^x ' "$work/ref.found"
fi
golden_x=${EQ_GOLDEN_X:-$golden_x}
echo "equiv.sh: golden_x: $golden_x"

# EQ_RESET (such as "rst_n: 0") compares both designs from the end of that reset, held for
# EQ_RESET_CYCLES ticks, rather than from any power-up state of the netlist.
reset_line=""
if [ -n "${EQ_RESET:-}" ]; then
  reset_line="reset: {${EQ_RESET}}
reset_cycles: ${EQ_RESET_CYCLES:-2}"
  echo "equiv.sh: $reset_line"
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
${reset_line}
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: ${EQ_WALL_S:-1800}
budget_rss_gb: ${EQ_RSS_GB:-8}
threads: ${EQ_THREADS:-2}
report_json: 'report.json'
log_file: 'eqcheck.log'
EOF
echo "equiv.sh: job file:"
grep -v '^$' "$work/job.yaml"

# RUN
# Without budget_rss_gb the ladder of stages gets a share of whatever memory is free at the start.
# On a busy machine that share ran out, and eqcheck went on without the stages and ended undecided,
# so the budget is set to the memory held for the run (EQ_RSS_GB) and a dropped ladder is reported.
cd "$work"
status=0
eqcheck --config job.yaml || status=$?
if grep -q 'ladder left out' report.json 2>/dev/null; then
  echo "equiv.sh: the synthesis stages were left out of this proof:"
  grep -o '"hints":"[^"]*"' report.json
fi
exit $status
