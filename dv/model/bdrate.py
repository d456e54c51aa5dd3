#!/usr/bin/env python3
"""BD-rate of the block's decision against the model's exhaustive decision."""
import argparse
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
                   check=True)
    bits = os.path.getsize(stem + ".hevc") * 8
    p010 = fmt == "p010"
    peak = 1023.0 if p010 else 255.0
    source = read_planes(picture, width, height, p010)
    recon = read_planes(stem + ".yuv", width, height, p010)
    values = [psnr(s, r, peak) for s, r in zip(source, recon)]
    return bits, values[0], (6 * values[0] + values[1] + values[2]) / 8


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
    parser.add_argument("pictures", nargs="+")
    args = parser.parse_args()
    os.makedirs(args.work, exist_ok=True)

    results = []
    for picture in args.pictures:
        match = re.search(r"_(\d+)x(\d+)_(nv12|p010)\.yuv$", picture)
        if not match:
            print("bdrate: cannot read the size and format from %s" % picture)
            print("0 passed, 1 failed")
            return 1
        width, height, fmt = int(match.group(1)), int(match.group(2)), match.group(3)
        block, anchor = [], []
        for qp in QPS:
            bits, luma, weighted = encode(args.model, picture, width, height, fmt, qp, False,
                                          args.work,
                                          args.options.split() + args.test_options.split())
            block.append((bits, luma, weighted))
            bits, luma, weighted = encode(args.model, picture, width, height, fmt, qp, True,
                                          args.work, args.options.split())
            anchor.append((bits, luma, weighted))
        luma_rate = bd_rate([(b, l) for b, l, _ in anchor], [(b, l) for b, l, _ in block])
        yuv_rate = bd_rate([(b, w) for b, _, w in anchor], [(b, w) for b, _, w in block])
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
    if args.measure_only:
        print("measurement only: no target for this set of pictures")
        return 0
    ok = mean_yuv <= TARGET_PERCENT
    print("target: mean YUV BD-rate at most %.1f%%: %s" % (TARGET_PERCENT, "met" if ok else "missed"))
    print("%d passed, %d failed" % (1 if ok else 0, 0 if ok else 1))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
