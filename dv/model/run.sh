#!/usr/bin/env bash
# usage: run.sh [build folder]
set -u

here=$(cd "$(dirname "$0")" && pwd)
out=${1:-build/model}
limit=300
status=0

mkdir -p "$out" || exit 1

# model name and the options its verifier is generated with
models=(
  "chl_msg --deadlock-detection stuck --pack-state off"
  "chl_pipe --deadlock-detection stuttering --pack-state off"
  "chl_l1d_msg --deadlock-detection stuck --pack-state off"
)

for entry in "${models[@]}"; do
  read -r name options <<<"$entry"
  log="$out/$name.log"

  if ! rumur $options --output "$out/$name.c" "$here/$name.m" >"$out/$name.rumur.log" 2>&1; then
    echo "model $name: FAIL cannot generate the verifier (see $out/$name.rumur.log)"
    status=1
    continue
  fi
  if ! cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread >"$out/$name.cc.log" 2>&1; then
    echo "model $name: FAIL cannot compile the verifier (see $out/$name.cc.log)"
    status=1
    continue
  fi

  start=$(date +%s)
  timeout "$limit" "$out/$name" >"$log" 2>&1
  rc=$?
  seconds=$(( $(date +%s) - start ))
  states=$(sed -n 's/^[[:space:]]*\([0-9][0-9]*\) states, .*/\1/p' "$log" | tail -n 1)

  if [ "$rc" -eq 124 ]; then
    echo "model $name: FAIL timeout after ${limit} s (see $log)"
    status=1
  elif [ "$rc" -eq 0 ] && grep -q "No error found" "$log" && [ -n "$states" ]; then
    echo "model $name: PASS states=$states seconds=$seconds"
  else
    reason=$(grep -A2 "error trace for the error" "$log" | sed -n '3s/^[[:space:]]*//p')
    [ -n "$reason" ] || reason=$(grep -m1 "not hit" "$log" | sed 's/^[[:space:]]*//')
    [ -n "$reason" ] || reason="exit code $rc"
    echo "model $name: FAIL $reason (see $log)"
    status=1
  fi
done

exit "$status"
