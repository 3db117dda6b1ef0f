# ----------------------------------------------------------------------------
# refmit_mit_cases.py : mitigation stimulus, expected blocks and SNR figure
# ----------------------------------------------------------------------------
"""Builds back-end block streams for the mitigation testbench, runs them
through the mitigation model of refmit_ref and writes the files the
testbench reads."""

import copy
import math
import os

import refmit_ref as ref

N_LANES = 2
N_CHANNELS = 16
GROUPS = N_CHANNELS // N_LANES


class Slot:
    def __init__(self, samples, log2n, enable=1, mode=ref.MODE_TAPER,
                 threshold=64, seed=100, anchor=0):
        self.samples = samples
        self.log2n = log2n
        self.enable = enable
        self.mode = mode
        self.threshold = threshold
        self.seed = seed
        self.anchor = anchor


class Stream:
    """Blocks in back-end order and the model's answer for each."""

    def __init__(self, slots):
        self.slots = slots
        self.channels = [ref.MitChannel() for _ in range(N_CHANNELS)]
        self.blocks = []

    def chirp(self, slot, signal, rng=None, gap_max=0):
        """signal(channel) returns (x, clip) for N samples."""
        cfg = self.slots[slot]
        n_total = 1 << cfg.log2n
        outputs = {}
        for group in range(GROUPS):
            lanes_in = []
            lanes_out = []
            counts = []
            for lane in range(N_LANES):
                channel = group * N_LANES + lane
                x, clip = signal(channel)
                assert len(x) == n_total
                x = [xv if n < cfg.samples else (0, 0) for n, xv in enumerate(x)]
                clip = [c if n < cfg.samples else 0 for n, c in enumerate(clip)]
                y, count = ref.mitigate_block(
                    self.channels[channel], x, clip, cfg.samples, cfg.enable,
                    cfg.mode, cfg.threshold, cfg.seed, cfg.anchor)
                lanes_in.append((x, clip))
                lanes_out.append(y)
                counts.append(count)
                outputs[channel] = (y, count)
            gap = rng.randint(0, gap_max) if rng and gap_max else 0
            self.blocks.append((group, slot, cfg.log2n, int(group == GROUPS - 1),
                                gap, lanes_in, lanes_out, counts))
        return outputs

    def write(self, folder, stall):
        with open(os.path.join(folder, "slots.txt"), "w") as f:
            for s in self.slots:
                f.write(f"{s.samples} {s.log2n} {s.enable} {s.mode} "
                        f"{s.threshold} {s.seed} {s.anchor}\n")
        with open(os.path.join(folder, "stall.txt"), "w") as f:
            f.write(f"{stall}\n")
        with open(os.path.join(folder, "blocks.txt"), "w") as fin, \
                open(os.path.join(folder, "expect.txt"), "w") as fout:
            for (group, slot, log2n, chirp_last, gap, lanes_in, lanes_out,
                 counts) in self.blocks:
                exponent = (group * 7 + slot) % 64 - 20
                fin.write(f"B {group} {slot} {log2n} {chirp_last} {gap} {exponent}\n")
                fout.write(f"B {group} {slot} {' '.join(str(c) for c in counts)}\n")
                for n in range(1 << log2n):
                    fin.write(" ".join(f"{lanes_in[l][0][n][0]} {lanes_in[l][0][n][1]} "
                                       f"{lanes_in[l][1][n]}"
                                       for l in range(N_LANES)) + "\n")
                    fout.write(" ".join(f"{lanes_out[l][n][0]} {lanes_out[l][n][1]} "
                                        f"{lanes_in[l][1][n]}"
                                        for l in range(N_LANES)) + "\n")
            fin.write("E\n")


def tone(n_total, amp, cycles, phase=0.0, noise=0.0, rng=None):
    x = []
    for n in range(n_total):
        a = 2 * math.pi * cycles * n / n_total + phase
        ni = rng.gauss(0, noise) if noise else 0.0
        nq = rng.gauss(0, noise) if noise else 0.0
        x.append((round(amp * math.cos(a) + ni), round(amp * math.sin(a) + nq)))
    return x


def add_burst(x, clip, start, length, amp, rng, clipped=False):
    for n in range(start, min(len(x), start + length)):
        if clipped:
            x[n] = (131071 if rng.random() < 0.5 else -131071, x[n][1])
            clip[n] = 1
        else:
            x[n] = (max(-131071, min(131071, x[n][0] + round(rng.gauss(0, amp)))),
                    max(-131071, min(131071, x[n][1] + round(rng.gauss(0, amp)))))


def add_sweep(x, start, length, amp, rng):
    """A complex sweep from 0.3 to 0.45 cycles a sample, as a crossing radar."""
    f0 = rng.uniform(0.3, 0.45) * rng.choice([-1, 1])
    rate = rng.uniform(-0.1, 0.1) / length
    phase = rng.uniform(0, 2 * math.pi)
    for k in range(length):
        a = 2 * math.pi * (f0 * k + 0.5 * rate * k * k) + phase
        n = start + k
        x[n] = (x[n][0] + round(amp * math.cos(a)), x[n][1] + round(amp * math.sin(a)))


def bursts_of(stream, slot, signals):
    """Bursts the model finds per channel, from a copy of the channel state."""
    cfg = stream.slots[slot]
    out = {}
    for channel, (x, clip) in signals.items():
        state = copy.deepcopy(stream.channels[channel])
        if not state.valid:
            state.valid = True
            state.level = state.activity = cfg.seed << ref.MIT_LEVEL_SHIFT
        out[channel], _ = ref.mit_detect(state, x, clip, cfg.samples, cfg.mode,
                                         cfg.threshold, cfg.anchor)
    return out


def repaired(bursts, n_total):
    hit = [False] * n_total
    for start, end, *_ in bursts:
        for k in range(start, end + 1):
            hit[k] = True
    return hit


# ============================================================================
# Cases
# ============================================================================

def case_mit_review(rng):
    # Seed 100, threshold factor 4, steady tone with differences near 1,000
    slots = [Slot(1024, 10, 1, ref.MODE_TAPER, 64, 100)] + [Slot(1024, 10)] * 3
    stream = Stream(slots)
    for chirp in range(3):
        out = stream.chirp(0, lambda c: (tone(1024, 20000, 5 + c, 0.3 * c), [0] * 1024))
        for channel, (y, count) in out.items():
            x = tone(1024, 20000, 5 + channel, 0.3 * channel)
            if chirp == 0:
                if count != 1 or any(y[n] != x[n] for n in range(140, 1024)):
                    raise SystemExit(f"review case, chirp 0 channel {channel}: "
                                     f"{count} bursts")
            elif count != 0 or y != x:
                raise SystemExit(f"review case, chirp {chirp} channel {channel}: "
                                 f"{count} bursts")
    return stream, 0.2


def case_mit_straddle(rng):
    slots = [Slot(900, 10, 1, ref.MODE_TAPER, 64, 64),
             Slot(1024, 10, 1, ref.MODE_INTERP, 64, 64),
             Slot(1024, 10), Slot(1024, 10)]
    stream = Stream(slots)

    def signal(burst_end, burst_start, samples):
        def make(c):
            x = tone(1024, 3000, 3 + c, 0.1 * c, 20, rng)
            clip = [0] * 1024
            if c in (3, 10):
                if burst_end:
                    add_burst(x, clip, samples - 20, 20, 20000, rng)
                if burst_start:
                    add_burst(x, clip, 0, 30, 20000, rng)
            return x, clip
        return make

    stream.chirp(1, signal(False, False, 1024))
    out0 = stream.chirp(0, signal(True, False, 900))
    out1 = stream.chirp(1, signal(False, True, 1024))
    for c in (3, 10):
        y0, n0 = out0[c]
        y1, n1 = out1[c]
        if n0 < 1 or n1 < 1 or any(v != (0, 0) for v in y0[885:900]) \
                or any(v != (0, 0) for v in y1[0:30]):
            raise SystemExit(f"straddle case, channel {c}: not repaired across the edge")
    return stream, 0.2


def snr_db(y, samples, cycles, n_total):
    """Range-profile SNR: tone bin power over the mean power of the bins more
    than GUARD bins away, Hann window over the received samples."""
    import numpy as np
    data = np.array([complex(v[0], v[1]) for v in y[:samples]])
    window = np.hanning(samples)
    spectrum = np.abs(np.fft.fft(data * window, n_total)) ** 2
    guard = 8
    far = [k for k in range(n_total)
           if min((k - cycles) % n_total, (cycles - k) % n_total) > guard]
    return 10 * math.log10(spectrum[cycles] / np.mean(spectrum[far]))


def case_mit_snr(rng):
    samples = 1024
    slots = [Slot(samples, 10, 1, ref.MODE_TAPER, 64, 64),
             Slot(samples, 10, 1, ref.MODE_INTERP, 64, 64),
             Slot(samples, 10, 0),
             Slot(samples, 10, 1, ref.MODE_INTERP, 64, 64, anchor=3)]
    stream = Stream(slots)
    results = {}
    for chirp in range(9):
        slot = (0, 1, 3)[chirp % 3]
        clean = {}
        dirty = {}
        for c in range(N_CHANNELS):
            x = tone(1024, 8000, 7 + c, rng.uniform(0, 6), 40, rng)
            clip = [0] * 1024
            clean[c] = (list(x), list(clip))
            budget = rng.randint(0, samples * 5 // 100)
            while budget > 0:
                length = min(budget, rng.randint(2, 25))
                add_burst(x, clip, rng.randrange(1, samples - length), length,
                          30000, rng)
                budget -= length
            dirty[c] = (x, clip)
        out_clean = stream.chirp(2, lambda c: clean[c])
        out = stream.chirp(slot, lambda c: dirty[c])
        for c in range(N_CHANNELS):
            cyc = 7 + c
            s_clean = snr_db(out_clean[c][0], samples, cyc, 1024)
            s_raw = snr_db(dirty[c][0], samples, cyc, 1024)
            s_mit = snr_db(out[c][0], samples, cyc, 1024)
            results.setdefault(slot, []).append((s_clean, s_raw, s_mit))
    lines = []
    for slot, rows in sorted(results.items()):
        mode = {0: "taper", 1: "interpolate", 3: "interpolate, anchor 1"}[slot]
        n = len(rows)
        clean = sum(r[0] for r in rows) / n
        raw = sum(r[1] for r in rows) / n
        mit = sum(r[2] for r in rows) / n
        worst = max(r[0] - r[2] for r in rows)
        lines.append(f"{mode}: clean {clean:.2f} dB, unmitigated {raw:.2f} dB, "
                     f"mitigated {mit:.2f} dB, mean loss {clean - mit:.2f} dB, "
                     f"worst loss {worst:.2f} dB over {n} blocks")
        if mit <= raw:
            raise SystemExit(f"{mode}: mitigation did not improve the SNR")
    return stream, 0.2, lines


def case_mit_stall(rng):
    slots = []
    for s in range(4):
        log2n = rng.choice([8, 9, 10])
        slots.append(Slot(rng.randint(100, 1 << log2n), log2n,
                          int(rng.random() < 0.85), rng.randrange(2),
                          rng.choice([40, 64, 96]), rng.choice([16, 100, 400]),
                          rng.randrange(4)))
    stream = Stream(slots)
    for chirp in range(8):
        slot = rng.randrange(4)
        n_total = 1 << slots[slot].log2n

        def make(c, n_total=n_total):
            x = tone(n_total, rng.uniform(500, 20000), rng.randint(1, 20),
                     rng.uniform(0, 6), rng.uniform(0, 200), rng)
            clip = [0] * n_total
            for _ in range(rng.randint(0, 4)):
                add_burst(x, clip, rng.randrange(n_total), rng.randint(1, 150),
                          rng.uniform(2000, 40000), rng, rng.random() < 0.2)
            return x, clip
        stream.chirp(slot, make, rng, 6)
    return stream, 0.5


def case_mit_weak(rng):
    # Sweeps of 220 to 350 LSB in noise of 60 LSB rms a part. The difference
    # test at factor 4 alone leaves some of them whole.
    samples = 1024
    seed = 135
    slots = [Slot(samples, 10, 1, ref.MODE_TAPER, 64, seed),
             Slot(samples, 10, 1, ref.MODE_INTERP, 64, seed),
             Slot(samples, 10, 1, ref.MODE_INTERP, 64, seed, anchor=3),
             Slot(samples, 10, 1, ref.MODE_INTERP, 64, seed, anchor=1)]
    stream = Stream(slots)
    coverage = []
    false_samples = 0
    for chirp, slot in enumerate((0, 1, 2, 3, 0, 1)):
        signals = {}
        truth = {}
        for c in range(N_CHANNELS):
            x = tone(1024, 40, 11 + c, rng.uniform(0, 6), 60, rng)
            spans = []
            start = rng.randint(40, 120)
            while start < samples - 160:
                length = rng.randint(40, 90)
                add_sweep(x, start, length, rng.uniform(220, 350), rng)
                spans.append((start, length))
                start += length + rng.randint(60, 200)
            signals[c] = (x, [0] * 1024)
            truth[c] = spans
        found = bursts_of(stream, slot, signals)
        stream.chirp(slot, lambda c: signals[c], rng, 4)
        for c in range(N_CHANNELS):
            hit = repaired(found[c], 1024)
            near = [False] * 1024
            for start, length in truth[c]:
                coverage.append(sum(hit[start:start + length]) / length)
                for k in range(max(0, start - 8), min(1024, start + length + 16)):
                    near[k] = True
            false_samples += sum(1 for k in range(1024) if hit[k] and not near[k])
    worst = min(coverage)
    mean = sum(coverage) / len(coverage)
    lines = [f"weak bursts: {len(coverage)}, repaired share worst {worst:.2f} mean {mean:.2f}, "
             f"repaired samples away from bursts {false_samples}"]
    if worst < 0.6 or mean < 0.93 or false_samples > 200:
        raise SystemExit("weak case: " + lines[0])
    return stream, 0.3, lines


def case_mit_anchor(rng):
    # Interpolation anchors at the block start, after a limit end, between
    # close bursts and at S-1, for every anchor length
    samples = 1000
    lines = []
    slots = [Slot(samples, 10, 1, ref.MODE_INTERP, 64, 64, anchor=a) for a in range(4)]
    stream = Stream(slots)

    def make(c, chirp):
        x = tone(1024, 3000, 3 + c, 0.4 * c + chirp, 20, rng)
        clip = [0] * 1024
        if chirp < 0:
            return x, clip
        plan = {
            0: [(4, 20)],                      # starts inside the first anchor
            1: [(8, 20)],                      # first anchor exactly fills 0 to 7
            2: [(100, 128), (228, 32)],        # limit end, then a stronger tail
            3: [(200, 30), (230 + 17, 25)],    # hang, then the next burst
            4: [(samples - 17 - 30, 30)],      # hang ends on sample S-1
            5: [(300, 95)],                    # found as 96, the longest interpolated
            6: [(300, 96)],                    # found as 97, one sample too long
            7: [(500, 40)],
        }.get(c % 8, [])
        for start, length in plan:
            add_burst(x, clip, start, length, 2000 if c % 8 == 2 else 20000, rng)
        if c % 8 == 2:
            add_burst(x, clip, 228, 32, 6000, rng)
        return x, clip

    # A clean chirp first lets the levels settle on the tones
    stream.chirp(0, lambda c: make(c, -1))
    for chirp in range(8):
        slot = chirp % 4
        k_anchor = ref.anchor_length(slot)
        signals = {c: make(c, chirp) for c in range(N_CHANNELS)}
        found = bursts_of(stream, slot, signals)
        stream.chirp(slot, lambda c: signals[c])
        for c, bursts in found.items():
            ends = -1
            for start, end, interp, xl, xr in bursts:
                if start <= ends:
                    raise SystemExit(f"anchor case, channel {c}: bursts overlap")
                if interp and (start < ends + 1 + k_anchor or start < k_anchor
                               or end - start + 1 > ref.MIT_INTERP_MAX):
                    raise SystemExit(f"anchor case, channel {c}: interpolated out of bounds")
                ends = end
            kinds = [b[2] for b in bursts]
            if c % 8 == 0 and all(kinds) != (k_anchor <= 4):
                raise SystemExit(f"anchor case, channel {c}, anchor {k_anchor}: burst at 4 "
                                 f"interpolated {all(kinds)}")
            if c % 8 in (1, 3, 4, 5, 7) and not all(kinds):
                raise SystemExit(f"anchor case, channel {c}, anchor {k_anchor}: "
                                 f"burst zeroed, {bursts}")
            if c % 8 == 6 and any(kinds):
                raise SystemExit(f"anchor case, channel {c}: 97 samples interpolated")
        lines.append(f"anchor {k_anchor}: " + ", ".join(
            f"ch{c} " + " ".join(f"{s}-{e}{'i' if i else 'z'}" for s, e, i, _, _ in found[c])
            for c in range(8)))
    return stream, 0.3, lines


def write_case(name, rng, folder):
    result = {"mit_review": case_mit_review, "mit_straddle": case_mit_straddle,
              "mit_snr": case_mit_snr, "mit_stall": case_mit_stall,
              "mit_weak": case_mit_weak, "mit_anchor": case_mit_anchor}[name](rng)
    stream, stall = result[0], result[1]
    stream.write(folder, stall)
    if len(result) > 2:
        with open(os.path.join(folder, "snr.txt"), "w") as f:
            f.write("\n".join(result[2]) + "\n")
        print("\n".join(result[2]))
