# ----------------------------------------------------------------------------
# estimator.py : basis tables, polynomial fit and decision
# ----------------------------------------------------------------------------

import math

import numpy as np

N_BASIS = 8
N_FD = 9
MATRIX_WORDS = 72
IDENTITY_MAX = 0xFFFF

SEED, ACCEPTED, HELD, STALE = 0, 1, 2, 3
DECISION_NAMES = ("SEED", "ACCEPTED", "HELD", "STALE")

# rejection causes, bits of header word 7
CAUSE_BITS = dict(SHORT=0, LONG=1, CLIP=2, JUMPS=3, RESIDUAL=4, GATE=5, MISALIGNED=6,
                  NO_BASIS=7, BUSY=8)
CAUSE_MASK = 0x1FF
CLOSE_CAUSES = (1 << CAUSE_BITS["SHORT"]) | (1 << CAUSE_BITS["LONG"]) \
    | (1 << CAUSE_BITS["CLIP"]) | (1 << CAUSE_BITS["MISALIGNED"])


def _rnd(x, k):
    if k > 0:
        return (x + (1 << (k - 1))) >> k
    return x << (-k)


def _sat(x, width):
    top = (1 << (width - 1)) - 1
    return max(-top, min(top, x))


def _wrap(x, width):
    x &= (1 << width) - 1
    return x - (1 << width) if x >> (width - 1) else x


def signed(value, width):
    return _wrap(int(value), width)


class Unknown(Exception):
    """A result that depends on table words the host never wrote."""


# ============================================================================
# Basis and matrix tables
# ============================================================================

class Tables:
    """Both banks of the basis and matrix RAMs, as the host loaded them.

    The RAM contents survive a reset. The row staging, the written flag of
    each bank (reads of a bank never written return zero) and its LOADED bit
    do not, so reset() clears them.
    """

    def __init__(self, log2_nmax):
        nmax = 1 << log2_nmax
        self.basis = np.zeros((2, nmax, N_BASIS), dtype=np.int64)
        self.basis_known = np.zeros((2, nmax), dtype=bool)
        self.matrix = np.zeros((2, MATRIX_WORDS), dtype=np.int64)
        self.matrix_known = np.zeros((2, MATRIX_WORDS), dtype=bool)
        self.reset()

    def reset(self):
        self.staging = [0] * (N_BASIS - 1)
        self.staging_known = [False] * (N_BASIS - 1)
        self.written = [False, False]
        self.loaded = [False, False]

    def write(self, matrix, bank, index, value):
        """A host write that was carried out.

        Any word marks its bank written and clears its LOADED bit.
        """
        self.written[bank] = True
        self.loaded[bank] = False
        value &= 0x3FFFF
        if matrix:
            self.matrix[bank, index] = value
            self.matrix_known[bank, index] = True
            return
        sample, row = index >> 3, index & 7
        if row < N_BASIS - 1:
            self.staging[row] = value
            self.staging_known[row] = True
            return

        # row 7 commits the staged rows of the sample
        self.basis[bank, sample, :7] = [signed(v, 18) for v in self.staging]
        self.basis[bank, sample, 7] = signed(value, 18)
        self.basis_known[bank, sample] = all(self.staging_known)

    def read(self, matrix, bank, index):
        """Value and mask of its known bits. A bank not written since reset reads zero."""
        if not self.written[bank]:
            return 0, 0x3FFFF
        if matrix:
            known = bool(self.matrix_known[bank, index])
            mask = 0x3F if index % 8 == 0 else 0x3FFFF
            return int(self.matrix[bank, index]) & mask, mask if known else 0
        sample, row = index >> 3, index & 7
        known = bool(self.basis_known[bank, sample])
        return int(self.basis[bank, sample, row]) & 0x3FFFF, 0x3FFFF if known else 0

    def row_shift(self, bank, j):
        if not self.matrix_known[bank, 8 * j]:
            raise Unknown(f"SH_{j} of bank {bank}")
        return signed(int(self.matrix[bank, 8 * j]) & 0x3F, 6)

    def entry(self, bank, j, k):
        if not self.matrix_known[bank, 8 * j + k]:
            raise Unknown(f"M_{j}{k} of bank {bank}")
        return signed(int(self.matrix[bank, 8 * j + k]), 18)


# ============================================================================
# Projection and coefficients
# ============================================================================

def project(residuals, tables, bank, order):
    """Coefficients c_0..c_7, the clamped residual energy and A_E of one chirp."""
    r = np.asarray(residuals, dtype=np.int64)
    samples = len(r)
    used = r != 0
    if samples and np.any(used & ~tables.basis_known[bank, :samples]):
        raise Unknown(f"basis bank {bank} below sample {samples}")
    basis = tables.basis[bank, :samples]
    acc = [int(np.dot(r, basis[:, k])) if samples else 0 for k in range(N_BASIS)]
    level = np.clip((r + 128) >> 8, -(2 ** 23 - 1), 2 ** 23 - 1)
    energy = int(np.dot(level, level)) if samples else 0
    coef = [_sat(_rnd(a, 25), 32) for a in acc]
    square = sum(c * c for c in coef[:order + 1])
    residual = min(max(energy - square, 0), (1 << 32) - 1)
    return coef, residual


def phase_coefficients(applied, order, tables, bank, scale):
    """E from the applied fit g_1..g_K."""
    scaled = [_sat(_rnd(applied[k] * scale, 16), 32) for k in range(order)]
    out = [0] * N_FD
    for j in range(order + 2):
        total = 0
        for k in range(1, order + 1):
            if scaled[k - 1]:
                total += tables.entry(bank, j, k) * scaled[k - 1]
        out[j] = _sat(_rnd(total, tables.row_shift(bank, j)), 48) if total else 0
    return out


def rms(residual, samples):
    return math.isqrt(residual // samples) if samples else 0


# ============================================================================
# Profile state and decision
# ============================================================================

class Profile:
    def __init__(self):
        self.has_fit = False
        self.stale = False
        self.hold = 0
        self.tag = (0, 0, 0)
        self.track = [0] * 7
        self.good = [0] * 7
        self.good_identity = 0
        self.reset_pending = False
        self.dropped = 0


class Estimator:
    """Profiles, fit identities and decisions of one reset period."""

    def __init__(self):
        self.profiles = [Profile() for _ in range(4)]
        self.identity = 0

    def reset_profile(self, profile):
        self.profiles[profile].reset_pending = True

    def take_reset(self, profile):
        """A pending host reset, taken by a chirp with an entry and a basis at its open."""
        pending = self.profiles[profile].reset_pending
        self.profiles[profile].reset_pending = False
        return pending

    def count_dropped(self, profile):
        """A chirp dropped at open with a basis counts as held for the next decision."""
        prof = self.profiles[profile]
        prof.dropped = min(prof.dropped + 1, 0xFFFF)

    @staticmethod
    def unfitted(chirp):
        """Status of a chirp whose basis bank was not LOADED at its open.

        Nothing of the chirp reaches the profile, the identities, the counters
        or the log, and it applies its seed coefficients.
        """
        return dict(decision=SEED, causes=1 << CAUSE_BITS["NO_BASIS"], residual=0, hold=0,
                    jumps=0, coef=[0] * N_BASIS, distance=0, gate=False, rms=0,
                    became_stale=False, identity=0, applied=list(chirp["seed"]), fitted=False)

    @staticmethod
    def close_causes(chirp):
        flags = chirp["flags"]
        causes = 0
        causes |= (flags["short"] & 1) << CAUSE_BITS["SHORT"]
        causes |= (flags["long"] & 1) << CAUSE_BITS["LONG"]
        causes |= int(flags["ref_clip"]) << CAUSE_BITS["CLIP"]
        causes |= int(flags["misaligned"]) << CAUSE_BITS["MISALIGNED"]
        return causes

    def _tag_check(self, chirp):
        """Clear of the profile, then the dropped chirps added to its hold count.

        chirp["took_reset"] is the host reset the chirp took at its open.
        Without it a pending reset is taken here, at the decision.
        """
        prof = self.profiles[chirp["profile"]]
        tag = (chirp["samples"], chirp["order"], chirp["basis_bank"])
        if "took_reset" in chirp:
            reset = chirp["took_reset"]
        else:
            reset = prof.reset_pending
            prof.reset_pending = False
        if reset or prof.tag != tag:
            prof.has_fit = prof.stale = False
            prof.hold = 0
        prof.tag = tag
        prof.hold = min(prof.hold + prof.dropped, 0xFFFF)
        prof.dropped = 0
        return prof

    def reject_unfitted(self, chirp, jumps, tables, busy, with_coef=True):
        """A chirp rejected without a projection: close causes, or no buffer (BUSY).

        RESIDUAL and GATE are not evaluated, and the residual and RMS are zero.
        """
        order = chirp["order"]
        bank = chirp["basis_bank"]
        prof = self._tag_check(chirp)
        causes = self.close_causes(chirp)
        causes |= int(jumps > chirp["jump_limit"]) << CAUSE_BITS["JUMPS"]
        causes |= int(busy) << CAUSE_BITS["BUSY"]
        was_stale = prof.stale
        hold = min(prof.hold + 1, 0xFFFF)
        stale = prof.has_fit and (prof.stale or hold >= chirp["hold_limit"])
        decision = SEED if not prof.has_fit else STALE if stale else HELD
        prof.stale = stale
        prof.hold = hold
        status = dict(decision=decision, causes=causes, residual=0, hold=hold, jumps=jumps,
                      coef=[0] * N_BASIS, distance=0, gate=False, rms=0,
                      became_stale=stale and not was_stale, fitted=True, projected=False)
        if decision == SEED:
            status["identity"] = 0
            status["applied"] = list(chirp["seed"])
        else:
            status["identity"] = prof.good_identity
            status["applied"] = None
            if with_coef:
                status["applied"] = phase_coefficients(prof.good, order, tables, bank,
                                                       chirp["phase_scale"])
        return status

    def decide(self, chirp, residuals, jumps, tables, with_coef=True):
        """Decision of one chirp from its record (dict) and its residuals.

        chirp["basis_loaded"] is the bank's LOADED bit as the caller sampled
        it. Without it the bit of the tables is taken as it stands.
        """
        bank = chirp["basis_bank"]
        if not chirp.get("basis_loaded", tables.loaded[bank]):
            return self.unfitted(chirp)
        order = chirp["order"]
        coef, residual = project(residuals, tables, bank, order)
        prof = self._tag_check(chirp)

        # gate distance
        diff = [(coef[k] << 16) - prof.track[k - 1] for k in range(1, order + 1)]
        distance = max(d if d >= 0 else -d - 1 for d in diff) >> 16
        gate = prof.has_fit and not prof.stale

        # causes
        causes = self.close_causes(chirp)
        causes |= int(jumps > chirp["jump_limit"]) << CAUSE_BITS["JUMPS"]
        causes |= int(residual > chirp["residual_limit"]) << CAUSE_BITS["RESIDUAL"]
        causes |= int(gate and distance > chirp["gate_limit"]) << CAUSE_BITS["GATE"]
        accepted = causes == 0

        # decision
        was_stale = prof.stale
        if accepted:
            hold = 0
            stale = False
            decision = ACCEPTED
        else:
            hold = min(prof.hold + 1, 0xFFFF)
            stale = prof.has_fit and (prof.stale or hold >= chirp["hold_limit"])
            decision = SEED if not prof.has_fit else STALE if stale else HELD

        # profile update
        prof.has_fit = prof.has_fit or accepted
        prof.stale = stale
        prof.hold = hold
        if accepted:
            for k in range(1, order + 1):
                if gate:
                    prof.track[k - 1] = _wrap(prof.track[k - 1] + (diff[k - 1] >> chirp["track_shift"]),
                                              48)
                else:
                    prof.track[k - 1] = coef[k] << 16
                prof.good[k - 1] = coef[k]
            self.identity = self.identity + 1 if self.identity < IDENTITY_MAX else 1
            prof.good_identity = self.identity

        status = dict(decision=decision, causes=causes, residual=residual, hold=hold,
                      jumps=jumps, coef=coef, distance=distance, gate=gate,
                      rms=rms(residual, chirp["samples"]), became_stale=stale and not was_stale,
                      fitted=True, projected=True)
        if decision == SEED:
            status["identity"] = 0
            status["applied"] = list(chirp["seed"])
        else:
            status["identity"] = prof.good_identity
            status["applied"] = None
            if with_coef:
                status["applied"] = phase_coefficients(prof.good, order, tables, bank,
                                                       chirp["phase_scale"])
        return status
