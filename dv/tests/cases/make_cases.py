#!/usr/bin/env python3
"""Directed source pictures for the model and top-level tests."""
import math
import os
import sys


def write_picture(path, width, height, p010, luma, chroma):
    """luma(x, y) and chroma(x, y, component) give 10-bit values."""
    data = bytearray()

    def put(value):
        value = max(0, min(1023, int(value)))
        if p010:
            word = value << 6
            data.extend((word & 0xFF, word >> 8))
        else:
            data.append(value >> 2)

    for y in range(height):
        for x in range(width):
            put(luma(x, y))
    for y in range(height // 2):
        for x in range(width // 2):
            put(chroma(x, y, 1))
            put(chroma(x, y, 2))
    with open(path + ".part", "wb") as out:
        out.write(data)
    os.replace(path + ".part", path)


def flat(x, y):
    # Almost flat: large CUs without residual, where QG starts keep the predicted QP
    return 512 + ((x // 16 + y // 16) % 2)


def stripes(x, y):
    # Diagonal edges in both directions, so modes 11 to 25 appear at CTU starts
    return 512 + 400 * math.sin((x * 3 - y * 2) / 5.0) * (1 if (x // 64) % 2 else -1)


def checker(x, y):
    # 4x4 detail, so 8x8 CUs split into four 4x4 luma blocks
    return 160 if ((x // 4) + (y // 4)) % 2 else 860


def extreme(x, y):
    # Full-swing samples: the largest levels at QP 0, escape codes and level clipping
    return 1023 if (x + y) % 2 else 0


def nxn_last(x, y):
    # A smooth ramp, except full-swing samples in the last CTU of a 416x240 picture, which
    # then decides NxN in every CU
    if x >= 384 and y >= 192:
        return extreme(x, y)
    return 300 + x // 2 + y // 3


def qg_mix(x, y):
    # Faint texture that grows from the flat first quadrant of each CTU to the last, and is
    # left out of the first 16x16 block of each quadrant. The QG QPs of a CTU then differ,
    # the CTU can still be one 64x64 CU, and QGs start with flat CUs.
    quadrant = (x % 64) // 32 + 2 * ((y % 64) // 32)
    block = (x % 32) // 16 + 2 * ((y % 32) // 16)
    if block == 0:
        return 512
    return 512 + 4 * quadrant * ((x + 2 * y) % 3 - 1)
def block_hash(a, b, c):
    value = (a * 73856093) ^ (b * 19349663) ^ (c * 83492791)
    value = (value ^ (value >> 13)) * 1274126177
    return (value ^ (value >> 16)) & 0xFFFF


def pixels(x, y):
    # Full-swing samples alternating every pixel: with a left CTU to predict from, every
    # 8x8 CU of the second CTU is NxN at QP 32, in every build
    return 1023 if (x + y) % 2 else 0


def ramps(x, y):
    # A smooth ramp per 8x8 block in a direction and around a level of its own, so every
    # CU is 8x8 2Nx2N at QP 32
    bx, by = x // 8, y // 8
    level = 150 + block_hash(bx, by, 12) % 700
    angle = (block_hash(bx, by, 22) % 16) * math.pi / 8
    u, v = x % 8 - 3.5, y % 8 - 3.5
    return level + 45 * (u * math.cos(angle) + v * math.sin(angle))


def cutoff(x, y):
    # Vertical stripes, except diagonal ones in the last quadrant of the second CTU. Mode 26
    # as a 64x64 CU is cheap in three quadrants and far too dear in the fourth, so at QP 32
    # the CTU splits, but a 64x64 sum cut off where the fourth quadrant stops early would win.
    if y >= 96 and x >= 32:
        return 512 + 300 * math.sin((x + y) * math.pi / 4)
    return 512 + 300 * math.sin(x * math.pi / 4)


def interleave(x, y):
    # A smooth 16x16 block first and last in each 32x32 quadrant, full-swing pixels between
    # them, so that coding order runs 16x16 CUs and 8x8 CUs (mostly NxN) in turn
    if ((x % 32) // 16) == ((y % 32) // 16):
        return 512 + 120 * math.cos(math.pi * ((x % 16) + 0.5) / 16)
    return 812 if (x + y) % 2 else 212


def quadrant_stripes(period, amplitude):
    # Stripes of one orientation per quadrant: vertical, horizontal and the two diagonals
    def luma(x, y):
        quadrant = (x % 64) // 32 + 2 * ((y % 64) // 32)
        position = (x, y, x + y, x - y)[quadrant]
        return 512 + amplitude * math.sin(position * 2 * math.pi / period)
    return luma


def stop64(x, y):
    # The cutoff picture's stripes with the diagonal quadrant moved from CTU to CTU. In the
    # third CTU the 64x64 candidates that the quadrants share at rank 2 or 3 would stop
    # early against rank 1, and the 64x64 CU would then win with a cut-off sum.
    ctu = (x // 64) + 2 * (y // 64)
    quadrant = (x % 64) // 32 + 2 * ((y % 64) // 32)
    if quadrant == (ctu + 1) % 4:
        return 512 + 300 * math.sin((x + y) * math.pi / 4)
    return 512 + 300 * math.sin(x * math.pi / 4)


def checker_noise(x, y):
    # Full-swing pixels at an amplitude of 60 to 90 per 32x32 block, with noise. At QP 30 in
    # RDO_CAND 4 the quadrants of the CTU at (0, 128) decide NxN in every 8x8 CU, and the
    # 64x64 CU still wins.
    amplitude = 60 + block_hash(x // 32, y // 32, 672) % 31
    noise = (block_hash(x, y, 7) % 2001 - 1000) / 1000.0
    return 512 + amplitude * (1 if (x + y) % 2 else -1) + 20 * noise


def corner_noise(width, height):
    # A smooth gradient, with noise over the full range in the last quadrant of every CTU
    # (the bottom-right 32x32 luma and 16x16 chroma samples), so that a CTU's bins come last
    def luma(x, y):
        if x % 64 >= 32 and y % 64 >= 32:
            return block_hash(x, y, 41) % 1024
        return 1023 * (0.1 + 0.8 * (0.6 * x / width + 0.4 * y / height))

    def chroma(x, y, component):
        if x % 32 >= 16 and y % 32 >= 16:
            return block_hash(x, y, 41 + component) % 1024
        position = 2 * x / width if component == 1 else 2 * y / height
        return 1023 * (0.3 + 0.3 * position)

    return luma, chroma


def chroma_plain(x, y, component):
    return 512


def chroma_ramp(x, y, component):
    return (x * 37 + y * 11 * component) % 1024


def chroma_extreme(x, y, component):
    return 1023 if (x + y + component) % 2 else 0


STEP_BASES = ((0, 1023, 512, 300), (1023, 0, 300, 512))


def sao_steps(x, y):
    # Each CTU is flat at its base level with two 32x32 tiles 100 above or below it. The
    # quantizer drops such small flat residuals, so large errors remain in few bands, at
    # both ends of the sample range
    base = STEP_BASES[(y // 64) % 2][(x // 64) % 4]
    step = 100 if base < 512 else -100
    return base + step if ((x // 32) + (y // 32)) % 2 else base


def sao_steps_chroma(x, y, component):
    base = STEP_BASES[(y // 32 + component) % 2][(x // 32) % 4]
    step = 90 if base < 512 else -90
    return base + step if ((x // 16) + (y // 16)) % 2 else base


def sao_edges(x, y):
    # Square-wave stripes with one orientation per CTU column, for the four edge classes
    direction = (x // 64) % 4
    position = (x, y, x + y, x - y)[direction]
    return 300 if (position // 4) % 2 else 720


def sao_edges_chroma(x, y, component):
    direction = (x // 32) % 4
    position = (x, y, x + y, x - y)[direction]
    return 400 + 160 * component if (position // 3) % 2 else 620


REPEAT_TEXTURES = (0, 1, 2, 3, 3)


def sao_repeat(x, y):
    # Every CTU repeats the CTU above it, and the last two CTU columns hold the same
    # texture, so both merges win somewhere
    u, v = x % 64, y % 64
    texture = REPEAT_TEXTURES[(x // 64) % len(REPEAT_TEXTURES)]
    if texture == 0:
        return 512 + 260 * math.sin(u / 3.0) * math.cos(v / 5.0)
    if texture == 1:
        return 300 if (u // 8 + v // 8) % 2 else 700
    if texture == 2:
        return 512 + 300 * math.sin((u + 2 * v) / 4.0)
    return 200 + 10 * u + (150 if (v // 16) % 2 else 0)


def sao_repeat_chroma(x, y, component):
    texture = REPEAT_TEXTURES[(x // 32) % len(REPEAT_TEXTURES)]
    return 512 + 200 * math.sin((x % 32) / (2.0 + texture) + component) * math.cos((y % 32) / 4.0)


CASES = [
    ("flat", 136, 72, flat, chroma_plain),
    ("stripes", 200, 120, stripes, chroma_ramp),
    ("checker", 136, 72, checker, chroma_ramp),
    ("extreme", 72, 40, extreme, chroma_extreme),
    ("saosteps", 200, 120, sao_steps, sao_steps_chroma),
    ("saoedges", 256, 128, sao_edges, sao_edges_chroma),
    ("saorepeat", 320, 192, sao_repeat, sao_repeat_chroma),
    ("nxnlast", 416, 240, nxn_last, chroma_plain),
    ("qgmix", 136, 72, qg_mix, chroma_plain),
    ("pixels", 128, 64, pixels, chroma_plain),
    ("ramps", 128, 64, ramps, chroma_plain),
    ("cutoff", 64, 128, cutoff, chroma_plain),
    ("interleave", 128, 128, interleave, chroma_plain),
    ("quads", 128, 128, quadrant_stripes(16, 200), chroma_plain),
    ("quadswide", 128, 128, quadrant_stripes(24, 250), chroma_plain),
    ("stop64", 128, 128, stop64, chroma_plain),
    ("checknoise", 256, 192, checker_noise, chroma_plain),
    ("cornernoise", 256, 64, *corner_noise(256, 64)),
    ("stripes", 1920, 16, stripes, chroma_ramp),
    ("stripes", 4096, 16, stripes, chroma_ramp),
]


def main():
    out = sys.argv[1] if len(sys.argv) > 1 else "build/cases"
    os.makedirs(out, exist_ok=True)
    for name, width, height, luma, chroma in CASES:
        for fmt in ("nv12", "p010"):
            path = os.path.join(out, "%s_%dx%d_%s.yuv" % (name, width, height, fmt))
            if not os.path.exists(path):
                write_picture(path, width, height, fmt == "p010", luma, chroma)
    return 0


if __name__ == "__main__":
    sys.exit(main())
