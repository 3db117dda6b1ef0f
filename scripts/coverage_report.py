#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# coverage_report.py : merge Verilator coverage and judge the RTL
# ----------------------------------------------------------------------------
"""Merges the coverage.dat of every Verilator run with verilator_coverage,
then counts line and branch coverage of the design files and the hits of the
test plan's cover points. Exits with 1 when a figure is under its target, a
cover point is missed, or an input is missing or cannot be read."""

import argparse
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

# Arms of a decision. Every other line point is a plain block.
BLOCK = "block"
POINT_TYPES = ("line", "branch", "user")

# ============================================================================
# Cover points of the test plan
# ============================================================================

# Each bullet of the plans' cover point lists, by its opening words, with the
# cover statements that together make it, and the testbench top whose hits
# count when it is not the range processor's. A point marked never must stay
# at zero hits.
FRAME_SCOPE = "hrs_frame_tb_top"

COVER_POINTS = [
    ("a beat held by", ["beat_held_c"], "never"),
    ("frame and chirp pulse in one cycle", ["pulses_together_c"], "hit"),
    ("every profile used", [
        "profile_0_c", "profile_1_c", "profile_2_c", "profile_3_c",
        "size_256_c", "size_512_c", "size_1024_c", "size_2048_c"], "hit"),
    ("S = 1, S = N and S < N", ["samples_one_c", "samples_full_c", "samples_short_c"], "hit"),
    ("each flag of a chirp header set", [
        "flag_short_c", "flag_long_c", "flag_misaligned_c", "flag_late_c",
        "flag_timeout_c", "flag_ref_clip_c", "flag_clip_c", "flags_two_c"], "hit"),
    ("each error code in the log", [
        "log_short_c", "log_long_c", "log_misaligned_c", "log_late_c", "log_stray_c",
        "log_clip_c", "log_dropped_c", "log_no_desc_c", "log_over_count_c",
        "log_timeout_c", "log_bresp_c", "log_fit_reject_c", "log_stale_c",
        "log_input_wait_c", "log_cpl_ovf_c", "log_full_c"], "hit"),
    ("descriptor queue full", ["desc_full_c", "desc_drained_c", "desc_refused_c"], "hit"),
    ("completion queue full", ["cpl_full_c", "cpl_lost_c"], "hit"),
    ("a frame pulse refused a descriptor", ["frame_full_read_c"], "hit"),
    ("a W beat taken ahead of its address", ["c_w_ahead"], "hit"),
    ("eight bursts outstanding", ["outstanding_full_c"], "hit"),
    ("a burst ending exactly at a 4 KB boundary", ["c_end_at_4k"], "hit"),
    ("a response other than OKAY", ["error_on_header_c", "error_on_bins_c"], "hit"),
    ("awready and wready low together", ["c_hold"], "hit"),
    ("reset while a burst is open", [
        "c_reset_in_burst", "c_reset_bvalid_waiting", "c_reset_in_access"], "hit"),
    ("an access in the first cycle after reset", ["c_access_after_reset"], "hit"),
    ("WIN_DATA write refused", ["window_refused_c"], "hit"),
    ("a shadow write in the cycle of a frame pulse", ["shadow_at_pulse_c"], "hit"),
    ("``irq`` rising", ["irq_rise_c", "event_beside_clear_c"], "hit"),
    # Frame processor
    ("job queue full and a refused job push", [
        "job_queue_full_c", "job_push_refused_c"], "hit", FRAME_SCOPE),
    ("job completion queue full", ["cpl_queue_full_c", "cpl_lost_c"], "hit", FRAME_SCOPE),
    ("a full frame error log", ["log_full_c"], "hit", FRAME_SCOPE),
    ("a flush of queued jobs", ["flush_c"], "hit", FRAME_SCOPE),
    ("a Doppler WIN_DATA write refused", ["window_refused_c"], "hit", FRAME_SCOPE),
    ("the frame ``irq`` rising", ["irq_rise_c", "irq_clear_c"], "hit", FRAME_SCOPE),
    ("a frame write beat taken ahead", ["c_w_before_aw_taken"], "hit", FRAME_SCOPE),
    ("64 read bursts and eight write bursts", ["c_reads_full", "c_writes_full"], "hit",
     FRAME_SCOPE),
    ("a read burst and a write burst ending", ["c_read_at_4k", "c_write_at_4k"], "hit",
     FRAME_SCOPE),
    ("reset of the frame processor with reads", [
        "c_reset_reads_open", "c_reset_writes_open"], "hit", FRAME_SCOPE),
    ("a frame APB access in the first cycle", ["c_access_after_reset"], "hit", FRAME_SCOPE),
    ("the Doppler path held", ["both_busy_c", "held_beat_c"], "hit", FRAME_SCOPE),
    ("a TDM row of one slot", ["tdm_one_slot_c"], "hit", FRAME_SCOPE),
    ("a TDM row of twelve slots", ["tdm_twelve_slots_c"], "hit", FRAME_SCOPE),
    ("a TDM slot padded", ["tdm_padded_c"], "hit", FRAME_SCOPE),
    ("a DDMA run equal to", ["ddma_tie_c"], "hit", FRAME_SCOPE),
    ("a DDMA row of one cell", ["ddma_one_cell_c"], "hit", FRAME_SCOPE),
    ("a DDMA run wrapping", ["band_wrap_c"], "hit", FRAME_SCOPE),
    ("a row of another mode", ["mode_change_c"], "hit", FRAME_SCOPE),
]


class ReportError(Exception):
    pass


# ============================================================================
# Inputs
# ============================================================================

def parse_args():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--runs", nargs="+", required=True,
                        help="run folders, each holding coverage.dat and result")
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--testplan", nargs="+", required=True,
                        help="test plans whose Cover Points sections are judged")
    parser.add_argument("--rtl", default="rtl/*.sv")
    parser.add_argument("--cover-scope", default="hrs_tb_top",
                        help="top module whose cover hits count, unless a point names its own")
    parser.add_argument("--target", type=float, required=True, help="percent")
    parser.add_argument("--merge-tool", default="verilator_coverage")
    parser.add_argument("--known-failing",
                        help="list of known failing tests, whose runs may leave no coverage file")
    return parser.parse_args()


def line_set(spec):
    lines = set()
    for part in spec.split(","):
        if not part:
            continue
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_points(path):
    points = []
    with open(path, encoding="utf-8") as data:
        for number, text in enumerate(data, 1):
            if text.startswith("#") or not text.strip():
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)\n?", text)
            if not match:
                raise ReportError(f"{path}:{number}: unreadable line")
            fields = {}
            for item in match.group(1).split("\x01"):
                if item:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
            if fields.get("t") not in POINT_TYPES or "f" not in fields or "l" not in fields:
                raise ReportError(f"{path}:{number}: point of unknown type {fields.get('t')}")
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def read_exclusions(path):
    rules = []
    with open(path, encoding="utf-8") as table:
        for number, text in enumerate(table, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 2)
            if len(parts) < 3:
                raise ReportError(f"{path}:{number}: needs file, selector and reason")
            name, selector, reason = parts
            if selector == "*":
                match = None
            elif re.fullmatch(r"\d+(-\d+)?", selector):
                match = line_set(selector)
            elif len(selector) > 2 and selector[0] == "/" and selector[-1] == "/":
                match = re.compile(selector[1:-1])
            else:
                raise ReportError(f"{path}:{number}: selector {selector} is not *, a range "
                                  "or /pattern/")
            rules.append({"file": name, "selector": selector, "match": match,
                          "reason": reason, "used": 0, "where": f"{path}:{number}"})
    return rules


def read_plan_points(path):
    with open(path, encoding="utf-8") as plan:
        text = plan.read()
    section = re.search(r"^\d+ Cover Points\n=+\n(.*?)(?=^\d+ \S.*\n=+\n|\Z)", text,
                        re.M | re.S)
    if not section:
        raise ReportError(f"{path}: no Cover Points section")
    bullets = []
    for item in re.split(r"^\* ", section.group(1), flags=re.M)[1:]:
        bullets.append(" ".join(item.split()))
    if not bullets:
        raise ReportError(f"{path}: the Cover Points section lists nothing")
    return bullets


def read_known_failing(path):
    if not path:
        return set()
    with open(path) as handle:
        return {line.split()[0] for line in handle if line.strip() and not line.startswith("#")}


# ============================================================================
# Merge
# ============================================================================

def merge(args):
    files, missing, results = [], [], {}
    for run in args.runs:
        result_path = os.path.join(run, "result")
        results[run] = open(result_path).read().strip() if os.path.exists(result_path) \
            else "FAIL no result"
        data = os.path.join(run, "coverage.dat")
        if os.path.exists(data) and os.path.getsize(data) > 0:
            files.append(data)
        else:
            missing.append(run)
    os.makedirs(args.out, exist_ok=True)
    merged = os.path.join(args.out, "merged.dat")
    if files:
        subprocess.run([args.merge_tool, "--write", merged] + files, check=True,
                       stdout=subprocess.DEVNULL)
        subprocess.run([args.merge_tool, "--annotate", os.path.join(args.out, "annotated"),
                        "--annotate-min", "1", merged], check=True,
                       stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    return merged, files, missing, results


# ============================================================================
# Counting
# ============================================================================

def excluded(rule, line, source):
    if rule["match"] is None:
        return True
    if isinstance(rule["match"], set):
        return line in rule["match"]
    return 0 < line <= len(source) and rule["match"].search(source[line - 1]) is not None


def count_files(points, rtl_files, rules):
    per_file = {}
    for name in rtl_files:
        with open(name, encoding="utf-8") as handle:
            source = handle.read().splitlines()
        file_rules = [rule for rule in rules if rule["file"] == name]
        whole = [rule for rule in file_rules if rule["match"] is None]
        per_file[name] = {"source": source, "rules": file_rules, "whole": whole,
                          "lines": {}, "branches": {}, "excluded": set(), "points": 0}
    for point in points:
        entry = per_file.get(point["f"])
        if entry is None or point["t"] == "user":
            continue
        entry["points"] += 1
        count = point["count"]
        for line in line_set(point.get("S", "")):
            entry["lines"][line] = max(entry["lines"].get(line, 0), count)
        if point.get("o", BLOCK) != BLOCK:
            key = (int(point["l"]), point.get("n", ""), point["o"])
            entry["branches"][key] = max(entry["branches"].get(key, 0), count)
    for name, entry in per_file.items():
        for rule in entry["rules"]:
            if rule["match"] is None:
                rule["used"] += 1
                continue
            for line in list(entry["lines"]):
                if excluded(rule, line, entry["source"]):
                    entry["excluded"].add(line)
                    rule["used"] += 1
            for key in list(entry["branches"]):
                if excluded(rule, key[0], entry["source"]):
                    entry["excluded"].add(key[0])
                    rule["used"] += 1
        lines = {line: hits for line, hits in entry["lines"].items()
                 if line not in entry["excluded"]}
        branches = {key: hits for key, hits in entry["branches"].items()
                    if key[0] not in entry["excluded"]}
        entry["line_total"] = len(lines)
        entry["line_hit"] = sum(1 for hits in lines.values() if hits)
        entry["branch_total"] = len(branches)
        entry["branch_hit"] = sum(1 for hits in branches.values() if hits)
        entry["missed_lines"] = sorted(line for line, hits in lines.items() if not hits)
        entry["missed_branches"] = sorted({key[0] for key, hits in branches.items() if not hits})
    return per_file


def count_covers(points):
    """Hits of every cover statement, by the testbench top it sits under."""
    hits = {}
    for point in points:
        if point["t"] != "user":
            continue
        scope = point.get("h", "").split(".")[0]
        key = (scope, point["o"])
        hits[key] = hits.get(key, 0) + point["count"]
    return hits


def point_scope(entry, default):
    return entry[3] if len(entry) > 3 else default


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def ranges(lines):
    spans, start, previous = [], None, None
    for line in lines:
        if start is None:
            start = previous = line
        elif line == previous + 1:
            previous = line
        else:
            spans.append(f"{start}-{previous}" if previous > start else str(start))
            start = previous = line
    if start is not None:
        spans.append(f"{start}-{previous}" if previous > start else str(start))
    return ",".join(spans)


# ============================================================================
# Report
# ============================================================================

def report(args):
    errors = []
    rules = read_exclusions(args.exclusions)
    bullets = [bullet for plan in args.testplan for bullet in read_plan_points(plan)]
    merged, files, missing, results = merge(args)
    known = read_known_failing(args.known_failing)

    # A known failing run that stopped early leaves no file, and is listed
    # in the report rather than failing it, because its failure is already
    # on record. Any other run without a file fails the report.
    unmerged = []
    for run in missing:
        test = os.path.basename(os.path.dirname(os.path.normpath(run)))
        if test in known and results[run] != "PASS":
            unmerged.append(run)
        else:
            errors.append(f"no coverage file in {run} ({results[run]})")
    points = read_points(merged) if files else []

    rtl_files = sorted(os.path.relpath(name, ROOT) for name in glob.glob(os.path.join(ROOT,
                                                                                     args.rtl)))
    if not rtl_files:
        raise ReportError(f"no design files match {args.rtl}")
    for rule in rules:
        if rule["file"] not in rtl_files:
            errors.append(f"{rule['where']}: {rule['file']} is not a design file")
    per_file = count_files(points, rtl_files, rules)
    cover_hits = count_covers(points)

    out = []
    out.append("Line and branch coverage of the design")
    out.append(f"runs merged: {len(files)} of {len(args.runs)}")
    failed_runs = [run for run in args.runs if results[run] != "PASS"]
    for run in failed_runs:
        out.append(f"  run not passing, merged if it left a file: {run}: {results[run]}")
    for run in unmerged:
        out.append(f"  known failing run left no coverage file, not merged: {run}")
    out.append("")

    # Files
    header = f"{'file':34} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6}"
    out.append(header)
    out.append("-" * len(header))
    counted = []
    for name in rtl_files:
        entry = per_file[name]
        if entry["whole"]:
            out.append(f"{name:34} {'excluded: ' + entry['whole'][0]['reason']}")
            continue
        if entry["points"] == 0:
            errors.append(f"{name}: no coverage point in any run (not elaborated by a test)")
            out.append(f"{name:34} no coverage points")
            continue
        counted.append(name)
        out.append(f"{name:34} {entry['line_hit']:>7}/{entry['line_total']:<7} "
                   f"{percent(entry['line_hit'], entry['line_total']):6.1f} "
                   f"{entry['branch_hit']:>7}/{entry['branch_total']:<7} "
                   f"{percent(entry['branch_hit'], entry['branch_total']):6.1f}")
    line_hit = sum(per_file[name]["line_hit"] for name in counted)
    line_total = sum(per_file[name]["line_total"] for name in counted)
    branch_hit = sum(per_file[name]["branch_hit"] for name in counted)
    branch_total = sum(per_file[name]["branch_total"] for name in counted)
    line_figure = percent(line_hit, line_total)
    branch_figure = percent(branch_hit, branch_total)
    out.append("-" * len(header))
    out.append(f"{'total':34} {line_hit:>7}/{line_total:<7} {line_figure:6.1f} "
               f"{branch_hit:>7}/{branch_total:<7} {branch_figure:6.1f}")
    out.append("")
    for label, figure in (("lines", line_figure), ("branches", branch_figure)):
        verdict = "met" if figure >= args.target else "NOT MET"
        out.append(f"{label:9} {figure:5.1f} % against the {args.target:.0f} % target: {verdict}")
        if figure < args.target:
            errors.append(f"{label} {figure:.1f} % under the {args.target:.0f} % target")
    out.append("")

    # Least covered
    def combined(name):
        entry = per_file[name]
        return percent(entry["line_hit"] + entry["branch_hit"],
                       entry["line_total"] + entry["branch_total"])

    out.append("Ten least-covered files, lines and branches together")
    for name in sorted(counted, key=combined)[:10]:
        entry = per_file[name]
        out.append(f"  {name:34} {combined(name):6.1f} %  lines missed: "
                   f"{ranges(entry['missed_lines']) or 'none'}, branch arms missed at: "
                   f"{ranges(entry['missed_branches']) or 'none'}")
    out.append("")

    # Exclusions
    out.append("Exclusions")
    for rule in rules:
        out.append(f"  {rule['file']} {rule['selector']} ({rule['used']} points): {rule['reason']}")
        if rule["used"] == 0 and rule["file"] in rtl_files:
            errors.append(f"{rule['where']}: exclusion matches no coverage point")
    out.append("")

    # Cover points
    out.append(f"Cover points of the test plans, hits under {args.cover_scope} unless named")
    known = {cover for entry in COVER_POINTS for cover in entry[1]}
    present = {point["o"] for point in points if point["t"] == "user"}
    for cover in sorted(known - present):
        errors.append(f"cover statement {cover} is in no coverage file")
    used = set()
    for bullet in bullets:
        matches = [entry for entry in COVER_POINTS if bullet.startswith(entry[0])]
        if len(matches) != 1:
            errors.append(f"test plan cover point without one mapping: {bullet}")
            out.append(f"  UNMAPPED  {bullet}")
            continue
        opening, covers, expect = matches[0][:3]
        scope = point_scope(matches[0], args.cover_scope)
        used.add(opening)
        counts = {cover: cover_hits.get((scope, cover), 0) for cover in covers}
        if expect == "never":
            good = all(count == 0 for count in counts.values())
            status = "never hit, as required" if good else "HIT, must never happen"
        else:
            good = all(count > 0 for count in counts.values())
            status = "hit" if good else "NOT HIT"
        if not good:
            errors.append(f"cover point {status}: {bullet}")
        out.append(f"  {status:22} {bullet}")
        for cover, count in counts.items():
            out.append(f"      {cover:24} {count}")
    for entry in COVER_POINTS:
        opening = entry[0]
        if opening not in used:
            errors.append(f"mapped cover point not in the test plan: {opening}")
    out.append("")

    out.append("Result")
    if errors:
        out.extend(f"  FAIL {error}" for error in errors)
    else:
        out.append("  PASS")
    text = "\n".join(out) + "\n"
    with open(os.path.join(args.out, "report.txt"), "w") as handle:
        handle.write(text)
    sys.stdout.write(text)
    return 1 if errors else 0


def main():
    args = parse_args()
    os.chdir(ROOT)
    try:
        return report(args)
    except (ReportError, OSError, subprocess.CalledProcessError, ValueError) as error:
        print(f"coverage_report: FAIL {error}", file=sys.stderr)
        return 1


if __name__ == "__main__":
    sys.exit(main())
