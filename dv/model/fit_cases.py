# ----------------------------------------------------------------------------
# fit_cases.py : top-level cases of the fitted phase correction
# ----------------------------------------------------------------------------

import math

import numpy as np

from hrsmodel import regs as R
from hrsmodel.case import Case
from hrsmodel.estimator import ACCEPTED, CAUSE_BITS, HELD, SEED, STALE
from hrsmodel.phase import coef_from_poly, phase_turns
from hrsmodel.reference import extract
from scenario import (FIRST_FRAME, GUARD, Scene, bank_release_cycles, chirp_train,
                      drain_completions, enable, hann_window, layout, load_basis, load_window,
                      prof_bins, push_desc, random_cond, read_counters, set_loaded,
                      table_written, to_int16, window_padded, write_cond, write_fit,
                      write_seed, write_size)

REF_DELAY = 1.5
FIT_TOLERANCE_RAD = 0.03


# ============================================================================
# Self-checks
# ============================================================================

def expect(condition, text):
    if not condition:
        raise SystemExit(f"case check failed: {text}")


def fits(result):
    """Decided chirps in order, abandoned ones left out."""
    return [rec for rec in result["chirps"] if rec.get("fit") is not None]


def cause(*names):
    return sum(1 << CAUSE_BITS[name] for name in names)


def fit_error_rad(rec, scene):
    """Largest difference of the applied phase to e(n) over the stored samples.

    The fit leaves out c_0, so a linear term of e(n) is not corrected and is
    removed from the comparison. The running sum also lags e(n) by about
    (1 + delay) / 2 samples, which stays below the tolerance here.
    """
    samples = rec["samples"]
    n = np.arange(samples)
    got = phase_turns(rec["fit"]["applied"], rec["log2n"])[:samples]
    difference = scene.error(n) - got
    line = np.polyval(np.polyfit(n, difference, 1), n)
    return float(np.abs(difference - line).max() * 2 * math.pi)


def phase_difference_rad(first, second):
    samples = first["samples"]
    n = np.arange(samples)
    difference = (phase_turns(first["fit"]["applied"], first["log2n"])
                  - phase_turns(second["fit"]["applied"], second["log2n"]))[:samples]
    line = np.polyval(np.polyfit(n, difference, 1), n)
    return float(np.abs(difference - line).max() * 2 * math.pi)


# ============================================================================
# Setup
# ============================================================================

def setup_profile(case, profile, scene, samples, log2n, order, bank=0, window_bank=0,
                  **limits):
    write_size(case, profile, samples, log2n, order, bank, window_bank)
    base = R.PROFILE_BASE + 0x40 * profile
    case.write(base + 0x04, prof_bins(0, 1 << log2n), label=f"PROF_BINS{profile}")
    case.write(base + 0x0C, scene.curvature & 0xFFFFFFFF, label=f"PROF_CURVATURE{profile}")
    write_fit(case, profile, ref_step=scene.ref_step, scale=scene.scale, **limits)


def quiet_reference_conditioner(case):
    """Gain and slow DC removal only, so the reference keeps its phase.

    A short DC time constant follows the reference tone itself and bends its
    phase by several hundredths of a radian, which the residual limit rejects.
    """
    gain = int(0.95 * (1 << 16))
    write_cond(case, "ref", gain, 0, 0, gain, dc_shift=14)


def ref_chirp(scene, rng, samples, channels, phase0=None, reference=None, beats=None,
              amplitude=8000.0, noise=20.0):
    if reference is None:
        phase0 = rng.uniform() if phase0 is None else phase0
        reference = scene.reference(rng, samples, phase0)
    return scene.chirp_data(rng, channels, samples, reference, beats=beats,
                            amplitude=amplitude, noise=noise)


def finish(case, frames):
    drain_completions(case, frames)
    read_counters(case)
    case.drain_marker(final=True)
    case.end()


def drifted(poly, rng, amount):
    return [p * (1 + rng.uniform(-amount, amount)) for p in poly]


# ============================================================================
# Basic fitted frames
# ============================================================================

def _basic(name, build, seed):
    rng = np.random.default_rng(seed)
    case = Case(name, seed, build)
    channels = case.build["channels"]
    if build == "large":
        n, log2n, samples, order, profile, bank, window_bank = 1024, 10, 1024, 7, 0, 0, 0
        window = hann_window(n)
    else:
        n, log2n, samples, order, profile, bank, window_bank = 512, 9, 500, 6, 2, 1, 1
        window = window_padded(samples, n)
    scene = Scene(300e6, samples, REF_DELAY, log2n)
    poly = scene.random_error(rng, 2.0, samples)

    setup_profile(case, profile, scene, samples, log2n, order, bank, window_bank,
                  jump_limit=16, hold_limit=8, residual_limit=100000, gate_limit=2000)
    random_cond(case, rng, channels)
    quiet_reference_conditioner(case)
    load_basis(case, bank, samples, log2n)
    load_window(case, window_bank, window)
    cstride, hstride = layout(channels, n)
    push_desc(case, 0x10000000, cstride, hstride, 4)
    enable(case)
    t = case.t_hi + 200
    case.wait(t - 100)

    # the error drifts a little from chirp to chirp
    plan = []
    for k in range(4):
        scene.poly = drifted(poly, rng, 0.03)
        plan.append(dict(samples=samples, log2n=log2n, profile=profile, frame=(k == 0),
                         data=ref_chirp(scene, rng, samples, channels), reference=True,
                         poly=list(scene.poly)))
    end = chirp_train(case, rng, t, plan, period=4)
    case.wait(end)
    finish(case, [FIRST_FRAME])

    def check(result):
        decided = fits(result)
        expect(len(decided) == 4, "four decisions")
        for k, rec in enumerate(decided):
            expect(rec["fit"]["decision"] == ACCEPTED, f"chirp {k} not accepted")
            expect(rec["fit"]["identity"] == k + 1, f"chirp {k} identity")
            scene.poly = plan[k]["poly"]
            error = fit_error_rad(rec, scene)
            expect(error < FIT_TOLERANCE_RAD, f"chirp {k} fit error {error:.4f} rad")

    case.self_check = check
    return case


def top_est_basic_large(seed):
    return _basic("top_est_basic_large", "large", seed)


def top_est_basic_small(seed):
    return _basic("top_est_basic_small", "small", seed)


# ============================================================================
# Linearization with fitted coefficients
# ============================================================================

def top_lin_fitted(seed):
    rng = np.random.default_rng(seed)
    case = Case("top_lin_fitted", seed, "large")
    channels = case.build["channels"]
    n, log2n, order = 1024, 10, 7

    # The S = N chain misses at long delays, so the target's delay must fit in
    # the N - S samples of zero padding: S = 768 leaves 256 for 86.
    samples = 768
    scene = Scene(100e6, samples, REF_DELAY, log2n)
    beat = -(0.9 * 0.5 - 0.37 / n)
    delay = scene.delay_of(beat)
    expect(delay <= n - samples, f"target delay {delay:.1f} exceeds the padding")
    poly = scene.random_error(rng, 2.0, samples)

    setup_profile(case, 0, scene, samples, log2n, order, jump_limit=16, hold_limit=8,
                  residual_limit=100000)
    load_basis(case, 0, samples, log2n)
    load_window(case, 0, window_padded(samples, n))
    cstride, hstride = layout(channels, n)
    push_desc(case, 0x30000000, cstride, hstride, 2)
    enable(case)
    t = case.t_hi + 200
    case.wait(t - 100)
    plan = []
    for k in range(2):
        data = ref_chirp(scene, rng, samples, channels, beats=[beat] * channels,
                         amplitude=0.5 * 32767, noise=0.0)
        plan.append(dict(samples=samples, log2n=log2n, frame=(k == 0), data=data,
                         reference=True))
    end = chirp_train(case, rng, t, plan, period=8)
    case.wait(end)
    finish(case, [FIRST_FRAME])
    case.info["figures"] = ["linearization"]
    case.info["linearization"] = dict(beat=beat, delay=delay, poly=poly,
                                      d_turns=scene.curvature_turns, bandwidth=100e6,
                                      curvature=scene.curvature, samples=samples,
                                      stem="lin_fitted", uncorrected_must_miss=True)

    def check(result):
        decided = fits(result)
        expect([rec["fit"]["decision"] for rec in decided] == [ACCEPTED] * 2,
               "both chirps accepted")
        for rec in decided:
            error = fit_error_rad(rec, scene)
            expect(error < FIT_TOLERANCE_RAD, f"fit error {error:.4f} rad")

    case.self_check = check
    return case


# ============================================================================
# Robustness of the fit
# ============================================================================

def _burst(rng, length, amplitude):
    k = np.arange(length)
    start = rng.uniform(0.2, 0.45) * rng.choice([-1, 1])
    return amplitude * np.exp(2j * np.pi * (start * k + rng.uniform()))


def _saturated(reference):
    rail = 32767
    return np.where(reference.real >= 0, rail, -rail) + 1j * np.where(reference.imag >= 0,
                                                                         rail, -rail)


def top_est_robust(seed):
    rng = np.random.default_rng(seed)
    case = Case("top_est_robust", seed, "large")
    channels = case.build["channels"]
    n, log2n, samples, order, profile = 256, 8, 256, 6, 1
    hold_limit = 7
    scene = Scene(200e6, samples, REF_DELAY, log2n)
    poly = scene.random_error(rng, 1.5, samples)

    setup_profile(case, profile, scene, samples, log2n, order, jump_limit=8,
                  hold_limit=hold_limit, residual_limit=100000, gate_limit=600)
    load_basis(case, 0, samples, log2n)
    load_window(case, 0, hann_window(n))
    cstride, hstride = layout(channels, n)
    push_desc(case, 0x50000000, cstride, hstride, 13)
    case.write(R.IRQ_ENABLE, R.IRQ["STALE"], label="IRQ_ENABLE STALE")
    enable(case)
    t = case.t_hi + 200
    case.wait(t - 100)

    def reference(kind):
        signal = scene.reference(rng, samples, rng.uniform())
        if kind == "burst":
            signal[100:130] += _burst(rng, 30, 12000)
        elif kind == "clipped":
            signal[50:53] = 32767 + 1j * signal[50:53].imag
        elif kind == "saturated":
            signal = _saturated(signal)
        return signal

    # (kind, beats per stream, tlast positions, causes that must be set); a bad
    # chirp may set more, as a SHORT one does with its partial projection
    full = [samples] * 4
    last = [samples - 1] * 4
    plan_spec = [
        ("clean", full, last, 0),
        ("clean", full, last, 0),
        ("burst", full, last, cause("JUMPS")),
        ("clipped", full, last, cause("CLIP")),
        ("clean", [samples - 20] + full[1:], [None] + last[1:], cause("SHORT")),
        ("clean", [samples + 3] + full[1:], last, cause("LONG")),
        ("clean", full, [samples - 1, samples - 1, samples - 3, samples - 1],
         cause("MISALIGNED")),
        ("saturated", full, last, cause("CLIP", "JUMPS")),
        ("saturated", full, last, cause("CLIP", "JUMPS")),
        ("saturated", full, last, cause("CLIP", "JUMPS")),
        ("saturated", full, last, cause("CLIP", "JUMPS")),
        ("clean", full, last, 0),
        ("clean", full, last, 0),
    ]
    plan = []
    for k, (kind, beats, tlast, _) in enumerate(plan_spec):
        if k == len(plan_spec) - 2:
            scene.poly = drifted(poly, rng, 0.15)
        data = ref_chirp(scene, rng, samples, channels, reference=reference(kind))
        plan.append(dict(samples=samples, log2n=log2n, profile=profile, frame=(k == 0),
                         data=data, reference=True, beats=beats, tlast_at=tlast))

    # stream 0 of a LONG chirp carries extra beats
    long_item = plan[5]
    i, q = long_item["data"][0]
    long_item["data"][0] = (np.vstack([i, i[:3]]), np.vstack([q, q[:3]]))
    t = chirp_train(case, rng, t, plan[:7], period=4)
    case.wait(t - 200)
    case.drain_marker()
    end = chirp_train(case, rng, t, plan[7:], period=4)
    case.wait(end)
    finish(case, [FIRST_FRAME])

    def check(result):
        decided = fits(result)
        kinds = [rec["fit"]["decision"] for rec in decided]
        want = [ACCEPTED, ACCEPTED] + [HELD] * 6 + [STALE] * 3 + [ACCEPTED] * 2
        expect(kinds == want, f"decisions {kinds}")
        for rec, (_, _, _, causes) in zip(decided, plan_spec):
            got = rec["fit"]["causes"]
            expect(got & causes == causes and bool(got) == bool(causes),
                   f"chirp {rec['chirp']} causes {got:#x}, wanted {causes:#x}")
        held = decided[1]["fit"]["applied"]
        for rec in decided[2:11]:
            expect(rec["fit"]["applied"] == held, f"chirp {rec['chirp']} changed E")
            expect(rec["fit"]["identity"] == 2, f"chirp {rec['chirp']} identity")
        expect(decided[8]["fit"]["hold"] == hold_limit, "stale at the hold limit")
        expect(sum(rec["fit"]["became_stale"] for rec in decided) == 1, "one STALE")
        expect(decided[11]["fit"]["applied"] != held, "no update after saturation")
        expect(decided[11]["fit"]["identity"] == 3, "identity after saturation")

    case.self_check = check
    return case


# ============================================================================
# Phase wrap inside a reference burst
# ============================================================================

def _burst_found(clean, corrupted, plaus_limit):
    """Burst samples that the extractor must flag, judged from the scene.

    The margins cover how far the magnitude average and the coasted
    prediction can stray from the clean reference over the burst.
    """
    ratio = np.abs(corrupted) / np.abs(clean)
    turns = np.abs(np.angle(corrupted / clean)) / (2 * math.pi)
    return (ratio < 0.6) | (ratio > 1.4) | (turns > 2 * plaus_limit / 256)


def top_est_wrap_burst(seed):
    rng = np.random.default_rng(seed)
    case = Case("top_est_wrap_burst", seed, "large")
    channels = case.build["channels"]
    n, log2n, samples, order, profile, bank = 512, 9, 512, 6, 3, 1
    jump_limit, plaus_limit = 32, 4
    scene = Scene(100e6, samples, REF_DELAY, log2n)
    scene.random_error(rng, 2.0, samples)
    setup_profile(case, profile, scene, samples, log2n, order, bank, 1, jump_limit=jump_limit,
                  hold_limit=8, residual_limit=200000, gate_limit=1500,
                  plaus_limit=plaus_limit)
    load_basis(case, bank, samples, log2n)
    load_window(case, 1, hann_window(n))
    cstride, hstride = layout(channels, n)
    push_desc(case, 0x60000000, cstride, hstride, 5)
    enable(case)
    t = case.t_hi + 200
    case.wait(t - 100)

    # Each burst is centred on the sample where the reference phase crosses
    # the CORDIC's branch cut (0) or the half turn. A burst longer than the
    # jump limit corrupts its reference, and a shorter one is coasted.
    short_length, long_length, centre = 12, jump_limit + 8, 250
    sample = np.arange(samples)
    clean_turns = ((scene.ref_step / 2 ** 32) * sample + scene.error(sample)
                   - scene.error(sample - REF_DELAY))

    def crossing_reference(target, kind, length):
        phase0 = (target - clean_turns[centre] + 0.5 / 2 ** 10) % 1.0
        clean = scene.reference(rng, samples, phase0)
        signal = clean.copy()
        span = slice(centre - length // 2, centre + length // 2)
        if kind == "strong":
            signal[span] += _burst(rng, length, 12000)
        else:
            signal[span] *= 0.005
        turns = np.floor(clean_turns[span] + phase0 - target)
        expect(np.ptp(turns) >= 1, f"no crossing of {target} turns inside the burst")
        found = _burst_found(clean[span], signal[span], plaus_limit)
        expect(found.all(), f"burst samples {np.flatnonzero(~found) + span.start} look clean")
        return signal

    references = [scene.reference(rng, samples, rng.uniform()),
                  crossing_reference(0.0, "strong", long_length),
                  crossing_reference(0.0, "strong", short_length),
                  crossing_reference(0.5, "weak", short_length),
                  scene.reference(rng, samples, rng.uniform())]
    bursts = [0, long_length, short_length, short_length, 0]
    corrupted = [length > jump_limit for length in bursts]
    plan = [dict(samples=samples, log2n=log2n, profile=profile, frame=(k == 0),
                 data=ref_chirp(scene, rng, samples, channels, reference=reference),
                 reference=True) for k, reference in enumerate(references)]
    end = chirp_train(case, rng, t, plan, period=4)
    case.wait(end)
    finish(case, [FIRST_FRAME])

    def check(result):
        decided = fits(result)
        expect(len(decided) == len(references), f"{len(decided)} decided chirps")
        kinds = [rec["fit"]["decision"] for rec in decided]
        want = [HELD if bad else ACCEPTED for bad in corrupted]
        expect(kinds == want, f"decisions {kinds}, wanted {want}")

        # every burst sample flagged, and none of the reference around it
        for rec, length, bad in zip(decided, bursts, corrupted):
            jumps = rec["fit"]["jumps"]
            if bad:
                expect(rec["fit"]["causes"] & cause("JUMPS"), f"chirp {rec['chirp']} not JUMPS")
                expect(jumps >= length, f"chirp {rec['chirp']} flagged {jumps} of {length}")
            else:
                expect(jumps == length, f"chirp {rec['chirp']} flagged {jumps} of {length}")

        # The coefficients of every chirp come from an accepted fit of a
        # reference that was not corrupted.
        origin = {rec["fit"]["identity"]: k for k, rec in enumerate(decided)
                  if rec["fit"]["decision"] == ACCEPTED}
        for k, rec in enumerate(decided):
            source = origin.get(rec["fit"]["identity"])
            expect(source is not None and source <= k and not corrupted[source],
                   f"chirp {rec['chirp']} applies fit {rec['fit']['identity']}")
            expect(rec["fit"]["applied"] == decided[source]["fit"]["applied"],
                   f"chirp {rec['chirp']} applies other coefficients than its fit")

        for rec, length in zip(decided, bursts):
            if rec["fit"]["decision"] != ACCEPTED:
                continue
            error = fit_error_rad(rec, scene)
            expect(error < FIT_TOLERANCE_RAD, f"chirp {rec['chirp']} fit error {error:.4f} rad")
            if length:
                difference = phase_difference_rad(rec, decided[0])
                expect(difference < 0.01, f"chirp {rec['chirp']} differs by {difference:.4f} rad")

    case.self_check = check
    return case


# ============================================================================
# Weak bursts on the reference
# ============================================================================

# Fit limits of the interface datasheet's recommended settings. The reset
# values leave the residual and gate limits open and the jump limit at 64.
RECOMMENDED_LIMITS = dict(jump_limit=16, hold_limit=8, residual_limit=100000,
                          gate_limit=2000)
RESET_JUMP_LIMIT = 64
WEAK_BURSTS = (0.2, 0.2, 0.5, 0.9)


def _tone(rng, length, amplitude, step):
    k = np.arange(length)
    return amplitude * np.exp(2j * np.pi * (step * k + rng.uniform()))


def _partly_accepted(rng, scene, clean, length, amplitude, jump_limit):
    """A burst of which a magnitude window of a quarter of the average would
    take at least half the samples as good, and after which the extractor
    stays on the reference. With such a window the chirp passes the jump
    limit with the burst's phase error in its fit, so these are the bursts
    that the extractor's window of an eighth must flag."""
    samples = len(clean)
    for _ in range(500):
        size = int(rng.integers(length // 2, length + 1))
        start = int(rng.integers(64, samples - 64 - size))
        signal = clean.copy()
        signal[start:start + size] += _tone(rng, size, amplitude,
                                            rng.uniform(0.005, 0.45) * rng.choice([-1, 1]))
        i, q = to_int16(signal)
        _, flags, count = extract(i, q, np.zeros(samples, dtype=bool), scene.ref_step, 4,
                                  window=2)
        taken = size - int(np.sum(flags[start:start + size]))
        if count <= jump_limit and 2 * taken >= size:
            return signal
    raise SystemExit("case check failed: no partly accepted burst found")


def top_est_weak_burst(seed):
    rng = np.random.default_rng(seed)
    case = Case("top_est_weak_burst", seed, "large")
    channels = case.build["channels"]
    n, log2n, order, samples = 1024, 10, 7, 768
    amplitude = 16000.0
    length = int(0.05 * samples)
    scene = Scene(100e6, samples, REF_DELAY, log2n)
    beat = -(0.9 * 0.5 - 0.37 / n)
    delay = scene.delay_of(beat)
    expect(delay <= n - samples, f"target delay {delay:.1f} exceeds the padding")
    poly = scene.random_error(rng, 2.0, samples)

    # profile 0 at the recommended limits, profile 1 at the reset values
    setup_profile(case, 0, scene, samples, log2n, order, **RECOMMENDED_LIMITS)
    write_size(case, 1, samples, log2n, order)
    base = R.PROFILE_BASE + 0x40
    case.write(base + 0x04, prof_bins(0, n), label="PROF_BINS1")
    case.write(base + 0x0C, scene.curvature & 0xFFFFFFFF, label="PROF_CURVATURE1")
    case.write(base + 0x08, scene.ref_step & 0xFFFFFFFF, label="PROF_REF_STEP1")
    case.write(base + 0x28, scene.scale & 0xFFFFFFFF, label="PROF_SCALE1")
    load_basis(case, 0, samples, log2n)
    load_window(case, 0, window_padded(samples, n))
    cstride, hstride = layout(channels, n)
    kinds = [None] + list(WEAK_BURSTS) + [None]
    push_desc(case, 0x38000000, cstride, hstride, 2 * len(kinds))
    enable(case)
    t = case.t_hi + 200
    case.wait(t - 100)

    # The weakest bursts are drawn as above, the others cover 5% of the chirp
    # at a drawn place and rate
    plan = []
    for profile, jump_limit in ((0, RECOMMENDED_LIMITS["jump_limit"]), (1, RESET_JUMP_LIMIT)):
        for strength in kinds:
            reference = scene.reference(rng, samples, rng.uniform(), amplitude=amplitude)
            if strength == WEAK_BURSTS[0]:
                reference = _partly_accepted(rng, scene, reference, length,
                                             strength * amplitude, jump_limit)
            elif strength is not None:
                start = int(rng.integers(64, samples - 64 - length))
                step = rng.uniform(0.005, 0.45) * rng.choice([-1, 1])
                reference[start:start + length] += _tone(rng, length, strength * amplitude,
                                                         step)
            if strength is not None:
                expect(np.abs(reference).max() < 32767, "burst clips")
            data = ref_chirp(scene, rng, samples, channels, reference=reference,
                             beats=[beat] * channels, amplitude=0.5 * 32767, noise=0.0)
            plan.append(dict(samples=samples, log2n=log2n, profile=profile,
                             frame=not plan, data=data, reference=True, burst=strength))
    end = chirp_train(case, rng, t, plan, period=8)
    case.wait(end)
    finish(case, [FIRST_FRAME])
    case.info["figures"] = ["linearization"]
    case.info["linearization"] = dict(beat=beat, delay=delay, poly=poly,
                                      d_turns=scene.curvature_turns, bandwidth=100e6,
                                      curvature=scene.curvature, samples=samples,
                                      stem="weak_burst", uncorrected_must_miss=True)

    # A held chirp applies its profile's last accepted fit. The coefficients
    # of an accepted chirp are judged by the linearization figures of every
    # chirp, which check_case.py measures as for top_lin_fitted.
    def check(result):
        decided = fits(result)
        expect(len(decided) == len(plan), f"{len(decided)} decided chirps")
        last_good = {}
        for rec, item in zip(decided, plan):
            decision = rec["fit"]["decision"]
            if item["burst"] is None:
                expect(decision == ACCEPTED, f"clean chirp {rec['chirp']} not accepted")
            else:
                expect(decision in (ACCEPTED, HELD), f"chirp {rec['chirp']} decision {decision}")
            if decision == ACCEPTED:
                last_good[item["profile"]] = rec["fit"]
            else:
                good = last_good[item["profile"]]
                expect(rec["fit"]["applied"] == good["applied"]
                       and rec["fit"]["identity"] == good["identity"],
                       f"held chirp {rec['chirp']} applies other coefficients")

    case.self_check = check
    return case


# ============================================================================
# Review items: start phase, profile changes, table refusals, RESET_FIT
# ============================================================================

def top_est_review(seed):
    rng = np.random.default_rng(seed)
    case = Case("top_est_review", seed, "large")
    channels = case.build["channels"]
    n, log2n, profile = 256, 8, 1
    scene = Scene(200e6, n, REF_DELAY, log2n)
    errors = []
    for _ in range(4):
        errors.append(scene.random_error(rng, 1.5, n))
    seed_coef = coef_from_poly([0, 0.01, -0.03, 0.02], log2n)
    limits = dict(jump_limit=16, hold_limit=16, residual_limit=200000, gate_limit=300)

    setup_profile(case, profile, scene, n, log2n, 5, 0, **limits)
    write_seed(case, profile, seed_coef)
    load_basis(case, 0, n, log2n)
    load_basis(case, 1, n, log2n)
    load_window(case, 0, hann_window(n))
    cstride, hstride = layout(channels, n)
    for frame in range(4):
        push_desc(case, 0x70000000 + 0x01000000 * frame, cstride, hstride, 5)
    enable(case)

    def chirp(error, phase0=None, reference=None, frame=False, samples=n):
        scene.poly = errors[error]
        if reference is None:
            phase0 = rng.uniform() if phase0 is None else phase0
            reference = scene.reference(rng, samples, phase0)
        return dict(samples=samples, log2n=log2n, profile=profile, frame=frame,
                    reference=True, error=error,
                    data=ref_chirp(scene, rng, samples, channels, reference=reference))

    # frame 0: start phases, then a gate rejection
    scene.poly = errors[0]
    first = scene.reference(rng, n, rng.uniform(0.05, 0.45))
    plan0 = [chirp(0, reference=first, frame=True), chirp(0, reference=-first),
             chirp(0, phase0=0.5 - 1e-3), chirp(0, phase0=rng.uniform()), chirp(1)]
    t = case.t_hi + 200
    case.wait(t - 100)
    t = chirp_train(case, rng, t, plan0, period=4)

    # frame 1: order 5 to 6
    case.wait(t - 1500)
    write_size(case, profile, n, log2n, 6, 0)
    plan1 = [chirp(1, frame=True), chirp(1)]
    t = chirp_train(case, rng, t, plan1, period=4)

    # frame 2: basis bank 0 to 1, and refusals while bank 1 is in use
    case.wait(t - 1500)
    write_size(case, profile, n, log2n, 6, 1)
    plan2 = [chirp(2, frame=True), chirp(2)]
    in_use = t + 300
    t = chirp_train(case, rng, t, plan2, period=4)
    case.wait(in_use)
    case.write(R.BASIS_ADDR, (1 << R.BASIS_BANK_BIT) | 40, label="BASIS_ADDR bank 1 in use")
    case.write(R.BASIS_DATA, 0x1234, refused=True, label="BASIS_DATA write, bank in use")
    case.read_refused(R.BASIS_DATA, label="BASIS_DATA read, bank in use")
    case.read(R.BASIS_ADDR, label="BASIS_ADDR index held")

    # bank 0 reads once every chirp has left it, then frame 3 with S from 256
    # to 200 in the reloaded bank 1
    case.wait(plan2[-1]["last"] + bank_release_cycles(case, log2n))
    case.write(R.BASIS_ADDR, (1 << R.BASIS_MATRIX_BIT) | 70, label="BASIS_ADDR matrix 70")
    case.read(R.BASIS_DATA, label="M_86 of bank 0", table=True)
    case.read(R.BASIS_DATA, label="M_87 of bank 0", table=True)
    case.read(R.BASIS_ADDR, label="BASIS_ADDR at 72")
    case.write(R.BASIS_DATA, 0x5, refused=True, label="BASIS_DATA matrix index 72")
    case.read_refused(R.BASIS_DATA, label="BASIS_DATA read, matrix index 72")
    case.write(R.BASIS_ADDR, 8 * 17 + 6, label="BASIS_ADDR basis bank 0 sample 17")
    for k in range(3):
        case.read(R.BASIS_DATA, label=f"basis word {8 * 17 + 6 + k}", table=True)
    case.read(R.BASIS_ADDR, label="BASIS_ADDR after reads")
    samples = 200
    load_basis(case, 1, samples, log2n)
    write_size(case, profile, samples, log2n, 6, 1)
    t = max(t, case.t_hi + 400)
    case.wait(t - 200)
    case.drain_marker()
    plan3 = [chirp(3, frame=True, samples=samples), chirp(3, samples=samples)]
    t = chirp_train(case, rng, t, plan3, period=4)

    # RESET_FIT of profile 1, then a rejected and an accepted fit, then the
    # reset of another profile leaves profile 1's gate in place
    case.wait(t - 1500)
    case.write(R.CTRL, 1 | (1 << (R.CTRL_RESET_FIT + profile)), label="CTRL RESET_FIT 1")
    case.read(R.CTRL, label="CTRL reads ENABLE only")
    scene.poly = errors[3]
    clipped = scene.reference(rng, samples, rng.uniform())
    clipped[30] = 32767 + 1j * clipped[30].imag
    plan4 = [chirp(3, reference=clipped, samples=samples), chirp(3, samples=samples)]
    t = chirp_train(case, rng, t, plan4, period=4)
    case.wait(t - 1500)
    case.write(R.CTRL, 1 | (1 << (R.CTRL_RESET_FIT + 3)), label="CTRL RESET_FIT 3")
    end = chirp_train(case, rng, t, [chirp(0, samples=samples)], period=4)
    case.wait(end)
    finish(case, [FIRST_FRAME + k for k in range(4)])
    case.info["review"] = dict(errors=errors)

    def check(result):
        decided = fits(result)
        kinds = [rec["fit"]["decision"] for rec in decided]
        want = [ACCEPTED] * 4 + [HELD] + [ACCEPTED] * 6 + [SEED, ACCEPTED, HELD]
        expect(kinds == want, f"decisions {kinds}")
        expect(decided[4]["fit"]["causes"] == cause("GATE"), "gate rejection in frame 0")
        expect(decided[13]["fit"]["causes"] == cause("GATE"), "gate after RESET_FIT 3")
        for k in (5, 7, 9, 12):
            expect(not decided[k]["fit"]["gate"], f"chirp {k} gated after a profile change")
        expect(decided[1]["fit"]["applied"] == decided[0]["fit"]["applied"],
               "half-turn start phase changed E")
        for k in (2, 3):
            difference = phase_difference_rad(decided[k], decided[0])
            expect(difference < 0.005, f"start phase of chirp {k} moved E by {difference:.4f}")
        expect(decided[11]["fit"]["applied"] == seed_coef, "SEED after RESET_FIT")
        expect(decided[11]["fit"]["identity"] == 0, "identity after RESET_FIT")

    case.self_check = check
    return case


# ============================================================================
# Resets during a fit
# ============================================================================

def top_est_reset(seed):
    rng = np.random.default_rng(seed)
    case = Case("top_est_reset", seed, "large")
    channels = case.build["channels"]
    n, log2n, order, profile = 256, 8, 4, 0
    scene = Scene(200e6, n, REF_DELAY, log2n)
    scene.random_error(rng, 1.5, n)
    limits = dict(jump_limit=16, hold_limit=8, residual_limit=200000, gate_limit=1000)

    def configure(base, count):
        setup_profile(case, profile, scene, n, log2n, order, **limits)
        cstride, hstride = layout(channels, n)
        push_desc(case, base, cstride, hstride, count)
        enable(case)

    def chirps(count, frame=True, clip_last=False):
        plan = []
        for k in range(count):
            reference = scene.reference(rng, n, rng.uniform())
            if clip_last and k == count - 1:
                reference[20] = 32767 + 1j * reference[20].imag
            plan.append(dict(samples=n, log2n=log2n, profile=profile, frame=frame and k == 0,
                             reference=True,
                             data=ref_chirp(scene, rng, n, channels, reference=reference)))
        return plan

    # The tables are loaded once, because RAM contents survive a reset. The
    # reset clears LOADED and the bank's written flag, so one word is written
    # again after each reset, with the value the RAM still holds, and LOADED
    # is set again.
    _, matrix, shifts = load_basis(case, 0, n, log2n)
    load_window(case, 0, hann_window(n))
    configure(0x21000000, 3)
    t = case.t_hi + 200
    case.wait(t - 100)

    # reset in the decision of an accepted fit
    plan = chirps(2)
    t = chirp_train(case, rng, t, plan, period=4)
    reset1 = plan[-1]["last"] + GUARD + 4
    case.reset(reset1, 10)
    case.wait(reset1 + 2)
    case.first_after_reset("R", R.COUNTER_OFFSET["CNT_FIT_ACCEPT"], expected=0,
                           label="CNT_FIT_ACCEPT first cycle after reset")
    case.write(R.BASIS_ADDR, 1 << R.BASIS_MATRIX_BIT, label="BASIS_ADDR matrix 0")
    case.write(R.BASIS_DATA, shifts[0] & 0x3F, label="SH_0 rewritten after reset")
    table_written(case, 0)
    set_loaded(case, 0)

    # reset in the decision of a rejected fit
    configure(0x22000000, 3)
    t = max(t, case.t_hi + 200)
    case.wait(t - 100)
    plan = chirps(2, clip_last=True)
    t = chirp_train(case, rng, t, plan, period=4)
    reset2 = plan[-1]["last"] + GUARD + 4
    case.reset(reset2, 20)
    case.wait(reset2 + 2)
    case.first_after_reset("W", R.BASIS_ADDR, data=(1 << R.BASIS_MATRIX_BIT) | 9,
                           label="BASIS_ADDR first cycle after reset")
    case.read(R.BASIS_ADDR, label="BASIS_ADDR after the first write")
    case.read(R.BASIS_DATA, label="M_11 zero while the bank is unwritten", table=True)
    case.write(R.BASIS_DATA, matrix[1][2] & 0x3FFFF, label="M_12 rewritten after reset")
    table_written(case, 0)
    case.write(R.BASIS_ADDR, (1 << R.BASIS_MATRIX_BIT) | 9, label="BASIS_ADDR matrix 9")
    case.read(R.BASIS_DATA, label="M_11 kept through the reset", table=True)
    set_loaded(case, 0)

    # clean frame
    configure(0x23000000, 3)
    t = max(t, case.t_hi + 200)
    case.wait(t - 100)
    end = chirp_train(case, rng, t, chirps(3), period=4)
    case.wait(end)
    finish(case, [FIRST_FRAME])

    def check(result):
        generations = {}
        for rec in fits(result):
            generations.setdefault(rec["generation"], []).append(rec["fit"])
        expect(sorted(generations) == [0, 1, 2], "decisions in three reset periods")
        expect([f["identity"] for f in generations[0]] == [1], "first period")
        expect([f["decision"] for f in generations[1]] == [ACCEPTED], "second period")
        last = generations[2]
        expect([f["decision"] for f in last] == [ACCEPTED] * 3, "clean frame accepted")
        expect([f["identity"] for f in last] == [1, 2, 3], "identities restart after reset")
        cut = [rec for rec in result["chirps"] if rec.get("cut_by_reset")
               and rec.get("fit") is None and not rec.get("abandoned")]
        expect(len(cut) == 2, "two decisions cut by the resets")

    case.self_check = check
    return case


# ============================================================================
# Chirps of a basis bank not loaded
# ============================================================================

def top_est_no_basis(seed):
    rng = np.random.default_rng(seed)
    case = Case("top_est_no_basis", seed, "small")
    channels = case.build["channels"]
    n, log2n, order, profile = 256, 8, 4, 2
    scene = Scene(200e6, n, REF_DELAY, log2n)
    scene.random_error(rng, 1.5, n)
    seed_coef = coef_from_poly([0, 0.01, -0.03, 0.02], log2n)
    release = bank_release_cycles(case, log2n)

    # A hold limit of 1 makes the profile stale at the first rejection after
    # a fit, so a chirp wrongly counted as rejected raises STALE.
    limits = dict(jump_limit=16, hold_limit=1, residual_limit=200000, gate_limit=1000)

    def configure(bank, frames):
        setup_profile(case, profile, scene, n, log2n, order, bank, **limits)
        write_seed(case, profile, seed_coef)
        cstride, hstride = layout(channels, n)
        for base, count in frames:
            push_desc(case, base, cstride, hstride, count)
        case.write(R.IRQ_ENABLE, R.IRQ["STALE"], label="IRQ_ENABLE STALE")
        enable(case)

    def chirp(frame=False):
        return dict(samples=n, log2n=log2n, profile=profile, frame=frame, reference=True,
                    data=ref_chirp(scene, rng, n, channels))

    def train(plan):
        start = max(case.t_hi + 200, getattr(case, "next_chirp", 0))
        case.wait(start - 100)
        case.next_chirp = chirp_train(case, rng, start, plan, period=4)
        return plan[-1]["last"]

    # chirps before any table write, and after a refused one
    load_window(case, 0, hann_window(n))
    configure(0, [(0x31000000, 4), (0x32000000, 1), (0x33000000, 1)])
    last = train([chirp(frame=True)])
    case.wait(last + release)
    case.write(R.BASIS_ADDR, (1 << R.BASIS_MATRIX_BIT) | 72, label="BASIS_ADDR matrix 72")
    case.write(R.BASIS_DATA, 0x5, refused=True, label="BASIS_DATA matrix index 72")
    case.read(R.BASIS_ADDR, label="BASIS_ADDR held at 72")
    last = train([chirp()])

    # bank 0 loaded, two fits, then one chirp of the never written bank 1
    case.wait(last + release)
    _, _, shifts = load_basis(case, 0, n, log2n)
    last = train([chirp(), chirp()])
    case.wait(last - 1000)
    write_size(case, profile, n, log2n, order, 1)
    last = train([chirp(frame=True)])
    case.wait(last - 1000)
    write_size(case, profile, n, log2n, order, 0)
    last = train([chirp(frame=True)])
    case.wait(last + release)
    drain_completions(case, [FIRST_FRAME + k for k in range(3)])
    for name in ("CNT_FIT_REJECT", "CNT_FIT_ACCEPT", "CNT_STALE"):
        case.read(R.COUNTER_OFFSET[name], label=f"{name} before the reset")
    case.read(R.IRQ_STATUS, label="IRQ_STATUS before the reset")
    case.read(R.ERR_STATUS, label="ERR_STATUS before the reset")

    # The reset clears LOADED but not the RAM, so one word written back with
    # its own value and LOADED set again make bank 0 fit again.
    quiet = case.t_hi + 200
    case.wait(quiet)
    case.reset(quiet + 20, 10)
    case.wait(quiet + 80)
    configure(0, [(0x34000000, 2)])
    last = train([chirp(frame=True)])
    case.wait(last + release)
    case.write(R.BASIS_ADDR, 1 << R.BASIS_MATRIX_BIT, label="BASIS_ADDR matrix 0")
    case.write(R.BASIS_DATA, shifts[0] & 0x3F, label="SH_0 written back")
    table_written(case, 0)
    set_loaded(case, 0)
    last = train([chirp()])
    case.wait(case.next_chirp)
    finish(case, [FIRST_FRAME])

    def check(result):
        decided = fits(result)
        unfitted = (0, 1, 4, 6)
        expect(len(decided) == 8, "eight decisions")
        for k in unfitted:
            fit = decided[k]["fit"]
            expect(fit["decision"] == SEED and fit["causes"] == cause("NO_BASIS"),
                   f"chirp {k} fitted")
            expect(fit["applied"] == seed_coef and fit["identity"] == 0,
                   f"chirp {k} without seed coefficients")
            expect(fit["hold"] == fit["jumps"] == fit["residual"] == fit["rms"] == 0,
                   f"chirp {k} reports a fit")
        fitted = [decided[k]["fit"] for k in range(8) if k not in unfitted]
        expect([fit["decision"] for fit in fitted] == [ACCEPTED] * 4, "fits accepted")
        expect([fit["identity"] for fit in fitted] == [1, 2, 3, 1], "fit identities")
        expect([fit["gate"] for fit in fitted] == [False, True, True, False],
               "gate kept across the chirp of bank 1")
        names = {rec["name"] for rec in result["records"]}
        expect(not names & {"FIT_REJECT", "STALE"}, f"estimator records {sorted(names)}")

    case.self_check = check
    return case


# ============================================================================
# Host reads of basis banks never written since reset
# ============================================================================

def top_basis_unwritten(seed):
    rng = np.random.default_rng(seed)
    case = Case("top_basis_unwritten", seed, "small")
    index_bits = case.build["log2_nmax"] + 3
    last_word = (1 << index_bits) - 1
    field = 0x3FFFF

    def select(bank, index, matrix=False, label=""):
        case.write(R.BASIS_ADDR, (int(matrix) << R.BASIS_MATRIX_BIT)
                   | (bank << R.BASIS_BANK_BIT) | index, label=f"BASIS_ADDR {label}")

    def read_zero(bank, first, count, matrix=False, when=""):
        table = "matrix" if matrix else "basis"
        select(bank, first, matrix, f"{table} bank {bank} word {first}")
        for k in range(count):
            word = (first + k) & last_word
            case.read_check(R.BASIS_DATA, 0, table=True,
                            label=f"{table} bank {bank} word {word} zero {when}")

    def read_values(bank, first, values, matrix=False, mask=field, when=""):
        table = "matrix" if matrix else "basis"
        select(bank, first, matrix, f"{table} bank {bank} word {first}")
        for k, value in enumerate(values):
            case.read_check(R.BASIS_DATA, value & mask, mask=mask, table=True,
                            label=f"{table} bank {bank} word {first + k} {when}")

    # every table of both banks after the first reset, with the index wrap
    case.wait(20)
    for bank in (0, 1):
        read_zero(bank, 0, 10, when="after reset")
        read_zero(bank, last_word - 3, 6, when="across the wrap")
        read_zero(bank, 0, 9, matrix=True, when="after reset")
        read_zero(bank, 64, 8, matrix=True, when="after reset")
    case.read(R.BASIS_ADDR, label="BASIS_ADDR after the matrix reads")

    # one matrix word of bank 1, read back, bank 0 still zero
    entry = int(rng.integers(1, field))
    shift = int(rng.integers(1, 0x40))
    select(1, 3, True, "matrix bank 1 word 3")
    case.write(R.BASIS_DATA, entry, label="M_03 of bank 1")
    select(1, 8, True, "matrix bank 1 word 8")
    case.write(R.BASIS_DATA, shift, label="SH_1 of bank 1")
    read_values(1, 3, [entry], matrix=True, when="written")
    read_values(1, 8, [shift], matrix=True, mask=0x3F, when="written")
    read_zero(0, 3, 1, matrix=True, when="beside a written bank")
    read_zero(0, 0, 8, when="beside a written bank")

    # one basis sample of bank 0, committed by its row 7
    sample = 5
    rows = [int(v) for v in rng.integers(1, field, size=8)]
    select(0, 8 * sample, label=f"basis bank 0 sample {sample}")
    for k, value in enumerate(rows):
        case.write(R.BASIS_DATA, value, label=f"p_{k}({sample}) of bank 0")
    read_values(0, 8 * sample, rows, when="written")

    # The reset clears the written flags and keeps the RAM, so the words read
    # zero until any word of their bank is written again.
    quiet = case.t_hi + 200
    case.wait(quiet)
    case.reset(quiet + 20, 10)
    case.wait(quiet + 80)
    read_zero(0, 8 * sample, 8, when="after the second reset")
    read_zero(1, 3, 1, matrix=True, when="after the second reset")
    read_zero(1, 8, 1, matrix=True, when="after the second reset")
    select(0, 1, True, "matrix bank 0 word 1")
    case.write(R.BASIS_DATA, entry, label="M_01 of bank 0")
    read_values(0, 8 * sample, rows, when="kept through the reset")
    read_values(0, 1, [entry], matrix=True, when="written after the reset")
    read_zero(1, 3, 1, matrix=True, when="beside a written bank")

    finish(case, [])
    return case


CASES = {f.__name__: f for f in (top_est_basic_large, top_est_basic_small, top_lin_fitted,
                                  top_est_robust, top_est_wrap_burst, top_est_weak_burst,
                                  top_est_review, top_est_reset, top_est_no_basis,
                                  top_basis_unwritten)}
