# ----------------------------------------------------------------------------
# frontend.py : clip flags, conditioner and chirp capture
# ----------------------------------------------------------------------------

from dataclasses import dataclass, field

import numpy as np

from .numerics import W_COND, rnd, sat

LANES = 5
REF_LANE = 4


# ============================================================================
# Clip flag and conditioner
# ============================================================================

def clip_flags(i, q, level):
    return (i >= level) | (i <= -level) | (q >= level) | (q <= -level)


def signed18(value):
    value = int(value) & 0x3FFFF
    return value - (1 << 18) if value & (1 << 17) else value


@dataclass
class CondConfig:
    """Coefficients of the five lanes of one stream (lane 4 has no gain)."""
    a: np.ndarray
    b: np.ndarray
    c: np.ndarray
    d: np.ndarray
    gr: np.ndarray
    gi: np.ndarray
    shift: np.ndarray
    clip_level: int

    @classmethod
    def identity(cls, clip_level=32767):
        one = np.full(LANES, 1 << 16, dtype=np.int64)
        zero = np.zeros(LANES, dtype=np.int64)
        return cls(one.copy(), zero.copy(), zero.copy(), one.copy(), one.copy(), zero.copy(),
                   zero.copy(), clip_level)


def dc_remove(x_i, x_q, clipped, shift, state):
    """DC removal over beats (T, lanes), state (2, lanes) carried in place."""
    if not shift.any():
        state[:] = 0
        return x_i.copy(), x_q.copy()
    y_i = np.empty_like(x_i)
    y_q = np.empty_like(x_q)
    active = shift > 0
    shift_safe = np.where(active, shift, 0)
    dc_i = [int(v) for v in state[0]]
    dc_q = [int(v) for v in state[1]]
    lanes = x_i.shape[1]
    xi_rows = x_i.tolist()
    xq_rows = x_q.tolist()
    clip_rows = clipped.tolist()
    shifts = [int(v) for v in shift_safe]
    for t in range(x_i.shape[0]):
        xi, xq, ck = xi_rows[t], xq_rows[t], clip_rows[t]
        for lane in range(lanes):
            s = shifts[lane]
            if s == 0:
                dc_i[lane] = dc_q[lane] = 0
                y_i[t, lane] = xi[lane]
                y_q[t, lane] = xq[lane]
                continue
            di, dq = dc_i[lane], dc_q[lane]
            y_i[t, lane] = xi[lane] - ((di + (1 << 15)) >> 16)
            y_q[t, lane] = xq[lane] - ((dq + (1 << 15)) >> 16)
            if not ck[lane]:
                dc_i[lane] = di + (((xi[lane] << 16) - di) >> s)
                dc_q[lane] = dq + (((xq[lane] << 16) - dq) >> s)
    state[0] = dc_i
    state[1] = dc_q
    return y_i, y_q


def condition(x_i, x_q, cfg, state):
    """Conditioner over beats (T, 5) of one stream; returns y (T, 5) and clip (T, 5)."""
    clipped = clip_flags(x_i, x_q, cfg.clip_level)
    y0_i, y0_q = dc_remove(x_i, x_q, clipped, cfg.shift, state)

    # IQ matrix
    y1_i = sat(rnd(cfg.a * y0_i + cfg.b * y0_q, 16), W_COND)
    y1_q = sat(rnd(cfg.c * y0_i + cfg.d * y0_q, 16), W_COND)

    # gain and phase, not on the reference lane
    y2_i = sat(rnd(cfg.gr * y1_i - cfg.gi * y1_q, 16), W_COND)
    y2_q = sat(rnd(cfg.gr * y1_q + cfg.gi * y1_i, 16), W_COND)
    y2_i[:, REF_LANE] = y1_i[:, REF_LANE]
    y2_q[:, REF_LANE] = y1_q[:, REF_LANE]
    return y2_i, y2_q, clipped


# ============================================================================
# Beat format
# ============================================================================

def pack_beat(lane_i, lane_q):
    """Lanes (5,) of I and Q to a 160-bit integer."""
    word = 0
    for lane in range(LANES):
        sample = (int(lane_i[lane]) & 0xFFFF) | ((int(lane_q[lane]) & 0xFFFF) << 16)
        word |= sample << (32 * lane)
    return word


# ============================================================================
# Chirp capture
# ============================================================================

@dataclass
class Capture:
    """Timing outcome of one chirp, final at close."""
    open_cycle: int
    close_cycle: int
    close_cause: str                        # guard, pulse, timeout, reset
    counts: list                            # beats numbered per stream
    first: list                             # cycle of beat 0 per stream or None
    beat_index: list                        # per stream, indices into the stream's beats
    short: int = 0
    long: int = 0
    long_beats: list = field(default_factory=list)
    misaligned_skew: list = field(default_factory=list)
    misaligned_tlast: list = field(default_factory=list)
    late: list = field(default_factory=list)
    timeout: bool = False
    hazards: list = field(default_factory=list)


def capture(open_cycle, limit_cycle, limit_cause, samples, timing, streams, margin=2):
    """Find the close of a chirp and its timing flags.

    streams holds per stream the sorted beat cycles and tlast flags. limit_cycle is
    the first pulse or reset after the open that ends the chirp at the latest.
    """
    hazards = []
    timeout_cycle = open_cycle + timing["close_timeout"]
    end, cause = limit_cycle, limit_cause
    if timeout_cycle < end:
        end, cause = timeout_cycle, "timeout"
        if abs(limit_cycle - timeout_cycle) <= margin:
            hazards.append("timeout meets a pulse")

    firsts, starts = [], []
    for beats in streams:
        lo = np.searchsorted(beats["cycle"], open_cycle, side="right")
        starts.append(lo)
        if lo < len(beats["cycle"]) and abs(beats["cycle"][lo] - open_cycle) <= margin:
            hazards.append("beat at the open")
        if lo > 0 and abs(beats["cycle"][lo - 1] - open_cycle) <= margin:
            hazards.append("beat at the open")

    # guard close
    full = []
    for beats, lo in zip(streams, starts):
        idx = lo + samples - 1
        if idx < len(beats["cycle"]) and beats["cycle"][idx] < end:
            full.append(int(beats["cycle"][idx]))
        else:
            full = None
            break
    if full is not None:
        guard_cycle = max(full) + timing["close_guard"]
        if guard_cycle < end:
            if abs(guard_cycle - end) <= margin:
                hazards.append("guard close meets another close")
            end, cause = guard_cycle, "guard"

    cap = Capture(open_cycle, end, cause, [], [], [])
    cap.timeout = cause == "timeout"
    for x, (beats, lo) in enumerate(zip(streams, starts)):
        hi = np.searchsorted(beats["cycle"], end, side="left")
        if hi < len(beats["cycle"]) and abs(beats["cycle"][hi] - end) <= margin:
            hazards.append(f"beat at the close of stream {x}")
        if hi > lo and abs(beats["cycle"][hi - 1] - end) <= margin:
            hazards.append(f"beat at the close of stream {x}")
        index = np.arange(lo, max(lo, hi))
        cap.beat_index.append(index)
        cap.counts.append(len(index))
        cap.first.append(int(beats["cycle"][lo]) if len(index) else None)
        if len(index) < samples:
            cap.short |= 1 << x
        if len(index) > samples:
            cap.long |= 1 << x
        cap.long_beats.append(max(0, len(index) - samples))
        # A short stream is judged on the beats it delivered, so only an early
        # tlast makes it misaligned.
        tlast = beats["tlast"][index[:samples]]
        if len(tlast) < samples:
            if tlast.any():
                cap.misaligned_tlast.append(x)
        elif not tlast[-1] or tlast[:-1].any():
            cap.misaligned_tlast.append(x)

        # late
        late_edge = open_cycle + timing["late_window"]
        if len(index) == 0:
            if end > late_edge + margin:
                cap.late.append(x)
            elif end >= late_edge - margin:
                hazards.append(f"late window meets the close on stream {x}")
        else:
            first = int(beats["cycle"][lo])
            if first > late_edge + margin:
                cap.late.append(x)
            elif first >= late_edge - margin:
                hazards.append(f"first beat at the late window of stream {x}")

    # skew
    seen = [f for f in cap.first if f is not None]
    if seen:
        earliest = min(seen)
        for x, first in enumerate(cap.first):
            if first is None:
                continue
            gap = first - earliest
            if gap > timing["skew_window"] + margin:
                cap.misaligned_skew.append(x)
            elif gap >= timing["skew_window"] - margin and gap > 0:
                hazards.append(f"skew at the window on stream {x}")
    cap.hazards = hazards
    return cap
