#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# run_mutants.py : apply mutant table rows to copies and run their tests
# ----------------------------------------------------------------------------
"""Each row of the mutant table is applied to its own copy of the tree under
build/mutants/<id>/, and the row's test is run there through make. A failing
test kills the mutant, the testbench's cycle watchdog included. A copy that
does not build, or a run that passes the wall-clock limit, is reported as such
and is not a kill."""

import argparse
import os
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test"]
COPY_IGNORE = shutil.ignore_patterns(".git", "build")


def unescape(text):
    return text.replace("\\t", "\t").replace("\\\\", "\\")


def read_table(path):
    if not os.path.exists(path):
        sys.exit(f"run_mutants: no table {path}")
    rows = []
    with open(path) as table:
        for text in table:
            if text.startswith("#") or not text.strip():
                continue
            fields = text.rstrip("\n").split("\t")
            if fields[0] == "id":
                continue
            if len(fields) != len(COLUMNS):
                sys.exit(f"run_mutants: bad row in {path}: {text.rstrip()}")
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def apply_row(row, copy):
    path = os.path.join(copy, row["file"])
    with open(path) as source:
        lines = source.read().split("\n")
    old = unescape(row["old"])
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index] != old:
        # Edits above the line move it; it is found again only where its
        # text stands exactly once in the file
        places = [number for number, text in enumerate(lines) if text == old]
        if len(places) != 1:
            return False
        index = places[0]
    lines[index] = unescape(row["new"])
    with open(path, "w") as source:
        source.write("\n".join(lines))
    return True


def classify(results):
    """Verdict from the per-simulator result lines of one test."""
    if not results:
        return "error", "no result"
    fails = [text for text in results.values() if not text.startswith("PASS")]
    kills = [text for text in fails
             if not text.startswith("FAIL does not build")
             and not text.startswith("FAIL timeout")
             and not text.startswith("FAIL pre-step")]
    if kills:
        return "killed", kills[0]
    if any(text.startswith("FAIL timeout") for text in fails):
        return "timed out", "wall-clock limit, not a kill"
    if fails and all(text.startswith("FAIL does not build") for text in fails):
        return "does not build", fails[0]
    if fails:
        return "error", fails[0]
    return "survived", "every run passed"


def run_row(row, work, sims, timeout):
    copy = os.path.join(work, row["id"])
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT, copy, ignore=COPY_IGNORE)
    if not apply_row(row, copy):
        return row, "stale", f"{row['file']} no longer holds the old text of line {row['line']} once"

    build = os.path.join(copy, "build")
    command = ["make", "--no-print-directory", "-C", copy, "test", f"TESTS={row['test']}",
               f"BUILD={build}", f"TEST_TIMEOUT={timeout}"]
    if sims:
        command.append(f"ONLY_SIMS={sims}")
    try:
        with open(os.path.join(copy, "mutant.log"), "w") as log:
            subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, timeout=timeout + 120)
    except subprocess.TimeoutExpired:
        return row, "timed out", "wall-clock limit, not a kill"

    results = {}
    test_dir = os.path.join(build, "tests", row["test"])
    if os.path.isdir(test_dir):
        for sim in sorted(os.listdir(test_dir)):
            result = os.path.join(test_dir, sim, "result")
            if os.path.isfile(result):
                with open(result) as text:
                    results[sim] = text.read().strip()
    verdict, reason = classify(results)
    return row, verdict, reason


def read_waivers(path):
    waived = {}
    if not os.path.exists(path):
        return waived
    with open(path) as table:
        for text in table:
            if text.startswith("#") or not text.strip():
                continue
            fields = text.rstrip("\n").split("\t")
            if len(fields) != 2 or not fields[1].strip():
                sys.exit(f"run_mutants: a waiver needs an id and a reason: {text.rstrip()}")
            waived[fields[0]] = fields[1]
    if len(waived) > 2:
        sys.exit("run_mutants: at most two mutants may be waived")
    return waived


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--table", default=os.path.join(ROOT, "dv", "mutants.tsv"))
    parser.add_argument("--work", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--sims", default="sim", help="simulators to run, as in ONLY_SIMS")
    parser.add_argument("--timeout", type=int, default=900, help="seconds for one run")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--waivers", default=os.path.join(ROOT, "dv", "mutants_waived.tsv"),
                        help="id and reason of each survivor that is waived")
    args = parser.parse_args()
    waived = read_waivers(args.waivers)

    args.work = os.path.abspath(args.work)
    rows = [row for row in read_table(args.table) if row["unit"] in args.units]
    if not rows:
        sys.exit(f"run_mutants: the table has no row of {' '.join(args.units)}")
    os.makedirs(args.work, exist_ok=True)

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = list(pool.map(lambda row: run_row(row, args.work, args.sims, args.timeout),
                                 rows))

    # Report
    counts = {}
    report = os.path.join(args.work, "report.tsv")
    with open(report, "w") as out:
        out.write("id\tunit\ttest\tverdict\treason\n")
        for row, verdict, reason in outcomes:
            counts[verdict] = counts.get(verdict, 0) + 1
            out.write(f"{row['id']}\t{row['unit']}\t{row['test']}\t{verdict}\t{reason}\n")
            print(f"{row['id']:6} {row['unit']:10} {verdict:15} {reason}")
    order = ["killed", "survived", "does not build", "timed out", "stale", "error"]
    print(", ".join(f"{counts.get(verdict, 0)} {verdict}" for verdict in order))
    print(f"report in {report}")

    # A survivor or a time-out fails unless it is waived; a row that does not
    # build leaves the table
    open_rows = [row["id"] for row, verdict, _ in outcomes
                 if verdict in ("survived", "timed out", "stale", "error")
                 and row["id"] not in waived]
    for row, verdict, _ in outcomes:
        if verdict == "survived" and row["id"] in waived:
            print(f"{row['id']} waived: {waived[row['id']]}")
    killed = counts.get("killed", 0) + sum(
        1 for row, verdict, _ in outcomes if verdict == "survived" and row["id"] in waived)
    print(f"{killed} passed, {len(open_rows)} failed")
    return 1 if open_rows else 0


if __name__ == "__main__":
    sys.exit(main())
