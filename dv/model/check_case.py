#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# check_case.py : compares a testbench run against the model
# ----------------------------------------------------------------------------

import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from hrsmodel import regs as R                                  # noqa: E402

MAX_REPORT = 12


class Checker:
    def __init__(self, case_dir, run_dir):
        self.case_dir = case_dir
        self.run_dir = run_dir
        self.failures = []
        self.notes = []
        self.figures = []

    # ========================================================================
    # Reporting
    # ========================================================================

    def fail(self, area, text):
        self.failures.append((area, text))

    def note(self, text):
        self.notes.append(text)

    def figure(self, name, value, target, ok):
        self.figures.append((name, value, target))
        if not ok:
            self.fail("figure", f"{name} = {value} misses its target {target}")

    # ========================================================================
    # Input
    # ========================================================================

    def load(self):
        exp = os.path.join(self.case_dir, "expected")
        with open(os.path.join(exp, "case.json")) as f:
            self.meta = json.load(f)
        with open(os.path.join(exp, "chirps.json")) as f:
            self.chirps = json.load(f)
        with open(os.path.join(exp, "apb.json")) as f:
            self.apb_exp = json.load(f)
        with open(os.path.join(exp, "records.json")) as f:
            self.records = json.load(f)
        with open(os.path.join(exp, "completions.json")) as f:
            self.completions = json.load(f)
        image = np.load(os.path.join(exp, "image.npz"))
        self.exp_addr = image["addr"].astype(np.int64)
        self.exp_data = image["data"]
        self.exp_owner = image["owner"]
        self.exp_header = image["header"]
        self.apb_cmds = self._read_lines(os.path.join(self.case_dir, "apb.txt"))
        self.writes = self._mem_writes()
        self.apb_log = self._apb_log()
        self.abandoned = self._abandoned()
        try:
            self.stats = self._stats()
        except OSError as error:
            self.fail("input", str(error))
            self.stats = {}
        self.frame_done = self._frame_done()

    @staticmethod
    def _read_lines(path):
        with open(path) as f:
            return [line.split() for line in f if line.strip() and not line.startswith("#")]

    def _mem_writes(self):
        rows = []
        for n, parts in enumerate(self._read_lines(os.path.join(self.run_dir, "mem_writes.txt"))):
            if len(parts) != 5:
                raise ValueError(f"mem_writes.txt line {n + 1}: {' '.join(parts)}")
            rows.append((int(parts[0]), int(parts[1], 16), int(parts[2], 16),
                         bytes.fromhex(parts[3].rjust(64, "0"))[::-1], int(parts[4], 16)))
        return rows

    def _apb_log(self):
        rows = []
        for n, parts in enumerate(self._read_lines(os.path.join(self.run_dir, "apb_log.txt"))):
            if len(parts) != 5 or parts[1] not in ("R", "W"):
                raise ValueError(f"apb_log.txt line {n + 1}: {' '.join(parts)}")
            rows.append(dict(cycle=int(parts[0]), kind=parts[1], addr=int(parts[2], 16),
                             data=int(parts[3], 16), err=int(parts[4], 16)))
        return rows

    def _abandoned(self):
        """Accesses that the APB model logged as cut by a reset: (cycle, kind, addr)."""
        rows = []
        with open(os.path.join(self.run_dir, "apb_log.txt")) as f:
            for line in f:
                parts = line.split()
                if len(parts) == 5 and parts[0] == "#" and parts[4] == "abandoned":
                    rows.append((int(parts[1]), parts[2], int(parts[3], 16)))
        return rows

    def _stats(self):
        stats = {}
        for parts in self._read_lines(os.path.join(self.run_dir, "stats.txt")):
            if len(parts) != 2:
                raise ValueError(f"stats.txt line: {' '.join(parts)}")
            stats[parts[0]] = int(parts[1])
        return stats

    def _frame_done(self):
        numbers = []
        for n, parts in enumerate(self._read_lines(os.path.join(self.run_dir, "frame_done.txt"))):
            if len(parts) != 2:
                raise ValueError(f"frame_done.txt line {n + 1}: {' '.join(parts)}")
            numbers.append((int(parts[0]), int(parts[1])))
        return numbers

    # ========================================================================
    # Frame completions
    # ========================================================================

    def check_frame_done(self):
        """Frame numbers of the completion strobe against the model's completions.

        The strobe must give the model's completions in order, each after as
        many resets as in the model. A completion
        the model marks unsure (a reset near it) may be present or absent,
        so the run must equal the model's list with some unsure ones left
        out.
        """
        got = self.frame_done
        want = self.completions

        # reach[i][j]: the first i model completions can give the first j strobes
        reach = [[False] * (len(got) + 1) for _ in range(len(want) + 1)]
        reach[0][0] = True
        for i, entry in enumerate(want):
            for j in range(len(got) + 1):
                if not reach[i][j]:
                    continue
                if not entry["sure"]:
                    reach[i + 1][j] = True
                if j < len(got) and got[j] == (entry["frame"], entry["generation"]):
                    reach[i + 1][j + 1] = True
        if not reach[len(want)][len(got)]:
            model = [(e["frame"], e["generation"], "sure" if e["sure"] else "unsure")
                     for e in want]
            self.fail("frame_done", f"strobes give (frame, resets) {got[:MAX_REPORT]}, the "
                                    f"model completes {model[:MAX_REPORT]}")
        self.note(f"{len(got)} frame completion strobes, model {len(want)} "
                  f"({sum(1 for e in want if not e['sure'])} unsure)")

    # ========================================================================
    # Memory
    # ========================================================================

    def check_memory(self):
        expected = {}
        for k, addr in enumerate(self.exp_addr):
            if addr in expected:
                self.fail("case", f"expected image overlaps itself at {addr:08x}")
            expected[int(addr)] = k
        errs = self.meta["mem"]["errs"]
        seen = {}
        bad = 0
        for cycle, addr, strobe, data, bresp in self.writes:
            if strobe != 0xFFFFFFFF:
                self.fail("memory", f"cycle {cycle}: write at {addr:08x} with wstrb {strobe:08x}")
            k = expected.get(addr)
            if k is None:
                bad += 1
                if bad <= MAX_REPORT:
                    self.fail("memory", f"cycle {cycle}: write at {addr:08x} outside every "
                                        f"expected region")
                continue
            if k in seen:
                self.fail("memory", f"cycle {cycle}: second write at {addr:08x} "
                                    f"(first at cycle {seen[k][0]})")
            seen[k] = (cycle, data, bresp)
            in_err = any(lo <= addr <= hi and resp for lo, hi, resp in errs)
            if in_err != (bresp != 0):
                self.note(f"cycle {cycle}: write at {addr:08x} got bresp {bresp}, "
                          f"ERR ranges say {'error' if in_err else 'OKAY'}")
        if bad > MAX_REPORT:
            self.fail("memory", f"{bad} writes outside expected regions in all")
        for cycle, length in self.meta["resets"]:
            near = [w[0] for w in self.writes if cycle - 64 <= w[0] < cycle]
            self.note(f"reset at {cycle}: {len(near)} W beats in the 64 cycles before it")
        self.seen = seen

        # per chirp
        self.absent = []
        self.missing = []
        mismatches = 0
        last_generation = max([c["generation"] for c in self.chirps] or [0])
        for chirp in self.chirps:
            if "header" not in chirp:
                continue
            index = chirp["index"]
            beats = np.flatnonzero(self.exp_owner == index)
            got = [k for k in beats if k in seen]
            name = f"frame {chirp['frame']} chirp {chirp['chirp']} (gen {chirp['generation']})"
            partial_ok = (chirp["generation"] < last_generation or chirp["cut_by_reset"])
            if len(got) == 0 and chirp["may_drop"]:
                self.absent.append(chirp)
                continue
            if len(got) == 0 and not partial_ok:
                self.missing.append(chirp)
            if len(got) < len(beats) and not partial_ok:
                self.fail("memory", f"{name}: {len(beats) - len(got)} of {len(beats)} beats "
                                    f"missing")
            for k in got:
                want = bytes(self.exp_data[k])
                have = seen[k][1]
                if want != have:
                    mismatches += 1
                    if mismatches <= MAX_REPORT:
                        self.fail("memory", self._describe_mismatch(chirp, k, want, have))
            header_cycles = [seen[k][0] for k in got if self.exp_header[k]]
            bin_cycles = [seen[k][0] for k in got if not self.exp_header[k]]
            if header_cycles and bin_cycles and min(header_cycles) < max(bin_cycles):
                self.fail("memory", f"{name}: header written before the last bin beat")
        if mismatches > MAX_REPORT:
            self.fail("memory", f"{mismatches} beats differ in all")

    def _describe_mismatch(self, chirp, k, want, have):
        addr = int(self.exp_addr[k])
        name = f"frame {chirp['frame']} chirp {chirp['chirp']}"
        if self.exp_header[k]:
            first = 0 if addr == int(self.exp_addr[self.exp_owner == chirp["index"]][0]) else 8
            w = np.frombuffer(want, "<u4")
            h = np.frombuffer(have, "<u4")
            diff = [f"word {first + i}: expected {w[i]:08x} got {h[i]:08x}"
                    for i in range(8) if w[i] != h[i]]
            return f"{name} header at {addr:08x}: " + ", ".join(diff)
        w = np.frombuffer(want, "<i4").reshape(4, 2)
        h = np.frombuffer(have, "<i4").reshape(4, 2)
        return (f"{name} bins at {addr:08x}: expected {w.tolist()} got {h.tolist()}")

    # ========================================================================
    # APB
    # ========================================================================

    def check_apb(self):
        log = self.apb_log
        pos = 0
        self.scanned = []
        self.rows = {}
        cut = [(index, parts) for index, parts in enumerate(self.apb_cmds)
               if self.apb_exp[index].get("cut")]
        if len(cut) != len(self.abandoned):
            self.fail("apb", f"{len(cut)} accesses are to be cut by a reset, the run cut "
                             f"{len(self.abandoned)}")
        for (index, parts), (cycle, kind, addr) in zip(cut, self.abandoned):
            want = "W" if parts[0] in ("W", "WE", "WEP") else "R"
            if (want, int(parts[1], 16)) != (kind, addr):
                self.fail("apb", f"line {index} ({' '.join(parts)}) is to be cut by a reset, "
                                 f"the run cut {kind} {addr:03x} at cycle {cycle}")
        edges = sorted([p[0] for p in self.meta["pulses"]] + [r[0] for r in self.meta["resets"]])
        for index, parts in enumerate(self.apb_cmds):
            op = parts[0]
            exp = self.apb_exp[index]
            if op in ("WAITC", "IRQ", "END") or exp.get("cut"):
                continue
            addr = int(parts[1], 16)
            kind = "W" if op in ("W", "WE", "WEP") else "R"
            if op == "POLL":
                mask, value = int(parts[2], 16), int(parts[3], 16)
                while True:
                    if pos >= len(log):
                        self.fail("apb", f"line {index}: POLL {addr:03x} never satisfied")
                        return
                    row = log[pos]
                    pos += 1
                    if row["kind"] != "R" or row["addr"] != addr:
                        self.fail("apb", f"line {index}: POLL meets {row}")
                        return
                    if row["data"] & mask == value:
                        break
                continue
            if pos >= len(log):
                self.fail("apb", f"apb_log.txt ends before line {index} ({' '.join(parts)})")
                return
            row = log[pos]
            pos += 1
            if row["kind"] != kind or row["addr"] != addr:
                self.fail("apb", f"line {index} ({' '.join(parts)}) meets log entry {row}")
                return
            self.rows[index] = row
            self._timeline(index, exp, row, edges)
            want_err = op in ("WE", "WEP", "RE")
            if bool(row["err"]) != want_err:
                self.fail("apb", f"line {index} ({' '.join(parts)} {exp['label']}): pslverr "
                                 f"{row['err']}")
            if op == "R":
                expected, mask = int(parts[2], 16), int(parts[3], 16)
                if row["data"] & mask != expected & mask:
                    self.fail("apb", f"line {index} R {addr:03x}: expected {expected:08x} mask "
                                     f"{mask:08x}, read {row['data']:08x}")
            if exp.get("scan"):
                self.scanned.append((index, addr, row["data"]))
            elif op in ("D", "R") and "value" in exp:
                self._compare_read(index, exp, row)

    def _timeline(self, index, exp, row, edges):
        if exp.get("loose"):
            return
        if exp.get("exact") is not None:
            if row["cycle"] != exp["exact"]:
                self.fail("timeline", f"line {index} ({exp['label']}) completed in cycle "
                                      f"{row['cycle']}, the case needs cycle {exp['exact']}")
            return
        model = exp.get("model_time")
        if model is None:
            return
        lo, hi = sorted((model, row["cycle"]))
        crossed = [e for e in edges if lo - 2 <= e <= hi + 2]
        if crossed and abs(row["cycle"] - model) > 2:
            self.fail("timeline", f"line {index} ({exp['op']} {exp['addr']:03x} {exp['label']}) "
                                  f"ran at cycle {row['cycle']}, the model placed it at {model}, "
                                  f"and pulse or reset {crossed[0]} lies between")

    def _compare_read(self, index, exp, row):
        value, mask = exp["value"], exp["mask"]
        value, mask = self._adjust(exp, value, mask)
        extra = exp.get("extra") or {}
        if "range" in extra:
            lo, hi = extra["range"]
            if not lo <= row["data"] <= hi:
                self.fail("apb", f"line {index} {exp['label']}: {row['data']} outside "
                                 f"[{lo}, {hi}]")
        if "cpl" in extra and exp["addr"] == R.CPL_ERRORS:
            lo, hi = extra["cpl"]["errors"]
            got = row["data"] >> 16
            if not lo <= got <= hi:
                self.fail("apb", f"line {index} CPL_ERRORS errors {got} outside [{lo}, {hi}]")
        if (row["data"] ^ value) & mask:
            self.fail("apb", f"line {index} D {exp['addr']:03x} ({exp['label']}): expected "
                             f"{value:08x} mask {mask:08x}, read {row['data']:08x}")

    def _adjust(self, exp, value, mask):
        """Account for chirps that the case allows to be dropped and were."""
        if not self.absent:
            return value, mask
        time = exp.get("model_time") or 0
        gone = [c for c in self.absent if c["close"] <= time]
        if not gone:
            return value, mask
        addr = exp["addr"]
        name = R.COUNTER_AT.get(addr)
        if name == "CNT_WRITTEN":
            return value - len(gone), mask
        if name == "CNT_DROPPED":
            return value + len(gone), mask
        if addr == R.CPL_COUNTS:
            frame = (exp.get("extra") or {}).get("cpl", {}).get("frame")
            lost = sum(1 for c in gone if c["frame"] == frame)
            return value - lost + (lost << 16), mask
        if addr == R.IRQ_STATUS:
            return value | R.IRQ["DROPPED"] | R.IRQ["ERROR"], mask & ~R.IRQ["LOG_OVF"]
        if addr == R.ERR_STATUS:
            held = (value & 0x1F) + len(gone)
            return min(held, 16) | (int(held > 16) << 8), mask
        if addr in (R.ERR_HEAD, R.ERR_DETAIL):
            if value == 0:
                first = min(gone, key=lambda c: c["open"])
                head = (R.ERR_CODES["DROPPED"] | ((first["frame"] & 0xFFF) << 4)
                        | ((first["chirp"] & 0xFFF) << 16))
                if addr == R.ERR_HEAD:
                    return head, mask

                # detail 0 for a drop at open, 1 for an overrun
                return 0, mask & ~1
            return value, 0
        return value, mask

    def check_log_scan(self):
        """Records read by scan reads against the model's record order.

        Which records chirp timing loses when its record queue is full depends
        on how fast the records reach the log, which the datasheet leaves
        open. Only what it decides is checked: the records read are a run of
        the model's records in order (records lost in between), and the log
        starts with the records of the first four closes up to its depth,
        because the queue and the log start empty.
        """
        if not getattr(self, "scanned", None):
            return
        pairs = []
        for k in range(0, len(self.scanned) - 1, 2):
            (index, addr, head), (_, addr2, detail) = self.scanned[k], self.scanned[k + 1]
            if (addr, addr2) != (R.ERR_HEAD, R.ERR_DETAIL):
                self.fail("log", f"line {index}: scan reads are not ERR_HEAD, ERR_DETAIL pairs")
                return
            pairs.append((index, head, detail))
        if len(self.scanned) % 2:
            self.fail("log", "odd number of scan reads")

        def matches(rec, head, detail):
            return (not (rec["head"] ^ head) & rec["head_mask"]
                    and not (rec["detail"] ^ detail) & rec["detail_mask"])

        position = 0
        for index, head, detail in pairs:
            start = position
            while position < len(self.records) and not matches(self.records[position], head,
                                                                detail):
                position += 1
            if position == len(self.records):
                self.fail("log", f"line {index}: record {head:08x} {detail:08x} is not in the "
                                 f"model's order after record {start}")
                return
            position += 1

        times = []
        for rec in self.records:
            if rec["time"] not in times:
                times.append(rec["time"])
        first = [rec for rec in self.records if rec["time"] in times[:4]][:R.LOG_DEPTH]
        for k, rec in enumerate(first):
            if k >= len(pairs) or not matches(rec, pairs[k][1], pairs[k][2]):
                got = f"{pairs[k][1]:08x} {pairs[k][2]:08x}" if k < len(pairs) else "nothing"
                self.fail("log", f"scan read {k}: expected the model's record {k} "
                                 f"({rec['name']} {rec['head']:08x} {rec['detail']:08x}), read "
                                 f"{got}")
                return
        self.note(f"{len(pairs)} records read by scan, of {len(self.records)} in the model")
        self._check_log_count(len(pairs))

    def _check_log_count(self, read):
        """Every record of the model is either read from the log or counted lost.

        The case must read the whole log by scan reads and then CNT_LOG_LOST
        (Harar-RSP Interface Datasheet, section 7).
        """
        counts = [self.rows[index]["data"] for index, exp in enumerate(self.apb_exp)
                  if index in self.rows and exp.get("label") == "CNT_LOG_LOST"
                  and exp["op"] == "D"]
        if not counts:
            self.fail("log", "the case reads the log by scan but never reads CNT_LOG_LOST")
            return
        lost = counts[-1]
        if read + lost != len(self.records):
            self.fail("log", f"{read} records read and CNT_LOG_LOST {lost}, but the model has "
                             f"{len(self.records)} records")
        else:
            self.note(f"{read} records read and {lost} counted lost, as the model's "
                      f"{len(self.records)}")

    # ========================================================================
    # Stats and figures
    # ========================================================================

    def check_stats(self):
        streams = self.meta["build"]["streams"]
        if not self.stats:
            return
        for key in ["cycles", "axi_protocol_errors", "irq_cycles"] + \
                [f"input_wait_{x}" for x in range(streams)] + \
                [f"beats_sent_{x}" for x in range(streams)]:
            if key not in self.stats:
                self.fail("stats", f"stats.txt has no {key}")
        if self.stats.get("axi_protocol_errors", 1):
            self.fail("stats", f"axi_protocol_errors {self.stats.get('axi_protocol_errors')}")
        for k, (cycle, length) in enumerate(self.meta["resets"]):
            got = self.stats.get(f"reset_{k}")
            slack = self.meta.get("reset_slack", {}).get(str(cycle), 0)
            if got is None:
                self.fail("stats", f"stats.txt has no reset_{k}")
            elif not cycle <= got <= cycle + slack:
                self.fail("stats", f"reset {k} started in cycle {got}, the case allows "
                                   f"{cycle} to {cycle + slack}")
        wait = sum(self.stats.get(f"input_wait_{x}", 0) for x in range(streams))
        sent = [self.stats.get(f"beats_sent_{x}", -1) for x in range(streams)]
        for x in range(streams):
            if sent[x] != self.meta["beats"][x]:
                self.fail("stats", f"stream {x} sent {sent[x]} beats of "
                                   f"{self.meta['beats'][x]}")
        unsent = sum(max(0, self.meta["beats"][x] - sent[x]) for x in range(streams))
        lost = sum(c["samples"] for c in self.absent + self.missing) \
            * self.meta["build"]["channels"]
        held = len(self.meta.get("input_waits", []))
        self.figure("input_wait_cycles", wait, str(held), wait == held)
        self.figure("dropped_samples", lost + 4 * unsent,
                    "0" if not self.meta["drop_windows"] else "any (drops allowed)",
                    lost + 4 * unsent == 0 or bool(self.meta["drop_windows"]) and unsent == 0)
        if self.meta["drop_windows"]:
            self.figure("chirps_dropped_in_stall", len(self.absent), ">=1", len(self.absent) >= 1)
        else:
            self.figure("chirps_dropped", len(self.missing), "0", not self.missing)

    def check_stall_bound(self):
        """CNT_STALL between consecutive reads of a case within its bound.

        A case that claims no chirp may be lost under the stall bound of the
        Harar-RSP Interface Datasheet, section 4.1, reads CNT_STALL once
        between each two chirp closes, and fails when the run stalled more.
        """
        bound = self.meta["info"].get("stall_bound")
        if not bound:
            return
        values = []
        for label in bound["labels"]:
            rows = [self.rows[index]["data"] for index, exp in enumerate(self.apb_exp)
                    if index in self.rows and exp.get("label") == label]
            if len(rows) != 1:
                self.fail("case", f"{len(rows)} reads labelled {label}")
                return
            values.append(rows[0])
        steps = [b - a for a, b in zip(values, values[1:])]
        if any(step > bound["limit"] or step < 0 for step in steps):
            self.fail("case", f"CNT_STALL steps {steps} leave the bound of {bound['limit']}")
        else:
            self.note(f"CNT_STALL steps between closes {steps}, bound {bound['limit']}")

    def bins_from_run(self, chirp):
        index = chirp["index"]
        beats = np.flatnonzero((self.exp_owner == index) & ~self.exp_header)
        raw = b"".join(self.seen[k][1] if k in self.seen else bytes(32) for k in beats)
        pairs = np.frombuffer(raw, "<i4").reshape(-1, 2)
        channels = self.meta["build"]["channels"]
        values = (pairs[:, 0] + 1j * pairs[:, 1]).reshape(channels, -1)[:, :chirp["kept"]]
        header = [k for k in np.flatnonzero(self.exp_owner == index) if self.exp_header[k]]
        if header[0] in self.seen:
            word1 = int(np.frombuffer(self.seen[header[0]][1], "<u4")[1])
            e_out = ((word1 >> 24) ^ 0x80) - 0x80
        else:
            e_out = chirp["e_out"]
        complete = all(k in self.seen for k in beats)
        return values * 2.0 ** e_out, complete

    def check_figures(self):
        figures = self.meta["info"].get("figures", [])
        exp = os.path.join(self.case_dir, "expected")
        written = [c for c in self.chirps if "header" in c]
        if "sqnr" in figures:
            signal = noise = 0.0
            for chirp in written:
                ref = np.load(os.path.join(exp, f"float_{chirp['index']}.npy"))
                got, complete = self.bins_from_run(chirp)
                if not complete:
                    self.fail("figure", f"SQNR needs chirp {chirp['chirp']}, not all written")
                signal += float(np.sum(np.abs(ref) ** 2))
                noise += float(np.sum(np.abs(got - ref) ** 2))
            sqnr = 10 * np.log10(signal / noise) if noise > 0 else float("inf")
            self.figure("sqnr_db_vs_float64", f"{sqnr:.2f}", ">=70", sqnr >= 70)
        if "linearization" in figures:
            self._linearization(written, exp)
        if "interference" in figures:
            self._interference(written)
        if "robustness" in figures:
            self._robustness(written)

    def _interference(self, written):
        spec = self.meta["info"]["interference"]
        by_slot = {(c["frame"], c["chirp"]): c for c in written}
        for mode, frame in spec["modes"].items():
            worst = None
            for k in range(spec["chirps"]):
                clean = by_slot.get((spec["clean_frame"], k))
                dirty = by_slot.get((frame, k))
                if clean is None or dirty is None:
                    self.fail("figure", f"interference needs chirp {k} of frames "
                                        f"{spec['clean_frame']} and {frame}")
                    continue
                clean_bins, complete_a = self.bins_from_run(clean)
                dirty_bins, complete_b = self.bins_from_run(dirty)
                if not (complete_a and complete_b):
                    self.fail("figure", f"interference chirp {k}: not all bins written")
                for c in range(clean_bins.shape[0]):
                    loss = (target_snr_db(clean_bins[c], spec["exclude_bins"])
                            - target_snr_db(dirty_bins[c], spec["exclude_bins"]))
                    worst = loss if worst is None else max(worst, loss)
            if worst is None:
                continue
            self.figure(f"interference_snr_loss_db_{mode}", f"{worst:.2f}", "<=1", worst <= 1)

    def _robustness(self, written):
        """Target SNR over the thermal floor, clean run against burst runs.

        Harar-RSP Interference Mitigation, section on measurement: per
        channel and target, the SNR over the chirps of a scene from memory;
        the figure of a mode is the largest loss over every target of every
        channel.
        """
        spec = self.meta["info"]["robustness"]
        by_slot = {(c["frame"], c["chirp"]): c for c in written}
        frames = spec["frames"]
        exclude = spec["exclude_bins"]

        def spectra(frame, chirps):
            out = []
            for k in chirps:
                chirp = by_slot.get((frame, k))
                if chirp is None:
                    self.fail("figure", f"robustness needs chirp {k} of frame {frame}")
                    return None
                bins, complete = self.bins_from_run(chirp)
                if not complete:
                    self.fail("figure", f"robustness: frame {frame} chirp {k} not all written")
                out.append(bins)
            return np.stack(out)

        def snrs(scene, frame, pick):
            data = spectra(frame, scene["chirps"])
            if data is None:
                return None
            return np.array([snr_over_floor(data[:, c], scene["targets"][c],
                                            pick(scene, c), exclude)
                             for c in range(data.shape[1])])

        every = lambda scene, c: scene["targets"][c]              # noqa: E731
        weak = lambda scene, c: [scene["weak"][c]]                # noqa: E731
        scene_a, scene_b = spec["scene_a"], spec["scene_b"]
        clean_a = snrs(scene_a, frames["clean"], every)
        clean_b = snrs(scene_b, frames["clean"], weak)
        if clean_a is None or clean_b is None:
            return
        lo, hi = spec["clean_snr_db"]
        self.figure("robustness_clean_snr_db_min", f"{clean_a.min():.2f}", f">={lo:g}",
                    clean_a.min() >= lo)
        self.figure("robustness_clean_snr_db_max", f"{clean_a.max():.2f}", f"<={hi:g}",
                    clean_a.max() <= hi)
        for mode in spec["measured"] + spec["reported"]:
            burst = snrs(scene_a, frames[mode], every)
            if burst is None:
                continue
            loss = clean_a - burst
            label = mode if mode != "off" else "mitigation_off"
            name = f"robustness_snr_loss_db_{label}"
            worst = float(loss.max())
            if mode in spec["measured"]:
                self.figure(name, f"{worst:.2f}", "<=1", worst <= 1)
            else:
                self.figures.append((name, f"{worst:.2f}", "reported_only"))
            lost = int(np.sum(~np.isfinite(burst)))
            self.figures.append((f"robustness_median_snr_loss_db_{label}",
                                 f"{float(np.median(loss)):.2f}", "reported_only"))
            self.figures.append((f"robustness_targets_below_floor_{label}",
                                 f"{lost}/{loss.size}", "reported_only"))
            c, t = np.unravel_index(int(np.argmax(loss)), loss.shape)
            self.note(f"robustness {mode}: worst target channel {c} bin "
                      f"{scene_a['targets'][c][t]}, clean {clean_a[c, t]:.2f} dB, "
                      f"bursts {burst[c, t]:.2f} dB")
        self.figures.append(("robustness_weak_beside_strong_clean_snr_db_min",
                             f"{clean_b.min():.2f}", "reported_only"))
        for mode in spec["measured"] + spec["reported"]:
            burst = snrs(scene_b, frames[mode], weak)
            if burst is None:
                continue
            loss = clean_b - burst
            label = mode if mode != "off" else "mitigation_off"
            self.figures.append((f"robustness_weak_beside_strong_snr_loss_db_{label}",
                                 f"{float(loss.max()):.2f}", "reported_only"))
            self.figures.append((f"robustness_weak_beside_strong_median_snr_loss_db_{label}",
                                 f"{float(np.median(loss)):.2f}", "reported_only"))

    def _linearization(self, written, exp):
        lin = self.meta["info"]["linearization"]
        sources = dict(run=[], float64=[], uncorrected=[])
        for chirp in written:
            ideal = np.load(os.path.join(exp, f"ideal_{chirp['index']}.npy"))
            got, complete = self.bins_from_run(chirp)
            if not complete:
                self.fail("figure", f"linearization needs chirp {chirp['chirp']}")
            sources["run"].append((got, ideal))
            sources["float64"].append((np.load(os.path.join(exp, f"float_{chirp['index']}.npy")),
                                       ideal))
            sources["uncorrected"].append(
                (np.load(os.path.join(exp, f"uncorrected_{chirp['index']}.npy")), ideal))
        stem = lin.get("stem", "lin")
        tag = "" if "stem" in lin else "_seed_coefficients_no_estimator"
        targets = (1.0, 1.0, 0.05)
        for source, pairs in sources.items():
            worst = worst_deltas(pairs)
            prefix = {"run": "", "float64": "float64_", "uncorrected": "uncorrected_"}[source]
            names = (f"{prefix}{stem}_pslr_delta_db{tag}", f"{prefix}{stem}_islr_delta_db{tag}",
                     f"{prefix}{stem}_peak_position_error_bins{tag}")
            values = (f"{worst[0]:.3f}", f"{worst[1]:.3f}", f"{worst[2]:.4f}")
            if source != "uncorrected":
                for name, value, limit, raw in zip(names, values, targets, worst):
                    self.figure(name, value, f"<={limit:g}", raw <= limit)
                continue

            # The uncorrected figures carry no target. A case that claims the
            # error is large enough to matter fails when all three meet it.
            must_miss = lin.get("uncorrected_must_miss", False)
            missed = any(raw > limit for raw, limit in zip(worst, targets))
            for name, value in zip(names, values):
                self.figures.append((name, value, "misses" if must_miss else "none"))
            if must_miss and not missed:
                self.fail("case", "the uncorrected spectrum meets every linearization target")

    # ========================================================================
    # Main
    # ========================================================================

    def run(self):
        try:
            self.load()
        except (OSError, ValueError, KeyError) as error:
            self.fail("input", str(error))
            return self.report()
        for step in (self.check_memory, self.check_apb, self.check_log_scan, self.check_stats,
                     self.check_frame_done, self.check_figures, self.check_stall_bound):
            try:
                step()
            except Exception as error:                    # noqa: BLE001
                self.fail("checker", f"{step.__name__} stopped: {error!r}")
        return self.report()

    def report(self):
        for text in self.notes[:MAX_REPORT]:
            print(f"NOTE {text}")
        for name, value, target in self.figures:
            print(f"FIGURE {name} {value} {target}")
        for area, text in self.failures:
            print(f"FAIL {area}: {text}")
        ok = not self.failures
        written = sum(1 for c in self.chirps if "header" in c) if hasattr(self, "chirps") else 0
        print(f"CHECK {'PASSED' if ok else 'FAILED'}: {os.path.basename(self.case_dir)}, "
              f"{written} chirps expected, {len(getattr(self, 'absent', []))} dropped as allowed, "
              f"{len(self.failures)} failures")
        return 0 if ok else 1


def target_snr_db(spectrum, exclude):
    """Peak bin power over the mean power of the bins more than exclude bins away."""
    power = np.abs(spectrum) ** 2
    size = len(power)
    peak = int(np.argmax(power))
    offset = (np.arange(size) - peak + size // 2) % size - size // 2
    floor = power[np.abs(offset) > exclude].mean()
    return 10 * np.log10(power[peak] / floor)


def snr_over_floor(spectra, targets, signal, exclude):
    """SNR (dB) of the signal bins over the thermal floor, over chirps.

    spectra (chirps, N) of one channel; the floor is the mean power of every
    bin more than exclude bins from every target, over every chirp; the
    signal power of a bin is its mean power over the chirps less the floor,
    and a bin not above the floor gives -inf.
    """
    power = np.abs(spectra) ** 2
    size = power.shape[1]
    bins = np.arange(size)
    far = np.ones(size, dtype=bool)
    for k in targets:
        offset = (bins - k + size // 2) % size - size // 2
        far &= np.abs(offset) > exclude
    floor = power[:, far].mean()
    out = []
    for k in signal:
        excess = power[:, k].mean() - floor
        out.append(10 * np.log10(excess / floor) if excess > 0 else -np.inf)
    return out


def worst_deltas(pairs):
    """Largest |PSLR|, |ISLR| and peak position differences to the ideal."""
    worst = [0.0, 0.0, 0.0]
    for got, ideal in pairs:
        for c in range(got.shape[0]):
            a = sidelobes(got[c])
            b = sidelobes(ideal[c])
            for k in range(3):
                worst[k] = max(worst[k], abs(a[k] - b[k]))
    return worst


def sidelobes(spectrum, half_width=2):
    """Peak sidelobe ratio (dB), ISLR (dB) and interpolated peak position (bins)."""
    power = np.abs(spectrum) ** 2
    size = len(power)
    peak = int(np.argmax(power))
    offset = (np.arange(size) - peak + size // 2) % size - size // 2
    main = np.abs(offset) <= half_width
    pslr = 10 * np.log10(power[~main].max() / power[peak])
    islr = 10 * np.log10(power[~main].sum() / power[main].sum())
    left, mid, right = (np.log(power[(peak + d) % size] + 1e-300) for d in (-1, 0, 1))
    shift = 0.5 * (left - right) / (left - 2 * mid + right)
    return pslr, islr, peak + shift


def main():
    parser = argparse.ArgumentParser(description="Check a top-level run against the model.")
    parser.add_argument("--case", required=True)
    parser.add_argument("--run", required=True)
    args = parser.parse_args()
    sys.exit(Checker(args.case, args.run).run())


if __name__ == "__main__":
    main()
