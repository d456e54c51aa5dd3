#!/usr/bin/env python3
"""Prove one routed unit equal to its RTL with eqcheck and write eq/result.txt."""

import argparse
import fcntl
import hashlib
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

CELL_LIBRARIES = [
    "asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz",
    "asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib",
]
MACRO_PATTERNS = ["fakeram7_*.lib", "fakeregfile_*.lib"]
INSTANCE = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
KEYWORDS = {"module", "input", "output", "inout", "wire", "assign", "reg", "supply0", "supply1"}
VERDICT = re.compile(r"Verdict: (.*)$")
EXIT_MEANING = {
    1: "not equivalent",
    2: "no answer",
    3: "the netlist was refused",
    4: "the job, a library or the reference was refused",
    5: "the checker could not run",
}
FREE_VALUE_KINDS = ("x", "undriven", "full_case", "parallel_case")
POLL_S = 2.0
KILL_GRACE_S = 120
MEMORY_GRACE_GB = 1.0


class Failure(Exception):
    pass


class Stopped(Exception):
    pass


def on_signal(number, frame):
    raise Stopped(signal.Signals(number).name)


def libraries():
    if "FLOW_HOME" not in os.environ:
        raise Failure("FLOW_HOME is not set")
    folder = Path(os.environ["FLOW_HOME"]) / "platforms/asap7/lib/NLDM"
    files = [folder / name for name in CELL_LIBRARIES]
    for pattern in MACRO_PATTERNS:
        found = sorted(folder.glob(pattern))
        if not found:
            raise Failure(f"no library matches {folder / pattern}")
        files += found
    for path in files:
        if not path.is_file():
            raise Failure(f"library {path} is missing")
    return files


def count_cells(path):
    cells = 0
    with open(path, errors="replace") as handle:
        for line in handle:
            match = INSTANCE.match(line)
            if match and match.group(1) not in KEYWORDS:
                cells += 1
    return cells


def sha256(path):
    digest = hashlib.sha256()
    with open(path, "rb") as handle:
        for block in iter(lambda: handle.read(1 << 20), b""):
            digest.update(block)
    return digest.hexdigest()


def write_reference(args, libs, folder):
    command = [args.gatesyn, "ref", "--top", args.unit]
    for lib in libs:
        command += ["--lib", str(lib)]
    command += ["-D", "JR_MACROS=1"]
    for param in args.param:
        command += ["-G", param]
    command += ["-f", str(args.file_list), "-o", str(folder / "ref.v"),
                "--findings", str(folder / "ref.findings")]
    with open(folder / "ref.log", "w") as log:
        done = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT)
    if done.returncode != 0:
        raise Failure(f"the reference was not written (exit {done.returncode}, see in/ref.log)")
    for name in ("ref.v", "ref.v.boxes", "ref.findings"):
        if not (folder / name).is_file():
            raise Failure(f"the reference run left no {name}")
    kinds = {}
    for line in (folder / "ref.findings").read_text().splitlines():
        kind = line.split(" ", 1)[0]
        if kind == "stop":
            raise Failure(f"the reference run stopped: {line}")
        kinds[kind] = kinds.get(kind, 0) + 1
    return {kind: kinds[kind] for kind in FREE_VALUE_KINDS if kind in kinds}


def write_job(args, libs, path, golden_x):
    quoted = ", ".join(f"'{lib}'" for lib in libs)
    lines = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/net.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{args.unit}'",
        f"verilog_design2_top: '{args.unit}'",
        f"liberty_files: [{quoted}]",
        "mode: replace",
        f"golden_x: {golden_x}",
        "coarse_cells: true",
        f"clock: ['{args.clock}']",
        "hints: ['in/stages']",
        "report_json: report.json",
        "log_file: log.txt",
        f"budget_wall_s: {args.wall}",
        f"budget_rss_gb: {args.mem}",
        f"threads: {args.threads}",
    ]
    path.write_text("\n".join(lines) + "\n")


def take_lock(args):
    handle = open(args.lock, "a+")
    start = time.monotonic()
    told = False
    while True:
        try:
            fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
            break
        except BlockingIOError:
            if time.monotonic() - start > args.lock_wait:
                handle.close()
                raise Failure(f"the lock {args.lock} stayed taken for {args.lock_wait} s")
            if not told:
                handle.seek(0)
                holder = handle.read().strip() or "another proof"
                print(f"pnr-eq-{args.unit}: waiting for {args.lock} ({holder})", flush=True)
                told = True
            time.sleep(POLL_S)
    handle.seek(0)
    handle.truncate()
    handle.write(f"pnr-eq-{args.unit} pid {os.getpid()}\n")
    handle.flush()
    return handle, time.monotonic() - start


def group_rss_kb(group):
    total = 0
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            stat = Path(f"/proc/{entry}/stat").read_text()
            fields = stat[stat.rindex(")") + 2:].split()
            if int(fields[2]) != group:
                continue
            for line in Path(f"/proc/{entry}/status").read_text().splitlines():
                if line.startswith("VmRSS:"):
                    total += int(line.split()[1])
        except (OSError, ValueError, IndexError):
            continue
    return total


def run_checker(args, folder):
    # The checker keeps its own budgets; the watchdog only stops a run that overshoots them.
    wall_limit = args.wall + KILL_GRACE_S
    memory_limit_kb = (args.mem + MEMORY_GRACE_GB) * 1024 * 1024
    with open(folder / "checker.out", "w") as out:
        process = subprocess.Popen([args.eqcheck, "--config", "job.yaml"], cwd=folder,
                                   stdout=out, stderr=subprocess.STDOUT, start_new_session=True)
    start = time.monotonic()
    peak_kb = 0
    stopped = None
    try:
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                process.returncode = os.waitstatus_to_exitcode(status)
                peak_kb = max(peak_kb, usage.ru_maxrss)
                break
            peak_kb = max(peak_kb, group_rss_kb(process.pid))
            if time.monotonic() - start > wall_limit:
                stopped = f"stopped after {wall_limit} s of wall-clock time"
            elif peak_kb > memory_limit_kb:
                stopped = f"stopped at {peak_kb // 1024} MB of memory"
            if stopped:
                stop_group(process)
                break
            time.sleep(POLL_S)
    except BaseException:
        stop_group(process)
        raise
    return process.returncode, time.monotonic() - start, peak_kb // 1024, stopped


def stop_group(process):
    for sig, wait in ((signal.SIGTERM, 10), (signal.SIGKILL, 30)):
        try:
            os.killpg(process.pid, sig)
        except ProcessLookupError:
            pass
        try:
            process.wait(timeout=wait)
            return
        except subprocess.TimeoutExpired:
            continue


def last_verdict(folder):
    path = folder / "checker.out"
    verdict = None
    if path.is_file():
        for line in path.read_text(errors="replace").splitlines():
            match = VERDICT.search(line)
            if match:
                verdict = match.group(1).strip()
    return verdict


def read_report(folder):
    path = folder / "report.json"
    if not path.is_file():
        return None
    try:
        return json.loads(path.read_text())
    except (OSError, ValueError):
        return None


def prove(args, facts):
    # A budget of 0 would mean none to the checker
    if args.wall < 1 or args.mem <= 0 or args.threads < 1:
        raise Failure("the wall-clock and memory budgets and the threads must be positive")
    netlist = args.netlist
    stages = args.stages
    if not netlist.is_file():
        raise Failure(f"no routed netlist at {netlist}")
    if not stages.is_dir() or not (stages / "ladder.txt").is_file():
        raise Failure(f"no synthesis stages at {stages}")
    libs = libraries()

    # Inputs one folder below the run folder, as plain files
    inputs = args.out / "in"
    inputs.mkdir(parents=True)
    shutil.copyfile(netlist, inputs / "net.v")
    shutil.copytree(stages, inputs / "stages", symlinks=False)
    facts["netlist"] = f"{netlist} sha256 {sha256(inputs / 'net.v')}"
    cells = count_cells(inputs / "net.v")
    facts["cells"] = str(cells)

    # Where the RTL leaves a value open, synthesis may have picked any, so such an x
    # of the reference may take whatever value the netlist needs
    free_values = write_reference(args, libs, inputs)
    golden_x = "dont_care" if free_values else "free"
    facts["golden_x"] = golden_x
    if free_values:
        facts["golden_x"] += " for " + ", ".join(f"{kind} ({count})" for kind, count in free_values.items())
    write_job(args, libs, args.out / "job.yaml", golden_x)

    lock = None
    if cells >= args.large_cells:
        lock, waited = take_lock(args)
        facts["lock_wait_s"] = f"{waited:.0f}"
    try:
        code, wall, peak_mb, stopped = run_checker(args, args.out)
    finally:
        if lock:
            lock.close()

    verdict = last_verdict(args.out)
    report = read_report(args.out)
    if report and isinstance(report.get("resources"), dict):
        own = report["resources"].get("peak_rss_mb")
        if isinstance(own, (int, float)):
            peak_mb = max(peak_mb, int(own))
    facts["wall_s"] = f"{wall:.1f}"
    facts["peak_rss_mb"] = str(peak_mb)
    if verdict:
        facts["verdict"] = verdict

    if stopped:
        raise Failure(f"the checker was {stopped}")
    if code != 0:
        meaning = EXIT_MEANING.get(code, "unknown exit status")
        why = report.get("why") if report else None
        detail = why if isinstance(why, str) and why else verdict or "no verdict line"
        raise Failure(f"the checker exited {code}, {meaning}: {detail}")
    if not report or report.get("exit_code") != 0 or report.get("verdict") != "EQUIVALENT":
        raise Failure("the checker exited 0 but report.json does not show EQUIVALENT")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--netlist", type=Path, required=True)
    parser.add_argument("--stages", type=Path, required=True)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--file-list", type=Path, default=Path("rtl/jr_venc.f"))
    parser.add_argument("--param", action="append", default=[])
    parser.add_argument("--clock", default="i_clk")
    parser.add_argument("--wall", type=int, default=3600)
    parser.add_argument("--mem", type=float, default=12)
    parser.add_argument("--threads", type=int, default=4)
    parser.add_argument("--lock", default="/tmp/jr_venc_pnr_eq.lock")
    parser.add_argument("--lock-wait", type=int, default=14400)
    parser.add_argument("--large-cells", type=int, default=50000)
    parser.add_argument("--eqcheck", default="eqcheck")
    parser.add_argument("--gatesyn", default="gatesyn")
    args = parser.parse_args()

    # Run in the real folder, since the checker refuses paths through links
    args.file_list = args.file_list.resolve()
    args.netlist = args.netlist.resolve()
    args.stages = args.stages.resolve()
    args.out = args.out.resolve()
    if args.out.exists():
        shutil.rmtree(args.out)
    args.out.mkdir(parents=True)
    result = args.out / "result.txt"
    result.write_text("result FAIL the proof did not finish\n")

    # A stop from make has to reach the checker, which runs in a session of its own
    for number in (signal.SIGTERM, signal.SIGHUP):
        signal.signal(number, on_signal)

    facts = {"unit": args.unit}
    outcome = "result PASS"
    try:
        prove(args, facts)
    except Failure as failure:
        outcome = f"result FAIL {failure}"
    except (KeyboardInterrupt, Stopped):
        outcome = "result FAIL the proof was interrupted"
    except Exception as error:
        outcome = f"result FAIL the proof script crashed: {type(error).__name__}: {error}"

    lines = [outcome] + [f"{key} {value}" for key, value in facts.items()]
    result.write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    sys.exit(0 if outcome == "result PASS" else 1)


if __name__ == "__main__":
    main()
