#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# pnr_units.py : lay out groups of units, several at once
# ----------------------------------------------------------------------------
"""Runs the unit layouts of the groups given and exits with 1 when any of
them misses or ends without its summary line."""

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

# Memory that one layout run may take at its peak, in GiB; it bounds how many
# runs --jobs auto starts. The largest process of each run is printed with
# its line, and a run whose largest process comes near the figure is named.
GIB_PER_RUN = 5

# Seconds that a stopped run is given to end before it is killed
STOP_SECONDS = 10


class Run:
    """One unit layout of one group, written as UNIT or UNIT@NAME=VALUE,..."""

    def __init__(self, group, root, design_f, entry):
        self.group = group
        self.root = root
        self.design_f = design_f
        self.entry = entry
        self.unit, _, params = entry.partition("@")
        self.params = [p for p in params.split(",") if p]
        # The folder name of the Makefile's PNR_OUT
        tag = self.unit + "".join("_" + p.replace("=", "") for p in self.params)
        self.tag = tag.replace("::", "_")
        self.out = os.path.join(root, self.tag)
        self.process = None
        self.log = None
        self.line = None
        self.peak_kib = 0

    def command(self, make, cores):
        return make.split() + [
            "--no-print-directory", "pnr", "UNIT=" + self.unit,
            "PARAMS=" + " ".join(self.params), "PNR_ROOT=" + self.root,
            "PNR_DESIGN_F=" + self.design_f, "NUM_CORES=%d" % cores,
            "SYNTH_THREADS=%d" % cores]

    def start(self, make, cores):
        os.makedirs(self.out, exist_ok=True)
        summary = os.path.join(self.out, "summary.txt")
        if os.path.exists(summary):
            os.remove(summary)
        command = self.command(make, cores)
        self.log = open(os.path.join(self.out, "make.log"), "w")
        self.process = subprocess.Popen(command, cwd=ROOT, stdout=self.log,
                                        stderr=subprocess.STDOUT, start_new_session=True)

    def ended(self):
        """Reaps the run if it has ended, with the peak memory of its processes."""
        pid, status, usage = os.wait4(self.process.pid, os.WNOHANG)
        if pid == 0:
            return False
        self.process.returncode = os.waitstatus_to_exitcode(status)
        self.peak_kib = usage.ru_maxrss
        return True

    def finish(self):
        self.log.close()
        # What the run's make left behind in its group
        self.signal(signal.SIGKILL)
        summary = os.path.join(self.out, "summary.txt")
        line = ""
        if os.path.exists(summary):
            with open(summary) as handle:
                line = handle.read().strip()
        if not line:
            line = "%s FAILED before its summary line (exit %d), log in %s" % (
                self.tag, self.process.returncode, os.path.join(self.out, "make.log"))
        elif self.process.returncode != 0:
            line += " (make exit %d, log in %s)" % (self.process.returncode,
                                                    os.path.join(self.out, "make.log"))
        self.line = line

    def passed(self):
        return self.process.returncode == 0 and self.line.endswith(" PASS")

    def signal(self, number):
        if self.process is not None:
            try:
                os.killpg(self.process.pid, number)
            except ProcessLookupError:
                pass


def dry_run():
    """make -n runs this script all the same, since its line names the make."""
    flags = os.environ.get("MAKEFLAGS", "").split()
    return bool(flags) and not flags[0].startswith("-") and "n" in flags[0]


def auto_jobs(cores):
    """Runs that the machine's cores and available memory both allow."""
    cpus = len(os.sched_getaffinity(0))
    by_cores = max(1, cpus // max(1, cores))
    available = None
    with open("/proc/meminfo") as handle:
        for text in handle:
            match = re.match(r"MemAvailable:\s+(\d+) kB", text)
            if match:
                available = int(match.group(1)) / (1024 * 1024)
    if available is None:
        sys.exit("pnr: /proc/meminfo gives no MemAvailable, give PNR_JOBS")
    if available < GIB_PER_RUN:
        print("pnr: only %.1f GiB available, below the %d GiB of one run" % (
            available, GIB_PER_RUN), flush=True)
    by_memory = max(1, int(available // GIB_PER_RUN))
    if by_memory < by_cores:
        print("pnr: %.1f GiB available at %d GiB a run: %d runs at once, not the %d that "
              "the cores allow" % (available, GIB_PER_RUN, by_memory, by_cores), flush=True)
    return min(by_cores, by_memory)


def stop_all(runs):
    """Ends every run still going: first asked, then killed."""
    for signum in (signal.SIGTERM, signal.SIGINT, signal.SIGHUP):
        signal.signal(signum, signal.SIG_IGN)
    stopped = [run for run in runs if run.process is not None and run.process.returncode is None]
    for run in stopped:
        run.signal(signal.SIGTERM)
    live = list(stopped)
    deadline = time.time() + STOP_SECONDS
    while live and time.time() < deadline:
        time.sleep(0.5)
        live = [run for run in live if not run.ended()]
    for run in stopped:
        run.signal(signal.SIGKILL)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", default="auto",
                        help="runs at once, or auto for what cores and memory allow")
    parser.add_argument("--cores", type=int, default=2, help="cores of one run")
    parser.add_argument("--make", default="make", help="the make command of the runs")
    parser.add_argument("--first", default="",
                        help="units to start before the others, largest first")
    parser.add_argument("--only", default="",
                        help="lay out only the entries of this unit")
    parser.add_argument("--group", nargs=4, action="append", required=True,
                        metavar=("NAME", "ROOT", "DESIGN_F", "ENTRIES"))
    args = parser.parse_args()

    jobs = auto_jobs(args.cores) if args.jobs == "auto" else int(args.jobs)
    if jobs < 1:
        sys.exit("pnr: PNR_JOBS must be at least 1")

    runs = []
    for name, root, design_f, entries in args.group:
        group_runs = [Run(name, root, design_f, entry) for entry in entries.split()]
        if args.only:
            group_runs = [run for run in group_runs if run.unit == args.only]
        if not group_runs:
            sys.exit("pnr: group %s has no entry of %s" % (name, args.only or "any unit"))
        runs += group_runs
    tags = [(run.root, run.tag) for run in runs]
    if len(set(tags)) != len(tags):
        sys.exit("pnr: a unit is named twice in one group")

    if dry_run():
        for run in runs:
            print(" ".join(run.command(args.make, args.cores)))
        return 0

    first = args.first.split()
    order = sorted(runs, key=lambda run: first.index(run.unit) if run.unit in first
                   else len(first))

    for signum in (signal.SIGTERM, signal.SIGINT, signal.SIGHUP):
        signal.signal(signum, lambda number, _frame: sys.exit(128 + number))

    build = os.path.dirname(os.path.abspath(runs[0].root))
    os.makedirs(build, exist_ok=True)
    print("pnr: %d unit layouts, %d at once, %d cores each, %.0f GiB free in %s" % (
        len(runs), jobs, args.cores, shutil.disk_usage(build).free / 2**30, build), flush=True)
    start = time.time()
    waiting = list(order)
    running = []
    done = 0
    try:
        while waiting or running:
            while waiting and len(running) < jobs:
                run = waiting.pop(0)
                run.start(args.make, args.cores)
                running.append(run)
                print("pnr: %s %s started" % (run.group, run.tag), flush=True)
            time.sleep(5)
            for run in [run for run in running if run.ended()]:
                running.remove(run)
                run.finish()
                done += 1
                print("pnr: [%d/%d, %d min, largest process %.1f GiB] %s %s" % (
                    done, len(runs), (time.time() - start) // 60, run.peak_kib / 2**20,
                    run.group, run.line), flush=True)
    finally:
        stop_all(runs)

    print("layout summary:")
    failed = 0
    for name, *_ in args.group:
        print("%s:" % name)
        for run in runs:
            if run.group == name:
                print("  " + run.line)
                failed += not run.passed()
    largest = max(runs, key=lambda run: run.peak_kib)
    print("largest process of any run: %.1f GiB (%s %s)" % (
        largest.peak_kib / 2**20, largest.group, largest.tag))
    for run in runs:
        if run.peak_kib / 2**20 > GIB_PER_RUN / 2:
            print("pnr: %s %s took %.1f GiB in one process, near the %d GiB allowed a run" % (
                run.group, run.tag, run.peak_kib / 2**20, GIB_PER_RUN))
    print("%d of %d unit layouts passed in %d min" % (len(runs) - failed, len(runs),
                                                      (time.time() - start) // 60))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
