#!/usr/bin/env python3
"""Runs make targets side by side on a fixed number of cores and prints one summary line."""
import argparse
import os
import re
import resource
import subprocess
import sys
import time

# Wall-clock limit of one target, after the targets it waits for are done. A testbench build
# gets twice as long, because every test of its configuration waits for it and on a shared
# machine its compile can take longer than any one test.
TIME_LIMIT = 2700
BUILD_TIME_LIMIT = 5400

STAGES = [
    ("tb-prepare-", "testbench builds"),
    ("lint-", "lint"),
    ("elab-", "elab"),
    ("formal-", "formal"),
    ("mutant", "mutants"),
    ("unit-build-", "unit tests"),
    ("test-unit-", "unit tests"),
    ("test-model", "unit tests"),
    ("test-top-", "top-level tests"),
    ("ci-coverage", "coverage"),
]


def stage_of(name):
    for prefix, stage in STAGES:
        if name.startswith(prefix):
            return stage
    return "other"


class Job:
    def __init__(self, fields, order):
        self.name = fields[0]
        self.kind = fields[1]
        self.cores = int(fields[2])
        self.after = fields[3:]
        self.order = order
        self.status = None
        self.pid = None
        self.start = None
        self.end = None
        self.cpu = 0.0
        self.timed_out = False


# Seconds assumed for a job that the times file does not list
DEFAULT_SECONDS = 120


def read_times(path):
    times = {}
    if path and os.path.exists(path):
        for line in open(path):
            fields = line.split()
            if len(fields) == 2 and not fields[0].startswith("#"):
                times[fields[0]] = float(fields[1])
    return times


def read_jobs(path, times):
    """One job a line: target, kind (test or check), cores, then the targets it waits for,
    each one that must pass or, with a leading +, one that must only have ended. A job starts
    by the length of the longest chain of jobs that it heads, longest first, timed from the
    times file, and in file order among equals."""
    jobs = {}
    for number, line in enumerate(open(path)):
        fields = line.split()
        if fields and not fields[0].startswith("#"):
            jobs[fields[0]] = Job(fields, number)
    waiting_on = {name: [] for name in jobs}
    for job in jobs.values():
        for name in job.after:
            if name.lstrip("+") not in jobs:
                sys.exit(f"{job.name} waits for {name}, which is not in {path}")
            waiting_on[name.lstrip("+")].append(job)
    chain = {}

    def chain_of(job):
        if job.name not in chain:
            chain[job.name] = times.get(job.name, DEFAULT_SECONDS) + max(
                (chain_of(later) for later in waiting_on[job.name]), default=0)
        return chain[job.name]

    for job in jobs.values():
        job.order = (-chain_of(job), job.order)
    return jobs


KNOWN_FAILURES = "dv/known_failures.txt"
CHECK_NAME = re.compile(r"[a-z0-9][a-z0-9-]*")

# Names the runner gives a failure that names no check. The list cannot excuse them, because
# they could stand for any check.
UNLISTABLE = {"timeout", "crash", "not-run", "unnamed"}


def known_failures():
    """One line a job: the target, then the names of the checks that it is known to fail."""
    known = {}
    if not os.path.exists(KNOWN_FAILURES):
        return known
    for number, line in enumerate(open(KNOWN_FAILURES), 1):
        fields = line.split("#")[0].split()
        if not fields:
            continue
        where = f"{KNOWN_FAILURES}:{number}"
        if len(fields) < 2:
            sys.exit(f"{where}: {fields[0]} names no check")
        bad = [name for name in fields[1:] if not CHECK_NAME.fullmatch(name) or name in UNLISTABLE]
        if bad:
            sys.exit(f"{where}: {', '.join(bad)} cannot be listed")
        if fields[0] in known:
            sys.exit(f"{where}: {fields[0]} is listed twice")
        known[fields[0]] = set(fields[1:])
    return known


CHECK_FAIL = re.compile(r"CHECK-FAIL ([a-z0-9][a-z0-9-]*):")
ASSERTION = re.compile(r"%Error: (\S+?):\d+: Assertion failed")
SIMULATOR_ERROR = re.compile(r"%(Error|Fatal)")
ASSERTION_COUNT = re.compile(r"FAIL (\d+) assertion errors counted by the simulator")
TESTBENCH_SUMMARY = re.compile(r"^\d+ passed, \d+ failed$")


def failed_checks(job, log):
    """The names of the checks that failed in a job's log. An assertion is named by the file
    it stands in: the testbench's files start with jr_tb_ or tb_, every other one is RTL."""
    try:
        lines = open(log, errors="replace").read().splitlines()
    except OSError:
        lines = []
    names = set()
    counted = 0
    summary = False
    for line in lines:
        named = CHECK_FAIL.search(line)
        assertion = ASSERTION.search(line)
        count = ASSERTION_COUNT.search(line)
        if named:
            names.add(named.group(1))
        elif assertion:
            source = os.path.basename(assertion.group(1))
            names.add("tb-assertion" if source.startswith(("jr_tb_", "tb_")) else "rtl-assertion")
        elif SIMULATOR_ERROR.search(line):
            names.add("simulator-fatal")
        elif count:
            counted += int(count.group(1))
        summary = summary or bool(TESTBENCH_SUMMARY.match(line.strip()))
    if counted and not names & {"tb-assertion", "rtl-assertion"}:
        names.add("unnamed")
    if job.timed_out:
        names.add("timeout")
    if lines and lines[0].startswith("not run:"):
        names.add("not-run")
    elif job.name.startswith("test-top-") and job.status != "pass" and not summary:
        names.add("crash")
    if job.status != "pass" and not names:
        names.add("unnamed")
    return names


def judge(job, log, known):
    """Passes a job, accepts it as a known failure, or fails it with the reason. A listed job
    is accepted only when it failed on exactly its listed checks."""
    listed = known.get(job.name)
    if job.status == "pass":
        if listed is None:
            return "pass", ""
        return "fail", (f"listed in {KNOWN_FAILURES} for {' '.join(sorted(listed))}, but it "
                        "passed; take its line off the list")
    names = failed_checks(job, log)
    if listed is None:
        return "fail", "failed checks: " + " ".join(sorted(names))
    reasons = []
    others = names - listed
    gone = listed - names
    if others:
        reasons.append("failed checks that are not listed: " + " ".join(sorted(others)))
    if gone:
        reasons.append("listed checks that no longer fail: " + " ".join(sorted(gone)) +
                       f"; take them off its line in {KNOWN_FAILURES}")
    if reasons:
        return "fail", "; ".join(reasons)
    return "known", "failed checks, all listed: " + " ".join(sorted(names))


def tail(path, count):
    try:
        lines = open(path, errors="replace").read().splitlines()
    except OSError:
        return []
    return lines[-count:]


def run(jobs, cores, results, began):
    waiting = sorted(jobs.values(), key=lambda job: job.order)
    running = {}
    free = cores
    while waiting or running:
        # Start the first ready jobs in file order while their cores are free. A job wider
        # than the machine runs alone.
        for job in list(waiting):
            blocked = [name for name in job.after if jobs[name.lstrip("+")].status is None]
            if blocked:
                continue
            failed = [name for name in job.after
                      if not name.startswith("+") and jobs[name].status != "pass"]
            if failed:
                waiting.remove(job)
                job.status = "fail"
                job.start = job.end = time.time()
                with open(os.path.join(results, job.name + ".log"), "w") as log:
                    log.write(f"not run: {', '.join(failed)} failed\n")
                finish(job, results, began)
                continue
            need = min(job.cores, cores)
            if need > free:
                if not running:
                    need = free
                else:
                    break
            waiting.remove(job)
            log = open(os.path.join(results, job.name + ".log"), "w")
            env = dict(os.environ, JOBS=str(need))
            job.start = time.time()
            process = subprocess.Popen(
                ["timeout", "-k", "30",
                 str(BUILD_TIME_LIMIT if job.name.startswith("tb-prepare-") else TIME_LIMIT),
                 "make", "--no-print-directory", job.name,
                 f"JOBS={need}"], stdout=log, stderr=subprocess.STDOUT, env=env)
            log.close()
            job.pid = process.pid
            job.cores = need
            running[process.pid] = (job, process)
            free -= need
        if not running:
            continue
        pid, status, usage = os.wait4(-1, 0)
        if pid not in running:
            continue
        job, process = running.pop(pid)
        process.returncode = os.waitstatus_to_exitcode(status)
        free += job.cores
        job.end = time.time()
        job.cpu = usage.ru_utime + usage.ru_stime
        job.status = "pass" if process.returncode == 0 else "fail"
        job.timed_out = process.returncode in (124, 137)
        finish(job, results, began)


def finish(job, results, began):
    with open(os.path.join(results, job.name + ".status"), "w") as handle:
        handle.write(job.status + "\n")
    print(f"{job.name}: {job.status} ({job.end - job.start:.0f} s, at {job.end - began:.0f} s)",
          flush=True)


def report(jobs, results, began, cpu):
    known = known_failures()
    passed = failed = listed = 0
    checks_failed = []
    for job in sorted(jobs.values(), key=lambda job: job.order):
        log = os.path.join(results, job.name + ".log")
        verdict, reason = judge(job, log, known)
        if verdict == "pass":
            if job.kind == "test":
                passed += 1
        elif verdict == "known":
            if job.kind == "test":
                listed += 1
            print(f"known failure: {job.name} ({reason})")
        else:
            if job.kind == "test":
                failed += 1
            else:
                checks_failed.append(job.name)
            print(f"FAILED: {job.name} ({reason})")
            for line in tail(log, 30):
                print("    " + line)
    for name in sorted(set(known) - set(jobs)):
        print(f"note: {name} is listed in {KNOWN_FAILURES} but is not a job of this run")

    print()
    print(f"{'stage':<18}{'jobs':>6}{'first start':>13}{'last end':>10}{'job time':>10}{'CPU':>9}")
    stages = {}
    for job in jobs.values():
        stages.setdefault(stage_of(job.name), []).append(job)
    for _, stage in STAGES + [("", "other")]:
        members = stages.pop(stage, [])
        if not members:
            continue
        first = min(job.start for job in members) - began
        last = max(job.end for job in members) - began
        busy = sum(job.end - job.start for job in members)
        used = sum(job.cpu for job in members)
        print(f"{stage:<18}{len(members):>6}{first / 60:>11.1f} m{last / 60:>8.1f} m"
              f"{busy / 60:>8.1f} m{used / 60:>7.1f} m")
    print("slowest targets:")
    for job in sorted(jobs.values(), key=lambda job: job.start - job.end)[:15]:
        print(f"  {job.name:<40}{job.end - job.start:>7.0f} s{job.cpu:>8.0f} CPU s")
    print(f"wall {(time.time() - began) / 60:.1f} minutes, CPU {cpu / 60:.1f} minutes")
    for name in checks_failed:
        print(f"check failed: {name}")
    print(f"{passed} passed, {failed} failed, {listed} known failures")
    return failed == 0 and not checks_failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cores", type=int, default=os.cpu_count())
    parser.add_argument("--results", default="build/results")
    parser.add_argument("--times", help="seconds of each job in an earlier run")
    parser.add_argument("--record", help="file to write this run's seconds to")
    parser.add_argument("jobs")
    args = parser.parse_args()
    jobs = read_jobs(args.jobs, read_times(args.times))
    os.makedirs(args.results, exist_ok=True)
    for name in os.listdir(args.results):
        if name.endswith(".status"):
            os.remove(os.path.join(args.results, name))
    began = time.time()
    run(jobs, max(1, args.cores), args.results, began)
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    ok = report(jobs, args.results, began, usage.ru_utime + usage.ru_stime)
    if args.record:
        with open(args.record, "w") as handle:
            handle.write("# Seconds of each job in a run of make ci on 8 cores, which orders the next runs\n")
            for job in sorted(jobs.values(), key=lambda job: job.start - job.end):
                handle.write(f"{job.name} {job.end - job.start:.0f}\n")
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
