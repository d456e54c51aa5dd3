#!/usr/bin/env python3
"""Draws one-line RTL faults into dv/mutants/table.csv and runs them against their tests."""
import csv
import multiprocessing
import os
import re
import shutil
import subprocess
import sys

TABLE = "dv/mutants/table.csv"
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

# Unit folder -> unit test that must catch its faults
UNIT_TESTS = {
    "regs": "regs", "fetch": "fetch", "rmd": "rmd", "rc": "rc", "pred": "pred",
    "xfm": "xfm", "recon": "recon", "rdo": "rdo", "lf": "lf", "cabac": "cabac",
    "nal": "nal",
}

# Files whose faults another unit test catches
TEST_BY_FILE = {
    "rtl/cabac/jr_cabac.sv": "cabac_top", "rtl/cabac/jr_cabac_walk.sv": "cabac_top",
    "rtl/cabac/jr_cabac_resid.sv": "cabac_top", "rtl/cabac/jr_cabac_sao.sv": "cabac_top",
    "rtl/cabac/jr_cabac_cg_bypass.sv": "cabac_top", "rtl/cabac/jr_cabac_walk_cu.sv": "cabac_top",
    "rtl/recon/jr_recon.sv": "recon", "rtl/rdo/jr_sb.sv": "sb",
}

# Fixed operator list, tried in this order on the drawn line
OPERATORS = [
    (r"==", "!="), (r"!=", "=="), (r"&&", "||"), (r"\|\|", "&&"),
    (r"<=(?=\s*[^=])", "<"), (r"(?<![<>=!])<(?![<=])", "<="), (r">=", ">"),
    (r"(?<![-=>])>(?![>=])", ">="), (r"\+(?!\+)", "-"), (r"(?<![-<>])-(?![->])", "+"),
    (r"1'b1", "1'b0"), (r"1'b0", "1'b1"), (r"(?<![&|])&(?![&])", "|"),
    (r"(?<![&|])\|(?![|])", "&"), (r"~", ""), (r"!(?!=)", ""),
]

CONTROL_WORDS = re.compile(r"state|valid|ready|_en\b|enable|start|done|busy|idle|count|ptr|last|first|full|empty|commit|release")
SKIP = re.compile(r"^\s*(//|`|import|localparam|parameter|typedef|module|endmodule|input|output|logic\s*\[|logic\s+\w+;|assert|cover|assume|\$)")


ASSIGN = re.compile(r"^\s*(assign\s+)?[\w.\[\]:+'-]+\s*(<=|=)(?!=)")


def operator_sites(code):
    """Operator matches, leaving out the assignment operator that starts a statement."""
    skip_end = 0
    assign = ASSIGN.match(code)
    if assign:
        skip_end = assign.end()
    sites = []
    for pattern, replacement in OPERATORS:
        for match in re.finditer(pattern, code):
            if match.start() >= skip_end:
                sites.append((match, replacement))
                break
    return sites


def candidate_lines(path):
    """Lines of logic outside assertions that carry an operator from the list."""
    lines = open(path).read().split("\n")
    in_assert = False
    out = []
    for number, text in enumerate(lines, 1):
        if "`ifndef SYNTHESIS" in text:
            in_assert = True
        if in_assert:
            if "`endif" in text:
                in_assert = False
            continue
        code = text.split("//")[0]
        if not code.strip() or SKIP.match(code):
            continue
        if operator_sites(code):
            kind = "control" if CONTROL_WORDS.search(code) else "data"
            out.append((number, text, kind))
    return out


def mutate(text):
    code, sep, comment = text.partition("//")
    sites = operator_sites(code)
    if not sites:
        return None
    match, replacement = sites[0]
    return code[: match.start()] + replacement + code[match.end():] + sep + comment


def shuffled(items, seed):
    """Order items with shuf, fed a fixed random source so that a redraw repeats."""
    source = os.path.join("build", "mutants", "random-source")
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "wb") as handle:
        handle.write((seed * 4096).encode())
    result = subprocess.run(["shuf", "--random-source=" + source], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return [line for line in result.stdout.split("\n") if line]


def draw(count):
    rows = []
    if os.path.exists(TABLE):
        rows = list(csv.DictReader(open(TABLE)))
    taken = {(row["file"], row["line"]) for row in rows}
    pool = {"control": [], "data": []}
    for unit in sorted(UNIT_TESTS):
        folder = os.path.join("rtl", unit)
        for name in sorted(os.listdir(folder)):
            if not name.endswith(".sv") or name.endswith("_pkg.sv"):
                continue
            path = os.path.join(folder, name)
            for number, text, kind in candidate_lines(path):
                if (path, str(number)) not in taken:
                    pool[kind].append(f"{unit}\t{path}\t{number}\t{kind}")
    wanted = {"control": count // 2, "data": count - count // 2}
    next_id = max((int(row["id"]) for row in rows), default=0) + 1
    for kind in ("control", "data"):
        picked = 0
        for entry in shuffled(pool[kind], "jr_venc-" + kind):
            if picked == wanted[kind]:
                break
            unit, path, number, _ = entry.split("\t")
            text = open(path).read().split("\n")[int(number) - 1]
            new = mutate(text)
            if new is None:
                continue
            rows.append({"id": next_id, "unit": unit, "file": path, "line": number, "kind": kind,
                         "old": text.strip(), "new": new.strip(), "test": "test-unit-" + TEST_BY_FILE.get(path, UNIT_TESTS[unit])})
            next_id += 1
            picked += 1
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS)
        writer.writeheader()
        writer.writerows(rows)


def run_one(row):
    """Applies one fault to a copy of the tree and runs its test there. A kill is a failing test.
    A survivor listed with an equivalence proof is then compared with the design."""
    work = os.path.join("build", "mutants", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(".", work, ignore=shutil.ignore_patterns("build", ".git", "*.hevc"))
    try:
        outcome = apply_and_test(row, work)
        proofs = equivalence_proofs()
        if outcome == "survived" and row["id"] in proofs:
            outcome = prove_equivalent(row, work, *proofs[row["id"]])
        return row["id"], outcome
    finally:
        shutil.rmtree(work, ignore_errors=True)


def equivalence_proofs():
    """Survivors to prove equivalent: id, then the top module and the files it needs first."""
    path = "dv/mutants/equivalence.txt"
    if not os.path.exists(path):
        return {}
    proofs = {}
    for line in open(path):
        fields = line.split()
        if fields and not fields[0].startswith("#"):
            proofs[fields[0]] = (fields[1], fields[2:])
    return proofs


# Wall-clock limit of one equivalence proof
PROOF_SECONDS = 1800


def prove_equivalent(row, work, top, needs):
    """Proves the faulty module equal to the design's own with Yosys's equivalence passes,
    five cycles deep. Only a proof is a pass, so an error or a time-out leaves the fault a
    survivor."""
    here = os.getcwd()
    sources = " ".join(os.path.join(here, path) for path in needs)
    reads = {"gold": os.path.join(here, row["file"]), "gate": os.path.join(here, work, row["file"])}
    script = []
    for side, path in reads.items():
        # Out-of-range constant indices are errors to the reader unless it is told to warn.
        # The clock-gate latches become flops for the SAT solver, alike on both sides.
        script += [f"read_slang -DSYNTHESIS --compat vcs {sources} {path} --top {top}",
                   f"hierarchy -top {top}", "proc", "flatten", "async2sync", "memory_map",
                   "opt -fast",
                   f"rename {top} {side}", f"design -stash {side}"]
    script += ["design -copy-from gold -as gold gold", "design -copy-from gate -as gate gate",
               "equiv_make gold gate equiv", "hierarchy -top equiv", "equiv_struct",
               "equiv_simple -seq 5", "equiv_induct -seq 5", "equiv_status -assert"]
    proof_dir = os.path.join(here, "build", "mutants", row["id"] + "-equivalence")
    shutil.rmtree(proof_dir, ignore_errors=True)
    os.makedirs(proof_dir)
    with open(os.path.join(proof_dir, "proof.ys"), "w") as handle:
        handle.write("\n".join(script) + "\n")
    # Yosys's ABC hangs when TMPDIR is a long path
    env = dict(os.environ, TMPDIR="/tmp")
    try:
        result = subprocess.run(["yosys", "-q", "-l", "proof.log", "proof.ys"], cwd=proof_dir,
                                capture_output=True, text=True, timeout=PROOF_SECONDS, env=env)
    except subprocess.TimeoutExpired:
        return "survived"
    return "equivalent" if result.returncode == 0 else "survived"


def apply_and_test(row, work):
    target = os.path.join(work, row["file"])
    lines = open(target).read().split("\n")
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        # The file has changed since the draw: follow the line to the nearest place it moved to
        matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
        if not matches:
            return "gone"
        number = min(matches, key=lambda index: abs(index - number))
    lines[number] = lines[number].replace(row["old"], row["new"])
    open(target, "w").write("\n".join(lines))
    unit_build = os.path.join(work, "build", "unit", row["test"].replace("test-unit-", ""))
    try:
        result = subprocess.run(["make", "-C", work, "--no-print-directory", row["test"], "BUILD=build",
                                 "COVERAGE_VFLAGS="],
                                capture_output=True, text=True, timeout=1800)
    except subprocess.TimeoutExpired:
        return "timeout"
    if not os.path.exists(os.path.join(unit_build, "sim")):
        return "no build"
    return "killed" if result.returncode != 0 else "survived"


def known_survivors():
    """Survivors already listed as known issues: id, then the reason."""
    path = "dv/mutants/survivors.txt"
    if not os.path.exists(path):
        return {}
    listed = {}
    for line in open(path):
        if line.strip() and not line.startswith("#"):
            number, _, reason = line.strip().partition(" ")
            listed[number] = reason
    return listed


def run(selection):
    """Runs the rows of the units named, or the rows given by id."""
    rows = [row for row in csv.DictReader(open(TABLE))
            if row["unit"] in selection or row["id"] in selection]
    workers = max(1, (os.cpu_count() or 2) // 2)
    with multiprocessing.Pool(workers) as pool:
        outcomes = dict(pool.map(run_one, rows))
    return summarize(rows, outcomes)


OUTCOMES = os.path.join("build", "mutants", "outcomes")


def run_single(number):
    """Runs one row and keeps its outcome for the report, so that a scheduler can run the rows
    as jobs of their own."""
    rows = [row for row in csv.DictReader(open(TABLE)) if row["id"] == number]
    if not rows:
        print(f"mutant {number} is not in {TABLE}")
        return 1
    os.makedirs(OUTCOMES, exist_ok=True)
    path = os.path.join(OUTCOMES, number)
    if os.path.exists(path):
        os.remove(path)
    _, outcome = run_one(rows[0])
    with open(path, "w") as handle:
        handle.write(outcome + "\n")
    print(f"mutant {number}: {outcome}")
    return 0


def report():
    """Sums the outcomes that run_single left. A row without one counts as a survivor."""
    rows = list(csv.DictReader(open(TABLE)))
    outcomes = {}
    for row in rows:
        path = os.path.join(OUTCOMES, row["id"])
        outcomes[row["id"]] = open(path).read().strip() if os.path.exists(path) else "not run"
    return summarize(rows, outcomes)


def summarize(rows, outcomes):
    listed = known_survivors()
    killed = 0
    failed = 0
    known = 0
    equivalent = 0
    for row in rows:
        outcome = outcomes[row["id"]]
        note = ""
        if outcome == "killed":
            killed += 1
        elif outcome == "equivalent":
            equivalent += 1
            note = " (proved equivalent to the design)"
        elif outcome in ("no build", "gone"):
            note = " (the row leaves the table)"
        elif row["id"] in listed:
            known += 1
            note = " (known survivor: " + listed[row["id"]] + ")"
        else:
            failed += 1
        print(f"mutant {row['id']} ({row['unit']}, {row['test']}): {outcome}{note}")
    print(f"mutants: {killed} killed, {equivalent} proved equivalent, {failed + known} survived, "
          f"of which {known} are known survivors")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    if len(sys.argv) >= 3 and sys.argv[1] == "draw":
        draw(int(sys.argv[2]))
    elif len(sys.argv) >= 2 and sys.argv[1] == "run":
        sys.exit(run(set(sys.argv[2:]) or set(UNIT_TESTS)))
    elif len(sys.argv) == 3 and sys.argv[1] == "one":
        sys.exit(run_single(sys.argv[2]))
    elif len(sys.argv) == 2 and sys.argv[1] == "report":
        sys.exit(report())
    elif len(sys.argv) == 2 and sys.argv[1] == "ids":
        print(" ".join(row["id"] for row in csv.DictReader(open(TABLE))))
    else:
        print("usage: mutants.py draw COUNT | run [UNIT or ID...] | one ID | report | ids")
        sys.exit(2)
