#!/usr/bin/env bash
# Draws the mutant lines once and writes the table on standard output.
set -euo pipefail
cd "$(dirname "$0")/../.."

block="${MUTANT_BLOCK:-beamformer}"
count_control=15
count_data=15

if [ "$block" = tfm ]; then
  seed="${1:-neenah-paut-tfm-mutants}"
  control_files="rtl/tfm/npa_tfm_regs*.sv rtl/tfm/npa_tfm_seq*.sv"
  data_files="rtl/tfm/npa_tfm_capture*.sv rtl/tfm/npa_tfm_dgen*.sv rtl/tfm/npa_tfm_sum*.sv rtl/tfm/npa_tfm_accum*.sv rtl/tfm/npa_tfm_out*.sv"
  control_test=t_tfm_regs
  data_test=t_tfm_random
elif [ "$block" = txc ]; then
  # The sequencer, the registers and the law fetch decide what fires and when, so they
  # are control. The channel, its interpolator and the law memory carry the samples.
  seed="${1:-neenah-paut-txc-mutants}"
  control_files="rtl/txc/npa_txc_regs*.sv rtl/txc/npa_txc_seq*.sv rtl/txc/npa_txc_fetch*.sv"
  data_files="rtl/txc/npa_txc_chan*.sv rtl/txc/npa_txc_interp*.sv rtl/txc/npa_txc_lawmem*.sv"
  control_test=t_txc_regs
  data_test=t_txc_random
else
  seed="${1:-neenah-paut-mutants}"
  control_files="rtl/npa_regs*.sv rtl/npa_lawmem.sv rtl/npa_seq*.sv rtl/npa_tx.sv"
  data_files="rtl/npa_chan*.sv rtl/npa_dgen*.sv rtl/npa_sum*.sv rtl/npa_adder_tree.sv rtl/npa_post*.sv rtl/npa_isqrt.sv rtl/npa_gate*.sv"
  control_test=t_regs
  data_test=t_sweep_int
fi

# Operators in a fixed order: pattern@replacement
operators=(
  ' == @ != '
  ' != @ == '
  ' && @ || '
  ' || @ && '
  ' >= @ > '
  ' > @ >= '
  ' < @ <= '
  ' + @ - '
  ' - @ + '
  "1'b1@1'b0"
  "1'b0@1'b1"
  '(!@('
)

candidates() {
  local files
  files=$(ls $1 2>/dev/null || true)
  for file in $files; do
    # Checkers are no design: simulation-only blocks and assertion macros,
    # which may span lines, are skipped.
    awk -v file="$file" '
      /^[[:space:]]*`ifndef SYNTHESIS/ { skip_block = 1; next }
      skip_block && /^[[:space:]]*`(endif|else)/ { skip_block = 0; next }
      skip_block { next }
      depth > 0 { depth += gsub(/\(/, "(") - gsub(/\)/, ")"); next }
      /NPA_ASSERT|NPA_COVER/ { depth = gsub(/\(/, "(") - gsub(/\)/, ")"); next }
      /^[[:space:]]*\/\// { next }
      /localparam|parameter|\$display|\$error|\$fatal/ { next }
      /^[[:space:]]*(input|output|logic|typedef|import|module|endmodule|`)/ { next }
      { print file "\t" NR "\t" $0 }
    ' "$file"
  done | while IFS=$'\t' read -r file line text; do
    for op in "${operators[@]}"; do
      if [[ "$text" == *"${op%%@*}"* ]]; then
        printf '%s\t%s\t%s\n' "$file" "$line" "$text"
        break
      fi
    done
  done
}

random_source() { yes "$seed"; }

draw() {
  candidates "$1" | shuf --random-source=<(random_source) -n "$2"
}

echo "# Deliberate test bugs. Each row is applied to a copy of the design in the build folder, never to rtl/."
printf 'id\tclass\tfile\tline\told\tnew\ttest\n'
id=0
for class in control data; do
  if [ "$class" = control ]; then files="$control_files"; count=$count_control; else files="$data_files"; count=$count_data; fi
  while IFS=$'\t' read -r file line text; do
    applicable=()
    for op in "${operators[@]}"; do
      [[ "$text" == *"${op%%@*}"* ]] && applicable+=("$op")
    done
    pick=$(printf '%s\n' "${applicable[@]}" | shuf --random-source=<(random_source) -n 1)
    from="${pick%%@*}"
    to="${pick#*@}"
    new="${text/"$from"/"$to"}"
    id=$((id + 1))
    case "$file" in
      rtl/npa_regs*|rtl/npa_lawmem*|rtl/tfm/npa_tfm_regs*|rtl/txc/npa_txc_regs*) test=$control_test ;;
      *) test=$data_test ;;
    esac
    old_trim=$(echo "$text" | sed 's/^[[:space:]]*//')
    new_trim=$(echo "$new" | sed 's/^[[:space:]]*//')
    printf 'm%02d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$class" "$file" "$line" "$old_trim" "$new_trim" "$test"
  done < <(draw "$files" "$count")
done
