# ----------------------------------------------------------------------------
# scenario.py : building blocks shared by the case generators
# ----------------------------------------------------------------------------

import math

import numpy as np

from hrsmodel import regs as R
from hrsmodel.basis import basis_tables, phase_scale
from hrsmodel.frontend import LANES, REF_LANE
from hrsmodel.pool import DECISION_WAIT, DMA_EXTRA, pipeline_cycles
from hrsmodel.top import RELEASE_SLACK

CLK_HZ = 320e6
FS_HZ = 25e6
BEAT_PERIOD = CLK_HZ / FS_HZ          # 12.8 cycles
OPEN_TO_FIRST_BEAT = 24


# ============================================================================
# Register programming
# ============================================================================

def prof_size(samples, log2n, order=3, basis_bank=0, window_bank=0):
    return ((samples & 0xFFF) | (log2n << 12) | (order << 16) | (basis_bank << 20)
            | (window_bank << 21))


def prof_bins(first, count):
    return (first & 0x7FF) | ((count & 0xFFF) << 16)


def write_profile(case, p, samples, log2n, first=0, count=None, curvature=0, order=3,
                  window_bank=0):
    base = R.PROFILE_BASE + 0x40 * p
    count = (1 << log2n) if count is None else count
    case.write(base + 0x00, prof_size(samples, log2n, order, 0, window_bank), label=f"PROF_SIZE{p}")
    case.write(base + 0x04, prof_bins(first, count), label=f"PROF_BINS{p}")
    case.write(base + 0x0C, curvature & 0xFFFFFFFF, label=f"PROF_CURVATURE{p}")


def write_seed(case, p, coef):
    for j, value in enumerate(coef):
        base = R.SEED_BASE + 0x80 * p + 8 * j
        value &= (1 << 48) - 1
        high = value >> 32
        if high & 0x8000:
            high |= 0xFFFF0000
        case.write(base, value & 0xFFFFFFFF, label=f"SEED{p}_E{j}_LO")
        case.write(base + 4, high, label=f"SEED{p}_E{j}_HI")


def write_cond(case, channel, a, b, c, d, gr=1 << 16, gi=0, dc_shift=0):
    base = R.COND_REF if channel == "ref" else R.COND_BASE + 0x20 * channel
    values = [a, b, c, d, gr, gi]
    for k, value in enumerate(values):
        if channel == "ref" and k >= 4:
            continue
        case.write(base + 4 * k, value & 0x3FFFF)
    case.write(base + 0x18, dc_shift & 0xF)


def random_cond(case, rng, channels, dc=True):
    for c in list(range(channels)) + ["ref"]:
        a = int((1 << 16) * (1 + rng.uniform(-0.05, 0.05)))
        d = int((1 << 16) * (1 + rng.uniform(-0.05, 0.05)))
        b = int((1 << 16) * rng.uniform(-0.04, 0.04))
        cc = int((1 << 16) * rng.uniform(-0.04, 0.04))
        phase = rng.uniform(-math.pi, math.pi)
        gain = rng.uniform(0.8, 1.1)
        gr = int(round((1 << 16) * gain * math.cos(phase)))
        gi = int(round((1 << 16) * gain * math.sin(phase)))
        shift = int(rng.integers(6, 12)) if dc else 0
        write_cond(case, c, a, b, cc, d, gr, gi, shift)


def load_window(case, bank, values, start=0):
    case.write(R.WIN_ADDR, (bank << 12) | start, label=f"WIN_ADDR bank {bank}")
    for value in values:
        case.write(R.WIN_DATA, int(value) & 0x3FFFF)


def rect_window(n):
    return np.full(n, 1 << 17, dtype=np.int64)


def hann_window(n):
    k = np.arange(n)
    return np.round((1 << 17) * 0.5 * (1 - np.cos(2 * np.pi * k / n))).astype(np.int64)


def push_desc(case, base, chirp_stride, channel_stride, count, irq=False, refused=False):
    case.write(R.DESC_BASE, base, label="DESC_BASE")
    case.write(R.DESC_CSTRIDE, chirp_stride, label="DESC_CSTRIDE")
    case.write(R.DESC_HSTRIDE, channel_stride, label="DESC_HSTRIDE")
    case.write(R.DESC_PUSH, (count & 0xFFFF) | (int(irq) << 16), refused=refused,
               label="DESC_PUSH")


def layout(channels, kept, pad=0):
    """Channel and chirp strides for kept bins per channel."""
    hstride = ((kept * 8 + 31) // 32) * 32 + pad
    cstride = ((64 + channels * hstride + 63) // 64) * 64
    return cstride, hstride


# ============================================================================
# Beat data
# ============================================================================

def tone_samples(rng, samples, lanes, amplitude=0.4, tones=3, noise=30.0, freqs=None,
                 offset=0):
    """int16 I and Q (samples, lanes): a few tones per lane plus noise."""
    n = np.arange(samples)[:, None]
    out = np.zeros((samples, lanes), dtype=complex)
    for _ in range(tones):
        f = rng.uniform(-0.45, 0.45, size=lanes) if freqs is None else freqs
        ph = rng.uniform(0, 2 * np.pi, size=lanes)
        amp = amplitude * 32767 / tones * rng.uniform(0.3, 1.0, size=lanes)
        out += amp * np.exp(1j * (2 * np.pi * f * (n + offset) + ph))
    out += noise * (rng.standard_normal(out.shape) + 1j * rng.standard_normal(out.shape))
    out += rng.uniform(-400, 400, size=lanes) + 1j * rng.uniform(-400, 400, size=lanes)
    i = np.clip(np.round(out.real), -32766, 32766).astype(np.int64)
    q = np.clip(np.round(out.imag), -32766, 32766).astype(np.int64)
    return i, q


def beat_cycles(start, period, count):
    return (start + np.floor(np.arange(count) * period)).astype(np.int64)


def add_chirp(case, rng, open_cycle, samples, period=BEAT_PERIOD, skew=None, data=None,
              extra=0, tlast_at=None, beats=None, start_delay=OPEN_TO_FIRST_BEAT,
              reference=False):
    """Beats of one chirp on every stream. Returns the cycle of the last beat.

    The reference lane is silent unless reference is set, because a fit over
    basis words that the host never wrote depends on the RAM's start values.
    """
    last = 0
    streams = case.build["streams"]
    for x in range(streams):
        count = samples + extra if beats is None else beats[x]
        delay = start_delay + (0 if skew is None else skew[x])
        cycles = beat_cycles(open_cycle + delay, period, count)
        if data is not None:
            i, q = data[x]
            i, q = i[:count], q[:count]
        else:
            i, q = tone_samples(rng, count, LANES)
        if x == 0 and not reference:
            i, q = i.copy(), q.copy()
            i[:, REF_LANE] = 0
            q[:, REF_LANE] = 0
        tlast = np.zeros(count, dtype=bool)
        at = samples - 1 if tlast_at is None else tlast_at[x]
        if at is not None and 0 <= at < count:
            tlast[at] = True
        case.beats(x, cycles, i, q, tlast)
        if count:
            last = max(last, int(cycles[-1]))
    return last


# ============================================================================
# Host program and chirp trains
# ============================================================================

FIRST_FRAME = 0
POLL_MAX = 400000
GUARD = 32


def backend_cycles(case, log2n):
    groups = case.build["channels"] // case.build["lanes"]
    return int(groups * (1 << log2n) * 1.25) + 800


def enable(case):
    case.write(R.CTRL, 1, label="CTRL.ENABLE")


def read_counters(case):
    for name in R.COUNTERS:
        case.read(R.COUNTER_OFFSET[name], label=name)
    case.read(R.FRAME_NUMBER, label="FRAME_NUMBER")
    case.read(R.IRQ_STATUS, label="IRQ_STATUS")
    case.read(R.ERR_STATUS, label="ERR_STATUS")


def drain_completions(case, frames):
    for frame in frames:
        case.poll(R.STATUS, 0x400, 0x400, POLL_MAX, 0, label=f"completion of frame {frame}")
        case.read(R.CPL_FRAME, label="CPL_FRAME")
        case.read(R.CPL_COUNTS, label="CPL_COUNTS")
        case.read(R.CPL_ERRORS, label="CPL_ERRORS")
        case.write(R.CPL_POP, 1, label="CPL_POP")


def finish_case(case, frames):
    """Drain the completions of frames, read the counters and end the program."""
    drain_completions(case, frames)
    read_counters(case)
    case.drain_marker(final=True)
    case.end()


def bank_release_cycles(case, log2n):
    """Cycles after a chirp's last beat until its table banks are surely free.

    The chirp is taken to wait for no other, and the time is the model's
    latest estimate of its header write with the slack the model allows.
    """
    n = 1 << log2n
    nmax = 1 << case.build["log2_nmax"]
    groups = case.build["channels"] // case.build["lanes"]
    header = (GUARD + DECISION_WAIT + groups * n + pipeline_cycles(n, nmax) + DMA_EXTRA
              + case.build["channels"] * n // 4)
    return header + RELEASE_SLACK + 500


def size_change_spacing(n):
    """Room left after a chirp of n samples when the next one has another N.

    It keeps the older cases clear of the range FFT at a size change, so they
    hold whether the back end drains at a size change or keeps the gap of
    3 (N1 - N2) advances.
    """
    return 7 * n + 600


def chirp_train(case, rng, start, plan, period=BEAT_PERIOD, gap=200):
    """Pulses and beats of a list of chirps; returns the cycle after the last."""
    t = start
    for item in plan:
        frame = item.get("frame", False)
        case.pulse(t, int(frame), 1, item.get("profile", 0))
        samples = item["samples"]
        last = add_chirp(case, rng, t, samples, period=item.get("period", period),
                         data=item.get("data"), skew=item.get("skew"),
                         reference=item.get("reference", False), beats=item.get("beats"),
                         tlast_at=item.get("tlast_at"))
        item["open"] = t
        item["last"] = last
        after = max(last + GUARD + gap, t + backend_cycles(case, item["log2n"]))

        # spacing at a change of N
        previous = getattr(case, "last_log2n", None)
        if previous is not None and previous != item["log2n"]:
            after += size_change_spacing(1 << previous)
        case.last_log2n = item["log2n"]
        t = after if "next" not in item else t + item["next"]
    return t


# ============================================================================
# Estimator tables and profile
# ============================================================================

def set_loaded(case, bank, loaded=True, refused=False, label=""):
    """Write BASIS_LOADED with one bank's bit changed and the other kept.

    The case keeps the bits it expects, cleared by its own table writes
    and resets, so the other bank is written with the value it holds.
    """
    bits = (case.basis_loaded & ~(1 << bank)) | (int(loaded) << bank)
    case.write(R.BASIS_LOADED, bits, refused=refused,
               label=label or f"BASIS_LOADED bank {bank} {'set' if loaded else 'cleared'}")
    if not refused:
        case.basis_loaded = bits


def table_written(case, bank):
    """Note a carried-out BASIS_DATA write, which clears the bank's LOADED bit."""
    case.basis_loaded &= ~(1 << bank)


def load_basis(case, bank, samples, log2n, loaded=True, zero_matrix=False):
    """Basis and matrix of one bank for S samples and N = 2^log2n, then LOADED.

    With zero_matrix the shifts and matrix entries are written as zeros, so
    every fit on the bank gives E = 0."""
    values, matrix, shifts = basis_tables(samples, log2n)
    if zero_matrix:
        shifts = [0] * 9
        matrix = [[0] * 8 for _ in range(9)]
    table_written(case, bank)
    case.write(R.BASIS_ADDR, bank << R.BASIS_BANK_BIT, label=f"BASIS_ADDR bank {bank}")
    for n in range(samples):
        for k in range(8):
            case.write(R.BASIS_DATA, int(values[n, k]) & 0x3FFFF)
    case.write(R.BASIS_ADDR, (1 << R.BASIS_MATRIX_BIT) | (bank << R.BASIS_BANK_BIT),
               label=f"BASIS_ADDR matrix bank {bank}")
    for j in range(9):
        case.write(R.BASIS_DATA, shifts[j] & 0x3F, label=f"SH_{j}")
        for k in range(1, 8):
            case.write(R.BASIS_DATA, matrix[j][k] & 0x3FFFF)
    if loaded:
        set_loaded(case, bank)
    return values, matrix, shifts


def write_fit(case, p, ref_step=0, jump_limit=0x40, hold_limit=0x10, residual_limit=0xFFFFFFFF,
              gate_limit=0xFFFFFFFF, track_shift=2, plaus_limit=4, scale=0):
    base = R.PROFILE_BASE + 0x40 * p
    case.write(base + 0x08, ref_step & 0xFFFFFFFF, label=f"PROF_REF_STEP{p}")
    case.write(base + 0x18, (jump_limit & 0xFFFF) | ((hold_limit & 0xFFFF) << 16),
               label=f"PROF_FIT0{p}")
    case.write(base + 0x1C, residual_limit & 0xFFFFFFFF, label=f"PROF_FIT1{p}")
    case.write(base + 0x20, gate_limit & 0xFFFFFFFF, label=f"PROF_FIT2{p}")
    case.write(base + 0x24, (track_shift & 0xF) | ((plaus_limit & 0xFF) << 8),
               label=f"PROF_FIT3{p}")
    case.write(base + 0x28, scale & 0xFFFFFFFF, label=f"PROF_SCALE{p}")


def write_size(case, p, samples, log2n, order, basis_bank=0, window_bank=0):
    case.write(R.PROFILE_BASE + 0x40 * p, prof_size(samples, log2n, order, basis_bank,
                                                    window_bank), label=f"PROF_SIZE{p}")


def window_padded(samples, n):
    """Hann window over the S stored samples, zero from sample S on."""
    out = np.zeros(n, dtype=np.int64)
    out[:samples] = hann_window(samples)
    return out


# ============================================================================
# Delay-line scene
# ============================================================================

class Scene:
    """An FMCW chirp with a phase error e(n), its reference and its targets.

    The reference lane carries the transmit chirp beaten against itself
    through a delay line of ref_delay sample periods, so its phase is the
    nominal step times n plus e(n) - e(n - ref_delay). A target at a delay of
    T sample periods beats at f = -kT and carries e(n) - e(n - T).
    """

    def __init__(self, bandwidth, ramp_samples, ref_delay, log2n):
        self.size = 1 << log2n
        self.slope = bandwidth / (FS_HZ * ramp_samples)
        self.curvature_turns = 1.0 / (2 * self.slope)
        self.ref_delay = ref_delay
        self.ref_step = int(round(-self.slope * ref_delay * 2 ** 32))
        self.poly = [0.0]

    @property
    def curvature(self):
        return int(round(self.curvature_turns * 2 ** 16))

    @property
    def scale(self):
        return phase_scale(self.ref_delay)

    def random_error(self, rng, peak_rad, samples, orders=(3, 7)):
        low, high = orders
        poly = [0.0] * low + list(rng.uniform(-1, 1, high - low + 1))
        self.set_error(poly, peak_rad, samples)
        return self.poly

    def set_error(self, poly, peak_rad, samples):
        x = np.arange(samples) / self.size
        peak = np.abs(np.polyval(poly[::-1], x)).max()
        self.poly = [p * (peak_rad / (2 * math.pi)) / peak for p in poly]

    def error(self, n):
        """e(n) in turns."""
        return np.polyval(self.poly[::-1], np.asarray(n, dtype=np.float64) / self.size)

    def delay_of(self, beat):
        return abs(beat) / self.slope

    def reference(self, rng, samples, phase0, amplitude=16000.0, noise=2.0):
        n = np.arange(samples)
        turns = (self.ref_step / 2 ** 32) * n + self.error(n) - self.error(n - self.ref_delay)
        return amplitude * np.exp(2j * np.pi * (turns + phase0)) + _noise(rng, samples, noise)

    def target(self, rng, samples, beat, phase0, amplitude, noise=0.0):
        n = np.arange(samples)
        turns = beat * n + self.error(n) - self.error(n - self.delay_of(beat))
        return amplitude * np.exp(2j * np.pi * (turns + phase0)) + _noise(rng, samples, noise)

    def chirp_data(self, rng, channels, samples, reference, beats=None, amplitude=8000.0,
                   noise=20.0):
        """Beats of every stream, receive targets on lanes 0 to 3, reference on lane 4."""
        lanes = np.zeros((channels + 1, samples), dtype=complex)
        for c in range(channels):
            beat = rng.uniform(-0.4, 0.4) if beats is None else beats[c]
            lanes[c] = self.target(rng, samples, beat, rng.uniform(), amplitude, noise)
        lanes[channels] = reference
        return stream_data(lanes, channels)


def _noise(rng, samples, rms):
    if not rms:
        return np.zeros(samples, dtype=complex)
    return rms * (rng.standard_normal(samples) + 1j * rng.standard_normal(samples))


def to_int16(values):
    i = np.clip(np.round(values.real), -32768, 32767).astype(np.int64)
    q = np.clip(np.round(values.imag), -32768, 32767).astype(np.int64)
    return i, q


def stream_data(lanes, channels):
    """(channels + 1, S) complex lanes, the last the reference, to per-stream beats."""
    i, q = to_int16(lanes)
    out = []
    for x in range(channels // 4):
        pick = list(range(4 * x, 4 * x + 4)) + [channels]
        out.append((i[pick].T.copy(), q[pick].T.copy()))
    return out
