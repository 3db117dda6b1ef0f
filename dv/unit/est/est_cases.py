#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# est_cases.py : estimator test scenarios, stimulus and expected fits
# ----------------------------------------------------------------------------

"""Writes stim.txt, seeds.txt, fit_start.txt and the expected files of one estimator test."""

import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import est_ref  # noqa: E402

NMAX = 2048
LEAD = 40
# Cycles from a chirp's close to its reference-complete event in hrs_top
CLOSE_TO_DONE = 33
CLOSE_AHEAD = CLOSE_TO_DONE
# Closest closes of two chirps with a basis at order 7 that never wait for
# the sequencer (Harar-RSP Polynomial Estimator, section 3)
FIT_SPACING = 174
# A chirp without a basis leaves the unfitted queue within this many cycles
# of its reference end, so its entry can open again after them
UNFITTED_MARGIN = 12
DRAIN = 400
TURN = 1 << 24
CBUF_ENTRIES = 4

# ============================================================================
# Host tables
# ============================================================================


def orthonormal_basis(samples):
    """Orthonormal polynomial basis of degree 0..7 over S samples (QR)."""
    x = np.linspace(-1.0, 1.0, samples) if samples > 1 else np.zeros(1)
    vander = np.vander(x, est_ref.N_BASIS, increasing=True)
    q, r = np.linalg.qr(vander)
    q = q * np.sign(np.diag(r))
    return q


def quantize_basis(q):
    top = est_ref.BASIS_ONE - 1
    return np.clip(np.rint(q * est_ref.BASIS_ONE), -top, top).astype(np.int64)


def matrix_for(q, log2n):
    """M[j][k] for E = PHASE_SCALE x M c, with a binary point per row."""
    samples = q.shape[0]
    n = 1 << log2n
    rows = []
    shifts = []
    for j in range(9):
        row = [0.0] * 8
        for k in range(1, 8):
            cumulative = np.concatenate(([0.0], np.cumsum(q[:, k])))[: j + 1]
            diff = sum((-1) ** (j - i) * math.comb(j, i) * cumulative[i] for i in range(j + 1))
            row[k] = diff * (n ** j) * 2.0 ** (est_ref.FD_FRAC[j] - 16)
        peak = max(abs(v) for v in row)
        if peak == 0.0 or samples < j:
            shift = 0
        else:
            shift = int(math.floor(math.log2((2 ** 17 - 1) / peak)))
            shift = max(-32, min(31, shift))
        rows.append([int(round(v * 2.0 ** shift)) for v in row])
        shifts.append(shift)
    return rows, shifts


class Schedule:
    """Cycle-by-cycle stimulus of the estimator ports."""

    COLUMNS = ['open', 'dropped', 'entry', 'profile', 'samples', 'order', 'bbank', 'jlim', 'hlim',
               'rlim', 'glim', 'shift', 'scale', 'frame', 'chirp', 'close', 'short', 'long',
               'mis', 'clip', 'valid', 'index', 'residual', 'done', 'jumps', 'reset', 'tw',
               'tr', 'tmatrix', 'tbank', 'taddr', 'tdata', 'trefused', 'rst', 'rhold']

    def __init__(self):
        self.cycles = []

    def at(self, cycle):
        while len(self.cycles) <= cycle:
            self.cycles.append({})
        return self.cycles[cycle]

    def now(self):
        return len(self.cycles)

    def idle(self, count):
        self.at(self.now() + count - 1)

    def write(self, path):
        with open(path, 'w') as f:
            for c in self.cycles:
                f.write(' '.join(str(int(c.get(col, 0))) for col in self.COLUMNS) + '\n')


# ============================================================================
# Scenario builder
# ============================================================================

class Builder:
    def __init__(self, seed, fit_start=0):
        self.rng = np.random.default_rng(seed)
        self.tables = est_ref.Tables(NMAX)
        self.fit_start = fit_start
        self.model = est_ref.Estimator(self.tables, fit_count=fit_start)
        self.schedule = Schedule()
        self.seeds = [[int(self.rng.integers(-2 ** 40, 2 ** 40)) for _ in range(9)]
                      for _ in range(4)]
        self.bases = {}
        self.chirp_number = 0
        self.cbuf_entry = 0
        self.entry_free = [-1] * CBUF_ENTRIES
        self.entry_margin = [0] * CBUF_ENTRIES
        self.accuracy = []

    # Tables -----------------------------------------------------------------

    def load_bank(self, bank, samples, log2n, readback=8):
        q = orthonormal_basis(samples)
        p = quantize_basis(q)
        rows, shifts = matrix_for(q, log2n)
        self.bases[bank] = (samples, log2n, q)
        self.tables.written[bank] = True
        for n in range(samples):
            for k in range(8):
                value = int(p[n][k])
                self.tables.basis[bank][n][k] = value
                c = self.schedule.at(self.schedule.now())
                c.update(tw=1, tmatrix=0, tbank=bank, taddr=8 * n + k, tdata=value & 0x3FFFF)
        for j in range(9):
            self.tables.shift[bank][j] = shifts[j]
            words = [shifts[j] & 0x3F] + rows[j][1:]
            for w in range(8):
                if w:
                    self.tables.matrix[bank][j][w] = rows[j][w]
                c = self.schedule.at(self.schedule.now())
                c.update(tw=1, tmatrix=1, tbank=bank, taddr=8 * j + w, tdata=words[w] & 0x3FFFF)
        for _ in range(readback):
            if self.rng.integers(2):
                addr = int(self.rng.integers(0, 8 * samples))
                value = self.tables.basis[bank][addr >> 3][addr & 7] & 0x3FFFF
                matrix = 0
            else:
                addr = int(self.rng.integers(0, 72))
                j, w = addr >> 3, addr & 7
                value = (self.tables.shift[bank][j] & 0x3F) if w == 0 else \
                    self.tables.matrix[bank][j][w] & 0x3FFFF
                matrix = 1
            c = self.schedule.at(self.schedule.now())
            c.update(tr=1, tmatrix=matrix, tbank=bank, taddr=addr, tdata=value)
            self.schedule.idle(2)
        self.schedule.idle(4)

    def write_matrix_word(self, bank, addr, value, read_addr=None):
        """One matrix write that the register file carries out.

        A matrix word of read_addr is read in the next cycle, sooner than the
        register file can ask, which puts the write and the read in the
        tables in one cycle.
        """
        j, w = addr >> 3, addr & 7
        if w == 0:
            self.tables.shift[bank][j] = est_ref.wrap(value & 0x3F, 6)
        else:
            self.tables.matrix[bank][j][w] = est_ref.wrap(value & 0x3FFFF, 18)
        self.tables.written[bank] = True
        c = self.schedule.at(self.schedule.now())
        c.update(tw=1, tmatrix=1, tbank=bank, taddr=addr, tdata=value & 0x3FFFF)
        if read_addr is not None:
            self.read_word(bank, 1, read_addr, self.table_value(bank, 1, read_addr))
            self.schedule.idle(2)
        self.schedule.idle(4)

    def refused_write(self, bank, matrix, addr, value):
        """A write the register file refused: the bus values without the enable."""
        c = self.schedule.at(self.schedule.now())
        c.update(trefused=1, tmatrix=matrix, tbank=bank, taddr=addr, tdata=value & 0x3FFFF)
        self.schedule.idle(4)

    def read_word(self, bank, matrix, addr, value):
        """A host read in the next free cycle, compared with value."""
        c = self.schedule.at(self.schedule.now())
        c.update(tr=1, tmatrix=matrix, tbank=bank, taddr=addr, tdata=value & 0x3FFFF)

    def zero_read(self, bank, matrix, addr):
        """A host read of a bank not written since reset, which reads zero."""
        expect(not self.tables.written[bank], f'bank {bank} is written')
        self.read_word(bank, matrix, addr, 0)
        self.schedule.idle(4)

    def table_value(self, bank, matrix, addr):
        if matrix:
            j, w = addr >> 3, addr & 7
            return (self.tables.shift[bank][j] & 0x3F) if w == 0 else \
                self.tables.matrix[bank][j][w] & 0x3FFFF
        return self.tables.basis[bank][addr >> 3][addr & 7] & 0x3FFFF

    def write_sample(self, bank, sample, values):
        """Rows 0 to 7 of one basis sample, one a cycle."""
        for k, value in enumerate(values):
            c = self.schedule.at(self.schedule.now())
            c.update(tw=1, tmatrix=0, tbank=bank, taddr=8 * sample + k, tdata=value & 0x3FFFF)
        self.tables.basis[bank][sample] = [est_ref.wrap(v & 0x3FFFF, 18) for v in values]
        self.tables.written[bank] = True

    def block_reset(self):
        self.model.reset()
        self.schedule.at(self.schedule.now()).update(rst=1)
        self.schedule.idle(8)

    # Residuals --------------------------------------------------------------

    def polynomial(self, bank, order, amplitude, noise=0.0, coefficients=None, samples=None):
        if samples is None:
            samples, _, q = self.bases[bank]
        else:
            q = orthonormal_basis(samples)
        if coefficients is None:
            coefficients = self.rng.normal(size=order + 1)
        coefficients = np.asarray(coefficients, dtype=float)
        shape = q[:, : order + 1] @ coefficients
        peak = np.max(np.abs(shape))
        radians = shape * (amplitude / peak) if peak > 0 else shape
        radians = radians + self.rng.normal(scale=noise, size=samples)
        return [int(round(v / (2 * math.pi) * TURN)) for v in radians], coefficients

    # Chirps -----------------------------------------------------------------

    def chirps(self, specs, back_to_back=False, period=2):
        """Play a list of chirp specs in sequence, then let the decisions drain."""
        sched = self.schedule
        start = sched.now() + LEAD
        open_cycle = sched.now()
        pending = []
        for i, spec in enumerate(specs):
            samples_of_chirp = spec.get('samples') or self.bases[spec['bbank']][0]
            chirp = dict(
                dropped=spec.get('dropped', 0), entry=self.cbuf_entry, profile=spec['profile'],
                samples=samples_of_chirp, order=spec['order'], basis_bank=spec['bbank'],
                basis_written=self.tables.written[spec['bbank']],
                jump_limit=spec.get('jump_limit', 64), hold_limit=spec.get('hold_limit', 16),
                residual_limit=spec.get('residual_limit', 0xFFFFFFFF),
                gate_limit=spec.get('gate_limit', 0xFFFFFFFF),
                track_shift=spec.get('track_shift', 2), phase_scale=spec.get('scale', 655),
                frame=spec.get('frame', 1), chirp=self.chirp_number,
                seed=self.seeds[spec['profile']],
                flags=dict(short=spec.get('short', 0), long=spec.get('long', 0),
                           misaligned=spec.get('misaligned', 0),
                           ref_clip=spec.get('ref_clip', 0)))
            if not chirp['dropped']:
                self.cbuf_entry = (self.cbuf_entry + 1) % CBUF_ENTRIES
            self.chirp_number += 1
            residuals = spec['residuals']
            delivered = spec.get('delivered', len(residuals))
            samples = [(n, residuals[n]) for n in range(delivered)]
            # Open
            c = sched.at(open_cycle)
            c.update(open=1, dropped=chirp['dropped'], entry=chirp['entry'],
                     profile=chirp['profile'], samples=chirp['samples'], order=chirp['order'],
                     bbank=chirp['basis_bank'], jlim=chirp['jump_limit'],
                     hlim=chirp['hold_limit'], rlim=chirp['residual_limit'],
                     glim=chirp['gate_limit'], shift=chirp['track_shift'],
                     scale=chirp['phase_scale'] & 0xFFFFFFFF, frame=chirp['frame'],
                     chirp=chirp['chirp'])
            # Samples, one every period cycles
            step = 1 if back_to_back else period
            cycle = start
            for n, r in samples:
                sched.at(cycle).update(valid=1, index=n, residual=r)
                cycle += step
            done = max(cycle, start + 1) if not back_to_back else max(cycle, start + 1)
            close = max(open_cycle + 1, done - CLOSE_AHEAD)
            sched.at(close).update(close=1, short=chirp['flags']['short'],
                                   long=chirp['flags']['long'],
                                   mis=chirp['flags']['misaligned'],
                                   clip=chirp['flags']['ref_clip'])
            sched.at(done).update(done=1, jumps=spec.get('jumps', 0))
            chirp['open_cycle'] = open_cycle
            chirp['done_cycle'] = done
            self.decide(chirp, samples, spec.get('jumps', 0))
            pending.append(chirp)
            open_cycle = close
            start = done if back_to_back else done + spec.get('gap', 300)
        # The next segment starts once every decision is out
        sched.idle(DRAIN)
        return [d for d in self.model.decisions[-len(pending):]]

    def decide(self, chirp, samples, jumps):
        """Model decision, and the cycle from which the chirp's entry is free."""
        if not chirp['dropped']:
            expect(chirp['open_cycle'] > self.entry_free[chirp['entry']],
                   f'entry {chirp["entry"]} opened again before its fit')
        status = self.model.decide(chirp, samples, jumps)
        if not chirp['dropped']:
            self.entry_free[chirp['entry']] = status['out']
            self.entry_margin[chirp['entry']] = 0 if chirp['basis_written'] else UNFITTED_MARGIN
        return status

    def free_entry(self, open_cycle):
        """Next entry in turn that is surely free at open_cycle, or None."""
        for step in range(CBUF_ENTRIES):
            entry = (self.cbuf_entry + step) % CBUF_ENTRIES
            if open_cycle > self.entry_free[entry] + self.entry_margin[entry]:
                return entry
        return None

    def timed_chirps(self, specs):
        """Chirps at one beat a clock, each open for its length in cycles.

        A chirp opens when the one before it closes, unless the spec asks for
        a gap. Sample n of a chirp arrives CLOSE_TO_DONE + n cycles after its
        open, and its reference completes CLOSE_TO_DONE cycles after its close,
        as in hrs_top.
        """
        sched = self.schedule
        open_cycle = sched.now() + LEAD
        pending = []
        for spec in specs:
            samples_of_chirp = spec.get('samples') or self.bases[spec['bbank']][0]
            length = spec.get('length', samples_of_chirp)
            chirp = dict(
                dropped=spec.get('dropped', 0), entry=self.cbuf_entry, profile=spec['profile'],
                samples=samples_of_chirp, order=spec['order'], basis_bank=spec['bbank'],
                basis_written=self.tables.written[spec['bbank']],
                jump_limit=spec.get('jump_limit', 64), hold_limit=spec.get('hold_limit', 16),
                residual_limit=spec.get('residual_limit', 0xFFFFFFFF),
                gate_limit=spec.get('gate_limit', 0xFFFFFFFF),
                track_shift=spec.get('track_shift', 2), phase_scale=spec.get('scale', 655),
                frame=spec.get('frame', 1), chirp=self.chirp_number,
                seed=self.seeds[spec['profile']],
                flags=dict(short=spec.get('short', 0), long=spec.get('long', 0),
                           misaligned=spec.get('misaligned', 0),
                           ref_clip=spec.get('ref_clip', 0)))
            if not chirp['dropped']:
                entry = self.free_entry(open_cycle)
                if entry is None:
                    chirp['dropped'] = 1
                else:
                    chirp['entry'] = entry
                    self.cbuf_entry = (entry + 1) % CBUF_ENTRIES
            self.chirp_number += 1
            residuals = spec['residuals']
            samples = [(n, residuals[n]) for n in range(min(len(residuals), length))]
            close = open_cycle + length
            done = close + CLOSE_TO_DONE
            sched.at(open_cycle).update(
                open=1, dropped=chirp['dropped'], entry=chirp['entry'], profile=chirp['profile'],
                samples=chirp['samples'], order=chirp['order'], bbank=chirp['basis_bank'],
                jlim=chirp['jump_limit'], hlim=chirp['hold_limit'], rlim=chirp['residual_limit'],
                glim=chirp['gate_limit'], shift=chirp['track_shift'],
                scale=chirp['phase_scale'] & 0xFFFFFFFF, frame=chirp['frame'],
                chirp=chirp['chirp'])
            for n, r in samples:
                sched.at(open_cycle + CLOSE_TO_DONE + n).update(valid=1, index=n, residual=r)
            sched.at(close).update(close=1, short=chirp['flags']['short'],
                                   long=chirp['flags']['long'],
                                   mis=chirp['flags']['misaligned'],
                                   clip=chirp['flags']['ref_clip'])
            sched.at(done).update(done=1, jumps=spec.get('jumps', 0))
            chirp['open_cycle'] = open_cycle
            chirp['done_cycle'] = done
            self.decide(chirp, samples, spec.get('jumps', 0))
            pending.append(chirp)
            open_cycle = close + spec.get('gap', 0)
        sched.idle(DRAIN)
        return [d for d in self.model.decisions[-len(pending):]]

    def reset(self, mask):
        for p in range(4):
            if mask >> p & 1:
                self.model.reset_profile(p)
        self.schedule.at(self.schedule.now()).update(reset=mask)
        self.schedule.idle(8)

    def check_fit(self, bank, coefficients, amplitude, order, decision):
        """Fitted c of the model against the injected polynomial, relative."""
        samples, _, q = self.bases[bank]
        shape = q[:, : order + 1] @ coefficients
        scale = amplitude / np.max(np.abs(shape)) / (2 * math.pi)
        want = coefficients * scale
        got = np.array(decision['coef'][: order + 1], dtype=float) / 65536.0
        error = np.max(np.abs(got - want)) / np.linalg.norm(want)
        self.accuracy.append(error)
        return error

    # Output -----------------------------------------------------------------

    def write(self, folder):
        os.makedirs(folder, exist_ok=True)
        self.schedule.write(os.path.join(folder, 'stim.txt'))
        with open(os.path.join(folder, 'seeds.txt'), 'w') as f:
            for seeds in self.seeds:
                f.write(' '.join(str(v) for v in seeds) + '\n')
        with open(os.path.join(folder, 'fit_start.txt'), 'w') as f:
            f.write(f'{self.fit_start}\n')
        with open(os.path.join(folder, 'expect_fits.txt'), 'w') as f:
            for entry, decision, causes, residual, rms, fit_id, hold, jumps, e in self.model.fits:
                f.write(f'{entry} {decision} {causes} {residual} {rms} {fit_id} {hold} {jumps} '
                        + ' '.join(str(v) for v in e) + '\n')
        with open(os.path.join(folder, 'expect_records.txt'), 'w') as f:
            for code, source, frame, chirp, detail in self.model.records:
                f.write(f'{code} {source} {frame} {chirp} {detail}\n')
        with open(os.path.join(folder, 'expect_counts.txt'), 'w') as f:
            f.write(f'{self.model.rejects} {self.model.stales} {len(self.model.fits)} '
                    f'{self.model.accepts}\n')


# ============================================================================
# Scenarios
# ============================================================================

def expect(condition, message):
    if not condition:
        raise SystemExit(f'scenario check failed: {message}')


def scenario_orders(b):
    """Orders 1 to 7 up to 2 rad, each accepted twice, fit accuracy checked."""
    b.load_bank(0, 1024, 10)
    b.load_bank(1, 2048, 11)
    for order in range(1, 8):
        bank = order % 2
        profile = order % 4
        for amplitude in (2.0, 1.5):
            residuals, coefficients = b.polynomial(bank, order, amplitude)
            decision = b.chirps([dict(profile=profile, order=order, bbank=bank,
                                      residuals=residuals, scale=655)])[0]
            expect(decision['decision'] == est_ref.FIT_ACCEPTED, f'order {order} not accepted')
            error = b.check_fit(bank, coefficients, amplitude, order, decision)
            expect(error < 2e-4, f'order {order}: relative coefficient error {error}')


def scenario_causes(b):
    """Every rejection cause, each between accepted fits."""
    b.load_bank(0, 512, 9)
    base = dict(profile=0, order=3, bbank=0, hold_limit=100, jump_limit=10,
                residual_limit=2_000_000, gate_limit=3000, track_shift=1)

    def chirp(**changes):
        spec = dict(base)
        residuals, _ = b.polynomial(0, 3, 1.0, noise=0.001,
                                    coefficients=changes.pop('coefficients', [0.2, 1.0, -0.5, 0.3]))
        spec['residuals'] = residuals
        spec.update(changes)
        return spec

    specs = [chirp(), chirp(),
             chirp(short=1, delivered=400), chirp(),
             chirp(long=1), chirp(ref_clip=1), chirp(misaligned=1), chirp(),
             chirp(jumps=11), chirp(jumps=10),
             chirp(coefficients=[0.2, 1.4, -0.5, 0.3]),
             chirp()]
    decisions = b.chirps(specs)
    causes = [d['causes'] for d in decisions]
    expect(causes[0] == 0 and causes[1] == 0, 'first fits rejected')
    expect(causes[2] & (1 << est_ref.REJ_SHORT), 'short not rejected')
    expect(causes[4] == 1 << est_ref.REJ_LONG, 'long not rejected alone')
    expect(causes[5] == 1 << est_ref.REJ_CLIP, 'clip not rejected alone')
    expect(causes[6] == 1 << est_ref.REJ_MISALIGNED, 'misaligned not rejected alone')
    expect(causes[8] == 1 << est_ref.REJ_JUMPS and causes[9] == 0, 'jump limit')
    expect(causes[10] & (1 << est_ref.REJ_GATE), 'gate not rejected')
    # Residual: a phase step inside an otherwise clean chirp
    residuals, _ = b.polynomial(0, 3, 1.0, noise=0.001, coefficients=[0.2, 1.0, -0.5, 0.3])
    residuals = [r + (TURN // 8 if n > 300 else 0) for n, r in enumerate(residuals)]
    decision = b.chirps([dict(base, residuals=residuals)])[0]
    expect(decision['causes'] & (1 << est_ref.REJ_RESIDUAL), 'residual not rejected')
    decision = b.chirps([chirp()])[0]
    expect(decision['causes'] == 0, 'clean fit after the causes rejected')


def scenario_stale(b):
    """Hold count to stale, the interrupt, and the reseed after stale."""
    b.load_bank(1, 600, 10)
    base = dict(profile=1, order=2, bbank=1, hold_limit=3, gate_limit=2000)

    def chirp(coefficients=(0.1, 0.8, -0.4), **changes):
        residuals, _ = b.polynomial(1, 2, 1.2, noise=0.0005, coefficients=coefficients)
        return dict(base, residuals=residuals, **changes)

    decisions = b.chirps([chirp(), chirp(ref_clip=1), chirp(ref_clip=1), chirp(ref_clip=1),
                          chirp(ref_clip=1), chirp(coefficients=(0.1, -0.9, 0.6)),
                          chirp(coefficients=(0.1, -0.9, 0.6))])
    kinds = [d['decision'] for d in decisions]
    expect(kinds == [1, 2, 2, 3, 3, 1, 1], f'stale sequence {kinds}')
    expect([d['hold'] for d in decisions] == [0, 1, 2, 3, 4, 0, 0], 'hold counts')
    ids = [d['fit_id'] for d in decisions]
    expect(ids == [1, 1, 1, 1, 1, 2, 3], f'fit identities {ids}')
    expect(b.model.stales == 1, 'one stale event')


def scenario_tag(b):
    """Tag change of S, K and bank, and the host reset bit."""
    b.load_bank(0, 400, 9)
    b.load_bank(1, 800, 10)

    def chirp(bank, order, **changes):
        residuals, _ = b.polynomial(bank, order, 0.8, noise=0.0005)
        return dict(profile=2, order=order, bbank=bank, gate_limit=1, residuals=residuals,
                    **changes)

    d = b.chirps([chirp(0, 2), chirp(0, 2)])
    expect(d[0]['decision'] == 1 and d[1]['causes'] == 1 << est_ref.REJ_GATE, 'gate after fit')
    d = b.chirps([chirp(0, 3)])
    expect(d[0]['decision'] == 1, 'order change does not reseed')
    d = b.chirps([chirp(1, 3)])
    expect(d[0]['decision'] == 1, 'bank and S change does not reseed')
    d = b.chirps([chirp(1, 3, ref_clip=1)])
    expect(d[0]['decision'] == est_ref.FIT_HELD, 'held after a fit')
    b.reset(1 << 2)
    d = b.chirps([chirp(1, 3, ref_clip=1)])
    expect(d[0]['decision'] == est_ref.FIT_SEED, 'reset bit does not return to seed')
    expect(d[0]['fit_id'] == 0, 'seed decision with a fit identity')
    d = b.chirps([chirp(1, 3)])
    expect(d[0]['decision'] == 1, 'first fit after reset')
    b.reset(1 << 3)
    d = b.chirps([chirp(1, 3)])
    expect(d[0]['causes'] == 1 << est_ref.REJ_GATE, 'reset of another profile reached this one')


def scenario_corrupt(b):
    """Clipped and saturated references never change the coefficients."""
    b.load_bank(0, 700, 10)
    base = dict(profile=3, order=4, bbank=0, gate_limit=5000, residual_limit=3_000_000,
                hold_limit=50)
    clean, _ = b.polynomial(0, 4, 1.5, noise=0.0005, coefficients=[0, 1, 0.5, -0.3, 0.2])
    saturated = [(2 ** 31 - 1) if (n // 37) % 2 else -(2 ** 31) for n in range(700)]
    jumpy = [r + (TURN // 3 if n % 50 > 40 else 0) for n, r in enumerate(clean)]
    specs = [dict(base, residuals=clean)]
    specs += [dict(base, residuals=saturated, ref_clip=1, jumps=600) for _ in range(4)]
    specs += [dict(base, residuals=jumpy, jumps=5), dict(base, residuals=clean)]
    d = b.chirps(specs)
    expect(all(x['causes'] for x in d[1:6]), 'corrupted chirp accepted')
    expect(d[6]['decision'] == 1 and d[6]['distance'] <= 5000, 'coefficients moved')


def scenario_dropped(b):
    """A dropped chirp has no fit output and counts as held for its profile."""
    b.load_bank(1, 500, 9)
    base = dict(profile=0, order=3, bbank=1, gate_limit=6000, track_shift=0, hold_limit=3)
    first, _ = b.polynomial(1, 3, 1.0, noise=0.0005, coefficients=[0, 1, 0.3, -0.2])
    moved, _ = b.polynomial(1, 3, 1.0, noise=0.0005, coefficients=[0, 0.97, 0.33, -0.21])
    further, _ = b.polynomial(1, 3, 1.0, noise=0.0005, coefficients=[0, 0.94, 0.36, -0.22])
    d = b.chirps([dict(base, residuals=first), dict(base, residuals=moved, dropped=1),
                  dict(base, residuals=further), dict(base, residuals=first, dropped=1,
                                                     ref_clip=1),
                  dict(base, residuals=further)])
    expect(d[1]['decision'] is None and d[3]['decision'] is None, 'dropped chirp decided')
    expect(b.model.accepts + b.model.rejects == 3, 'dropped chirp counted')
    expect(d[0]['fit_id'] == 1, 'first fit')

    # Two dropped chirps and a rejected one reach the hold limit of 3, and a
    # dropped chirp of another profile does not count
    d = b.chirps([dict(base, residuals=first), dict(base, residuals=first, dropped=1),
                  dict(base, residuals=first, dropped=1, profile=1),
                  dict(base, residuals=first, dropped=1),
                  dict(base, residuals=first, ref_clip=1)])
    expect(d[-1]['decision'] == est_ref.FIT_STALE and d[-1]['hold'] == 3,
           f'dropped chirps not held {d[-1]["decision"]} {d[-1]["hold"]}')


def scenario_back_to_back(b):
    """References of consecutive chirps with no idle cycle between them."""
    b.load_bank(0, 300, 9)
    specs = []
    for i in range(6):
        residuals, _ = b.polynomial(0, 3, 0.5 + 0.2 * i, noise=0.0005)
        specs.append(dict(profile=i % 2, order=3, bbank=0, residuals=residuals,
                          ref_clip=int(i == 3)))
    b.chirps(specs, back_to_back=True)


def scenario_fit_id_wrap(b):
    """Fit identity from 65533 past the wrap to 1, on two profiles."""
    b.load_bank(0, 256, 8)
    base = dict(order=2, bbank=0, hold_limit=3)

    def chirp(profile, **changes):
        residuals, _ = b.polynomial(0, 2, 0.7, noise=0.0005)
        return dict(base, profile=profile, residuals=residuals, **changes)

    d = b.chirps([chirp(0), chirp(1), chirp(0), chirp(1, ref_clip=1), chirp(0, ref_clip=1),
                  chirp(1), chirp(1, ref_clip=1)])
    ids = [x['fit_id'] for x in d]
    expect(ids == [65534, 65535, 1, 65535, 1, 2, 2], f'fit identities across the wrap {ids}')


def scenario_no_basis(b):
    """Chirps on banks never written, the first write of a bank, refusal and reset."""
    base = dict(order=3, hold_limit=3, jump_limit=10, gate_limit=4000, track_shift=1)
    shape = [0.1, 1.0, -0.4, 0.25]

    def chirp(bank, profile, samples=512, coefficients=shape, **changes):
        residuals, _ = b.polynomial(bank, 3, 1.0, noise=0.0005, coefficients=coefficients,
                                    samples=samples)
        return dict(base, profile=profile, bbank=bank, samples=samples, residuals=residuals,
                    **changes)

    def unfitted(d):
        return (d['decision'] == est_ref.FIT_SEED and d['causes'] == 1 << est_ref.REJ_NO_BASIS
                and d['fit_id'] == 0 and d['residual'] == 0 and d['rms'] == 0
                and d['hold'] == 0 and d['jumps'] == 0)

    def kinds(decisions):
        return [(d['decision'], d['fit_id']) for d in decisions]

    # No bank written since reset, dropped chirps and would-be rejects included
    d = b.chirps([chirp(0, 0), chirp(1, 1, dropped=1), chirp(0, 2, ref_clip=1),
                  chirp(1, 3, samples=300, jumps=100)])
    expect(all(unfitted(x) for x in d), 'chirp without a basis fitted')
    expect(b.model.rejects == 0 and b.model.accepts == 0 and not b.model.records,
           'chirp without a basis counted or logged')

    # Refused writes and a read leave both banks unwritten
    b.refused_write(0, 1, 0, 5)
    b.refused_write(0, 0, 7, 1000)
    b.refused_write(1, 1, 9, 77)
    b.zero_read(1, 1, 3)
    d = b.chirps([chirp(0, 0), chirp(1, 1, samples=300)])
    expect(all(unfitted(x) for x in d), 'refused write or read marked a bank')

    # Bank 0 loaded; chirps on bank 1 leave the profile alone
    b.load_bank(0, 512, 9)
    d = b.chirps([chirp(0, 0), chirp(0, 0, ref_clip=1), chirp(1, 0, samples=300),
                  chirp(0, 0, ref_clip=1), chirp(1, 1, dropped=1), chirp(0, 0)])
    expect(kinds(d) == [(1, 1), (2, 1), (0, 0), (2, 1), (0, 0), (1, 2)],
           f'bank 0 loaded, bank 1 not {kinds(d)}')
    expect(unfitted(d[2]) and unfitted(d[4]), 'bank 1 fitted')
    expect([x['hold'] for x in d] == [0, 1, 0, 2, 0, 0],
           'hold count moved by a chirp without a basis')

    # A host reset waits for the profile's next chirp with a basis
    b.reset(1 << 0)
    d = b.chirps([chirp(1, 0, samples=300), chirp(0, 0, ref_clip=1), chirp(0, 0)])
    expect(unfitted(d[0]), 'bank 1 fitted after a host reset')
    expect(d[1]['decision'] == est_ref.FIT_SEED and d[1]['causes'] == 1 << est_ref.REJ_CLIP,
           'host reset taken by a chirp without a basis')
    expect(kinds(d)[2] == (1, 3), 'first fit after the host reset')

    # Block reset: the RAM keeps the basis, the mark is gone
    b.block_reset()
    d = b.chirps([chirp(0, 0), chirp(0, 1, dropped=1)])
    expect(all(unfitted(x) for x in d), 'bank 0 still marked after reset')

    # One matrix word marks bank 0 only. It is M_01, zero in a computed
    # matrix, so E_0 also checks the first matrix row at order 1.
    b.write_matrix_word(0, 1, 12345)
    d = b.chirps([chirp(0, 0), chirp(1, 1, samples=300), chirp(1, 2, dropped=1), chirp(0, 1),
                  chirp(0, 3, order=1, coefficients=[0.0, -0.6, 0.2, 0.1])])
    expect(kinds(d) == [(1, 1), (0, 0), (0, 0), (1, 2), (1, 3)],
           f'after one matrix word {kinds(d)}')
    expect(unfitted(d[1]) and unfitted(d[2]), 'bank 1 fitted after a bank 0 write')

    # References back to back, alternating a bank with and without a basis
    specs = [chirp(i % 2, 2 + i % 2) for i in range(6)]
    d = b.chirps(specs, back_to_back=True)
    expect(all(unfitted(x) == bool(i % 2) for i, x in enumerate(d)),
           'back-to-back chirps on two banks')
    expect(all(x['decision'] == est_ref.FIT_ACCEPTED for x in d[::2]),
           'back-to-back fits on bank 0')


def scenario_fast_unfitted(b):
    """Chirps without a basis one a cycle, with fitted chirps at the closest spacing."""
    samples = 8
    b.load_bank(0, samples, 3)
    fitted_base = dict(profile=0, order=7, bbank=0, samples=samples, hold_limit=1)

    def unfitted(index, dropped=1):
        residual = int(b.rng.integers(-2 ** 31, 2 ** 31))
        return dict(profile=index % 4, order=1 + index % 7, bbank=1, samples=1, length=1,
                    dropped=dropped, residuals=[residual], ref_clip=index % 3 == 0,
                    jumps=index % 5)

    def fitted(**changes):
        residuals, _ = b.polynomial(0, 7, 1.0, noise=0.0005)
        return dict(fitted_base, residuals=residuals, **changes)

    # A burst from reset, the first four with chirp-buffer entries
    specs = [unfitted(i, dropped=int(i >= 4)) for i in range(200)]

    # Fitted chirps closing FIT_SPACING cycles apart, with a STALE after every
    # other fit, and one chirp a cycle without a basis between them
    clips = [0, 1, 0, 1, 0, 0]
    for f, clip in enumerate(clips):
        specs.append(fitted(ref_clip=clip, dropped=int(f == 4)))
        for i in range(FIT_SPACING - samples):
            specs.append(unfitted(i, dropped=int(i != 0)))
    specs += [unfitted(i) for i in range(100)]
    d = b.timed_chirps(specs)

    kinds = [(x['decision'], x['fit_id']) for x in d if x['causes'] != 1 << est_ref.REJ_NO_BASIS]
    expect(kinds == [(1, 1), (3, 1), (1, 2), (3, 2), (None, 0), (1, 3)],
           f'fitted decisions {kinds}')
    expect(b.model.stales == 2, 'two stale events')
    expect(sum(1 for x in d if x['causes'] == 1 << est_ref.REJ_NO_BASIS)
           == len(specs) - len(clips), 'unfitted chirps fitted')


def scenario_table_reads(b):
    """Host reads of banks never written, and reads at once after a write."""
    # Nothing written since reset: both tables of both banks read zero
    for bank in (0, 1):
        b.zero_read(bank, 0, 8 * 5 + 2)
        b.zero_read(bank, 0, 8 * 300 + 7)
        b.zero_read(bank, 1, 0)
        b.zero_read(bank, 1, 71)
    b.load_bank(0, 512, 9, readback=4)
    b.zero_read(1, 0, 8 * 12 + 3)
    b.zero_read(1, 1, 9)

    def fresh():
        return [int(v) for v in b.rng.integers(-(2 ** 17 - 1), 2 ** 17, size=8)]

    # A basis sample rewritten and read in the cycle after its row 7 (the
    # staged row 3, then row 7 itself), then read again from the RAM
    saved = {n: list(b.tables.basis[0][n]) for n in (40, 41)}
    for sample, row in ((40, 3), (41, 7)):
        values = fresh()
        b.write_sample(0, sample, values)
        b.read_word(0, 0, 8 * sample + row, values[row])
        b.schedule.idle(2)
        b.read_word(0, 0, 8 * sample + row, values[row])
        b.schedule.idle(2)
    # Bank 1 read in the cycle after a commit to bank 0
    b.write_sample(0, 42, list(b.tables.basis[0][42]))
    b.zero_read(1, 0, 8 * 42 + 7)

    # Matrix words read in the cycle after a write, the same word and another
    m_11 = b.table_value(0, 1, 9)
    m_12 = b.table_value(0, 1, 10)
    b.write_matrix_word(0, 9, 0x2AAAA, read_addr=9)
    b.write_matrix_word(0, 9, 0x15555, read_addr=10)

    # Old values back, each read at once, then fits on the restored tables
    for sample in (40, 41):
        b.write_sample(0, sample, saved[sample])
        b.read_word(0, 0, 8 * sample + 7, saved[sample][7])
        b.schedule.idle(2)
    b.write_matrix_word(0, 9, m_11, read_addr=9)
    base = dict(profile=0, order=3, bbank=0)
    specs = []
    for _ in range(3):
        residuals, _ = b.polynomial(0, 3, 1.0, noise=0.0005)
        specs.append(dict(base, residuals=residuals))
    d = b.chirps(specs)
    expect([x['decision'] for x in d] == [est_ref.FIT_ACCEPTED] * 3, 'fits on restored tables')

    # After a block reset bank 0 reads zero until it is written again, and
    # then shows the words the RAM kept
    b.block_reset()
    b.zero_read(0, 0, 8 * 40 + 7)
    b.zero_read(0, 1, 10)
    b.write_matrix_word(0, 9, m_11)
    b.read_word(0, 0, 8 * 40 + 7, saved[40][7])
    b.schedule.idle(2)
    b.read_word(0, 1, 10, m_12)
    b.schedule.idle(4)


def busy(decision):
    return decision['decision'] is not None and decision['causes'] >> est_ref.REJ_BUSY & 1


def fitted_spec(b, profile, bank=0, **changes):
    residuals, _ = b.polynomial(bank, 7, 1.0, noise=0.0005)
    base = dict(profile=profile, order=7, bbank=bank, hold_limit=3, residuals=residuals)
    base.update(changes)
    return base


def scenario_spacing(b):
    """Chirps with a basis closing 1, 10, 100 and 171 cycles apart."""
    samples = 8
    b.load_bank(0, samples, 3)
    runs = {}

    # One a cycle: a beat each, so every chirp is SHORT
    specs = [fitted_spec(b, i % 4, length=1, short=1, jumps=i % 3) for i in range(120)]
    runs[1] = b.timed_chirps(specs)

    for spacing in (10, 100, 171):
        count = 60 if spacing < 100 else 24
        specs = [fitted_spec(b, i % 4, length=spacing, ref_clip=int(i % 7 == 3))
                 for i in range(count)]
        runs[spacing] = b.timed_chirps(specs)

    expect(any(busy(x) for x in runs[10]), 'no BUSY chirp at 10 cycles')
    expect(not any(busy(x) for x in runs[171]), 'BUSY chirp at 171 cycles')
    expect(any(x['decision'] == est_ref.FIT_ACCEPTED for x in runs[171]), 'no fit at 171')
    expect(any(x['decision'] is None for x in runs[10]), 'no dropped chirp at 10 cycles')


def scenario_condemned(b):
    """Condemned chirps of every kind, spaced and close together."""
    samples = 64
    b.load_bank(1, samples, 6)
    kinds = [dict(short=1, length=samples // 2), dict(long=1), dict(ref_clip=1),
             dict(misaligned=1), dict(jumps=70), dict(short=1, ref_clip=1, length=3)]

    # Spaced, between accepted fits of one profile
    specs = []
    for kind in kinds:
        specs.append(fitted_spec(b, 1, bank=1, gap=400))
        specs.append(fitted_spec(b, 1, bank=1, gap=400, **kind))
    specs.append(fitted_spec(b, 1, bank=1, gap=400))
    d = b.timed_chirps(specs)
    expect(all(x['decision'] == est_ref.FIT_HELD for x in d[1:-1:2]), 'condemned not held')

    # Close together on two profiles, some dropped, with BUSY among them
    specs = []
    for i in range(40):
        kind = dict(length=samples)
        if i % 3:
            kind.update(kinds[i % len(kinds)])
        specs.append(fitted_spec(b, 2 + i % 2, bank=1, **kind))
        if i % 5 == 4:
            specs[-1]['dropped'] = 1
    d = b.timed_chirps(specs)
    expect(any(busy(x) for x in d), 'no BUSY chirp')
    expect(any(x['decision'] == est_ref.FIT_STALE for x in d), 'no STALE chirp')


def scenario_beat_clock(b):
    """Chirps of S = 8 with a beat every clock and no gap, then spaced again."""
    samples = 8
    b.load_bank(0, samples, 3)
    specs = [fitted_spec(b, i % 2, length=samples) for i in range(300)]
    specs += [fitted_spec(b, i % 2, length=samples, gap=200) for i in range(8)]
    d = b.timed_chirps(specs)
    expect(any(busy(x) for x in d), 'no BUSY chirp')
    expect(all(x['decision'] == est_ref.FIT_ACCEPTED for x in d[-4:]), 'no recovery')


def scenario_record_pop(b):
    """Rejected chirps whose records meet a pop on a full record queue."""
    b.load_bank(0, 256, 8)
    first = b.schedule.now()
    specs = []
    for i in range(9):
        residuals, _ = b.polynomial(0, 3, 0.8, noise=0.0005)
        specs.append(dict(profile=0, order=3, bbank=0, hold_limit=100, residuals=residuals,
                          ref_clip=int(i > 0)))
    d = b.chirps(specs)
    expect(sum(x['decision'] == est_ref.FIT_HELD for x in d) == 8, 'rejected chirps not held')
    expect(len(b.model.records) == 8, f'{len(b.model.records)} records, expected 8')
    for cycle in range(first, b.schedule.now()):
        b.schedule.at(cycle)['rhold'] = 1
    b.schedule.idle(DRAIN)


SCENARIOS = {
    'orders': scenario_orders,
    'causes': scenario_causes,
    'stale': scenario_stale,
    'tag': scenario_tag,
    'corrupt': scenario_corrupt,
    'dropped': scenario_dropped,
    'back_to_back': scenario_back_to_back,
    'fit_id_wrap': scenario_fit_id_wrap,
    'no_basis': scenario_no_basis,
    'fast_unfitted': scenario_fast_unfitted,
    'table_reads': scenario_table_reads,
    'spacing': scenario_spacing,
    'condemned': scenario_condemned,
    'beat_clock': scenario_beat_clock,
    'record_pop': scenario_record_pop,
}

# Fit identity of the last accepted fit before the first chirp, preset by
# the testbench
FIT_START = {'fit_id_wrap': 65533}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('scenario', choices=sorted(SCENARIOS))
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--out', required=True)
    args = parser.parse_args()
    builder = Builder(args.seed, FIT_START.get(args.scenario, 0))
    SCENARIOS[args.scenario](builder)
    builder.write(args.out)
    if builder.accuracy:
        print(f'largest relative coefficient error {max(builder.accuracy):.3g}')
    print(f'{len(builder.schedule.cycles)} cycles, {len(builder.model.fits)} fits, '
          f'{len(builder.model.records)} records')


if __name__ == '__main__':
    main()
