#!/usr/bin/env bash
# usage: mutant_copy.sh ID TABLE SOURCE MODULE
# Prints SOURCE with the fault of row ID of the mutant table applied and its module renamed MODULE.
set -euo pipefail

id=$1 table=$2 source=$3 module=$4

row=$(awk -F'\t' -v id="$id" '$1 == id { print; exit }' "$table")
if [ -z "$row" ]; then
  echo "mutant_copy.sh: no row $id in $table" >&2
  exit 1
fi
line=$(printf '%s\n' "$row" | cut -f3)
old=$(printf '%s\n' "$row" | cut -f7)
new=$(printf '%s\n' "$row" | cut -f8)

# the line that holds the old text, nearest to where it was drawn, as the mutant runner picks it
target=$(awk -v old="$old" -v line="$line" '
  { text = $0; gsub(/^[ \t]+|[ \t]+$/, "", text) }
  text == old { distance = NR > line ? NR - line : line - NR
                if (best == "" || distance < best_distance) { best = NR; best_distance = distance } }
  END { print best }' "$source")
if [ -z "$target" ]; then
  echo "mutant_copy.sh: the text of $id is not in $source" >&2
  exit 1
fi

original=$(awk 'match($0, /^module [A-Za-z0-9_]+/) { print substr($0, 8, RLENGTH - 7); exit }' "$source")
NEW=$new TARGET=$target ORIGINAL=$original MODULE=$module perl -pe '
  if ($. == $ENV{TARGET}) { my ($indent) = /^(\s*)/; $_ = "$indent$ENV{NEW}\n" }
  s/^module \Q$ENV{ORIGINAL}\E\b/module $ENV{MODULE}/;
' "$source"
