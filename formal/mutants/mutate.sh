#!/usr/bin/env bash
# Writes the mutated copy of one unit, with its module renamed, from a row of the mutant table.
set -euo pipefail

id="$1"
out="$2"
table="${MUTANT_TABLE:-dv/mutants/mutants.tsv}"

row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
if [ -z "$row" ]; then
  echo "mutate: no row $id in $table" >&2
  exit 1
fi
file=$(printf '%s\n' "$row" | cut -f3)
line=$(printf '%s\n' "$row" | cut -f4)
unit=$(basename "$file" .sv)

# The line must still hold the old text, or the row no longer applies.
ROW="$row" awk -F'\t' -v line="$line" -v unit="$unit" -v id="$id" '
  BEGIN {
    split(ENVIRON["ROW"], field, "\t")
    old = field[5]
    new = field[6]
    renamed = 0
  }
  FNR == line {
    text = $0
    sub(/^[ \t]+/, "", text)
    if (text != old) {
      print "mutate: line " line " of " FILENAME " does not hold the old text" > "/dev/stderr"
      failed = 1
      exit 1
    }
    indent = $0
    sub(/[^ \t].*$/, "", indent)
    print indent new
    next
  }
  !renamed && $0 ~ ("^module " unit "([ \t(#]|$)") {
    sub("^module " unit, "module " unit "_" id)
    renamed = 1
  }
  { print }
  END {
    if (!failed && !renamed) {
      print "mutate: no module " unit " in " FILENAME > "/dev/stderr"
      exit 1
    }
  }
' "$file" > "$out/${unit}_${id}.sv.tmp"
mv "$out/${unit}_${id}.sv.tmp" "$out/${unit}_${id}.sv"
