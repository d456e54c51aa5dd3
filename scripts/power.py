#!/usr/bin/env python3
"""Power of the synthesized design from the unit clock enables measured in simulation."""

import csv
import os
import re
import subprocess
import sys
from pathlib import Path

TOTAL = re.compile(r"^Total\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+)")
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
    for line in log.read_text().splitlines():
        total = TOTAL.match(line)
        if total:
            internal, switching, leakage, whole = (float(v) for v in total.groups())
            return internal + switching, leakage
    fail(f"{log} has no power total")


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
    lines = [f"{'unit':<15}{'enabled':>9}{'dynamic mW':>12}{'leakage mW':>12}{'total mW':>10}"]
    sums = [0.0, 0.0]
    for module, share in shares.items():
        if module not in files:
            fail(f"the netlist has no module {module}")
        dynamic, leakage = unit_power(module, files, out_dir)
        dynamic *= share
        sums[0] += dynamic
        sums[1] += leakage
        lines.append(f"{module:<15}{share:>9.1%}{dynamic * 1e3:>12.3f}{leakage * 1e3:>12.3f}"
                     f"{(dynamic + leakage) * 1e3:>10.3f}")
    lines.append(f"{'total':<15}{'':>9}{sums[0] * 1e3:>12.3f}{sums[1] * 1e3:>12.3f}"
                 f"{(sums[0] + sums[1]) * 1e3:>10.3f}")
    for path in files.values():
        path.unlink()
    text = "\n".join(lines) + "\n"
    (out_dir / "power.txt").write_text(text)
    print(text, end="")


if __name__ == "__main__":
    main()
