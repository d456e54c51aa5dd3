#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the RTL from the simulator's merged lcov file."""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

TARGET = 90.0


def fail(message):
    print(f"coverage: {message}", file=sys.stderr)
    sys.exit(1)


def read_info(path):
    if not path.is_file():
        fail(f"{path} is missing")
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    source = None
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if text.startswith("SF:"):
            source = text[3:]
        elif text.startswith("DA:"):
            line, count = text[3:].split(",")[:2]
            lines[source][int(line)] = max(lines[source].get(int(line), 0), int(count))
        elif text.startswith("BRDA:"):
            line, block, branch, count = text[5:].split(",")
            key = (int(line), block, branch)
            hits = 0 if count == "-" else int(count)
            branches[source][key] = branches[source].get(key, 0) + hits
        elif text.startswith(("TN:", "BRF:", "BRH:", "LF:", "LH:", "FN", "end_of_record")) or not text:
            continue
        else:
            fail(f"{path}:{number}: unparsed line: {text}")
    return lines, branches


# A waiver is "FILE:FIRST[-LAST] reason", the reason being required
def read_waivers(path):
    waivers = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        match = re.fullmatch(r"(\S+):(\d+)(?:-(\d+))?\s+(\S.*)", text)
        if not match:
            fail(f"{path}:{number}: a waiver needs FILE:LINE[-LINE] and a reason")
        first = int(match.group(2))
        last = int(match.group(3) or first)
        waivers.append([match.group(1), first, last, match.group(4), 0])
    return waivers


def relative(source, root):
    try:
        return str(Path(source).resolve().relative_to(root))
    except ValueError:
        return source


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--info", type=Path, required=True)
    parser.add_argument("--dat", type=Path, required=True, help="merged coverage data, for the cover points")
    parser.add_argument("--waivers", type=Path, required=True)
    parser.add_argument("--report", type=Path, required=True)
    args = parser.parse_args()

    root = Path.cwd().resolve()
    lines, branches = read_info(args.info)
    waivers = read_waivers(args.waivers)

    table = []
    totals = [0, 0, 0, 0]
    for source in sorted(set(lines) | set(branches)):
        name = relative(source, root)
        if not name.startswith("rtl/"):
            continue
        row = [0, 0, 0, 0]
        for line, count in lines[source].items():
            if waived(waivers, name, line):
                continue
            row[0] += 1
            row[1] += count > 0
        for (line, _, _), count in branches[source].items():
            if waived(waivers, name, line):
                continue
            row[2] += 1
            row[3] += count > 0
        table.append((name, row))
        totals = [a + b for a, b in zip(totals, row)]
    if not table or totals[0] == 0:
        fail("no RTL line was instrumented")

    stale = [w for w in waivers if w[4] == 0]
    user = read_user(args.dat)
    missed_points = [name for name, count in user if count == 0]

    line_share = 100.0 * totals[1] / totals[0]
    branch_share = 100.0 * totals[3] / totals[2] if totals[2] else 0.0
    with args.report.open("w") as report:
        report.write("file lines_hit lines branches_hit branches\n")
        for name, row in table:
            report.write(f"{name} {row[1]} {row[0]} {row[3]} {row[2]}\n")
        report.write(f"total {totals[1]} {totals[0]} {totals[3]} {totals[2]}\n")
        for name, count in user:
            report.write(f"cover {name} {count}\n")
    print(f"coverage: lines {line_share:.1f}% ({totals[1]} of {totals[0]}), "
          f"branches {branch_share:.1f}% ({totals[3]} of {totals[2]}), "
          f"cover points {len(user) - len(missed_points)} of {len(user)} hit, "
          f"{len(waivers)} waivers; report {args.report}")
    # Each miss is named as its own check, so that the cover points can be excused alone
    failures = []
    if line_share < TARGET:
        failures.append(("line-coverage", f"lines {line_share:.1f}%, target {TARGET:.0f}%"))
    if branch_share < TARGET:
        failures.append(("branch-coverage", f"branches {branch_share:.1f}%, target {TARGET:.0f}%"))
    for waiver in stale:
        failures.append(("stale-waivers", f"waiver matches no coverage point: {waiver[0]}:{waiver[1]}"))
    if not user:
        failures.append(("cover-data", "no cover point was recorded"))
    for name in missed_points:
        failures.append(("cover-points", f"cover point never hit: {name}"))
    for check, text in failures:
        print(f"CHECK-FAIL {check}: {text}")
    ok = not failures
    sys.exit(0 if ok else 1)


def waived(waivers, name, line):
    for waiver in waivers:
        if waiver[0] == name and waiver[1] <= line <= waiver[2]:
            waiver[4] += 1
            return True
    return False


# Cover points are the "user" entries of the merged data, named by their hierarchy
def read_user(path):
    if not path.is_file():
        fail(f"{path} is missing")
    points = defaultdict(int)
    for number, text in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if text.startswith("#"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if not match:
            fail(f"{path}:{number}: unparsed line")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        if fields.get("t") == "user":
            points[fields.get("h", fields.get("o", "?"))] += int(match.group(2))
    return sorted(points.items())


if __name__ == "__main__":
    main()
