#!/usr/bin/env bash
set -uo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
jobs=${MUTANT_JOBS:-4}
timeout_s=${MUTANT_TIMEOUT:-600}

usage() {
  echo "usage: $0 ID.. | --all | --units FILE" >&2
  echo "the test column is unit:NAME (the whole unit testbench) or top:TEST:SEED" >&2
  exit 2
}

rows() {
  grep -v -e '^#' -e '^[[:space:]]*$' "$table"
}

# ONE MUTANT
# Prints one line and leaves the verdict in build/mutants/ID/verdict. Only a
# failing test or the cycle watchdog of the testbench kills a mutant; a build
# error, a stale line or the wall-clock limit is reported apart.
run_one() {
  local id=$1 row file line old new test
  row=$(rows | awk -F '\t' -v id="$id" '$1 == id')
  [[ -n $row ]] || { echo "$id  unknown mutant"; return 1; }
  IFS=$'\t' read -r _ file line old new test <<<"$row"

  local work=build/mutants/$id
  rm -rf "$work" && mkdir -p "$work"
  tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C "$work"

  verdict() {
    echo "$1" >"$work/verdict"
    printf '%s  %-12s %s  %s\n' "$id" "$1" "$test" "$2"
  }

  # APPLY
  # Line numbers drift as the RTL changes, so a line that moved is found by
  # its text, provided that text occurs exactly once.
  local found
  found=$(awk -v old="$old" '{ text = $0; sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text) }
    text == old { print NR }' "$work/$file")
  if ! grep -qx "$line" <<<"$found"; then
    if [[ $(grep -c . <<<"$found") -eq 1 ]]; then
      line=$found
    else
      verdict stale "$file:$line no longer holds the old text"
      return 0
    fi
  fi
  awk -v n="$line" -v new="$new" 'NR == n { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) new } { print }' \
    "$work/$file" >"$work/$file.mutant" && mv "$work/$file.mutant" "$work/$file"

  # BUILD
  local kind=${test%%:*} spec=${test#*:} binary target unit seed=1
  case $kind in
    unit)
      unit=$spec
      [[ -f $work/dv/unit/$unit/unit.mk ]] || { verdict no-test "no unit testbench $unit"; return 0; }
      target=build/unit/$unit/${unit}_tb
      ;;
    top)
      target=build/top/pmr_tb
      ;;
    *)
      verdict no-test "unknown test kind $kind"
      return 0
      ;;
  esac
  if ! make -C "$work" NPROC="${NPROC:-$(nproc)}" "$target" >"$work/build.log" 2>&1; then
    verdict build-error "see $work/build.log"
    return 0
  fi
  binary=$work/$target

  # RUN
  local status log=$work/test.log
  case $kind in
    unit)
      read -r -a arguments <"$work/build/unit/$unit/args"
      timeout "$timeout_s" "$binary" "${arguments[@]}" >"$log" 2>&1
      ;;
    top)
      [[ $spec == *:* ]] && seed=${spec#*:}
      timeout "$timeout_s" "$binary" --test "${spec%%:*}" --seed "$seed" >"$log" 2>&1
      ;;
  esac
  status=$?
  if ((status == 124)); then
    verdict timeout "passed the wall-clock limit of $timeout_s s"
    return 0
  elif ((status != 0)); then
    verdict killed "exit $status, see $log"
    return 0
  fi
  verdict survived "every test passed"
}

# SELECTION
selected=()
case ${1:-} in
  --all)
    mapfile -t selected < <(rows | cut -f1)
    [[ ${#selected[@]} -gt 0 ]] || { echo "no mutants in $table"; exit 1; }
    ;;
  --units)
    [[ -n ${2:-} ]] || usage
    units=$(grep -v -e '^#' -e '^[[:space:]]*$' "$2" 2>/dev/null | tr -s ' \t' '\n')
    if [[ -z $units ]]; then
      echo "no units listed in $2, 0 mutants run"
      exit 0
    fi
    mapfile -t selected < <(rows | awk -F '\t' -v units="$units" '
      BEGIN { split(units, list, "\n"); for (i in list) wanted[list[i]] = 1 }
      { split($6, part, ":"); unit = part[1] == "top" ? "top" : part[2]; }
      wanted[unit] { print $1 }')
    [[ ${#selected[@]} -gt 0 ]] || { echo "no mutants of the units in $2"; exit 1; }
    ;;
  --one)
    run_one "$2"
    exit 0
    ;;
  "" | -*)
    usage
    ;;
  *)
    selected=("$@")
    ;;
esac

printf '%s\n' "${selected[@]}" | xargs -P "$jobs" -I{} bash "$0" --one {}

# A survivor may be waived by a "#waived<TAB>ID<TAB>reason" line of the table.
killed=0
missed=0
waived=0
for id in "${selected[@]}"; do
  verdict=$(cat "build/mutants/$id/verdict" 2>/dev/null)
  if [[ $verdict == killed ]]; then
    killed=$((killed + 1))
  elif [[ $verdict == survived ]] && grep -qP "^#waived\t$id\t" "$table"; then
    waived=$((waived + 1))
  else
    missed=$((missed + 1))
  fi
done
echo "$killed killed, $waived survived with a waiver, $missed not killed of ${#selected[@]}"
((missed == 0))
