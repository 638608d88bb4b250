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
gatesyn ref "${ref_args[@]}"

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
    echo "verilog_design1_top: '$top'"
    echo "verilog_design2_top: '$top'"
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
write_job rtl_synth "['in/ref.v', 'in/ref.v.boxes']" "['in/syn.v', 'in/ref.v.boxes']" "$golden_x" \
  "coarse_cells: true" "hints: ['in/stages']"
if [ ${#boxes[@]} -gt 0 ]; then
  write_job synth_routed "['in/syn.v', 'in/ref.v.boxes']" "['in/net.v', 'in/ref.v.boxes']" free
else
  write_job synth_routed "['in/syn.v']" "['in/net.v']" free
fi

first=0
run_job rtl_synth || first=$?
second=0
run_job synth_routed || second=$?
if [ "$first" -ne 0 ]; then
  exit "$first"
fi
exit "$second"
