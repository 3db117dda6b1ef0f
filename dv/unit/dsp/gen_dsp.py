#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# gen_dsp.py : stimulus and expected vectors for the rotation units
# ----------------------------------------------------------------------------
"""Writes in.hex and out.hex for one unit testbench, and checks the model's
own accuracy against float64 on the same stimulus.

in.hex lines:  0 SB DATA          sample
               1 SLOT FIELD VALUE  slot table entry (compensator: fields 0 to 8
                                   are E, field 9 is the fit identity)
               2 BANK ADDR VALUE   window table write through the host port
               3 BANK ADDR VALUE   window table read, value expected
               4 MASK              window bank busy flags
out.hex lines: SB DATA            (bin selection: SB BIN DATA)
"""

import argparse
import math
import os
import random
import sys
from fractions import Fraction

import dsp_ref as ref

MIN_LOG2N = 8
FIT_FIELD = 9


# ============================================================================
# Packing
# ============================================================================

def pack_sb(first, last, chirp_last, slot, group, log2n, exponent, fit_id=0):
    return (first << 36 | last << 35 | chirp_last << 34 | slot << 32 | fit_id << 16
            | group << 12 | log2n << 8 | ref.to_unsigned(exponent, 8))


def chirp_fit_id(index):
    """Fit identity of chirp index, varied without drawing from the generator."""
    return (index * 40503 + 1) & 0xFFFF


def pack_lanes(sample, width):
    word = 0
    for lane, (i, q) in enumerate(sample):
        part = ref.to_unsigned(q, width) << width | ref.to_unsigned(i, width)
        word |= part << (2 * width * lane)
    return word


class Vectors:
    def __init__(self, folder):
        os.makedirs(folder, exist_ok=True)
        self.stim = open(os.path.join(folder, 'in.hex'), 'w')
        self.expect = open(os.path.join(folder, 'out.hex'), 'w')

    def sample(self, sb, word):
        self.stim.write(f'0 {sb:x} {word:x}\n')

    def slot(self, slot, field, value, width):
        self.stim.write(f'1 {slot:x} {field:x} {ref.to_unsigned(value, width):x}\n')

    def host_write(self, bank, addr, value):
        self.stim.write(f'2 {bank:x} {addr:x} {value:x}\n')

    def host_read(self, bank, addr, value):
        self.stim.write(f'3 {bank:x} {addr:x} {value:x}\n')

    def busy(self, mask):
        self.stim.write(f'4 {mask:x}\n')

    def result(self, *fields):
        self.expect.write(' '.join(f'{f:x}' for f in fields) + '\n')

    def close(self):
        self.stim.close()
        self.expect.close()


def random_lanes(rng, lanes, peak):
    return [(rng.randint(-peak, peak), rng.randint(-peak, peak))
            for _ in range(lanes)]


def chirp_plan(rng, args, count):
    """Per chirp: slot, log2n, number of groups."""
    sizes = list(range(MIN_LOG2N, args.log2_nmax + 1))
    plan = []
    for index in range(count):
        log2n = sizes[index % len(sizes)] if index < len(sizes) else rng.choice(sizes)
        plan.append((index % 4, log2n, rng.randint(1, 3)))
    return plan


# ============================================================================
# Sine and cosine
# ============================================================================

def gen_sincos(args, rng, out):
    phases = [0, 1, (1 << 20) - 1]
    for quadrant in range(4):
        base = quadrant << 18
        phases += [base, base + 1, base + (1 << 17), base + (1 << 18) - 1]
    phases += [rng.randrange(1 << 20) for _ in range(args.count)]
    worst = 0.0
    for phase in phases:
        c, s = ref.sincos(phase)
        angle = 2 * math.pi * phase / 2 ** 20
        worst = max(worst, abs(c / 2 ** 16 - math.cos(angle)),
                    abs(s / 2 ** 16 - math.sin(angle)))
        out.stim.write(f'{phase:x}\n')
        out.result(ref.to_unsigned(s, 18) << 18 | ref.to_unsigned(c, 18))
    print(f'sincos: {len(phases)} phases, worst error {worst:.3e} '
          f'({worst * 2 ** 15:.3f} x 2^-15)')
    return worst <= 2 ** -15


# ============================================================================
# Compensator
# ============================================================================

def random_polynomial(rng, order, log2n):
    """Coefficients of e(n) in turns, n in samples, peak up to 2 rad."""
    n_points = 1 << log2n
    shape = [rng.gauss(0, 1) for _ in range(order + 1)]
    shape[0] = rng.uniform(-0.5, 0.5)
    values = [sum(a * (n / n_points) ** k for k, a in enumerate(shape))
              for n in range(0, n_points, 16)]
    peak = max(abs(v) for v in values) or 1.0
    target = rng.uniform(0.05, 2.0) / (2 * math.pi)
    return [Fraction(a * target / peak) / Fraction(n_points) ** k
            for k, a in enumerate(shape)]


def exact_differences(poly, log2n):
    n_points = 1 << log2n
    values = [sum(a * n ** k for k, a in enumerate(poly))
              for n in range(ref.N_FD)]
    coef = []
    for j in range(ref.N_FD):
        delta = sum((-1) ** (j - k) * math.comb(j, k) * values[k]
                    for k in range(j + 1))
        scaled = delta * Fraction(n_points) ** j * 2 ** ref.FD_FRAC[j]
        coef.append(math.floor(scaled + Fraction(1, 2)))
    return coef


def gen_compensate(args, rng, out):
    ok = True
    width_in = 18 if args.normalize else 22
    worst_rms = {}
    orders = set()
    for index, (slot, log2n, groups) in enumerate(chirp_plan(rng, args, args.count)):
        n_points = 1 << log2n
        order = index % 8 + 1
        poly = random_polynomial(rng, order, log2n)
        coef = exact_differences(poly, log2n)
        if any(abs(c) >= 2 ** 47 for c in coef):
            print('coefficient beyond 48 bits, polynomial skipped')
            continue
        orders.add(order)
        for j, c in enumerate(coef):
            out.slot(slot, j, c, ref.W_FD)
        fit_id = chirp_fit_id(index)
        out.slot(slot, FIT_FIELD, fit_id, 16)

        # Model phase against float64
        phases = ref.synth_phases(coef, log2n)
        errors = []
        for n, d0 in enumerate(phases):
            exact = float(sum(a * n ** k for k, a in enumerate(poly)))
            diff = d0 / 2 ** 40 - exact
            errors.append(diff - round(diff))
        rms = math.sqrt(sum(e * e for e in errors) / len(errors))
        worst_rms[log2n] = max(worst_rms.get(log2n, 0.0), rms)

        if args.normalize:
            shift = rng.randint(3, 20)
            exponent = -shift
        else:
            exponent = rng.randint(-20, 10)
        for group in range(groups):
            block = []
            for _ in range(n_points):
                if args.normalize:
                    peak = (1 << (20 - shift)) - 1
                    sample = random_lanes(rng, args.lanes, peak)
                    if rng.random() < 0.01:
                        rail = (1 << 17) - 1
                        sample[0] = (rng.choice([-rail, rail]), rng.choice([-rail, rail]))
                else:
                    sample = random_lanes(rng, args.lanes, 1 << 20)
                block.append(sample)
            result = ref.compensate(block, coef, log2n, args.step3,
                                    exponent if args.normalize else None)
            for n, (sample, rotated) in enumerate(zip(block, result)):
                sb = pack_sb(n == 0, n == n_points - 1, group == groups - 1,
                             slot, group, log2n, exponent, fit_id)
                out.sample(sb, pack_lanes(sample, width_in))
                out.result(sb, pack_lanes(rotated, 22))
                for i, q in rotated:
                    ok &= abs(i) < 2 ** 21 and abs(q) < 2 ** 21
    print(f'compensate: polynomial orders {sorted(orders)}')
    for log2n, rms in sorted(worst_rms.items()):
        print(f'compensate: N = {1 << log2n:4d}, worst rms phase error '
              f'{rms:.3e} turns ({rms * 2 ** 20:.4f} x 2^-20)')
    if 11 in worst_rms and worst_rms[11] >= 2 ** -20:
        ok = False
    return ok


# ============================================================================
# Deskew
# ============================================================================

def gen_deskew(args, rng, out):
    ok = True
    curvatures = [0, 1, -1, 2 ** 31 - 1, -2 ** 31, 65536, -65536 * 3]
    worst = 0.0
    for index, (slot, log2n, groups) in enumerate(chirp_plan(rng, args, args.count)):
        n_points = 1 << log2n
        if index < len(curvatures):
            curvature = curvatures[index]
        else:
            curvature = rng.randint(-2 ** 31, 2 ** 31 - 1)
        out.slot(slot, 0, curvature, 32)
        phases = ref.deskew_phases(curvature, log2n, args.log2_nmax)
        for m, phase in enumerate(phases):
            exact = Fraction(curvature * m * m, n_points * n_points * 2 ** 16)
            if m >= n_points // 2:
                exact = Fraction(curvature * (m - n_points) ** 2,
                                 n_points * n_points * 2 ** 16)
            diff = float(Fraction(phase, 2 ** 20) - (exact - math.floor(exact)))
            worst = max(worst, abs(diff - round(diff)))
        exponent = rng.randint(-40, 20)
        for group in range(groups):
            block = [random_lanes(rng, args.lanes, 1 << 20) for _ in range(n_points)]
            result = ref.deskew(block, curvature, log2n, args.log2_nmax)
            for n, (sample, rotated) in enumerate(zip(block, result)):
                sb = pack_sb(n == 0, n == n_points - 1, group == groups - 1,
                             slot, group, log2n, exponent, chirp_fit_id(index))
                out.sample(sb, pack_lanes(sample, 22))
                out.result(sb, pack_lanes(rotated, 22))
    print(f'deskew: worst phase error {worst:.3e} turns '
          f'({worst * 2 ** 18:.4f} x 2^-18)')
    return ok and worst <= 2 ** -18


# ============================================================================
# Window
# ============================================================================

def gen_window(args, rng, out):
    depth = 1 << args.log2_nmax
    tables = []
    for bank in range(2):
        table = [rng.randrange(1 << 18) for _ in range(depth)]
        table[0], table[1], table[2] = 1 << 17, (1 << 18) - 1, 0
        tables.append(table)
        for addr, value in enumerate(table):
            out.host_write(bank, addr, value)
    for bank in range(2):
        for addr in rng.sample(range(depth), 16):
            out.host_read(bank, addr, tables[bank][addr])

    deltas = [-30, -3, 0, 5, 10, 16, 17, 18, 20, 25, 40, 60]
    shifts = set()
    saturated = 0
    for index, (slot, log2n, groups) in enumerate(chirp_plan(rng, args, args.count)):
        n_points = 1 << log2n
        bank = (index // 4) % 2
        exp_chirp = rng.randint(-20, -3)
        out.slot(slot, 0, bank, 1)
        out.slot(slot, 1, exp_chirp, 8)
        out.busy(1 << bank)

        # Host rewrites part of the idle bank while this chirp runs
        idle = 1 - bank
        for addr in rng.sample(range(depth), 8):
            tables[idle][addr] = rng.randrange(1 << 18)
            out.host_write(idle, addr, tables[idle][addr])

        for group in range(groups):
            delta = deltas[(index * 3 + group) % len(deltas)]
            exp_block = exp_chirp + delta
            block = []
            for _ in range(n_points):
                sample = random_lanes(rng, args.lanes, 1 << 20)
                if rng.random() < 0.05:
                    sample[0] = (0, 0)
                block.append(sample)
            result = ref.window(block, tables[bank], exp_block, exp_chirp)
            shifts.add(17 - delta)
            limit = (1 << 28) - 1
            saturated += sum(abs(v) == limit for s in result for lane in s for v in lane)
            for n, (sample, windowed) in enumerate(zip(block, result)):
                flags = (n == 0, n == n_points - 1, group == groups - 1,
                         slot, group, log2n)
                fit_id = chirp_fit_id(index)
                out.sample(pack_sb(*flags, exp_block, fit_id), pack_lanes(sample, 22))
                out.result(pack_sb(*flags, exp_chirp, fit_id), pack_lanes(windowed, 29))
        out.busy(0)
    print(f'window: alignment shifts t = {sorted(shifts)}, {saturated} saturated values')
    return True


# ============================================================================
# Bin selection
# ============================================================================

def gen_bin_select(args, rng, out):
    table = {}
    rewrites = 0
    for index, (slot, log2n, groups) in enumerate(chirp_plan(rng, args, args.count)):
        n_points = 1 << log2n
        choices = [
            (0, n_points), (0, 4), (n_points - 4, 4), (n_points - 2, 8),
            (n_points - 1, 4), (5, 0), (0, n_points + 64), (17, 4092),
            (min(n_points + 3, 2047), 4),
        ]
        # An early span that gives way to a late one in mid-block
        early = (0, 36)
        late = (270 * n_points // 512, 376 * n_points // 512)
        if args.rewrite and index < len(choices):
            first, count = early
        elif index < len(choices):
            first, count = choices[index]
        else:
            first = rng.randrange(n_points)
            count = 4 * rng.randint(0, n_points // 4)
        out.slot(slot, 0, first, 11)
        out.slot(slot, 1, count, 12)
        table[slot] = (first, count)
        exponent = rng.randint(-20, 20)
        for group in range(groups):
            first, count = table[slot]
            kept = ref.bin_select(log2n, first, count)
            block = [random_lanes(rng, args.lanes, 2 ** 31 - 1) for _ in range(n_points)]

            # The block keeps the span it had at its first beat
            rewrite_at = None
            if args.rewrite:
                if index < len(choices):
                    rewrite_at = 0
                    replacement = late if (first, count) == early else early
                else:
                    rewrite_at = rng.randrange(n_points - 1)
                    replacement = (rng.randrange(n_points), 4 * rng.randint(0, n_points // 4))
            for n, sample in enumerate(block):
                sb = pack_sb(n == 0, n == n_points - 1, group == groups - 1,
                             slot, group, log2n, exponent, chirp_fit_id(index))
                out.sample(sb, pack_lanes(sample, 32))
                if n == rewrite_at:
                    out.slot(slot, 0, replacement[0], 11)
                    out.slot(slot, 1, replacement[1], 12)
                    table[slot] = replacement
                    rewrites += 1
            for n in kept:
                sb = pack_sb(n == kept[0], n == kept[-1], group == groups - 1,
                             slot, group, log2n, exponent, chirp_fit_id(index))
                out.result(sb, n, pack_lanes(block[n], 32))
    if args.rewrite:
        print(f'bin_select: {rewrites} slot entries rewritten in mid-block')
    return True


# ============================================================================
# Main
# ============================================================================

def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument('unit', choices=['sincos', 'compensate', 'deskew',
                                         'window', 'bin_select'])
    parser.add_argument('folder')
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--count', type=int, default=12)
    parser.add_argument('--lanes', type=int, default=2)
    parser.add_argument('--log2-nmax', type=int, default=11)
    parser.add_argument('--step3', action='store_true')
    parser.add_argument('--normalize', action='store_true')
    parser.add_argument('--rewrite', action='store_true',
                        help='bin selection: rewrite the slot entry after a beat inside each block')
    args = parser.parse_args()

    rng = random.Random(args.seed)
    out = Vectors(args.folder)
    ok = globals()['gen_' + args.unit](args, rng, out)
    out.close()
    if not ok:
        print(f'{args.unit}: model accuracy check FAILED')
        return 1
    return 0


if __name__ == '__main__':
    sys.exit(main())
