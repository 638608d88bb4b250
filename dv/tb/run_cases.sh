#!/usr/bin/env bash
set -u
name=$1
default_bin=$2
minimal_bin=$3
cases_dir=$4
out_dir=$5
runs=$6
shift 6
explain="${EXPLAIN:-}"
run_flags="${RUN_FLAGS:-}"
run_timeout="${RUN_TIMEOUT:-3600}"
job_timeout="${JOB_TIMEOUT:-5000000}"
parallel="${JOBS:-$(nproc)}"
# More lists than simulations at once let the free simulator take the next list when the
# cases are of very different lengths, at the cost of one compile a list.
lists="${LISTS:-$parallel}"
known_file="${KNOWN:-dv/top/known_failures.txt}"
cov_dir="${COV_DIR:-}"
AFTER_CASE="${AFTER_CASE:-dma_roundtrip}"

mkdir -p "$out_dir"

# Backpressure patterns by seed. The third also interleaves read bursts of different IDs and
# raises the model's outstanding limits, so the master's own limits are checked.
seed_flags() {
  case $1 in
    1) echo "+stall=10" ;;
    2) echo "+stall=35" ;;
    *) echo "+stall=50 +interleave=1 +max_reads=64 +max_writes=16" ;;
  esac
}

is_known() {
  [ -f "$known_file" ] && grep -q "^$1\b" "$known_file"
}

# One simulation runs a list of cases at one latency and seed, because building the
# testbench takes far longer than most cases. Its log is split into one log per case. When
# the simulator stops inside a case, the cases from that one on run again in a new process,
# and a case that stops it twice is failed and skipped.
split_log() {
  local log=$1 list=$2
  local case_dir stem after
  while read -r case_dir stem after; do
    [ -f "$stem.result" ] || continue
    [ -s "$stem.log" ] && continue
    if [ ! -r "$log" ]; then
      echo "batch log $log is missing or unreadable" >"$stem.log"
      continue
    fi
    awk -v want="case $case_dir begins" '
      index($0, "] case ") && index($0, " begins") { inside = index($0, want) > 0 }
      inside' "$log" >"$stem.log"
  done <"$list"
}

# A pass result stands only when the case's own log is readable, reaches the end of the case
# with no failed check and holds no error, because assertions report only in the log.
log_passes() {
  local case_dir=$1 stem=$2
  [ -r "$stem.log" ] || return 1
  grep -q -F "case $case_dir ends, 0 failed checks" "$stem.log" || return 1
  ! grep -q -E "ERROR|%Error|Assertion" "$stem.log"
}

run_batch() {
  local bin=$1 latency=$2 seed=$3 list=$4
  local attempt=0 pending="$list" log stopped="" first
  while [ -s "$pending" ]; do
    attempt=$((attempt + 1))
    log="${list%.list}_$attempt.log"
    # Every simulator process writes its own coverage file, or the last one would overwrite the others.
    cov_flag=""
    if [ -n "$cov_dir" ]; then
      cov_flag="+verilator+coverage+file+$(mktemp -p "$cov_dir" --suffix=.dat batch.XXXXXX)"
    fi
    # shellcheck disable=SC2046,SC2086
    timeout "$run_timeout" "$bin" $run_flags $cov_flag "+verilator+seed+$seed" +test=cases "+list=$pending" \
      "+latency=$latency" "+seed=$seed" $(seed_flags "$seed") "+job_timeout=$job_timeout" \
      +max_cycles=4000000000 >"$log" 2>&1
    split_log "$log" "$pending"
    grep -v -F -f <(while read -r case_dir stem after; do [ -f "$stem.result" ] && echo "$stem "; done <"$pending") \
      "$pending" >"${list%.list}.rest" || true
    [ -s "${list%.list}.rest" ] || break
    read -r first stem after <"${list%.list}.rest"
    if [ "$first" = "$stopped" ]; then
      echo fail >"$stem.result"
      { echo "the simulator stopped twice in this case, see $log"; tail -5 "$log"; } >"$stem.log"
      tail -n +2 "${list%.list}.rest" >"${list%.list}.next"
    else
      cp "${list%.list}.rest" "${list%.list}.next"
    fi
    stopped=$first
    pending="${list%.list}.next.$attempt"
    mv "${list%.list}.next" "$pending"
  done
}

# CASE LIST
if [ $# -gt 0 ]; then
  case_list=("$@")
else
  case_list=()
  for meta in "$cases_dir"/*/meta.txt; do
    [ -f "$meta" ] && case_list+=("$(basename "$(dirname "$meta")")")
  done
fi
if [ ${#case_list[@]} -eq 0 ]; then
  echo "$name: no cases in $cases_dir"
  echo "$name: 0 passed, 1 failed"
  exit 1
fi

# RUNS
# A batch folder for every call, so that two calls in one build folder keep their logs apart.
mkdir -p "$out_dir/batches"
batch_dir=$(mktemp -d "$out_dir/batches/$(echo $runs | tr ' :' '_-').XXXXXX")
for run in $runs; do
  latency=${run%:*}
  seed=${run#*:}
  chunk=0
  for case_name in "${case_list[@]}"; do
    dir="$cases_dir/$case_name"
    mkdir -p "$out_dir/$case_name"
    [ -f "$dir/meta.txt" ] || continue
    stem="$out_dir/$case_name/lat${latency}_seed${seed}"
    rm -f "$stem.dump" "$stem.mismatch" "$stem.result" "$stem.log"
    # the minimal binary is for cases that turn an option of the build off
    build=$(sed -n 's/^build=//p' "$dir/meta.txt")
    if echo "$build" | grep -q -E "(dcache|saes|sh23)=0"; then kind=minimal; else kind=default; fi
    # a faulted job is followed by a clean one without a reset, or by the case's own follow-up
    after=-
    own_after=$(sed -n 's/^after=//p' "$dir/meta.txt")
    if [ -n "$own_after" ]; then
      after="$dir/$own_after"
    elif grep -q "^outcome=fault" "$dir/meta.txt"; then
      after="$cases_dir/$AFTER_CASE"
    fi
    echo "$dir $stem $after" >>"$batch_dir/${kind}_lat${latency}_seed${seed}_$((chunk % lists)).list"
    chunk=$((chunk + 1))
  done
done
for list in "$batch_dir"/*.list; do
  [ -f "$list" ] || continue
  list_name=$(basename "$list")
  if [ "${list_name%%_*}" = default ]; then bin=$default_bin; else bin=$minimal_bin; fi
  latency=${list_name#*_lat}
  latency=${latency%%_*}
  seed=${list_name#*_seed}
  seed=${seed%%_*}
  while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do wait -n; done
  run_batch "$bin" "$latency" "$seed" "$list" &
done
wait

# RESULTS
pass=0
fail=0
known=0
compared_cases=0
compared_runs=0
for case_name in "${case_list[@]}"; do
  dir="$cases_dir/$case_name"
  case_pass=0
  case_fail=0
  messages=""
  if [ ! -f "$dir/meta.txt" ]; then
    case_fail=1
    messages="$case_name: no meta.txt in $dir"
  else
    outcome=$(sed -n 's/^outcome=//p' "$dir/meta.txt")
    first_dump=""
    same=1
    for run in $runs; do
      latency=${run%:*}
      seed=${run#*:}
      stem="$out_dir/$case_name/lat${latency}_seed${seed}"
      result=$(cat "$stem.result" 2>/dev/null)
      if [ "$result" = pass ] && log_passes "$dir" "$stem"; then
        case_pass=$((case_pass + 1))
      else
        case_fail=$((case_fail + 1))
        same=0
        messages+="$case_name latency $latency seed $seed failed, see $stem.log"$'\n'
        if [ "$result" = pass ]; then
          messages+="the case reported a pass, but its log is missing, cut short or holds an error"$'\n'
        fi
        messages+="$(grep -m6 -E "FAIL|Error|ERROR|Assertion|line [0-9a-f]+:|missing" "$stem.log" 2>/dev/null)"$'\n'
        if [ -s "$stem.mismatch" ] && [ -n "$explain" ]; then
          messages+="$($explain "$dir" "$(cat "$stem.mismatch")" 2>&1 | head -3)"$'\n'
        fi
        continue
      fi
      if [ "$outcome" = "done" ]; then
        if [ -z "$first_dump" ]; then
          first_dump="$stem.dump"
        elif ! cmp -s "$first_dump" "$stem.dump"; then
          messages+="$case_name: memory written at latency $latency seed $seed differs from $first_dump"$'\n'
          same=0
        fi
      fi
    done
    # Passing runs of earlier calls on the same case files are compared too, so that a grid run
    # in parts still checks every pair of runs.
    if [ "$outcome" = "done" ] && [ "$same" -eq 1 ] && [ -n "$first_dump" ]; then
      runs_equal=0
      for other in "$out_dir/$case_name"/lat*_seed*.dump; do
        [ -f "$other" ] && [ "$other" -nt "$dir/meta.txt" ] || continue
        [ "$(cat "${other%.dump}.result" 2>/dev/null)" = pass ] && log_passes "$dir" "${other%.dump}" || continue
        if cmp -s "$first_dump" "$other"; then
          runs_equal=$((runs_equal + 1))
        else
          messages+="$case_name: memory written in $other differs from $first_dump"$'\n'
          same=0
        fi
      done
      if [ "$same" -eq 1 ]; then
        compared_cases=$((compared_cases + 1))
        compared_runs=$((compared_runs + runs_equal))
      fi
    fi
    if [ "$outcome" = "done" ] && [ "$same" -eq 1 ]; then
      case_pass=$((case_pass + 1))
    elif [ "$outcome" = "done" ]; then
      case_fail=$((case_fail + 1))
    fi
  fi

  if is_known "$case_name"; then
    if [ "$case_fail" -gt 0 ]; then
      known=$((known + case_fail))
      pass=$((pass + case_pass))
      echo "$case_name: known issue ($(grep -m1 "^$case_name\b" "$known_file" | cut -d' ' -f2-))"
      printf "%s" "$messages" | head -4
    else
      pass=$((pass + case_pass))
      echo "$case_name: listed as a known issue but passes"
    fi
  else
    pass=$((pass + case_pass))
    fail=$((fail + case_fail))
    printf "%s" "$messages"
  fi
done

echo "$name: written memory of $compared_cases completed cases equal over $compared_runs passing runs"
if [ "$known" -gt 0 ]; then
  echo "$name: $pass passed, $fail failed, $known known issues"
else
  echo "$name: $pass passed, $fail failed"
fi
[ $fail -eq 0 ]
