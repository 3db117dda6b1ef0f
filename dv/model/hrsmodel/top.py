# ----------------------------------------------------------------------------
# top.py : transaction-level model of the whole block
# ----------------------------------------------------------------------------

import copy
import heapq

import numpy as np

from . import regs as R
from .chain import effective_count, exp_of_peak, run_chirp
from .estimator import ACCEPTED, SEED, Estimator, Tables, Unknown
from .frontend import LANES, REF_LANE, CondConfig, capture, condition, signed18
from .mitigation import mitigate_chirp
from .output import chirp_address, chirp_image, header_words, min_bursts, peak_bits
from .reference import extract
from .pool import ENTRIES, PoolEstimate

# Event order within one cycle: reset, close, frame pulse, chirp pulse, APB,
# back end, stray.
P_RESET, P_CLOSE, P_FRAME, P_CHIRP, P_APB, P_BACKEND, P_STRAY = range(7)

# A CTRL or DESC_PUSH write decides a pulse of its own cycle, so it goes
# ahead of the pulses (Harar-RSP Interface Datasheet, sections 2.2 and 6.8).
P_APB_EARLY = P_CLOSE + 0.5

REG_OPS = ("W", "WE", "WEP", "R", "RE", "D", "POLL", "IRQ", "DRAIN")
HAZARD_MARGIN = 2
FRAMES_AWAITING = 8
DECISION_WAIT = 256
RELEASE_SLACK = 2000

# Estimator timing (Harar-RSP Polynomial Estimator, section 3): reference
# complete D follows the close by one cycle and CLOSE_TO_DONE, the chirp
# events reach the estimator one cycle after the open, and the estimator's
# record may wait a few cycles for one without other records.
CLOSE_TO_DONE = 33
DONE_AFTER_CLOSE = CLOSE_TO_DONE + 1
BUFFERS = 2
RECORD_SLIP = 8

# Sequencer cycles of one decision (same section): buffer closed from D + 6,
# released 10 cycles after it is closed, judgement 65 after it is closed
# (1 after the start without a fit), fit output 16 + K + (K+2)(K+1) after
# E starts, or 1 for SEED.
READY_AFTER_DONE = 6
RELEASE_AFTER_READY = 10
JUDGE_AFTER_READY = 65
JUDGE_WITHOUT_FIT = 1
E_CYCLES_BASE = 16

# Accesses whose outcome a pending fit decision can change
FIT_READS = {R.COUNTER_OFFSET["CNT_FIT_REJECT"], R.COUNTER_OFFSET["CNT_FIT_ACCEPT"],
             R.COUNTER_OFFSET["CNT_STALE"], R.BASIS_DATA}
FIT_WRITES = {R.CNT_CLEAR, R.CTRL, R.BASIS_DATA, R.BASIS_LOADED}
LOG_READS = {R.ERR_HEAD, R.ERR_DETAIL, R.ERR_STATUS, R.IRQ_STATUS, R.STATUS}
LOG_WRITES = {R.ERR_POP, R.ERR_STATUS, R.IRQ_STATUS}


def sign48(lo, hi):
    value = ((hi & 0xFFFF) << 32) | (lo & 0xFFFFFFFF)
    return value - (1 << 48) if value & (1 << 47) else value


def err_head(rec):
    return ((rec["code"] & 0xF) | ((rec["frame"] & 0xFFF) << 4) | ((rec["chirp"] & 0xFFF) << 16)
            | ((rec["source"] & 0xF) << 28))


class Hazard(Exception):
    pass


class TopModel:
    def __init__(self, case, strict=True):
        self.case = case
        self.build = case.build
        self.regmap = R.register_index(self.build)
        self.nmax_log2 = self.build["log2_nmax"]
        self.groups = self.build["channels"] // self.build["lanes"]
        self.strict = strict
        self.hazards = []

    # ========================================================================
    # Entry
    # ========================================================================

    def run(self, with_data=True):
        self.cond = None
        first = self._control(clip_info=None, strays=[])
        self.hazards = []
        cond = self._condition_all(first)
        clip_info = self._clip_info(first, cond)
        strays = self._strays(first)
        self.cond = cond
        final = self._control(clip_info=clip_info, strays=strays)
        if self.hazards and self.strict:
            raise Hazard("; ".join(sorted(set(self.hazards))[:20]))
        final["cond"] = cond
        if with_data:
            self._data(final, cond)
        return final

    def hazard(self, text):
        self.hazards.append(text)

    def _queue_losses(self):
        """True when chirp timing's own record queue may lose records.

        The model logs every record at its event and knows only the losses of
        a full log, so a case whose records are judged as a run (scan reads)
        leaves CNT_LOG_LOST to the checker's count of every record.
        """
        return any(cmd.get("scan") for cmd in self.case.apb)

    # ========================================================================
    # Reset state
    # ========================================================================

    def _reset_state(self, st, time):
        st["shadow"] = {off: reg.reset for off, reg in self.regmap.items()
                        if reg.access in ("SH", "RW")}
        st["active"] = dict(st["shadow"])
        st["epochs"].append((time, dict(st["active"]), True))
        st["enable"] = False
        st["irq_status"] = 0
        st["frame_number"] = 0
        st["frame_seen"] = False
        st["desc_q"] = []
        st["cpl_q"] = []
        st["log"] = []
        st["log_ovf"] = False
        st["counters"] = {name: 0 for name in R.COUNTERS}
        st["win_index"] = 0
        st["win_bank"] = 0
        st["basis_index"] = 0
        st["basis_bank"] = 0
        st["basis_matrix"] = 0
        st["estimator"] = Estimator()
        st["buffers"] = []
        st["sequencer_free"] = time
        st["tables"].reset()
        st["frame"] = self._new_frame(0, None, time)
        st["open"] = None
        st["pool"].reset(time)
        st["generation"] = st.get("generation", -1) + 1

    def _new_frame(self, number, desc, time):
        return dict(number=number, desc=desc, pulses=0, opened_below=0, dropped_below=0,
                    written=0, pending=0, ended=False, end_time=None, completed=False,
                    chirps=[], start=time, error_bursts=[0, 0])

    # ========================================================================
    # Control pass
    # ========================================================================

    def _control(self, clip_info, strays):
        case = self.case
        st = dict(epochs=[], chirps=[], records=[], completions=[], reads={}, frames=[],
                  strays=strays, enable_log=[], apb_times={}, drains={}, decisions=[],
                  table_banks={})
        nmax = 1 << self.nmax_log2
        st["win"] = [np.zeros(nmax, dtype=np.int64), np.zeros(nmax, dtype=np.int64)]
        st["win_written"] = [np.zeros(nmax, dtype=bool), np.zeros(nmax, dtype=bool)]
        st["tables"] = Tables(self.nmax_log2)
        st["pool"] = PoolEstimate(self.build, case.mem["holds"])
        self._reset_state(st, -1)
        st["frames"].append(st["frame"])
        self.clip_info = clip_info
        self.st = st

        heap = []
        seq = 0

        def push(time, prio, kind, payload):
            nonlocal seq
            heapq.heappush(heap, (time, prio, seq, kind, payload))
            seq += 1

        self._push = push
        for cycle, length in case.model_resets():
            push(cycle, P_RESET, "reset", (cycle, length))
        for stream, cycle in case.input_waits:
            push(cycle, P_STRAY, "input_wait", (stream, cycle))
        for cycle, frame, chirp, profile in case.pulses:
            if frame:
                push(cycle, P_FRAME, "frame", cycle)
            if chirp:
                push(cycle, P_CHIRP, "chirp", (cycle, profile))
        self.apb_bound = 0
        self._next_apb(0, 0)
        for run in strays:
            push(run["cycle"], P_STRAY, "stray", run)

        self.pulse_times = sorted(c for c, *_ in case.pulses)
        self.reset_times = sorted(c for c, _ in case.resets)
        self.reset_ends = [0] + sorted(c + length for c, length in case.model_resets())
        self.heap = heap

        while heap:
            time, prio, _, kind, payload = heapq.heappop(heap)
            self.now = time
            getattr(self, "_on_" + kind)(payload)
        self._apb_hazards()
        self._decision_hazards()
        return st

    def _next_apb(self, index, earliest):
        """Schedule APB command index no earlier than earliest."""
        apb = self.case.apb
        while index < len(apb) and apb[index]["op"] in ("WAITC", "END"):
            if apb[index]["op"] == "WAITC":
                earliest = max(earliest, apb[index]["cycle"])
            self.st["apb_times"][index] = earliest
            index += 1
        if index >= len(apb):
            return
        cmd = apb[index]
        time = earliest
        if cmd.get("first"):
            cycle, length = max((r for r in self.case.model_resets() if r[0] <= cmd["t_hi"]),
                                default=(0, 0))
            time = max(time, cycle + length + 4)

        # An access placed to be cut by a reset keeps its time and is not
        # carried out. Every other access waits for the end of a reset.
        if cmd.get("cut"):
            if time + 1 not in self.reset_times:
                self.hazard(f"APB command {index} is to be cut by a reset, but none starts "
                            f"in cycle {time + 1}")
            self._push(time, P_APB, "apb", index)
            return
        for cycle, length in self.case.model_resets():
            if cycle - 1 <= time < cycle + length + 3:
                time = cycle + length + 3

        # an access placed to complete in a given cycle
        if cmd.get("exact") is not None:
            time += 1
            if time != cmd["exact"]:
                self.hazard(f"APB command {index} completes at {time}, not at {cmd['exact']}")
        self._push(time, self._apb_priority(cmd), "apb", index)

    @staticmethod
    def _apb_priority(cmd):
        if cmd["op"] in ("W", "WE", "WEP") and cmd.get("addr") in (R.CTRL, R.DESC_PUSH):
            return P_APB_EARLY
        return P_APB

    def _apb_hazards(self):
        edges = self.pulse_times + self.reset_times
        for index, cmd in enumerate(self.case.apb):
            if cmd["op"] not in REG_OPS or cmd.get("loose") or cmd["op"] in ("POLL", "IRQ",
                                                                              "DRAIN"):
                continue
            if cmd.get("exact") is not None or cmd.get("cut"):
                continue
            model_time = self.st["apb_times"].get(index, cmd["t_hi"])
            lo, hi = cmd["t_lo"] - HAZARD_MARGIN, model_time + HAZARD_MARGIN
            for edge in edges:
                if lo <= edge <= hi:
                    self.hazard(f"APB command {index} ({cmd['op']} {cmd.get('addr', 0):x}) "
                                f"may meet the pulse or reset at {edge}")
            if cmd["op"] in ("W", "WE") and cmd.get("addr") == R.CTRL:
                for x, s in enumerate(self.case.streams):
                    c = s["cycle"]
                    if len(c) and np.any((c >= lo) & (c <= hi)):
                        self.hazard(f"CTRL write {index} meets beats of stream {x}")

    def _unordered(self, time):
        """True inside a span whose records the case reads without judging their order."""
        return any(lo <= time <= hi for lo, hi in self.case.info.get("unordered_log", ()))

    def _decision_hazards(self):
        """Refuse records, reads or pulses that may fall either side of a decision."""
        st = self.st
        for fit in st["decisions"]:
            lo = fit["close"] - HAZARD_MARGIN
            hi = fit["end"] + HAZARD_MARGIN
            where = f"the decision of {fit['label']} (cycles {fit['close']} to {fit['end']})"
            for time in fit["records"]:
                for rec in st["records"]:
                    if rec.get("owner") == fit["index"] or rec.get("unit") == "estimator":
                        continue
                    if rec.get("uncertain") or self._unordered(rec["time"]):
                        continue
                    if time - HAZARD_MARGIN <= rec["time"] <= time + RECORD_SLIP:
                        self.hazard(f"{rec['name']} record at {rec['time']} may meet the "
                                    f"estimator record of {fit['label']} at {time}")
            for index, cmd in enumerate(self.case.apb):
                op = cmd["op"]
                if op not in ("W", "WE", "WEP", "R", "RE", "D"):
                    continue
                reads = FIT_READS | (LOG_READS if fit["records"] else set())
                writes = FIT_WRITES | (LOG_WRITES if fit["records"] else set())
                if fit["records"]:
                    hi = fit["end"] + RECORD_SLIP
                if cmd["addr"] not in (reads if op in ("R", "RE", "D") else writes):
                    continue

                # A table write meets only the decisions of chirps on its bank
                banks = st["table_banks"].get(index)
                if banks is not None and fit["bank"] not in banks:
                    continue
                start = cmd["t_lo"] - HAZARD_MARGIN
                stop = st["apb_times"].get(index, cmd["t_hi"]) + HAZARD_MARGIN
                if cmd.get("exact") is not None:
                    start = stop = cmd["exact"]
                if start <= hi and stop >= lo:
                    self.hazard(f"APB command {index} ({op} {cmd['addr']:x}) may meet {where}")

    # ------------------------------------------------------------------------
    # Reset
    # ------------------------------------------------------------------------

    def _on_reset(self, payload):
        cycle, length = payload
        st = self.st
        if st["open"] is not None:
            st["open"]["close_cause"] = "reset"
            st["open"]["abandoned"] = True
            st["open"] = None
        for chirp in st["chirps"]:
            if chirp["generation"] == st["generation"] and not chirp.get("done_seen"):
                chirp["cut_by_reset"] = True
        for frame in st["frames"]:
            # An ended frame may have completed in the block before the reset
            if (frame["desc"] is not None and frame["ended"] and frame.get("cpl_time") is None
                    and not frame.get("dead")):
                st["completions"].append(dict(frame=frame["number"],
                                              generation=st["generation"], sure=False))
            frame["dead"] = True
        self._reset_state(st, cycle + length)
        st["frames"].append(st["frame"])
        st["enable_log"].append((cycle, False))

    # ------------------------------------------------------------------------
    # Pulses
    # ------------------------------------------------------------------------

    def _on_frame(self, cycle):
        st = self.st
        if not st["enable"]:
            return
        self._end_frame(cycle)
        # The first frame pulse after reset keeps frame 0, the number of the
        # chirps before it, and every later pulse increments it.
        if st["frame_seen"]:
            st["frame_number"] = (st["frame_number"] + 1) & 0xFFFFFFFF
        st["frame_seen"] = True
        st["active"] = dict(st["shadow"])
        st["epochs"].append((cycle, dict(st["active"]), False))
        desc = None
        table_full = False
        if st["desc_q"]:
            table_full = self._frame_table_full(cycle + 1)
        if table_full:
            st["counters"]["CNT_FRAME_FULL"] += 1
        elif st["desc_q"]:
            desc = st["desc_q"].pop(0)
        else:
            self._irq("DESC_EMPTY")
        st["frame"] = self._new_frame(st["frame_number"], desc, cycle)
        st["frame"]["table_full"] = table_full
        st["frames"].append(st["frame"])

    def _frame_table_full(self, take):
        """Whether eight frames await completion in the cycle of a take.

        A frame surely awaits when the earliest its record can be pushed is
        after the take. Model completions are late estimates, so a frame not
        yet completed in the model may await. A take that the two readings
        decide differently stops the generator.
        """
        st = self.st
        table = [f for f in st["frames"] if f["desc"] is not None and not f.get("dead")]
        maybe = sum(1 for f in table if f.get("cpl_time") is None or f["cpl_time"] > take)
        sure = 0
        earliest = 0
        for frame in table:
            earliest = max(earliest, self._earliest_completion(frame, take))
            if earliest > take + HAZARD_MARGIN:
                sure += 1
        if sure >= FRAMES_AWAITING:
            return True
        if maybe >= FRAMES_AWAITING:
            self.hazard(f"take at {take}: {sure} frames surely and {maybe} maybe await "
                        "completion")
        return False

    def _earliest_completion(self, frame, take):
        """Earliest cycle a frame's completion record can be pushed.

        Every write of a chirp follows its close, and no write is accepted
        inside a memory hold, so a chirp closed in a hold completes after it.
        """
        if frame.get("cpl_time") is not None and frame["cpl_time"] <= take:
            return frame["cpl_time"]
        earliest = frame["end_time"] + 1 if frame["ended"] else take + 1
        for rec in frame["chirps"]:
            if rec["drop"] is not None:
                continue
            done = rec["close"] + 1
            for start, length in self.case.mem["holds"]:
                if start <= rec["close"] < start + length:
                    done = max(done, start + length)
            earliest = max(earliest, done)
        return earliest

    def _end_frame(self, time, cause="pulse"):
        frame = self.st["frame"]
        if frame["ended"]:
            return
        frame["ended"] = True
        frame["end_cause"] = cause
        frame["end_time"] = time
        self._check_complete(frame)

    def _on_chirp(self, payload):
        cycle, profile = payload
        st = self.st
        if not st["enable"]:
            return
        frame = st["frame"]
        number = frame["pulses"]
        frame["pulses"] += 1
        st["counters"]["CNT_CHIRPS"] += 1
        act = st["active"]
        base = R.PROFILE_BASE + 0x40 * profile
        size = act[base]
        bins = act[base + 4]
        log2n = (size >> 12) & 0xF
        rec = dict(
            index=len(st["chirps"]), generation=st["generation"], frame=frame["number"],
            chirp=number, profile=profile, open=cycle,
            samples=size & 0xFFF, log2n=log2n, order=(size >> 16) & 7,
            basis_bank=(size >> 20) & 1, window_bank=(size >> 21) & 1,
            bin_first=bins & 0x7FF, bin_count=(bins >> 16) & 0xFFC,
            curvature=self._signed32(act[base + 0xC]),
            mit=act[base + 0x10], mit_seed=act[base + 0x14] & 0xFFFF,
            timing=self._timing(act), clip_level=(act[R.TIMING2] >> 16) & 0x7FFF,
            desc=frame["desc"], drop=None, may_drop=False, frame_ref=frame,
        )
        rec["coef"] = [sign48(act[R.SEED_BASE + 0x80 * profile + 8 * j],
                              act[R.SEED_BASE + 0x80 * profile + 8 * j + 4])
                       for j in range(R.N_FD)]
        fit0, fit3 = act[base + 0x18], act[base + 0x24]
        rec["fit_regs"] = dict(
            ref_step=act[base + 0x08], jump_limit=fit0 & 0xFFFF, hold_limit=fit0 >> 16,
            residual_limit=act[base + 0x1C], gate_limit=act[base + 0x20],
            track_shift=fit3 & 0xF, plaus_limit=(fit3 >> 8) & 0xFF,
            phase_scale=self._signed32(act[base + 0x28]))
        rec["kept"] = effective_count(rec["bin_first"], rec["bin_count"], log2n)

        # The bank is in use from the open to the decision, so no host write
        # can reach it in between and the LOADED bit at the open is the one
        # decided.
        rec["basis_loaded"] = st["tables"].loaded[rec["basis_bank"]]

        # close
        limit, cause = 1 << 62, "end"
        later = [t for t in self.pulse_times if t > cycle]
        if later:
            limit, cause = later[0], "pulse"
        resets = [t for t in self.reset_times if t > cycle]
        if resets and resets[0] < limit:
            limit, cause = resets[0], "reset"
        cap = capture(cycle, limit, cause, rec["samples"], rec["timing"], self.case.streams)
        for text in cap.hazards:
            self.hazard(f"chirp at {cycle}: {text}")
        rec["capture"] = cap
        rec["close"] = cap.close_cycle
        rec["close_cause"] = cap.close_cause

        # drops at open
        maybe_late = 0
        desc = frame["desc"]
        name = f"chirp {number} of frame {frame['number']}"
        if desc is None or frame.get("end_cause") == "disable":
            rec["drop"] = "NO_DESC"
        elif number >= desc["count"]:
            rec["drop"] = "OVER_COUNT"
        else:
            frame["opened_below"] += 1
            rec["may_drop"] = any(lo <= cap.close_cycle and cycle <= hi
                                  for lo, hi in self.case.drop_windows)
            sure, maybe = st["pool"].entries_held(cycle)
            maybe_late = st["pool"].entries_held(cycle, margin=0)[1]
            if sure >= ENTRIES:
                rec["drop"] = "DROPPED"
                rec["drop_detail"] = 0
            else:
                if maybe >= ENTRIES and not rec["may_drop"]:
                    self.hazard(f"{name} may find no free chirp-buffer entry")
                frame["pending"] += 1
        frame["chirps"].append(rec)

        # window table at open
        bank = rec["window_bank"]
        rec["window"] = st["win"][bank].copy()
        if rec["drop"] is None and not st["win_written"][bank][:1 << log2n].all():
            self.hazard(f"window bank {bank} used before it was loaded")

        self._project(rec)
        st["chirps"].append(rec)
        st["open"] = rec
        if cap.close_cause != "reset":
            self._push(cap.close_cycle, P_CLOSE, "close", rec)

        # pool, entries and back-end estimate. A chirp that may be dropped
        # and finds every entry held in the late schedule is left out of it.
        if rec["drop"] is None and rec["may_drop"] and maybe_late >= ENTRIES:
            st["pool"].skip(rec)
        elif rec["drop"] is None:
            for text in st["pool"].store(rec, self.case.streams, rec["may_drop"]):
                self.hazard(f"{name}: {text}")
            if rec.get("overrun"):
                rec["drop"] = "DROPPED"
                rec["drop_detail"] = 1
                frame["pending"] -= 1

        if desc is not None and number + 1 == desc["count"]:
            self._end_frame(cycle)

    def _project(self, rec):
        """Whether the chirp takes an accumulator buffer, decided as its open reaches
        the estimator, and then not before the pool has decided a drop at open."""
        st = self.st
        rec["entry"] = rec["drop"] is None or rec.get("drop_detail") == 1
        rec["projected"] = False
        if not rec["basis_loaded"] or not rec["entry"]:
            return
        rec["took_reset"] = st["estimator"].take_reset(rec["profile"])
        if rec["may_drop"]:
            self.hazard(f"{self._name(rec)} may be dropped and names a LOADED basis bank")
        cycle = rec["open"] + 1
        held = sum(1 for start, chirp in st["buffers"]
                   if start <= cycle and (chirp.get("release") is None
                                          or chirp["release"] >= cycle))
        if held < BUFFERS:
            rec["projected"] = True
            st["buffers"].append((cycle + 1, rec))
        st["buffers"] = [(start, chirp) for start, chirp in st["buffers"]
                         if chirp.get("release") is None or chirp["release"] >= cycle]

    @staticmethod
    def _signed32(value):
        return value - (1 << 32) if value & (1 << 31) else value

    @staticmethod
    def _timing(act):
        t0, t1, t2 = act[R.TIMING0], act[R.TIMING1], act[R.TIMING2]
        return dict(late_window=t0 & 0xFFFF, skew_window=t0 >> 16,
                    close_timeout=t1 & 0xFFFFFF, close_guard=t2 & 0xFF)

    # ------------------------------------------------------------------------
    # Close
    # ------------------------------------------------------------------------

    def _on_close(self, rec):
        st = self.st
        if rec.get("abandoned") or rec["generation"] != st["generation"]:
            return
        if st["open"] is rec:
            st["open"] = None
        cap = rec["capture"]
        count = st["counters"]
        flags = dict(short=cap.short, long=cap.long,
                     misaligned=bool(cap.misaligned_skew or cap.misaligned_tlast),
                     late=bool(cap.late), timeout=cap.timeout, ref_clip=False, clip=0)
        clip_samples = 0
        if self.clip_info is not None:
            info = self.clip_info[rec["index"]]
            flags["clip"] = info["clip"]
            flags["ref_clip"] = info["ref_clip"]
            clip_samples = info["clip_samples"]
        rec["flags"] = flags

        def log(code, source=0, detail=0):
            self._log(dict(code=R.ERR_CODES[code], frame=rec["frame"], chirp=rec["chirp"],
                           source=source, detail=detail, time=self.now, head_mask=0xFFFFFFFF,
                           detail_mask=0xFFFFFFFF, name=code, owner=rec["index"]))

        for x in range(self.build["streams"]):
            if cap.short >> x & 1:
                log("SHORT", x, cap.counts[x])
        for x in range(self.build["streams"]):
            if cap.long >> x & 1:
                log("LONG", x, cap.long_beats[x])
        for x in range(self.build["streams"]):
            if x in cap.misaligned_skew:
                log("MISALIGNED", x, 0)
            elif x in cap.misaligned_tlast:
                log("MISALIGNED", x, 1)
        for x in cap.late:
            log("LATE", x, 0)
        if flags["clip"] or flags["ref_clip"]:
            log("CLIP", 0, flags["clip"] | (int(flags["ref_clip"]) << 16))
        if rec["drop"] == "DROPPED":
            log("DROPPED", 0, rec.get("drop_detail", 0))
        elif rec["drop"] == "NO_DESC":
            log("NO_DESC", 0, R.NO_DESC_FRAME_FULL if rec["frame_ref"].get("table_full")
                and rec["frame_ref"].get("end_cause") != "disable" else R.NO_DESC_EMPTY)
        elif rec["drop"] == "OVER_COUNT":
            log("OVER_COUNT", 0, rec["desc"]["count"])
        if cap.timeout:
            log("TIMEOUT")

        # counters
        count["CNT_LONG"] += sum(cap.long_beats)
        count["CNT_SHORT"] += int(bool(cap.short))
        count["CNT_MISALIGNED"] += int(flags["misaligned"])
        count["CNT_LATE"] += int(flags["late"])
        count["CNT_TIMEOUT"] += int(cap.timeout)
        count["CNT_CLIP"] += clip_samples
        if rec["drop"] is not None:
            count["CNT_DROPPED"] += 1
            self._irq("DROPPED")
        else:
            self._push(max(rec["done_estimate"], self.now + 1), P_BACKEND, "written", rec)
        if self.cond is not None:
            self._push(self.now + DONE_AFTER_CLOSE, P_BACKEND, "decide", rec)

    # ------------------------------------------------------------------------
    # Fit decision
    # ------------------------------------------------------------------------

    def _reference(self, rec):
        """Conditioned reference samples of a chirp, through the extractor."""
        stored = rec["capture"].beat_index[0][:rec["samples"]]
        lane = self.cond[0]
        regs = rec["fit_regs"]
        return extract(lane["i"][stored, REF_LANE], lane["q"][stored, REF_LANE],
                       lane["clip"][stored, REF_LANE], regs["ref_step"], regs["plaus_limit"])

    def _on_decide(self, rec):
        """Triage in the cycle D of the reference's completion, then the sequencer.

        Chirps with a LOADED bank and an entry are decided in chirp order by
        the one sequencer, whose cycles follow the estimator document's
        timing table. The profile state is updated here, in that order, and
        the counters and records at the fit output.
        """
        st = self.st
        if rec.get("abandoned") or rec["generation"] != st["generation"]:
            return
        done = self.now
        bank = rec["basis_bank"]
        if not rec["entry"]:
            if rec["basis_loaded"]:
                st["estimator"].count_dropped(rec["profile"])
            return
        if st["tables"].loaded[bank] != rec["basis_loaded"]:
            self.hazard(f"LOADED of basis bank {bank} changed between the open and the "
                        f"decision of {self._name(rec)}")
        chirp = dict(rec["fit_regs"], profile=rec["profile"], samples=rec["samples"],
                     order=rec["order"], basis_bank=bank, flags=rec["flags"],
                     seed=rec["coef"], basis_loaded=rec["basis_loaded"],
                     took_reset=rec.get("took_reset", False))
        estimator = st["estimator"]
        if not rec["basis_loaded"]:
            status = estimator.unfitted(chirp)
            status["time"] = done + 1
            rec["fit"] = status
            return

        residuals, _, jumps = self._reference(rec)
        order = rec["order"]
        condemned = bool(estimator.close_causes(chirp)) or not rec["projected"]
        start = max(done + 1, st["sequencer_free"])
        with_coef = rec["drop"] is None
        try:
            if condemned:
                status = estimator.reject_unfitted(chirp, jumps, st["tables"],
                                                   not rec["projected"], with_coef)
            else:
                status = estimator.decide(chirp, residuals, jumps, st["tables"], with_coef)
        except Unknown as error:
            self.hazard(f"fit of {self._name(rec)} reads {error}, which the host never wrote")
            status = dict(decision=SEED, causes=0, residual=0, hold=0, jumps=jumps, coef=[0] * 8,
                          distance=0, gate=False, rms=0, became_stale=False, identity=0,
                          applied=list(rec["coef"]), fitted=True)

        # sequencer cycles
        if condemned:
            judged = start + JUDGE_WITHOUT_FIT
            if rec["projected"]:
                rec["release"] = done
        else:
            ready = max(start, done + READY_AFTER_DONE)
            judged = ready + JUDGE_AFTER_READY
            rec["release"] = ready + RELEASE_AFTER_READY
        coef_start = judged + 1 + (order if status["decision"] == ACCEPTED else 0)
        if status["decision"] == SEED:
            output = coef_start + 1
        else:
            output = coef_start + E_CYCLES_BASE + order + (order + 2) * (order + 1)
        last = output + int(status["became_stale"])
        st["sequencer_free"] = last + 1
        status["time"] = output
        status["start"] = start

        resets = [t for t in self.reset_times if t >= rec["close"]]
        window = dict(index=rec["index"], close=rec["close"], end=min([output] + resets),
                      records=[], label=self._name(rec), bank=bank)
        st["decisions"].append(window)
        if resets and resets[0] <= output:
            return
        rec["fit"] = status
        self._push(output, P_BACKEND, "fit_output", (rec, status, window))

    def _on_fit_output(self, payload):
        rec, status, window = payload
        st = self.st
        if rec["generation"] != st["generation"]:
            return
        count = st["counters"]

        def log(code, detail):
            self._log(dict(code=R.ERR_CODES[code], frame=rec["frame"], chirp=rec["chirp"],
                           source=rec["profile"], detail=detail, time=self.now,
                           head_mask=0xFFFFFFFF, detail_mask=0xFFFFFFFF, name=code,
                           owner=rec["index"], unit="estimator"))
            window["records"].append(self.now)

        if status["decision"] == ACCEPTED:
            count["CNT_FIT_ACCEPT"] += 1
        else:
            count["CNT_FIT_REJECT"] += 1
            log("FIT_REJECT", status["causes"])
        if status["became_stale"]:
            self._push(self.now + 1, P_BACKEND, "stale_output", (rec, status, window))

    def _on_stale_output(self, payload):
        rec, status, window = payload
        st = self.st
        if rec["generation"] != st["generation"]:
            return
        st["counters"]["CNT_STALE"] += 1
        self._irq("STALE")
        self._log(dict(code=R.ERR_CODES["STALE"], frame=rec["frame"], chirp=rec["chirp"],
                       source=rec["profile"], detail=status["hold"], time=self.now,
                       head_mask=0xFFFFFFFF, detail_mask=0xFFFFFFFF, name="STALE",
                       owner=rec["index"], unit="estimator"))
        window["records"].append(self.now)

    @staticmethod
    def _name(rec):
        return f"frame {rec['frame']} chirp {rec['chirp']}"

    def _on_written(self, rec):
        st = self.st
        if rec["generation"] != st["generation"]:
            return
        rec["done_seen"] = True
        st["counters"]["CNT_WRITTEN"] += 1
        frame = rec["frame_ref"]
        frame["pending"] -= 1
        frame["written"] += 1
        rec["errors"] = self._chirp_errors(rec)
        frame["error_bursts"][0] += rec["errors"][0]
        frame["error_bursts"][1] += rec["errors"][1]
        if rec["errors"][1]:
            st["counters"]["CNT_BRESP"] += rec["errors"][0]
            self._irq("BRESP")
            for _ in range(rec["errors"][0]):
                self._log(dict(code=R.ERR_CODES["BRESP"], frame=rec["frame"], chirp=rec["chirp"],
                               source=0, detail=0, time=self.now, head_mask=0xF000000F,
                               detail_mask=0, name="BRESP", uncertain=True))
        self._check_complete(frame)

    def _chirp_errors(self, rec):
        """Bounds (fewest, most) on the error responses of one chirp's bursts."""
        if not self.case.mem["errs"] or rec["desc"] is None:
            return (0, 0)
        addrs = self._chirp_addresses(rec)
        bad = np.zeros(len(addrs), dtype=bool)
        for lo, hi, resp in self.case.mem["errs"]:
            if resp:
                bad |= (addrs >= lo) & (addrs <= hi)
        if not bad.any():
            return (0, 0)
        return (min_bursts(addrs[bad]), int(bad.sum()))

    def _chirp_addresses(self, rec):
        desc = rec["desc"]
        start = chirp_address(desc, rec["chirp"])
        addrs = [start, start + 32]
        hstride = desc["channel_stride"] & ~0x1F
        for c in range(self.build["channels"]):
            first = start + 64 + c * hstride
            addrs.extend(first + 32 * k for k in range((rec["kept"] + 3) // 4))
        return np.array(addrs, dtype=np.int64) & 0xFFFFFFFF

    def _check_complete(self, frame):
        if frame["ended"] and frame["pending"] == 0 and not frame["completed"]:
            frame["completed"] = True
            if frame["desc"] is None:
                return
            frame["ready"] = True
            self._complete_in_order()

    def _complete_in_order(self):
        """Push the completions of ready frames, oldest first, up to the first not ready."""
        for frame in self.st["frames"]:
            if frame["desc"] is None or frame.get("dead") or frame.get("cpl_pushed"):
                continue
            if not frame.get("ready"):
                return
            frame["cpl_pushed"] = True
            self._push(self.now + 1, P_BACKEND, "complete", frame)

    def _on_complete(self, frame):
        st = self.st
        if frame.get("dead"):
            return
        dropped = frame["opened_below"] - frame["written"]
        record = dict(frame=frame["number"], written=frame["written"], dropped=dropped,
                      missing=frame["desc"]["count"] - frame["opened_below"],
                      errors=tuple(frame["error_bursts"]), frame_index=st["frames"].index(frame))
        frame["record"] = record
        frame["cpl_time"] = self.now

        # The write times are estimates, so a reset soon after may come
        # before the completion in the block
        near = any(self.now <= t <= self.now + RELEASE_SLACK for t in self.reset_times)
        st["completions"].append(dict(frame=frame["number"], generation=st["generation"],
                                      sure=not near))
        if frame["desc"]["irq"]:
            self._irq("FRAME_DONE")
        if len(st["cpl_q"]) < R.CPL_DEPTH:
            st["cpl_q"].append(record)
        else:
            st["counters"]["CNT_CPL_LOST"] += 1
            self._log(dict(code=R.ERR_CODES["CPL_OVF"], frame=frame["number"], chirp=0, source=0,
                           detail=frame["number"], time=self.now, head_mask=0xF000000F,
                           detail_mask=0xFFFFFFFF, name="CPL_OVF"))

    # ------------------------------------------------------------------------
    # Input wait
    # ------------------------------------------------------------------------

    def _on_input_wait(self, payload):
        """A beat in the one cycle out of reset before tready has risen.

        The block leaves reset on the second edge after rst_n rises and raises
        tready on the next edge, so a beat in that edge's cycle is not taken.
        """
        stream, cycle = payload
        st = self.st
        if cycle - 2 not in self.reset_ends:
            self.hazard(f"input wait of stream {stream} in cycle {cycle} is not the third "
                        f"cycle after a reset")
        st["counters"]["CNT_INPUT_WAIT"] += 1
        self._log(dict(code=R.ERR_CODES["INPUT_WAIT"], frame=st["frame"]["number"],
                       chirp=st["frame"]["pulses"], source=stream, detail=0, time=self.now,
                       head_mask=0xFFFFFFFF, detail_mask=0xFFFFFFFF, name="INPUT_WAIT"))

    # ------------------------------------------------------------------------
    # Stray beats
    # ------------------------------------------------------------------------

    def _strays(self, st):
        """Runs of beats that fall in no chirp while enabled, from a first pass."""
        runs = []
        windows = sorted((c["open"], c["close"]) for c in st["chirps"])
        enable = sorted(st["enable_log"])
        for x, s in enumerate(self.case.streams):
            cycles = s["cycle"]
            if not len(cycles):
                continue
            inside = np.zeros(len(cycles), dtype=bool)
            boundary = np.zeros(len(cycles), dtype=np.int64)
            for k, (lo, hi) in enumerate(windows):
                a = np.searchsorted(cycles, lo, side="right")
                b = np.searchsorted(cycles, hi, side="left")
                inside[a:b] = True
                boundary[a:] = k + 1
            on = np.zeros(len(cycles), dtype=bool)
            # a beat in the cycle of a CTRL write sees the written value
            for time, level in enable:
                on[np.searchsorted(cycles, time, side="left"):] = level
            stray = ~inside & on
            for reset_cycle, length in self.case.model_resets():
                stray &= ~((cycles >= reset_cycle) & (cycles < reset_cycle + length + 8))
            index = np.flatnonzero(stray)
            if not len(index):
                continue
            start = 0
            for k in range(1, len(index) + 1):
                if k == len(index) or boundary[index[k]] != boundary[index[start]]:
                    run = index[start:k]
                    runs.append(dict(cycle=int(cycles[run[0]]), last=int(cycles[run[-1]]),
                                     stream=x, count=len(run)))
                    start = k
        return runs

    def _on_stray(self, run):
        st = self.st
        st["counters"]["CNT_STRAY"] += run["count"]

        # The record may be written at any beat of the run, so the frame and
        # chirp fields are left unchecked when a pulse falls inside it.
        inside = [t for t in self.pulse_times
                  if run["cycle"] - HAZARD_MARGIN <= t <= run["last"] + HAZARD_MARGIN]
        mask = 0xF000000F if inside else 0xFFFFFFFF
        self._log(dict(code=R.ERR_CODES["STRAY"], frame=st["frame"]["number"],
                       chirp=st["frame"]["pulses"], source=run["stream"], detail=0,
                       time=self.now, head_mask=mask, detail_mask=0xFFFFFFFF, name="STRAY"))

    # ------------------------------------------------------------------------
    # Error log and interrupts
    # ------------------------------------------------------------------------

    def _log(self, rec):
        st = self.st
        st["records"].append(rec)
        if len(st["log"]) < R.LOG_DEPTH:
            st["log"].append(rec)
            self._irq("ERROR")
        else:
            rec["lost"] = True
            st["counters"]["CNT_LOG_LOST"] += 1
            st["log_ovf"] = True
            self._irq("LOG_OVF")

    def _irq(self, name):
        self.st["irq_status"] |= R.IRQ[name]

    # ------------------------------------------------------------------------
    # APB
    # ------------------------------------------------------------------------

    def _on_apb(self, index):
        cmd = self.case.apb[index]
        st = self.st
        op = cmd["op"]
        st["apb_times"][index] = self.now
        if op == "DRAIN":
            st["drains"][index] = len(st["log"])
            self._next_apb(index + 1, self.now)
            return
        if cmd.get("cut"):
            self._next_apb(index + 1, self.now + 2)
            return
        if op in ("POLL", "IRQ") and not self._wait_done(cmd):
            later = [t for t, prio, _, kind, _ in self.heap if kind != "apb"]
            if not later or self.now - cmd.get("_start", self.now) > cmd["max_cycles"]:
                self.hazard(f"APB {index}: {op} is not satisfied in the model")
            else:
                cmd.setdefault("_start", self.now)
                self._push(max(min(later), self.now) + 1, P_APB, "apb", index)
                return
        cmd.pop("_start", None)
        cost = 5 if op in ("R", "D") and cmd["addr"] in (R.WIN_DATA, R.BASIS_DATA) else 4
        self._next_apb(index + 1, self.now + cost)
        if op in ("W", "WE", "WEP"):
            if cmd["addr"] == R.BASIS_DATA:
                st["table_banks"][index] = {st["basis_bank"]}
            elif cmd["addr"] == R.BASIS_LOADED:
                bits = self._loaded_bits() ^ cmd["data"]
                st["table_banks"][index] = {bank for bank in (0, 1) if bits >> bank & 1}
            strobe = cmd.get("strobe", 0xF)
            ok = self._write(cmd["addr"], cmd["data"], strobe)
            if ok != (op == "W"):
                self.hazard(f"APB {index}: {op} {cmd['addr']:x} {cmd['data']:x} "
                            f"expects {'success' if op == 'W' else 'refusal'}, model says "
                            f"{'success' if ok else 'refusal'}")
        elif op in ("R", "D"):
            value, mask, ok = self._read(cmd["addr"])
            mask &= cmd.get("mask", 0xFFFFFFFF)
            st["reads"][index] = dict(value=value, mask=mask, ok=ok, addr=cmd["addr"],
                                      label=cmd.get("label", ""), extra=self._read_extra(cmd))
            if not ok:
                self.hazard(f"APB {index}: read of {cmd['addr']:x} refused in the model")
            if op == "R" and (value ^ cmd["expected"]) & cmd["mask"] & mask:
                self.hazard(f"APB {index}: R {cmd['addr']:x} expects {cmd['expected']:x}, "
                            f"model reads {value:x}")
        elif op == "RE":
            _, _, ok = self._read(cmd["addr"])
            if ok:
                self.hazard(f"APB {index}: RE {cmd['addr']:x} but the model accepts it")

    def _wait_done(self, cmd):
        st = self.st
        if cmd["op"] == "POLL":
            value, _, _ = self._read(cmd["addr"], peek=True)
            return value & cmd["mask"] == cmd["value"]
        level = int(bool(st["irq_status"] & st["shadow"][R.IRQ_ENABLE]))
        return level == cmd["level"]

    def _read_extra(self, cmd):
        st = self.st
        addr = cmd["addr"]
        if addr in (R.CPL_FRAME, R.CPL_COUNTS, R.CPL_ERRORS) and st["cpl_q"]:
            return dict(cpl=dict(st["cpl_q"][0]))
        if addr in (R.ERR_HEAD, R.ERR_DETAIL) and st["log"]:
            rec = st["log"][0]
            return dict(err=rec["name"])
        if addr == R.COUNTER_OFFSET["CNT_BRESP"]:
            lo = sum(f["error_bursts"][0] for f in st["frames"])
            hi = sum(f["error_bursts"][1] for f in st["frames"])
            return dict(range=(lo, hi))
        return {}

    def _write(self, addr, data, strobe=0xF):
        st = self.st
        reg = self.regmap.get(addr)
        if strobe != 0xF or reg is None or reg.access in ("RO", "RZ"):
            return False
        if reg.group == "profile" and (addr - R.PROFILE_BASE) % 0x40 in (0, 4):
            base = addr & ~0x3F
            size = data if addr == base else st["shadow"][base]
            bins = data if addr != base else st["shadow"][base + 4]
            if addr == base and not R.prof_size_ok(size, self.nmax_log2):
                return False
            if not R.prof_bins_ok(size, bins):
                return False
        if addr == R.DESC_PUSH:
            count = data & 0xFFFF
            if len(st["desc_q"]) >= R.DESC_DEPTH or count == 0:
                return False
            st["desc_q"].append(dict(base=st["shadow"][R.DESC_BASE],
                                     chirp_stride=st["shadow"][R.DESC_CSTRIDE],
                                     channel_stride=st["shadow"][R.DESC_HSTRIDE],
                                     count=count, irq=bool(data >> 16 & 1)))
            return True
        if addr == R.CPL_POP:
            if not st["cpl_q"]:
                return False
            st["cpl_q"].pop(0)
            return True
        if addr == R.ERR_POP:
            if not st["log"]:
                return False
            st["log"].pop(0)
            return True
        if addr == R.CNT_CLEAR:
            for name in R.COUNTERS:
                st["counters"][name] = 0
            return True
        if addr == R.IRQ_STATUS:
            st["irq_status"] &= ~data
            return True
        if addr == R.ERR_STATUS:
            if data >> 8 & 1:
                st["log_ovf"] = False
            return True
        if addr == R.WIN_DATA:
            bank, index = st["win_bank"], st["win_index"]
            if self._bank_in_use(bank):
                return False
            st["win"][bank][index] = data & 0x3FFFF
            st["win_written"][bank][index] = True
            st["win_index"] = (index + 1) & ((1 << self.nmax_log2) - 1)
            return True
        if addr == R.WIN_ADDR:
            st["win_index"] = data & ((1 << self.nmax_log2) - 1)
            st["win_bank"] = data >> 12 & 1
            st["shadow"][addr] = data & reg.mask
            return True
        if addr == R.BASIS_ADDR:
            st["basis_index"] = data & ((1 << (self.nmax_log2 + 3)) - 1)
            st["basis_bank"] = data >> R.BASIS_BANK_BIT & 1
            st["basis_matrix"] = data >> R.BASIS_MATRIX_BIT & 1
            return True
        if addr == R.BASIS_DATA:
            if not self._basis_access_ok():
                return False
            st["tables"].write(st["basis_matrix"], st["basis_bank"], st["basis_index"], data)
            self._basis_advance()
            return True
        if addr == R.BASIS_LOADED:
            # a write that would change the bit of a bank in use is refused whole
            loaded = st["tables"].loaded
            for bank in (0, 1):
                if bool(data >> bank & 1) != loaded[bank] and self._bank_in_use(bank,
                                                                                 "basis_bank"):
                    return False
            st["tables"].loaded = [bool(data & 1), bool(data >> 1 & 1)]
            return True
        if addr == R.CTRL:
            for profile in range(R.N_PROFILES):
                if data >> (R.CTRL_RESET_FIT + profile) & 1:
                    st["estimator"].reset_profile(profile)

                    # taken by the next chirp of the profile one cycle after its open
                    for cycle, _, chirp, which in self.case.pulses:
                        if chirp and which == profile and abs(cycle + 1 - self.now) <= 3:
                            self.hazard(f"RESET_FIT of profile {profile} at {self.now} meets "
                                        f"the chirp pulse at {cycle}")
            was = st["enable"]
            st["enable"] = bool(data & 1)
            st["enable_log"].append((self.now, st["enable"]))
            if was and not st["enable"]:
                # The open chirp goes on to its guard or timeout, because the
                # pulses it would close on are ignored, which the capture
                # does not know.
                chirp = st["open"]
                if chirp is not None and any(self.now <= t <= chirp["close"]
                                             for t in self.pulse_times):
                    self.hazard("CTRL.ENABLE cleared while a chirp is open, and a pulse "
                                "falls before its close")
                self._end_frame(self.now, "disable")
        st["shadow"][addr] = data & reg.mask
        return True

    def _bank_in_use(self, bank, field="window_bank"):
        """True or False, with a hazard where the estimate cannot decide."""
        st = self.st
        doubt = False
        for rec in st["chirps"]:
            if rec["generation"] != st["generation"] or rec[field] != bank:
                continue
            if rec["open"] > self.now + HAZARD_MARGIN or rec.get("abandoned"):
                continue
            if rec["open"] >= self.now - HAZARD_MARGIN:
                doubt = True
                continue
            if rec["drop"] is None:
                surely = rec["close"] + self.groups * (1 << rec["log2n"])
                maybe = rec["done_estimate"] + RELEASE_SLACK
            elif field == "basis_bank":
                # a dropped chirp holds its basis bank until its decision
                surely = rec["close"]
                maybe = rec["close"] + DECISION_WAIT + HAZARD_MARGIN
            else:
                surely = maybe = rec["close"]
            if self.now <= surely - HAZARD_MARGIN:
                return True
            if self.now <= maybe:
                doubt = True
        if doubt:
            table = "window" if field == "window_bank" else "basis"
            self.hazard(f"{table} bank {bank} access at {self.now} may meet its use by a chirp")
        return False

    def _read(self, addr, peek=False):
        """Value, mask of timing-independent bits, accepted."""
        st = self.st
        reg = self.regmap.get(addr)
        if reg is None:
            return 0, 0, False
        if reg.access in ("WO", "RZ"):
            return 0, 0xFFFFFFFF, True
        if addr == R.ID:
            return 0x48525350, 0xFFFFFFFF, True
        if addr == R.BUILD:
            return R.build_word(self.build), 0xFFFFFFFF, True
        if addr == R.STATUS:
            return self._status(), 0x00770F0D, True
        if addr == R.IRQ_STATUS:
            return st["irq_status"], 0x7F, True
        if addr == R.FRAME_NUMBER:
            return st["frame_number"], 0xFFFFFFFF, True
        if addr in (R.CPL_FRAME, R.CPL_COUNTS, R.CPL_ERRORS):
            if not st["cpl_q"]:
                return 0, 0xFFFFFFFF, True
            head = st["cpl_q"][0]
            if addr == R.CPL_FRAME:
                return head["frame"], 0xFFFFFFFF, True
            if addr == R.CPL_COUNTS:
                return head["written"] | (head["dropped"] << 16), 0xFFFFFFFF, True
            lo, hi = head["errors"]
            mask = 0xFFFF if lo != hi else 0xFFFFFFFF
            return head["missing"] | (lo << 16), mask, True
        if addr in (R.ERR_HEAD, R.ERR_DETAIL):
            if not st["log"]:
                return 0, 0xFFFFFFFF, True
            head = st["log"][0]
            if addr == R.ERR_HEAD:
                return err_head(head), head["head_mask"], True
            return head["detail"], head["detail_mask"], True
        if addr == R.ERR_STATUS:
            return min(len(st["log"]), 31) | (int(st["log_ovf"]) << 8), 0x11F, True
        if addr in R.COUNTER_AT:
            name = R.COUNTER_AT[addr]
            value = st["counters"][name] & 0xFFFFFFFF
            mask = 0 if name in ("CNT_STALL", "CNT_BRESP") else 0xFFFFFFFF
            if name == "CNT_LOG_LOST" and self._queue_losses():
                mask = 0
            return value, mask, True
        if addr == R.WIN_DATA:
            bank, index = st["win_bank"], st["win_index"]
            if not peek and self._bank_in_use(bank):
                return 0, 0, False
            value = int(st["win"][bank][index])
            known = bool(st["win_written"][bank][index])
            if not peek:
                st["win_index"] = (index + 1) & ((1 << self.nmax_log2) - 1)
            return value, 0x3FFFF if known else 0, True
        if addr == R.WIN_ADDR:
            return st["win_index"] | (st["win_bank"] << 12), reg.mask, True
        if addr == R.BASIS_DATA:
            if not self._basis_access_ok(peek):
                return 0, 0, False
            value, mask = st["tables"].read(st["basis_matrix"], st["basis_bank"],
                                            st["basis_index"])
            if not peek:
                self._basis_advance()
            return value, mask, True
        if addr == R.BASIS_ADDR:
            return self._basis_addr(), reg.mask, True
        if addr == R.BASIS_LOADED:
            return self._loaded_bits(), reg.mask, True
        return st["shadow"][addr], reg.mask, True

    def _loaded_bits(self):
        loaded = self.st["tables"].loaded
        return int(loaded[0]) | (int(loaded[1]) << 1)

    def _basis_addr(self):
        st = self.st
        return (st["basis_index"] | (st["basis_bank"] << R.BASIS_BANK_BIT)
                | (st["basis_matrix"] << R.BASIS_MATRIX_BIT))

    def _basis_access_ok(self, peek=False):
        st = self.st
        if st["basis_matrix"] and st["basis_index"] >= R.MATRIX_WORDS:
            return False
        return peek or not self._bank_in_use(st["basis_bank"], "basis_bank")

    def _basis_advance(self):
        st = self.st
        st["basis_index"] = (st["basis_index"] + 1) & ((1 << (self.nmax_log2 + 3)) - 1)

    def _status(self):
        st = self.st
        value = 0
        value |= int(st["open"] is not None and st["open"]["close"] > self.now)
        value |= self._loaded_bits() << 2
        value |= int(len(st["desc_q"]) >= R.DESC_DEPTH) << 8
        value |= int(not st["desc_q"]) << 9
        value |= int(bool(st["cpl_q"])) << 10
        value |= int(bool(st["log"])) << 11
        value |= len(st["desc_q"]) << 16
        value |= len(st["cpl_q"]) << 20
        return value

    # ========================================================================
    # Data pass
    # ========================================================================

    def _cond_config(self, snapshot, stream):
        cfg = CondConfig.identity((snapshot[R.TIMING2] >> 16) & 0x7FFF)
        for lane in range(LANES):
            if lane == REF_LANE:
                if stream != 0:
                    continue
                base = R.COND_REF
            else:
                base = R.COND_BASE + 0x20 * (4 * stream + lane)
            cfg.a[lane] = signed18(snapshot[base + 0x00])
            cfg.b[lane] = signed18(snapshot[base + 0x04])
            cfg.c[lane] = signed18(snapshot[base + 0x08])
            cfg.d[lane] = signed18(snapshot[base + 0x0C])
            cfg.shift[lane] = snapshot[base + 0x18] & 0xF
            if lane != REF_LANE:
                cfg.gr[lane] = signed18(snapshot[base + 0x10])
                cfg.gi[lane] = signed18(snapshot[base + 0x14])
        return cfg

    def _condition_all(self, st):
        epochs = st["epochs"]
        times = np.array([t for t, _, _ in epochs], dtype=np.int64)
        out = []
        for x, s in enumerate(self.case.streams):
            cycles = s["cycle"]
            y_i = np.zeros((len(cycles), LANES), dtype=np.int64)
            y_q = np.zeros_like(y_i)
            clip = np.zeros((len(cycles), LANES), dtype=bool)
            which = np.searchsorted(times, cycles, side="right") - 1
            near = np.abs(cycles[:, None] - times[None, :]).min(axis=1) if len(cycles) else []
            if len(cycles) and np.any(np.asarray(near) <= HAZARD_MARGIN):
                self.hazard(f"stream {x} beat next to a frame pulse or reset")
            state = np.zeros((2, LANES), dtype=np.int64)
            for e, (_, snapshot, is_reset) in enumerate(epochs):
                if is_reset:
                    state[:] = 0
                sel = np.flatnonzero(which == e)
                if not len(sel):
                    continue
                cfg = self._cond_config(snapshot, x)
                a, b, c = condition(s["i"][sel], s["q"][sel], cfg, state)
                y_i[sel], y_q[sel], clip[sel] = a, b, c
            out.append(dict(i=y_i, q=y_q, clip=clip))
        return out

    def _clip_info(self, st, cond):
        info = []
        for rec in st["chirps"]:
            clip_mask, ref_clip, samples = 0, False, 0
            for x, index in enumerate(rec["capture"].beat_index):
                stored = index[:rec["samples"]]
                flags = cond[x]["clip"][stored]
                for lane in range(4):
                    hits = int(flags[:, lane].sum())
                    if hits:
                        clip_mask |= 1 << (4 * x + lane)
                        samples += hits
                if x == 0 and flags[:, REF_LANE].any():
                    ref_clip = True
            info.append(dict(clip=clip_mask, ref_clip=ref_clip, clip_samples=samples))
        return info

    def buffer(self, rec, cond):
        """Chirp-buffer contents (channels, N) and the chirp peak."""
        n = 1 << rec["log2n"]
        channels = self.build["channels"]
        re = np.zeros((channels, n), dtype=np.int64)
        im = np.zeros((channels, n), dtype=np.int64)
        clip = np.zeros((channels, n), dtype=bool)
        for x, index in enumerate(rec["capture"].beat_index):
            stored = index[:rec["samples"]]
            k = len(stored)
            for lane in range(4):
                c = 4 * x + lane
                re[c, :k] = cond[x]["i"][stored, lane]
                im[c, :k] = cond[x]["q"][stored, lane]
                clip[c, :k] = cond[x]["clip"][stored, lane]
        magnitude = np.maximum(np.abs(re), np.abs(im))
        chirp_peak = int(magnitude[~clip].max()) if (~clip).any() else 0
        return re, im, clip, chirp_peak

    def _data(self, st, cond):
        states = {}
        for rec in st["chirps"]:
            if rec["drop"] is not None or rec.get("abandoned"):
                continue
            re, im, clip, chirp_peak = self.buffer(rec, cond)
            exp_chirp = exp_of_peak(chirp_peak)
            table = states.setdefault(rec["generation"], [None] * self.build["channels"])
            re, im, bursts = mitigate_chirp(re, im, clip, rec["samples"], rec["mit"],
                                            rec["mit_seed"], table)
            rec["bursts"] = bursts
            fit = rec.get("fit") or dict(decision=SEED, applied=rec["coef"])
            rec["applied"] = fit["applied"]
            bins_i, bins_q, e_out = run_chirp(
                re, im, exp_chirp, rec["applied"], rec["log2n"], rec["curvature"],
                rec["window"], rec["bin_first"], rec["bin_count"], self.build["lanes"],
                self.nmax_log2)
            rec["exp_chirp"] = exp_chirp
            rec["e_out"] = e_out
            rec["bins"] = (bins_i, bins_q)
            words = header_words(rec["frame"], rec["chirp"], rec["profile"], rec["log2n"],
                                 e_out, rec["samples"], rec["kept"], rec["bin_first"],
                                 rec["order"], rec["basis_bank"], rec["window_bank"],
                                 rec["flags"], fit=fit, bursts=rec["bursts"],
                                 peak=peak_bits(bins_i, bins_q))
            rec["header"] = words
            rec["image"] = chirp_image(rec["desc"], rec["chirp"], words, bins_i, bins_q)
