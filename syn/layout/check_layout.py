#!/usr/bin/env python3
"""Layout checks of the routed units against the sign-off rules."""

import re
import sys
from pathlib import Path

NUMBER = r"(-?\d+(?:\.\d+)?(?:e[-+]?\d+)?)"
SLACK = re.compile(rf"^(setup|hold) (\S+) .*?{NUMBER}$")
COUNT = re.compile(r"^(unrouted|instances) (\d+)$")
DIE = re.compile(rf"^die {NUMBER} {NUMBER}$")
VIOLATION = re.compile(r"^\s*violation type:", re.IGNORECASE)


def drc_count(path, faults):
    """Violations in a router DRC report. An empty report is a clean route."""
    if not path.is_file():
        faults.append(f"{path.name} is missing")
        return None
    text = path.read_text()
    count = sum(1 for line in text.splitlines() if VIOLATION.match(line))
    if count == 0 and text.strip():
        faults.append(f"{path.name} holds text but no violation lines")
    return count


def check_unit(flow_dir, unit, corners):
    """Returns the figures of one unit and the rules it breaks."""
    reports = flow_dir / "reports" / "asap7" / unit / "base"
    faults = []
    figures = {}
    slacks = {}
    check = reports / "7_check.txt"
    if not check.is_file():
        return figures, [f"{check} is missing, so the flow did not finish"]

    for line in check.read_text().splitlines():
        line = line.strip()
        if not line:
            continue
        match = SLACK.match(line)
        if match:
            slacks[(match.group(1), match.group(2))] = float(match.group(3))
            continue
        match = COUNT.match(line)
        if match:
            figures[match.group(1)] = int(match.group(2))
            continue
        match = DIE.match(line)
        if match:
            figures["die"] = f"{float(match.group(1)):.1f} x {float(match.group(2)):.1f} um"
            continue
        faults.append(f"unparsed line in 7_check.txt: {line}")

    for kind in ("setup", "hold"):
        for corner in corners:
            value = slacks.get((kind, corner))
            if value is None:
                faults.append(f"no {kind} slack at {corner}")
                continue
            figures[f"{kind}_{corner}"] = value
            if value < 0:
                faults.append(f"{kind} slack {value} ps at {corner}")

    if "unrouted" not in figures:
        faults.append("no count of unrouted nets")
    elif figures["unrouted"] > 0:
        faults.append(f"{figures['unrouted']} nets unrouted")

    for name, label in (("5_route_drc.rpt", "route_drc"), ("7_check_drc.rpt", "final_drc")):
        count = drc_count(reports / name, faults)
        if count is not None:
            figures[label] = count
            if count > 0:
                faults.append(f"{count} {label} violations")
    return figures, faults


def write_layout(unit_dir, unit, corners):
    figures, faults = check_unit(unit_dir / "flow", unit, corners)
    lines = [f"result {'PASS' if not faults else 'FAIL'}"]
    lines += [f"{name} {value}" for name, value in figures.items()]
    lines += [f"fault {fault}" for fault in faults]
    (unit_dir / "layout.txt").write_text("\n".join(lines) + "\n")
    print(f"{unit}: " + ("PASS" if not faults else "FAIL, " + "; ".join(faults)))
    return not faults


def first_line(path):
    if not path.is_file():
        return None
    lines = path.read_text().splitlines()
    return lines[0].strip() if lines else ""


def summary(pnr_dir, units, checks):
    """Every unit's layout and equivalence, and every netlist check, must have passed."""
    passed = True
    rows = []
    for unit in units:
        unit_dir = pnr_dir / unit
        layout = first_line(unit_dir / "layout.txt")
        equivalence = first_line(unit_dir / "eq" / "result.txt")
        ok = layout == "result PASS" and equivalence == "result PASS"
        passed &= ok
        rows.append(f"{unit:16} layout: {layout or 'missing'}; equivalence: {equivalence or 'missing'}")
    for check in checks:
        status = first_line(pnr_dir / check / "status.txt")
        passed &= status == "PASS"
        rows.append(f"{check:16} status: {status or 'missing'}")
    print("\n".join(rows))
    print(f"layout sign-off: {'PASS' if passed else 'FAIL'}")
    return passed


def main():
    if len(sys.argv) == 5 and sys.argv[1] == "unit":
        ok = write_layout(Path(sys.argv[2]), sys.argv[3], sys.argv[4].split())
    elif len(sys.argv) == 5 and sys.argv[1] == "summary":
        ok = summary(Path(sys.argv[2]), sys.argv[3].split(), sys.argv[4].split())
    else:
        print("usage: check_layout.py unit UNIT_DIR UNIT \"CORNERS\" | summary PNR_DIR \"UNITS\" \"CHECKS\"",
              file=sys.stderr)
        sys.exit(2)
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
