#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
LINE = re.compile(
    r"^layout (?:corner (\w+) setup (-?[\d.]+) hold (-?[\d.]+)|unrouted (\d+))$")


def find_one(unit_dir, pattern):
    found = sorted(unit_dir.glob(pattern))
    if len(found) != 1:
        raise ValueError(f"expected one {pattern}, found {len(found)}")
    return found[0]


def check_unit(unit_dir):
    name = unit_dir.name
    problems = []
    row = {"unit": name}

    # ROUTER
    route = json.loads(find_one(unit_dir, "logs/*/*/base/5_2_route.json").read_text())
    drc = route.get("detailedroute__route__drc_errors")
    if drc is None:
        problems.append("no router DRC count")
    elif drc != 0:
        problems.append(f"{drc} router DRC violations")

    finish = json.loads(find_one(unit_dir, "logs/*/*/base/6_report.json").read_text())
    for key in ("finish__design__instance__area__stdcell",
                "finish__design__instance__area__macros",
                "finish__design__instance__count__stdcell",
                "finish__design__die__area"):
        if key not in finish:
            problems.append(f"no {key}")
    row["area"] = (finish.get("finish__design__instance__area__stdcell", 0)
                   + finish.get("finish__design__instance__area__macros", 0))
    row["cells"] = finish.get("finish__design__instance__count__stdcell", 0)
    row["die"] = finish.get("finish__design__die__area", 0)

    # TIMING AND WIRES
    slacks = {}
    unrouted = None
    report = find_one(unit_dir, "logs/*/*/base/layout_report.log")
    for line in report.read_text().splitlines():
        if not line.startswith("layout "):
            continue
        match = LINE.match(line.strip())
        if not match:
            problems.append(f"unparsed line: {line.strip()}")
        elif match.group(4) is not None:
            if unrouted is not None:
                problems.append("more than one count of unrouted nets")
            unrouted = int(match.group(4))
        else:
            if match.group(1) in slacks:
                problems.append(f"more than one slack line at the {match.group(1)} corner")
            slacks[match.group(1)] = (float(match.group(2)), float(match.group(3)))
    if unrouted is None:
        problems.append("no count of unrouted nets")
    elif unrouted:
        problems.append(f"{unrouted} unrouted nets")
    for corner in CORNERS:
        if corner not in slacks:
            problems.append(f"no slack at the {corner} corner")
            continue
        setup, hold = slacks[corner]
        row[f"setup_{corner}"], row[f"hold_{corner}"] = setup, hold
        if setup < 0:
            problems.append(f"setup slack {setup} at the {corner} corner")
        if hold < 0:
            problems.append(f"hold slack {hold} at the {corner} corner")
    return row, problems


def main():
    failed = False
    print(f"{'unit':14} {'area um2':>10} {'cells':>7} {'die um2':>10}"
          f" {'setup slow':>10} {'setup fast':>10} {'hold slow':>9} {'hold fast':>9}  verdict")
    for arg in sys.argv[1:]:
        unit_dir = Path(arg)
        try:
            row, problems = check_unit(unit_dir)
        except (OSError, ValueError) as error:
            row, problems = {"unit": unit_dir.name}, [str(error)]
        failed |= bool(problems)

        def cell(key, width, form):
            return format(row[key], form).rjust(width) if key in row else "-".rjust(width)

        print(f"{row['unit']:14} {cell('area', 10, '.0f')} {cell('cells', 7, 'd')}"
              f" {cell('die', 10, '.0f')} {cell('setup_slow', 10, '.3f')}"
              f" {cell('setup_fast', 10, '.3f')} {cell('hold_slow', 9, '.3f')}"
              f" {cell('hold_fast', 9, '.3f')}  {'fail' if problems else 'pass'}")
        for problem in problems:
            print(f"  {problem}")
    return 1 if failed or len(sys.argv) < 2 else 0


if __name__ == "__main__":
    sys.exit(main())
