#!/usr/bin/env bash
# usage: tools/mutant_eq.sh ID [--top]
set -euo pipefail
cd "$(dirname "$0")/.."

id=${1:?usage: $0 ID [--top]}
whole=${2:-}
table=dv/mutants/mutants.tsv
pdk_root=${PDK_ROOT:-/opt/pdk}
std_lib=$pdk_root/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
macro=RM_IHPSG13_1P_1024x32_c2_bm_bist
macro_lib=$pdk_root/ihp-sg13g2/libs.ref/sg13g2_sram/lib/${macro}_slow_1p08V_125C.lib
threads=${NPROC:-2}

row=$(grep -v '^#' "$table" | awk -F '\t' -v id="$id" '$1 == id')
[[ -n $row ]] || { echo "$id: no such mutant" >&2; exit 2; }
IFS=$'\t' read -r _ file _ old new _ <<<"$row"
module=$(basename "$file" .v)

# GOLDEN AND MUTANT SOURCES
# The line is found by its text, as the mutant runs find it.
work=build/mutant_eq/$id
rm -rf "$work" && mkdir -p "$work/job/in"
cp "$file" "$work/golden.v"
awk -v old="$old" -v new="$new" '
  { text = $0; sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text) }
  text == old { hits++; match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) new }
  { print }
  END { if (hits != 1) exit 1 }' "$file" >"$work/mutant.v" ||
  { echo "$id: the old text is not found exactly once in $file" >&2; exit 2; }

# A mutant that differs at the ports of its unit can still be equivalent in
# the block, so --top proves it on pmr_top, with the SRAM macro as its cell.
if [[ $whole == --top ]]; then
  work=$work/top
  mkdir -p "$work/job/in"
  sed "s|^$file\$|build/mutant_eq/$id/mutant.v|" rtl/pmr_rtl.f >"$work/mutant.f"
  gatesyn ref --top pmr_top --lib "$std_lib" --lib "$macro_lib" \
    -o "$work/job/in/golden.v" --findings "$work/findings.txt" \
    -f rtl/pmr_rtl.f >"$work/ref.log" 2>&1
  gatesyn --top pmr_top --lib "$std_lib" --lib "$macro_lib" --threads "$threads" \
    -o "$work/job/in/mutant.v" -f "$work/mutant.f" >"$work/synth.log" 2>&1
  cp "$macro_lib" "$work/job/in/sram.lib"
  cp "$std_lib" "$work/job/in/std.lib"
  sed "s/@THREADS@/$threads/" tools/mutant_eq_top.yaml >"$work/job/job.yaml"
else
  sources=(-I rtl/include +libext+.v)
  for folder in rtl/*/; do
    [[ $folder == rtl/include/ ]] || sources+=(-y "$folder")
  done

  # The golden is the unmutated RTL as read for the check, the candidate the
  # mutated RTL taken to gates.
  gatesyn ref --top "$module" "${sources[@]}" -o "$work/job/in/golden.v" \
    --findings "$work/findings.txt" "$work/golden.v" >"$work/ref.log" 2>&1
  gatesyn --top "$module" --lib "$std_lib" --threads "$threads" "${sources[@]}" \
    -o "$work/job/in/mutant.v" "$work/mutant.v" >"$work/synth.log" 2>&1
  cp "$std_lib" "$work/job/in/std.lib"
  sed "s/@TOP@/$module/g" tools/mutant_eq.yaml >"$work/job/job.yaml"
fi

status=0
(cd "$work/job" && eqcheck --config job.yaml >eqcheck.log 2>&1) || status=$?
grep -m1 'Verdict:' "$work/job/eqcheck.log" | sed 's/.*Verdict: /'"$id"': /'
exit "$status"
