#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# pnr_units.py : lay out groups of units, several at once
# ----------------------------------------------------------------------------
"""Runs `make pnr UNIT=u PARAMS=...` for every unit of the groups given, up to
--jobs runs at once, each with its make output in its own log. Prints each
unit's summary line as it ends, then every line in the order of the groups,
and exits with 1 when any run fails or leaves no summary line. A group is
its result folder, its design file list and its units, each written as in
the Makefile: UNIT or UNIT@NAME=VALUE,NAME=VALUE."""

import argparse
import os
import re
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

# Memory that one layout run may take at its peak, in GiB. The largest unit
# runs (the FFT engines, the chirp buffer and the cell buffer) are the
# reason; the figure bounds how many runs --jobs auto starts on a machine.
GIB_PER_RUN = 5


class Run:
    """One unit layout of one group."""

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

    def start(self):
        os.makedirs(self.out, exist_ok=True)
        summary = os.path.join(self.out, "summary.txt")
        if os.path.exists(summary):
            os.remove(summary)
        command = ["make", "--no-print-directory", "pnr", "UNIT=" + self.unit,
                   "PARAMS=" + " ".join(self.params), "PNR_ROOT=" + self.root,
                   "PNR_DESIGN_F=" + self.design_f]
        self.log = open(os.path.join(self.out, "make.log"), "w")
        self.process = subprocess.Popen(command, cwd=ROOT, stdout=self.log,
                                        stderr=subprocess.STDOUT, start_new_session=True)

    def finish(self):
        self.log.close()
        summary = os.path.join(self.out, "summary.txt")
        line = ""
        if os.path.exists(summary):
            with open(summary) as handle:
                line = handle.read().strip()
        if not line:
            line = "%s FAILED before its summary line (exit %d), log in %s" % (
                self.tag, self.process.returncode, os.path.join(self.out, "make.log"))
        self.line = line

    def passed(self):
        return self.process.returncode == 0 and self.line.endswith(" PASS")


def auto_jobs(cores):
    """Runs that the machine's cores and available memory both allow."""
    by_cores = max(1, (os.cpu_count() or 1) // max(1, cores))
    available = None
    with open("/proc/meminfo") as handle:
        for text in handle:
            match = re.match(r"MemAvailable:\s+(\d+) kB", text)
            if match:
                available = int(match.group(1)) / (1024 * 1024)
    if available is None:
        sys.exit("pnr: /proc/meminfo gives no MemAvailable, give --jobs")
    return max(1, min(by_cores, int(available // GIB_PER_RUN)))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", default="auto",
                        help="runs at once, or auto for what cores and memory allow")
    parser.add_argument("--cores", type=int, default=2, help="cores of one run")
    parser.add_argument("--first", default="",
                        help="units to start before the others, largest first")
    parser.add_argument("--group", nargs=4, action="append", required=True,
                        metavar=("NAME", "ROOT", "DESIGN_F", "ENTRIES"))
    args = parser.parse_args()

    jobs = auto_jobs(args.cores) if args.jobs == "auto" else int(args.jobs)
    if jobs < 1:
        sys.exit("pnr: --jobs must be at least 1")

    runs = []
    for name, root, design_f, entries in args.group:
        group_runs = [Run(name, root, design_f, entry) for entry in entries.split()]
        if not group_runs:
            sys.exit("pnr: group %s has no unit" % name)
        runs += group_runs
    tags = [(run.root, run.tag) for run in runs]
    if len(set(tags)) != len(tags):
        sys.exit("pnr: a unit is named twice in one group")

    first = args.first.split()
    order = sorted(runs, key=lambda run: first.index(run.unit) if run.unit in first
                   else len(first))

    def stop(signum, _frame):
        for run in runs:
            if run.process is not None and run.process.poll() is None:
                os.killpg(run.process.pid, signal.SIGTERM)
        sys.exit(128 + signum)

    signal.signal(signal.SIGTERM, stop)
    signal.signal(signal.SIGINT, stop)

    print("pnr: %d unit layouts, %d at once, %d cores each" % (len(runs), jobs, args.cores),
          flush=True)
    start = time.time()
    waiting = list(order)
    running = []
    done = 0
    while waiting or running:
        while waiting and len(running) < jobs:
            run = waiting.pop(0)
            run.start()
            running.append(run)
            print("pnr: %s %s started" % (run.group, run.tag), flush=True)
        time.sleep(5)
        for run in [run for run in running if run.process.poll() is not None]:
            running.remove(run)
            run.finish()
            done += 1
            print("pnr: [%d/%d, %d min] %s %s" % (done, len(runs), (time.time() - start) // 60,
                                                   run.group, run.line), flush=True)

    print("layout summary:")
    failed = 0
    for name, *_ in args.group:
        print("%s:" % name)
        for run in runs:
            if run.group == name:
                print("  " + run.line)
                failed += not run.passed()
    print("%d of %d unit layouts passed in %d min" % (len(runs) - failed, len(runs),
                                                      (time.time() - start) // 60))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
