#!/usr/bin/env python3
"""Cycle model of the stage-2 issue schedule for the worst-case CTU.

The CTU lies wholly inside the picture, is decided as all 4x4 PUs (the longest
reconstruction chain), and shares none of its 64x64 candidates with a quadrant's 32x32
list. Every level walks each quadrant with its own cursor, and the datapath returns
TUs in the order they were issued, so a TU's result never comes before the result of
the TU ahead of it. With --any-order a TU's result comes after its own latency alone.
"""
import argparse
import sys

sys.path.insert(0, "scripts")
import gen_rdo_order  # noqa: E402

SIDES = (16, 8, 4, 2)
BLOCKS = (1, 4, 16, 64)
CONTEXTS = 3
CHROMA_BLOCKS = 160
CHROMA_LEVEL = 4
WALK_CYCLES = 11

# Cycles from a PU's last result to its decided edges: three scoring stages, the
# best-candidate register and the edge copy's first write and done
DECIDE_CYCLES = 7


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


def needs_of_levels():
    needs = []
    for level, side in enumerate(SIDES):
        needs.append({})
        for z in range(side * side):
            x, y = position(z)
            same = [(level, gen_rdo_order.zorder(*n))
                    for n in gen_rdo_order.neighbours(side, x, y)]
            children = [(level - 1, 4 * z + c) for c in range(4)] if level else []
            needs[level][z] = same + children
    return needs


def schedule(candidates, waits, recon_link, transform_skip=False, in_order=True):
    # One cursor per level and quadrant, over the level's issue order
    orders = []
    levels = []
    for level, side in enumerate(SIDES):
        order = gen_rdo_order.issue_order(side)[0]
        for q in range(4):
            orders.append([z for z in order if quadrant(level, z) == q])
            levels.append(level)
    latency = [w - DECIDE_CYCLES for w in waits]
    needs = needs_of_levels()
    never = 1 << 30
    decided = {}
    cursor = [0] * len(orders)
    in_flight = []
    quadrant_done = {}
    chroma_next = 0
    chroma_done = {}
    items = recon_items()
    item = 0
    walk_until = 0
    reconstructed = {}
    last_result = 0
    last_issue = 0
    idle = 0
    use = {kind: [0] * 4 for kind in ("decision", "recon", "decision wait", "recon wait")}
    piece = None
    cycle = 0
    busy_until = 0

    def account(kind, q, blocks):
        nonlocal idle
        use[kind][q] += blocks
        use[kind + " wait"][q] += idle
        idle = 0

    def issue_tu():
        """Issues the next TU of the piece in progress, and ends the piece after its last"""
        nonlocal busy_until, last_result, piece
        blocks, tu_latency = piece["tus"].pop(0)
        busy_until = cycle + blocks
        result = cycle + blocks - 1 + tu_latency
        if in_order:
            result = max(result, last_result + 1)
        last_result = max(result, last_result)
        account("decision", piece["quadrant"], blocks)
        if not piece["tus"]:
            piece["end"](result)
            piece = None

    def ready_pu():
        best = None
        for index, order in enumerate(orders):
            if cursor[index] >= len(order):
                continue
            level = levels[index]
            z = order[cursor[index]]
            if all(decided.get(n, never) <= cycle for n in needs[level][z]):
                key = (quadrant(level, z), level)
                if best is None or key < best[0]:
                    best = (key, level, z, index)
        return best

    def start_pu(level, z, index):
        cursor[index] += 1
        count = candidates + (candidates if level == 3 else 0)
        tus = [(BLOCKS[level], latency[level])] * count
        if level == 0 and transform_skip:
            tus.append((1, latency[0]))
        # The PU counts as in flight from its pick to its decided edges
        in_flight.append(never)

        def end(result):
            decided[(level, z)] = result + DECIDE_CYCLES
            in_flight.remove(never)
            in_flight.append(decided[(level, z)])
            if level == 3:
                # A 32x32 PU waits for all of its quadrant below it
                quadrant_done[z] = decided[(level, z)]

        return {"tus": tus, "end": end, "quadrant": quadrant(level, z)}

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
                    result = cycle + recon_link
                    if in_order:
                        result = max(result, last_result + 1)
                    last_result = max(result, last_result)
                    reconstructed[(comp, z)] = result
                    last_issue = max(last_issue, result)
                    account("recon", q, 1)
                    item += 1
                    issued = True

            # The rest of the decision piece in progress, TU by TU
            if not issued and piece:
                issue_tu()
                issued = True

            # Chroma of a settled quadrant, as one piece
            if (not issued and chroma_next < 4
                    and quadrant_done.get(chroma_next, never) <= cycle
                    and (chroma_next < 3 or all(c >= len(o) for c, o in zip(cursor, orders)))):

                def chroma_end(result, q=chroma_next):
                    chroma_done[q] = result + DECIDE_CYCLES

                piece = {"tus": [(1, latency[0])] * CHROMA_BLOCKS, "end": chroma_end,
                         "quadrant": chroma_next}
                chroma_next += 1
                issue_tu()
                issued = True

            # The ready PU of the earliest quadrant, the smaller level on a tie
            if not issued and len(in_flight) < CONTEXTS:
                best = ready_pu()
                if best is not None:
                    piece = start_pu(best[1], best[2], best[3])
                    issue_tu()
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
    parser.add_argument("--any-order", action="store_true",
                        help="let a TU's result overtake the results of larger TUs issued before it")
    args = parser.parse_args()
    waits = [int(w) for w in args.waits.split(",")]
    uses = []
    print("| kept candidates | transform skip | stage cycles | issue cycles D | stall and tail |")
    for candidates in (1, 2, 3, 4):
        for transform_skip in (False, True):
            cycles, issue, use = schedule(candidates, waits, args.recon_link, transform_skip,
                                         not args.any_order)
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
