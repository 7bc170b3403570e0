#!/usr/bin/env bash
# usage: draw.sh [--table FILE] [--block lsq|l1d] [COUNT]
# Adds rows to mutants.tsv until the block holds COUNT faults (30 for lsq, 16 for l1d by default),
# half of them in control logic, drawn from the block's units in units.txt. Rows already in the
# table are kept, so a later draw only adds rows.
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=$here/mutants.tsv
units=$here/units.txt
block=lsq
count=
while [ $# -gt 0 ]; do
  case $1 in
    --table) table=$(realpath -m "$2"); shift 2 ;;
    --block) block=$2; shift 2 ;;
    -*) echo "draw.sh: unknown option $1" >&2; exit 2 ;;
    *) count=$1; shift ;;
  esac
done
case $block in
  lsq) key=chl_lsq default=30 ;;
  l1d) key=chl_l1d default=16 ;;
  *) echo "draw.sh: unknown block $block" >&2; exit 2 ;;
esac
count=${count:-$default}
cd "$root"

# the same draw every time, a different stream for each block and key
random_source() {
  yes "$(printf '%s mutants %s' "$key" "$1" | sha256sum)"
}

if [ ! -f "$table" ]; then
  cat > "$table" << 'EOF'
# Deliberate test bugs. Each row is a one-line fault that run.sh applies to a copy of rtl/ and
# runs against the named test. The shipped RTL never contains them.
# A row leaves only when its fault does not build or its line is gone, and draw.sh only adds rows.
# The waiver column gives the reason a survivor is accepted, for two rows at most.
# id	file	line	class	operator	test	old	new	waiver
EOF
fi

# a file belongs to the longest unit that its name starts with
declare -A unit_test=()
while read -r unit test _ unit_block _; do
  case $unit in '' | '#'*) continue ;; esac
  [ "$unit_block" = "$block" ] && unit_test[$unit]=$test
done < "$units"
unit_of() {
  local unit=$1
  while [ -z "${unit_test[$unit]:-}" ] && [[ $unit == *_* ]]; do unit=${unit%_*}; done
  echo "$unit"
}
files=()
while read -r unit _ _ unit_block _; do
  case $unit in '' | '#'*) continue ;; esac
  [ "$unit_block" = "$block" ] || continue
  for file in rtl/"$unit".v rtl/"$unit"_*.v; do
    [ -f "$file" ] && [ "$(unit_of "$(basename "$file" .v)")" = "$unit" ] && files+=("$file")
  done
done < "$units"
[ "${#files[@]}" -gt 0 ] || { echo "draw.sh: no unit files of $block" >&2; exit 1; }

# eligible lines not drawn before, by file and text
candidates=$(mktemp)
trap 'rm -f "$candidates"' EXIT
perl "$here/faults.pl" lines "${files[@]}" |
  awk -F '\t' -v table="$table" '
    BEGIN { while ((getline row < table) > 0) if (row !~ /^#/) { split(row, f, "\t"); seen[f[2] "\t" f[7]] = 1 } }
    !(($1 "\t" $5) in seen)' > "$candidates"

last=$(awk -F '\t' '!/^#/ { id = substr($1, 2) + 0; if (id > max) max = id } END { print max + 0 }' "$table")
block_files="${files[*]}"
for class in control data; do
  have=$(awk -F '\t' -v class="$class" -v files="$block_files" '
    BEGIN { n = split(files, list, " "); for (i = 1; i <= n; i++) own[list[i]] = 1 }
    !/^#/ && $4 == class && ($2 in own)' "$table" | wc -l)
  need=$((count / 2 - have))
  [ "$need" -gt 0 ] || continue
  awk -F '\t' -v class="$class" '$3 == class' "$candidates" |
    shuf -n "$need" --random-source=<(random_source "$class")
done | sort -t "$(printf '\t')" -k1,1 -k2,2n | while IFS=$'\t' read -r file line class operators text; do
  operator=$(tr ',' '\n' <<< "$operators" | shuf -n 1 --random-source=<(random_source "$file:$line"))
  new=$(perl "$here/faults.pl" apply "$operator" "$text")
  unit=$(unit_of "$(basename "$file" .v)")
  last=$((last + 1))
  printf 'm%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t-\n' "$last" "$file" "$line" "$class" "$operator" \
    "${unit_test[$unit]}" "$text" "$new" >> "$table"
done
awk -F '\t' -v files="$block_files" '
  BEGIN { n = split(files, list, " "); for (i = 1; i <= n; i++) own[list[i]] = 1 }
  !/^#/ && ($2 in own) { count[$4]++ }
  END { printf "%d control, %d data\n", count["control"], count["data"] }' "$table"
