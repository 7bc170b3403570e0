#!/usr/bin/env bash
# usage: run.sh [--jobs N] [--build DIR] [--sim verilator|sim] [--table FILE] [ID...]
# Runs every row of mutants.tsv whose unit is enabled in units.txt, or the rows named, in
# Verilator unless another simulator is named. A row runs in the testbench of its unit's block.
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=$here/mutants.tsv
units=$here/units.txt
jobs=$(nproc)
build=$root/build/mutants
sim=verilator
only=()

# testbench of each block: file list, top, unit, test list and the flag of its faster build
suite_of() {
  case $1 in
    lsq) echo dv/tb.f tb chl_lsq dv/tests/tests.txt reduced ;;
    l1d) echo dv/cache/cache.f tb_cache chl_l1d dv/cache/tests.txt small ;;
    *) return 1 ;;
  esac
}

# one fault: copy, edit, build and run its test, then print the outcome
if [ "${1:-}" = --one ]; then
  shift
  id=$1 file=$2 line=$3 test=$4 old=$5 new=$6 dir=$7 build_jobs=$8 sim=$9 block=${10}
  read -r file_list top dut tests fast <<< "$(suite_of "$block")"
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$root/rtl" "$root/dv" "$dir/"
  rm -rf "$dir/dv/mutants"

  # the line that holds the old text, nearest to where it was drawn
  if [ "$id" != baseline ]; then
    target=$(awk -v old="$old" -v line="$line" '
      { text = $0; gsub(/^[ \t]+|[ \t]+$/, "", text) }
      text == old { distance = NR > line ? NR - line : line - NR
                    if (best == "" || distance < best_distance) { best = NR; best_distance = distance } }
      END { print best }' "$dir/$file")
    if [ -z "$target" ]; then
      echo "line gone" > "$dir/outcome"
      exit 0
    fi
    NEW=$new TARGET=$target perl -i -pe \
      'if ($. == $ENV{TARGET}) { my ($indent) = /^(\s*)/; $_ = "$indent$ENV{NEW}\n" }' "$dir/$file"
  fi

  # the reduced or small build where the list has one, because it builds faster
  entry=$(awk -v test="$test" -v fast="$fast" '$1 == test && $3 ~ fast { print; exit }' "$root/$tests")
  [ -n "$entry" ] || entry=$(awk -v test="$test" '$1 == test { print; exit }' "$root/$tests")
  if [ -z "$entry" ]; then
    echo "test $test not in $tests" > "$dir/outcome"
    exit 0
  fi
  echo "$entry" | sed 's/\bknown\b,\?//; s/,$//' > "$dir/test.txt"
  TEST_TIMEOUT=${TEST_TIMEOUT:-300} VERILATOR_OPT=-O0 "$dir/dv/run_tests.sh" --sims "$sim" --no-coverage \
    --jobs "$build_jobs" --build "$dir/build" --suite "$dir/$file_list" "$top" "$dut" "$dir/test.txt" \
    > "$dir/run.log" 2>&1 || true
  result=$(cat "$dir"/build/"$sim"/"$top"/*/result 2> /dev/null || true)
  case $result in
    passed) echo survived > "$dir/outcome" ;;
    failed*) echo "killed (${result#failed: })" > "$dir/outcome" ;;
    "not built") echo "does not build" > "$dir/outcome" ;;
    "") echo "no result, see run.log" > "$dir/outcome" ;;
    *) echo "survived ($result)" > "$dir/outcome" ;;
  esac
  exit 0
fi

while [ $# -gt 0 ]; do
  case $1 in
    --jobs) jobs=$2; shift 2 ;;
    --build) build=$2; shift 2 ;;
    --sim) sim=$2; shift 2 ;;
    --table) table=$(realpath -m "$2"); shift 2 ;;
    -*) echo "run.sh: unknown option $1" >&2; exit 2 ;;
    *) only+=("$1"); shift ;;
  esac
done
case $build in /*) ;; *) build=$PWD/$build ;; esac
for file in "$table" "$units"; do
  [ -f "$file" ] || { echo "run.sh: $file is missing" >&2; exit 2; }
done

# units and their blocks
declare -A enabled=() block_of=()
while read -r unit _ state unit_block _; do
  case $unit in '' | '#'*) continue ;; esac
  suite=$(suite_of "$unit_block") || { echo "run.sh: unit $unit has no block" >&2; exit 2; }
  read -r _ _ _ tests _ <<< "$suite"
  [ -f "$root/$tests" ] || { echo "run.sh: $tests is missing" >&2; exit 2; }
  block_of[$unit]=$unit_block
  [ "$state" = yes ] && enabled[$unit]=1
done < "$units"

# rows to run, with the block of the longest unit that the file name starts with
rows=()
declare -A waivers=()
while IFS=$'\t' read -r id file line class operator test old new waiver; do
  case $id in '' | '#'*) continue ;; esac
  if [ -z "$waiver" ] || ! [[ $line =~ ^[0-9]+$ ]]; then
    echo "run.sh: cannot parse the row of $id" >&2
    exit 2
  fi
  unit=$(basename "$file" .v)
  while [ -z "${block_of[$unit]:-}" ] && [[ $unit == *_* ]]; do unit=${unit%_*}; done
  if [ -z "${block_of[$unit]:-}" ]; then
    echo "run.sh: $file of $id is of no unit in units.txt" >&2
    exit 2
  fi
  block=${block_of[$unit]}
  [ "$waiver" = - ] || waivers[$block]=$((${waivers[$block]:-0} + 1))
  if [ "${#only[@]}" -gt 0 ]; then
    [[ " ${only[*]} " == *" $id "* ]] || continue
  else
    [ -n "${enabled[$unit]:-}" ] || continue
  fi
  rows+=("$id"$'\t'"$file"$'\t'"$line"$'\t'"$class"$'\t'"$operator"$'\t'"$test"$'\t'"$old"$'\t'"$new"$'\t'"$waiver"$'\t'"$block")
done < "$table"
for block in "${!waivers[@]}"; do
  if [ "${waivers[$block]}" -gt 2 ]; then
    echo "run.sh: ${waivers[$block]} rows of $block are waived, two at most" >&2
    exit 2
  fi
done
if [ "${#rows[@]}" -eq 0 ]; then
  echo "no mutant of an enabled unit"
  echo "0 killed, 0 survived"
  exit 0
fi

# each verilator build gets two cores
build_jobs=2
[ "$sim" = verilator ] || build_jobs=1
parallel=$((jobs / build_jobs))
[ "$parallel" -ge 1 ] || parallel=1
mkdir -p "$build"

# every test also runs on the unchanged design, where it must pass
mapfile -t baseline_tests < <(for row in "${rows[@]}"; do
  IFS=$'\t' read -r _ _ _ _ _ test _ _ _ block <<< "$row"
  echo "$block $test"
done | sort -u)
{
  for entry in "${baseline_tests[@]}"; do
    read -r block test <<< "$entry"
    printf '%s\0' baseline - 0 "$test" - - "$build/baseline_${block}_$test" "$build_jobs" "$sim" "$block"
  done
  for row in "${rows[@]}"; do
    IFS=$'\t' read -r id file line class operator test old new waiver block <<< "$row"
    printf '%s\0' "$id" "$file" "$line" "$test" "$old" "$new" "$build/$id" "$build_jobs" "$sim" "$block"
  done
} | xargs -0 -r -n 10 -P "$parallel" "$0" --one || true

broken=0
for entry in "${baseline_tests[@]}"; do
  read -r block test <<< "$entry"
  outcome=$(cat "$build/baseline_${block}_$test/outcome" 2> /dev/null || echo "no outcome")
  if [ "$outcome" != survived ]; then
    echo "baseline $test ($block): fails on the unchanged design: $outcome"
    broken=$((broken + 1))
  fi
done

killed=0
survived=0
waived=0
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id file line class operator test old new waiver block <<< "$row"
  outcome=$(cat "$build/$id/outcome" 2> /dev/null || echo "no outcome")
  case $outcome in
    killed*) killed=$((killed + 1)) ;;
    survived*)
      survived=$((survived + 1))
      if [ "$waiver" != - ]; then
        waived=$((waived + 1))
        outcome="$outcome, waived: $waiver"
      fi
      ;;
    *) broken=$((broken + 1)) ;;
  esac
  printf '%-4s %-24s %-8s %-13s %-28s %s\n' "$id" "$file:$line" "$class" "$operator" "$test" "$outcome"
done
[ "$broken" -eq 0 ] || echo "neither killed nor survived: $broken (mend the table or the test)"
[ "$waived" -eq 0 ] || echo "$waived survivors waived"
echo "$killed killed, $survived survived"
[ "$broken" -eq 0 ] && [ $((survived - waived)) -eq 0 ]
