#!/usr/bin/env python3
"""Cycle model of the stage-2 issue schedule for the worst-case CTU.

The CTU lies wholly inside the picture, is decided as all 4x4 PUs (the longest
reconstruction chain), and shares none of its 64x64 candidates with a quadrant's 32x32
list. The model follows the rules of the algorithm document's Decision schedule section
and prints the stage cycles, the issue cycles D and the stall and tail cycles per build,
then the use of the datapath per quadrant. PUs retire as soon as their own wait is over,
whereas the RTL retires them in issue order.
"""
import argparse
import sys

sys.path.insert(0, "scripts")
import gen_rdo_order  # noqa: E402

SIDES = (16, 8, 4, 2)
BLOCKS = (1, 4, 16, 64)
CONTEXTS = 3
CHROMA_BLOCKS = 160
WALK_CYCLES = 11


def position(z):
    x = sum(((z >> (2 * b)) & 1) << b for b in range(4))
    y = sum(((z >> (2 * b + 1)) & 1) << b for b in range(4))
    return x, y


def quadrant(level, z):
    return z >> (2 * (3 - level))


def recon_items():
    """Reconstruction-pass work of an all-4x4 CTU in z-order: per 8x8 CU the walker's
    own cycles (find, mode read, four neighbour and MPM steps, push), then its four
    luma TUs and its Cb and Cr TUs, each with the TUs whose samples it reads."""
    items = []
    for cu in range(64):
        items.append(("walk", cu >> 4, WALK_CYCLES, ()))
        for part in range(4):
            z = 4 * cu + part
            x, y = position(z)
            reads = tuple(("y", gen_rdo_order.zorder(*n))
                          for n in gen_rdo_order.neighbours(16, x, y))
            items.append(("y", cu >> 4, z, reads))
        x, y = position(cu)
        for comp in ("cb", "cr"):
            reads = tuple((comp, gen_rdo_order.zorder(*n))
                          for n in gen_rdo_order.neighbours(8, x, y))
            items.append((comp, cu >> 4, cu, reads))
    return items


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
    never = 1 << 30
    decided = {}
    cursor = [0, 0, 0, 0]
    in_flight = []
    quadrant_done = {}
    chroma_next = 0
    chroma_done = {}
    items = recon_items()
    item = 0
    walk_until = 0
    reconstructed = {}
    last_issue = 0
    idle = 0
    use = {kind: [0] * 4 for kind in ("decision", "recon", "decision wait", "recon wait")}
    piece = []
    piece_quadrant = 0
    piece_end = None
    cycle = 0
    busy_until = 0

    def account(kind, q, blocks):
        nonlocal idle
        use[kind][q] += blocks
        use[kind + " wait"][q] += idle
        idle = 0

    while item < len(items) or cycle < last_issue or piece:
        in_flight = [t for t in in_flight if t > cycle]
        # The walker's own steps overlap the datapath
        while (item < len(items) and items[item][0] == "walk" and cycle >= walk_until
               and chroma_done.get(items[item][1], never) <= cycle):
            walk_until = cycle + items[item][2]
            item += 1
        if cycle >= busy_until:
            issued = False
            # Reconstruction pass first, at any TU boundary, one TU at a time in z-order
            if item < len(items) and cycle >= walk_until and items[item][0] != "walk":
                comp, q, z, reads = items[item]
                if all(reconstructed.get(r, never) <= cycle for r in reads):
                    busy_until = cycle + 1
                    reconstructed[(comp, z)] = cycle + recon_link
                    last_issue = cycle + recon_link
                    account("recon", q, 1)
                    item += 1
                    issued = True
            # The rest of the decision piece in progress, TU by TU
            if not issued and piece:
                blocks = piece.pop(0)
                busy_until = cycle + blocks
                account("decision", piece_quadrant, blocks)
                if not piece:
                    piece_end(busy_until)
                issued = True
            # Chroma of a settled quadrant, as one piece
            if (not issued and chroma_next < 4
                    and quadrant_done.get(chroma_next, never) <= cycle
                    and (chroma_next < 3 or all(c >= len(o) for c, o in zip(cursor, orders)))):
                piece = [1] * CHROMA_BLOCKS
                piece_quadrant = chroma_next

                def piece_end(end, q=chroma_next):
                    chroma_done[q] = end + waits[0]

                chroma_next += 1
                blocks = piece.pop(0)
                busy_until = cycle + blocks
                account("decision", piece_quadrant, blocks)
                issued = True
            if not issued and len(in_flight) < CONTEXTS:
                best = None
                for level in range(4):
                    if cursor[level] >= len(orders[level]):
                        continue
                    z = orders[level][cursor[level]]
                    if all(decided.get(n, never) <= cycle for n in needs[level][z]):
                        key = (quadrant(level, z), level)
                        if best is None or key < best[0]:
                            best = (key, level, z)
                if best is not None:
                    _, level, z = best
                    tus = candidates + (candidates if level == 3 else 0)
                    piece = [BLOCKS[level]] * tus
                    if level == 0 and transform_skip:
                        piece.append(1)
                    piece_quadrant = quadrant(level, z)
                    # The PU counts as in flight from its pick to its decided edges
                    in_flight.append(never)

                    def piece_end(end, level=level, z=z):
                        decided[(level, z)] = end - 1 + waits[level]
                        in_flight.remove(never)
                        in_flight.append(decided[(level, z)])
                        if level == 3:
                            # A 32x32 PU waits for all of its quadrant below it
                            quadrant_done[z] = decided[(level, z)]

                    cursor[level] += 1
                    blocks = piece.pop(0)
                    busy_until = cycle + blocks
                    account("decision", piece_quadrant, blocks)
                    if not piece:
                        piece_end(busy_until)
                    issued = True
            if not issued:
                idle += 1
        cycle += 1
    use["tail"] = idle
    issue = 4 * 256 * candidates + 256 * candidates + 640 + 384
    if transform_skip:
        issue += 256
    return cycle, issue, use


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--waits", default="29,54,90,234",
                        help="cycles from a PU's last block to its decided edges, per level")
    parser.add_argument("--recon-link", type=int, default=23,
                        help="cycles from a reconstruction-pass 4x4 TU to a TU that reads it")
    args = parser.parse_args()
    waits = [int(w) for w in args.waits.split(",")]
    uses = []
    print("| kept candidates | transform skip | stage cycles | issue cycles D | stall and tail |")
    for candidates in (1, 2, 3, 4):
        for transform_skip in (False, True):
            cycles, issue, use = schedule(candidates, waits, args.recon_link, transform_skip)
            uses.append((candidates, transform_skip, use))
            print(f"| {candidates} | {'yes' if transform_skip else 'no'} | {cycles} | {issue} "
                  f"| {cycles - issue} |")
    print()
    print("Use of the datapath per quadrant (decision, reconstruction, and the idle cycles that")
    print("wait for the next decision or reconstruction piece), without transform skip:")
    for candidates, transform_skip, use in uses:
        if transform_skip:
            continue
        print(f"  {candidates} kept, tail {use['tail']}")
        for q in range(4):
            print(f"    q{q}: decision {use['decision'][q]}, reconstruction {use['recon'][q]}, "
                  f"decision wait {use['decision wait'][q]}, "
                  f"reconstruction wait {use['recon wait'][q]}")


if __name__ == "__main__":
    main()
