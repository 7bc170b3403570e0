#!/usr/bin/env bash
# usage: run_tests.sh [--jobs N] [--build DIR] [--sims "sim verilator"] [--timeout SECONDS] [--no-coverage]
#                     --suite FILE_LIST TOP DUT TEST_LIST [--suite ...]
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
jobs=$(nproc)
build=$root/build/test
sims="sim verilator"
limit=${TEST_TIMEOUT:-600}
coverage=1
suites=()

# build defines of a test line's flags
config_defines() {
  case ",$1," in *,reduced,*) echo +define+CHL_REDUCED ;; esac
  case ",$1," in *,mdp0,*) echo +define+CHL_MDP_EN=0 ;; esac
  case ",$1," in *,coal0,*) echo +define+CHL_SB_COALESCE=0 ;; esac
  case ",$1," in *,small,*) echo +define+CHL_L1D_SMALL ;; esac
}

config_name() {
  local name=full
  case ",$1," in *,reduced,*) name=reduced ;; esac
  case ",$1," in *,mdp0,*) name=$name-mdp0 ;; esac
  case ",$1," in *,coal0,*) name=$name-coal0 ;; esac
  case ",$1," in *,small,*) name=$name-small ;; esac
  echo "$name"
}

# result of one run from its exit status and log
judge() {
  local name=$1 status=$2 log=$3 error_pattern=$4
  if [ "$status" = "not built" ]; then
    echo "not built"
  elif [ "$status" = timeout ]; then
    echo "timed out after ${limit}s"
  elif [ "$status" = 0 ] && grep -qx "TEST PASSED $name" "$log" && ! grep -q 'TEST FAILED' "$log"; then
    echo passed
  elif grep -q "TEST FAILED" "$log"; then
    echo "failed: $(grep -m1 'TEST FAILED' "$log" | sed "s/^.*TEST FAILED $name:* *//")"
  elif [ "$status" != 0 ] && grep -qE "$error_pattern" "$log"; then
    echo "failed: assertion"
  elif [ "$status" = 0 ]; then
    echo "crashed: no result line"
  elif [[ $status =~ ^[0-9]+$ ]]; then
    echo "crashed: exit $status"
  else
    echo "crashed: $status"
  fi
}

report() {
  local sim=$1 top=$2 name=$3 seed=$4 flags=$5 result=$6 label=$1
  [ "$sim" = sim ] && label=${SIM_NAME:-sim}
  printf '%-10s %-8s %-28s %6s %-16s %s\n' "$label" "$top" "$name" "$seed" "${flags:--}" "$result"
}

# one verilator run, called back through xargs
if [ "${1:-}" = --run-one ]; then
  shift
  top=$1 name=$2 seed=$3 flags=$4 dir=$5 binary=$6 limit=$7 coverage=$8
  mkdir -p "$dir"
  log=$dir/run.log
  arguments=(+TEST="$name" +SEED="$seed" +verilator+seed+"$seed")
  case ",$flags," in *,randinit,*) arguments+=(+verilator+rand+reset+2) ;; esac
  [ "$coverage" -eq 0 ] || arguments+=(+verilator+coverage+file+"$dir/coverage.dat")
  status=0
  if [ -x "$binary" ]; then
    (cd "$dir" && timeout "$limit" "$binary" "${arguments[@]}") > "$log" 2>&1 < /dev/null || status=$?
    [ "$status" -ne 124 ] || status=timeout
  else
    status="not built"
    : > "$log"
  fi
  result=$(judge "$name" "$status" "$log" 'Assertion failed')
  echo "$result" > "$dir/result"
  report verilator "$top" "$name" "$seed" "$flags" "$result"
  exit 0
fi

while [ $# -gt 0 ]; do
  case $1 in
    --jobs) jobs=$2; shift 2 ;;
    --build) build=$2; shift 2 ;;
    --sims) sims=$2; shift 2 ;;
    --timeout) limit=$2; shift 2 ;;
    --no-coverage) coverage=0; shift ;;
    --suite) suites+=("$2|$3|$4|$5"); shift 5 ;;
    *) echo "run_tests.sh: unknown argument $1" >&2; exit 2 ;;
  esac
done
[ "${#suites[@]}" -gt 0 ] || { echo "run_tests.sh: no suite given" >&2; exit 2; }
case $build in /*) ;; *) build=$PWD/$build ;; esac
for sim in $sims; do
  case $sim in
    verilator) command -v verilator > /dev/null || { echo "verilator is not on PATH" >&2; exit 2; } ;;
    sim)
      for variable in SIM_SEED SIM_RANDOM_STATE SIM_ERROR SIM_BATCH SIM_BATCH_OPTIONS SIM_BATCH_LOGS \
        SIM_BATCH_RECORDS SIM_BATCH_EXIT SIM_BATCH_TIMEOUT; do
        [ -n "${!variable:-}" ] || { echo "$variable is not set: run through make" >&2; exit 2; }
      done
      ;;
    *) echo "run_tests.sh: unknown simulator $sim" >&2; exit 2 ;;
  esac
done

# parse the lists
flag_words='known|randinit|reduced|mdp0|coal0|small'
runs=()
bad=0
declare -A builds=()
for suite in "${suites[@]}"; do
  IFS='|' read -r file_list top dut test_list <<< "$suite"
  file_list=$(cd "$(dirname "$file_list")" && pwd)/$(basename "$file_list")
  if [ ! -f "$file_list" ] || [ ! -f "$test_list" ]; then
    echo "missing ${file_list} or ${test_list}"
    bad=$((bad + 1))
    continue
  fi
  count=0
  while read -r line || [ -n "$line" ]; do
    line=${line%%$'\r'}
    case $line in '' | '#'*) continue ;; esac
    read -r name seed flags extra <<< "$line"
    if ! [[ $name =~ ^[A-Za-z0-9_]+$ && $seed =~ ^[0-9]+$ && -z ${extra:-} \
      && ${flags:-known} =~ ^($flag_words)(,($flag_words))*$ ]]; then
      echo "$test_list: cannot parse: $line"
      bad=$((bad + 1))
      continue
    fi
    config=$(config_name "${flags:-}")
    for sim in $sims; do
      dir=$build/$sim/$top/${name}_$seed${flags:+_${flags//,/_}}
      binary=-
      if [ "$sim" = verilator ]; then
        builds[$top-$config]="$file_list|$top|$config"
        binary=$build/verilator/$top-$config/V$top
      fi
      runs+=("$sim|$file_list|$top|$dut|$name|$seed|${flags:-}|$dir|$binary")
    done
    count=$((count + 1))
  done < "$test_list"
  if [ "$count" -eq 0 ]; then
    echo "$test_list: no test"
    bad=$((bad + 1))
  fi
done

# verilator builds, started first and run beside the other simulator
# the generated code is large, so it is compiled with little optimization
# The builds run at low priority because they have no time limit, while a run of the other simulator
# that waits for the processor can reach its own.
optimize=${VERILATOR_OPT:--O1}
make_flags="OPT_SLOW=-O0 OPT_FAST=$optimize OPT_GLOBAL=$optimize"
if command -v ccache > /dev/null; then
  make_flags="$make_flags OBJCACHE=ccache"
  export CCACHE_DIR=${CCACHE_DIR:-$build/ccache}
fi
coverage_options=()
[ "$coverage" -eq 0 ] || coverage_options=(--coverage-line --coverage-user)
verilate_one() {
  local file_list=$1 top=$2 config=$3 dir=$4 defines
  defines=($(config_defines "${config//-/,}"))
  mkdir -p "$dir"
  nice -n 10 verilator --main --exe --timing --assert -Wno-fatal --x-initial unique "${coverage_options[@]}" \
    --top-module "$top" --Mdir "$dir" -o "V$top" -F "$file_list" "${defines[@]}" > "$dir/build.log" 2>&1 < /dev/null
}

# Every build is verilated first, and one make then compiles them all, so that the compiles of all
# builds share the job slots instead of each build taking as many.
build_all() {
  local key file_list top config dir makefile=$build/verilator/builds.mk pids=() keys=() i
  mkdir -p "$build/verilator"
  for key in "${!builds[@]}"; do
    IFS='|' read -r file_list top config <<< "${builds[$key]}"
    dir=$build/verilator/$top-$config
    rm -f "$dir/V$top"
    verilate_one "$file_list" "$top" "$config" "$dir" &
    pids+=($!)
    keys+=("$key")
  done
  echo "all:" > "$makefile"
  for i in "${!pids[@]}"; do
    IFS='|' read -r file_list top config <<< "${builds[${keys[$i]}]}"
    dir=$build/verilator/$top-$config
    if wait "${pids[$i]}"; then
      printf 'all: %s\n%s:\n\t+$(MAKE) -C %s -f V%s.mk V%s %s >> %s/build.log 2>&1\n' \
        "$dir/V$top" "$dir/V$top" "$dir" "$top" "$top" "$make_flags" "$dir" >> "$makefile"
    fi
  done
  nice -n 10 make -k -j "$jobs" -f "$makefile" all > /dev/null 2>&1 < /dev/null || true
  for key in "${keys[@]}"; do
    IFS='|' read -r file_list top config <<< "${builds[$key]}"
    dir=$build/verilator/$top-$config
    [ -x "$dir/V$top" ] || echo "verilator build of $top ($config) failed, see $dir/build.log"
  done
}
build_all &
build_pid=$!

# the simulator runs each suite as one batch, which compiles every build of the suite once
# a row holds the options and plusargs of one run
run_batch() {
  local file_list=$1 top=$2 batch=$build/sim/$top/batch run row=0 status log
  local rows=() options random_state
  rm -rf "$batch"
  mkdir -p "$batch"
  for run in "${runs[@]}"; do
    IFS='|' read -r run_sim run_list run_top dut name seed flags dir binary <<< "$run"
    [ "$run_sim" = sim ] && [ "$run_list" = "$file_list" ] && [ "$run_top" = "$top" ] || continue
    rm -rf "$dir"
    mkdir -p "$dir"
    options="+TEST=$name +SEED=$seed $SIM_SEED $seed"
    case ",$flags," in
      *,randinit,*)
        printf -v random_state -- "$SIM_RANDOM_STATE" "$seed" "$dut"
        options="$options $random_state"
        ;;
    esac
    options="$options $(config_defines "$flags" | tr '\n' ' ')"
    echo "$options" >> "$batch/rows.txt"
    rows+=("$run")
  done
  [ "${#rows[@]}" -gt 0 ] || return 0

  printf -v options -- "$SIM_BATCH_OPTIONS" "$batch/rows.txt" "$batch/out" "$jobs" "$limit" "$limit"
  # the variables hold several words each
  (cd "$batch" && $SIM_BATCH $options -F "$file_list" --top "$top") > "$batch/batch.log" 2>&1 < /dev/null || true

  for run in "${rows[@]}"; do
    IFS='|' read -r run_sim run_list run_top dut name seed flags dir binary <<< "$run"
    log=$dir/run.log
    printf -v logs -- "$SIM_BATCH_LOGS" "$row" "$row"
    (cd "$batch/out" && cat $logs) > "$log" 2> /dev/null || true
    status=$(awk -v row="$row" '$1 == row { $1 = ""; sub(/^ /, ""); print; exit }' \
      "$batch/out/$SIM_BATCH_RECORDS" 2> /dev/null || true)
    case $status in
      "$SIM_BATCH_EXIT"*) status=${status#"$SIM_BATCH_EXIT"} ;;
      "$SIM_BATCH_TIMEOUT") status=timeout ;;
      "") status="no record, see $batch/batch.log" ;;
    esac
    result=$(judge "$name" "$status" "$log" "$SIM_ERROR")
    echo "$result" > "$dir/result"
    report sim "$top" "$name" "$seed" "$flags" "$result"
    row=$((row + 1))
  done
}

launch_verilator() {
  local run
  for run in "${runs[@]}"; do
    IFS='|' read -r run_sim file_list top dut name seed flags dir binary <<< "$run"
    [ "$run_sim" = verilator ] || continue
    rm -rf "$dir"
    printf '%s\0' "$top" "$name" "$seed" "$flags" "$dir" "$binary" "$limit" "$coverage"
  done | xargs -0 -r -n 8 -P "$jobs" "$0" --run-one || true
}

case " $sims " in
  *" sim "*)
    for suite in "${suites[@]}"; do
      IFS='|' read -r file_list top dut test_list <<< "$suite"
      file_list=$(cd "$(dirname "$file_list")" && pwd)/$(basename "$file_list")
      run_batch "$file_list" "$top"
    done
    ;;
esac
wait "$build_pid"
case " $sims " in *" verilator "*) launch_verilator ;; esac

# summary
passed=0
failed=$bad
known_failed=0
uncovered=()
for run in "${runs[@]}"; do
  IFS='|' read -r sim file_list top dut name seed flags dir binary <<< "$run"
  result=$(cat "$dir/result" 2> /dev/null || echo "no result")
  known=0
  case ",$flags," in *,known,*) known=1 ;; esac
  if [ "$result" = passed ]; then
    passed=$((passed + 1))
    [ "$known" -eq 1 ] && echo "known issue now passes: $name"
  elif [ "$known" -eq 1 ]; then
    known_failed=$((known_failed + 1))
  else
    failed=$((failed + 1))
  fi
  if [ "$sim" = verilator ] && [ "$coverage" -eq 1 ] && [ ! -s "$dir/coverage.dat" ]; then
    uncovered+=("${dir#"$build/"}")
  fi
done
if [ "${#uncovered[@]}" -gt 0 ]; then
  echo "no coverage.dat from ${#uncovered[@]} verilator runs: ${uncovered[*]}"
fi
echo "known issues: $known_failed runs failed as listed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
