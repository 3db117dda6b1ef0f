# ----------------------------------------------------------------------------
# ctrl_cases.py : top-level cases of the control interface points
# ----------------------------------------------------------------------------

import numpy as np

from hrsmodel import regs as R
from hrsmodel.case import Case
from hrsmodel.frontend import LANES, REF_LANE
from scenario import (BEAT_PERIOD, FIRST_FRAME, GUARD, add_chirp, drain_completions, layout,
                      load_window, push_desc, read_counters, rect_window, tone_samples,
                      write_profile)

CLIPPED = 32767


def exact_write(case, cycle, addr, data, refused=False, label=""):
    """A write whose access phase is in the given cycle."""
    case.wait(cycle - 1)
    case.write(addr, data, refused=refused, label=label)
    case.apb[-1]["exact"] = cycle


def clipped_data(rng, samples, streams, beats=None, clip_at=(), ref_clip_at=()):
    """Tone data of every stream with full-scale I on lane 1 of stream 0 at
    clip_at, and on the reference lane at ref_clip_at."""
    count = samples if beats is None else beats
    data = [tone_samples(rng, count, LANES) for _ in range(streams)]
    for beat in clip_at:
        data[0][0][beat, 1] = CLIPPED
    for beat in ref_clip_at:
        data[0][1][beat, REF_LANE] = -CLIPPED - 1
    return data


def read_log_state(case, label):
    case.read(R.ERR_STATUS, label=f"ERR_STATUS {label}")
    case.read(R.IRQ_STATUS, label=f"IRQ_STATUS {label}")
    case.read(R.COUNTER_OFFSET["CNT_LOG_LOST"], label=f"CNT_LOG_LOST {label}")


# ============================================================================
# Small build: pulses, queues, clip flags of dropped chirps, lost records
# ============================================================================

def top_ctrl_points(seed):
    rng = np.random.default_rng(seed)
    case = Case("top_ctrl_points", seed, "small")
    case.bus["pprot_nonzero"] = True
    case.bus["bid_nonzero"] = True
    streams = case.build["streams"]
    channels = case.build["channels"]
    n, log2n = 256, 8
    big, big_log2n = 1024, 10
    write_profile(case, 0, n, log2n)
    write_profile(case, 1, big, big_log2n)
    write_profile(case, 2, 16, log2n)
    load_window(case, 0, rect_window(big))
    cstride, hstride = layout(channels, big)
    bases = [0x01000000 + 0x00100000 * k for k in range(10)]
    step = 2400

    def chirp(t, profile=0, samples=n, frame=False, period=2, **kw):
        case.pulse(t, int(frame), 1, profile)
        return add_chirp(case, rng, t, samples, period=period, **kw)

    # ENABLE set by a write in the cycle of a frame pulse: frame 0 starts and
    # its chirp 0 opens
    push_desc(case, bases[0], cstride, hstride, 3)
    t = case.t_hi + 300
    exact_write(case, t, R.CTRL, 1, label="CTRL.ENABLE set at the frame pulse")
    chirp(t, frame=True)
    t += step
    chirp(t)
    t += step

    # ENABLE cleared in the cycle of a chirp pulse: the pulse is ignored and
    # frame 0 ends with two chirps of COUNT 3. A beat in that cycle is no
    # stray beat.
    case.pulse(t, 0, 1, 0)
    exact_write(case, t, R.CTRL, 0, label="CTRL.ENABLE cleared at the chirp pulse")
    case.beats(0, [t], *tone_samples(rng, 1, LANES), [False])
    t += 400
    case.wait(t - 200)
    case.read(R.COUNTER_OFFSET["CNT_CHIRPS"], label="CNT_CHIRPS after the ignored pulse")
    case.read(R.COUNTER_OFFSET["CNT_STRAY"], label="CNT_STRAY after the ignored pulse")

    # ENABLE set again with a beat in the cycle of the write, which is a
    # stray beat. The next chirp is NO_DESC, with clipped samples at beats 3
    # and 200, a clipped reference sample and one clipped LONG beat, which
    # CLIP and CNT_CLIP leave out.
    exact_write(case, t, R.CTRL, 1, label="CTRL.ENABLE set with a beat")
    case.beats(0, [t], *tone_samples(rng, 1, LANES), [False])
    t += 300
    chirp(t, extra=2, reference=True,
          data=clipped_data(rng, n, streams, n + 2, clip_at=(3, 200, n + 1), ref_clip_at=(10,)))
    t += step
    case.wait(t - 300)
    case.drain_marker()
    read_log_state(case, "after the NO_DESC chirp")

    # ENABLE set one cycle after a frame pulse: that pulse is ignored
    exact_write(case, t, R.CTRL, 0, label="CTRL.ENABLE cleared")
    t += 300
    case.pulse(t, 1, 1, 0)
    exact_write(case, t + 1, R.CTRL, 1, label="CTRL.ENABLE set after the pulse")
    t += 300
    case.wait(t - 200)
    case.read(R.FRAME_NUMBER, label="FRAME_NUMBER after the ignored frame pulse")
    case.read(R.COUNTER_OFFSET["CNT_CHIRPS"], label="CNT_CHIRPS after the ignored frame pulse")

    # ENABLE cleared one cycle after a frame pulse: frame 1 starts and its
    # chirp is stored and written, closing on its guard with ENABLE clear
    push_desc(case, bases[1], cstride, hstride, 2)
    t = case.t_hi + 300
    chirp(t, frame=True)
    exact_write(case, t + 1, R.CTRL, 0, label="CTRL.ENABLE cleared after the pulse")
    t += step
    case.wait(t - 200)
    exact_write(case, t, R.CTRL, 1, label="CTRL.ENABLE set")

    # Frames complete in order, so frame 1 is written before the empty
    # frames start
    t += 10000
    case.wait(t - 300)

    # DESC_PUSH against a full queue: refused in the cycle of a frame pulse,
    # accepted in the cycle after it, when the pulse takes a descriptor
    for k in range(2, 6):
        push_desc(case, bases[k], cstride, hstride, 1)
    case.read(R.STATUS, mask=0x00070300, label="STATUS four descriptors")
    t = case.t_hi + 300
    case.write(R.DESC_BASE, bases[9], label="DESC_BASE staged")
    case.pulse(t, 1, 0, 0)
    exact_write(case, t, R.DESC_PUSH, 1, refused=True, label="DESC_PUSH full at the pulse")
    case.wait(t + 100)
    case.read(R.STATUS, mask=0x00070300, label="STATUS three descriptors")
    push_desc(case, bases[6], cstride, hstride, 1)
    t = case.t_hi + 300
    case.write(R.DESC_BASE, bases[7], label="DESC_BASE staged")
    case.pulse(t, 1, 0, 0)
    exact_write(case, t + 1, R.DESC_PUSH, 1, label="DESC_PUSH full after the pulse")
    case.wait(t + 100)
    case.read(R.STATUS, mask=0x00070300, label="STATUS still four descriptors")

    # Four frames without chirps empty the queue. The completions of frames
    # 4 to 7 find the queue full of frames 0 to 3, so they are lost with a
    # CPL_OVF record each.
    for _ in range(4):
        t += 300
        case.pulse(t, 1, 0, 0)
    t += 300
    case.wait(t)
    case.read(R.STATUS, mask=0x00770300, label="STATUS queues after the empty frames")
    case.read(R.COUNTER_OFFSET["CNT_CPL_LOST"], label="CNT_CPL_LOST after the empty frames")
    case.write(R.IRQ_STATUS, 0x7F, label="IRQ_STATUS cleared")

    # DESC_PUSH in the cycle of a frame pulse that finds the queue empty:
    # frame 8 takes that descriptor. Its chirps 0 and 1 fill the pool, chirp
    # 2 overruns it (DROPPED detail 1) with clipped samples before and after
    # the overrun, chirp 3 comes after the reads, chirp 4 is over COUNT
    # with a clipped sample.
    case.write(R.DESC_BASE, bases[8], label="DESC_BASE staged")
    case.write(R.DESC_CSTRIDE, cstride, label="DESC_CSTRIDE")
    case.write(R.DESC_HSTRIDE, hstride, label="DESC_HSTRIDE")
    t = case.t_hi + 300
    exact_write(case, t, R.DESC_PUSH, 0x10004, label="DESC_PUSH at the pulse, empty queue")
    last = chirp(t, profile=1, samples=big, frame=True, period=1)
    t = last + GUARD + 60
    last = chirp(t, profile=1, samples=big, period=1)
    t = last + GUARD + 60
    last = chirp(t, profile=1, samples=big, period=1, reference=True,
                 data=clipped_data(rng, big, streams, clip_at=(0, 5, 700, 1023),
                                   ref_clip_at=(800,)))
    t = last + GUARD + 12000
    last = chirp(t, profile=1, samples=big, period=1)
    t = last + GUARD + 200
    chirp(t, data=clipped_data(rng, n, streams, clip_at=(17,)))
    t += 16000
    case.wait(t)
    case.drain_marker()
    read_log_state(case, "after frame 8")

    # Frame 9 of five chirps of S = 16, 60 cycles apart, while the back end
    # reads the first: chirp 4 finds the four entries held (DROPPED detail 0)
    # and has clipped samples
    push_desc(case, bases[9], cstride, hstride, 5)
    t = case.t_hi + 300
    for k in range(5):
        clip_at = (2, 9) if k == 4 else ()
        chirp(t, profile=2, samples=16, frame=(k == 0), period=1,
              data=clipped_data(rng, 16, streams, clip_at=clip_at))
        t += 60
    t += 20000
    case.wait(t)
    case.read(R.IRQ_STATUS, label="IRQ_STATUS after frame 9")
    case.drain_marker()
    case.retime()
    t = case.t_hi + 600

    # Twenty chirps without a descriptor, 200 cycles apart, log NO_DESC each
    # into the empty log, which loses four of them
    case.pulse(t, 1, 0, 0)
    for k in range(20):
        t += 200
        chirp(t, profile=2, samples=16, period=1)
    t += 1000
    case.wait(t)
    read_log_state(case, "after the log overflow")
    read_counters(case)
    drain_completions(case, [FIRST_FRAME + k for k in range(4)])
    case.write(R.CPL_POP, 1, refused=True, label="CPL_POP after the four kept")
    case.drain_marker(final=True)
    case.write(R.ERR_STATUS, 0x100, label="ERR_STATUS overflow W1C")
    read_log_state(case, "after the ERR_STATUS clear")
    case.end()
    return case


# ============================================================================
# Large build: a chirp lost while the memory holds the back end
# ============================================================================

GAP_CYCLES = 640
SHORT_HOLD = 4500
LONG_HOLD = 45000
HOLD_AFTER_CLOSE = 1000
STALL_READ_AFTER_CLOSE = 500
STALL_BOUND = 5000


def top_pool_late(seed):
    """S = N = 1,024 on 16 channels at 25 Msps with 2 us gaps.

    Chirps 0 to 3 each meet a memory hold of 4,500 cycles between their
    close and the next, under the datasheet's bound of 5,000 cycles of
    be_en low, so none may be lost. A hold of 45,000 cycles after the close
    of chirp 4 then keeps the back end from freeing entries and words while
    chirps 5 to 8 arrive, so at least one of them is lost at these legal
    input rates, and chirps 9 and 10 are written again.
    """
    rng = np.random.default_rng(seed)
    case = Case("top_pool_late", seed, "large")
    case.bus["pprot_nonzero"] = True
    case.bus["bid_nonzero"] = True
    n, log2n = 1024, 10
    chirps = 11
    write_profile(case, 0, n, log2n)
    load_window(case, 0, rect_window(n))
    cstride, hstride = layout(case.build["channels"], n)
    push_desc(case, 0x30000000, cstride, hstride, chirps, irq=True)
    case.write(R.IRQ_ENABLE, R.IRQ["DROPPED"], label="IRQ_ENABLE DROPPED")
    case.write(R.CTRL, 1, label="CTRL.ENABLE")
    t0 = case.t_hi + 200
    case.wait(t0 - 100)
    period = n * BEAT_PERIOD + GAP_CYCLES
    closes = []
    for k in range(chirps):
        t = t0 + int(np.floor(k * period))
        case.pulse(t, int(k == 0), 1, 0)
        closes.append(add_chirp(case, rng, t, n, period=BEAT_PERIOD) + GUARD)

    # memory holds after the closes, and CNT_STALL read between them so the
    # checker can confirm the bound held
    for k in range(4):
        case.mem["holds"].append((closes[k] + HOLD_AFTER_CLOSE, SHORT_HOLD))
    for k in range(5):
        case.wait(closes[k] + STALL_READ_AFTER_CLOSE)
        case.read(R.COUNTER_OFFSET["CNT_STALL"], label=f"CNT_STALL after close {k}")
    case.info["stall_bound"] = dict(labels=[f"CNT_STALL after close {k}" for k in range(5)],
                                    limit=STALL_BOUND)
    hold_start = closes[4] + HOLD_AFTER_CLOSE
    case.mem["holds"].append((hold_start, LONG_HOLD))
    case.drop_windows.append((hold_start, hold_start + LONG_HOLD + 4 * int(period)))

    end = t0 + int(chirps * period)
    case.wait(end + 20000)
    case.read(R.IRQ_STATUS, label="IRQ_STATUS after the chirps")
    case.read(R.ERR_HEAD, label="ERR_HEAD first drop")
    case.read(R.ERR_DETAIL, label="ERR_DETAIL first drop")
    drain_completions(case, [FIRST_FRAME])
    read_counters(case)
    case.end()
    return case


CASES = {f.__name__: f for f in (top_ctrl_points, top_pool_late)}
