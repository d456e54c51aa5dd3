#!/usr/bin/env python3
"""Cycle model of the stage-2 issue schedule for the worst-case CTU.

The CTU lies wholly inside the picture, is decided as all 4x4 PUs (the longest
reconstruction chain), and shares none of its 64x64 candidates with a quadrant's 32x32
list. The model follows the rules of the algorithm document's Decision schedule section
and prints the stage cycles, the issue cycles D and the stall and tail cycles per build.
"""
import argparse
import sys

sys.path.insert(0, "scripts")
import gen_rdo_order  # noqa: E402

SIDES = (16, 8, 4, 2)
BLOCKS = (1, 4, 16, 64)
CONTEXTS = 3
CHROMA_BLOCKS = 160
RECON_LINKS = 64
RECON_BLOCKS = 96


def position(z):
    x = sum(((z >> (2 * b)) & 1) << b for b in range(4))
    y = sum(((z >> (2 * b + 1)) & 1) << b for b in range(4))
    return x, y


def quadrant(level, z):
    return z >> (2 * (3 - level))


def schedule(candidates, waits, recon_link, transform_skip=False):
    orders = [gen_rdo_order.issue_order(side)[0] for side in SIDES]
    needs = []
    for level, side in enumerate(SIDES):
        needs.append({})
        for z in range(side * side):
            x, y = position(z)
            same = [(level, gen_rdo_order.zorder(*n))
                    for n in gen_rdo_order.neighbours(side, x, y)]
            children = [(level - 1, 4 * z + c) for c in range(4)] if level else []
            needs[level][z] = same + children
    decided = {}
    cursor = [0, 0, 0, 0]
    in_flight = []
    quadrant_done = {}
    chroma_next = 0
    chroma_done = {}
    recon_quadrant = 0
    recon_left = RECON_LINKS
    recon_ready = 0
    recon_end = None
    cycle = 0
    busy_until = 0
    while recon_end is None or cycle < recon_end:
        in_flight = [t for t in in_flight if t > cycle]
        if cycle >= busy_until:
            # Reconstruction pass first, one 4x4 luma TU and its share of chroma
            if (recon_quadrant < 4 and chroma_done.get(recon_quadrant, 1 << 30) <= cycle
                    and cycle >= recon_ready):
                share = RECON_BLOCKS // RECON_LINKS + (recon_left % 2)
                busy_until = cycle + share
                recon_ready = cycle + recon_link
                recon_left -= 1
                if recon_left == 0:
                    recon_quadrant += 1
                    recon_left = RECON_LINKS
                    if recon_quadrant == 4:
                        recon_end = cycle + recon_link
            # Chroma of a settled quadrant, whole
            elif (chroma_next < 4 and quadrant_done.get(chroma_next, 1 << 30) <= cycle
                  and (chroma_next < 3 or all(c >= len(o) for c, o in zip(cursor, orders)))):
                busy_until = cycle + CHROMA_BLOCKS
                chroma_done[chroma_next] = busy_until + waits[0]
                chroma_next += 1
            elif len(in_flight) < CONTEXTS:
                best = None
                for level in range(4):
                    if cursor[level] >= len(orders[level]):
                        continue
                    z = orders[level][cursor[level]]
                    if all(decided.get(n, 1 << 30) <= cycle for n in needs[level][z]):
                        key = (quadrant(level, z), level)
                        if best is None or key < best[0]:
                            best = (key, level, z)
                if best is not None:
                    _, level, z = best
                    blocks = BLOCKS[level] * candidates
                    if level == 3:
                        blocks += 64 * candidates
                    if level == 0 and transform_skip:
                        blocks += 1
                    busy_until = cycle + blocks
                    decided[(level, z)] = busy_until - 1 + waits[level]
                    in_flight.append(decided[(level, z)])
                    cursor[level] += 1
                    if level == 3:
                        # A 32x32 PU waits for all of its quadrant below it
                        quadrant_done[z] = decided[(level, z)]
        cycle += 1
    issue = 4 * 256 * candidates + 256 * candidates + 640 + 384
    if transform_skip:
        issue += 256
    return cycle, issue


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--waits", default="29,54,90,234",
                        help="cycles from a PU's last block to its decided edges, per level")
    parser.add_argument("--recon-link", type=int, default=23,
                        help="cycles from a reconstruction 4x4 TU to the next one")
    args = parser.parse_args()
    waits = [int(w) for w in args.waits.split(",")]
    print("| kept candidates | transform skip | stage cycles | issue cycles D | stall and tail |")
    for candidates in (1, 2, 3, 4):
        for transform_skip in (False, True):
            cycles, issue = schedule(candidates, waits, args.recon_link, transform_skip)
            print(f"| {candidates} | {'yes' if transform_skip else 'no'} | {cycles} | {issue} "
                  f"| {cycles - issue} |")


if __name__ == "__main__":
    main()
