#!/usr/bin/env bash
# usage: draw.sh [COUNT]
# Adds rows to mutants.tsv until it holds COUNT faults (30 by default), half of them in control
# logic. Rows already in the table are kept, so a later draw only adds rows.
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=$here/mutants.tsv
units=$here/units.txt
count=${1:-30}
cd "$root"

# the same draw every time, a different stream for each key
random_source() {
  yes "$(printf 'chl_lsq mutants %s' "$1" | sha256sum)"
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

declare -A unit_test=()
files=()
while read -r unit test _; do
  case $unit in '' | '#'*) continue ;; esac
  unit_test[$unit]=$test
  for file in rtl/"$unit".v rtl/"$unit"_*.v; do
    [ -f "$file" ] && files+=("$file")
  done
done < "$units"
[ "${#files[@]}" -gt 0 ] || { echo "draw.sh: no unit files" >&2; exit 1; }

# eligible lines not drawn before, by file and text
candidates=$(mktemp)
trap 'rm -f "$candidates"' EXIT
perl "$here/faults.pl" lines "${files[@]}" |
  awk -F '\t' -v table="$table" '
    BEGIN { while ((getline row < table) > 0) if (row !~ /^#/) { split(row, f, "\t"); seen[f[2] "\t" f[7]] = 1 } }
    !(($1 "\t" $5) in seen)' > "$candidates"

last=$(awk -F '\t' '!/^#/ { id = substr($1, 2) + 0; if (id > max) max = id } END { print max + 0 }' "$table")
for class in control data; do
  have=$(awk -F '\t' -v class="$class" '!/^#/ && $4 == class' "$table" | wc -l)
  need=$((count / 2 - have))
  [ "$need" -gt 0 ] || continue
  awk -F '\t' -v class="$class" '$3 == class' "$candidates" |
    shuf -n "$need" --random-source=<(random_source "$class")
done | sort -t "$(printf '\t')" -k1,1 -k2,2n | while IFS=$'\t' read -r file line class operators text; do
  operator=$(tr ',' '\n' <<< "$operators" | shuf -n 1 --random-source=<(random_source "$file:$line"))
  new=$(perl "$here/faults.pl" apply "$operator" "$text")
  unit=$(basename "$file" .v)
  while [ -z "${unit_test[$unit]:-}" ]; do unit=${unit%_*}; done
  last=$((last + 1))
  printf 'm%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t-\n' "$last" "$file" "$line" "$class" "$operator" \
    "${unit_test[$unit]}" "$text" "$new" >> "$table"
done
awk -F '\t' '!/^#/ { n[$4]++ } END { printf "%d control, %d data\n", n["control"], n["data"] }' "$table"
