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
parallel="${JOBS:-$(nproc)}"
known_file="${KNOWN:-dv/top/known_failures.txt}"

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

run_one() {
  local case_name=$1 latency=$2 seed=$3
  local dir="$cases_dir/$case_name"
  local tag="lat${latency}_seed${seed}"
  local stem="$out_dir/$case_name/$tag"
  local build bin
  build=$(sed -n 's/^build=//p' "$dir/meta.txt")
  if [ "$build" = "default" ]; then bin=$default_bin; else bin=$minimal_bin; fi
  rm -f "$stem.dump" "$stem.mismatch" "$stem.result"
  # shellcheck disable=SC2046
  if timeout "$run_timeout" "$bin" $run_flags "+verilator+seed+$seed" +test=case "+case=$dir" \
    "+latency=$latency" "+seed=$seed" $(seed_flags "$seed") "+dump=$stem.dump" \
    "+mismatch=$stem.mismatch" >"$stem.log" 2>&1 && grep -q "checks, 0 failed" "$stem.log"; then
    echo pass >"$stem.result"
  else
    echo fail >"$stem.result"
  fi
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
for case_name in "${case_list[@]}"; do
  mkdir -p "$out_dir/$case_name"
  [ -f "$cases_dir/$case_name/meta.txt" ] || continue
  for run in $runs; do
    while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do wait -n; done
    run_one "$case_name" "${run%:*}" "${run#*:}" &
  done
done
wait

# RESULTS
pass=0
fail=0
known=0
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
      if [ "$(cat "$stem.result" 2>/dev/null)" = pass ]; then
        case_pass=$((case_pass + 1))
      else
        case_fail=$((case_fail + 1))
        same=0
        messages+="$case_name latency $latency seed $seed failed, see $stem.log"$'\n'
        messages+="$(grep -m6 -E "FAIL|Error|Assertion|line [0-9a-f]+:" "$stem.log")"$'\n'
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

if [ "$known" -gt 0 ]; then
  echo "$name: $pass passed, $fail failed, $known known issues"
else
  echo "$name: $pass passed, $fail failed"
fi
[ $fail -eq 0 ]
