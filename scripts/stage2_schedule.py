#!/usr/bin/env python3
"""Cycle model of the stage-2 schedule for the worst-case CTU.

The CTU lies wholly inside the picture and shares none of its 64x64 candidates with a
quadrant's 32x32 list. The small lane takes the 4x4 and 8x8 TBs and the large lane the
16x16 and 32x32 TBs, and each lane returns its TU results in its own issue order.
"""
import argparse
import functools
import multiprocessing
import sys

sys.path.insert(0, "scripts")
import gen_rdo_order  # noqa: E402

SIDES = (16, 8, 4, 2)
BLOCKS = (1, 4, 16, 64)
CHROMA_BLOCKS = 160
WALK_CYCLES = 11
NEVER = 1 << 30
CASE_NAMES = {"losing": "loses", "winning": "wins"}

# Cycles from a PU's last result to its decided edges: three scoring stages, the
# best-candidate register and the edge copy's first write and done
DECIDE_CYCLES = 7

# Decision links (a PU's last block to its decided edges) and reconstruction links (a
# TU's command to the command of a TU that reads it), 4x4 to 32x32
LINKS = {
    "targets": ((21, 30, 60, 172), (12, 24, 66, 226)),
    "measured": ((29, 54, 90, 234), (16, 43, 91, 283)),
}


def position(z):
    x = sum(((z >> (2 * b)) & 1) << b for b in range(4))
    y = sum(((z >> (2 * b + 1)) & 1) << b for b in range(4))
    return x, y


def quadrant(level, z):
    return z >> (2 * (3 - level))


def level_of(side):
    return side.bit_length() - 3


def same_level(side, x, y, below_left):
    found = gen_rdo_order.neighbours(side, x, y)
    return found if below_left else [n for n in found if n != (x - 1, y + 1)]


def issue_order(side, below_left):
    """The issue order of scripts/gen_rdo_order.py, on the neighbours the level waits for."""
    depth = {}
    for z in range(side * side):
        x, y = position(z)
        depth[z] = 1 + max((depth[gen_rdo_order.zorder(*n)]
                            for n in same_level(side, x, y, below_left)), default=0)
    quarter = side * side // 4
    return sorted(depth, key=lambda z: (z // quarter, depth[z], z)), max(depth.values())


@functools.lru_cache
def cursors(below_left):
    """One cursor per level and quadrant over the level's issue order, and the PUs that
    each PU waits for."""
    orders, levels, needs = [], [], []
    for level, side in enumerate(SIDES):
        order = issue_order(side, below_left)[0]
        for q in range(4):
            orders.append([z for z in order if quadrant(level, z) == q])
            levels.append(level)
        needs.append({})
        for z in range(side * side):
            x, y = position(z)
            same = [(level, gen_rdo_order.zorder(*n)) for n in same_level(side, x, y, below_left)]
            children = [(level - 1, 4 * z + c) for c in range(4)] if level else []
            needs[level][z] = same + children
    return orders, levels, needs


def tb(comp, x, y, cells):
    """A reconstruction-pass TB at cell (x, y) of its plane, with the cells it writes and
    the cells it reads (left, below-left, above-left, above and above-right, where z-scan
    has them coded first)."""
    grid = 16 if comp == "y" else 8
    first = gen_rdo_order.zorder(x, y)
    writes = [(comp, x + i, y + j) for j in range(cells) for i in range(cells)]
    edge = [(x - 1, y + j) for j in range(-1, 2 * cells)]
    edge += [(x + i, y - 1) for i in range(2 * cells)]
    reads = [(comp, u, v) for u, v in edge
             if 0 <= u < grid and 0 <= v < grid and gen_rdo_order.zorder(u, v) < first]
    return {"kind": "tb", "side": 4 * cells, "writes": writes, "reads": reads}


def recon_items(q, luma_side):
    """Reconstruction-pass work of quadrant q, whose CUs all have TBs of luma_side, in
    z-order: per CU the walker's own steps, its luma TBs, then its Cb and Cr TBs."""
    items = []
    cu = max(8, luma_side)
    per_side = 32 // cu
    for index in range(per_side * per_side):
        cx, cy = position(index)
        x0 = (q & 1) * 32 + cx * cu
        y0 = (q >> 1) * 32 + cy * cu
        items.append({"kind": "walk", "key": q})
        for part in range((cu // luma_side) ** 2):
            px, py = position(part)
            items.append(tb("y", (x0 + px * luma_side) // 4, (y0 + py * luma_side) // 4,
                            luma_side // 4))
        for comp in ("cb", "cr"):
            items.append(tb(comp, x0 // 8, y0 // 8, cu // 8))
    return items


def recon_items_64():
    """The winning 64x64 CU: four 32x32 TUs, each with a 16x16 Cb and Cr TB."""
    items = [{"kind": "walk", "key": "64"}]
    for k in range(4):
        x, y = (k & 1), (k >> 1)
        items.append(tb("y", 8 * x, 8 * y, 8))
        for comp in ("cb", "cr"):
            items.append(tb(comp, 4 * x, 4 * y, 4))
    return items


def schedule(candidates, cfg, transform_skip=False, wins=False):
    lanes = cfg.lanes
    waits, recon_links = cfg.waits, cfg.recon_links
    latency = [w - DECIDE_CYCLES for w in waits]

    def lane_of(side):
        return 0 if lanes == 1 or side <= 8 else 1

    orders, levels, needs = cursors(not cfg.source_below_left)
    lane_cursors = [[index for index in range(len(orders)) if lane_of(4 << levels[index]) == lane]
                    for lane in range(lanes)]

    decided = {}
    cursor = [0] * len(orders)
    in_flight = []
    quadrant_done = {}
    chroma_jobs = []
    chroma_done = {}
    items = []
    for q in range(3):
        items += recon_items(q, cfg.partition[q])
    item = 0
    walk_until = 0
    ready = {}
    last_verdict = 0
    end = 0
    compare = None
    idle = [0] * lanes
    use = [{"decision": 0, "recon": 0, "decision wait": 0, "recon wait": 0}
           for _ in range(lanes)]
    trace = {}
    busy_until = [0] * lanes
    last_result = [0] * lanes
    piece = [None] * lanes
    cycle = 0

    def result_of(lane, result):
        if not cfg.any_order:
            result = max(result, last_result[lane] + 1)
        last_result[lane] = max(result, last_result[lane])
        return result

    def account(lane, kind, blocks):
        use[lane][kind] += blocks
        use[lane][kind + " wait"] += idle[lane]
        idle[lane] = 0

    def issue_tu(lane):
        """Issues the next TU of the lane's piece, and ends the piece after its last"""
        blocks, tu_latency = piece[lane]["tus"].pop(0)
        busy_until[lane] = cycle + blocks
        result = result_of(lane, cycle + blocks - 1 + tu_latency)
        account(lane, "decision", blocks)
        if not piece[lane]["tus"]:
            piece[lane]["end"](result)
            piece[lane] = None

    def ready_pu(lane):
        best = None
        for index in lane_cursors[lane]:
            order, level = orders[index], levels[index]
            if cursor[index] >= len(order):
                continue
            z = order[cursor[index]]
            if all(decided.get(n, NEVER) <= cycle for n in needs[level][z]):
                key = (quadrant(level, z), level)
                if best is None or key < best[0]:
                    best = (key, level, z, index)
        return best

    def start_pu(level, z, index):
        cursor[index] += 1
        count = candidates + cfg.mpm
        if level == 3 and not cfg.shared_64x64:
            count += candidates + (cfg.mpm if cfg.mpm_64x64 else 0)
        tus = [(BLOCKS[level], latency[level])] * count
        if level == 0 and transform_skip:
            tus.append((1, latency[0]))
        # The PU counts as in flight from its pick to its decided edges
        in_flight.append(NEVER)
        deps = max((decided[n], n) for n in needs[level][z]) if needs[level][z] else (0, None)
        trace[(level, z)] = {"issue": cycle, "deps": deps}

        def finish(result):
            decided[(level, z)] = result + DECIDE_CYCLES
            trace[(level, z)]["decided"] = decided[(level, z)]
            in_flight.remove(NEVER)
            in_flight.append(decided[(level, z)])
            if level == 3:
                quadrant_done[z] = decided[(level, z)]

        return {"tus": tus, "end": finish}

    def chroma_piece(key, side, blocks):
        def finish(result):
            chroma_done[key] = result + DECIDE_CYCLES

        level = level_of(side)
        tus = [(BLOCKS[level], latency[level])] * (blocks // BLOCKS[level])
        return {"lane": lane_of(side), "key": key, "tus": tus, "end": finish}

    def readable(entry):
        if entry["kind"] == "walk":
            before = chroma_done.get(entry["key"], NEVER)
            if entry["key"] == "64":
                # The old epoch drains before the restore
                before = max(before, end)
            return cycle >= walk_until and before <= cycle
        return cycle >= walk_until and all(ready.get(c, NEVER) <= cycle for c in entry["reads"])

    for q in range(3):
        chroma_jobs.append((q, chroma_piece(q, max(8, cfg.partition[q]) // 2, CHROMA_BLOCKS)))

    while item < len(items) or cycle < end or any(piece) or compare is None or chroma_jobs:
        in_flight = [t for t in in_flight if t > cycle]

        # The 64x64 comparison, and the tail it starts
        if compare is None and len(quadrant_done) == 4 and max(quadrant_done.values()) <= cycle:
            compare = cycle
            if wins:
                items = items[:item] + recon_items_64()
                chroma_jobs = [(0, chroma_piece("64", 16, 4 * CHROMA_BLOCKS))]
            else:
                items += recon_items(3, cfg.partition[3])
                chroma_jobs.append((3, chroma_piece(3, max(8, cfg.partition[3]) // 2,
                                                    CHROMA_BLOCKS)))

        # The walker's own steps overlap the lanes
        while item < len(items) and items[item]["kind"] == "walk" and readable(items[item]):
            walk_until = cycle + WALK_CYCLES
            item += 1

        for lane in range(lanes):
            if cycle < busy_until[lane]:
                continue

            # Reconstruction pass first, at any TU boundary, one TU at a time in z-order
            entry = items[item] if item < len(items) else None
            if (entry and entry["kind"] == "tb" and lane_of(entry["side"]) == lane
                    and readable(entry)):
                blocks = BLOCKS[level_of(entry["side"])]
                busy_until[lane] = cycle + blocks
                result = result_of(lane, cycle + recon_links[level_of(entry["side"])])
                # One count unit gives the verdicts in coding order, and a TU writes its
                # samples only after its own verdict
                result = max(result, last_verdict + blocks)
                last_verdict = result
                for c in entry["writes"]:
                    ready[c] = result
                end = max(end, result)
                account(lane, "recon", blocks)
                item += 1
                continue

            # The rest of the decision piece in progress, TU by TU
            if piece[lane]:
                issue_tu(lane)
                continue

            # Chroma of a settled quadrant, as one piece
            job = chroma_jobs[0] if chroma_jobs else None
            if (job and job[1]["lane"] == lane
                    and (job[0] in (3, "64") or quadrant_done.get(job[0], NEVER) <= cycle)):
                chroma_jobs.pop(0)
                piece[lane] = job[1]
                issue_tu(lane)
                continue

            # The ready PU of the earliest quadrant, the smaller level on a tie
            if len(in_flight) < cfg.in_flight:
                best = ready_pu(lane)
                if best is not None:
                    piece[lane] = start_pu(best[1], best[2], best[3])
                    issue_tu(lane)
                    continue
            idle[lane] += 1
        cycle += 1

    for lane in range(lanes):
        use[lane]["tail"] = idle[lane]
    return {"cycles": cycle, "compare": compare, "use": use, "path": critical_path(trace)}


def critical_path(trace):
    """Walks back from the last 32x32 PU through the neighbour or child each PU waited
    for last, and sums the links per level and the cycles a ready PU waited to issue."""
    z = max(range(4), key=lambda q: trace[(3, q)]["decided"])
    node = (3, z)
    links = [0, 0, 0, 0]
    cycles = [0, 0, 0, 0]
    held = 0
    while node:
        entry = trace[node]
        links[node[0]] += 1
        cycles[node[0]] += entry["decided"] - entry["issue"]
        deps_time, before = entry["deps"]
        held += entry["issue"] - deps_time
        node = before
    return {"links": links, "cycles": cycles, "held": held}


def plan_work(candidates, cfg, transform_skip):
    """Each lane's issue cycles D in the work limit's plan of a full CTU. The chroma
    decision and the reconstruction pass can fall in either lane, so both lanes count
    them."""
    kept = candidates + cfg.mpm
    unshared = 0 if cfg.shared_64x64 else 256 * (candidates + (cfg.mpm if cfg.mpm_64x64 else 0))
    small = 512 * kept + (256 if transform_skip else 0)
    large = 512 * kept + unshared
    if cfg.lanes == 1:
        return [small + large + 1024]
    return [small + 1024, large + 1024]


def partitions(case, search):
    """Luma TB sizes of the quadrants' CUs to try, all 4x4 PUs unless searching."""
    if not search:
        return [None]
    sizes = (4, 8, 16, 32)
    if case == "winning":
        return [(a, b, c, 4) for a in sizes for b in sizes for c in sizes]
    return [(a, b, c, d) for a in sizes for b in sizes for c in sizes for d in sizes]


def run_partition(job):
    candidates, cfg, transform_skip, wins = job
    run = schedule(candidates, cfg, transform_skip, wins)
    run["partition"] = cfg.partition
    return run


def worst_run(candidates, cfg, transform_skip, case, pool=None):
    jobs = []
    for partition in partitions(case, cfg.search):
        job_cfg = argparse.Namespace(**vars(cfg))
        job_cfg.partition = partition or cfg.partition
        jobs.append((candidates, job_cfg, transform_skip, case == "winning"))
    runs = pool.map(run_partition, jobs) if pool else [run_partition(job) for job in jobs]
    return max(runs, key=lambda run: run["cycles"])


def describe(run):
    path = run["path"]
    return " ".join(f"{links}x{name} ({cycles})" for links, name, cycles
                    in zip(path["links"], ("4x4", "8x8", "16x16", "32x32"), path["cycles"]))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--links", choices=sorted(LINKS), default="targets",
                        help="link set: the design's targets or the one-lane datapath as measured")
    parser.add_argument("--waits",
                        help="decision links, a PU's last block to its decided edges, 4x4 to 32x32")
    parser.add_argument("--recon-links",
                        help="reconstruction links, a TU's command to a reader's, 4x4 to 32x32")
    parser.add_argument("--recon-link", type=int,
                        help="reconstruction link of the 4x4 TU alone")
    parser.add_argument("--lanes", type=int, choices=(1, 2), default=2)
    parser.add_argument("--in-flight", type=int, default=8, help="PUs issued and not yet decided")
    parser.add_argument("--any-order", action="store_true",
                        help="let a TU's result overtake the results of TUs issued before it")
    parser.add_argument("--source-below-left", action="store_true",
                        help="decide without waiting for same-level below-left neighbours")
    parser.add_argument("--mpm", type=int, choices=(0, 1, 2, 3), default=0,
                        help="most probable modes added to every candidate list")
    parser.add_argument("--no-mpm-64x64", dest="mpm_64x64", action="store_false",
                        help="add no most probable modes to the 64x64 list")
    parser.add_argument("--shared-64x64", action="store_true",
                        help="every 64x64 candidate is one of the quadrant's own")
    parser.add_argument("--partition", default="4",
                        help="luma TB size of the CUs of each quadrant (4 for NxN), or one for all")
    parser.add_argument("--search", action="store_true",
                        help="take the worst of 4x4, 16x16 and 32x32 TBs per quadrant, and the "
                             "stall and tail constants")
    parser.add_argument("--jobs", type=int, default=2, help="processes of the search")
    parser.add_argument("--candidates", default="2,3,4", help="RDO_CAND values to run")
    parser.add_argument("--case", choices=("losing", "winning", "both"), default="both")
    parser.add_argument("--verbose", action="store_true", help="print each lane's use")
    cfg = parser.parse_args()
    waits, recon_links = LINKS[cfg.links]
    cfg.waits = [int(w) for w in cfg.waits.split(",")] if cfg.waits else list(waits)
    cfg.recon_links = ([int(w) for w in cfg.recon_links.split(",")] if cfg.recon_links
                       else list(recon_links))
    if cfg.recon_link is not None:
        cfg.recon_links[0] = cfg.recon_link
    cfg.partition = [int(p) for p in cfg.partition.split(",")]
    if len(cfg.partition) == 1:
        cfg.partition *= 4
    cases = ("losing", "winning") if cfg.case == "both" else (cfg.case,)
    pool = multiprocessing.Pool(cfg.jobs) if cfg.search else None
    lanes = ("",) if cfg.lanes == 1 else (" small", " large")

    print(f"decision links {cfg.waits}, reconstruction links {cfg.recon_links}, "
          f"{cfg.lanes} lane(s), {cfg.in_flight} PUs in flight, MPMs {cfg.mpm}"
          + (", results in any order" if cfg.any_order else "")
          + (", below-left from source" if cfg.source_below_left else "")
          + (", 64x64 candidates shared" if cfg.shared_64x64 else ""))
    print("| RDO_CAND | transform skip | 64x64 CU | stage cycles | comparison | tail "
          "| quadrants' TBs | links and cycles to the comparison | held | "
          + " | ".join(f"D{lane}" for lane in lanes) + " | "
          + " | ".join(f"stall and tail{lane}" for lane in lanes) + " |")
    for candidates in (int(c) for c in cfg.candidates.split(",")):
        for transform_skip in (False, True):
            work = plan_work(candidates, cfg, transform_skip)
            for case in cases:
                run = worst_run(candidates, cfg, transform_skip, case, pool)
                cycles = run["cycles"]
                print(f"| {candidates} | {'yes' if transform_skip else 'no'} | {CASE_NAMES[case]} "
                      f"| {cycles} | {run['compare']} | {cycles - run['compare']} "
                      f"| {','.join(map(str, run['partition']))} | {describe(run)} "
                      f"| {run['path']['held']} | " + " | ".join(map(str, work)) + " | "
                      + " | ".join(str(cycles - d) for d in work) + " |")
                if cfg.verbose:
                    for lane, use in enumerate(run["use"]):
                        print(f"    lane {lane}: " + ", ".join(f"{k} {v}" for k, v in use.items()))
    if not cfg.search:
        return

    # The plan drops ranks 3 and above, then the unshared 64x64 candidates, then rank 2,
    # so the constant must also cover every build with fewer candidates kept
    print()
    print("| RDO_CAND | " + " | ".join(f"stall and tail constant{lane} | set by" for lane in lanes)
          + " |")
    stalls = {}
    for candidates in (int(c) for c in cfg.candidates.split(",")):
        kept = [(k, False) for k in range(2, candidates + 1)] + [(2, True), (1, True)]
        for k, shared in kept:
            cfg.shared_64x64 = shared
            for transform_skip in (False, True):
                for case in cases:
                    key = (k, shared, transform_skip, case)
                    if key not in stalls:
                        cycles = worst_run(k, cfg, transform_skip, case, pool)["cycles"]
                        work = plan_work(k, cfg, transform_skip)
                        stalls[key] = [cycles - d for d in work]
        row = []
        for lane in range(len(lanes)):
            state = max((state for state in stalls if state[:2] in kept),
                        key=lambda state: stalls[state][lane])
            row.append(f"{stalls[state][lane]} | {state[0]} kept, "
                       f"{'shared' if state[1] else 'unshared'} 64x64, "
                       f"{'with' if state[2] else 'no'} transform skip, "
                       f"64x64 CU {CASE_NAMES[state[3]]}")
        print(f"| {candidates} | " + " | ".join(row) + " |")
    pool.close()


if __name__ == "__main__":
    main()
