#!/usr/bin/env python3
"""BD-rate of the block's decision against the model's exhaustive decision."""
import argparse
import concurrent.futures
import hashlib
import json
import os
import re
import subprocess
import sys

import numpy as np

QPS = (22, 27, 32, 37)
TARGET_PERCENT = 3.0


def read_planes(path, width, height, p010):
    dtype = np.dtype("<u2") if p010 else np.uint8
    data = np.fromfile(path, dtype=dtype).astype(np.float64)
    if p010:
        data = np.floor(data / 64)
    frame = width * height * 3 // 2
    frames = data.size // frame
    data = data[: frames * frame].reshape(frames, frame)
    luma = data[:, : width * height]
    chroma = data[:, width * height:].reshape(frames, -1, 2)
    return luma, chroma[:, :, 0], chroma[:, :, 1]


def psnr(reference, decoded, peak):
    error = np.mean((reference - decoded) ** 2)
    return 100.0 if error == 0 else 10.0 * np.log10(peak * peak / error)


def encode(model, picture, width, height, fmt, qp, exhaustive, work, options):
    stem = os.path.join(work, "%s_q%d_%s" % (os.path.basename(picture), qp,
                                             "exhaustive" if exhaustive else "block"))
    subprocess.run([model, "-i", picture, "-o", stem + ".hevc", "--recon", stem + ".yuv",
                    "--width", str(width), "--height", str(height), "--format", fmt,
                    "--qp", str(qp), "--exhaustive", "1" if exhaustive else "0"] + options,
                   check=True, stdout=subprocess.DEVNULL)
    bits = os.path.getsize(stem + ".hevc") * 8
    p010 = fmt == "p010"
    peak = 1023.0 if p010 else 255.0
    source = read_planes(picture, width, height, p010)
    recon = read_planes(stem + ".yuv", width, height, p010)
    values = [psnr(s, r, peak) for s, r in zip(source, recon)]
    return bits, values[0], (6 * values[0] + values[1] + values[2]) / 8


def anchor_key(model, options):
    """The exhaustive encodes depend only on the model binary and the shared options."""
    digest = hashlib.sha1()
    with open(model, "rb") as binary:
        digest.update(binary.read())
    digest.update(" ".join(options).encode())
    return digest.hexdigest()[:16]


def cached_anchor(cache, model, picture, width, height, fmt, qp, options):
    """Exhaustive encode, kept across runs that differ only in the tested options.
    The figures are written under a temporary name and renamed, so two runs that
    share the cache at once never read a partial file."""
    name = os.path.join(cache, "%s_q%d.json" % (os.path.basename(picture), qp))
    if os.path.exists(name):
        with open(name) as figures:
            return tuple(json.load(figures))
    scratch = os.path.join(cache, "run%d" % os.getpid())
    os.makedirs(scratch, exist_ok=True)
    result = encode(model, picture, width, height, fmt, qp, True, scratch, options)
    temporary = "%s.%d" % (name, os.getpid())
    with open(temporary, "w") as figures:
        json.dump(list(result), figures)
    os.replace(temporary, name)
    return result


def bd_rate(anchor, test):
    """Bjontegaard rate difference in percent: cubic fit of log rate over PSNR."""
    anchor_rate, anchor_psnr = np.log10([a[0] for a in anchor]), [a[1] for a in anchor]
    test_rate, test_psnr = np.log10([t[0] for t in test]), [t[1] for t in test]
    anchor_fit = np.polyfit(anchor_psnr, anchor_rate, 3)
    test_fit = np.polyfit(test_psnr, test_rate, 3)
    low = max(min(anchor_psnr), min(test_psnr))
    high = min(max(anchor_psnr), max(test_psnr))
    anchor_integral = np.polyval(np.polyint(anchor_fit), [low, high])
    test_integral = np.polyval(np.polyint(test_fit), [low, high])
    average = ((test_integral[1] - test_integral[0]) -
               (anchor_integral[1] - anchor_integral[0])) / (high - low)
    return (10 ** average - 1) * 100


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--model", default="build/model/jr_model")
    parser.add_argument("--work", default="build/model/bdrate")
    parser.add_argument("--options", default="",
                        help="job options for both encodes, for example '--rdo-candidates 4'")
    parser.add_argument("--test-options", default="",
                        help="job options for the tested encode only, for example '--exhaustive 2'")
    parser.add_argument("--measure-only", action="store_true",
                        help="print the figures without judging them against the target")
    parser.add_argument("--anchor-cache", default="",
                        help="folder that keeps the exhaustive encodes between runs")
    parser.add_argument("--jobs", type=int, default=1, help="encodes run at once")
    parser.add_argument("--baseline", default="",
                        help="results.json of an earlier run, to print the change per picture")
    parser.add_argument("pictures", nargs="+")
    args = parser.parse_args()
    os.makedirs(args.work, exist_ok=True)
    shared = args.options.split()
    tested = shared + args.test_options.split()
    cache = os.path.join(args.anchor_cache or args.work, "anchor_" + anchor_key(args.model, shared))
    os.makedirs(cache, exist_ok=True)

    shapes = []
    for picture in args.pictures:
        match = re.search(r"_(\d+)x(\d+)_(nv12|p010)\.yuv$", picture)
        if not match:
            print("bdrate: cannot read the size and format from %s" % picture)
            print("0 passed, 1 failed")
            return 1
        shapes.append((picture, int(match.group(1)), int(match.group(2)), match.group(3)))

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        block, anchor = {}, {}
        for picture, width, height, fmt in shapes:
            for qp in QPS:
                block[picture, qp] = pool.submit(encode, args.model, picture, width, height, fmt,
                                                 qp, False, args.work, tested)
                anchor[picture, qp] = pool.submit(cached_anchor, cache, args.model, picture,
                                                  width, height, fmt, qp, shared)
        results = []
        for picture, _, _, _ in shapes:
            tested_points = [block[picture, qp].result() for qp in QPS]
            anchor_points = [anchor[picture, qp].result() for qp in QPS]
            luma_rate = bd_rate([(b, l) for b, l, _ in anchor_points],
                                [(b, l) for b, l, _ in tested_points])
            yuv_rate = bd_rate([(b, w) for b, _, w in anchor_points],
                               [(b, w) for b, _, w in tested_points])
            results.append((os.path.basename(picture), luma_rate, yuv_rate))

    print("%-36s %10s %10s" % ("picture", "BD-rate Y", "BD-rate YUV"))
    for name, luma_rate, yuv_rate in results:
        print("%-36s %9.2f%% %9.2f%%" % (name, luma_rate, yuv_rate))
    mean_luma = float(np.mean([r[1] for r in results]))
    mean_yuv = float(np.mean([r[2] for r in results]))
    print("%-36s %9.2f%% %9.2f%%" % ("mean", mean_luma, mean_yuv))
    if len(results) > 1:
        spread = [float(np.std([r[k] for r in results], ddof=1) / np.sqrt(len(results)))
                  for k in (1, 2)]
        print("%-36s %9.2f%% %9.2f%%" % ("standard error of the mean", spread[0], spread[1]))
    with open(os.path.join(args.work, "results.json"), "w") as figures:
        json.dump({"options": args.options, "test_options": args.test_options,
                   "results": results}, figures, indent=1)
    if args.baseline:
        with open(args.baseline) as figures:
            before = {r[0]: r for r in json.load(figures)["results"]}
        missing = [r[0] for r in results if r[0] not in before]
        if missing:
            print("bdrate: the baseline lacks %s" % ", ".join(missing))
            print("0 passed, 1 failed")
            return 1
        for k, label in ((1, "Y"), (2, "YUV")):
            change = [r[k] - before[r[0]][k] for r in results]
            error = float(np.std(change, ddof=1) / np.sqrt(len(change))) if len(change) > 1 else 0
            print("change %-3s against the baseline: %+.2f%% (standard error %.2f%%), per picture %s"
                  % (label, float(np.mean(change)), error,
                     " ".join("%+.2f" % c for c in change)))
    if args.measure_only:
        print("measurement only: no target for this set of pictures")
        return 0
    ok = mean_yuv <= TARGET_PERCENT
    print("target: mean YUV BD-rate at most %.1f%%: %s" % (TARGET_PERCENT, "met" if ok else "missed"))
    print("%d passed, %d failed" % (1 if ok else 0, 0 if ok else 1))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
