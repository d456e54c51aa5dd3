#!/usr/bin/env python3
"""Runs make targets side by side on a fixed number of cores and prints one summary line."""
import argparse
import os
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
    each one that must pass or, with a leading +, one that must only have ended. The
    testbench builds start first, then the jobs by their time in the times file, slowest
    first, and in file order among equals."""
    jobs = {}
    for number, line in enumerate(open(path)):
        fields = line.split()
        if fields and not fields[0].startswith("#"):
            jobs[fields[0]] = Job(fields, number)
    for job in jobs.values():
        for name in job.after:
            if name.lstrip("+") not in jobs:
                sys.exit(f"{job.name} waits for {name}, which is not in {path}")
        first = job.name.startswith("tb-prepare-")
        job.order = (not first, -times.get(job.name, DEFAULT_SECONDS), job.order)
    return jobs


def known_failures():
    path = "dv/known_failures.txt"
    if not os.path.exists(path):
        return set()
    return {line.strip() for line in open(path) if line.strip() and not line.startswith("#")}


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
        if job.status == "pass":
            if job.kind == "test":
                passed += 1
            continue
        if job.name in known:
            if job.kind == "test":
                listed += 1
            print(f"known failure: {job.name}")
            for line in tail(log, 5):
                print("    " + line)
        else:
            if job.kind == "test":
                failed += 1
            else:
                checks_failed.append(job.name)
            print(f"FAILED: {job.name}")
            for line in tail(log, 30):
                print("    " + line)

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
