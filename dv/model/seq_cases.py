# ----------------------------------------------------------------------------
# seq_cases.py : top-level cases of fast chirps and basis-bank loading
# ----------------------------------------------------------------------------

import numpy as np

from hrsmodel import regs as R
from hrsmodel.basis import basis_tables
from hrsmodel.case import Case
from hrsmodel.estimator import ACCEPTED, CAUSE_BITS, HELD, SEED, STALE
from hrsmodel.phase import coef_from_poly
from fit_cases import (REF_DELAY, expect, finish, fits, quiet_reference_conditioner,
                       ref_chirp, setup_profile)
from scenario import (BEAT_PERIOD, FIRST_FRAME, Scene, add_chirp, backend_cycles,
                      bank_release_cycles, chirp_train, enable, hann_window, layout,
                      load_basis, load_window, push_desc, random_cond, set_loaded,
                      table_written, write_seed, write_size)

LIMITS = dict(jump_limit=16, hold_limit=8, residual_limit=100000, gate_limit=2000)
NO_BASIS = 1 << CAUSE_BITS["NO_BASIS"]
BUSY = 1 << CAUSE_BITS["BUSY"]


# ============================================================================
# Helpers
# ============================================================================

def pop_unjudged(case, count, label):
    """Pop records whose order the datasheet leaves open, reading them unchecked."""
    for k in range(count):
        case.read(R.ERR_HEAD, mask=0, label=f"ERR_HEAD {label} {k}")
        case.read(R.ERR_DETAIL, mask=0, label=f"ERR_DETAIL {label} {k}")
        case.write(R.ERR_POP, 1, label=f"ERR_POP {label} {k}")


def beats_before(length, period=BEAT_PERIOD, delay=24, margin=3):
    """Beats of one stream that end at least margin cycles before the next pulse."""
    room = length - delay - margin
    return 0 if room < 0 else int(room // period) + 1


def load_basis_between(case, bank, samples, log2n, pulses, margin=12):
    """Load a bank with every access clear of the given pulses, then set LOADED."""
    values, matrix, shifts = basis_tables(samples, log2n)
    words = [(False, 8 * n + k, int(values[n, k])) for n in range(samples) for k in range(8)]
    words += [(True, 8 * j + k, int(shifts[j] if k == 0 else matrix[j][k]))
              for j in range(9) for k in range(8)]
    table_written(case, bank)
    position = 0
    selected = None
    edges = sorted(pulses)
    while position < len(words):
        start = case.t_hi + margin
        later = [p for p in edges if p + margin > case.t_lo]
        if later and later[0] - margin <= start:
            case.wait(later[0] + margin)
            continue
        stop = later[0] - margin if later else None
        while position < len(words):
            matrix_word, index, value = words[position]
            step = 4 * (2 if selected != matrix_word else 1)
            if stop is not None and case.t_hi + step + 4 >= stop:
                break
            if selected != matrix_word:
                case.write(R.BASIS_ADDR, (int(matrix_word) << R.BASIS_MATRIX_BIT)
                           | (bank << R.BASIS_BANK_BIT) | index,
                           label=f"BASIS_ADDR {'matrix' if matrix_word else 'basis'} bank {bank}")
                selected = matrix_word
            mask = 0x3F if matrix_word and index % 8 == 0 else 0x3FFFF
            case.write(R.BASIS_DATA, value & mask)
            position += 1
        if position < len(words):
            case.wait(later[0] + margin)
    set_loaded(case, bank)


def decided_in(result, frame):
    return [rec for rec in fits(result) if rec["frame"] == frame]


# ============================================================================
# Sequencer glitch: pulses one a cycle, then 10, 100 and 171 apart
# ============================================================================

def _seq_glitch(name, build, seed):
    rng = np.random.default_rng(seed)
    case = Case(name, seed, build)
    channels = case.build["channels"]
    n, log2n, samples, order, profile, bank = 1024, 10, 1024, 7, 0, 0
    scene = Scene(300e6, samples, REF_DELAY, log2n)
    poly = scene.random_error(rng, 2.0, samples)

    setup_profile(case, profile, scene, samples, log2n, order, bank, 0, jump_limit=16,
                  hold_limit=6, residual_limit=400000, gate_limit=2000)
    random_cond(case, rng, channels)
    quiet_reference_conditioner(case)
    timeout = 5000
    case.write(R.TIMING1, timeout, label="TIMING1 timeout")
    load_basis(case, bank, samples, log2n)
    load_window(case, 0, hann_window(n))
    cstride, hstride = layout(channels, n)
    push_desc(case, 0x11000000, cstride, hstride, 2)
    push_desc(case, 0x12000000, cstride, hstride, 300)
    push_desc(case, 0x13000000, cstride, hstride, 6)
    case.write(R.IRQ_ENABLE, R.IRQ["STALE"], label="IRQ_ENABLE STALE")
    enable(case)
    t = case.t_hi + 200
    case.wait(t - 100)

    def good(frame=False):
        return dict(samples=samples, log2n=log2n, profile=profile, frame=frame, reference=True,
                    data=ref_chirp(scene, rng, samples, channels))

    # frame 0: two fits, so the storm finds the profile with a good fit
    t = chirp_train(case, rng, t, [good(True), good()], period=4)
    t += bank_release_cycles(case, log2n)

    # frame 1: a pulse every cycle. The first four chirps take the four
    # chirp-buffer entries, two of them the accumulator buffers, and the
    # rest are dropped at open. The last one closes on the timeout.
    storm = 200
    glitch = t
    for k in range(storm):
        case.pulse(glitch + k, int(k == 0), 1, profile)
    case.info["unordered_log"] = [(glitch, glitch + storm + timeout + 800)]

    # The storm's records overflow the log in an order the datasheet leaves
    # open, so they are popped unread once it is over.
    quiet = glitch + storm + timeout + 1000
    case.wait(quiet)
    case.read(R.ERR_STATUS, label="ERR_STATUS after the storm")
    pop_unjudged(case, R.LOG_DEPTH, "storm")
    case.read(R.ERR_STATUS, label="ERR_STATUS after the pops")
    case.write(R.ERR_STATUS, 0x100, label="ERR_STATUS overflow W1C")
    for name in ("CNT_FIT_REJECT", "CNT_FIT_ACCEPT", "CNT_STALE", "CNT_SHORT", "CNT_DROPPED"):
        case.read(R.COUNTER_OFFSET[name], label=f"{name} after the storm")

    # frame 2: pulses 10, 100 and 171 cycles apart with a few reference
    # beats once the storm's entries are free, then normal chirps, each
    # fitted from its own reference
    spaced = max(case.t_hi + 200, glitch + storm + 4 * backend_cycles(case, log2n) + 4000)
    case.wait(spaced - 100)
    first = True
    for length in (10, 100, 171):
        case.pulse(spaced, int(first), 1, profile)
        first = False
        count = beats_before(length)
        if count:
            add_chirp(case, rng, spaced, samples, beats=[count] * case.build["streams"],
                      data=ref_chirp(scene, rng, samples, channels), reference=True,
                      tlast_at=[None] * case.build["streams"])
        spaced += length
    scene.poly = poly
    groups = channels // case.build["lanes"]
    end = chirp_train(case, rng, spaced, [good(), good(), good()], period=4,
                      gap=4 * groups * n + 2000)
    case.wait(end)
    finish(case, [FIRST_FRAME + k for k in range(3)])

    def check(result):
        before = decided_in(result, 0)
        storm_fits = decided_in(result, 1)
        after = decided_in(result, 2)
        kinds = [rec["fit"]["decision"] for rec in storm_fits + after]
        expect([rec["fit"]["decision"] for rec in before] == [ACCEPTED] * 2, "frame 0 fits")
        expect(kinds == [HELD] * 4 + [STALE] * 3 + [ACCEPTED] * 3,
               f"decisions after frame 0 {kinds}")
        stale = [rec["fit"]["became_stale"] for rec in after]
        expect(stale == [True] + [False] * 5, "STALE from the dropped chirps of the storm")
        expect(after[0]["fit"]["hold"] == 4 + storm - 4 + 1, "hold count after the storm")
        busy = [bool(rec["fit"]["causes"] & BUSY) for rec in storm_fits]
        expect(busy == [False, False, True, True], f"BUSY in the storm {busy}")
        ids = [rec["fit"]["identity"] for rec in before + after[3:]]
        expect(ids == list(range(1, 6)), f"fit identities {ids}")

    case.self_check = check
    return case


def top_seq_glitch(seed):
    return _seq_glitch("top_seq_glitch", "large", seed)


def top_seq_glitch_small(seed):
    return _seq_glitch("top_seq_glitch_small", "small", seed)


# ============================================================================
# Chirps of eight samples with a beat every cycle
# ============================================================================

def _seq_short_chirps(name, build, seed):
    rng = np.random.default_rng(seed)
    case = Case(name, seed, build)
    channels = case.build["channels"]
    n, log2n, samples, order, profile, bank = 256, 8, 8, 7, 1, 1
    scene = Scene(300e6, 256, REF_DELAY, log2n)
    scene.random_error(rng, 0.5, 256)

    setup_profile(case, profile, scene, samples, log2n, order, bank, 0, jump_limit=4,
                  hold_limit=4)
    random_cond(case, rng, channels)
    quiet_reference_conditioner(case)
    load_basis(case, bank, samples, log2n)
    load_window(case, 0, hann_window(n))
    cstride, hstride = layout(channels, n)

    # Each burst has its own frame. The first four chirps of a burst take
    # the four chirp-buffer entries and the rest are dropped at open.
    spacings = (13, 40, 100, 180)
    per_burst = 6
    for k in range(len(spacings)):
        push_desc(case, 0x20000000 + 0x01000000 * k, cstride, hstride, per_burst)
    enable(case)
    groups = channels // case.build["lanes"]
    rest = 4 * groups * n + 3000
    t = case.t_hi + 200
    case.wait(t - 100)
    for burst, spacing in enumerate(spacings):
        for k in range(per_burst):
            case.pulse(t, int(k == 0), 1, profile)
            reference = scene.reference(rng, samples, rng.uniform())
            data = ref_chirp(scene, rng, samples, channels, reference=reference)
            add_chirp(case, rng, t, samples, period=1, data=data, reference=True,
                      start_delay=3)
            t += spacing
        t += rest
    case.wait(t)
    finish(case, [FIRST_FRAME + k for k in range(len(spacings))])

    def check(result):
        decided = fits(result)
        expect(len(decided) == 4 * len(spacings), f"{len(decided)} decisions")
        busy = [bool(rec["fit"]["causes"] & BUSY) for rec in decided]
        expect(busy[:8] == [False, False, True, True, False, False, True, False],
               f"BUSY in the first two bursts {busy[:8]}")
        expect(not any(busy[8:]), "BUSY at 100 cycles or more")
        for rec, held in zip(decided, busy):
            want = (HELD, BUSY) if held else (ACCEPTED, 0)
            got = (rec["fit"]["decision"], rec["fit"]["causes"])
            expect(got == want, f"frame {rec['frame']} chirp {rec['chirp']} decided {got}")

    case.self_check = check
    return case


def top_seq_short_chirps(seed):
    return _seq_short_chirps("top_seq_short_chirps", "large", seed)


def top_seq_short_small(seed):
    return _seq_short_chirps("top_seq_short_small", "small", seed)


# ============================================================================
# Partly written bank
# ============================================================================

def _basis_partial(name, build, seed):
    rng = np.random.default_rng(seed)
    case = Case(name, seed, build)
    channels = case.build["channels"]
    n, log2n, samples, order, profile, bank = 256, 8, 256, 4, 2, 1
    scene = Scene(200e6, n, REF_DELAY, log2n)
    scene.random_error(rng, 1.5, n)
    seed_coef = coef_from_poly([0, 0.01, -0.03, 0.02], log2n)
    release = bank_release_cycles(case, log2n)
    values, matrix, shifts = basis_tables(samples, log2n)

    setup_profile(case, profile, scene, samples, log2n, order, bank, 0, **LIMITS)
    write_seed(case, profile, seed_coef)
    random_cond(case, rng, channels)
    quiet_reference_conditioner(case)
    load_window(case, 0, hann_window(n))
    cstride, hstride = layout(channels, n)
    push_desc(case, 0x40000000, cstride, hstride, 8)
    push_desc(case, 0x41000000, cstride, hstride, 2)
    enable(case)

    def chirp(frame=False):
        return dict(samples=samples, log2n=log2n, profile=profile, frame=frame, reference=True,
                    data=ref_chirp(scene, rng, samples, channels))

    def train(plan):
        start = max(case.t_hi + 200, getattr(case, "next_chirp", 0))
        case.wait(start - 100)
        case.next_chirp = chirp_train(case, rng, start, plan, period=4)
        return plan[-1]["last"]

    def write_basis(first, last):
        case.write(R.BASIS_ADDR, (bank << R.BASIS_BANK_BIT) | 8 * first,
                   label=f"BASIS_ADDR bank {bank} sample {first}")
        for k in range(first, last):
            for row in range(8):
                case.write(R.BASIS_DATA, int(values[k, row]) & 0x3FFFF)
        table_written(case, bank)

    def write_matrix():
        case.write(R.BASIS_ADDR, (1 << R.BASIS_MATRIX_BIT) | (bank << R.BASIS_BANK_BIT),
                   label=f"BASIS_ADDR matrix bank {bank}")
        for j in range(9):
            case.write(R.BASIS_DATA, shifts[j] & 0x3F, label=f"SH_{j}")
            for k in range(1, 8):
                case.write(R.BASIS_DATA, matrix[j][k] & 0x3FFFF)
        table_written(case, bank)

    def loaded_reads(when):
        case.read(R.BASIS_LOADED, label=f"BASIS_LOADED {when}")
        case.read(R.STATUS, mask=0xC, label=f"STATUS LOADED bits {when}")

    # half the basis and the matrix, LOADED never set
    write_basis(0, samples // 2)
    write_matrix()
    loaded_reads("after a partial load")
    last = train([chirp(frame=True)])

    # the rest of the basis, then LOADED, two fits
    case.wait(last + release)
    write_basis(samples // 2, samples)
    set_loaded(case, bank)
    loaded_reads("after the load")
    last = train([chirp(), chirp()])

    # One word written back with its own value clears LOADED again
    case.wait(last + release)
    case.write(R.BASIS_ADDR, (1 << R.BASIS_MATRIX_BIT) | (bank << R.BASIS_BANK_BIT) | 9,
               label="BASIS_ADDR matrix word 9")
    case.write(R.BASIS_DATA, matrix[1][1] & 0x3FFFF, label="M_11 written back")
    table_written(case, bank)
    loaded_reads("after a table write")
    last = train([chirp()])

    # LOADED again, and writes that would change it while the bank is in use
    case.wait(last + release)
    set_loaded(case, bank)
    plan = [chirp()]
    start = max(case.t_hi + 200, case.next_chirp)
    case.wait(start - 100)
    case.next_chirp = chirp_train(case, rng, start, plan, period=4)
    case.wait(start + 200)
    set_loaded(case, bank, loaded=False, refused=True, label="BASIS_LOADED clear, bank in use")
    case.write(R.BASIS_LOADED, case.basis_loaded, label="BASIS_LOADED unchanged, bank in use")
    set_loaded(case, 1 - bank, label="BASIS_LOADED other bank set, bank in use")
    set_loaded(case, 1 - bank, loaded=False, label="BASIS_LOADED other bank cleared")
    loaded_reads("while the bank is in use")

    # A reset clears LOADED and keeps the RAM, so LOADED alone brings the fit back
    case.wait(plan[-1]["last"] + release)
    quiet = case.t_hi + 200
    case.wait(quiet)
    case.reset(quiet + 20, 10)
    case.wait(quiet + 80)
    loaded_reads("after the reset")
    setup_profile(case, profile, scene, samples, log2n, order, bank, 0, **LIMITS)
    write_seed(case, profile, seed_coef)
    push_desc(case, 0x42000000, cstride, hstride, 2)
    enable(case)
    last = train([chirp(frame=True)])
    case.wait(last + release)
    set_loaded(case, bank)
    train([chirp()])
    case.wait(case.next_chirp)
    finish(case, [FIRST_FRAME])

    def check(result):
        decided = fits(result)
        expect(len(decided) == 7, f"{len(decided)} decisions")
        unfitted = (0, 3, 5)
        for k in unfitted:
            fit = decided[k]["fit"]
            expect(fit["decision"] == SEED and fit["causes"] == NO_BASIS,
                   f"chirp {k} fitted from a bank not loaded")
            expect(fit["applied"] == seed_coef and fit["identity"] == 0,
                   f"chirp {k} without seed coefficients")
        fitted = [decided[k]["fit"] for k in range(7) if k not in unfitted]
        expect([fit["decision"] for fit in fitted] == [ACCEPTED] * 4, "fits accepted")
        expect([fit["identity"] for fit in fitted] == [1, 2, 3, 1], "fit identities")
        expect([fit["gate"] for fit in fitted] == [False, True, True, False],
               "gate kept across the chirp of the unloaded bank")

    case.self_check = check
    return case


def top_basis_partial(seed):
    return _basis_partial("top_basis_partial", "small", seed)


def top_basis_partial_large(seed):
    return _basis_partial("top_basis_partial_large", "large", seed)


# ============================================================================
# Second bank loaded while the first is in use, then a switch
# ============================================================================

def _basis_switch(name, build, seed):
    rng = np.random.default_rng(seed)
    case = Case(name, seed, build)
    channels = case.build["channels"]
    n, log2n, order, profile = 256, 8, 5, 0
    sizes = (256, 224)
    scene = Scene(200e6, n, REF_DELAY, log2n)
    scene.random_error(rng, 1.5, sizes[1])
    release = bank_release_cycles(case, log2n)

    setup_profile(case, profile, scene, sizes[0], log2n, order, 0, 0, **LIMITS)
    random_cond(case, rng, channels)
    quiet_reference_conditioner(case)
    load_basis(case, 0, sizes[0], log2n)
    load_window(case, 0, hann_window(n))
    cstride, hstride = layout(channels, n)
    for frame, count in enumerate((5, 4, 2)):
        push_desc(case, 0x50000000 + 0x01000000 * frame, cstride, hstride, count)
    enable(case)

    def chirp(samples, frame=False):
        return dict(samples=samples, log2n=log2n, profile=profile, frame=frame, reference=True,
                    data=ref_chirp(scene, rng, samples, channels))

    def refusals(bank, size):
        case.write(R.BASIS_ADDR, (bank << R.BASIS_BANK_BIT) | 8,
                   label=f"BASIS_ADDR bank {bank} in use")
        case.write(R.BASIS_DATA, 0x1234, refused=True, label=f"BASIS_DATA bank {bank} in use")
        case.read_refused(R.BASIS_DATA, label=f"BASIS_DATA read bank {bank} in use")
        set_loaded(case, bank, loaded=False, refused=True,
                   label=f"BASIS_LOADED clear bank {bank} in use")
        case.read(R.BASIS_LOADED, label="BASIS_LOADED after the refusals")

    # frame 0 on bank 0. Bank 1 is loaded between its chirps, away from
    # their fit decisions, and PROF_SIZE0 names it from the next frame on.
    t = case.t_hi + 200
    case.wait(t - 100)
    plan0 = [chirp(sizes[0], k == 0) for k in range(5)]
    end0 = chirp_train(case, rng, t, plan0, period=4)
    case.wait(plan0[0]["open"] + 100)
    refusals(0, sizes[0])
    load_basis_between(case, 1, sizes[1], log2n, [item["open"] for item in plan0])
    write_size(case, profile, sizes[1], log2n, order, 1, 0)
    expect(case.t_hi < end0 - 300, "bank 1 load runs past frame 0")

    # frame 1 on bank 1, with the refusals on bank 1
    plan1 = [chirp(sizes[1], k == 0) for k in range(4)]
    end1 = chirp_train(case, rng, end0, plan1, period=4)
    case.wait(plan1[0]["open"] + 100)
    refusals(1, sizes[1])

    # frame 2 back on bank 0
    case.wait(plan1[1]["open"] + 100)
    write_size(case, profile, sizes[0], log2n, order, 0, 0)
    plan2 = [chirp(sizes[0], k == 0) for k in range(2)]
    end = chirp_train(case, rng, end1, plan2, period=4)
    case.wait(end + release)
    finish(case, [FIRST_FRAME + k for k in range(3)])

    def check(result):
        decided = fits(result)
        kinds = [rec["fit"]["decision"] for rec in decided]
        expect(len(decided) == 11, f"{len(decided)} decisions")
        expect(kinds == [ACCEPTED] * 11, f"decisions {kinds}")
        for rec in decided:
            want = (sizes[1], 1) if rec["frame"] == 1 else (sizes[0], 0)
            expect((rec["samples"], rec["basis_bank"]) == want,
                   f"frame {rec['frame']} chirp {rec['chirp']} on S {rec['samples']}")
        expect([rec["fit"]["gate"] for rec in decided] == [False] + [True] * 4
               + [False] + [True] * 3 + [False, True], "profile restarted at each switch")

    case.self_check = check
    return case


def top_basis_switch(seed):
    return _basis_switch("top_basis_switch", "large", seed)


def top_basis_switch_small(seed):
    return _basis_switch("top_basis_switch_small", "small", seed)


CASES = {f.__name__: f for f in (top_seq_glitch, top_seq_glitch_small, top_seq_short_chirps,
                                  top_seq_short_small, top_basis_partial,
                                  top_basis_partial_large, top_basis_switch,
                                  top_basis_switch_small)}
