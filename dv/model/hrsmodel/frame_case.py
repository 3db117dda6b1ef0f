# ----------------------------------------------------------------------------
# frame_case.py : frame processor case builder and case folder writer
# ----------------------------------------------------------------------------

import json
import os

import numpy as np

from . import frame as F
from .frame_top import OFFSETS, Replay

POLL_MIN = 20000
STATUS_SYNC_MASK = 0x771


def peak_bits(values):
    """Smallest L with every value in -2^L to 2^L - 1."""
    values = np.asarray(values, dtype=np.int64)
    if values.size == 0:
        return 0
    folded = np.where(values < 0, -values - 1, values)
    return int(folded.max()).bit_length()


def slot_word(table):
    return sum((int(x) & 0xF) << (4 * t) for t, x in enumerate(table))


def job_cycles(build, chirps, rows, log2nd, latency=2, blocks=1):
    """Rough job time in cycles, for poll limits only; blocks is T in TDM mode."""
    spec = F.FRAME_BUILDS[build]
    channels, lanes = spec["channels"] * blocks, spec["lanes"]
    g = F.tile_bins(chirps, build)
    bursts = chirps * spec["channels"] * -(-rows // g)
    beats = chirps * spec["channels"] * -(-rows // 4)
    fetch = max(beats, bursts * latency / 64) + chirps * 2 + latency
    doppler = (1 << log2nd) * channels * rows / lanes
    return int(max(fetch, doppler) + chirps * spec["channels"] * g / 4 + 2000)


class FrameCase:
    """Program, memory image and model of one case, built step by step."""

    def __init__(self, name, seed, build):
        self.name = name
        self.seed = seed
        self.build = build
        self.spec = F.FRAME_BUILDS[build]
        self.channels = self.spec["channels"]
        self.mem = F.Memory()
        self.lines = []
        self.replay = Replay(build, self.mem)
        self.top = self.replay.top
        self.figures = []
        self.float_windows = {}
        self.notes = []
        self.staged = {}
        self.resets = 0
        self.range_timing = []

    # ========================================================================
    # Program
    # ========================================================================

    def emit(self, text):
        self.lines.append(text)
        if text.startswith("#@"):
            words = text[2:].split()
            words[0] = "@" + words[0]
        else:
            words = text.split("#", 1)[0].split()
        if words:
            self.replay.step(len(self.lines), words)

    def comment(self, text):
        self.lines.append(f"# {text}")

    def reg(self, name):
        return OFFSETS[name] if isinstance(name, str) else name

    def write(self, name, data):
        self.emit(f"write 0x{self.reg(name):03x} 0x{data & F.MASK32:08x}")
        return self.replay.expect[-1]["slverr"]

    def read(self, name):
        self.emit(f"read 0x{self.reg(name):03x}")
        return self.replay.expect[-1]["data"]

    def poll(self, name, mask, value, timeout):
        self.emit(f"poll 0x{self.reg(name):03x} 0x{mask:08x} 0x{value:08x} {int(timeout)}")

    def idle(self, cycles):
        self.emit(f"idle {int(cycles)}")

    def range_done(self, frame):
        self.emit(f"range_done 0x{frame & F.MASK32:08x}")

    def range_active(self, level):
        self.emit(f"range_active {int(level)}")

    def range_wait(self, event):
        self.emit(f"range_wait {event}")

    def range_fall_after(self, cycles):
        self.emit(f"#@ range_fall_after {int(cycles)}")

    def reset(self, cycles):
        self.resets += 1
        self.mark(f"reset{self.resets}")
        self.emit(f"reset {int(cycles)}")

    def reset_at(self, event, count):
        self.emit(f"reset_at {event} {int(count)}")

    def reset_done(self, event, name):
        self.emit(f"#@ reset_done {event} {name}")
        self.mark(name)

    def settle(self):
        self.emit("#@ settle")

    def mem_stalls(self, channel, percent):
        self.emit(f"mem_stalls {channel} {int(percent)}")

    def read_latency(self, low, high):
        self.emit(f"read_latency {int(low)} {int(high)}")

    def read_error(self, low, high):
        self.emit(f"read_error 0x{low:08x} 0x{high:08x}")

    def write_error(self, low, high):
        self.emit(f"write_error 0x{low:08x} 0x{high:08x}")

    def mark(self, name):
        self.emit(f"mark {name}")

    def wait_irq(self, timeout):
        self.emit(f"wait_irq {int(timeout)}")

    def expect_irq(self):
        self.emit(f"expect_irq {self.top.irq()}")
        return self.replay.expect[-1]["data"]

    # ========================================================================
    # Host sequences
    # ========================================================================

    def sync(self, timeout=POLL_MIN):
        """Waits until every job that can run has completed."""
        self.top.settle()
        value = self.top.status() & STATUS_SYNC_MASK
        self.poll("STATUS", STATUS_SYNC_MASK, value, max(timeout, POLL_MIN))

    def load_window(self, bank, values, float_values=None):
        values = np.asarray(values, dtype=np.int64)
        self.write("WIN_ADDR", bank << 12)
        for v in values:
            self.write("WIN_DATA", int(v))
        if float_values is None:
            float_values = values / 2.0 ** F.DWIN_FRAC
        self.float_windows[bank] = [float(v) for v in float_values]

    def stage(self, **fields):
        """Writes the staging registers of a job; fields as in frame.Job."""
        f = dict(self.staged)
        f.update(fields)
        self.staged = f
        table = tuple(f.get("slot_tx", ())) + F.SLOT_TX_RESET[len(f.get("slot_tx", ())):]
        regs = {
            "JOB_CUBE_BASE": f.get("cube_base", 0),
            "JOB_CHIRP_STRIDE": f.get("chirp_stride", 0),
            "JOB_CHAN_STRIDE": f.get("channel_stride", 0),
            "JOB_FRAME": f.get("frame", 0),
            "JOB_EXPECT": ((f.get("profile", 0) & 3) | ((f.get("log2n", 0) & 15) << 4)
                           | ((f.get("samples", 0) & 0xFFF) << 8)
                           | ((f.get("bin_first", 0) & 0x7FF) << 20)),
            "JOB_SIZE": (f.get("chirps", 0) & 0x7FF) | ((f.get("log2nd", 0) & 15) << 16),
            "JOB_BINS": (f.get("offset", 0) & 0x7FF) | ((f.get("rows", 0) & 0xFFF) << 16),
            "JOB_MODE": ((f.get("mode", 0) & 3) | ((f.get("slots", 0) & 15) << 4)
                         | ((f.get("log2b", 0) & 7) << 8) | ((f.get("win_bank", 0) & 1) << 12)
                         | ((f.get("wait", 0) & 1) << 13) | ((f.get("irq", 0) & 1) << 14)),
            "JOB_ROW_BASE": f.get("row_base", 0),
            "JOB_ROW_STRIDE": f.get("row_stride", 0),
            "JOB_POWER_BASE": f.get("power_base", 0),
            "JOB_POWER_STRIDE": f.get("power_stride", 0),
            "JOB_SLOTS0": slot_word(table[:8]),
            "JOB_SLOTS1": slot_word(table[8:]),
        }
        for name, value in regs.items():
            if self._reg_fields(name) & set(fields):
                self.write(name, value)

    @staticmethod
    def _reg_fields(name):
        return {
            "JOB_CUBE_BASE": {"cube_base"}, "JOB_CHIRP_STRIDE": {"chirp_stride"},
            "JOB_CHAN_STRIDE": {"channel_stride"}, "JOB_FRAME": {"frame"},
            "JOB_EXPECT": {"profile", "log2n", "samples", "bin_first"},
            "JOB_SIZE": {"chirps", "log2nd"}, "JOB_BINS": {"offset", "rows"},
            "JOB_MODE": {"mode", "slots", "log2b", "win_bank", "wait", "irq"},
            "JOB_ROW_BASE": {"row_base"}, "JOB_ROW_STRIDE": {"row_stride"},
            "JOB_POWER_BASE": {"power_base"}, "JOB_POWER_STRIDE": {"power_stride"},
            "JOB_SLOTS0": {"slot_tx"}, "JOB_SLOTS1": {"slot_tx"},
        }[name]

    def push(self, job_id):
        return self.write("JOB_PUSH", job_id)

    def job_time(self, latency=2):
        f = self.staged
        blocks = f.get("slots", 1) if f.get("mode", 0) == F.MODE_TDM else 1
        return job_cycles(self.build, max(f.get("chirps", 1), 1), max(f.get("rows", 1), 1),
                          min(max(f.get("log2nd", 4), 4), 9), latency, max(blocks, 1))

    def drain_completions(self, count):
        for _ in range(count):
            for name in ("CPL_JOB", "CPL_FRAME", "CPL_ROWS", "CPL_ERRORS"):
                self.read(name)
            self.write("CPL_POP", 0)

    def drain_log(self, count=None):
        held = self.read("ERR_STATUS") & 0x1F
        for _ in range(held if count is None else count):
            self.read("ERR_HEAD")
            self.read("ERR_DETAIL")
            self.write("ERR_POP", 0)

    def read_counters(self):
        for name in ("CNT_JOBS", "CNT_JOB_REFUSED", "CNT_REJECTED", "CNT_FLUSHED",
                     "CNT_MISSING", "CNT_RRESP", "CNT_BRESP", "CNT_CPL_LOST", "CNT_LOG_LOST"):
            self.read(name)

    def finish(self, clear_irq=True, log_reads=None):
        """Common tail: completions, error log, counters, status and interrupts."""
        self.sync()
        self.drain_completions(len(self.top.cpl_queue) + 1)
        self.drain_log(log_reads)
        self.read_counters()
        self.read("STATUS")
        self.read("IRQ_STATUS")
        self.expect_irq()
        if clear_irq:
            self.write("IRQ_STATUS", 0x3F)
            self.read("ERR_STATUS")
            self.expect_irq()
        self.emit("end")

    # ========================================================================
    # Range cube
    # ========================================================================

    def add_cube(self, rng, base, frame, chirps, data_i, data_q, e_out, profile=0, log2n=10,
                 samples=1000, bin_first=0, channel_stride=None, chirp_stride=None,
                 headers=None, skip=()):
        """Writes a range cube as the range processor does; data (M, C, count).

        headers: per-chirp dict of header fields to override (frame, chirp, profile,
        log2n, samples, count, bin_first, e_out, peak_bits). skip: chirps whose header
        and data are never written.
        """
        data_i = np.asarray(data_i, dtype=np.int64)
        data_q = np.asarray(data_q, dtype=np.int64)
        _, channels, count = data_i.shape
        beats = -(-count // 4)
        channel_stride = channel_stride or beats * F.BEAT
        chirp_stride = chirp_stride or -(-(F.CHIRP_HEADER_BYTES + channels * channel_stride) // 64) * 64
        e_out = np.broadcast_to(np.asarray(e_out, dtype=np.int64), (chirps,))
        for k in range(chirps):
            if k in skip:
                continue
            addr = (base + k * chirp_stride) & F.MASK32
            fields = dict(frame=frame, chirp=k, profile=profile, log2n=log2n, samples=samples,
                          count=count, bin_first=bin_first, e_out=int(e_out[k]),
                          peak_bits=max(peak_bits(data_i[k]), peak_bits(data_q[k])))
            fields.update((headers or {}).get(k, {}))
            words = self.header_words(rng, fields)
            self.mem.write(addr, np.array(words, dtype="<u4").view(np.uint8))
            pad = 4 * beats - count
            for c in range(channels):
                pairs = np.stack([np.pad(data_i[k, c], (0, pad)), np.pad(data_q[k, c], (0, pad))],
                                 axis=-1).astype("<i4")
                self.mem.write((addr + F.CHIRP_HEADER_BYTES + c * channel_stride) & F.MASK32,
                               pairs.view(np.uint8))
        return dict(base=base, chirp_stride=chirp_stride, channel_stride=channel_stride,
                    count=count)

    @staticmethod
    def header_words(rng, f):
        words = [0] * 16
        words[0] = f["frame"] & F.MASK32
        words[1] = ((f["chirp"] & 0xFFFF) | ((f["profile"] & 3) << 16)
                    | (int(rng.integers(0, 4)) << 18) | ((f["log2n"] & 15) << 20)
                    | ((f["e_out"] & 0xFF) << 24))
        words[2] = (f["samples"] & 0xFFF) | ((f["count"] & 0xFFF) << 16)
        words[3] = ((f["bin_first"] & 0x7FF) | (int(rng.integers(0, 8)) << 16)
                    | (int(rng.integers(0, 4)) << 19))
        words[4] = int(rng.integers(0, 1 << 32)) & 0xFFFF0FFF
        words[5] = int(rng.integers(0, 1 << 16))
        words[6] = int(rng.integers(0, 1 << 32))
        words[7] = int(rng.integers(0, 1 << 32)) & 0xFFFF01FF
        for w in range(8, 13):
            words[w] = int(rng.integers(0, 1 << 32))
        words[13] = f["peak_bits"] & 0x3F
        return words

    # ========================================================================
    # Figures
    # ========================================================================

    def figure(self, **spec):
        self.figures.append(spec)

    # ========================================================================
    # Output
    # ========================================================================

    def write_folder(self, out):
        os.makedirs(os.path.join(out, "expected"), exist_ok=True)
        if not self.lines or self.lines[-1] != "end":
            raise ValueError("the program does not end with 'end'")
        self.top.settle()
        with open(os.path.join(out, "program.txt"), "w") as f:
            f.write(f"# {self.name}, seed {self.seed}, {self.build} build\n")
            f.write("# Lines starting with '#@' are model directives, comments to the testbench.\n")
            for line in self.lines:
                f.write(line + "\n")
        F.write_hex(os.path.join(out, "mem_init.hex"), self.mem.beats())
        meta = dict(name=self.name, seed=self.seed, build=self.build, figures=self.figures,
                    float_windows={str(k): v for k, v in self.float_windows.items()},
                    notes=self.notes)
        if self.range_timing:
            meta["range_timing"] = self.range_timing
        with open(os.path.join(out, "expected", "case.json"), "w") as f:
            json.dump(meta, f, indent=1)
        F.write_hex(os.path.join(out, "expected", "mem_final.hex"),
                    sorted(self.top.output.items()))
        with open(os.path.join(out, "expected", "apb.txt"), "w") as f:
            for e in self.replay.expect:
                if e["kind"] == "irq":
                    f.write(f"irq {e['data']}\n")
                else:
                    f.write(f"{e['kind']} {e['addr']:03x} {e['data']:08x} {e['slverr']}\n")
        with open(os.path.join(out, "expected", "axi_reads.txt"), "w") as f:
            for kind, _, reads in self.top.segments:
                for addr, beats in reads:
                    f.write(f"{addr:08x} {beats - 1}{'' if kind == 'full' else ' prefix'}\n")
