#!/usr/bin/env python3

import argparse
import glob
import os
import re
import subprocess
import sys
from collections import defaultdict

RTL_PREFIX = "rtl/"
ARMS = ("if", "elsif", "else", "case")  # line points that are arms of a branch


def fail(text):
    print(f"coverage: {text}")
    sys.exit(1)


# MERGE
def merge(data_dir, merged):
    files = sorted(glob.glob(os.path.join(data_dir, "*.dat")))
    if not files:
        fail(f"no coverage data in {data_dir}")
    if os.path.exists(merged):
        os.remove(merged)
    done = subprocess.run(["verilator_coverage", "--write", merged] + files,
                          stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if done.returncode != 0 or not os.path.exists(merged):
        print(done.stdout)
        fail("verilator_coverage could not merge the data")
    return len(files)


# PARSE
def parse(merged):
    points = []
    with open(merged, encoding="latin-1") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", line)
            if not match:
                fail(f"{merged}:{number}: unparsed line")
            fields = {}
            for item in match.group(1).split("\x01"):
                if not item:
                    continue
                key, _, value = item.partition("\x02")
                fields[key] = value
            if not all(key in fields for key in ("f", "l", "t")):
                fail(f"{merged}:{number}: point without file, line or type")
            points.append((fields, int(match.group(2))))
    if not points:
        fail(f"{merged} holds no coverage points")
    return points


def source_lines(fields):
    text = fields.get("S")
    if not text:
        return [int(fields["l"])]
    lines = []
    for part in text.split(","):
        low, _, high = part.partition("-")
        lines.extend(range(int(low), int(high or low) + 1))
    return lines


def relative(path):
    return os.path.relpath(os.path.abspath(path))


# EXCLUSIONS
# One exclusion a line: file, source text, reason, separated by tabs. The text
# gives one or more lines joined by " | ", and a point is excluded when the
# line it starts on and the lines after it contain them in turn, so the entry
# follows the code when the file is edited. White space is not compared.
def read_exclusions(path):
    entries = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = [field.strip() for field in line.rstrip("\n").split("\t") if field.strip()]
            if len(fields) != 3:
                fail(f"{path}:{number}: expected file, source text and reason separated by tabs")
            parts = [squeeze(part) for part in fields[1].split(" | ")]
            entries.append({"file": fields[0], "parts": parts, "text": fields[1], "reason": fields[2],
                            "where": f"{path}:{number}", "points": 0})
    return entries


def squeeze(text):
    return "".join(text.split())


def read_covers(path):
    names = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.split("#", 1)[0].strip()
            if text:
                names.append(text)
    if not names:
        fail(f"{path} lists no cover points")
    return names


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--merged", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--covers", required=True)
    parser.add_argument("--lines", type=float, required=True)
    parser.add_argument("--branches", type=float, required=True)
    parser.add_argument("--uncovered", help="file for the list of missed points")
    args = parser.parse_args()

    runs = merge(args.data, args.merged)
    points = parse(args.merged)
    exclusions = read_exclusions(args.exclusions)
    wanted = read_covers(args.covers)
    sources = {}

    def text_of(path, line):
        if path not in sources:
            if not os.path.exists(path):
                fail(f"source {path} of a coverage point is missing")
            with open(path, encoding="latin-1") as handle:
                sources[path] = handle.read().split("\n")
        lines = sources[path]
        return lines[line - 1].strip() if 0 < line <= len(lines) else ""

    def matches(entry, path, line):
        if entry["file"] != path:
            return False
        return all(part in squeeze(text_of(path, line + offset))
                   for offset, part in enumerate(entry["parts"]))

    # SUM OVER INSTANCES AND BUILDS
    code = defaultdict(int)
    covers = defaultdict(int)
    for fields, count in points:
        path = relative(fields["f"])
        kind = fields["t"]
        if kind == "user":
            name = fields.get("o", "")
            if name:
                covers[name] += count
            continue
        if not path.startswith(RTL_PREFIX) or kind not in ("line", "branch"):
            continue
        key = (path, int(fields["l"]), fields.get("n", ""), kind, fields.get("o", ""),
               fields.get("S", ""))
        code[key] += count

    # CLASSIFY
    line_hits = {}
    branches = {}
    excluded = 0
    for key, count in code.items():
        path, line, column, kind, comment, span = key
        entry = next((e for e in exclusions if matches(e, path, line)), None)
        if entry:
            entry["points"] += 1
            entry["hits"] = entry.get("hits", 0) + count
            excluded += 1
            continue
        if kind == "branch" or comment in ARMS:
            branches[key] = count
        for number in source_lines({"l": str(line), "S": span}):
            line_hits[(path, number)] = max(line_hits.get((path, number), 0), count)

    stale = [e for e in exclusions if e["points"] == 0]
    for entry in stale:
        print(f"coverage: exclusion at {entry['where']} matches no point ({entry['file']}: {entry['text']})")
    reached = [e for e in exclusions if e.get("hits", 0) > 0]
    for entry in reached:
        print(f"coverage: exclusion at {entry['where']} covers code that ran {entry['hits']} times")

    # PER FILE
    per_file = defaultdict(lambda: [0, 0, 0, 0])
    for (path, _), count in line_hits.items():
        per_file[path][0] += 1
        per_file[path][1] += count > 0
    for key, count in branches.items():
        per_file[key[0]][2] += 1
        per_file[key[0]][3] += count > 0
    print(f"{'file':44} {'lines':>14} {'branches':>14}")
    for path in sorted(per_file):
        total, hit, btotal, bhit = per_file[path]
        lpct = 100.0 * hit / total if total else 100.0
        bpct = 100.0 * bhit / btotal if btotal else 100.0
        print(f"{path:44} {hit:5}/{total:<5} {lpct:5.1f} {bhit:5}/{btotal:<5} {bpct:5.1f}")

    if args.uncovered:
        with open(args.uncovered, "w") as handle:
            for (path, number), count in sorted(line_hits.items()):
                if count == 0:
                    handle.write(f"line   {path}:{number}  {text_of(path, number)}\n")
            for key, count in sorted(branches.items()):
                if count == 0:
                    handle.write(f"branch {key[0]}:{key[1]} {key[4]}  {text_of(key[0], key[1])}\n")

    # COVER POINTS
    print()
    print(f"{'cover point':44} {'count':>10}")
    missed_covers = []
    for name in wanted:
        count = covers.get(name)
        shown = "absent" if count is None else str(count)
        print(f"{name:44} {shown:>10}")
        if not count:
            missed_covers.append(name)
    unlisted = sorted(set(covers) - set(wanted))
    for name in unlisted:
        print(f"coverage: cover point {name} is not listed in {args.covers}")

    # SUMMARY
    line_total = len(line_hits)
    line_hit = sum(1 for count in line_hits.values() if count > 0)
    branch_total = len(branches)
    branch_hit = sum(1 for count in branches.values() if count > 0)
    if not line_total or not branch_total:
        fail("no RTL lines or branches in the data")
    line_pct = 100.0 * line_hit / line_total
    branch_pct = 100.0 * branch_hit / branch_total
    hit_covers = len(wanted) - len(missed_covers)
    print()
    print(f"{runs} coverage files, {excluded} points excluded by {len(exclusions)} entries")
    print(f"lines {line_hit}/{line_total} {line_pct:.1f} %, branches {branch_hit}/{branch_total} "
          f"{branch_pct:.1f} %, cover points {hit_covers}/{len(wanted)} hit")

    problems = []
    if line_pct < args.lines:
        problems.append(f"lines below {args.lines:g} %")
    if branch_pct < args.branches:
        problems.append(f"branches below {args.branches:g} %")
    if missed_covers:
        problems.append("cover points never hit: " + ", ".join(missed_covers))
    if stale:
        problems.append(f"{len(stale)} exclusions match nothing")
    if reached:
        problems.append(f"{len(reached)} exclusions cover code that ran")
    if unlisted:
        problems.append(f"{len(unlisted)} cover points not listed")
    if problems:
        fail("; ".join(problems))
    print("coverage passed")


if __name__ == "__main__":
    main()
