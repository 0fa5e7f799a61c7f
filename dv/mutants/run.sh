#!/usr/bin/env bash
set -uo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
jobs=${MUTANT_JOBS:-$(nproc)}
timeout_s=${MUTANT_TIMEOUT:-600}
waiver_limit=2
results=build/mutants
base=${MUTANT_BASE:-$results/base}

usage() {
  echo "usage: $0 ID.. | --all | --units FILE | --check [ID..]" >&2
  echo "the test column is unit:NAME (the whole unit testbench) or top:TEST:SEED[:quick]" >&2
  exit 2
}

rows() {
  grep -v -e '^#' -e '^[[:space:]]*$' "$table"
}

test_of() {
  rows | awk -F '\t' -v id="$1" '$1 == id { print $6 }'
}

# One file name per test column, for verdicts and logs.
test_key() {
  tr -c '[:alnum:]_.\n-' '_' <<<"$1"
}

# Digest of every file a test is built from. The mutant folder and the
# notes are left out, so a new row or verdict does not force a new base.
source_digest() {
  find Makefile rtl dv sw tools -path dv/mutants -prune -o -type f -print0 |
    LC_ALL=C sort -z | xargs -0 sha1sum | sha1sum | cut -c1-16
}

# LOCATE
# Line numbers drift as the RTL changes, so the line of a row is the
# occurrence of its old text nearest the recorded line, compared without the
# indentation. Prints that line, or why the row is refused: its text is gone,
# or two occurrences stand equally near on either side. The texts go through
# the environment because awk -v would read backslashes as escapes.
locate() {
  local file=$1 line=$2 old=$3
  [[ -f $file ]] || { echo "$file does not exist"; return 1; }
  OLD=$old awk -v want="$line" '
    function trim(text) { sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text); return text }
    BEGIN { old = trim(ENVIRON["OLD"]); best = 0 }
    trim($0) == old {
      distance = NR > want ? NR - want : want - NR
      if (!best || distance < nearest) { best = NR; nearest = distance; tie = 0 }
      else if (distance == nearest) tie = NR
    }
    END {
      if (!best) { print "no longer holds the old text"; exit 1 }
      if (tie) { printf "holds the old text at lines %d and %d, equally near\n", best, tie; exit 1 }
      print best
    }' "$file"
}

# Writes the file with its line $2 replaced by $3, indentation kept
mutate() {
  local file=$1 line=$2 new=$3
  NEW=$new awk -v n="$line" 'NR == n { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] } { print }' \
    "$file" >"$file.mutant" && mv "$file.mutant" "$file"
}

# DRY RUN
# Applies each row to a scratch copy of its file, with no build, and checks
# that exactly its located line changed. Lists the rows whose line has moved
# and fails on any row that is refused or changes anything else.
check_rows() {
  local scratch failed=0 id file line old new test found changed
  scratch=$(mktemp -d)
  for id in "$@"; do
    file=
    IFS=$'\t' read -r _ file line old new test < <(rows | awk -F '\t' -v id="$id" '$1 == id')
    if [[ -z $file ]]; then
      echo "$id  unknown mutant"
      failed=1
      continue
    fi
    if ! found=$(locate "$file" "$line" "$old"); then
      echo "$id  refused  $file:$line $found"
      failed=1
      continue
    fi
    cp "$file" "$scratch/copy"
    mutate "$scratch/copy" "$found" "$new"
    changed=$(diff "$file" "$scratch/copy" | grep -c '^[<>]')
    if [[ $(diff "$file" "$scratch/copy" | head -1) != "${found}c${found}" || $changed -ne 2 ]]; then
      echo "$id  changes other than exactly $file:$found"
      failed=1
    elif ((found != line)); then
      echo "$id  moved    $file:$line is now line $found"
    else
      echo "$id  ok       $file:$line"
    fi
  done
  rm -rf "$scratch"
  return $failed
}

# Every build goes through verilate.sh, which keeps the objects that a
# mutated line does not reach.
make_in() {
  local tree=$1
  shift
  make -C "$tree" NPROC="${NPROC:-$(nproc)}" VERILATOR="bash $PWD/dv/mutants/verilate.sh" "$@"
}

# BUILD AND RUN ONE TEST
# Builds the test of a row in the tree at $1 and runs it there. Returns the
# exit status of the test, 124 on the wall-clock limit, and 200 when the test
# cannot be built or does not exist.
build_and_run() {
  local tree=$1 test=$2 log=$3 build_log=$4
  local kind=${test%%:*} spec=${test#*:} target unit name seed=1 mode=
  case $kind in
    unit)
      unit=$spec
      [[ -f $tree/dv/unit/$unit/unit.mk ]] || { echo "no unit testbench $unit" >"$build_log"; return 200; }
      target=build/unit/$unit/${unit}_tb
      ;;
    top)
      IFS=: read -r name seed mode <<<"$spec"
      seed=${seed:-1}
      target=build/top/pmr_tb
      ;;
    *)
      echo "unknown test kind $kind" >"$build_log"
      return 200
      ;;
  esac
  # The base copy builds its top level once, before the baselines run in
  # parallel, so they only check that it is there.
  if [[ $tree == "$base" && $kind == top ]]; then
    [[ -x $tree/$target ]] || { echo "no unmutated top level" >"$build_log"; return 200; }
  else
    make_in "$tree" "$target" >"$build_log" 2>&1 || return 200
  fi

  local arguments=()
  case $kind in
    unit)
      read -r -a arguments <"$tree/build/unit/$unit/args"
      ;;
    top)
      arguments=(--test "$name" --seed "$seed")
      [[ $mode == quick ]] && arguments+=(--quick)
      if ! "$tree/$target" --list | grep -qx "$name"; then
        echo "no top-level test $name" >"$build_log"
        return 200
      fi
      ;;
  esac
  timeout "$timeout_s" "$tree/$target" "${arguments[@]}" >"$log" 2>&1
}

# BASELINE
# A row proves nothing when its test already fails on the unmutated tree.
# The unmutated tree is copied to build/mutants/base-DIGEST once per digest
# of its sources, every distinct test of the selection runs there once, and
# its verdict is kept until the sources change. The mutant builds start from
# the objects of this copy.
prepare_base() {
  if [[ ! -f $base/build/digest ]]; then
    rm -rf "$base" && mkdir -p "$base"
    tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C "$base"
    mkdir -p "$base/build"
    basename "$base" >"$base/build/digest"
  fi
}

run_baseline() {
  local test=$1 status key
  key=$(test_key "$test")
  mkdir -p "$base/build/verdicts"
  [[ -f $base/build/verdicts/$key ]] && return 0
  build_and_run "$base" "$test" "$base/build/verdicts/$key.log" "$base/build/verdicts/$key.build.log"
  status=$?
  if ((status == 0)); then
    echo pass >"$base/build/verdicts/$key"
  elif ((status == 200)); then
    echo "no build" >"$base/build/verdicts/$key"
  elif ((status == 124)); then
    echo "wall-clock limit" >"$base/build/verdicts/$key"
  else
    echo "exit $status" >"$base/build/verdicts/$key"
  fi
  printf 'base %-12s %s\n' "$(cat "$base/build/verdicts/$key")" "$test"
}

# ONE MUTANT
# Prints one line and leaves the verdict in build/mutants/ID/verdict. Only a
# failing test or the cycle watchdog of the testbench kills a mutant. A build
# error, a refused row, a failing baseline and the wall-clock limit are
# reported apart and never count as a kill.
run_one() {
  local id=$1 row file line old new test
  row=$(rows | awk -F '\t' -v id="$id" '$1 == id')
  [[ -n $row ]] || { echo "$id  unknown mutant"; return 1; }
  IFS=$'\t' read -r _ file line old new test <<<"$row"

  local work=$results/$id
  rm -rf "$work" && mkdir -p "$work"

  verdict() {
    echo "$1" >"$work/verdict"
    basename "$base" >"$work/tree"
    printf '%s  %-12s %s  %s\n' "$id" "$1" "$test" "$2"
  }

  # A refused row fails the run. Its line must be put right in the table.
  local found
  if ! found=$(locate "$base/$file" "$line" "$old"); then
    verdict refused "$file:$line $found"
    return 0
  fi
  line=$found

  local baseline
  baseline=$(cat "$base/build/verdicts/$(test_key "$test")" 2>/dev/null || echo "not run")
  if [[ $baseline != pass ]]; then
    verdict no-baseline "the test does not pass on the unmutated tree ($baseline)"
    return 0
  fi

  (cd "$base" && tar --exclude=./build -cf - .) | tar -xf - -C "$work"
  local objects=build/top/obj
  [[ $test == unit:* ]] && objects=build/unit/${test#unit:}/obj
  if [[ -d $base/$objects ]]; then
    mkdir -p "$work/${objects%/obj}"
    cp -a "$base/$objects" "$work/$objects"
  fi

  mutate "$work/$file" "$line" "$new"

  # BUILD AND RUN
  local status start=$SECONDS
  build_and_run "$work" "$test" "$work/test.log" "$work/build.log"
  status=$?
  local took="$((SECONDS - start)) s"
  if ((status == 200)); then
    verdict build-error "see $work/build.log"
  elif ((status == 124)); then
    verdict timeout "passed the wall-clock limit of $timeout_s s"
  elif ((status != 0)); then
    verdict killed "exit $status in $took, see $work/test.log"
  else
    verdict survived "every test passed in $took"
  fi
  rm -rf "$work/build/top/obj" "$work/build/unit"/*/obj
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
      exit 1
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
  --baseline)
    run_baseline "$2"
    exit 0
    ;;
  --check)
    shift
    if (($# == 0)); then
      mapfile -t selected < <(rows | cut -f1)
    else
      selected=("$@")
    fi
    check_rows "${selected[@]}"
    exit
    ;;
  "" | -*)
    usage
    ;;
  *)
    selected=("$@")
    ;;
esac

# RUN
# The top level is built in the base copy with every core before the
# baselines share it. The rows then build with NPROC jobs each.
MUTANT_BASE=$results/base-$(source_digest)
export MUTANT_BASE
base=$MUTANT_BASE
prepare_base
mapfile -t tests < <(for id in "${selected[@]}"; do test_of "$id"; done | sort -u)
if grep -q '^top:' <(printf '%s\n' "${tests[@]}"); then
  NPROC=${MUTANT_BASE_NPROC:-$(nproc)} make_in "$base" build/top/pmr_tb >"$base/build/top.log" 2>&1 ||
    echo "the unmutated top level does not build, see $base/build/top.log"
fi
printf '%s\n' "${tests[@]}" | xargs -P "$jobs" -I{} bash "$0" --baseline {}
printf '%s\n' "${selected[@]}" | xargs -P "$jobs" -I{} bash "$0" --one {}

# VERDICTS
# A survivor counts as waived only with a "#waived<TAB>ID<TAB>reason" line in
# the table, and no more than two rows may be waived. A survivor with a
# "#survivor<TAB>ID<TAB>reason" line is an unmet row that is known: it is
# reported on its own line and in the count, and does not fail the run, the
# way a known issue of the test lists does not.
killed=0
missed=0
waived=0
known=0
waiver_rows=$(grep -cP '^#waived\tM[0-9]+\t\S' "$table")
for id in "${selected[@]}"; do
  verdict=$(cat "$results/$id/verdict" 2>/dev/null)
  if [[ $verdict == killed ]]; then
    killed=$((killed + 1))
  elif [[ $verdict == survived ]] && grep -qP "^#waived\t$id\t\S" "$table"; then
    waived=$((waived + 1))
  elif [[ $verdict == survived ]] && grep -qP "^#survivor\t$id\t\S" "$table"; then
    known=$((known + 1))
    echo "known survivor: $id"
  else
    missed=$((missed + 1))
    echo "not killed: $id ${verdict:-no verdict}"
  fi
done
echo "$killed killed, $waived waived, $known known survivors, $missed not killed of ${#selected[@]}"
if ((waiver_rows > waiver_limit)); then
  echo "$waiver_rows waiver lines in $table, at most $waiver_limit are allowed"
  exit 1
fi
((missed == 0))
