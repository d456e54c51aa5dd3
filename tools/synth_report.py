#!/usr/bin/env python3
"""Summarise a gatesyn run of jr_venc by unit (cells, registers, area, worst slack and paths), or
of one unit synthesized alone by module (cells, registers, macros and area, own and with the modules
below)."""

import re
import sys
from pathlib import Path

UNITS = [
    "jr_regs", "jr_fetch", "jr_rmd", "jr_rc", "jr_rdo", "jr_pred", "jr_xfm", "jr_recon",
    "jr_lf", "jr_cabac", "jr_nal", "jr_axi_wr_arb", "jr_venc",
]
PATHS_PER_UNIT = 3

FLOW_040 = re.compile(
    r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([0-9.]+); "
    r"the clock of (\d+) ps is (met with|missed by) (\d+) ps")
SECTION = re.compile(r"^=== (.+) ===$")
PORT_LINE = re.compile(r"^\s*\d+\s+-\s+(ports|port bits|submodules)$")
SUBMODULE_LINE = re.compile(r"^\s*\d+\s+-\s+\S+$")
CHIP_AREA = re.compile(r"^\s*Chip area for (top )?module '\\?\S+': [0-9.]+$")
SEQUENTIAL_AREA = re.compile(r"^\s*of which used for sequential elements: [0-9.]+ \([0-9.]+%\)$")
CELL_LINE = re.compile(r"^\s*(\d+)\s+([0-9.]+)\s+(\S+)$")
FLOW_046 = re.compile(r"\[FLOW-046\] the latest path runs from (\S+) to (\S+?),? ")
INSTANCES = {
    "u_regs": "jr_regs", "u_fetch": "jr_fetch", "u_rmd": "jr_rmd", "u_rc": "jr_rc",
    "u_rdo": "jr_rdo", "u_pred": "jr_pred", "u_xfm": "jr_xfm", "u_recon": "jr_recon",
    "u_lf": "jr_lf", "u_cabac": "jr_cabac", "u_nal": "jr_nal", "u_wr_arb": "jr_axi_wr_arb",
}
MODULE = re.compile(r"^Module (\S+): period ([0-9.]+)")
PATH = re.compile(r"^Path from (\S+) to (\S+): starts at (-?[0-9.]+), arrives at (-?[0-9.]+), "
                  r"is needed at (-?[0-9.]+), slack (-?[0-9.]+)$")
REGISTER_CELL = re.compile(r"^(DFF|DHL|DLL|SDF|ASYNC_DFF)")


def fail(message):
    print(f"synth report: {message}", file=sys.stderr)
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"{path} is missing")
    return path.read_text().splitlines()


def parse_log(path):
    summary = None
    latest = None
    for line in read(path):
        if "[FLOW-040]" in line:
            match = FLOW_040.search(line)
            if not match:
                fail(f"cannot parse the summary line of {path}: {line}")
            cells, registers, area, period, verdict, margin = match.groups()
            slack = int(margin) if verdict == "met with" else -int(margin)
            summary = (int(cells), int(registers), float(area), int(period), slack)
        elif "[FLOW-046]" in line:
            match = FLOW_046.search(line)
            if not match:
                fail(f"cannot parse the latest path of {path}: {line}")
            latest = (match.group(1), match.group(2))
    if summary is None or latest is None:
        fail(f"{path} lacks the summary or the latest path")
    return summary, latest


def unit_of(pin):
    # Pins of kept modules read instance/inner.name
    if "/" in pin.split(".")[0]:
        instance = pin.split("/")[0]
        if instance not in INSTANCES:
            fail(f"unknown instance in {pin}")
        return INSTANCES[instance]
    return "jr_venc"


def parse_cells(path):
    units = {}
    current = None
    for number, line in enumerate(read(path), 1):
        if not line.strip():
            continue
        section = SECTION.match(line)
        if section:
            current = section.group(1)
            units[current] = {"cells": None, "area": None, "registers": 0, "macros": 0, "children": {}}
            continue
        if current is None:
            fail(f"{path}:{number}: line outside a module section")
        if PORT_LINE.match(line) or CHIP_AREA.match(line) or SEQUENTIAL_AREA.match(line):
            continue
        child = SUBMODULE_LINE.match(line)
        if child:
            count, name = line.split("-", 1)
            units[current]["children"][name.strip()] = int(count)
            continue
        cell = CELL_LINE.match(line)
        if not cell:
            fail(f"{path}:{number}: cannot parse '{line}'")
        count, area, name = int(cell.group(1)), float(cell.group(2)), cell.group(3)
        entry = units[current]
        if name == "cells":
            entry["cells"] = count
            entry["area"] = area
        elif REGISTER_CELL.match(name):
            entry["registers"] += count
        elif name.startswith("fake"):
            entry["macros"] += count
    for name, entry in units.items():
        if entry["cells"] is None:
            fail(f"{path}: module {name} has no cell total")
    return units


def parse_estimate(path):
    modules = {}
    current = None
    for number, line in enumerate(read(path), 1):
        if line.startswith("Module "):
            module = MODULE.match(line)
            if not module:
                fail(f"{path}:{number}: cannot parse '{line}'")
            current = module.group(1)
            modules[current] = []
        elif line.startswith("Path from "):
            found = PATH.match(line)
            if not found or current is None:
                fail(f"{path}:{number}: cannot parse '{line}'")
            start, end = found.group(1), found.group(2)
            modules[current].append((float(found.group(6)), start, end))
    return modules


def totals(modules, name, seen=()):
    # A module's figures with every module below it, through the instance counts
    if name in seen:
        fail(f"cells.txt: module {name} contains itself")
    entry = modules[name]
    whole = {key: entry[key] for key in ("cells", "area", "registers", "macros")}
    for child, count in entry["children"].items():
        if child not in modules:
            fail(f"cells.txt: module {name} instantiates {child}, which has no section")
        below = totals(modules, child, seen + (name,))
        for key in whole:
            whole[key] += count * below[key]
    return whole


def unit_report(out_dir, top, summary):
    cells, registers, area, period, slack = summary
    modules = parse_cells(out_dir / "cells.txt")
    if top not in modules:
        fail(f"cells.txt has no section for {top}")
    instances = {name: 0 for name in modules}
    instances[top] = 1

    def count(name, times):
        for child, number in modules[name]["children"].items():
            instances[child] += times * number
            count(child, times * number)

    count(top, 1)
    lines = [f"{top}: {cells} cells, {registers} registers, area {area:.1f} um2, "
             f"worst slack {slack} ps at {period} ps", ""]
    lines.append(f"{'module':<44}{'copies':>7}{'cells':>9}{'regs':>8}{'macros':>7}{'area um2':>11}"
                 f"{'with below':>12}{'macros':>7}")
    table = ["module,copies,cells,registers,macros,area_um2,total_area_um2,total_macros"]
    # Only the modules under the top; the tool's own summary section is left out
    listed = [name for name in modules if instances[name] > 0]
    for name in sorted(listed, key=lambda name: -totals(modules, name)["area"]):
        entry, whole = modules[name], totals(modules, name)
        lines.append(f"{name[:43]:<44}{instances[name]:>7}{entry['cells']:>9}{entry['registers']:>8}"
                     f"{entry['macros']:>7}{entry['area']:>11.1f}{whole['area']:>12.1f}{whole['macros']:>7}")
        table.append(f"{name},{instances[name]},{entry['cells']},{entry['registers']},{entry['macros']},"
                     f"{entry['area']:.1f},{whole['area']:.1f},{whole['macros']}")
    text = "\n".join(lines) + "\n"
    (out_dir / "summary.txt").write_text(text)
    (out_dir / "modules.csv").write_text("\n".join(table) + "\n")
    print(text, end="")


def main():
    out_dir = Path(sys.argv[1])
    top = sys.argv[2] if len(sys.argv) > 2 else "jr_venc"
    summary, latest = parse_log(out_dir / "log.txt")
    if top != "jr_venc":
        unit_report(out_dir, top, summary)
        return
    cells, registers, area, period, slack = summary
    units = parse_cells(out_dir / "cells.txt")
    paths = parse_estimate(out_dir / "estimate.txt")

    for unit in UNITS:
        if unit not in units:
            fail(f"cells.txt has no section for {unit}")
        if not paths.get(unit):
            fail(f"estimate.txt has no paths for {unit}")

    # The design figure times the whole design, which can find a later path
    # than the per-module estimate, so that path counts for its own unit.
    start, end = latest
    latest_unit = unit_of(end)
    paths[latest_unit].append((float(slack), start, end))

    lines = []
    lines.append(f"Design: {cells} cells, {registers} registers, area {area:.1f} um2, "
                 f"worst slack {slack} ps at {period} ps")
    lines.append("")
    table = ["unit,cells,registers,macros,area_um2,slack_ps"]
    lines.append(f"{'unit':<15}{'cells':>10}{'registers':>11}{'macros':>8}{'area um2':>12}"
                 f"{'slack ps':>10}")
    for unit in UNITS:
        entry = units[unit]
        worst = min(p[0] for p in paths[unit])
        table.append(f"{unit},{entry['cells']},{entry['registers']},{entry['macros']},"
                     f"{entry['area']:.1f},{worst:.1f}")
        lines.append(f"{unit:<15}{entry['cells']:>10}{entry['registers']:>11}{entry['macros']:>8}"
                     f"{entry['area']:>12.1f}{worst:>10.1f}")
    lines.append(f"Latest path: {start} -> {end}")
    lines.append("")
    lines.append("Worst paths by unit (slack ps, start, end)")
    for unit in UNITS:
        lines.append(f"{unit}:")
        seen = set()
        for path_slack, start, end in sorted(paths[unit]):
            if end in seen:
                continue
            seen.add(end)
            lines.append(f"  {path_slack:9.1f}  {start} -> {end}")
            if len(seen) == PATHS_PER_UNIT:
                break

    text = "\n".join(lines) + "\n"
    (out_dir / "summary.txt").write_text(text)
    (out_dir / "units.csv").write_text("\n".join(table) + "\n")
    print(text, end="")


if __name__ == "__main__":
    main()
