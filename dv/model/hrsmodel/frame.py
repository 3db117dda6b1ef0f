# ----------------------------------------------------------------------------
# frame.py : frame processor jobs, numerics and memory
# ----------------------------------------------------------------------------

from dataclasses import dataclass, field

import numpy as np

from .fft import fft_core
from .numerics import bitlen, rnd, sat, sincos_direct

# ============================================================================
# Builds and widths
# ============================================================================

FRAME_BUILDS = {
    "large": dict(name="large", channels=16, lanes=2, tile_half=32768, words_per_bin=8192,
                  words_per_row=8192),
    "small": dict(name="small", channels=4, lanes=1, tile_half=8192, words_per_bin=2048,
                  words_per_row=2048),
}

LOG2_NDMIN = 4
LOG2_NDMAX = 9
MAX_ROWS = 2048
MAX_TILE_BINS = 64
TILE_ALIGN = 22
W_TILE = 24
DWIN_FRAC = 17
W_DIN = 25
W_DOUT = 32
R_D = W_DIN + LOG2_NDMAX - W_DOUT
POWER_MANT_W = 22
SHIFT_ZERO = 33
SHIFT_LEFT_MAX = 24          # a non-zero word shifted this far saturates
MAX_SLOTS = 12
MAX_LOG2B = 4
COUNT_MAX = 65535

BEAT = 32
CHIRP_HEADER_BYTES = 64
ROW_HEADER_BYTES = 32
BOUNDARY = 4096
MAX_BURST = 16
MASK32 = (1 << 32) - 1

MODE_PLAIN = 0
MODE_TDM = 1
MODE_DDMA = 2
MIN_LOG2B = 1
SLOT_TX_RESET = tuple(range(MAX_SLOTS))

# TDM rotation, RECIP[T] = rnd_away(2^24 / T) as the datasheet lists it
RECIP = [0, 16777216, 8388608, 5592405, 4194304, 3355443, 2796203, 2396745, 2097152,
         1864135, 1677722, 1525201, 1398101]
RECIP_FRAC = 24
ROT_FRAC = 16

# Rejection cause bits
DOPPLER_SIZE = 0
MODE = 1
CHIRPS = 2
WORDS = 3
ROWS = 4
OFFSET = 5
SLOTS = 6

# Completion status
DONE = 0
REJECTED = 1
FLUSHED = 2


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


# ============================================================================
# Memory
# ============================================================================

class Memory:
    """Sparse byte memory in 4 KB pages, addresses modulo 2^32."""

    def __init__(self):
        self.pages = {}

    def _page(self, index, create):
        page = self.pages.get(index)
        if page is None and create:
            page = np.zeros(BOUNDARY, dtype=np.uint8)
            self.pages[index] = page
        return page

    def read(self, addr, count):
        out = np.zeros(count, dtype=np.uint8)
        done = 0
        while done < count:
            at = (addr + done) & MASK32
            offset = at % BOUNDARY
            take = min(count - done, BOUNDARY - offset)
            page = self._page(at // BOUNDARY, False)
            if page is not None:
                out[done:done + take] = page[offset:offset + take]
            done += take
        return out

    def write(self, addr, data):
        data = np.asarray(data, dtype=np.uint8).ravel()
        done = 0
        while done < len(data):
            at = (addr + done) & MASK32
            offset = at % BOUNDARY
            take = min(len(data) - done, BOUNDARY - offset)
            self._page(at // BOUNDARY, True)[offset:offset + take] = data[done:done + take]
            done += take

    def words(self, addr, count):
        return self.read(addr, 4 * count).view("<u4").astype(np.int64)

    def beats(self):
        """Every non-zero beat as (address, 32 bytes), sorted by address."""
        out = []
        for index in sorted(self.pages):
            rows = self.pages[index].reshape(-1, BEAT)
            for beat in np.flatnonzero(rows.any(axis=1)):
                out.append((index * BOUNDARY + int(beat) * BEAT, rows[beat]))
        return out


def beat_hex(data):
    return bytes(np.asarray(data, dtype=np.uint8)[::-1]).hex()


def hex_beat(text):
    raw = bytes.fromhex(text)
    if len(raw) != BEAT:
        raise ValueError(f"beat of {len(raw)} bytes")
    return np.frombuffer(raw[::-1], dtype=np.uint8).copy()


def write_hex(path, beats):
    with open(path, "w") as f:
        for addr, data in beats:
            f.write(f"{addr:08x} {beat_hex(data)}\n")


def read_hex(path):
    beats = {}
    with open(path) as f:
        for number, line in enumerate(f, 1):
            text = line.split("#", 1)[0].strip()
            if not text:
                continue
            parts = text.split()
            if len(parts) != 2 or len(parts[1]) != 2 * BEAT:
                raise ValueError(f"{path}:{number}: cannot parse '{line.strip()}'")
            addr = int(parts[0], 16)
            if addr % BEAT:
                raise ValueError(f"{path}:{number}: address {addr:08x} not beat aligned")
            beats[addr] = hex_beat(parts[1])
    return beats


def memory_from_beats(beats):
    mem = Memory()
    for addr, data in beats.items():
        mem.write(addr, data)
    return mem


# ============================================================================
# Bursts
# ============================================================================

def split_burst(addr, beats):
    """Bursts of one region, split at 4 KB boundaries and at 16 beats."""
    out = []
    while beats > 0:
        room = (BOUNDARY - addr % BOUNDARY) // BEAT
        take = min(beats, room, MAX_BURST)
        out.append((addr, take))
        addr = (addr + take * BEAT) & MASK32
        beats -= take
    return out


def in_ranges(addr, ranges):
    return any(lo <= addr < hi for lo, hi in ranges)


# ============================================================================
# Job descriptor
# ============================================================================

@dataclass
class Job:
    id: int
    cube_base: int
    chirp_stride: int
    channel_stride: int
    frame: int
    profile: int
    log2n: int
    samples: int
    bin_first: int
    chirps: int
    log2nd: int
    offset: int
    rows: int
    mode: int
    slots: int
    log2b: int
    win_bank: int
    wait: int
    irq: int
    row_base: int
    row_stride: int
    power_base: int
    power_stride: int
    slot_tx: tuple = SLOT_TX_RESET
    seq: int = 0

    @classmethod
    def from_regs(cls, regs, job_id, seq=0):
        expect = regs["JOB_EXPECT"]
        size = regs["JOB_SIZE"]
        bins = regs["JOB_BINS"]
        mode = regs["JOB_MODE"]
        table = regs.get("JOB_SLOTS0", 0x76543210) | (regs.get("JOB_SLOTS1", 0xBA98) << 32)
        return cls(
            id=job_id & 0xFFFF,
            cube_base=regs["JOB_CUBE_BASE"] & ~0x3F & MASK32,
            chirp_stride=regs["JOB_CHIRP_STRIDE"] & ~0x3F & MASK32,
            channel_stride=regs["JOB_CHAN_STRIDE"] & ~0x1F & MASK32,
            frame=regs["JOB_FRAME"] & MASK32,
            profile=expect & 0x3,
            log2n=(expect >> 4) & 0xF,
            samples=(expect >> 8) & 0xFFF,
            bin_first=(expect >> 20) & 0x7FF,
            chirps=size & 0x7FF,
            log2nd=(size >> 16) & 0xF,
            offset=bins & 0x7FF,
            rows=(bins >> 16) & 0xFFF,
            mode=mode & 0x3,
            slots=(mode >> 4) & 0xF,
            log2b=(mode >> 8) & 0x7,
            win_bank=(mode >> 12) & 1,
            wait=(mode >> 13) & 1,
            irq=(mode >> 14) & 1,
            row_base=regs["JOB_ROW_BASE"] & ~0x1F & MASK32,
            row_stride=regs["JOB_ROW_STRIDE"] & ~0x1F & MASK32,
            power_base=regs["JOB_POWER_BASE"] & ~0x1F & MASK32,
            power_stride=regs["JOB_POWER_STRIDE"] & ~0x1F & MASK32,
            slot_tx=tuple((table >> (4 * t)) & 0xF for t in range(MAX_SLOTS)),
            seq=seq)

    @property
    def doppler(self):
        return 1 << self.log2nd


@dataclass
class Shape:
    virtual: int         # V, words in a cell
    fft_words: int       # V_FFT
    cells: int           # N_c
    slot_chirps: int     # M_s
    blocks: int          # slots transformed apart, T in TDM mode, else 1
    bands: int           # B in DDMA mode, else 1


def job_shape(job, build):
    """Counts of section 2.2 from the job's fields as written, legal or not."""
    channels = FRAME_BUILDS[build]["channels"]
    nd, m, t = job.doppler, job.chirps, job.slots
    if job.mode == MODE_TDM:
        return Shape(t * channels, t * channels, nd, m // t if t else 0, t, 1)
    if job.mode == MODE_DDMA:
        bands = 1 << job.log2b
        return Shape(t * channels, channels, max(nd // bands, 0), m, 1, bands)
    return Shape(channels, channels, nd, m, 1, 1)


def slots_bad(job):
    t = job.slots
    if not 1 <= t <= MAX_SLOTS:
        return True
    table = job.slot_tx[:t]
    if any(x >= t for x in table) or len(set(table)) != t:
        return True
    if job.mode == MODE_DDMA:
        return not MIN_LOG2B <= job.log2b <= MAX_LOG2B or t >= 1 << job.log2b
    return False


def reject_causes(job, build):
    limits = FRAME_BUILDS[build]
    channels = limits["channels"]
    shape = job_shape(job, build)
    m, nd, t = job.chirps, job.doppler, job.slots
    causes = 0
    if not LOG2_NDMIN <= job.log2nd <= LOG2_NDMAX:
        causes |= 1 << DOPPLER_SIZE
    if job.mode == 3:
        causes |= 1 << MODE
    if job.mode == MODE_TDM:
        if m == 0 or (1 <= t <= MAX_SLOTS and (m % t or m // t > nd)):
            causes |= 1 << CHIRPS
    elif job.mode == MODE_DDMA:
        if m != nd:
            causes |= 1 << CHIRPS
    elif m == 0 or m > nd:
        causes |= 1 << CHIRPS
    if (m * channels > limits["words_per_bin"]
            or nd * shape.fft_words > limits["words_per_row"]):
        causes |= 1 << WORDS
    if job.rows == 0 or job.rows > MAX_ROWS:
        causes |= 1 << ROWS
    if job.offset % 4:
        causes |= 1 << OFFSET
    if job.mode in (MODE_TDM, MODE_DDMA) and slots_bad(job):
        causes |= 1 << SLOTS
    return causes


def tile_bins(chirps, build):
    """G, the largest multiple of 4 with G x M x C within a tile half, at most 64."""
    limits = FRAME_BUILDS[build]
    per_bin = chirps * limits["channels"]
    return min(MAX_TILE_BINS, 4 * (limits["tile_half"] // (4 * per_bin)))


def serial_at_or_past(last, frame):
    return ((last - frame) & MASK32) < (1 << 31)


# ============================================================================
# Chirp headers
# ============================================================================

def parse_header(words):
    w = [int(x) for x in words]
    return dict(
        frame=w[0],
        chirp=w[1] & 0xFFFF,
        profile=(w[1] >> 16) & 0x3,
        log2n=(w[1] >> 20) & 0xF,
        e_out=signed(w[1] >> 24, 8),
        samples=w[2] & 0xFFF,
        count=(w[2] >> 16) & 0xFFF,
        bin_first=w[3] & 0x7FF,
        peak_bits=w[13] & 0x3F)


def chirp_used(job, k, header):
    return (header["frame"] == job.frame
            and header["chirp"] == k
            and header["profile"] == job.profile
            and header["log2n"] == job.log2n
            and header["samples"] == job.samples
            and header["bin_first"] == job.bin_first
            and header["count"] >= job.offset + job.rows)


def frame_exponent(used, headers):
    peaks = [h["peak_bits"] + h["e_out"] for u, h in zip(used, headers) if u]
    return max(peaks) - TILE_ALIGN if peaks else 0


def align(words, shift):
    """a = sat(rnd(w, s), 24): zero when s >= 33, a left shift when s < 0."""
    shift = np.asarray(shift, dtype=np.int64)
    out = rnd(words, np.clip(shift, -SHIFT_LEFT_MAX, SHIFT_ZERO - 1))
    return sat(np.where(shift >= SHIFT_ZERO, 0, out), W_TILE)


def bin_norm(peak_value):
    peak_value = np.asarray(peak_value, dtype=np.int64)
    small = (peak_value > 0) & (peak_value < (1 << TILE_ALIGN))
    return np.where(small, TILE_ALIGN - bitlen(peak_value), 0)


def power_word(total, band=0):
    """Power word of exact sums (Python integers, they can pass 2^64)."""
    def one(value, band):
        value = int(value)
        pe = max(value.bit_length() - POWER_MANT_W, 0)
        return (pe << 26) | ((value >> pe) << 4) | (int(band) & 0xF)
    total = np.asarray(total, dtype=object)
    if total.ndim == 0 and np.ndim(band) == 0:
        return np.int64(one(total, band))
    return np.vectorize(one, otypes=[np.int64])(total, band)


def power_sum(out_i, out_q, axis=1):
    """Exact sum over one axis of I^2 + Q^2, as Python integers."""
    i = out_i.astype(object)
    q = out_q.astype(object)
    return (i * i + q * q).sum(axis=axis)


def power_value(word):
    word = np.asarray(word, dtype=np.int64)
    return ((word >> 4) & ((1 << POWER_MANT_W) - 1)).astype(np.float64) * 2.0 ** (word >> 26)


def doppler_fft(re, im, log2nd):
    v_re, v_im = fft_core(re, im, log2nd, False, LOG2_NDMAX)
    return sat(rnd(v_re, R_D), W_DOUT), sat(rnd(v_im, R_D), W_DOUT)


def signed_bins(log2nd):
    nd = 1 << log2nd
    d = np.arange(nd, dtype=np.int64)
    return np.where(d < nd // 2, d, d - nd)


def tdm_phase(slots, log2nd):
    """P of every slot and bin, (T, N_D), in 2^-20 turns."""
    t = np.arange(slots, dtype=np.int64)[:, None]
    product = signed_bins(log2nd)[None, :] * t * RECIP[slots]
    return rnd(product, 4 + log2nd) & ((1 << 20) - 1)


def tdm_rotate(out_i, out_q, slots, log2nd):
    """Rotation of the outputs (..., T, C, N_D) of every slot."""
    c, s = sincos_direct(tdm_phase(slots, log2nd))
    c = c[:, None, :]
    s = s[:, None, :]
    y_i = sat(rnd(out_i * c + out_q * s, ROT_FRAC), W_DOUT)
    y_q = sat(rnd(out_q * c - out_i * s, ROT_FRAC), W_DOUT)
    return y_i, y_q


def band_choice(bin_power, slots, log2b):
    """BAND of every cell of a row from its exact bin powers P[m] (section 3.6)."""
    bands = 1 << log2b
    width = len(bin_power) // bands
    empty = bands - slots
    out = np.zeros(width, dtype=np.int64)
    for d in range(width):
        column = [int(bin_power[d + b * width]) for b in range(bands)]
        best, start = None, 0
        for s in range(bands):
            run = sum(column[(s + e) % bands] for e in range(empty))
            if best is None or run < best:
                best, start = run, s
        out[d] = (start + empty) % bands
    return out


def ddma_bins(band, slots, log2b, log2nd):
    """Bin of code t in cell d, (W, T), for the cells' BAND (W,)."""
    bands = 1 << log2b
    width = (1 << log2nd) // bands
    d = np.arange(width)[:, None]
    t = np.arange(slots)[None, :]
    return d + ((np.asarray(band)[:, None] + t) % bands) * width


def virtual_index(job, channels):
    """Virtual channel of slot or code t and channel c, (T, C)."""
    coded = job.mode in (MODE_TDM, MODE_DDMA)
    table = np.array(job.slot_tx[:job.slots] if coded else [0], dtype=np.int64)
    return table[:, None] * channels + np.arange(channels)[None, :]


# ============================================================================
# Job processing
# ============================================================================

@dataclass
class JobResult:
    job: Job
    header_reads: list = field(default_factory=list)
    tile_reads: list = field(default_factory=list)
    used: list = field(default_factory=list)
    headers: list = field(default_factory=list)
    missing: int = 0
    frame_exp: int = 0
    tile_g: int = 0
    read_errors: int = 0
    rresp_records: list = field(default_factory=list)   # (phase, address)
    rows: dict = field(default_factory=dict)            # address -> bytes
    power: dict = field(default_factory=dict)
    cells: tuple = None                                  # (I, Q) (R, N_c, V)
    fft_out: tuple = None                                # (I, Q) (R, slots, C, N_D)
    shape: Shape = None
    bands: np.ndarray = None
    bin_power: np.ndarray = None
    power_sums: np.ndarray = None
    row_exp: np.ndarray = None
    row_peak: np.ndarray = None
    power_words: np.ndarray = None

    @property
    def reads(self):
        return self.header_reads + self.tile_reads

    def write_beats(self):
        """Every beat the job writes, address to 32 bytes."""
        beats = {}
        for region in (self.rows, self.power):
            for addr, data in region.items():
                for b in range(len(data) // BEAT):
                    beats[(addr + b * BEAT) & MASK32] = data[b * BEAT:(b + 1) * BEAT]
        return beats


def run_job(job, build, mem, windows, read_errors=()):
    """Header pass, tiles, rows and power rows of one started job."""
    channels = FRAME_BUILDS[build]["channels"]
    res = JobResult(job=job)
    m, r, nd = job.chirps, job.rows, job.doppler

    # header pass
    for k in range(m):
        addr = (job.cube_base + k * job.chirp_stride) & MASK32
        res.header_reads.append((addr, 2))
        error = in_ranges(addr, read_errors)
        header = parse_header(mem.words(addr, 16))
        res.headers.append(header)
        if error:
            res.read_errors += 1
            res.rresp_records.append(addr)
        res.used.append(not error and chirp_used(job, k, header))
    res.missing = m - sum(res.used)
    res.frame_exp = frame_exponent(res.used, res.headers)
    used = np.array(res.used, dtype=bool)
    e_out = np.array([h["e_out"] for h in res.headers], dtype=np.int64)
    shifts = res.frame_exp - e_out

    # tiles
    res.tile_g = g = tile_bins(m, build)
    words_i = np.zeros((m, channels, r), dtype=np.int64)
    words_q = np.zeros((m, channels, r), dtype=np.int64)
    row_error = np.zeros(r, dtype=bool)
    if used.any():
        for first in range(0, r, g):
            count = min(g, r - first)
            beats = (count + 3) // 4
            for k in np.flatnonzero(used):
                chirp_addr = job.cube_base + int(k) * job.chirp_stride + CHIRP_HEADER_BYTES
                for c in range(channels):
                    start = (chirp_addr + c * job.channel_stride + 8 * (job.offset + first)) & MASK32
                    raw = mem.words(start, 2 * count)
                    data_i = raw[0::2].astype(np.uint32).view(np.int32).astype(np.int64)
                    data_q = raw[1::2].astype(np.uint32).view(np.int32).astype(np.int64)
                    beat = 0
                    for addr, length in split_burst(start, beats):
                        res.tile_reads.append((addr, length))
                        if in_ranges(addr, read_errors):
                            res.read_errors += 1
                            res.rresp_records.append(addr)
                            lo, hi = 4 * beat, min(count, 4 * (beat + length))
                            data_i[lo:hi] = 0
                            data_q[lo:hi] = 0
                            row_error[first:first + count] = True
                        beat += length
                    words_i[k, c, first:first + count] = data_i
                    words_q[k, c, first:first + count] = data_q

    # alignment and bin peak
    shift_b = shifts[:, None, None]
    a_i = np.where(used[:, None, None], align(words_i, shift_b), 0)
    a_q = np.where(used[:, None, None], align(words_q, shift_b), 0)
    peak_b = np.maximum(np.abs(a_i), np.abs(a_q)).max(axis=(0, 1)) if m else np.zeros(r, np.int64)
    norm = bin_norm(peak_b)

    # samples of every block (R, slots, C, N_D): chirp k = n T + t in TDM mode
    shape = job_shape(job, build)
    res.shape = shape
    slots = shape.blocks
    n = np.arange(nd)
    chirp = n[None, :] * slots + np.arange(slots)[:, None]
    live = (n[None, :] < shape.slot_chirps) & (chirp < m)
    chirp = np.where(live, chirp, 0)
    live &= used[chirp]
    win = np.asarray(windows[job.win_bank][:nd], dtype=np.int64)
    win = np.pad(win, (0, nd - len(win)))
    scale = norm[:, None, None, None]
    taken_i = np.transpose(a_i, (2, 0, 1))[:, chirp] << scale     # (R, slots, N_D, C)
    taken_q = np.transpose(a_q, (2, 0, 1))[:, chirp] << scale
    taken_i = np.swapaxes(taken_i, 2, 3)
    taken_q = np.swapaxes(taken_q, 2, 3)
    mask = live[None, :, None, :]
    x_i = np.where(mask, rnd(taken_i * win, DWIN_FRAC), 0)
    x_q = np.where(mask, rnd(taken_q * win, DWIN_FRAC), 0)
    out_i, out_q = doppler_fft(x_i, x_q, job.log2nd)
    res.fft_out = (out_i, out_q)

    # TDM rotation, DDMA band choice, cells (R, N_c, V)
    vindex = virtual_index(job, channels)
    bands = np.zeros((r, shape.cells), dtype=np.int64)
    if job.mode == MODE_TDM:
        out_i, out_q = tdm_rotate(out_i, out_q, slots, job.log2nd)
    if job.mode == MODE_DDMA:
        x_i, x_q = out_i[:, 0], out_q[:, 0]                          # (R, C, N_D)
        bin_power = power_sum(x_i, x_q, axis=1)                      # (R, N_D)
        res.bin_power = bin_power
        cell_i = np.zeros((r, shape.cells, shape.virtual), dtype=np.int64)
        cell_q = np.zeros_like(cell_i)
        for row in range(r):
            bands[row] = band_choice(bin_power[row], job.slots, job.log2b)
            chosen = ddma_bins(bands[row], job.slots, job.log2b, job.log2nd)   # (W, T)
            cell_i[row][:, vindex] = np.transpose(x_i[row][:, chosen], (1, 2, 0))
            cell_q[row][:, vindex] = np.transpose(x_q[row][:, chosen], (1, 2, 0))
    else:
        cell_i = np.zeros((r, nd, shape.virtual), dtype=np.int64)
        cell_q = np.zeros_like(cell_i)
        cell_i[:, :, vindex] = np.transpose(out_i, (0, 3, 1, 2))
        cell_q[:, :, vindex] = np.transpose(out_q, (0, 3, 1, 2))

    # row exponent, peak and power
    if job.mode == MODE_DDMA:
        row_peak = np.maximum(np.abs(out_i), np.abs(out_q)).max(axis=(1, 2, 3))
    else:
        row_peak = np.maximum(np.abs(cell_i), np.abs(cell_q)).max(axis=(1, 2))
    row_exp = np.where(row_peak > 0, res.frame_exp - norm + R_D, 0)
    res.power_sums = power_sum(cell_i, cell_q, axis=2)               # (R, N_c)
    pwords = power_word(res.power_sums, bands)
    res.cells = (cell_i, cell_q)
    res.bands = bands
    res.row_exp = row_exp
    res.row_peak = row_peak
    res.power_words = pwords

    # memory image
    all_missing = res.missing == m
    cells = np.stack([cell_i, cell_q], axis=-1).astype("<i4")      # (R, N_c, V, 2)
    power_beats = -(-shape.cells // 8)
    for row in range(r):
        header = np.zeros(8, dtype="<u4")
        header[0] = job.frame
        header[1] = (job.id & 0xFFFF) | ((row & 0xFFFF) << 16)
        header[2] = (job.bin_first + job.offset + row) & 0x7FF
        header[3] = ((int(row_exp[row]) & 0xFF) | ((job.log2nd & 0xF) << 8)
                     | ((job.mode & 0x3) << 12) | ((job.slots & 0xF) << 16)
                     | ((job.log2b & 0x7) << 20))
        header[4] = int(row_peak[row])
        header[5] = res.missing & 0xFFFF
        header[6] = int(row_error[row]) | (int(all_missing) << 1)
        data = np.concatenate([header.view(np.uint8), cells[row].view(np.uint8).ravel()])
        res.rows[(job.row_base + row * job.row_stride) & MASK32] = data
        power = np.zeros(8 * power_beats, dtype="<u4")
        power[:shape.cells] = pwords[row]
        res.power[(job.power_base + row * job.power_stride) & MASK32] = power.view(np.uint8)
    return res


# ============================================================================
# Float64 model
# ============================================================================

def float_rows(job, build, mem, window_float, used, bands=None):
    """Cells as complex float64 in the units of section 3.4, shape (R, N_c, V).

    DDMA cells take the bands given (R, N_c), those the bit-accurate model chose.
    """
    channels = FRAME_BUILDS[build]["channels"]
    shape = job_shape(job, build)
    m, r, nd = job.chirps, job.rows, job.doppler
    slots = shape.blocks
    window_float = np.asarray(window_float, dtype=np.float64)
    x = np.zeros((r, slots, channels, nd), dtype=np.complex128)
    for k in range(m):
        n, t = divmod(k, slots)
        if not used[k] or n >= shape.slot_chirps:
            continue
        addr = job.cube_base + k * job.chirp_stride
        header = parse_header(mem.words(addr & MASK32, 16))
        for c in range(channels):
            start = (addr + CHIRP_HEADER_BYTES + c * job.channel_stride + 8 * job.offset) & MASK32
            raw = mem.words(start, 2 * r).astype(np.uint32).view(np.int32).astype(np.float64)
            x[:, t, c, n] = (raw[0::2] + 1j * raw[1::2]) * 2.0 ** header["e_out"] * window_float[n]
    spectrum = np.fft.fft(x, axis=-1)                                 # (R, slots, C, N_D)
    vindex = virtual_index(job, channels)
    if job.mode == MODE_DDMA:
        out = np.zeros((r, shape.cells, shape.virtual), dtype=np.complex128)
        for row in range(r):
            chosen = ddma_bins(bands[row], job.slots, job.log2b, job.log2nd)
            out[row][:, vindex] = np.transpose(spectrum[row, 0][:, chosen], (1, 2, 0))
        return out
    if job.mode == MODE_TDM:
        t = np.arange(slots)[:, None, None]
        turns = signed_bins(job.log2nd)[None, None, :] * t / float(nd * slots)
        spectrum = spectrum * np.exp(-2j * np.pi * turns)
    out = np.zeros((r, nd, shape.virtual), dtype=np.complex128)
    out[:, :, vindex] = np.transpose(spectrum, (0, 3, 1, 2))
    return out
