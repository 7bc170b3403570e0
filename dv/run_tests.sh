#!/usr/bin/env bash
# usage: run_tests.sh [--jobs N] [--build DIR] [--sims "sim verilator"] [--timeout SECONDS]
#                     --suite FILE_LIST TOP DUT TEST_LIST [--suite ...]
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
jobs=$(nproc)
build=$root/build/test
sims="sim verilator"
limit=${TEST_TIMEOUT:-600}
suites=()

# build defines of a test line's flags
config_defines() {
  case ",$1," in *,reduced,*) echo +define+CHL_REDUCED ;; esac
  case ",$1," in *,mdp0,*) echo +define+CHL_MDP_EN=0 ;; esac
  case ",$1," in *,coal0,*) echo +define+CHL_SB_COALESCE=0 ;; esac
}

config_name() {
  local name=full
  case ",$1," in *,reduced,*) name=reduced ;; esac
  case ",$1," in *,mdp0,*) name=$name-mdp0 ;; esac
  case ",$1," in *,coal0,*) name=$name-coal0 ;; esac
  echo "$name"
}

# one run of one test, called back through xargs
if [ "${1:-}" = --run-one ]; then
  shift
  sim=$1 list=$2 top=$3 dut=$4 name=$5 seed=$6 flags=$7 dir=$8 binary=$9 limit=${10}
  mkdir -p "$dir"
  log=$dir/run.log
  plusargs=(+TEST="$name" +SEED="$seed")
  status=0

  if [ "$sim" = verilator ]; then
    extra=(+verilator+seed+"$seed" +verilator+coverage+file+"$dir/coverage.dat")
    case ",$flags," in *,randinit,*) extra+=(+verilator+rand+reset+2) ;; esac
    if [ -x "$binary" ]; then
      (cd "$dir" && timeout "$limit" "$binary" "${plusargs[@]}" "${extra[@]}") \
        > "$log" 2>&1 < /dev/null || status=$?
    else
      status=-1
    fi
    error_pattern='Assertion failed'
  else
    # the simulator variables hold several words each
    command=($SIM $SIM_SEED "$seed")
    case ",$flags," in
      *,randinit,*)
        printf -v random_state -- "$SIM_RANDOM_STATE" "$seed" "$dut"
        command+=($random_state)
        ;;
    esac
    command+=($(config_defines "$flags"))
    (cd "$dir" && timeout "$limit" "${command[@]}" -F "$list" --top "$top" "${plusargs[@]}") \
      > "$log" 2>&1 < /dev/null || status=$?
    error_pattern=$SIM_ERROR
  fi

  if [ "$status" -eq -1 ]; then
    result="not built"
  elif [ "$status" -eq 124 ]; then
    result="timed out after ${limit}s"
  elif [ "$status" -eq 0 ] && grep -qx "TEST PASSED $name" "$log" && ! grep -q 'TEST FAILED' "$log"; then
    result=passed
  elif grep -q "TEST FAILED" "$log"; then
    result="failed: $(grep -m1 'TEST FAILED' "$log" | sed "s/^.*TEST FAILED $name:* *//")"
  elif [ "$status" -ne 0 ] && grep -qE "$error_pattern" "$log"; then
    result="failed: assertion"
  elif [ "$status" -eq 0 ]; then
    result="crashed: no result line"
  else
    result="crashed: exit $status"
  fi
  echo "$result" > "$dir/result"
  label=$sim
  [ "$sim" = sim ] && label=${SIM_NAME:-sim}
  printf '%-10s %-8s %-28s %6s %-16s %s\n' "$label" "$top" "$name" "$seed" "${flags:--}" "$result"
  exit 0
fi

while [ $# -gt 0 ]; do
  case $1 in
    --jobs) jobs=$2; shift 2 ;;
    --build) build=$2; shift 2 ;;
    --sims) sims=$2; shift 2 ;;
    --timeout) limit=$2; shift 2 ;;
    --suite) suites+=("$2|$3|$4|$5"); shift 5 ;;
    *) echo "run_tests.sh: unknown argument $1" >&2; exit 2 ;;
  esac
done
[ "${#suites[@]}" -gt 0 ] || { echo "run_tests.sh: no suite given" >&2; exit 2; }
case $build in /*) ;; *) build=$PWD/$build ;; esac
for sim in $sims; do
  case $sim in
    verilator) command -v verilator > /dev/null || { echo "verilator is not on PATH" >&2; exit 2; } ;;
    sim) [ -n "${SIM:-}" ] || { echo "SIM is not set: run through make" >&2; exit 2; } ;;
    *) echo "run_tests.sh: unknown simulator $sim" >&2; exit 2 ;;
  esac
done

# parse the lists
flag_words='known|randinit|reduced|mdp0|coal0'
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
optimize=${VERILATOR_OPT:--O1}
make_flags="OPT_SLOW=-O0 OPT_FAST=$optimize OPT_GLOBAL=$optimize"
if command -v ccache > /dev/null; then
  make_flags="$make_flags OBJCACHE=ccache"
  export CCACHE_DIR=${CCACHE_DIR:-$build/ccache}
fi
build_one() {
  local file_list=$1 top=$2 config=$3 dir=$4 defines
  defines=($(config_defines "${config//-/,}"))
  mkdir -p "$dir"
  verilator --binary --timing --assert -Wno-fatal --x-initial unique -j "$jobs" \
    --coverage-line --coverage-user \
    --top-module "$top" --Mdir "$dir" -o "V$top" -F "$file_list" "${defines[@]}" \
    -MAKEFLAGS "$make_flags" > "$dir/build.log" 2>&1 < /dev/null ||
    echo "verilator build of $top ($config) failed, see $dir/build.log"
}
pids=()
for key in "${!builds[@]}"; do
  IFS='|' read -r file_list top config <<< "${builds[$key]}"
  rm -f "$build/verilator/$top-$config/V$top"
  build_one "$file_list" "$top" "$config" "$build/verilator/$top-$config" &
  pids+=($!)
done

launch() {
  local sim=$1 run
  for run in "${runs[@]}"; do
    IFS='|' read -r run_sim file_list top dut name seed flags dir binary <<< "$run"
    [ "$run_sim" = "$sim" ] || continue
    rm -rf "$dir"
    printf '%s\0' "$sim" "$file_list" "$top" "$dut" "$name" "$seed" "$flags" "$dir" "$binary" "$limit"
  done | xargs -0 -r -n 10 -P "$jobs" "$0" --run-one || true
}

for sim in $sims; do
  [ "$sim" = verilator ] || launch "$sim"
done
for pid in "${pids[@]}"; do
  wait "$pid"
done
case " $sims " in *" verilator "*) launch verilator ;; esac

# summary
passed=0
failed=$bad
known_failed=0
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
done
echo "known issues: $known_failed runs failed as listed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
