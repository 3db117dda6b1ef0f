# ----------------------------------------------------------------------------
# test_model.py : self-tests of the reference model
# ----------------------------------------------------------------------------

import json
import os
import sys

import numpy as np
import pytest
import scipy.fft

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from hrsmodel import chain, deskew, fft, floatmodel, numerics, phase          # noqa: E402
from hrsmodel.frontend import CondConfig, condition                         # noqa: E402

RNG = np.random.default_rng(2024)


# ============================================================================
# Operators
# ============================================================================

def test_rnd_and_sat():
    x = np.array([-5, -4, -3, -1, 0, 1, 3, 4, 5])
    assert numerics.rnd(x, 1).tolist() == [-2, -2, -1, 0, 0, 1, 2, 2, 3]
    assert numerics.rnd(x, 0).tolist() == x.tolist()
    assert numerics.rnd(x, -2).tolist() == (x * 4).tolist()
    assert numerics.rnd(x, np.array([1, 0, -1, 1, 1, 1, 1, 1, 1])).tolist()[:3] == [-2, -4, -6]
    assert numerics.sat(np.array([-200, 200, 7]), 8).tolist() == [-127, 127, 7]
    values = np.array([0, 1, 2, 3, 255, 256, (1 << 40) - 1, 1 << 40])
    assert numerics.bitlen(values).tolist() == [int(v).bit_length() for v in values]
    assert numerics.rnd_away(np.array([-2.5, -0.5, 0.5, 1.5, 2.4])).tolist() == [-3, -1, 1, 2, 2]


def test_peak_bits():
    from hrsmodel.output import peak_bits
    empty = np.zeros((4, 0), dtype=np.int64)
    assert peak_bits(empty, empty) == 0
    assert peak_bits(np.array([[0, -1]]), np.array([[-1, 0]])) == 0
    assert peak_bits(np.array([[1]]), np.array([[-2]])) == 1
    assert peak_bits(np.array([[-3]]), np.array([[2]])) == 2
    assert peak_bits(np.array([[-4]]), np.array([[3]])) == 2
    assert peak_bits(np.array([[4]]), np.array([[0]])) == 3
    assert peak_bits(np.array([[2 ** 31 - 1]]), np.array([[0]])) == 31
    assert peak_bits(np.array([[0]]), np.array([[-2 ** 31]])) == 31


def test_sincos_against_numpy():
    phase_in = np.arange(1 << numerics.W_PHASE)
    c, s = numerics.sincos(phase_in)
    angle = 2 * np.pi * phase_in / (1 << numerics.W_PHASE)
    assert np.abs(c / 2 ** 16 - np.cos(angle)).max() <= 2 ** -15
    assert np.abs(s / 2 ** 16 - np.sin(angle)).max() <= 2 ** -15


def test_twiddles():
    tc, ts = numerics.twiddles(11)
    assert tc[0] == 1 << 16 and ts[0] == 0 and ts[512] == 1 << 16 and tc[512] == 0
    assert len(tc) == 2048


# ============================================================================
# FFT
# ============================================================================

@pytest.mark.parametrize("log2n", [8, 9, 10, 11])
@pytest.mark.parametrize("inverse", [False, True])
def test_fft_core_against_scipy(log2n, inverse):
    n = 1 << log2n
    re = RNG.integers(-2 ** 20, 2 ** 20, (4, n))
    im = RNG.integers(-2 ** 20, 2 ** 20, (4, n))
    got_re, got_im = fft.fft_core(re, im, log2n, inverse, 11)
    x = re + 1j * im
    ref = scipy.fft.ifft(x, axis=-1) * n if inverse else scipy.fft.fft(x, axis=-1)
    error = np.sqrt(np.mean(np.abs(got_re + 1j * got_im - ref) ** 2))
    rms = np.sqrt(np.mean(np.abs(ref) ** 2))
    # twiddles are 17-bit, so each pass adds about 2^-17 of relative error
    assert error / rms < 2 ** -14


def test_fft_block_exponents():
    n, log2n = 256, 8
    re = RNG.integers(-2 ** 19, 2 ** 19, (2, 2, n))
    im = RNG.integers(-2 ** 19, 2 ** 19, (2, 2, n))
    (out_re, out_im), e_out = fft.fft_block((re, im), log2n, False, False, np.array([-5, -5]))
    assert numerics.peak(out_re, out_im) <= 2 ** 20
    ref = scipy.fft.fft(re + 1j * im, axis=-1)
    got = (out_re + 1j * out_im) * 2.0 ** (e_out[:, None, None] + 5)
    assert np.abs(got - ref).max() / np.abs(ref).max() < 2 ** -16
    (back_re, back_im), e_back = fft.fft_block((out_re, out_im), log2n, True, False, e_out)
    got = (back_re + 1j * back_im) * 2.0 ** (e_back[:, None, None] + 5)
    assert np.abs(got - (re + 1j * im)).max() < 2 ** 19 * 2 ** -14


def test_fft_fixed_mode():
    n, log2n = 1024, 10
    re = RNG.integers(-2 ** 27, 2 ** 27, (1, 1, n))
    im = RNG.integers(-2 ** 27, 2 ** 27, (1, 1, n))
    (out_re, out_im), e_out = fft.fft_block((re, im), log2n, False, True, np.array([-4]),
                                            numerics.W_WIN, 11)
    assert e_out[0] == -4 + numerics.r_c(11)
    ref = scipy.fft.fft(re + 1j * im, axis=-1) / 2 ** numerics.r_c(11)
    assert np.abs(out_re + 1j * out_im - ref).max() / np.abs(ref).max() < 2 ** -14


# ============================================================================
# Phase synthesizer and deskew
# ============================================================================

def test_phase_identity():
    words = phase.phase_words([0] * 9, 10)
    assert not words.any()
    c, s = numerics.sincos(words)
    # The CORDIC leaves a residual angle of about 2^-17 rad, so the generator
    # gives (2^16, 1) at phase 0 rather than the (2^16, 0) of an exact rotation.
    assert (c == 1 << 16).all() and (np.abs(s) <= 1).all()


def test_phase_polynomial():
    for log2n in (8, 11):
        poly = [0.1, -0.2, 0.3, -0.15, 0.05, 0.02, -0.01, 0.005]
        coef = phase.coef_from_poly(poly, log2n)
        n = 1 << log2n
        turns = np.polyval(poly[::-1], np.arange(n) / n)
        words = phase.phase_words(coef, log2n)
        error = (words / 2 ** 20 - turns + 0.5) % 1 - 0.5
        assert np.abs(error).max() < 4 * 2 ** -20
        assert np.abs(phase.phase_turns(coef, log2n) - turns).max() < 1e-9


@pytest.mark.parametrize("curvature", [int(12.8 * 2 ** 16), -int(30.2 * 2 ** 16), 1, -1,
                                       0x7FFFFFFF, -0x80000000])
@pytest.mark.parametrize("log2n", [8, 10, 11])
def test_deskew_phase(curvature, log2n):
    closed = deskew.deskew_phase(curvature, log2n, 11)
    stepped = deskew.deskew_phase_recurrence(curvature, log2n, 11)
    assert (closed == stepped).all()
    n = 1 << log2n
    m = np.arange(n)
    offset = np.where(m < n // 2, m, m - n)
    exact = (curvature / 2 ** 16) * offset.astype(float) ** 2 / n ** 2
    error = (closed / 2.0 ** 38 - exact + 0.5) % 1 - 0.5
    assert np.abs(error).max() < 1e-6


# ============================================================================
# Conditioner and chain
# ============================================================================

def test_conditioner_identity_at_reset():
    x_i = RNG.integers(-32768, 32768, (500, 5))
    x_q = RNG.integers(-32768, 32768, (500, 5))
    state = np.zeros((2, 5), dtype=np.int64)
    y_i, y_q, clip = condition(x_i, x_q, CondConfig.identity(), state)
    assert (y_i == x_i).all() and (y_q == x_q).all()
    assert (clip == ((np.abs(x_i) >= 32767) | (np.abs(x_q) >= 32767) | (x_i == -32768)
                     | (x_q == -32768))).all()


def test_chain_against_float():
    log2n, n = 10, 1024
    re = RNG.integers(-2 ** 15, 2 ** 15, (4, n))
    im = RNG.integers(-2 ** 15, 2 ** 15, (4, n))
    peak = int(np.maximum(np.abs(re), np.abs(im)).max())
    exp_chirp = chain.exp_of_peak(peak)
    coef = phase.coef_from_poly([0, 0.05, -0.1, 0.15], log2n)
    window = np.round(2 ** 17 * 0.5 * (1 - np.cos(2 * np.pi * np.arange(n) / n)))
    curvature = int(12.8 * 2 ** 16)
    bins_i, bins_q, e_out = chain.run_chirp(re, im, exp_chirp, coef, log2n, curvature,
                                            window.astype(np.int64), 0, n, 2, 11)
    ref = floatmodel.float_chain(re + 1j * im, coef, log2n, curvature, window, 0, n)
    got = (bins_i + 1j * bins_q) * 2.0 ** e_out
    sqnr = 10 * np.log10(np.sum(np.abs(ref) ** 2) / np.sum(np.abs(got - ref) ** 2))
    assert sqnr > 80


def test_chain_speed_large_frame():
    import time
    log2n, n = 10, 1024
    window = np.full(n, 1 << 17)
    re = RNG.integers(-2 ** 15, 2 ** 15, (16, n))
    im = RNG.integers(-2 ** 15, 2 ** 15, (16, n))
    coef = phase.coef_from_poly([0, 0.05, -0.1, 0.15], log2n)
    chain.run_chirp(re, im, -5, coef, log2n, 5000, window, 0, n, 2, 11)
    start = time.time()
    for _ in range(32):
        chain.run_chirp(re, im, -5, coef, log2n, 5000, window, 0, n, 2, 11)
    assert time.time() - start < 30


# ============================================================================
# Chirp-buffer pool
# ============================================================================

def pool_sequence(sizes, chirps=16, holds=()):
    """Peak samples held and longest wait before read of a steady chirp train.

    Chirps of S = N arrive at 25 Msps (12.8 cycles a beat) with a 2 us gap,
    the first beat 24 cycles after the open and the close CLOSE_GUARD (32)
    cycles after the last beat.
    """
    from types import SimpleNamespace
    from hrsmodel.pool import PoolEstimate
    from hrsmodel.regs import BUILDS
    pool = PoolEstimate(BUILDS["large"], list(holds))
    start = 1000.0
    peaks, waits = [], []
    for k in range(chirps):
        n = sizes[k % len(sizes)]
        opened = int(np.floor(start))
        cycles = (opened + 24 + np.floor(np.arange(n) * 12.8)).astype(np.int64)
        streams = [dict(cycle=cycles)] * 4
        rec = dict(open=opened, close=int(cycles[-1]) + 32, samples=n, log2n=n.bit_length() - 1,
                   kept=n, capture=SimpleNamespace(beat_index=[np.arange(n)] * 4))
        assert pool.store(rec, streams, False) == []
        peaks.append(rec["pool_peak"])
        waits.append(rec["read_wait"])
        start += n * 12.8 + 640
    return max(peaks), max(waits)


# Samples held from the Interface Datasheet, section 4.1, and waits before
# read from the Architecture, section 4.3. The model counts beats at whole
# cycles, so it may differ by a sample or a cycle.
@pytest.mark.parametrize("sizes, held, wait", [
    ([1024], 1637, 0),
    ([1024, 512], 1587, 2534),
    ([2048, 256], 3251, 17843),
    ([2048, 512], 3250, 13798),
    ([256], 389, 0),
])
def test_pool_supported_sequences(sizes, held, wait):
    got_held, got_wait = pool_sequence(sizes)
    assert abs(got_held - held) <= 2
    assert abs(got_wait - wait) <= 2


def test_pool_hold_freezes_reads():
    from hrsmodel.pool import PoolEstimate
    from hrsmodel.regs import BUILDS
    pool = PoolEstimate(BUILDS["large"], [(1000, 500), (3000, 100)])
    assert pool.advance(0, 900) == 900
    assert pool.advance(0, 1100) == 1600
    assert pool.advance(1200, 2000) == 3600
    assert pool.advance(4000, 10) == 4010


# ============================================================================
# Generator and checker loopback
# ============================================================================

def loopback_run(case_dir, run_dir):
    """A run folder made from the model itself, so the checker must pass it."""
    os.makedirs(run_dir, exist_ok=True)
    exp = os.path.join(case_dir, "expected")
    image = dict(np.load(os.path.join(exp, "image.npz")))
    chirps = {c["index"]: c for c in json.load(open(os.path.join(exp, "chirps.json")))}
    with open(os.path.join(run_dir, "mem_writes.txt"), "w") as f:
        order = np.lexsort((image["header"], image["owner"]))
        for n, k in enumerate(order):
            cycle = chirps[int(image["owner"][k])]["close"] + 1000 + n
            data = bytes(image["data"][k])[::-1].hex()
            f.write(f"{cycle} {int(image['addr'][k]):x} ffffffff {data} 0\n")
    apb = json.load(open(os.path.join(exp, "apb.json")))
    with open(os.path.join(run_dir, "apb_log.txt"), "w") as f:
        for entry in apb:
            op, addr, time = entry["op"], entry["addr"], entry["model_time"]
            if entry.get("cut"):
                f.write(f"# {time} {'W' if op in ('W', 'WE') else 'R'} {addr:03x} abandoned\n")
            elif op in ("W", "WE", "WEP"):
                f.write(f"{time} W {addr:x} 0 {int(op != 'W')}\n")
            elif op in ("R", "D"):
                f.write(f"{time} R {addr:x} {entry['value']:x} 0\n")
            elif op == "RE":
                f.write(f"{time} R {addr:x} 0 1\n")
            elif op == "POLL":
                f.write(f"{time} R {addr:x} {entry['value']:x} 0\n")
    meta = json.load(open(os.path.join(exp, "case.json")))
    with open(os.path.join(run_dir, "stats.txt"), "w") as f:
        f.write("cycles 1\naxi_protocol_errors 0\nirq_cycles 0\n")
        for x, beats in enumerate(meta["beats"]):
            held = sum(1 for stream, _ in meta["input_waits"] if stream == x)
            f.write(f"input_wait_{x} {held}\nbeats_sent_{x} {beats}\n")
        for k, (cycle, _) in enumerate(meta["resets"]):
            f.write(f"reset_{k} {cycle}\n")


@pytest.mark.parametrize("name", ["top_basic_small", "top_flags", "top_regs", "top_est_robust",
                                  "top_est_review", "top_est_reset", "top_est_no_basis",
                                  "top_lin_fitted",
                                  "top_flag_storm", "top_input_wait", "top_reset_waits",
                                  "top_small_length_change", "top_overrun",
                                  "top_irq_clear", "top_single_sample"])
def test_loopback(tmp_path, name):
    import check_case
    import gen_case
    case_dir = str(tmp_path / "case")
    run_dir = str(tmp_path / "run")
    gen_case.generate(name, 3, case_dir)
    loopback_run(case_dir, run_dir)
    assert check_case.Checker(case_dir, run_dir).run() == 0


# ============================================================================
# Interference mitigation
# ============================================================================

def test_mitigation_taper_table():
    from hrsmodel.mitigation import TAPER
    assert TAPER == [1976, 7666, 16384, 27078, 38458, 49152, 57870, 63560]


def test_mitigation_strong_tone_opens_one_limit_burst():
    from hrsmodel.mitigation import mitigate_chirp
    n = np.arange(1024)
    tone = 8000 * np.exp(2j * np.pi * 0.02 * n)
    re = np.round(tone.real).astype(np.int64)[None, :]
    im = np.round(tone.imag).astype(np.int64)[None, :]
    clip = np.zeros_like(re, dtype=bool)
    states = [None]
    mit = 1 | (4 << 4 << 8)
    out_re, out_im, counts = mitigate_chirp(re, im, clip, 1000, mit, 100, states)
    changed = np.flatnonzero((out_re[0] != re[0]) | (out_im[0] != im[0]))
    assert counts == [1]
    assert np.all(out_re[0, 1:129] == 0)
    assert changed.max() < 140
    out_re, out_im, counts = mitigate_chirp(re, im, clip, 1000, mit, 100, states)
    assert counts == [0] and np.array_equal(out_re, re)


def alternating(samples, weak, low=10, high=35):
    """I of 0 on even samples and low on odd ones, high on the odd samples in weak."""
    i = np.zeros(samples, dtype=np.int64)
    i[1::2] = low
    for n in weak:
        i[n] = high
    return i


def test_mitigation_window_test_opens_weak_burst_early():
    from hrsmodel.mitigation import ChannelState, detect

    # Differences of 10 hold the level at 320, so the difference test asks
    # for more than 40 and the window test for a sum above 160. The weak
    # part (differences of 35 on samples 41 to 50) passes only the window
    # test, first at sample 44, whose window starts at 37.
    i = alternating(100, range(41, 50, 2))
    q = np.zeros(100, dtype=np.int64)
    clip = np.zeros(100, dtype=bool)
    assert detect(i, q, clip, 100, 64, ChannelState(10), 8) == (
        [(37, 46, "hang", (5, 0), (11, 0))], 1)
    assert detect(i, q, clip, 100, 64, ChannelState(10), 1) == (
        [(37, 46, "hang", (0, 0), (35, 0))], 1)


def test_mitigation_window_hit_starts_after_previous_burst():
    from hrsmodel.mitigation import ChannelState, detect

    # Clipped samples 10 to 137 end by limit at 137. The window hit at 140
    # points to sample 133, so its burst starts at 138 and has no anchors.
    i = alternating(200, range(133, 140, 2))
    q = np.zeros(200, dtype=np.int64)
    clip = np.zeros(200, dtype=bool)
    clip[10:138] = True
    bursts, count = detect(i, q, clip, 200, 64, ChannelState(10), 8)
    assert count == 2
    assert [b[:4] for b in bursts] == [(10, 137, "limit", (5, 0)), (138, 138, "hang", None)]


@pytest.mark.parametrize("register, left, values_i, values_q", [
    (0, (5, -4), [38, 45, 52, 60, 67], [-3, -2, -2, -2, -1]),
    (1, (7, -6), [33, 43, 53, 64, 74], [-4, -4, -3, -2, -2]),
    (3, (8, -8), [23, 39, 54, 69, 85], [-7, -5, -4, -3, -1]),
])
def test_mitigation_anchor_means(register, left, values_i, values_q):
    from hrsmodel.mitigation import ChannelState, anchor_length, detect, mitigate_chirp

    # Ramps of 1 to 8 (I) and -1 to -8 (Q) before a burst on samples 20 to
    # 24 and a step to 100 after it. The anchor means round halves up, and
    # the line runs between the centres of the two anchor groups.
    i = np.zeros(100, dtype=np.int64)
    q = np.zeros(100, dtype=np.int64)
    i[12:20] = np.arange(1, 9)
    q[12:20] = -np.arange(1, 9)
    i[20:24] = [5000, -5000, 5000, -5000]
    i[24:] = 100
    clip = np.zeros((1, 100), dtype=bool)
    mit = 1 | 2 | (register << 2) | (64 << 8)
    states = [None]
    out_i, out_q, counts = mitigate_chirp(i[None, :].copy(), q[None, :].copy(), clip, 100, mit,
                                          10, states)
    assert counts == [1]
    assert out_i[0, 20:25].tolist() == values_i
    assert out_q[0, 20:25].tolist() == values_q
    assert np.array_equal(out_i[0, :20], i[:20]) and np.array_equal(out_i[0, 25:], i[25:])
    bursts, _ = detect(i, q, clip[0], 100, 64, ChannelState(10), anchor_length(mit))
    assert bursts == [(20, 24, "hang", left, (100, 0))]


def test_mitigation_anchor_reciprocal():
    from hrsmodel.mitigation import recip
    assert [recip(6), recip(9), recip(13)] == [2796203, 1864135, 1290555]


# ============================================================================
# Reference extractor and estimator against the unit models
# ============================================================================

UNIT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "unit")


def unit_module(folder, name):
    path = os.path.join(UNIT, folder)
    if path not in sys.path:
        sys.path.insert(0, path)
    return __import__(name)


def test_cordic_against_unit_model():
    refmit = unit_module("refmit", "refmit_ref")
    from hrsmodel.reference import cordic
    i = RNG.integers(-2 ** 17 + 1, 2 ** 17, 3000)
    q = RNG.integers(-2 ** 17 + 1, 2 ** 17, 3000)
    i[:4] = [0, 0, -5, 2 ** 17 - 1]
    q[:4] = [0, -7, 0, -(2 ** 17 - 1)]
    phase, magnitude = cordic(i, q)
    for k in range(len(i)):
        assert (int(phase[k]), int(magnitude[k])) == refmit.cordic_vec(int(i[k]), int(q[k]))


@pytest.mark.parametrize("trial", range(6))
def test_extractor_against_unit_model(trial):
    refmit = unit_module("refmit", "refmit_ref")
    from hrsmodel.reference import extract
    rng = np.random.default_rng(100 + trial)
    n = int(rng.integers(50, 700))
    step_turns = rng.uniform(-0.2, 0.2)
    curve = rng.uniform(-1, 1, 4) * 0.3
    x = np.arange(n) / n
    turns = step_turns * np.arange(n) + np.polyval(curve, x) + rng.uniform()
    signal = 20000 * np.exp(2j * np.pi * turns) + 200 * (rng.standard_normal(n)
                                                         + 1j * rng.standard_normal(n))
    for _ in range(3):
        start = int(rng.integers(0, n - 20))
        signal[start:start + int(rng.integers(1, 20))] *= rng.choice([0.001, 3.0j, -1.5])
    i = np.clip(np.round(signal.real), -2 ** 17 + 1, 2 ** 17 - 1).astype(np.int64)
    q = np.clip(np.round(signal.imag), -2 ** 17 + 1, 2 ** 17 - 1).astype(np.int64)
    clip = rng.random(n) < 0.02
    step = int(round(step_turns * 2 ** 32)) & 0xFFFFFFFF
    limit = int(rng.choice([4, 20, 127, 200]))
    residual, implausible, count = extract(i, q, clip, step, limit)
    out, want = refmit.ref_extract([(int(a), int(b), bool(c)) for a, b, c in zip(i, q, clip)],
                                   step, limit)
    assert count == want
    assert residual == [r for r, _ in out]
    assert implausible == [bool(b) for _, b in out]


def test_estimator_against_unit_model():
    est_ref = unit_module("est", "est_ref")
    est_cases = unit_module("est", "est_cases")
    from hrsmodel import estimator
    from hrsmodel.basis import basis_tables
    rng = np.random.default_rng(7)
    tables = estimator.Tables(11)
    theirs = est_ref.Tables(2048)
    for bank, (samples, log2n) in enumerate([(300, 9), (512, 9)]):
        values, matrix, shifts = basis_tables(samples, log2n)
        for n in range(samples):
            for k in range(8):
                tables.write(0, bank, 8 * n + k, int(values[n, k]))
                theirs.basis[bank][n][k] = int(values[n, k])
        for j in range(9):
            tables.write(1, bank, 8 * j, shifts[j])
            theirs.shift[bank][j] = shifts[j]
            for k in range(1, 8):
                tables.write(1, bank, 8 * j + k, matrix[j][k])
                theirs.matrix[bank][j][k] = matrix[j][k]
    ours = estimator.Estimator()
    model = est_ref.Estimator(theirs)
    seeds = [[int(v) for v in rng.integers(-2 ** 40, 2 ** 40, 9)] for _ in range(4)]
    q = est_cases.orthonormal_basis(300)
    for step in range(60):
        bank = int(rng.integers(0, 2))
        samples = (300, 512)[bank]
        order = int(rng.integers(1, 8)) if step % 7 == 0 else 5
        profile = int(rng.integers(0, 2))
        shape = q[:, :4] @ rng.normal(size=4) * 0.05 * 2 ** 24
        residuals = np.resize(np.round(shape).astype(np.int64), samples)
        if step % 5 == 0:
            residuals[100:120] += 2 ** 21
        delivered = samples - (30 if step % 11 == 0 else 0)
        flags = dict(short=int(step % 11 == 0), long=int(step % 13 == 0),
                     misaligned=int(step % 17 == 0), ref_clip=int(step % 9 == 0))
        chirp = dict(profile=profile, samples=samples, order=order, basis_bank=bank,
                     jump_limit=10, hold_limit=3, residual_limit=int(rng.choice([2 ** 32 - 1,
                                                                                 40000])),
                     gate_limit=int(rng.choice([2 ** 32 - 1, 400])), track_shift=2,
                     phase_scale=int(rng.integers(-2 ** 18, 2 ** 18)), flags=flags,
                     seed=seeds[profile], frame=0, chirp=step, dropped=0, entry=0,
                     basis_written=True, basis_loaded=True)
        jumps = int(rng.integers(0, 14))
        if step in (20, 41):
            ours.reset_profile(profile)
            model.reset_profile(profile)
        # chirps far apart, so every one takes a buffer; a close cause rejects without a fit
        chirp.update(open_cycle=1000 * step, done_cycle=1000 * step + 500)
        condemned = bool(estimator.Estimator.close_causes(chirp))
        if condemned:
            got = ours.reject_unfitted(chirp, jumps, tables, busy=False)
        else:
            got = ours.decide(chirp, residuals[:delivered].tolist(), jumps, tables)
        want = model.decide(chirp, list(enumerate(residuals[:delivered].tolist())), jumps)
        for key in ("decision", "causes", "residual", "hold") + (() if condemned else ("distance",)):
            assert got[key] == want[key], (step, key)
        assert got["coef"] == want["coef"]
        assert got["applied"] == model.fits[-1][-1]


def test_basis_reproduces_phase():
    from hrsmodel import estimator
    from hrsmodel.basis import basis_tables
    samples, log2n, scale = 768, 10, 1.25
    values, matrix, shifts = basis_tables(samples, log2n)
    tables = estimator.Tables(11)
    for n in range(samples):
        for k in range(8):
            tables.write(0, 0, 8 * n + k, int(values[n, k]))
    for j in range(9):
        tables.write(1, 0, 8 * j, shifts[j])
        for k in range(1, 8):
            tables.write(1, 0, 8 * j + k, matrix[j][k])
    n = np.arange(samples)
    x = n / samples
    turns = 0.002 * (x - 0.3) ** 3 + 0.001 * x ** 5 - 0.003 * x ** 7 + 0.0004
    residuals = np.round(turns * 2 ** 24).astype(np.int64)
    coef, _ = estimator.project(residuals, tables, 0, 7)
    applied = estimator.phase_coefficients(coef[1:], 7, tables, 0, int(scale * 2 ** 16))
    error = phase.phase_turns(applied, log2n)[:samples]
    wanted = scale * np.concatenate(([0.0], np.cumsum(residuals / 2 ** 24)))[:samples]
    size = np.abs(wanted - np.polyval(np.polyfit(n, wanted, 1), n)).max()

    # the matrix rows themselves, with neither c nor M quantized
    from hrsmodel.basis import matrix_rows, orthonormal_basis
    q, poly = orthonormal_basis(samples)
    scaled = scale * (q.T @ (residuals / 2 ** 8))
    scaled[0] = 0
    exact = matrix_rows(poly, log2n) @ scaled
    smooth = phase.phase_turns(np.round(exact).astype(np.int64), log2n)[:samples]
    fit = np.polyfit(n, wanted - smooth, 1)
    assert np.abs(wanted - smooth - np.polyval(fit, n)).max() < 1e-5 * size

    # Row 5 keeps about ten bits of its column 4 in 18-bit entries, which
    # costs about one percent of this phase.
    fit = np.polyfit(n, wanted - error, 1)
    assert np.abs(wanted - error - np.polyval(fit, n)).max() < 2e-2 * size


@pytest.mark.parametrize("after_close, basis, refused",
                         [(100, True, True), (400, True, False), (100, False, False)])
def test_decision_window_refuses_a_counter_read(after_close, basis, refused):
    from hrsmodel import regs as R
    from hrsmodel.case import Case
    from hrsmodel.top import Hazard, TopModel
    from scenario import (GUARD, OPEN_TO_FIRST_BEAT, add_chirp, enable, layout, load_window,
                          push_desc, rect_window)
    rng = np.random.default_rng(5)
    case = Case("window", 1, "small")

    # An unfitted chirp has no decision window, and a dropped one no decision.
    if basis:
        case.write(R.BASIS_ADDR, 1 << R.BASIS_MATRIX_BIT)
        case.write(R.BASIS_DATA, 0)
        case.write(R.BASIS_LOADED, 1)
    load_window(case, 0, rect_window(1024))
    push_desc(case, 0x1000000, *layout(4, 1024), 1)
    enable(case)
    case.wait(case.t_hi + 100)
    start = case.t_hi + 200
    case.pulse(start, 1, 1, 0)
    last = add_chirp(case, rng, start, 1024, period=1)
    assert last == start + OPEN_TO_FIRST_BEAT + 1023
    case.wait(last + GUARD + after_close)
    case.read(R.COUNTER_OFFSET["CNT_FIT_REJECT"], label="CNT_FIT_REJECT")
    case.end()
    case.finish()
    case.retime()
    if refused:
        with pytest.raises(Hazard, match="may meet the decision"):
            TopModel(case).run(with_data=False)
    else:
        TopModel(case).run(with_data=False)


# ============================================================================
# Basis banks not LOADED
# ============================================================================

def test_estimator_no_basis():
    import copy
    from hrsmodel import estimator
    tables = estimator.Tables(10)
    ours = estimator.Estimator()
    seed = list(range(1, 10))
    flags = dict(short=0, long=0, misaligned=0, ref_clip=0)
    chirp = dict(profile=1, samples=64, order=3, basis_bank=0, jump_limit=64, hold_limit=1,
                 residual_limit=2 ** 32 - 1, gate_limit=2 ** 32 - 1, track_shift=2,
                 phase_scale=1 << 16, flags=flags, seed=seed)
    ours.reset_profile(1)
    before = copy.deepcopy(vars(ours.profiles[1]))
    status = ours.decide(chirp, [5] * 64, 3, tables)
    assert not status["fitted"]
    assert (status["decision"], status["causes"], status["identity"]) == (estimator.SEED, 0x80, 0)
    assert status["applied"] == seed
    assert status["hold"] == status["jumps"] == status["residual"] == status["rms"] == 0
    assert vars(ours.profiles[1]) == before and ours.identity == 0

    # written words alone leave bank 0 unfitted, LOADED fits it, a write clears it
    tables.write(1, 1, 0, 0)
    tables.write(0, 0, 3, 0)
    assert ours.decide(chirp, [5] * 64, 3, tables)["causes"] == 0x80
    tables.loaded[0] = True
    status = ours.decide(chirp, [0] * 64, 0, tables)
    assert status["fitted"] and status["decision"] == estimator.ACCEPTED
    assert status["identity"] == 1 and not ours.profiles[1].reset_pending
    tables.write(0, 0, 3, 0)
    assert not tables.loaded[0]

    # a reset clears the flags and keeps the RAM
    tables.loaded = [True, True]
    tables.reset()
    assert tables.matrix_known[1, 0] and tables.loaded == [False, False]
    assert ours.decide(chirp, [0] * 64, 0, tables)["causes"] == 0x80


def test_top_no_basis_flags():
    from hrsmodel import regs as R
    from hrsmodel.case import Case
    from hrsmodel.top import TopModel
    from scenario import add_chirp, enable, write_profile
    rng = np.random.default_rng(6)
    case = Case("no_basis", 1, "small")
    samples, spacing = 100, 3000
    write_profile(case, 0, samples, 8)
    enable(case)
    opens = [400 + spacing * k for k in range(4)]

    def chirp(k):
        case.pulse(opens[k], 1, 1, 0)
        add_chirp(case, rng, opens[k], samples, period=2)
        case.wait(opens[k] + 1000)

    # Every chirp is dropped for lack of a descriptor, so none is decided,
    # LOADED or not. A table write clears LOADED and a refused one does not.
    chirp(0)
    case.write(R.BASIS_LOADED, 1)
    case.write(R.BASIS_ADDR, (1 << R.BASIS_MATRIX_BIT) | 72)
    case.write(R.BASIS_DATA, 1, refused=True)
    case.read(R.BASIS_LOADED)
    chirp(1)
    case.write(R.BASIS_ADDR, 8 * 3 + 7)
    case.write(R.BASIS_DATA, 1)
    case.read(R.BASIS_LOADED)
    case.write(R.BASIS_LOADED, 3)
    chirp(2)
    case.reset(opens[2] + 1500, 10)
    case.wait(opens[2] + 1600)
    case.read(R.BASIS_LOADED)
    enable(case)
    chirp(3)
    case.end()
    case.finish()
    case.retime()
    st = TopModel(case).run(with_data=False)
    assert [rec["basis_loaded"] for rec in st["chirps"]] == [False, True, True, False]
    assert all(rec.get("fit") is None for rec in st["chirps"])
    assert [read["value"] for read in st["reads"].values()] == [1, 0, 0]
    assert "FIT_REJECT" not in [rec["name"] for rec in st["records"]]
    assert not st["decisions"]
