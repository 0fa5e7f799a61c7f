#!/usr/bin/env bash
set -euo pipefail

simulator=${MUTANT_SIMULATOR:-verilator}
arguments=()
make_flags=()
jobs=1
folder=
build=0
while (($# > 0)); do
  case $1 in
    --build) build=1 ;;
    -j) jobs=$2; shift ;;
    -MAKEFLAGS) make_flags+=("$2"); shift ;;
    --Mdir) folder=$2; arguments+=("$1" "$2"); shift ;;
    *) arguments+=("$1") ;;
  esac
  shift
done
[[ -n $folder ]] || { echo "verilate.sh: no --Mdir given" >&2; exit 2; }

# KEEP THE COPIED FILES
saved=$folder.before
rm -rf "$saved" && mkdir -p "$saved"
find "$folder" -maxdepth 1 -type f \( -name '*.cpp' -o -name '*.h' -o -name '*.mk' \) \
  -exec cp -p {} "$saved"/ \; 2>/dev/null || true

"$simulator" "${arguments[@]}"

# RESTORE THE TIMES OF UNCHANGED FILES
# The simulator writes every file anew, so a file that came out the same as
# its copy from the base build takes back the time of that copy, and make
# compiles only what the changed line reaches.
for file in "$saved"/*; do
  [[ -e $file ]] || continue
  generated=$folder/${file##*/}
  if [[ -f $generated ]] && cmp -s "$file" "$generated"; then
    touch -r "$file" "$generated"
  fi
done
rm -rf "$saved"

# The generated makefile names the output path of its own tree, so it always
# differs from the copy and would rebuild the simulator's library objects,
# which no line of the design reaches. Those objects are marked up to date.
find "$folder" -maxdepth 1 -name 'verilated*.o' -exec touch {} +

# COMPILE
if ((build)); then
  makefile=$(cd "$folder" && ls V*.mk | grep -v -e "_classes.mk$")
  make -C "$folder" -f "$makefile" -j "$jobs" "${make_flags[@]}"
fi
