#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# cond_ref.py : conditioner reference model and vector writer
# ----------------------------------------------------------------------------
"""Writes stimulus and expected results for the conditioner testbench.

The arithmetic follows Harar-RSP Numeric Format, section Front End,
subsection Conditioner.
"""

import argparse
import os
import random

W_IN = 16
W_COND = 18
W_COEF = 18
W_DC = 34
LANES = 5
REF_LANE = 4
LATENCY = 6

# ============================================================================
# Arithmetic
# ============================================================================


def rnd(x, k):
    if k > 0:
        return (x + (1 << (k - 1))) >> k
    if k == 0:
        return x
    return x * (1 << -k)


def sat(x, width):
    limit = (1 << (width - 1)) - 1
    return max(-limit, min(limit, x))


def wrap(x, width):
    x &= (1 << width) - 1
    return x - (1 << width) if x >> (width - 1) else x


class Lane:
    def __init__(self, has_gain):
        self.has_gain = has_gain
        self.dc = [0, 0]

    def step(self, x, clip, cfg):
        shift = cfg["dc_shift"]
        y0 = [0, 0]
        for part in range(2):
            if shift == 0:
                self.dc[part] = 0
                y0[part] = x[part]
            else:
                y0[part] = x[part] - rnd(self.dc[part], 16)
                if not clip:
                    update = ((x[part] << 16) - self.dc[part]) >> shift
                    self.dc[part] = wrap(self.dc[part] + update, W_DC)
        y1i = sat(rnd(cfg["a"] * y0[0] + cfg["b"] * y0[1], 16), W_COND)
        y1q = sat(rnd(cfg["c"] * y0[0] + cfg["d"] * y0[1], 16), W_COND)
        if not self.has_gain:
            return y1i, y1q
        y2i = sat(rnd(cfg["gr"] * y1i - cfg["gi"] * y1q, 16), W_COND)
        y2q = sat(rnd(cfg["gr"] * y1q + cfg["gi"] * y1i, 16), W_COND)
        return y2i, y2q


# ============================================================================
# Stimulus
# ============================================================================

IDENTITY = {"a": 1 << 16, "b": 0, "c": 0, "d": 1 << 16, "gr": 1 << 16, "gi": 0, "dc_shift": 0}


def random_coef(rng):
    kind = rng.random()
    if kind < 0.15:
        return rng.choice([(1 << 17) - 1, -(1 << 17), -(1 << 17) + 1])
    if kind < 0.6:
        return rng.randint(-(1 << 16), 1 << 16)
    return rng.randint(-(1 << 17), (1 << 17) - 1)


def random_cfg(rng):
    if rng.random() < 0.1:
        cfg = dict(IDENTITY)
        cfg["dc_shift"] = rng.randint(0, 15)
        return cfg
    cfg = {name: random_coef(rng) for name in ("a", "b", "c", "d", "gr", "gi")}
    cfg["dc_shift"] = 0 if rng.random() < 0.2 else rng.randint(1, 15)
    return cfg


def random_sample(rng, offset):
    kind = rng.random()
    if kind < 0.05:
        return rng.choice([32767, -32768, -32767])
    value = offset + int(rng.gauss(0, 4000 if kind < 0.7 else 20000))
    return max(-32768, min(32767, value))


def pack_cfg(cfg):
    word = 0
    for name in ("a", "b", "c", "d", "gr", "gi"):
        word = (word << W_COEF) | (cfg[name] & ((1 << W_COEF) - 1))
    return (word << 4) | cfg["dc_shift"]


def pack_pair(i, q, width):
    mask = (1 << width) - 1
    return ((q & mask) << width) | (i & mask)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cycles", type=int, default=20000)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    os.makedirs(args.out, exist_ok=True)

    lanes = [Lane(lane != REF_LANE) for lane in range(LANES)]
    sets = [[dict(IDENTITY) for _ in range(LANES)] for _ in range(2)]
    parity = 0
    offsets = [(rng.randint(-3000, 3000), rng.randint(-3000, 3000)) for _ in range(LANES)]

    in_lines = []
    out_lines = []
    cfg_lines = []
    next_pulse = rng.randint(20, 400)
    valid_rate = 0.8
    for cycle in range(args.cycles):
        # Frame pulses, including two in a row now and then
        pulse = cycle == next_pulse
        if pulse:
            gap = 1 if rng.random() < 0.1 else rng.randint(10, 1500)
            next_pulse = cycle + gap
            valid_rate = rng.choice([0.1, 0.5, 0.9, 1.0])
            new_set = [random_cfg(rng) for _ in range(LANES)]
            cfg_word = 0
            for lane in reversed(range(LANES)):
                cfg_word = (cfg_word << 112) | pack_cfg(new_set[lane])
            cfg_lines.append(cfg_word)
            sets[1 - parity] = new_set
            parity = 1 - parity

        valid = rng.random() < valid_rate
        data = []
        clip = [0] * LANES
        for lane in range(LANES):
            i = random_sample(rng, offsets[lane][0])
            q = random_sample(rng, offsets[lane][1])
            data.append((i, q))
            clip[lane] = int(rng.random() < 0.08 or abs(i) == 32767 or i == -32768)
        store = rng.getrandbits(1)
        bank = rng.getrandbits(1)
        index = rng.getrandbits(11)
        ref_valid = rng.getrandbits(1)

        word = 0
        for lane in reversed(range(LANES)):
            word = (word << 32) | pack_pair(data[lane][0], data[lane][1], W_IN)
        clip_bits = sum(bit << lane for lane, bit in enumerate(clip))
        word |= clip_bits << 160
        word |= int(valid) << 165
        word |= int(pulse) << 166
        word |= store << 167
        word |= bank << 168
        word |= index << 169
        word |= ref_valid << 180
        in_lines.append(word)

        if not valid:
            continue
        outputs = [lanes[lane].step(data[lane], clip[lane], sets[parity][lane]) for lane in range(LANES)]
        tag = (store << 14) | (bank << 13) | (index << 2) | (parity << 1) | ref_valid
        expect = 0
        for lane in reversed(range(REF_LANE)):
            expect = (expect << 36) | pack_pair(outputs[lane][0], outputs[lane][1], W_COND)
        expect |= (clip_bits & 0xF) << 144
        expect |= pack_pair(outputs[REF_LANE][0], outputs[REF_LANE][1], W_COND) << 148
        expect |= clip[REF_LANE] << 184
        expect |= ref_valid << 185
        expect |= tag << 186
        expect |= cycle << 201
        out_lines.append(expect)

    def write(name, lines, digits):
        with open(os.path.join(args.out, name), "w") as handle:
            handle.write("// written by cond_ref.py\n")
            for line in lines:
                handle.write(f"{line:0{digits}x}\n")

    write("cond_in.hex", in_lines, 46)
    write("cond_out.hex", out_lines, 59)
    write("cond_cfg.hex", cfg_lines or [0], 140)
    with open(os.path.join(args.out, "cond_counts.txt"), "w") as handle:
        handle.write(f"{len(in_lines)} {len(out_lines)} {len(cfg_lines)}\n")


if __name__ == "__main__":
    main()
