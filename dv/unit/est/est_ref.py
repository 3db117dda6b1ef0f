# ----------------------------------------------------------------------------
# est_ref.py : bit-exact estimator model, from the estimator document
# ----------------------------------------------------------------------------

"""Reference model of the polynomial estimator (Harar-RSP Estimator)."""

import math

N_BASIS = 8
N_FD = 9
W_FD = 48
BASIS_ONE = 1 << 17
COEF_SHIFT = 25
TRACK_FRAC = 16
SCALE_FRAC = 16
FD_FRAC = [40, 40, 36, 31, 27, 24, 21, 19, 18]

FIT_SEED, FIT_ACCEPTED, FIT_HELD, FIT_STALE = 0, 1, 2, 3
REJ_SHORT, REJ_LONG, REJ_CLIP, REJ_JUMPS = 0, 1, 2, 3
REJ_RESIDUAL, REJ_GATE, REJ_MISALIGNED, REJ_NO_BASIS = 4, 5, 6, 7
REJ_BUSY = 8
N_BUFFERS = 2
ERR_FIT_REJECT, ERR_STALE = 12, 13
FIT_ID_LAST = 0xFFFF


# ============================================================================
# Operators of the numeric format
# ============================================================================

def rnd(x, k):
    if k > 0:
        return (x + (1 << (k - 1))) >> k
    return x << (-k)


def sat(x, w):
    top = (1 << (w - 1)) - 1
    return max(-top, min(top, x))


def wrap(x, w):
    x &= (1 << w) - 1
    return x - (1 << w) if x >> (w - 1) else x


def level(r):
    return sat(rnd(r, 8), 24)


# ============================================================================
# Tables
# ============================================================================

class Tables:
    """Basis P[bank][n][k] and matrix M[bank][j][k], shift SH[bank][j].

    written[bank] is set by any host write carried out to the bank and
    cleared by reset, which leaves the RAM contents alone.
    """

    def __init__(self, nmax):
        self.basis = [[[0] * N_BASIS for _ in range(nmax)] for _ in range(2)]
        self.matrix = [[[0] * 8 for _ in range(9)] for _ in range(2)]
        self.shift = [[0] * 9 for _ in range(2)]
        self.written = [False, False]

    def reset(self):
        self.written = [False, False]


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
        self.fit_id = 0
        self.reset_pending = False


class Sequencer:
    """Cycle timing of the decisions (estimator document, section 3).

    Cycles are those of the stimulus rows: open is the row of
    timing_est_open and done the row of ref_est_done.
    """

    def __init__(self, coef_extra=16):
        self.free = 0            # first cycle in which the sequencer is idle
        self.releases = []       # release cycle of every projected chirp
        self.coef_extra = coef_extra

    def projected(self, open_cycle):
        held = sum(1 for r in self.releases if r >= open_cycle)
        return held < N_BUFFERS

    def schedule(self, done, fitted, accepted, seed, order, new_stale):
        """Start, judgement and fit output of a chirp with an entry and a basis."""
        start = max(done + 1, self.free)
        if fitted:
            read = max(start, done + 6)
            release = read + 10
            judge = read + 65
        else:
            release = None
            judge = start + 1
        coef = judge + 1 + (order if accepted else 0)
        if seed:
            out = coef + 1
        else:
            out = coef + self.coef_extra + order + (order + 2) * (order + 1)
        self.free = out + (2 if new_stale else 1)
        return start, release, out


class Estimator:
    def __init__(self, tables, fit_count=0):
        self.tables = tables
        self.profiles = [Profile() for _ in range(4)]
        self.fits = []        # fits sent to the chirp buffer
        self.records = []     # error records
        self.rejects = 0
        self.accepts = 0
        self.stales = 0
        self.fit_count = fit_count  # identity of the last accepted fit
        self.decisions = []   # every decision, chirps without a basis included
        self.sequencer = Sequencer()
        self.dropped = [0] * 4  # chirps with a basis dropped since the last decision

    def reset_profile(self, p):
        """Host reset, taken by the profile's next chirp with an entry and a basis
        to open, which is the next one decided here."""
        self.profiles[p].reset_pending = True

    def reset(self):
        """Block reset: profiles, fit identity and bank marks, not the tables."""
        self.profiles = [Profile() for _ in range(4)]
        self.fit_count = 0
        self.tables.reset()
        self.sequencer = Sequencer(self.sequencer.coef_extra)
        self.dropped = [0] * 4

    def decide_without_basis(self, chirp):
        """Chirp whose bank was not written at open: seed E, nothing changes."""
        causes = 1 << REJ_NO_BASIS
        status = dict(decision=FIT_SEED, causes=causes, residual=0, rms=0, fit_id=0, hold=0,
                      jumps=0, coef=[0] * N_BASIS, distance=0)
        self.decisions.append(status)
        if not chirp['dropped']:
            self.fits.append((chirp['entry'], FIT_SEED, causes, 0, 0, 0, 0, 0,
                              list(chirp['seed'])))
        return status

    def decide(self, chirp, samples, jumps):
        """chirp: dict of the open record and profile, samples: (n, r) list.

        chirp['open_cycle'] and chirp['done_cycle'] place the chirp in time,
        for the buffer rule and the sequencer timing. The decision, its
        output cycle ('out') and the entry's release are returned.
        """
        if not chirp['basis_written']:
            status = self.decide_without_basis(chirp)
            status['out'] = chirp.get('done_cycle', 0) + 1
            return status
        if chirp['dropped']:
            # Not decided: only counted as held by the profile's next decision
            self.dropped[chirp['profile']] = min(self.dropped[chirp['profile']] + 1, 0xFFFF)
            status = dict(decision=None, causes=0, residual=0, rms=0, fit_id=0, hold=0,
                          jumps=0, coef=[0] * N_BASIS, distance=0, out=None)
            self.decisions.append(status)
            return status
        seq = self.sequencer
        projected = seq.projected(chirp.get('open_cycle', 0))
        flags = chirp['flags']
        close_causes = 0
        close_causes |= flags['short'] << REJ_SHORT
        close_causes |= flags['long'] << REJ_LONG
        close_causes |= flags['ref_clip'] << REJ_CLIP
        close_causes |= flags['misaligned'] << REJ_MISALIGNED
        fitted = projected and close_causes == 0
        if projected and not fitted:
            seq.releases.append(chirp.get('done_cycle', 0))
        tables = self.tables
        bb = chirp['basis_bank']
        order = chirp['order']
        acc = [0] * N_BASIS
        energy = 0
        if fitted:
            for n, r in samples:
                for k in range(N_BASIS):
                    acc[k] += r * tables.basis[bb][n][k]
                energy += level(r) ** 2
        coef = [sat(rnd(a, COEF_SHIFT), 32) for a in acc]
        square_sum = sum(coef[k] ** 2 for k in range(order + 1))
        residual = min(max(energy - square_sum, 0), (1 << 32) - 1) if fitted else 0

        prof = self.profiles[chirp['profile']]
        tag = (chirp['samples'], order, bb)
        cleared = prof.reset_pending or prof.tag != tag
        prof.reset_pending = False
        has_fit = prof.has_fit and not cleared
        stale = prof.stale and not cleared
        hold = min((0 if cleared else prof.hold) + self.dropped[chirp['profile']], 0xFFFF)
        self.dropped[chirp['profile']] = 0

        diff = [(coef[k] << TRACK_FRAC) - prof.track[k - 1] for k in range(1, order + 1)]
        magnitude = [d if d >= 0 else -d - 1 for d in diff]
        distance = max(magnitude) >> TRACK_FRAC
        gate = has_fit and not stale

        causes = close_causes
        causes |= (jumps > chirp['jump_limit']) << REJ_JUMPS
        if fitted:
            causes |= (residual > chirp['residual_limit']) << REJ_RESIDUAL
            causes |= (gate and distance > chirp['gate_limit']) << REJ_GATE
        if not projected:
            causes |= 1 << REJ_BUSY
        accept = causes == 0
        new_hold = 0 if accept else min(hold + 1, 0xFFFF)
        new_stale = (not accept) and has_fit and (stale or new_hold >= chirp['hold_limit'])
        if accept:
            decision = FIT_ACCEPTED
        elif not has_fit:
            decision = FIT_SEED
        elif new_stale:
            decision = FIT_STALE
        else:
            decision = FIT_HELD

        # Fit identity
        if accept:
            self.fit_count = 1 if self.fit_count == FIT_ID_LAST else self.fit_count + 1
            prof.fit_id = self.fit_count
            fit_id = self.fit_count
        elif decision == FIT_SEED:
            fit_id = 0
        else:
            fit_id = prof.fit_id

        # Residual RMS in 2^-16 turns
        rms = math.isqrt(residual // chirp['samples']) if fitted else 0

        prof.has_fit = has_fit or accept
        prof.stale = new_stale
        prof.hold = new_hold
        prof.tag = tag
        if accept:
            for k in range(1, order + 1):
                if gate:
                    prof.track[k - 1] = wrap(prof.track[k - 1] + (diff[k - 1] >> chirp['track_shift']), 48)
                else:
                    prof.track[k - 1] = coef[k] << TRACK_FRAC
                prof.good[k - 1] = coef[k]

        if decision == FIT_SEED:
            e = list(chirp['seed'])
        else:
            e = self.phase_coefficients(prof.good, order, bb, chirp['phase_scale'])

        _, release, out = seq.schedule(chirp.get('done_cycle', 0), fitted, accept,
                                       decision == FIT_SEED, order, new_stale and not stale)
        if fitted:
            seq.releases.append(release)
        status = dict(decision=decision, causes=causes, residual=residual, rms=rms,
                      fit_id=fit_id, hold=new_hold, jumps=jumps, coef=coef, distance=distance,
                      out=out, projected=projected)
        self.decisions.append(status)
        if not chirp['dropped']:
            self.fits.append((chirp['entry'], decision, causes, residual, rms, fit_id, new_hold,
                              jumps, e))
        if accept:
            self.accepts += 1
        else:
            self.rejects += 1
            self.records.append((ERR_FIT_REJECT, chirp['profile'], chirp['frame'] & 0xFFF,
                                 chirp['chirp'] & 0xFFF, causes))
        if new_stale and not stale:
            self.stales += 1
            self.records.append((ERR_STALE, chirp['profile'], chirp['frame'] & 0xFFF,
                                 chirp['chirp'] & 0xFFF, new_hold))
        return status

    def phase_coefficients(self, applied, order, bb, scale):
        scaled = [sat(rnd(applied[k] * scale, SCALE_FRAC), 32) for k in range(order)]
        e = [0] * N_FD
        for j in range(order + 2):
            total = sum(self.tables.matrix[bb][j][k] * scaled[k - 1] for k in range(1, order + 1))
            e[j] = sat(rnd(total, self.tables.shift[bb][j]), W_FD)
        return e


# ============================================================================
# Phase synthesizer, for accuracy checks only
# ============================================================================

def synthesize(e, log2n, count):
    """Phase d_0 in 2^-40 turns for samples 0..count-1 (numeric format)."""
    d = list(e)
    out = []
    for _ in range(count):
        out.append(d[0])
        new = list(d)
        for j in range(8):
            new[j] = wrap(d[j] + (d[j + 1] >> (log2n + FD_FRAC[j + 1] - FD_FRAC[j])), W_FD)
        d = new
    return out
