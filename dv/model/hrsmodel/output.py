# ----------------------------------------------------------------------------
# output.py : bin selection, chirp header and memory image
# ----------------------------------------------------------------------------

import numpy as np

BEAT_BYTES = 32
HEADER_BYTES = 64
ADDR_MASK = (1 << 32) - 1


def peak_bits(bins_i, bins_q):
    """Smallest L with every kept bin component in -2^L to 2^L - 1."""
    peak = 0
    for bins in (bins_i, bins_q):
        values = np.asarray(bins, dtype=np.int64).astype(np.int32).astype(np.int64)
        if values.size:
            peak = max(peak, int(np.where(values < 0, ~values, values).max()))
    return peak.bit_length()


def header_words(frame, chirp, profile, log2n, e_out, samples, kept, bin_first, order,
                 basis_bank, window_bank, flags, fit=None, bursts=(), peak=0):
    fit = fit or {}
    words = [0] * 16
    words[0] = frame & 0xFFFFFFFF
    words[1] = ((chirp & 0xFFFF) | ((profile & 0x3) << 16) | ((fit.get("decision", 0) & 0x3) << 18)
                | ((log2n & 0xF) << 20) | ((e_out & 0xFF) << 24))
    words[2] = (samples & 0xFFF) | ((kept & 0xFFF) << 16)
    words[3] = ((bin_first & 0x7FF) | ((order & 0x7) << 16) | ((basis_bank & 1) << 19)
                | ((window_bank & 1) << 20))
    words[4] = ((flags["short"] & 0xF) | ((flags["long"] & 0xF) << 4)
                | (int(flags["misaligned"]) << 8) | (int(flags["late"]) << 9)
                | (int(flags["timeout"]) << 10) | (int(flags["ref_clip"]) << 11)
                | ((flags["clip"] & 0xFFFF) << 16))
    words[5] = fit.get("rms", 0) & 0xFFFF
    words[6] = (fit.get("hold", 0) & 0xFFFF) | ((fit.get("jumps", 0) & 0xFFFF) << 16)
    words[7] = (fit.get("causes", 0) & 0x1FF) | ((fit.get("identity", 0) & 0xFFFF) << 16)
    for c, count in enumerate(bursts):
        words[8 + c // 4] |= (min(count, 255) & 0xFF) << (8 * (c % 4))
    words[12] = fit.get("residual", 0) & 0xFFFFFFFF
    words[13] = peak & 0x3F
    return words


def chirp_address(desc, chirp):
    base = desc["base"] & ~0x3F
    stride = desc["chirp_stride"] & ~0x3F
    return (base + chirp * stride) & ADDR_MASK


def chirp_image(desc, chirp, words, bins_i, bins_q):
    """Beats of one chirp as (addresses, data bytes (beats, 32), is_header)."""
    start = chirp_address(desc, chirp)
    header = np.array(words, dtype="<u4").view(np.uint8).reshape(2, BEAT_BYTES)
    addrs = [start, (start + BEAT_BYTES) & ADDR_MASK]
    blocks = [header]
    channels, kept = bins_i.shape
    hstride = desc["channel_stride"] & ~0x1F
    beats = (kept + 3) // 4

    # partial last beat padded with zero bins
    pad = 4 * beats - kept
    bins_i = np.pad(bins_i, ((0, 0), (0, pad)))
    bins_q = np.pad(bins_q, ((0, 0), (0, pad)))
    if kept:
        pairs = np.stack([bins_i, bins_q], axis=-1).astype("<i4")
        data = pairs.view(np.uint8).reshape(channels, beats, BEAT_BYTES)
        for c in range(channels):
            first = start + HEADER_BYTES + c * hstride
            addrs.extend(((first + BEAT_BYTES * np.arange(beats)) & ADDR_MASK).tolist())
            blocks.append(data[c])
    is_header = np.zeros(len(addrs), dtype=bool)
    is_header[:2] = True
    return np.array(addrs, dtype=np.uint64), np.concatenate(blocks, axis=0), is_header


def min_bursts(addrs):
    """Fewest INCR bursts of at most 16 beats, inside 4 KB pages, covering addrs."""
    if len(addrs) == 0:
        return 0
    ordered = np.unique(np.asarray(addrs, dtype=np.int64))
    total = 0
    run = 1
    for prev, cur in zip(ordered[:-1], ordered[1:]):
        if cur == prev + BEAT_BYTES and (cur & 0xFFF) != 0:
            run += 1
        else:
            total += (run + 15) // 16
            run = 1
    return total + (run + 15) // 16
