#!/usr/bin/env python3
"""Frame sizes of the rate-control runs against their targets and caps."""
import argparse
import os
import sys

TARGET_PERCENT = 5.0
FIELDS = 10


def last_line(path):
    try:
        with open(path) as log:
            lines = [line.strip() for line in log if line.strip()]
    except OSError:
        return None
    return lines[-1] if lines else None


def read_part(name, sizes_path, log_path, frames_expected, problems):
    summary = last_line(log_path)
    if summary is None or not summary.endswith(" 0 failed"):
        problems.append(("frame-sizes-run", "%s: the test did not pass (%s)" % (name, summary or "no log")))
    frames = []
    if os.path.exists(sizes_path):
        with open(sizes_path) as sizes:
            for number, line in enumerate(sizes, 1):
                fields = line.split()
                if len(fields) != FIELDS:
                    problems.append(("frame-sizes-run", "%s: line %d of %s has %d fields, %d expected"
                                     % (name, number, sizes_path, len(fields), FIELDS)))
                    continue
                frames.append(fields)
    if len(frames) != frames_expected:
        problems.append(("frame-sizes-run",
                         "%s: %d frames measured, %d expected" % (name, len(frames), frames_expected)))
    return frames


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--frames", type=int, required=True, help="frames expected per part")
    parser.add_argument("parts", nargs="+",
                        help="NAME=SIZES_FILE,LOG_FILE[,FRAMES] for each part")
    args = parser.parse_args()

    problems = []
    rows = []
    for part in args.parts:
        name, files = part.split("=", 1)
        files = files.split(",")
        sizes_path, log_path = files[0], files[1]
        frames = int(files[2]) if len(files) > 2 else args.frames
        for fields in read_part(name, sizes_path, log_path, frames, problems):
            rows.append((name, fields))

    # A frame outside 5% is exempt only when its own reports show that the coder floor set
    # QPs or the coder allowance dropped residual. Every part must also hold a frame within
    # 5% of its target, one at which the coder did not bind.
    print("%-34s %10s %10s %10s %9s %6s %6s" % ("frame", "target", "cap", "bits", "deviation",
                                                 "floor", "drops"))
    over_cap = []
    missed = []
    exempt = []
    within = 0
    worst = 0.0
    held = {}
    for part, fields in rows:
        name = fields[0]
        target, cap, bits = int(fields[4]), int(fields[5]), int(fields[6])
        deviation = float(fields[7])
        floor_ctus, coder_drops = int(fields[8]), int(fields[9])
        binds = floor_ctus > 0 or coder_drops > 0
        held.setdefault(part, 0)
        mark = ""
        if cap and bits > cap:
            over_cap.append(name)
            mark = "  OVER CAP"
        elif abs(deviation) > TARGET_PERCENT:
            if binds:
                reasons = []
                if floor_ctus:
                    reasons.append("coder floor in %d CTUs" % floor_ctus)
                if coder_drops:
                    reasons.append("%d coder drops" % coder_drops)
                exempt.append((name, bits, ", ".join(reasons)))
                mark = "  exempt"
            else:
                missed.append(name)
                mark = "  MISS"
        else:
            within += 1
            held[part] += 1
        if abs(deviation) > abs(worst):
            worst = deviation
        print("%-34s %10d %10d %10d %8.2f%% %6d %6d%s"
              % (name, target, cap, bits, deviation, floor_ctus, coder_drops, mark))

    for part, count in sorted(held.items()):
        if count == 0:
            problems.append(("frame-target", "%s: no frame within %.0f%% of its target" % (part, TARGET_PERCENT)))

    print("%d frames, %d within %.0f%% of target, %d exempt, %d missed, %d over the cap, "
          "worst deviation %+.2f%%" % (len(rows), within, TARGET_PERCENT, len(exempt),
                                      len(missed), len(over_cap), worst))
    for name, bits, reason in exempt:
        print("exempt %s: %d bits, %s" % (name, bits, reason))
    for name in missed:
        print("CHECK-FAIL frame-target: %s outside %.0f%% of its target" % (name, TARGET_PERCENT))
    for name in over_cap:
        print("CHECK-FAIL frame-cap: %s over its cap" % name)
    for check, problem in problems:
        print("CHECK-FAIL %s: %s" % (check, problem))
    failed = len(missed) + len(over_cap) + len(problems)
    print("%d passed, %d failed" % (len(rows) - len(missed) - len(over_cap), failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
