# ----------------------------------------------------------------------------
# pool.py : chirp-buffer pool and back-end read estimate
# ----------------------------------------------------------------------------

import numpy as np

DECISION_WAIT = 256
ENTRIES = 4
POOL_MARGIN = 500
SURE_MARGIN = 2
DMA_EXTRA = 1500


def pipeline_cycles(n, nmax):
    """Advances from a chirp's last group read to its last bin leaving the range FFT.

    Every engine delays a block by the butterfly stages of N_MAX plus a reorder
    of N, and the last block takes N more advances to leave. The constant
    covers the rotations, the deskew and the window, with room to spare.
    """
    return 3 * (nmax + n) + n + 600


class PoolEstimate:
    """Entries, pool room and read times of the chirps stored since the last reset.

    Two schedules are kept. The early one takes no decision wait and no memory
    hold, and decides only what is certain (a chirp that surely finds every
    entry held, or surely overruns the pool). The late one takes the full decision wait and freezes the
    back end through every memory hold, and every hazard is judged against it
    with POOL_MARGIN to spare. Back-end slots are not modelled.
    """

    def __init__(self, build, holds):
        self.groups = build["channels"] // build["lanes"]
        self.channels = build["channels"]
        self.nmax = 1 << build["log2_nmax"]
        self.capacity = 2 * self.nmax
        self.holds = sorted((start, start + length) for start, length in holds)
        self.reset(-1)

    def reset(self, time):
        self.chirps = []
        self.last_n = None
        self.early_free = time
        self.late_free = time

    # ========================================================================
    # Back-end time
    # ========================================================================

    def advance(self, start, cycles):
        """Cycle at which the back end has made cycles advances from start.

        The back end is taken as frozen for the whole of every memory hold.
        """
        time, left = start, cycles
        for low, high in self.holds:
            if high <= time:
                continue
            if low >= time + left:
                break
            if low > time:
                left -= low - time
            time = high
        return time + left

    # ========================================================================
    # Open of a chirp that is to be stored
    # ========================================================================

    def entries_held(self, cycle, margin=POOL_MARGIN):
        """Entries surely held and perhaps held at cycle."""
        sure = sum(1 for c in self.chirps
                   if not c["may_drop"] and c["open"] < cycle
                   and c["early_end"] > cycle + SURE_MARGIN)
        maybe = sum(1 for c in self.chirps if c["late_end"] + margin > cycle)
        return sure, maybe

    def arrivals(self, rec, streams):
        """Cycle by which each stored sample index has reached its channel on some stream."""
        cap = rec["capture"]
        times = None
        for x, index in enumerate(cap.beat_index):
            cycles = np.asarray(streams[x]["cycle"])[index[:rec["samples"]]]
            if times is None:
                times = cycles.copy()
            else:
                length = max(len(times), len(cycles))
                merged = np.full(length, np.iinfo(np.int64).max, dtype=np.int64)
                merged[:len(times)] = times
                merged[:len(cycles)] = np.minimum(merged[:len(cycles)], cycles)
                times = merged
        return np.sort(times) if times is not None else np.zeros(0, dtype=np.int64)

    def held(self, time, margin):
        """Samples held per channel at time by the chirps stored before.

        A sample that arrives in the cycle in which a chirp's room is freed is
        counted with that chirp still held.
        """
        return sum(c["room"] for c in self.chirps if c["late_end"] + margin >= time)

    def written_after(self, start, rec):
        """Estimated header write of a chirp whose read starts at start."""
        n = 1 << rec["log2n"]
        end = self.advance(start, self.groups * n)
        leave = self.advance(end, pipeline_cycles(n, self.nmax))
        return end, self.advance(leave, DMA_EXTRA + self.channels * ((rec["kept"] + 3) // 4))

    def skip(self, rec):
        """A chirp left out of the schedule, with a write estimate as if read last."""
        start = max(rec["close"] + DECISION_WAIT, self.late_free)
        rec["read_end"], rec["done_estimate"] = self.written_after(start, rec)

    def sure_overrun(self, arrival):
        """True when some sample must find the pool full, even in the early schedule."""
        held = [c for c in self.chirps if not c["may_drop"] and c["room"]]
        for index, time in enumerate(arrival):
            mine = 2 * ((index + 2) // 2)
            kept = sum(c["room"] for c in held if c["early_end"] > time + SURE_MARGIN)
            if kept + mine > self.capacity:
                return True
        return False

    def store(self, rec, streams, may_drop):
        """Account a chirp that found an entry. Returns the hazards it raises.

        A chirp that surely overruns the pool is marked so and keeps its entry
        only until its fit decision, without room or a read.
        """
        hazards = []
        arrival = self.arrivals(rec, streams)
        stored = len(arrival)
        room = 2 * ((stored + 1) // 2)
        open_cycle, close = rec["open"], rec["close"]
        if not may_drop and self.sure_overrun(arrival):
            self.chirps.append(dict(open=open_cycle, close=close, room=0, may_drop=False,
                                    early_end=close, late_end=close + DECISION_WAIT))
            rec["overrun"] = True
            rec["read_end"] = close
            rec["done_estimate"] = close + DECISION_WAIT
            return hazards

        def occupancy(time, margin, rounded):
            count = int(np.searchsorted(arrival, time, side="right"))
            mine = 2 * ((count + 1) // 2) if rounded else count
            return self.held(time, margin) + mine

        def checkpoints(margin):
            points = [close]
            for c in self.chirps:
                free = c["late_end"] + margin
                if open_cycle < free <= close:
                    points.append(free)
            return points

        worst = max(occupancy(t, POOL_MARGIN, True) for t in checkpoints(POOL_MARGIN))
        if worst > self.capacity and not may_drop:
            hazards.append(f"may overrun the chirp buffer ({worst} of {self.capacity} samples)")
        peak = max(occupancy(t, 0, False) for t in checkpoints(0))

        # read schedule
        n = 1 << rec["log2n"]
        gap = 3 * max(0, self.last_n - n) if self.last_n is not None else 0
        early_start = max(close, self.early_free + gap)
        early_end = early_start + self.groups * n
        late_start = max(close + DECISION_WAIT, self.advance(self.late_free, gap))
        late_end, header = self.written_after(late_start, rec)
        self.early_free, self.late_free, self.last_n = early_end, late_end, n

        self.chirps.append(dict(open=open_cycle, close=close, room=room, may_drop=may_drop,
                                early_end=early_end, late_end=late_end))
        rec["read_start"] = late_start
        rec["read_end"] = late_end
        rec["done_estimate"] = header
        rec["pool_peak"] = peak
        rec["read_wait"] = late_start - close - DECISION_WAIT
        return hazards
