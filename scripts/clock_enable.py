#!/usr/bin/env python3
"""Share of register-cycles with their clock enabled over a set of top-level tests."""

import argparse
import csv
import re
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

# Unit order of the package (UNIT_REGS = 0 .. UNIT_NAL = 10)
UNIT_MODULES = [
    "jr_regs", "jr_fetch", "jr_rmd", "jr_rc", "jr_pred", "jr_xfm", "jr_recon", "jr_rdo",
    "jr_lf", "jr_cabac", "jr_nal",
]
# Registers on the free-running clock
UNGATED_MODULES = ["jr_axi_wr_arb", "jr_venc"]
TARGET = 0.40

# Clock gates inside the units, by instance path below the unit, with the
# registers behind each. Synthesis reports registers per unit only, so these
# counts are the declared widths of the default build (BIT_DEPTH 10, RDO_CAND 3).
# A lane index in the path is written as [*].
INNER_GATES = {
    "jr_fetch": {
        "u_rx.g_row[*].u_cg": 640,
        "u_rx.u_write_cg": 330,
    },
    "jr_rmd": {
        "u_ctx_cg": 146,
        "u_tile_cg": 320,
        "u_queue_cg": 926,
        "u_ref.u_store_cg": 4010,
        "u_ref.u_gather_cg": 1325,
        "u_ref.u_subst_cg": 1292,
        "u_ref.u_filter_cg": 2694,
        "g_satd[*].u_satd.u_hold_cg": 240,
        "g_satd[*].u_satd.u_pair_cg": 512,
        "g_satd[*].u_satd.u_s6_cg": 1089,
        "g_satd[*].u_satd.u_s7_cg": 577,
        "g_satd[*].u_satd.u_s8_cg": 85,
        "g_satd[*].u_satd.u_s9_cg": 25,
        "u_decide.g_acc[*].u_cg": 225,
        "u_decide.u_snap_cg": 966,
        "u_decide.u_whole_cg": 946,
        "u_decide.u_cmp_cg": 1264,
        "u_decide.u_rank_cg": 249,
        "u_decide.u_list_cg": 402,
        "u_decide.u_best_cg": 1134,
        "u_decide.u_sum_cg": 416,
        "u_decide.u_merge_cg": 120,
        "u_decide.u_out_cg": 39,
    },
}
# Instance names of the units in jr_venc
UNIT_INSTANCES = {f"u_{module[3:]}": module for module in UNIT_MODULES}


def fail(message):
    print(f"clock enable: {message}", file=sys.stderr)
    sys.exit(1)


def read_registers(path):
    if not path.is_file():
        fail(f"{path} is missing; run make synth first")
    registers = {}
    with path.open() as handle:
        for row in csv.DictReader(handle):
            registers[row["unit"]] = int(row["registers"])
    for module in UNIT_MODULES + UNGATED_MODULES:
        if module not in registers:
            fail(f"{path} has no register count for {module}")
    return registers


def run_test(sim, out_dir, name, args, cases):
    test_dir = out_dir / name
    test_dir.mkdir(parents=True, exist_ok=True)
    report = test_dir / "enables.txt"
    report.unlink(missing_ok=True)
    command = [str(sim), "+seed=1", *args.split(), f"+out={test_dir}", f"+cases={cases}",
               f"+report={test_dir}/report.txt", f"+clock_enable_report={report}",
               f"+verilator+coverage+file+{test_dir}/coverage.dat"]
    with (test_dir / "sim.log").open("w") as log:
        status = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode
    if status != 0:
        fail(f"test {name} failed (see {test_dir}/sim.log)")
    return read_enables(report)


def inner_gate(path):
    """Unit and table entry of a gate inside a unit, or None for a unit's own gate."""
    parts = re.sub(r"\[\d+\]", "[*]", path).split(".")
    for index, part in enumerate(parts):
        if part in UNIT_INSTANCES:
            module = UNIT_INSTANCES[part]
            name = ".".join(parts[index + 1:])
            if name not in INNER_GATES.get(module, {}):
                fail(f"no register count for the clock gate {path}")
            return module, name
    return None


def read_enables(path):
    if not path.is_file():
        fail(f"{path} was not written")
    cycles = None
    counts = {}
    gates = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) == 2 and words[0] == "cycles":
            cycles = int(words[1])
        elif len(words) == 3 and words[0] == "unit":
            counts[int(words[1])] = int(words[2])
        elif len(words) == 3 and words[0] == "gate":
            entry = inner_gate(words[1])
            if entry is not None:
                gates.setdefault(entry, []).append(int(words[2]))
        else:
            fail(f"{path}: cannot parse '{line}'")
    if cycles is None or sorted(counts) != list(range(len(UNIT_MODULES))):
        fail(f"{path} is incomplete")
    for module, names in INNER_GATES.items():
        for name in names:
            if (module, name) not in gates:
                fail(f"{path} has no count for the clock gate {name} of {module}")
    return cycles, counts, gates


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True, type=Path)
    parser.add_argument("--units", required=True, type=Path)
    parser.add_argument("--cases", required=True)
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("tests", nargs="+", help="NAME=PLUSARGS")
    options = parser.parse_args()

    registers = read_registers(options.units)
    tests = [test.split("=", 1) for test in options.tests]
    with ThreadPoolExecutor(max_workers=options.jobs) as pool:
        results = list(pool.map(
            lambda test: run_test(options.sim, options.out, test[0], test[1], options.cases),
            tests))

    total_cycles = sum(cycles for cycles, _, _ in results)
    enabled = [sum(counts[u] for _, counts, _ in results) for u in range(len(UNIT_MODULES))]
    ungated = sum(registers[m] for m in UNGATED_MODULES)
    all_registers = sum(registers[m] for m in UNIT_MODULES) + ungated
    register_cycles = all_registers * total_cycles
    enabled_cycles = ungated * total_cycles
    lines = [f"{'unit':<15}{'registers':>11}{'enabled':>9}{'inner':>9}{'unit part':>11}"]
    shares = ["unit,enabled"]
    inner_lines = []
    unit_parts = []
    for u, module in enumerate(UNIT_MODULES):
        share = enabled[u] / total_cycles
        # Registers behind an inner gate count in the cycles that gate was open
        inner_registers = 0
        unit_enabled = 0
        for name, count in INNER_GATES.get(module, {}).items():
            gate_cycles = [sum(r[2][(module, name)][i] for r in results)
                           for i in range(len(results[0][2][(module, name)]))]
            inner_registers += count * len(gate_cycles)
            unit_enabled += count * sum(gate_cycles)
            inner_lines.append(f"{module + ' ' + name:<40}{count:>6} x{len(gate_cycles):<3}"
                               f"{sum(gate_cycles) / len(gate_cycles) / total_cycles:>8.1%}")
        if inner_registers > registers[module]:
            fail(f"the inner gates of {module} hold more registers than synthesis reports")
        unit_enabled += (registers[module] - inner_registers) * enabled[u]
        enabled_cycles += unit_enabled
        unit_parts.append(unit_enabled)
        lines.append(f"{module:<15}{registers[module]:>11}{share:>9.1%}"
                     f"{inner_registers / registers[module]:>9.1%}")
        shares.append(f"{module},{share:.6f}")
    for u, part in enumerate(unit_parts):
        lines[u + 1] += f"{part / enabled_cycles:>11.1%}"
    figure = enabled_cycles / register_cycles
    lines.append(f"{'free clock':<15}{ungated:>11}{1:>9.1%}{0:>9.1%}"
                 f"{ungated * total_cycles / enabled_cycles:>11.1%}")
    if inner_lines:
        lines.append("")
        lines.append(f"{'inner clock gate':<40}{'registers':>10}{'enabled':>8}")
        lines.extend(inner_lines)
    lines.append("")
    lines.append(f"Tests: {', '.join(name for name, _ in tests)} ({total_cycles} cycles)")
    lines.append(f"Register-cycles with the clock enabled: {figure:.1%} "
                 f"(target at most {TARGET:.0%}, {'met' if figure <= TARGET else 'missed'})")

    text = "\n".join(lines) + "\n"
    options.out.mkdir(parents=True, exist_ok=True)
    (options.out / "clock_enable.txt").write_text(text)
    (options.out / "enable_share.csv").write_text("\n".join(shares) + "\n")
    print(text, end="")


if __name__ == "__main__":
    main()
