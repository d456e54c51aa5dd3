#!/usr/bin/env python3
"""Power of the synthesized design from the unit clock enables measured in simulation."""

import csv
import os
import re
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

GROUP = re.compile(r"^(Sequential|Combinational|Clock|Macro|Pad|Total)\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+)")
MODULE_START = re.compile(r"^module\s+(\S+)\s*\(")
FREE_CLOCK = ["jr_axi_wr_arb"]


def fail(message):
    print(f"power: {message}", file=sys.stderr)
    sys.exit(1)


def split_netlist(netlist, out_dir):
    """Write each module of the netlist to its own file, which keeps the timer's memory down."""
    modules = {}
    current = None
    handle = None
    with netlist.open() as source:
        for line in source:
            start = MODULE_START.match(line)
            if start:
                current = start.group(1)
                handle = (out_dir / f"{current}.v").open("w")
                modules[current] = out_dir / f"{current}.v"
            if handle:
                handle.write(line)
            if line.startswith("endmodule") and handle:
                handle.close()
                handle = None
    return modules


def unit_power(module, files, out_dir):
    netlist = files[module]
    log = out_dir / f"{module}.log"
    environment = dict(os.environ, NETLIST=str(netlist), MODULE=module)
    with log.open("w") as handle:
        status = subprocess.run(["sta", "-no_init", "-exit", str(Path("syn/power.tcl").resolve())],
                                stdout=handle, stderr=subprocess.STDOUT, env=environment).returncode
    if status != 0:
        fail(f"the timer failed on {module} (see {log})")
    groups = {}
    for line in log.read_text().splitlines():
        group = GROUP.match(line)
        if group:
            groups[group.group(1)] = [float(v) for v in group.groups()[1:]]
    if sorted(groups) != sorted(["Sequential", "Combinational", "Clock", "Macro", "Pad", "Total"]):
        fail(f"{log} lacks part of the power report")
    # Internal and switching power of cells and of macros, and all leakage
    macro = groups["Macro"][0] + groups["Macro"][1]
    cells = groups["Total"][0] + groups["Total"][1] - macro
    return cells, macro, groups["Total"][2]


def main():
    netlist = Path(sys.argv[1])
    shares_file = Path(sys.argv[2])
    out_dir = Path(sys.argv[3])
    if not netlist.is_file():
        fail(f"{netlist} is missing; run make synth first")
    if not shares_file.is_file():
        fail(f"{shares_file} is missing")
    with shares_file.open() as handle:
        shares = {row["unit"]: float(row["enabled"]) for row in csv.DictReader(handle)}
    for module in FREE_CLOCK:
        shares[module] = 1.0

    out_dir.mkdir(parents=True, exist_ok=True)
    files = split_netlist(netlist, out_dir)
    for module in shares:
        if module not in files:
            fail(f"the netlist has no module {module}")

    # Two timers at once, the largest units first, to keep within memory
    order = sorted(shares, key=lambda module: -files[module].stat().st_size)
    with ThreadPoolExecutor(max_workers=2) as pool:
        results = dict(zip(order, pool.map(lambda module: unit_power(module, files, out_dir),
                                           order)))

    lines = [f"{'unit':<15}{'enabled':>9}{'cells mW':>10}{'macros mW':>11}{'leakage mW':>12}"
             f"{'total mW':>10}"]
    sums = [0.0, 0.0, 0.0]
    for module, share in shares.items():
        cells, macro, leakage = results[module]
        parts = [cells * share, macro * share, leakage]
        sums = [a + b for a, b in zip(sums, parts)]
        lines.append(f"{module:<15}{share:>9.1%}{parts[0] * 1e3:>10.2f}{parts[1] * 1e3:>11.2f}"
                     f"{parts[2] * 1e3:>12.2f}{sum(parts) * 1e3:>10.2f}")
    lines.append(f"{'total':<15}{'':>9}{sums[0] * 1e3:>10.2f}{sums[1] * 1e3:>11.2f}"
                 f"{sums[2] * 1e3:>12.2f}{sum(sums) * 1e3:>10.2f}")
    for path in files.values():
        path.unlink()
    text = "\n".join(lines) + "\n"
    (out_dir / "power.txt").write_text(text)
    print(text, end="")


if __name__ == "__main__":
    main()
