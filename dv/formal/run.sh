#!/usr/bin/env bash
# Runs every dv/formal/*.sby in parallel and passes only when each one ends with PASS.
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
jobs=$(nproc)
build=build/formal
limit=300

while [ $# -gt 0 ]; do
  case "$1" in
    --jobs) jobs=$2; shift 2 ;;
    --build) build=$2; shift 2 ;;
    --timeout) limit=$2; shift 2 ;;
    *) echo "run.sh: unknown option $1" >&2; exit 2 ;;
  esac
done

# abc stalls on a dumb terminal or a long temporary path
export TMPDIR=/tmp
case "${TERM:-dumb}" in
  dumb | unknown) export TERM=xterm ;;
esac

for tool in sby yosys yosys-smtbmc yosys-abc yices-smt2 bitwuzla boolector btormc timeout; do
  command -v "$tool" > /dev/null || { echo "run.sh: $tool is not on PATH" >&2; exit 1; }
done

shopt -s nullglob
files=("$root"/dv/formal/*.sby)
if [ ${#files[@]} -eq 0 ]; then
  echo "run.sh: no .sby files in dv/formal" >&2
  exit 1
fi

mkdir -p "$build"
build=$(cd "$build" && pwd)

# option and engine lines of a task file
section_line() {
  awk -v section="$2" -v key="$3" '
    /^\[/ { current = $0; next }
    current == "[" section "]" && NF > 0 && $0 !~ /^#/ {
      if (key == "" ) { print; exit }
      if ($1 == key) { $1 = ""; sub(/^ +/, ""); print; exit }
    }' "$1"
}

run_task() {
  local file=$1 task=$2
  local start end
  start=$(date +%s)
  (cd "$root/dv/formal" && timeout --kill-after=10 "$limit" \
    sby -f -d "$build/$task" "$file" > "$build/$task.log" 2>&1)
  echo $? > "$build/$task.rc"
  end=$(date +%s)
  echo $((end - start)) > "$build/$task.time"
}

# The tasks named in first.txt start first, in its order, and then those that took longest in the
# previous run, so that no long task is left for the last wave. The rest go in alphabetical order.
ordered=()
while read -r _ _ file; do
  ordered+=("$file")
done < <(for file in "${files[@]}"; do
  task=$(basename "$file" .sby)
  rank=$(awk -v task="$task" '$1 == task { print NR; exit }' "$root/dv/formal/first.txt" 2> /dev/null)
  echo "${rank:-999} $(cat "$build/$task.time" 2> /dev/null || echo 0) $file"
done | sort -s -k1,1n -k2,2nr)

total_start=$(date +%s)
running=0
for file in "${ordered[@]}"; do
  task=$(basename "$file" .sby)
  rm -f "$build/$task.rc" "$build/$task.time"
  run_task "$file" "$task" &
  running=$((running + 1))
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait
total_end=$(date +%s)

status=0
printf '%-24s %-22s %-24s %s\n' task engine result time
for file in "${files[@]}"; do
  task=$(basename "$file" .sby)
  mode=$(section_line "$file" options mode)
  depth=$(section_line "$file" options depth)
  engine=$(section_line "$file" engines "")
  rc=$(cat "$build/$task.rc" 2> /dev/null || echo missing)
  seconds=$(cat "$build/$task.time" 2> /dev/null || echo 0)
  verdict=$(awk 'NR == 1 { print $1 }' "$build/$task/status" 2> /dev/null)

  if [ "$rc" = 124 ] || [ "$rc" = 137 ]; then
    result=TIMEOUT
  elif [ -z "$verdict" ]; then
    result=ERROR
  elif [ "$verdict" = PASS ]; then
    case "$mode" in
      prove) result=proved ;;
      bmc) result="bounded at depth ${depth:-20}" ;;
      cover) result=covered ;;
      *) result=ERROR ;;
    esac
  elif [ "$verdict" = FAIL ]; then
    result=FAIL
  elif [ "$verdict" = TIMEOUT ]; then
    result=TIMEOUT
  else
    result=ERROR
  fi

  case "$result" in
    proved | bounded* | covered) ;;
    *) status=1 ;;
  esac
  printf '%-24s %-22s %-24s %s s\n' "$task" "$engine" "$result" "$seconds"
done
echo "total $((total_end - total_start)) s"
exit $status
