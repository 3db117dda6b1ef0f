#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# run_formal.py : runs every proof task and lists each property
# ----------------------------------------------------------------------------

import argparse
import concurrent.futures
import os
import pathlib
import signal
import sqlite3
import subprocess
import sys

HERE = pathlib.Path(__file__).resolve().parent

# Wall-clock limit of one task, past the timeout option of every .sby, so
# that a task's own limit ends it first and this one only catches a hang
TASK_LIMIT_SECONDS = 2100


def sby(args, **kwargs):
    return subprocess.run(["sby", *args], cwd=HERE, capture_output=True, text=True, **kwargs)


def sby_task(args, limit):
    """Runs one task in a process group of its own, and ends the whole group,
    solvers too, when it passes the limit. Returns its output and its exit
    code, or None when the limit ended it."""
    process = subprocess.Popen(["sby", *args], cwd=HERE, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        output, _ = process.communicate(timeout=limit)
        return output, process.returncode
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        output, _ = process.communicate()
        return output + "\nwall-clock limit reached\n", None


def task_list(sby_file):
    result = sby(["--dumptasks", sby_file.name])
    if result.returncode != 0:
        raise RuntimeError(f"{sby_file.name}: cannot list tasks\n{result.stderr}")
    return result.stdout.split() or [None]


def task_options(sby_file, task):
    result = sby(["--dumpcfg", sby_file.name, *([task] if task else [])])
    if result.returncode != 0:
        raise RuntimeError(f"{sby_file.name} {task}: cannot read options\n{result.stderr}")
    options = {}
    engines = []
    section = None
    for line in result.stdout.splitlines():
        line = line.strip()
        if line.startswith("["):
            section = line
        elif line and section == "[options]":
            key, _, value = line.partition(" ")
            options[key] = value.strip()
        elif line and not line.startswith("#") and section == "[engines]":
            engines.append(line)
    return options, engines


def run_task(sby_file, task, build):
    name = sby_file.stem.removeprefix("hrs_") + (f"_{task}" if task else "")
    folder = build / name
    options, engines = task_options(sby_file, task)
    mode = options.get("mode", "")
    depth = options.get("depth", "20")
    engine = " ".join(engines)
    # A proof is unbounded: abc pdr, or k-induction by smtbmc, whose depth is
    # both the base case and the induction length. A bounded check or a
    # cover run states its depth.
    kind = "ASSERT"
    if mode == "prove":
        bound = "unbounded"
        if engine.startswith("smtbmc"):
            engine += f", k-induction k={depth}"
    elif mode == "bmc":
        bound = f"depth {depth}"
    elif mode == "cover":
        bound = f"cover {depth}"
        kind = "COVER"
    else:
        bound = f"mode {mode}"
    log = build / f"{name}.log"
    output, returncode = sby_task(["-f", "-d", str(folder), sby_file.name,
                                   *([task] if task else [])], TASK_LIMIT_SECONDS)
    log.write_text(output)

    rows = []
    database = folder / "status.sqlite"
    if database.exists():
        # Every assertion of the model (every cover point of a cover task),
        # with its latest status or none. A cover point passes when reached.
        query = """
            select p.hdlname, (select s.status from task_property_status s
                               where s.task_property = p.id order by s.id desc limit 1)
            from task_property p where p.kind = ?"""
        with sqlite3.connect(database) as connection:
            for hdlname, status in connection.execute(query, (kind,)):
                prop = hdlname.split(".", 1)[-1].replace("\\", "")
                rows.append((prop, status or "UNKNOWN"))
    return name, engine, bound, kind, returncode, rows, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True, type=pathlib.Path)
    parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()
    args.build.mkdir(parents=True, exist_ok=True)
    build = args.build.resolve()

    jobs = []
    for sby_file in sorted(HERE.glob("*.sby")):
        for task in task_list(sby_file):
            jobs.append((sby_file, task))
    if not jobs:
        print("no proof task found in dv/formal")
        return 1

    passed = 0
    failed = 0
    # Runs of assertions and of cover points, and how many of each passed
    runs = {"ASSERT": [0, 0], "COVER": [0, 0]}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_task, sby_file, task, build) for sby_file, task in jobs]
        for future in futures:
            name, engine, bound, kind, returncode, rows, log = future.result()
            if not rows:
                failed += 1
                print(f"FAIL  {name:24s} no property status, see {log}")
                continue
            for prop, status in sorted(rows):
                # A proof passes only as PASS, and the task itself must end cleanly
                ok = status == "PASS" and returncode == 0
                passed += ok
                failed += not ok
                runs[kind][0] += ok
                runs[kind][1] += 1
                verdict = "PASS" if ok else status if status != "PASS" else "ERROR"
                print(f"{verdict:6s}{name:24s} {prop:40s} {bound:10s} {engine}")
            if returncode != 0:
                print(f"FAIL  {name:24s} task ended with code {returncode}, see {log}")
    print(f"{runs['ASSERT'][0]} of {runs['ASSERT'][1]} property runs proved, "
          f"{runs['COVER'][0]} of {runs['COVER'][1]} cover points reached")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
