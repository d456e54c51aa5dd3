#!/usr/bin/env python3
"""Verdict of one gate-level or unknown-start run, from its log, exit status and usage."""
import argparse
import pathlib
import re
import sys

SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed$")
KNOWN = re.compile(r"^known outputs checked in (\d+) cycles from R")
UNKNOWN = re.compile(r"x-check: (.*) is unknown .* in cycle (\d+), R \+ (\d+)")
TIMEOUT_STATUS = 124


def read(path):
    try:
        return path.read_text(errors="replace")
    except OSError:
        return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--name", required=True)
    parser.add_argument("--folder", required=True, type=pathlib.Path)
    parser.add_argument("--min-known-cycles", type=int, default=0,
                        help="fail unless the outputs were checked in at least this many cycles")
    args = parser.parse_args()

    problems = []
    log = read(args.folder / "sim.log")
    status_text = read(args.folder / "exit.txt")
    usage = []
    for line in (read(args.folder / "usage.txt") or "").splitlines():
        if line.startswith("usage "):
            usage = line.split()[1:]

    if log is None:
        problems.append("no log, the run did not start")
        log = ""
    try:
        status = int((status_text or "").strip())
    except ValueError:
        status = None
        problems.append("no exit status")
    if status == TIMEOUT_STATUS:
        problems.append("time-out")
    elif status not in (None, 0):
        problems.append(f"exit status {status}")

    lines = log.splitlines()
    summaries = [SUMMARY.match(line.strip()) for line in lines]
    summaries = [match for match in summaries if match]
    if not summaries:
        problems.append("no closing 'N passed, M failed' line")
    else:
        passed, failed = (int(group) for group in summaries[-1].groups())
        if failed:
            problems.append(f"{failed} checks failed")
        if passed == 0:
            problems.append("no check passed")

    known = [KNOWN.match(line) for line in lines]
    known = [int(match.group(1)) for match in known if match]
    if args.min_known_cycles:
        if not known:
            problems.append("no count of the cycles with known outputs")
        elif known[-1] < args.min_known_cycles:
            problems.append(f"outputs checked in {known[-1]} cycles, fewer than {args.min_known_cycles}")

    first = {}
    for line in lines:
        match = UNKNOWN.search(line)
        if match and match.group(1) not in first:
            first[match.group(1)] = (match.group(2), match.group(3))
    for name, (cycle, after) in first.items():
        print(f"{args.name}: {name} first unknown in cycle {cycle} (R + {after})")
    for line in lines:
        if line.startswith("CHECK-FAIL"):
            print(f"{args.name}: {line}")

    figures = ""
    if len(usage) >= 2:
        seconds = float(usage[0])
        figures = f", {int(seconds) // 60}:{int(seconds) % 60:02d} min, {int(usage[1]) / 1e6:.1f} GB"
    checked = f", outputs known in {known[-1]} cycles" if known else ""
    if problems:
        print(f"{args.name}: FAILED ({'; '.join(problems)}){checked}{figures}, log {args.folder}/sim.log")
        return 1
    print(f"{args.name}: passed, {passed} checks{checked}{figures}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
