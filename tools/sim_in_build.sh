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

# DPI-C LIBRARY
# poppy sim compiles the C and C++ sources of every run again, which took about
# two thirds of a short test. They are built here once into a shared library,
# named by a hash of the sources, the headers beside them and the flags, and
# handed to poppy with -sv_lib. SIM_LIB_DIR lets copies of the tree (the mutant
# runs) share one folder of libraries.
sources=()
includes=()
args=()
command="${1:-}"
while [ $# -gt 0 ]; do
  case "$1" in
    --c-include)
      includes+=("$2")
      shift 2
      continue ;;
    *.c|*.cc|*.cpp|*.cxx)
      if [ "$command" = sim ] && [ -f "$1" ]; then
        sources+=("$1")
        shift
        continue
      fi ;;
  esac
  args+=("$1")
  shift
done

if [ "${#sources[@]}" -gt 0 ]; then
  lib_dir="${SIM_LIB_DIR:-$root/build/sim-lib}"
  case "$lib_dir" in /*) ;; *) lib_dir="$root/$lib_dir" ;; esac
  mkdir -p "$lib_dir"

  # Poppy's own compile: C++17, -O1, position independent, warnings off.
  dpi_include="$(verilator --getenv VERILATOR_ROOT)/include/vltstd"
  flags=(-std=c++17 -O1 -w -fPIC -shared -D_GNU_SOURCE)
  search=()
  for dir in "${includes[@]+"${includes[@]}"}"; do search+=("$dir"); done
  for source in "${sources[@]}"; do search+=("$(dirname "$source")"); done
  mapfile -t search < <(printf '%s\n' "${search[@]}" | awk '!seen[$0]++')

  key=$(
    {
      printf '%s\n' "${flags[*]}" "${search[*]}" "$(g++ --version | head -n 1)"
      for source in "${sources[@]}"; do printf '%s\n' "$source"; cat "$source"; done
      find "${search[@]}" -maxdepth 1 -type f \( -name '*.h' -o -name '*.hpp' -o -name '*.hh' \) \
        -print0 | sort -z | xargs -0 -r cat
    } | sha256sum | cut -c1-16
  )
  lib="$lib_dir/dpi_$key"

  # Parallel runs of the same bench wait for the one that builds the library.
  (
    flock 9
    if [ ! -f "$lib.so" ]; then
      g++ "${flags[@]}" $(printf -- '-I%s ' "${search[@]}") -I"$dpi_include" \
        "${sources[@]}" -o "$lib.so.partial" > "$lib.log" 2>&1 \
        || { cat "$lib.log" >&2; rm -f "$lib.so.partial"; exit 1; }
      mv "$lib.so.partial" "$lib.so"
    fi
  ) 9> "$lib.lock"
  args+=(-sv_lib "$lib")
else
  for dir in "${includes[@]+"${includes[@]}"}"; do args+=(--c-include "$dir"); done
fi

cd "$work"
exec poppy "${args[@]}"
