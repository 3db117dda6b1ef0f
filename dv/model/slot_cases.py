# ----------------------------------------------------------------------------
# slot_cases.py : top-level cases of back-end slot release
# ----------------------------------------------------------------------------

import numpy as np

from hrsmodel import regs as R
from hrsmodel.case import Case
from hrsmodel.estimator import ACCEPTED, CAUSE_BITS, SEED
from hrsmodel.frontend import LANES, REF_LANE
from hrsmodel.phase import coef_from_poly
from fit_cases import expect, finish, fits, quiet_reference_conditioner
from scenario import (FIRST_FRAME, add_chirp, enable, layout, load_basis, load_window,
                      prof_bins, push_desc, rect_window, set_loaded, tone_samples,
                      write_fit, write_profile, write_seed, write_size)

START_DELAY = 3
MISALIGNED = 1 << CAUSE_BITS["MISALIGNED"]


# ============================================================================
# Helpers
# ============================================================================

def tone_data(rng, streams, beats, ref_step=None):
    """Tones on every receive lane, and on the reference lane a clean tone of
    ref_step (2^-32 turns a sample), or silence when ref_step is None."""
    data = [tone_samples(rng, beats, LANES) for _ in range(streams)]
    i, q = data[0]
    if ref_step is None:
        i[:, REF_LANE] = 0
        q[:, REF_LANE] = 0
    else:
        n = np.arange(beats)
        turns = (ref_step / 2 ** 32) * n + rng.uniform()
        ref = 16000.0 * np.exp(2j * np.pi * turns)
        ref += 2.0 * (rng.standard_normal(beats) + 1j * rng.standard_normal(beats))
        i[:, REF_LANE] = np.clip(np.round(ref.real), -32767, 32767).astype(np.int64)
        q[:, REF_LANE] = np.clip(np.round(ref.imag), -32767, 32767).astype(np.int64)
    return data


def chirp_at(case, rng, cycle, profile, samples, frame=False, beats=None, start_delay=START_DELAY,
             tlast_at=None, ref_step=None):
    """Pulse and beats of one chirp, one beat a clock from start_delay on."""
    streams = case.build["streams"]
    count = samples if beats is None else beats
    case.pulse(cycle, int(frame), 1, profile)
    return add_chirp(case, rng, cycle, samples, period=1, start_delay=start_delay,
                     data=tone_data(rng, streams, count, ref_step), beats=[count] * streams,
                     tlast_at=None if tlast_at is None else [tlast_at] * streams,
                     reference=ref_step is not None)


# ============================================================================
# Large build: a short span, then two chirps of a late span
# ============================================================================

def top_slot_release_large(seed):
    """Chirp 0 keeps bins 0 to 35 of N = 512, so its header can be written
    while the last group's bins 36 to 511 are still passing bin selection.
    Chirps 1 and 2 keep bins 270 to 511 and open 6,117 and 12,072 cycles
    after it. Chirp 1 is read before that header and holds a slot of its
    own, and the read of chirp 2 starts within the tail."""
    rng = np.random.default_rng(seed)
    case = Case("top_slot_release_large", seed, "large")
    channels = case.build["channels"]
    n, log2n = 512, 9
    write_profile(case, 0, n, log2n, first=0, count=36)
    write_profile(case, 1, n, log2n, first=270, count=376)
    load_window(case, 0, rect_window(n))
    cstride, hstride = layout(channels, n)
    push_desc(case, 0x10000000, cstride, hstride, 3)
    enable(case)
    t = case.t_hi + 200
    case.wait(t - 100)

    chirp_at(case, rng, t, 0, n, frame=True)
    chirp_at(case, rng, t + 6117, 1, n)
    last = chirp_at(case, rng, t + 12072, 1, n)
    case.wait(last + 20000)
    finish(case, [FIRST_FRAME])

    def check(result):
        spans = [(rec["bin_first"], rec["kept"]) for rec in result["chirps"]]
        expect(spans == [(0, 36), (270, 242), (270, 242)], f"spans {spans}")
        expect(all("image" in rec for rec in result["chirps"]), "every chirp written")

    case.self_check = check
    return case


# ============================================================================
# Small build: a rejected chirp between fitted ones of other sizes
# ============================================================================

REF_STEP = 0x05000000


def top_slot_release_small(seed):
    """Profile 3 (S = 51, N = 256) keeps bins 74 to 213, profile 1 (S = 273,
    N = 512) bins 0 to 151 and profile 0 (S = 482, N = 512) bins 402 to 511.
    Chirp 0 is LATE and fitted. Chirp 1 is MISALIGNED with no fit accepted
    for its profile, so it applies the seed coefficients with fit 0. The read
    of chirp 3 (fit 3) starts while the bins of chirp 1's last group past
    bin 151 are still in bin selection."""
    rng = np.random.default_rng(seed)
    case = Case("top_slot_release_small", seed, "small")
    channels = case.build["channels"]
    profiles = {3: (51, 8, 4, 1, 74, 140), 1: (273, 9, 7, 1, 0, 152),
                0: (482, 9, 1, 0, 402, 468)}
    for p, (samples, log2n, order, bank, first, count) in profiles.items():
        write_size(case, p, samples, log2n, order, bank)
        case.write(R.PROFILE_BASE + 0x40 * p + 0x04, prof_bins(first, count),
                   label=f"PROF_BINS{p}")
        write_fit(case, p, ref_step=REF_STEP)
    seed_coef = coef_from_poly([0, 0.01, -0.03, 0.02], 9)
    write_seed(case, 1, seed_coef)
    case.write(R.TIMING0, 0x00100000 | 200, label="TIMING0 LATE_WINDOW 200")
    quiet_reference_conditioner(case)
    load_basis(case, 0, 482, 9, loaded=False, zero_matrix=True)
    load_basis(case, 1, 273, 9, loaded=False, zero_matrix=True)
    set_loaded(case, 0)
    set_loaded(case, 1)
    load_window(case, 0, rect_window(512))
    cstride, hstride = layout(channels, 512)
    push_desc(case, 0x20000000, cstride, hstride, 4)
    enable(case)
    t = case.t_hi + 200
    case.wait(t - 100)

    chirp_at(case, rng, t, 3, 51, frame=True, start_delay=230, ref_step=REF_STEP)
    chirp_at(case, rng, t + 2981, 1, 273, tlast_at=100, ref_step=REF_STEP)
    chirp_at(case, rng, t + 6809, 3, 51, ref_step=REF_STEP)
    last = chirp_at(case, rng, t + 9390, 0, 482, ref_step=REF_STEP)
    case.wait(last + 20000)
    finish(case, [FIRST_FRAME])

    def check(result):
        decided = fits(result)
        got = [(rec["fit"]["decision"], rec["fit"]["identity"]) for rec in decided]
        expect(got == [(ACCEPTED, 1), (SEED, 0), (ACCEPTED, 2), (ACCEPTED, 3)],
               f"decisions and fit identities {got}")
        expect(decided[1]["fit"]["causes"] == MISALIGNED, "chirp 1 rejected for MISALIGNED")
        expect(decided[1]["fit"]["applied"] == seed_coef, "chirp 1 without its seed")
        expect(decided[0]["flags"]["late"], "chirp 0 not LATE")

    case.self_check = check
    return case


# ============================================================================
# Both builds: the next read swept across the previous chirp's tail
# ============================================================================

# Twiddle multipliers in the FFT chain and the mode constants of the FFT
# latency (Harar-RSP FFT Engine, section 4)
TWIDDLE_MULTIPLIERS = dict(large=5, small=4)
SWEEP_PAIRS = 21
SWEEP_SAMPLES = 256
EARLY_SPAN = (0, 16)
LATE_SPAN = (128, 128)
LATE_TO_EARLY_SLACK = 1000


def fft_latency(case, log2n, fixed):
    """Advances from sample 0 of a block in to bin 0 of that block out."""
    build = case.build
    n, nmax, lanes = 1 << log2n, 1 << build["log2_nmax"], build["lanes"]
    mode = 7 if fixed else (10 if lanes == 2 else 9)
    return n + nmax - 1 + build["log2_nmax"] + 7 * TWIDDLE_MULTIPLIERS[build["name"]] + mode


def _slot_sweep(name, build, seed, stall=(0, 0, 0)):
    """Chirps of S = N = 256 alternate between bins 0 to 15 (early) and bins
    128 to 255 (late).

    An early chirp's header can be written while bins 16 to 255 of its last
    group are still in bin selection. Both chirps of a pair take the same
    time from pulse to read start, so the pulse spacing sets where the late
    chirp's read falls against that tail. The last group starts (C/P - 1) N
    advances into the read and its bin 0 leaves FFT C after the three engine
    latencies, and the spacing is swept from there plus the early span over
    N + 384 cycles in steps of N / 8. The late read, which takes the slot the
    early header freed, then falls before the header, inside the tail at
    several offsets and after it. The next early chirp waits until the late
    chirp's last bin has left, so each pair starts with an empty back end.
    """
    rng = np.random.default_rng(seed)
    case = Case(name, seed, build)
    channels = case.build["channels"]
    groups = channels // case.build["lanes"]
    n, log2n = SWEEP_SAMPLES, 8
    write_profile(case, 0, n, log2n, first=EARLY_SPAN[0], count=EARLY_SPAN[1])
    write_profile(case, 1, n, log2n, first=LATE_SPAN[0], count=LATE_SPAN[1])
    load_window(case, 0, rect_window(n))
    cstride, hstride = layout(channels, n)
    push_desc(case, 0x40000000, cstride, hstride, 2 * SWEEP_PAIRS)
    case.mem["stall"] = stall
    enable(case)

    # Spacing at which the late read would start as the early chirp's last
    # kept bin leaves FFT C. The stages outside the FFTs and the DMA come on
    # top, and the datasheet gives no figure for them, so the sweep runs on
    # past the tail.
    pipeline = 2 * fft_latency(case, log2n, False) + fft_latency(case, log2n, True)
    header = (groups - 1) * n + pipeline + EARLY_SPAN[0] + EARLY_SPAN[1] - 1
    step = n // 8
    spacings = [header + k * step for k in range(SWEEP_PAIRS)]
    settle = (groups - 1) * n + pipeline + n + LATE_TO_EARLY_SLACK

    t = case.t_hi + 200
    case.wait(t - 100)
    for k, spacing in enumerate(spacings):
        chirp_at(case, rng, t, 0, n, frame=(k == 0))
        chirp_at(case, rng, t + spacing, 1, n)
        t += spacing + settle
    case.wait(t + 10000)
    finish(case, [FIRST_FRAME])
    case.info["sweep_spacings"] = spacings

    def check(result):
        written = [rec for rec in result["chirps"] if "image" in rec]
        expect(len(written) == 2 * SWEEP_PAIRS, f"{len(written)} chirps written")
        spans = {(rec["bin_first"], rec["kept"]) for rec in written}
        expect(spans == {EARLY_SPAN, LATE_SPAN}, f"spans {spans}")

    case.self_check = check
    return case


def top_slot_release_sweep(seed):
    return _slot_sweep("top_slot_release_sweep", "large", seed)


def top_slot_release_sweep_small(seed):
    return _slot_sweep("top_slot_release_sweep_small", "small", seed, stall=(20, 20, 10))


CASES = {f.__name__: f for f in (top_slot_release_large, top_slot_release_small,
                                  top_slot_release_sweep, top_slot_release_sweep_small)}
