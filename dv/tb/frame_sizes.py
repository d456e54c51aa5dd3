#!/usr/bin/env python3
"""Frame sizes of the rate-control runs against their targets and caps."""
import argparse
import os
import sys

TARGET_PERCENT = 5.0


def last_line(path):
    try:
        with open(path) as log:
            lines = [line.strip() for line in log if line.strip()]
    except OSError:
        return None
    return lines[-1] if lines else None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--frames", type=int, required=True, help="frames expected per part")
    parser.add_argument("parts", nargs="+", help="NAME=SIZES_FILE,LOG_FILE for each part")
    args = parser.parse_args()

    rows = []
    problems = []
    for part in args.parts:
        name, files = part.split("=", 1)
        sizes_path, log_path = files.split(",", 1)
        summary = last_line(log_path)
        if summary is None or not summary.endswith(" 0 failed"):
            problems.append("%s: the test did not pass (%s)" % (name, summary or "no log"))
        frames = []
        if os.path.exists(sizes_path):
            with open(sizes_path) as sizes:
                for line in sizes:
                    fields = line.split()
                    if len(fields) == 8:
                        frames.append(fields)
        if len(frames) != args.frames:
            problems.append("%s: %d frames measured, %d expected" % (name, len(frames), args.frames))
        rows.extend(frames)

    print("%-34s %10s %10s %10s %9s" % ("frame", "target", "cap", "bits", "deviation"))
    over_cap = 0
    over_target = 0
    worst = 0.0
    for name, _source, _size, _format, target, cap, bits, deviation in rows:
        target, cap, bits, deviation = int(target), int(cap), int(bits), float(deviation)
        mark = ""
        if bits > cap:
            over_cap += 1
            mark = "  OVER CAP"
        elif abs(deviation) > TARGET_PERCENT:
            over_target += 1
            mark = "  MISS"
        if abs(deviation) > abs(worst):
            worst = deviation
        print("%-34s %10d %10d %10d %8.2f%%%s" % (name, target, cap, bits, deviation, mark))

    print("%d frames, worst deviation from target %+.2f%%, %d beyond %.0f%%, %d over the cap"
          % (len(rows), worst, over_target, TARGET_PERCENT, over_cap))
    for problem in problems:
        print("FAIL " + problem)
    failed = over_cap + len(problems)
    print("%d passed, %d failed" % (len(rows) - over_cap, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
