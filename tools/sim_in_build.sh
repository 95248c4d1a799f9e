#!/usr/bin/env bash
# Runs poppy from a work folder below build/, where poppy and the C compiler it
# calls leave their temporary files (.poppy-*.d, cc*.s, cc*.o). The folder links
# every top-level folder of the repository, so relative paths resolve as they do
# from the root.
set -euo pipefail

work="$1"
shift
root="$(pwd)"
mkdir -p "$work"

# Runs in parallel share the folder. A link that another run made first is kept.
for entry in "$root"/*/; do
  entry="${entry%/}"
  link="$work/$(basename "$entry")"
  # -T keeps ln from following a link that another run made in the meantime.
  [ -e "$link" ] || [ -L "$link" ] || ln -sT "$entry" "$link" 2>/dev/null || true
done

cd "$work"
exec poppy "$@"
