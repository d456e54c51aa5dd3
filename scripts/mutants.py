#!/usr/bin/env python3
"""Draws one-line RTL faults into dv/mutants/table.csv and runs them against their tests."""
import csv
import multiprocessing
import os
import re
import resource
import shutil
import signal
import subprocess
import sys

TABLE = "dv/mutants/table.csv"
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]
TABLE_NOTE = ("# Deliberate one-line bugs for testing the unit tests. Each is planted in a copy of the "
              "tree and never in the design.\n")


def read_table():
    """The table's rows, below its comment lines."""
    return list(csv.DictReader(line for line in open(TABLE) if not line.startswith("#")))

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
        rows = read_table()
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
        handle.write(TABLE_NOTE)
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


# CPU limit of one equivalence proof. A proof that needs longer fails the report rather than
# holding up every CI run.
PROOF_SECONDS = 600


def prove_equivalent(row, work, top, needs):
    """Proves the faulty module equal to the design's own with Yosys's equivalence passes,
    five cycles deep. Only a finished proof is a pass: an error, a difference or the time
    limit each fail the row."""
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

    # Yosys's ABC hangs when TMPDIR is a long path. The CPU limit ends the proof with SIGXCPU.
    env = dict(os.environ, TMPDIR="/tmp")
    before = resource.getrusage(resource.RUSAGE_CHILDREN)
    limit = f"ulimit -S -t {PROOF_SECONDS}; exec yosys -q -l proof.log proof.ys"
    try:
        result = subprocess.run(["bash", "-c", limit], cwd=proof_dir, capture_output=True,
                                text=True, timeout=2 * PROOF_SECONDS, env=env)
        code = result.returncode
    except subprocess.TimeoutExpired:
        code = None
    after = resource.getrusage(resource.RUSAGE_CHILDREN)
    cpu = (after.ru_utime + after.ru_stime) - (before.ru_utime + before.ru_stime)
    if code == 0:
        return f"equivalent (proof {cpu:.0f} CPU s)"
    if code is None or code in (-signal.SIGXCPU, -signal.SIGKILL):
        return f"proof unfinished ({cpu:.0f} CPU s, limit {PROOF_SECONDS})"
    return f"proof failed (yosys exit {code} after {cpu:.0f} CPU s, see {proof_dir}/proof.log)"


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
    unit = row["test"].replace("test-unit-", "")
    unit_build = os.path.join(work, "build", "unit", unit)
    # The copy builds with the unit test's own flags and the main tree's compiler cache, and its
    # test stops at the first mismatch. Only a failing test is a kill: the testbench's cycle
    # watchdog ends a hung fault that way, while a build error or the time limit does not.
    cache = os.path.abspath(os.path.join("build", "ccache"))
    try:
        subprocess.run(["make", "-C", work, "--no-print-directory", "unit-build-" + unit,
                        "BUILD=build", "CCACHE_DIR=" + cache],
                       capture_output=True, text=True, timeout=BUILD_SECONDS)
    except subprocess.TimeoutExpired:
        return "timeout"
    if not os.path.exists(os.path.join(unit_build, "sim")):
        return build_failure(row, number + 1, os.path.join(unit_build, "build.log"))
    try:
        result = subprocess.run(["./sim", "+seed=1", "+stop_on_fail"], cwd=unit_build,
                                capture_output=True, text=True, timeout=RUN_SECONDS)
    except subprocess.TimeoutExpired:
        return "timeout"
    return "killed" if result.returncode != 0 else "survived"


def build_failure(row, line, log_path):
    """Names a failed build. Only a compiler error on the faulted line lets the row leave the
    table. For any other cause the log is kept beside the outcomes."""
    try:
        log = open(log_path, errors="replace").read()
    except OSError:
        return "build failed (no build log)"
    faulted = re.compile(r"%Error[^:]*: (\S*/)?" + re.escape(row["file"]) + ":" + str(line) + r"\b")
    if faulted.search(log):
        return "does not build"
    kept = os.path.join("build", "mutants", row["id"] + "-build.log")
    shutil.copyfile(log_path, kept)
    first = next((text.strip() for text in log.splitlines() if "rror" in text), "no error line")
    return f"build failed, not on the faulted line ({first[:160]}; log in {kept})"


# Wall-clock limits of a fault's build and of its test run
BUILD_SECONDS = 1800
RUN_SECONDS = 1800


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
    rows = [row for row in read_table()
            if row["unit"] in selection or row["id"] in selection]
    workers = max(1, (os.cpu_count() or 2) // 2)
    with multiprocessing.Pool(workers) as pool:
        outcomes = dict(pool.map(run_one, rows))
    return summarize(rows, outcomes)


OUTCOMES = os.path.join("build", "mutants", "outcomes")


def run_single(number):
    """Runs one row and keeps its outcome for the report, so that a scheduler can run the rows
    as jobs of their own."""
    rows = [row for row in read_table() if row["id"] == number]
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
    """Sums the outcomes that run_single left. A row without one fails."""
    rows = read_table()
    outcomes = {}
    for row in rows:
        path = os.path.join(OUTCOMES, row["id"])
        outcomes[row["id"]] = open(path).read().strip() if os.path.exists(path) else "not run"
    return summarize(rows, outcomes)


# Most survivors that may be waived with a reason
MAX_WAIVED = 2


def summarize(rows, outcomes):
    """Counts each row as killed, proved equivalent, waived or failed, and fails on any failed
    row or on more waivers than allowed. Rows whose build fails on the faulted line, or whose
    line is gone, leave the count."""
    waivers = known_survivors()
    proofs = equivalence_proofs()
    counts = {"killed": 0, "equivalent": 0, "waived": 0, "failed": 0, "left": 0}
    problems = []
    for row in rows:
        number = row["id"]
        outcome = outcomes[number]
        if number in proofs and number in waivers:
            verdict = "failed"
            problems.append(f"mutant {number} is listed both for a proof and as a waived survivor")
        elif outcome == "killed":
            verdict = "killed"
        elif outcome.startswith("equivalent"):
            verdict = "equivalent"
        elif outcome in ("does not build", "gone"):
            verdict = "left"
        elif outcome == "survived" and number in waivers:
            verdict = "waived"
        else:
            verdict = "failed"
        if verdict in ("killed", "left") and (number in waivers or number in proofs):
            verdict = "failed"
            problems.append(f"mutant {number} is listed as a survivor but was {outcome}; "
                            "take it off the list")
        counts[verdict] += 1
        note = {"waived": f" (waived: {waivers.get(number)})",
                "left": " (leaves the table)",
                "failed": " (FAILED)"}.get(verdict, "")
        print(f"mutant {number} ({row['unit']}, {row['test']}): {outcome}{note}")
    for number, reason in waivers.items():
        if not reason.strip():
            problems.append(f"mutant {number} is waived without a reason")
    for number in sorted(set(waivers) | set(proofs), key=int):
        if number not in outcomes:
            problems.append(f"mutant {number} is listed but not in the table")
    if counts["killed"] + counts["equivalent"] + counts["waived"] == 0:
        problems.append("no row was counted")
    if counts["waived"] > MAX_WAIVED:
        problems.append(f"{counts['waived']} waived survivors, at most {MAX_WAIVED} allowed")
    for problem in problems:
        print("FAIL " + problem)
    print(f"mutants: {counts['killed']} killed, {counts['equivalent']} proved equivalent, "
          f"{counts['waived']} waived, {counts['failed']} failed, {counts['left']} left the table")
    return 0 if counts["failed"] == 0 and not problems else 1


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
        print(" ".join(row["id"] for row in read_table()))
    elif len(sys.argv) == 2 and sys.argv[1] == "units":
        print(" ".join(row["id"] + ":" + row["test"].replace("test-unit-", "")
                       for row in read_table()))
    else:
        print("usage: mutants.py draw COUNT | run [UNIT or ID...] | one ID | report | ids | units")
        sys.exit(2)
