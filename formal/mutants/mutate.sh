#!/usr/bin/env bash
# Writes the mutated copy of one unit, with its module renamed, from a row of the mutant table.
set -euo pipefail

id="$1"
out="$2"
extra="${3:-}"
table="${MUTANT_TABLE:-dv/mutants/mutants.tsv}"
extra_table="${MUTANT_EXTRA_TABLE:-$table}"

row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
if [ -z "$row" ]; then
  echo "mutate: no row $id in $table" >&2
  exit 1
fi
file=$(printf '%s\n' "$row" | cut -f3)
unit=$(basename "$file" .sv)
rows="$row"

# A second row, used by the miter checks, goes into the same copy, which keeps the name that
# the first row gives it.
if [ -n "$extra" ]; then
  extra_row=$(awk -F'\t' -v id="$extra" '$1 == id' "$extra_table")
  if [ -z "$extra_row" ]; then
    echo "mutate: no row $extra in $extra_table" >&2
    exit 1
  fi
  extra_file=$(printf '%s\n' "$extra_row" | cut -f3)
  if [ "$extra_file" != "$file" ]; then
    echo "mutate: row $extra changes $extra_file, not $file" >&2
    exit 1
  fi
  rows="$row"$'\n'"$extra_row"
fi

# Each line must still hold the old text, or the row no longer applies.
ROWS="$rows" awk -F'\t' -v unit="$unit" -v id="$id" '
  BEGIN {
    count = split(ENVIRON["ROWS"], row, "\n")
    for (i = 1; i <= count; i++) {
      split(row[i], field, "\t")
      if (field[4] in old) {
        print "mutate: two rows change line " field[4] > "/dev/stderr"
        failed = 1
        exit 1
      }
      old[field[4]] = field[5]
      new[field[4]] = field[6]
    }
    changed = 0
    renamed = 0
  }
  FNR in old {
    text = $0
    sub(/^[ \t]+/, "", text)
    if (text != old[FNR]) {
      print "mutate: line " FNR " of " FILENAME " does not hold the old text" > "/dev/stderr"
      failed = 1
      exit 1
    }
    indent = $0
    sub(/[^ \t].*$/, "", indent)
    print indent new[FNR]
    changed++
    next
  }
  !renamed && $0 ~ ("^module " unit "([ \t(#]|$)") {
    sub("^module " unit, "module " unit "_" id)
    renamed = 1
  }
  { print }
  END {
    if (failed) {
      exit 1
    }
    if (changed != count) {
      print "mutate: " FILENAME " is shorter than a row says" > "/dev/stderr"
      exit 1
    }
    if (!renamed) {
      print "mutate: no module " unit " in " FILENAME > "/dev/stderr"
      exit 1
    }
  }
' "$file" > "$out/${unit}_${id}.sv.tmp"
mv "$out/${unit}_${id}.sv.tmp" "$out/${unit}_${id}.sv"
