#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# check_frame_case.py : compares a frame processor run against the model
# ----------------------------------------------------------------------------

import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from hrsmodel import frame as F                                  # noqa: E402
from hrsmodel.frame_top import Replay, parse_program             # noqa: E402

MAX_REPORT = 10


class RunError(Exception):
    pass


def snr_db(signal, noise):
    noise_power = np.sum(np.abs(noise) ** 2)
    if noise_power == 0:
        return float("inf")
    return 10 * np.log10(np.sum(np.abs(signal) ** 2) / noise_power)


# ============================================================================
# Run files
# ============================================================================

def number(text, base=16):
    text = text.strip()
    if text.lower().startswith("0x"):
        return int(text, 16)
    return int(text, base)


def lines_of(path):
    if not os.path.exists(path):
        raise RunError(f"missing file {path}")
    with open(path) as f:
        for index, line in enumerate(f, 1):
            text = line.split("#", 1)[0].strip()
            if text:
                yield index, text.split()


def read_apb_log(path):
    out = []
    for index, words in lines_of(path):
        try:
            if words[0] in ("read", "write") and len(words) == 4:
                out.append(dict(kind=words[0], addr=number(words[1]), data=number(words[2]),
                                slverr=number(words[3], 10)))
            elif words[0] == "irq" and len(words) == 2:
                out.append(dict(kind="irq", data=number(words[1], 10)))
            else:
                raise ValueError
        except ValueError:
            raise RunError(f"{path}:{index}: cannot parse '{' '.join(words)}'") from None
    return out


def read_axi_log(path, with_b):
    bursts, responses = [], []
    for index, words in lines_of(path):
        try:
            if with_b and len(words) == 3 and words[1].upper() == "B":
                responses.append((int(words[0]), number(words[2], 10)))
            elif len(words) == 3:
                bursts.append((int(words[0]), number(words[1]), number(words[2], 10)))
            else:
                raise ValueError
        except ValueError:
            raise RunError(f"{path}:{index}: cannot parse '{' '.join(words)}'") from None
    return bursts, responses


def read_events(path):
    marks, end = {}, None
    for index, words in lines_of(path):
        if words[0] == "mark" and len(words) == 3:
            marks[words[1]] = int(words[2])
        elif words[0] == "end" and len(words) == 2:
            end = int(words[1])
        else:
            raise RunError(f"{path}:{index}: cannot parse '{' '.join(words)}'")
    if end is None:
        raise RunError(f"{path}: no 'end' line")
    return marks, end


# ============================================================================
# Checker
# ============================================================================

def reset_marks(program):
    """Marks at the resets of a program: the mark of every reset_done, and the
    mark just before every reset command."""
    out = []
    for index, (_, words) in enumerate(program):
        if words[0] == "@reset_done":
            out.append(words[2])
        elif words[0] == "reset" and index and program[index - 1][1][0] == "mark":
            out.append(program[index - 1][1][1])
    return out


class Checker:
    def __init__(self, case_dir, run_dir):
        self.case_dir = case_dir
        self.run_dir = run_dir
        self.failures = []
        self.figures = []

    def fail(self, area, text):
        self.failures.append((area, text))

    def figure(self, name, value, target, ok, unit=""):
        self.figures.append((name, value, target, unit))
        if not ok:
            self.fail("figure", f"{name} = {value}{unit} misses its target {target}{unit}")

    # ========================================================================
    # Input and replay
    # ========================================================================

    def load(self):
        with open(os.path.join(self.case_dir, "expected", "case.json")) as f:
            self.meta = json.load(f)
        self.build = self.meta["build"]
        self.program = parse_program(os.path.join(self.case_dir, "program.txt"))
        self.init = F.read_hex(os.path.join(self.case_dir, "mem_init.hex"))
        run = self.run_dir
        self.apb = read_apb_log(os.path.join(run, "apb.log"))
        self.ar, _ = read_axi_log(os.path.join(run, "axi_reads.log"), False)
        self.aw, self.b = read_axi_log(os.path.join(run, "axi_writes.log"), True)
        self.marks, self.end = read_events(os.path.join(run, "events.log"))
        self.final = F.read_hex(os.path.join(run, "mem_final.hex"))

        # Write bursts and their responses pair up in order, as every ID is 0,
        # between resets. A reset abandons the bursts still waiting for one.
        self.reset_marks = reset_marks(self.program)
        self.error_bursts = []
        for first, last, aw, b in self.write_segments():
            if len(b) > len(aw):
                self.fail("axi", f"{len(b)} write responses for {len(aw)} bursts between cycles "
                          f"{first} and {last}")
            if last is None and len(b) != len(aw):
                self.fail("axi", f"{len(aw)} write bursts after the last reset but {len(b)} "
                          "responses")
            self.error_bursts += [(addr, length) for (_, addr, length), (_, resp)
                                  in zip(aw, b) if resp != 0]

        mem = F.memory_from_beats(self.init)
        self.replay = Replay(self.build, mem, [addr for addr, _ in self.error_bursts])
        self.replay.run(self.program)
        self.replay.top.settle()
        self.top = self.replay.top

    def write_segments(self):
        """Write bursts and responses between the resets of the program."""
        cuts = []
        for name in self.reset_marks:
            if name not in self.marks:
                self.fail("reset", f"mark {name} not in events.log")
            else:
                cuts.append(self.marks[name])
        bounds = [None] + sorted(cuts) + [None]
        for first, last in zip(bounds[:-1], bounds[1:]):
            def inside(cycle):
                return (first is None or cycle >= first) and (last is None or cycle < last)
            yield (first, last, [w for w in self.aw if inside(w[0])],
                   [r for r in self.b if inside(r[0])])

    # ========================================================================
    # APB
    # ========================================================================

    def check_apb(self):
        exp, got = self.replay.expect, self.apb
        if len(exp) != len(got):
            self.fail("apb", f"{len(got)} logged lines, the program gives {len(exp)}")
        shown = 0
        for e, g in zip(exp, got):
            problem = None
            if e["kind"] != g["kind"] or (e["kind"] != "irq" and e["addr"] != g["addr"]):
                problem = f"logged {g['kind']} {g.get('addr', 0):03x}"
            elif e["kind"] == "irq":
                if e["data"] != g["data"]:
                    problem = f"irq {g['data']}, expected {e['data']}"
            elif e["slverr"] != g["slverr"]:
                problem = f"slverr {g['slverr']}, expected {e['slverr']}"
            elif e["kind"] == "read" and (e["data"] ^ g["data"]) & e["mask"]:
                problem = (f"read {g['data']:08x}, expected {e['data']:08x}"
                           + (f" under mask {e['mask']:08x}" if e["mask"] != F.MASK32 else ""))
            elif e["kind"] == "write" and e["data"] != g["data"]:
                problem = f"wrote {g['data']:08x}, the program has {e['data']:08x}"
            if problem:
                if shown < MAX_REPORT:
                    where = "" if e["kind"] == "irq" else f" {e['addr']:03x}"
                    self.fail("apb", f"program line {e['line']}: {e['kind']}{where}: {problem}")
                shown += 1
            if len(exp) != len(got) and shown:
                break
        if shown > MAX_REPORT:
            self.fail("apb", f"{shown - MAX_REPORT} further APB differences")

    # ========================================================================
    # Memory
    # ========================================================================

    def error_beats(self):
        beats = set()
        for addr, length in self.error_bursts:
            for b in range(length + 1):
                beats.add((addr + b * F.BEAT) & F.MASK32)
        return beats

    def check_memory(self):
        expected = {a: np.asarray(d, dtype=np.uint8) for a, d in self.top.output.items()}
        aborted = {}
        for res in self.top.aborted:
            aborted.update(res.write_beats())
        allowed_absent = self.error_beats()
        wrong, unexpected, absent = [], [], []
        for addr, data in sorted(self.final.items()):
            want = expected.get(addr)
            if want is None:
                want = aborted.get(addr)
            if want is None:
                unexpected.append(addr)
            elif not np.array_equal(want, data):
                wrong.append(addr)
        for addr in sorted(expected):
            if addr not in self.final and addr not in allowed_absent:
                absent.append(addr)
        for addr in wrong[:MAX_REPORT]:
            self.fail("memory", f"beat {addr:08x}: {self.describe(addr)}: written "
                      f"{F.beat_hex(self.final[addr])}, expected {F.beat_hex(expected.get(addr, aborted.get(addr)))}")
        if len(wrong) > MAX_REPORT:
            self.fail("memory", f"{len(wrong) - MAX_REPORT} further beats differ")
        if unexpected:
            self.fail("memory", f"{len(unexpected)} beats written outside the jobs' rows and "
                      f"power rows, first {unexpected[0]:08x}")
        if absent:
            self.fail("memory", f"{len(absent)} expected beats never written, first "
                      f"{absent[0]:08x} ({self.describe(absent[0])})")

    def describe(self, addr):
        for res in self.top.results + self.top.aborted:
            job = res.job
            for kind, base, stride, size in (
                    ("row", job.row_base, job.row_stride, len(next(iter(res.rows.values()), []))),
                    ("power row", job.power_base, job.power_stride,
                     len(next(iter(res.power.values()), [])))):
                for r in range(job.rows):
                    start = (base + r * stride) & F.MASK32
                    if start <= addr < start + size:
                        offset = addr - start
                        part = "header" if kind == "row" and offset < 32 else "cells"
                        return f"job {job.id:04x} {kind} {r} byte {offset} ({part})"
        return "outside every job"

    # ========================================================================
    # AXI
    # ========================================================================

    def check_writes(self):
        beats = set(self.top.output)
        for res in self.top.aborted:
            beats.update(res.write_beats())
        bad = []
        for cycle, addr, length in self.aw:
            if length > 15 or addr % F.BEAT or addr // F.BOUNDARY != (addr + 32 * length) // F.BOUNDARY:
                self.fail("axi", f"write burst {addr:08x} len {length} at cycle {cycle} breaks "
                          "the burst rules")
            for b in range(length + 1):
                if (addr + b * F.BEAT) & F.MASK32 not in beats:
                    bad.append((cycle, addr, length))
                    break
        for cycle, addr, length in bad[:MAX_REPORT]:
            self.fail("axi", f"write burst {addr:08x} len {length} at cycle {cycle} leaves the "
                      "jobs' rows and power rows")
        leftover = list(self.top.bresp_oracle)
        if leftover:
            self.fail("axi", f"{len(leftover)} write error responses outside every job, first "
                      f"{leftover[0]:08x}")

    def check_reads(self):
        reads = [(cycle, addr, length + 1) for cycle, addr, length in self.ar]
        for cycle, addr, beats in reads:
            if beats > 16 or addr // F.BOUNDARY != (addr + 32 * beats - 1) // F.BOUNDARY:
                self.fail("axi", f"read burst {addr:08x} of {beats} beats at cycle {cycle} "
                          "breaks the burst rules")
        at = 0
        for kind, mark, plan in self.top.segments:
            if kind == "prefix":
                limit = self.marks.get(mark)
                if limit is None:
                    self.fail("reads", f"mark {mark} not in events.log")
                    return
                taken = 0
                while at < len(reads) and reads[at][0] < limit:
                    if taken >= len(plan) or reads[at][1:] != plan[taken]:
                        self.fail("reads", f"read {at} at cycle {reads[at][0]} "
                                  f"({reads[at][1]:08x}, {reads[at][2]} beats) is not the next "
                                  "read of the job cut by the reset")
                        return
                    at += 1
                    taken += 1
                if self.reset_event(mark) in ("r", "ar") and taken >= len(plan):
                    self.fail("reads", "the reset meant to cut the read phase came after "
                              "every read of the job")
                continue
            for step, want in enumerate(plan):
                if at >= len(reads):
                    self.fail("reads", f"{len(reads)} read bursts, the jobs read "
                              f"{at + len(plan) - step} or more; next expected "
                              f"{want[0]:08x} of {want[1]} beats")
                    return
                if reads[at][1:] != want:
                    self.fail("reads", f"read {at} at cycle {reads[at][0]}: {reads[at][1]:08x} "
                              f"of {reads[at][2]} beats, expected {want[0]:08x} of {want[1]} "
                              "beats")
                    return
                at += 1
        if at != len(reads):
            cycle, addr, beats = reads[at]
            self.fail("reads", f"{len(reads) - at} read bursts more than the jobs', first "
                      f"{addr:08x} of {beats} beats at cycle {cycle}")

    def reset_event(self, mark):
        for event, name in self.replay.resets:
            if name == mark:
                return event
        return None

    def check_resets(self):
        for event, mark in self.replay.resets:
            if event in ("w", "aw", "b"):
                limit = self.marks.get(mark)
                if limit is None:
                    continue
                before = sum(1 for c, _, _ in self.aw if c < limit)
                after = sum(1 for c, _, _ in self.aw if c >= limit)
                if before >= after:
                    self.fail("reset", f"{before} write bursts before the reset and {after} "
                              "after it: the reset did not cut the job")

    # ========================================================================
    # Figures
    # ========================================================================

    def observed_rows(self, res):
        """Cells (R, N_c, V) complex, row exponents and power words of a job, from the
        run's memory."""
        job, shape = res.job, res.shape
        mem = F.memory_from_beats(self.final)
        size = F.ROW_HEADER_BYTES + 8 * shape.virtual * shape.cells
        cells = np.zeros((job.rows, shape.cells, shape.virtual), dtype=np.complex128)
        exps = np.zeros(job.rows, dtype=np.int64)
        power = np.zeros((job.rows, shape.cells), dtype=np.int64)
        for r in range(job.rows):
            raw = mem.read((job.row_base + r * job.row_stride) & F.MASK32, size)
            words = raw.view("<u4")
            exps[r] = F.signed(int(words[3]), 8)
            pairs = raw[F.ROW_HEADER_BYTES:].view("<i4").astype(np.float64).reshape(
                shape.cells, shape.virtual, 2)
            cells[r] = pairs[..., 0] + 1j * pairs[..., 1]
            power[r] = mem.read((job.power_base + r * job.power_stride) & F.MASK32,
                                4 * shape.cells).view("<u4")
        return cells, exps, power

    def float_cells(self, res):
        window = np.array(self.meta["float_windows"][str(res.job.win_bank)])
        return F.float_rows(res.job, self.build, F.memory_from_beats(self.init), window,
                            res.used, res.bands)

    def check_overlap(self, name, jobs):
        """Counts the jobs whose first read comes before the last write response of the
        job ahead of them; only for programs with no reset."""
        results = self.top.results
        if len(results) != jobs or self.reset_marks:
            self.fail("figure", f"{name}: {len(results)} jobs done in the model, the case "
                      f"names {jobs} and no reset")
            return
        first_read, at = [], 0
        for res in results:
            first_read.append(self.ar[at][0] if res.reads and at < len(self.ar) else None)
            at += len(res.reads)
        last_response = []
        for res in results:
            beats = set(res.write_beats())
            done = [b[0] for (_, addr, _), b in zip(self.aw, self.b) if addr in beats]
            last_response.append(max(done) if done else None)
        overlapped, late = 0, []
        for index in range(1, jobs):
            start, drain = first_read[index], last_response[index - 1]
            if start is not None and drain is not None and start < drain:
                overlapped += 1
            else:
                late.append(f"job {index} first read {start}, job {index - 1} last "
                            f"response {drain}")
        self.figure(name, f"{overlapped}/{jobs - 1}", f"= {jobs - 1}/{jobs - 1}", not late,
                    "")
        for text in late:
            self.fail("figure", f"{name}: {text}")

    def check_band_model(self, name, res, power):
        """BAND of every cell of the job against the model's choice."""
        if res.job.mode != F.MODE_DDMA:
            self.fail("figure", f"{name}: job {res.job.id:04x} is not a DDMA job")
            return
        band = power & 0xF
        wrong = np.argwhere(band != res.bands)
        total = band.size
        self.figure(name, f"{total - len(wrong)}/{total} cells", f"= {total}/{total}",
                    not len(wrong), "")
        for row, cell in wrong[:MAX_REPORT]:
            self.fail("figure", f"{name}: row {row} cell {cell} band {band[row, cell]}, the "
                      f"model chose {res.bands[row, cell]}")

    def check_band_tie(self, name, res, power, rows):
        """Rows whose bands all hold equal power take BAND = E = B - T in every cell
        (datasheet section 3.6), judged from the power words alone."""
        job = res.job
        if job.mode != F.MODE_DDMA:
            self.fail("figure", f"{name}: job {job.id:04x} is not a DDMA job")
            return
        bands = 1 << job.log2b
        empty = bands - job.slots
        width = res.shape.cells
        for row in rows:
            spread = res.bin_power[row].reshape(bands, width)
            if any(len(set(int(p) for p in spread[:, d])) != 1 for d in range(width)):
                self.fail("figure", f"{name}: row {row} of job {job.id:04x} has bands of "
                          "unequal power in the model, so it shows no tie")
        band = power[rows] & 0xF
        wrong = np.argwhere(band != empty)
        total = band.size
        self.figure(name, f"{total - len(wrong)}/{total} cells",
                    f"= {total}/{total} at BAND {empty}", not len(wrong), "")
        for index, cell in wrong[:MAX_REPORT]:
            self.fail("figure", f"{name}: row {rows[index]} cell {cell} band "
                      f"{band[index, cell]}, a tie takes {empty}")

    def check_figures(self):
        for spec in self.meta["figures"]:
            kind, name = spec["kind"], spec["name"]
            if kind == "cycles":
                start = self.marks.get(spec["start"])
                stop = self.marks.get(spec["stop"], self.end)
                if start is None:
                    self.fail("figure", f"{name}: mark {spec['start']} not in events.log")
                    continue
                done = [c for c, _ in self.b if start <= c <= stop]
                if not done:
                    self.fail("figure", f"{name}: no write response between the marks")
                    continue
                value = max(done) - start
                target = spec["target"]
                self.figure(name, value, f"<= {target}" if target else "reported",
                            target is None or value <= target, " cycles")
                continue
            if kind == "overlap":
                self.check_overlap(name, spec["jobs"])
                continue
            if spec["job"] >= len(self.top.results):
                self.fail("figure", f"{name}: job {spec['job']} never completed in the model")
                continue
            res = self.top.results[spec["job"]]
            cells, exps, power = self.observed_rows(res)
            got = cells * 2.0 ** exps[:, None, None]
            if kind == "sqnr":
                ref = self.float_cells(res)
                rows = spec.get("rows", slice(None))
                value = snr_db(ref[rows], got[rows] - ref[rows])
                target = spec["target"]
                self.figure(name, round(float(value), 2),
                            "reported" if target is None else f">= {target}",
                            target is None or value >= target, " dB")
            elif kind == "tone_bin":
                values = F.power_value(power)
                bins = np.argmax(values, axis=1)
                wrong = int(np.sum(bins != spec["bin"]))
                self.figure(name, int(np.bincount(bins).argmax()), f"= {spec['bin']}",
                            wrong == 0, "")
                if wrong:
                    self.fail("figure", f"{wrong} of {len(bins)} rows peak off bin "
                              f"{spec['bin']}")
            elif kind == "cell_sqnr":
                # the words of each target cell, across slots, against the float64 model
                ref = self.float_cells(res)
                worst, phase = None, 0.0
                for row, cell in spec["cells"]:
                    value = snr_db(ref[row, cell], got[row, cell] - ref[row, cell])
                    worst = value if worst is None else min(worst, value)
                    turn = np.angle(got[row, cell] * np.conj(ref[row, cell]))
                    phase = max(phase, float(np.abs(turn).max()))
                self.figure(name, round(float(worst), 2), f">= {spec['target']}",
                            worst >= spec["target"], " dB")
                self.figure(name + "_phase", f"{np.degrees(phase):.2e}", "reported", True,
                            " deg")
            elif kind == "array_step":
                worst = 0.0
                for row, cell, step in spec["cells"]:
                    words = got[row, cell]
                    measured = np.angle(np.sum(words[1:] * np.conj(words[:-1])))
                    error = abs(np.angle(np.exp(1j * (measured - step))))
                    worst = max(worst, error)
                target = spec["target"]
                self.figure(name, f"{worst:.2e}",
                            "reported" if target is None else f"<= {target:.2e}",
                            target is None or worst <= target, " rad")
            elif kind == "band_model":
                self.check_band_model(name, res, power)
            elif kind == "band_tie":
                self.check_band_tie(name, res, power, spec["rows"])
            elif kind == "band_match":
                band = power & 0xF
                misses = [f"row {row} cell {cell} band {band[row, cell]} for {want}"
                          for row, cell, want in spec["cells"] if band[row, cell] != want]
                value = f"{len(spec['cells']) - len(misses)}/{len(spec['cells'])}"
                if misses:
                    value += f" ({', '.join(misses)})"
                self.figure(name, value, "reported", True, "")
            else:
                self.fail("figure", f"unknown figure kind {kind}")

    # ========================================================================
    # Range processor timing of a system run
    # ========================================================================

    def check_range_timing(self):
        """Range resets and strobes at the cycles the case names (case.json range_timing)."""
        specs = self.meta.get("range_timing", [])
        if not specs:
            return
        stats = {}
        for _, words in lines_of(os.path.join(self.run_dir, "stats.txt")):
            if len(words) != 2:
                raise RunError(f"stats.txt line: {' '.join(words)}")
            stats[words[0]] = int(words[1])
        strobes = []
        for index, (_, words) in enumerate(lines_of(os.path.join(self.run_dir, "frame_done.txt"))):
            if len(words) != 2 or f"strobe_{index}" not in stats:
                raise RunError(f"frame_done.txt line {index + 1} has no strobe cycle")
            strobes.append((int(words[0]), int(words[1]), stats[f"strobe_{index}"]))
        for spec in specs:
            if spec["kind"] == "reset":
                key = f"reset_{spec['reset']}"
                fall, strobe = stats.get(key), stats.get(f"{key}_strobe")
                if fall is None or strobe is None or strobe < 0:
                    self.fail("timing", f"range reset {spec['reset']} met no strobe")
                elif fall - strobe != spec["offset"]:
                    self.fail("timing", f"range reset {spec['reset']} fell {fall - strobe} cycles "
                              f"after its strobe, the case asks for {spec['offset']}")
            elif spec["kind"] == "gap":
                cycles = []
                for frame, generation in spec["strobes"]:
                    found = [c for f, g, c in strobes if (f, g) == (frame, generation)]
                    if len(found) != 1:
                        self.fail("timing", f"{len(found)} strobes of frame {frame} after "
                                  f"{generation} range resets")
                        return
                    cycles.append(found[0])
                gaps = [b - a for a, b in zip(cycles, cycles[1:])]
                if any(gap != spec["gap"] for gap in gaps):
                    self.fail("timing", f"strobes of {spec['strobes']} are {gaps} cycles apart, "
                              f"the case asks for {spec['gap']}")
            elif spec["kind"] == "release":
                fall, mark = stats.get(f"reset_{spec['reset']}"), self.marks.get(spec["mark"])
                if fall is None or mark is None:
                    self.fail("timing", f"no start of range reset {spec['reset']} or no mark "
                              f"{spec['mark']}")
                elif mark != fall + spec["length"] - 1:
                    self.fail("timing", f"mark {spec['mark']} in cycle {mark}, the last cycle of "
                              f"range reset {spec['reset']} is {fall + spec['length'] - 1}")
            else:
                raise RunError(f"unknown range_timing kind {spec['kind']}")

    # ========================================================================
    # Report
    # ========================================================================

    def run(self):
        try:
            self.load()
            self.check_apb()
            self.check_memory()
            self.check_writes()
            self.check_reads()
            self.check_resets()
            self.check_figures()
            self.check_range_timing()
        except (RunError, ValueError, KeyError, OSError) as error:
            self.fail("input", str(error))
        for name, value, target, unit in self.figures:
            print(f"FIGURE {name} {value}{unit} {target}")
        for area, text in self.failures:
            print(f"FAIL {area}: {text}")
        ok = not self.failures
        name = os.path.basename(self.case_dir.rstrip("/"))
        if name == "case":
            name = os.path.basename(os.path.dirname(self.case_dir.rstrip("/")))
        print(f"CHECK {'PASSED' if ok else 'FAILED'}: {name}, {len(self.failures)} failures")
        return ok


def main():
    parser = argparse.ArgumentParser(description="compares a frame processor run with the model")
    parser.add_argument("--case", required=True)
    parser.add_argument("--run", required=True)
    args = parser.parse_args()
    sys.exit(0 if Checker(args.case, args.run).run() else 1)


if __name__ == "__main__":
    main()
