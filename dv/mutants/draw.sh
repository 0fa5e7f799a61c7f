#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
per_class=15
first_id=1
pass_phrase=pamiers-mutants

# A later draw only adds rows: "--add N" draws N new lines, about half in
# control logic, from a source of its own, skips lines already in the table,
# and appends them with the next unused numbers. It replaces rows whose lines
# are gone, which stay in the table as comments starting with #left. Files
# named after N restrict the draw to them, for units added since the last
# draw.
only_files=()
if [[ ${1:-} == --add ]]; then
  [[ ${2:-} =~ ^[0-9]+$ ]] || { echo "usage: $0 --add N [FILE...]" >&2; exit 2; }
  only_files=("${@:3}")
  for file in "${only_files[@]}"; do
    [[ -f $file ]] || { echo "no file $file" >&2; exit 2; }
  done
  last_id=$(grep -oP '^(#left\t)?M\K[0-9]+' "$table" | sort -n | tail -n 1)
  first_id=$((10#$last_id + 1))
  pass_phrase=pamiers-mutants-add-$first_id
  add_total=$2
  output=$(mktemp)
else
  output=${1:-$table}
  if [[ $output == "$table" ]] && grep -qv '^#' "$table" 2>/dev/null; then
    echo "$table already holds mutants; they are drawn only once" >&2
    exit 1
  fi
fi

# Synchronizers, the top level and the SRAM wrapper carry no logic of their own.
units=$(ls rtl/*/*.v | grep -v -e pmr_top.v -e pmr_table_ram.v -e pmr_sync_bit.v -e pmr_reset_sync.v)
if ((${#only_files[@]} > 0)); then
  units=$(printf '%s\n' "${only_files[@]}" | grep -xF -f <(printf '%s\n' $units) || true)
  [[ -n $units ]] || { echo "none of the named files is a unit with logic" >&2; exit 2; }
fi

seeded_bytes() {
  openssl enc -aes-256-ctr -pass pass:$pass_phrase -nosalt -pbkdf2 </dev/zero 2>/dev/null
}

# CANDIDATE LINES
# One row per line that a fault of the operator list fits: file, line, class
# (control or data), the operators that fit, and the text.
candidates=$(
  python3 - $units <<'EOF'
import re
import sys

OPERATORS = [
    ("==", r"==", "!="),
    ("!=", r"!=", "=="),
    ("&&", r"&&", "||"),
    ("||", r"\|\|", "&&"),
    ("+", r"(?<=[\w)\]]) \+ (?=[\w(])", " - "),
    ("-", r"(?<=[\w)\]]) - (?=[\w(])", " + "),
    ("const", r"\b(\d+)'d(\d+)\b", None),
    ("invert", r"\bif \((.*)\)(?= begin$|$)", None),
    ("swap", r"^(.*\S) \? ([^?:]+) : ([^?:]+);$", None),
    ("drop", r" [&|^] [~!]?[\w.]+(\[[^\]]*\])?", ""),
]
CONTROL = re.compile(
    r"state|_en\b|enable|valid|ready|req|ack|done|busy|start|abort|gnt|grant"
    r"|pend|settl|idle|owner|own_|_sel\b|last", re.I)
SKIP = re.compile(
    r"^\s*(localparam|parameter|input|output|inout|wire|reg|integer|genvar"
    r"|`|module|endmodule|for\b|\.|\))")

for path in sys.argv[1:]:
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            code = line.split("//", 1)[0].rstrip()
            text = code.strip()
            if not text or SKIP.match(code) or "\t" in text or re.search(r"rst|por_n", text):
                continue
            fits = [name for name, pattern, _ in OPERATORS if re.search(pattern, text)]
            if not fits:
                continue
            branch = re.match(r"(end else )?(if|case)\b", text)
            assignment = re.search(r"<=|^assign\b", text)
            if branch or (assignment and CONTROL.search(text.split("=", 1)[0])):
                kind = "control"
            elif assignment:
                kind = "data"
            else:
                continue
            print(f"{path}\t{number}\t{kind}\t{','.join(fits)}\t{text}")
EOF
)

# Lines already in the table are not drawn again.
if [[ -n ${add_total:-} ]]; then
  taken=$(grep -v '^#' "$table" | cut -f2,4)
  candidates=$(awk -F '\t' 'NR == FNR { taken[$1 "\t" $2] = 1; next } !(($1 "\t" $5) in taken)' \
    <(printf '%s\n' "$taken") <(printf '%s\n' "$candidates"))
fi

# At most two lines of one file in each class, so the faults spread over the
# units. awk reads to the end rather than head, which would end the pipe
# early and fail it under pipefail.
draw_class() {
  grep -P "^[^\t]*\t[^\t]*\t$1\t" <<<"$candidates" |
    shuf --random-source=<(seeded_bytes) |
    awk -F '\t' -v limit="$2" '++seen[$1] <= 2 && ++taken <= limit'
}
if [[ -n ${add_total:-} ]]; then
  control_count=$(((add_total + 1) / 2))
  data_count=$((add_total / 2))
else
  control_count=$per_class
  data_count=$per_class
fi
control=$(draw_class control "$control_count")
data=$(draw_class data "$data_count")
drawn=$(printf '%s\n%s\n' "$control" "$data" | grep -c . || true)
if ((drawn != control_count + data_count)); then
  echo "only $drawn candidate lines found; expected $((control_count + data_count))" >&2
  exit 1
fi

# FAULTS
# Each line takes one of the operators that fit it, drawn from the same source.
printf '%s\n%s\n' "$control" "$data" | python3 <(
  cat <<'EOF'
import glob
import re
import sys

ops = sys.argv[1].split()


def unit_of(path):
    """The unit testbench that builds the file, preferring one named after it."""
    module = path.rsplit("/", 1)[1][:-2]
    benches = []
    for makefile in sorted(glob.glob("dv/unit/*/unit.mk")):
        with open(makefile) as handle:
            if re.search(rf"(^|\s){re.escape(path)}(\s|$)", handle.read()):
                benches.append(makefile.split("/")[2])
    named = [bench for bench in benches if bench in module]
    return (named or benches or [module.replace("pmr_", "", 1)])[0]

first = int(sys.argv[2])
if first == 1:
    print("# Deliberate test bugs. run.sh applies each to a copy of the tree under build/mutants;")
    print("# they are never applied to the product.")
    print("# id\tfile\tline\told\tnew\ttest")
for row, (line, pick) in enumerate(zip(sys.stdin.read().splitlines(), ops), first):
    path, number, kind, fits, text = line.split("\t")
    fits = fits.split(",")
    name = fits[int(pick) % len(fits)]
    if name == "const":
        new = re.sub(r"\b(\d+)'d(\d+)\b",
                     lambda m: f"{m.group(1)}'d{(int(m.group(2)) + 1) % (1 << int(m.group(1)))}",
                     text, count=1)
    elif name == "invert":
        new = re.sub(r"\bif \((.*)\)(?= begin$|$)", r"if (!(\1))", text, count=1)
        new = re.sub(r"if \(!\(!(\w+)\)\)", r"if (\1)", new)
    elif name == "swap":
        new = re.sub(r"^(.*\S) \? ([^?:]+) : ([^?:]+);$", r"\1 ? \3 : \2;", text, count=1)
    else:
        pattern, replacement = {
            "==": (r"==", "!="), "!=": (r"!=", "=="), "&&": (r"&&", "||"),
            "||": (r"\|\|", "&&"), "+": (r"(?<=[\w)\]]) \+ (?=[\w(])", " - "),
            "-": (r"(?<=[\w)\]]) - (?=[\w(])", " + "),
            "drop": (r" [&|^] [~!]?[\w.]+(\[[^\]]*\])?", ""),
        }[name]
        new = re.sub(pattern, replacement, text, count=1)
    if new == text:
        sys.exit(f"{path}:{number}: the fault {name} leaves the line unchanged")
    print(f"M{row:02d}\t{path}\t{number}\t{text}\t{new}\tunit:{unit_of(path)}")
EOF
) "$(seq 1 "$drawn" | shuf --random-source=<(seeded_bytes) | tr '\n' ' ')" "$first_id" >"$output"

if [[ -n ${add_total:-} ]]; then
  cat "$output" >>"$table"
  rm -f "$output"
  output=$table
fi
echo "drew $drawn mutants into $output"
