# ----------------------------------------------------------------------------
# refmit_mit_cases.py : mitigation stimulus, expected blocks and SNR figure
# ----------------------------------------------------------------------------
"""Builds back-end block streams for the mitigation testbench, runs them
through the mitigation model of refmit_ref and writes the files the
testbench reads."""

import math
import os

import refmit_ref as ref

N_LANES = 2
N_CHANNELS = 16
GROUPS = N_CHANNELS // N_LANES


class Slot:
    def __init__(self, samples, log2n, enable=1, mode=ref.MODE_TAPER,
                 threshold=64, seed=100):
        self.samples = samples
        self.log2n = log2n
        self.enable = enable
        self.mode = mode
        self.threshold = threshold
        self.seed = seed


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
                    cfg.mode, cfg.threshold, cfg.seed)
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
                        f"{s.threshold} {s.seed}\n")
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
             Slot(samples, 10, 0), Slot(samples, 10)]
    stream = Stream(slots)
    results = {}
    for chirp in range(6):
        slot = chirp % 2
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
        mode = "taper" if slot == 0 else "interpolate"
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
                          rng.choice([40, 64, 96]), rng.choice([16, 100, 400])))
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


def write_case(name, rng, folder):
    result = {"mit_review": case_mit_review, "mit_straddle": case_mit_straddle,
              "mit_snr": case_mit_snr, "mit_stall": case_mit_stall}[name](rng)
    stream, stall = result[0], result[1]
    stream.write(folder, stall)
    if len(result) > 2:
        with open(os.path.join(folder, "snr.txt"), "w") as f:
            f.write("\n".join(result[2]) + "\n")
        print("\n".join(result[2]))
