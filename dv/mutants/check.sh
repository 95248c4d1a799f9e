#!/usr/bin/env bash
# Checks that every row of the mutant table still finds its old text on its line.
set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
if [ "${MUTANT_BLOCK:-beamformer}" = tfm ]; then
  table=dv/mutants/tfm_mutants.tsv
elif [ "${MUTANT_BLOCK:-beamformer}" = txc ]; then
  table=dv/mutants/txc_mutants.tsv
fi
failed=0

while IFS=$'\t' read -r id class file line old new test; do
  current=$(sed -n "${line}p" "$file" 2>/dev/null | sed 's/^[[:space:]]*//')
  if [ "$current" = "$old" ]; then
    printf '%s\tok\t%s:%s\n' "$id" "$file" "$line"
    continue
  fi
  # Lines elsewhere that hold the same text, to help move the row by hand.
  found=$(grep -nF -- "$old" rtl/*.sv rtl/lib/*.sv rtl/tfm/*.sv rtl/txc/*.sv 2>/dev/null |
    awk -F: -v text="$old" '{ rest = $0; sub(/^[^:]*:[^:]*:[[:space:]]*/, "", rest); if (rest == text) print $1 ":" $2 }' |
    paste -sd' ' -)
  printf '%s\tmoved\t%s:%s\t%s\n' "$id" "$file" "$line" "${found:-gone}"
  failed=1
done < <(grep -v '^#' "$table" | tail -n +2 | grep -v '^$')

exit "$failed"
