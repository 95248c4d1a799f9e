#!/usr/bin/env bash
# Applies each mutant of the table to a copy of the design and runs its test.
set -euo pipefail
cd "$(dirname "$0")/../.."

block="${MUTANT_BLOCK:-beamformer}"
if [ "$block" = tfm ]; then
  name="TFM engine"
  table=dv/mutants/tfm_mutants.tsv
  waivers=dv/mutants/tfm_waivers.tsv
  proved=dv/mutants/tfm_proved.tsv
  known_prefix=tfm-
  out="$PWD/build/tfm_mutants"
  config="BLOCK=tfm NCH=16 CLK_PER_SAMPLE=2 ADC_W=14 ASCAN_DEPTH=512 NPIX_MAX=4096"
  config_dir=tfm_n16_c2_a14_d512_p4096
elif [ "$block" = txc ]; then
  name="transmit beamformer"
  table=dv/mutants/txc_mutants.tsv
  waivers=dv/mutants/txc_waivers.tsv
  proved=dv/mutants/txc_proved.tsv
  known_prefix=txc-
  out="$PWD/build/txc_mutants"
  config="BLOCK=txc NCH=16 NLAW=32 WAVE_DEPTH=256 NWAVE=2 CLK_PER_SAMPLE=2 TXC_CHAN_SIMS=sim TXC_CHAN_CONFIGS=build"
  config_dir=txc_n16_w12_d256_v2_l32_c2
else
  name="beamformer"
  table=dv/mutants/mutants.tsv
  waivers=dv/mutants/waivers.tsv
  proved=dv/mutants/proved.tsv
  known_prefix=
  out="$PWD/build/mutants"
  config="NCH=16 NBEAM=2 CLK_PER_SAMPLE=2 ADC_W=14 DLY_DEPTH=1024 NLAW=256"
  config_dir=n16_b2_c2_a14_d1024_l256
fi
jobs="${MUTANT_JOBS:-$(nproc)}"
# Units whose rows run, by file name (npa_tfm_regs for rtl/tfm/npa_tfm_regs*.sv); all when empty.
# A row that is left out counts as not run, so a partial run never passes.
units="${MUTANT_UNITS:-}"
limit="${MUTANT_TIME_LIMIT:-900}"
# Proofs that make mutant-proofs runs for this block. A row counts as proved only when its
# proof, or every part of it (m19 and m19_lane0, for example), is among them.
proof_ids="${MUTANT_PROOF_IDS:-}"

mkdir -p "$out"
rm -f "$out"/*.status

# ONE MUTANT
run_one() {
  local id="$1" file="$2" line="$3" old="$4" new="$5" test="$6"
  local dir="$out/$id"
  rm -rf "$dir"
  mkdir -p "$dir"
  tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C "$dir"

  local current
  current=$(sed -n "${line}p" "$dir/$file" | sed 's/^[[:space:]]*//')
  if [ "$current" != "$old" ]; then
    echo "gone" > "$out/$id.status"
    return
  fi
  local indent
  indent=$(sed -n "${line}p" "$dir/$file" | sed 's/[^[:space:]].*//')
  OLD="$old" NEW="$indent$new" LINE="$line" python3 - "$dir/$file" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path).read().split('\n')
index = int(os.environ['LINE']) - 1
assert lines[index].strip() == os.environ['OLD'].strip()
lines[index] = os.environ['NEW']
open(path, 'w').write('\n'.join(lines))
PY

  if ! (cd "$dir" && timeout "$limit" make --no-print-directory $config sim-elab > "$dir/elab.log" 2>&1); then
    echo "nobuild" > "$out/$id.status"
    return
  fi
  # A top-level test gives a result file; any other test is a make target
  # whose exit status is its result.
  local result="$dir/build/$config_dir/tb/sim/$test.result"
  if [[ "$test" != t_* ]]; then
    result="$dir/$test.result"
    if (cd "$dir" && timeout "$limit" make --no-print-directory $config TB_SIMS=sim "$test" > "$dir/run.log" 2>&1); then
      echo PASS > "$result"
    elif [ $? -eq 124 ]; then
      echo "timeout" > "$out/$id.status"
      return
    else
      echo FAIL > "$result"
    fi
  else
    # A row may name several top-level tests joined by +, and it is killed when any fails.
    local name results=()
    for name in ${test//+/ }; do
      results+=("$dir/build/$config_dir/tb/sim/$name.result")
    done
    if ! (cd "$dir" && timeout "$limit" make -k --no-print-directory $config "${results[@]#$dir/}" > "$dir/run.log" 2>&1); then
      for name in "${results[@]}"; do
        if [ ! -f "$name" ]; then
          echo "timeout" > "$out/$id.status"
          return
        fi
      done
    fi
    result="$dir/result"
    if cat "${results[@]}" | grep -qv '^PASS'; then echo FAIL > "$result"; else echo PASS > "$result"; fi
  fi
  if grep -q '^PASS' "$result"; then
    echo "survived" > "$out/$id.status"
  else
    echo "killed" > "$out/$id.status"
  fi
}
export -f run_one
export out config config_dir limit

# The copies differ from the tree in RTL only, so they share its DPI-C libraries.
export SIM_LIB_DIR="$PWD/build/sim-lib"

in_units() {
  [ -z "$units" ] && return 0
  local unit
  for unit in $units; do
    case "$(basename "$1")" in "$unit"*.sv) return 0 ;; esac
  done
  return 1
}

# ALL MUTANTS
grep -v '^#' "$table" | tail -n +2 | grep -v '^$' |
  while IFS=$'\t' read -r id class file line old new test; do
    in_units "$file" || continue
    # The make include may name the test of a row in place of the drawn one.
    chosen=$(printf '%s\n' ${MUTANT_TESTS:-} | sed -n "s/^$id=//p")
    test="${chosen:-$test}"
    printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
  done | xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$@"' _

# SUMMARY
killed=0
survived=0
waived=0
known=0
equivalent=0
other=0
left_out=0
printf 'id\tstatus\n' > "$out/results.tsv"
while IFS=$'\t' read -r id _; do
  status_file="$out/$id.status"
  if [ -f "$status_file" ]; then
    status=$(cat "$status_file")
  else
    status="not run"
    left_out=$((left_out + 1))
  fi
  if [ "$status" = survived ] && [ -f "$waivers" ] && grep -q "^$id	" "$waivers"; then
    status=waived
  elif [ "$status" = survived ] && [ -f "$proved" ] && grep -q "^$id	" "$proved"; then
    if printf '%s\n' $proof_ids | grep -qE "^${id}(_|$)"; then
      status=proved
    else
      status="proved in the table, no proof run"
    fi
  elif [ "$status" = survived ] && grep -q "^mutant:$known_prefix$id	" dv/known_issues.tsv; then
    status=known
  fi
  printf '%s\t%s\n' "$id" "$status" >> "$out/results.tsv"
  case "$status" in
    killed) killed=$((killed + 1)) ;;
    survived) survived=$((survived + 1)) ;;
    waived) waived=$((waived + 1)) ;;
    known) known=$((known + 1)) ;;
    proved) equivalent=$((equivalent + 1)) ;;
    *) other=$((other + 1)) ;;
  esac
done < <(grep -v '^#' "$table" | tail -n +2 | grep -v '^$')
rows=$((killed + survived + waived + known + equivalent + other))
cat "$out/results.tsv"
echo "mutants of the $name ($table, $rows rows): $killed killed, $equivalent proved equivalent, $survived survived, $waived waived, $known survived as known issues, $other did not run or have no proof ($left_out left out)"
echo "$((killed + equivalent)) passed, $waived waived, $known known issues, $((survived + other)) failed"
[ "$survived" -eq 0 ] && [ "$other" -eq 0 ] && [ "$waived" -le 2 ]
