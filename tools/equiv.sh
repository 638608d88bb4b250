#!/usr/bin/env bash
set -euo pipefail

work=$1
netlist=$2
synthesized=$3
stages=$4
filelist=$5
top=$6
params=$7
shift 7
libs=("$@")

# eqcheck refuses links and inputs in its own folder, so copies go one folder below.
rm -rf "$work"
mkdir -p "$work/in"
cp "$netlist" "$work/in/net.v"
cp "$synthesized" "$work/in/syn.v"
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

# EQ_BLACKBOX names the elements that a parent places as macros. They are boxes in the reference,
# and the ports that ref.v.boxes declares for them stand in for the macros in both netlists, so
# each is compared at its pins. The element's own layout has its own proof.
boxes=()
for box in ${EQ_BLACKBOX:-}; do
  ref_args+=(--blackbox "$box")
  boxes+=("$box")
done
# EQ_APART names modules that synthesis kept with their ports. Each is proved apart against its own
# reference, and the top with them as boxes on both sides, because the flat proof of bw_ggu_pipe
# got no answer: its stages were too large for the ladder.
apart=(${EQ_APART:-})
for module in "${apart[@]}"; do
  ref_args+=(--blackbox "$module")
done
gatesyn ref "${ref_args[@]}"
candidate_top=in/syn.v
if [ ${#apart[@]} -gt 0 ]; then
  python3 "$(dirname "$0")/split_kept.py" "$work/in/syn.v" "$work/in/ref.v" "$work/in/ref.v.boxes" \
    "$work/in" "$top"
  candidate_top=in/top.v
fi

# The stages of a parent's synthesis instantiate the boxes without declaring them, and eqcheck then
# leaves the whole ladder out ("bw_mx_pe is defined nowhere"). Each stage file named by the ladder or
# the hints gets the declarations of ref.v.boxes, once.
if [ ${#boxes[@]} -gt 0 ]; then
  stage_files=$( (awk '$1 == "stage" {print $3}' "$work/in/stages/ladder.txt"; \
    awk '$1 == "middle" {print $3}' "$work/in/stages/hints.lec") 2>/dev/null | sort -u)
  for file in $stage_files; do
    if [ -f "$work/in/stages/$file" ]; then
      grep -v '^/\* generated-by' "$work/in/ref.v.boxes" >> "$work/in/stages/$file"
    fi
  done
fi

# SETTINGS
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

# EQ_RESET (such as "rst_n: 0") compares both designs from the end of that reset, held for
# EQ_RESET_CYCLES ticks, rather than from any power-up state of the netlist.
reset_line=""
if [ -n "${EQ_RESET:-}" ]; then
  reset_line="reset: {${EQ_RESET}}
reset_cycles: ${EQ_RESET_CYCLES:-2}"
fi
lib_list=$(printf "'%s', " "${libs[@]}")

# $1 job name, $2 golden, $3 candidate, $4 golden_x, then further lines of the job
write_job() {
  local name=$1 golden=$2 candidate=$3 unknowns=$4
  shift 4
  {
    echo "input_paths:"
    echo "  - $golden"
    echo "  - $candidate"
    echo "verilog_design1_top: '${golden_top:-$top}'"
    echo "verilog_design2_top: '${candidate_top_name:-$top}'"
    echo "liberty_files: [${lib_list%, }]"
    echo "mode: replace"
    echo "golden_x: $unknowns"
    [ -n "$reset_line" ] && echo "$reset_line"
    for line in "$@"; do
      echo "$line"
    done
    echo "clock: ['clk']"
    echo "budget_wall_s: ${EQ_WALL_S:-1800}"
    echo "budget_rss_gb: ${EQ_RSS_GB:-8}"
    echo "threads: ${EQ_THREADS:-2}"
    echo "report_json: '$name.json'"
    echo "log_file: '$name.log'"
  } > "$work/$name.yaml"
  echo "equiv.sh: job $name:"
  cat "$work/$name.yaml"
}

# The ladder of stages gets a share of the memory budget. Without budget_rss_gb eqcheck picks the
# budget itself, and on bw_dma the ladder passed its share, so eqcheck went on without the stages
# and ended undecided. The budget is set to the memory held for the run (EQ_RSS_GB), and a dropped
# ladder is reported.
run_job() {
  local name=$1 status=0
  (cd "$work" && eqcheck --config "$name.yaml") || status=$?
  echo "$status" > "$work/$name.rc"
  if grep -q '"hints":"[^"]*ladder' "$work/$name.json" 2>/dev/null; then
    echo "equiv.sh: the synthesis stages were not fully used in job $name:"
    grep -o '"hints":"[^"]*"' "$work/$name.json"
  fi
  echo "equiv.sh: job $name ended with exit code $status"
  return "$status"
}

# JOBS
# The stages lead from the RTL to the synthesized netlist, and the router drops registers that
# drive nothing, such as the 512 bits of u_st.prev_word in bw_dma. Against the routed netlist the
# checker has to explain each missing bit through the stages, which left bw_dma undecided. So the
# RTL is proved against the synthesized netlist with the stages, and that netlist against the
# routed one, where registers pair by name. Both jobs must pass.
write_job rtl_synth "['in/ref.v', 'in/ref.v.boxes']" "['$candidate_top', 'in/ref.v.boxes']" "$golden_x" \
  "coarse_cells: true" "hints: ['in/stages']"
if [ ${#boxes[@]} -gt 0 ]; then
  write_job synth_routed "['in/syn.v', 'in/ref.v.boxes']" "['in/net.v', 'in/ref.v.boxes']" free
else
  write_job synth_routed "['in/syn.v']" "['in/net.v']" free
fi

# Each kept module against the reference of its module at the parameters of its place, without
# the stages, which name the flat design.
apart_status=0
while IFS=$'\t' read -r -u 3 box module params; do
  [ -n "$box" ] || continue
  module_args=(--top "$module" -f "$filelist" -D BW_USE_MACROS -o "$work/in/ref_$box.v" --findings "$work/ref_$box.found")
  for param in $params; do
    module_args+=(-G "$param")
  done
  for lib in "${libs[@]}"; do
    module_args+=(--lib "$lib")
  done
  gatesyn ref "${module_args[@]}"
  module_x=free
  if grep -q '^x ' "$work/ref_$box.found"; then
    module_x=dont_care
    echo "equiv.sh: the reference of $box has x findings:"
    grep '^x ' "$work/ref_$box.found"
  fi
  golden_top=$module candidate_top_name=$box write_job "apart_$box" "['in/ref_$box.v']" "['in/apart_$box.v']" \
    "${EQ_GOLDEN_X:-$module_x}" "coarse_cells: true"
  run_job "apart_$box" || apart_status=$?
done 3< <(cat "$work/in/apart.txt" 2>/dev/null)

first=0
run_job rtl_synth || first=$?
second=0
run_job synth_routed || second=$?
if [ "$first" -ne 0 ]; then
  exit "$first"
fi
if [ "$apart_status" -ne 0 ]; then
  exit "$apart_status"
fi
exit "$second"
