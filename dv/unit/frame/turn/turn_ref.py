# ----------------------------------------------------------------------------
# turn_ref.py : corner turn reference from the frame datasheet
# ----------------------------------------------------------------------------

W_TILE = 24
TILE_ALIGN = 22
DWIN_FRAC = 17


def rnd(x, k):
    if k > 0:
        return (x + (1 << (k - 1))) >> k
    return x << -k


def bitlen(p):
    return p.bit_length()


def sat(x, width):
    limit = 2 ** (width - 1) - 1
    return max(-limit, min(limit, x))


def align(w, shift):
    # Frame datasheet section 3.1
    return sat(rnd(w, shift), W_TILE)


def normalization(peak):
    # Frame datasheet section 3.2
    if 0 < peak < 2 ** TILE_ALIGN:
        return TILE_ALIGN - bitlen(peak)
    return 0


def window(a, shift, coef):
    return rnd((a << shift) * coef, DWIN_FRAC)


def tile_words(job, tile, beats):
    """Aligned words of a tile by (bin, chirp, channel), and the bin peaks."""
    words = {}
    peaks = [0] * (4 * ((tile["bins"] + 3) // 4))
    error = False
    for beat in beats:
        error |= beat["error"]
        for j in range(4):
            b = 4 * beat["beat"] + j
            i = align(beat["data"][2 * j], beat["shift"])
            q = align(beat["data"][2 * j + 1], beat["shift"])
            words[(b, beat["chirp"], beat["channel"])] = (i, q)
            peaks[b] = max(peaks[b], abs(i), abs(q))
    return words, peaks, error


def slot_plan(job):
    """Slots T, chirps per slot M_s and slot table of a job (section 2.2)."""
    if job["mode"] == "tdm":
        return job["slots"], job["chirps"] // job["slots"], job["slot_tx"]
    return 1, job["chirps"], [0]


def tile_samples(job, tile, beats, channels, lanes, win_table):
    """Samples in block order: a list of (lanes [(i, q)], sideband dict)."""
    words, peaks, error = tile_words(job, tile, beats)
    size = 1 << job["log2nd"]
    coefs = win_table[job["win_bank"]]
    slots, slot_chirps, slot_tx = slot_plan(job)
    groups = channels // lanes
    out = []
    for b in range(tile["bins"]):
        # One normalization for every slot of the bin (section 3.2)
        shift = normalization(peaks[b])
        # Slot order, then group order, and chirp n T + t (section 2.5)
        for t in range(slots):
            for g in range(groups):
                for n in range(size):
                    k = n * slots + t
                    lane_values = []
                    for l in range(lanes):
                        c = g * lanes + l
                        if n < slot_chirps and job["used"][k]:
                            i, q = words[(b, k, c)]
                            lane_values.append((window(i, shift, coefs[n]),
                                                window(q, shift, coefs[n])))
                        else:
                            lane_values.append((0, 0))
                    sideband = {
                        "first": int(n == 0),
                        "last": int(n == size - 1),
                        "row_first": int(t == 0 and g == 0),
                        "row_last": int(t == slots - 1 and g == groups - 1),
                        "job_last": int(tile["last"] and b == tile["bins"] - 1),
                        "read_error": int(error),
                        "copy": job["copy"],
                        "row": (tile["row_first"] + b) % 2048,
                        "vgroup": slot_tx[t] * groups + g,
                        "slot": t,
                        "log2n": job["log2nd"],
                        "exponent": job["frame_exp"] - shift,
                    }
                    out.append((lane_values, sideband))
    return out
