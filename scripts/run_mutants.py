#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# run_mutants.py : apply mutant table rows to copies and run their tests
# ----------------------------------------------------------------------------
"""Each row of the mutant table is applied to its own copy of the tree under
build/mutants/<id>/, and the row's test is run there through make. A failing
test kills the mutant, the testbench's cycle watchdog included. A copy that
does not build, or a run that passes the wall-clock limit, is reported as such
and is not a kill. A survivor listed in the proved table counts as proved
equivalent only when its equivalence proof passes in the same run."""

import argparse
import os
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test"]
COPY_IGNORE = shutil.ignore_patterns(".git", "build")
PROOF_DIR = os.path.join(ROOT, "dv", "formal", "mutant_equiv")
PROOF_LIMIT_SECONDS = 600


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
    trim_build(build)
    return row, verdict, reason


def trim_build(build):
    """Keep a judged row's results and the first megabyte of each log, and
    nothing else of its build: one row's runs can write gigabytes, and the
    whole table's do not fit the disk of a CI machine."""
    for folder, _, names in os.walk(build):
        for name in names:
            path = os.path.join(folder, name)
            if os.path.islink(path) or os.path.getsize(path) <= 1 << 20:
                continue
            if name.endswith(".log"):
                with open(path, "r+b") as log:
                    log.truncate(1 << 20)
            else:
                os.remove(path)


# ============================================================================
# Equivalence proofs
# ============================================================================

def absolute_lists(copy):
    """Rewrite the copy's file lists with absolute paths, so that one run reads
    the original and the mutated copy side by side."""
    rtl = os.path.join(copy, "rtl")
    for name in os.listdir(rtl):
        if not name.endswith(".f"):
            continue
        path = os.path.join(rtl, name)
        with open(path) as text:
            lines = text.read().split("\n")
        for index, line in enumerate(lines):
            if line.startswith("rtl/"):
                lines[index] = os.path.join(copy, line)
            elif line.startswith("-f rtl/"):
                lines[index] = "-f " + os.path.join(copy, line[3:])
        with open(path, "w") as text:
            text.write("\n".join(lines))


def rewrite_both(config, copy):
    """Apply the config's rewrite lines (#rewrite, file, old text, new text,
    tab separated) to one copy. They stand in for constructs the SystemVerilog
    reader lacks, and go into the design and the mutated copy alike."""
    with open(config) as text:
        rewrites = [line.rstrip("\n").split("\t")[1:] for line in text
                    if line.startswith("#rewrite\t")]
    for name, old, new in rewrites:
        path = os.path.join(copy, name)
        with open(path) as source:
            text = source.read()
        if text.count(old) != 1:
            return False
        with open(path, "w") as source:
            source.write(text.replace(old, new))
    return True


def prove_row(row, work, jobs=1):
    """Run the row's .eqy in a folder holding gold/ (the design) and gate/
    (the design with the row applied). Returns the verdict, reason and seconds."""
    config = os.path.join(PROOF_DIR, f"{row['id']}.eqy")
    if not os.path.isfile(config):
        return "proof failed", f"no proof {os.path.relpath(config, ROOT)}", 0.0
    folder = os.path.join(work, f"{row['id']}_equiv")
    shutil.rmtree(folder, ignore_errors=True)
    for side in ("gold", "gate"):
        shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(folder, side, "rtl"))
    if not apply_row(row, os.path.join(folder, "gate")):
        return "stale", f"{row['file']} no longer holds the old text of line {row['line']} once", 0.0
    for side in ("gold", "gate"):
        absolute_lists(os.path.join(folder, side))
        if not rewrite_both(config, os.path.join(folder, side)):
            return "proof failed", f"a rewrite of {os.path.basename(config)} no longer applies", 0.0
    shutil.copy(config, folder)

    start = time.monotonic()
    log_path = os.path.join(folder, "eqy.log")
    try:
        with open(log_path, "w") as log:
            result = subprocess.run(["eqy", "-f", "-j", str(jobs), "-d", "eqy", os.path.basename(config)],
                                    cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=PROOF_LIMIT_SECONDS)
        returncode = result.returncode
    except FileNotFoundError:
        return "proof failed", "eqy is not installed", 0.0
    except subprocess.TimeoutExpired:
        return "proof failed", f"proof passed the {PROOF_LIMIT_SECONDS} s limit", PROOF_LIMIT_SECONDS
    seconds = time.monotonic() - start

    with open(log_path) as log:
        text = log.read()
    # Every partition must be proved; eqy ends with DONE (PASS) only then
    proved = text.count("Proved equivalence of partition")
    if returncode == 0 and "DONE (PASS, rc=0)" in text and proved > 0:
        return "proved equivalent", f"{proved} partitions proved in {seconds:.0f} s", seconds
    last = [line for line in text.splitlines() if line.strip()][-1:] or ["no output"]
    return "proof failed", f"rc {returncode}: {last[0]}, see {log_path}", seconds


def read_reasons(path, kind):
    """Rows of id and reason, tab separated, past comments, blank lines and a
    column header. A missing table holds no row."""
    reasons = {}
    if not os.path.exists(path):
        return reasons
    with open(path) as table:
        for text in table:
            if text.startswith("#") or not text.strip():
                continue
            fields = text.rstrip("\n").split("\t")
            if fields[0] == "id":
                continue
            if len(fields) != 2 or not fields[1].strip():
                sys.exit(f"run_mutants: {kind}: {text.rstrip()}")
            reasons[fields[0]] = fields[1]
    return reasons


def read_proved(path):
    proved = read_reasons(path, "a proved row needs an id and its argument")
    for row_id in proved:
        if not os.path.isfile(os.path.join(PROOF_DIR, f"{row_id}.eqy")):
            sys.exit(f"run_mutants: {row_id} is listed as proved but has no {row_id}.eqy")
    return proved


def read_waivers(path):
    waived = read_reasons(path, "a waiver needs an id and a reason")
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
    parser.add_argument("--proved", default=os.path.join(ROOT, "dv", "mutants_proved.tsv"),
                        help="id and argument of each survivor with an equivalence proof")
    parser.add_argument("--proofs-only", action="store_true",
                        help="run the proofs of the selected proved rows, no tests")
    args = parser.parse_args()
    waived = read_waivers(args.waivers)
    proved = read_proved(args.proved)
    both = sorted(set(waived) & set(proved))
    if both:
        sys.exit(f"run_mutants: waived and proved at once: {' '.join(both)}")

    args.work = os.path.abspath(args.work)
    rows = [row for row in read_table(args.table) if row["unit"] in args.units]
    if not rows:
        sys.exit(f"run_mutants: the table has no row of {' '.join(args.units)}")
    os.makedirs(args.work, exist_ok=True)

    if args.proofs_only:
        rows = [row for row in rows if row["id"] in proved]
        if not rows:
            sys.exit("run_mutants: no proved row in the selected units")
        results = [(row, *prove_row(row, args.work, args.jobs)) for row in rows]
        for row, verdict, reason, _ in results:
            print(f"{row['id']:6} {row['unit']:12} {verdict:18} {reason}")
        failed = [row["id"] for row, verdict, _, _ in results if verdict != "proved equivalent"]
        print(f"{len(results) - len(failed)} proved, {len(failed)} failed")
        return 1 if failed else 0

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = list(pool.map(lambda row: run_row(row, args.work, args.sims, args.timeout),
                                 rows))

    # Proofs of the survivors listed as proved, one at a time, each on every job
    survivors = [row for row, verdict, _ in outcomes
                 if verdict == "survived" and row["id"] in proved]
    proofs = {row["id"]: prove_row(row, args.work, args.jobs) for row in survivors}
    outcomes = [(row, *proofs[row["id"]][:2]) if row["id"] in proofs else (row, verdict, reason)
                for row, verdict, reason in outcomes]

    # Report
    counts = {}
    report = os.path.join(args.work, "report.tsv")
    with open(report, "w") as out:
        out.write("id\tunit\ttest\tverdict\treason\n")
        for row, verdict, reason in outcomes:
            counts[verdict] = counts.get(verdict, 0) + 1
            out.write(f"{row['id']}\t{row['unit']}\t{row['test']}\t{verdict}\t{reason}\n")
            print(f"{row['id']:6} {row['unit']:10} {verdict:15} {reason}")
    order = ["killed", "survived", "proved equivalent", "proof failed", "does not build",
             "timed out", "stale", "error"]
    print(", ".join(f"{counts.get(verdict, 0)} {verdict}" for verdict in order))
    print(f"report in {report}")

    # A survivor or a time-out fails unless it is waived, and so does a proof
    # that fails or cannot run; a row that does not build leaves the table
    open_rows = [row["id"] for row, verdict, _ in outcomes
                 if verdict in ("survived", "proof failed", "timed out", "stale", "error")
                 and row["id"] not in waived]
    for row, verdict, _ in outcomes:
        if verdict == "survived" and row["id"] in waived:
            print(f"{row['id']} waived: {waived[row['id']]}")
    for row_id, (_, _, seconds) in sorted(proofs.items()):
        print(f"{row_id} proof time {seconds:.0f} s")
    killed = counts.get("killed", 0) + counts.get("proved equivalent", 0) + sum(
        1 for row, verdict, _ in outcomes if verdict == "survived" and row["id"] in waived)
    print(f"{killed} passed, {len(open_rows)} failed")
    return 1 if open_rows else 0


if __name__ == "__main__":
    sys.exit(main())
