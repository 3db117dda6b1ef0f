# ----------------------------------------------------------------------------
# regs.py : register map as data
# ----------------------------------------------------------------------------

from dataclasses import dataclass

BUILDS = {
    "large": dict(name="large", channels=16, streams=4, lanes=2, log2_nmax=11),
    "small": dict(name="small", channels=4, streams=1, lanes=1, log2_nmax=10),
}


@dataclass(frozen=True)
class Reg:
    name: str
    offset: int
    access: str      # RW RO W1C WO SH RZ (reads zero, refuses writes)
    reset: int
    mask: int        # bits that hold state and read back
    group: str = ""


# ============================================================================
# Offsets
# ============================================================================

ID = 0x000
BUILD = 0x004
CTRL = 0x008
STATUS = 0x00C
IRQ_STATUS = 0x010
IRQ_ENABLE = 0x014
FRAME_NUMBER = 0x018
TIMING0 = 0x020
TIMING1 = 0x024
TIMING2 = 0x028
DESC_BASE = 0x040
DESC_CSTRIDE = 0x044
DESC_HSTRIDE = 0x048
DESC_PUSH = 0x04C
CPL_FRAME = 0x050
CPL_COUNTS = 0x054
CPL_ERRORS = 0x058
CPL_POP = 0x05C
ERR_HEAD = 0x060
ERR_DETAIL = 0x064
ERR_POP = 0x068
ERR_STATUS = 0x06C
WIN_ADDR = 0x070
WIN_DATA = 0x074
BASIS_ADDR = 0x078
BASIS_DATA = 0x07C
CNT_BASE = 0x080
CNT_CLEAR = 0x0BC
CNT_FIT_ACCEPT = 0x0C0
CNT_STALE = 0x0C4
BASIS_LOADED = 0x0CC
PROFILE_BASE = 0x100
SEED_BASE = 0x200
COND_BASE = 0x400
COND_REF = 0x600
CNT_LOG_LOST = 0x0D0

COUNTERS = ("CNT_CHIRPS", "CNT_WRITTEN", "CNT_DROPPED", "CNT_STRAY", "CNT_LONG",
            "CNT_SHORT", "CNT_MISALIGNED", "CNT_LATE", "CNT_CLIP", "CNT_INPUT_WAIT",
            "CNT_BRESP", "CNT_FIT_REJECT", "CNT_TIMEOUT", "CNT_STALL", "CNT_CPL_LOST",
            "CNT_FIT_ACCEPT", "CNT_STALE", "CNT_LOG_LOST")

# The last three counters sit after CNT_CLEAR, CNT_FRAME_FULL after them
COUNTER_OFFSET = dict(zip(COUNTERS, [CNT_BASE + 4 * index for index in range(15)]
                          + [CNT_FIT_ACCEPT, CNT_STALE, CNT_LOG_LOST]))
# Frame pulses refused a descriptor by a full frame table
CNT_FRAME_FULL = 0x0D4
COUNTERS += ("CNT_FRAME_FULL",)
COUNTER_OFFSET["CNT_FRAME_FULL"] = CNT_FRAME_FULL

COUNTER_AT = {offset: name for name, offset in COUNTER_OFFSET.items()}

PROFILE_REGS = (
    # name            offset  reset       mask
    ("PROF_SIZE",      0x00, 0x0003A400, 0x0037FFFF),
    ("PROF_BINS",      0x04, 0x04000000, 0x0FFC07FF),
    ("PROF_REF_STEP",  0x08, 0x00000000, 0xFFFFFFFF),
    ("PROF_CURVATURE", 0x0C, 0x00000000, 0xFFFFFFFF),
    ("PROF_MIT",       0x10, 0x00004000, 0x0000FF0F),
    ("PROF_MIT_SEED",  0x14, 0x00000040, 0x0000FFFF),
    ("PROF_FIT0",      0x18, 0x00100040, 0xFFFFFFFF),
    ("PROF_FIT1",      0x1C, 0xFFFFFFFF, 0xFFFFFFFF),
    ("PROF_FIT2",      0x20, 0xFFFFFFFF, 0xFFFFFFFF),
    ("PROF_FIT3",      0x24, 0x00000402, 0x0000FF0F),
    ("PROF_SCALE",     0x28, 0x00000000, 0xFFFFFFFF),
)

COND_REGS = (
    # name      offset  reset       mask
    ("IQ_A",     0x00, 0x00010000, 0x3FFFF),
    ("IQ_B",     0x04, 0x00000000, 0x3FFFF),
    ("IQ_C",     0x08, 0x00000000, 0x3FFFF),
    ("IQ_D",     0x0C, 0x00010000, 0x3FFFF),
    ("GAIN_RE",  0x10, 0x00010000, 0x3FFFF),
    ("GAIN_IM",  0x14, 0x00000000, 0x3FFFF),
    ("DC",       0x18, 0x00000000, 0x0000F),
)

IRQ_BITS = ("FRAME_DONE", "ERROR", "LOG_OVF", "BRESP", "STALE", "DROPPED", "DESC_EMPTY")
IRQ = {name: 1 << bit for bit, name in enumerate(IRQ_BITS)}

ERR_CODES = {
    "SHORT": 1, "LONG": 2, "MISALIGNED": 3, "LATE": 4, "STRAY": 5, "CLIP": 6,
    "DROPPED": 7, "NO_DESC": 8, "OVER_COUNT": 9, "TIMEOUT": 10, "BRESP": 11,
    "FIT_REJECT": 12, "STALE": 13, "INPUT_WAIT": 14, "CPL_OVF": 15,
}

# NO_DESC details
NO_DESC_EMPTY = 0
NO_DESC_FRAME_FULL = 1

N_PROFILES = 4
N_FD = 9
CTRL_RESET_FIT = 8
BASIS_BANK_BIT = 16
BASIS_MATRIX_BIT = 20
MATRIX_WORDS = 72
DESC_DEPTH = 4
CPL_DEPTH = 4
LOG_DEPTH = 16


def build_word(build):
    b = BUILDS[build] if isinstance(build, str) else build
    return b["channels"] | (b["streams"] << 8) | (b["lanes"] << 12) | (b["log2_nmax"] << 16)


def basis_addr_mask(build):
    b = BUILDS[build] if isinstance(build, str) else build
    return ((1 << (b["log2_nmax"] + 3)) - 1) | (1 << BASIS_BANK_BIT) | (1 << BASIS_MATRIX_BIT)


def register_map(build):
    """Every mapped register of a build, in address order."""
    b = BUILDS[build] if isinstance(build, str) else build
    regs = [
        Reg("ID",           ID,           "RO",  0x48525350, 0xFFFFFFFF),
        Reg("BUILD",        BUILD,        "RO",  build_word(b), 0xFFFFFFFF),
        Reg("CTRL",         CTRL,         "RW",  0x0, 0x1),
        Reg("STATUS",       STATUS,       "RO",  0x200, 0x00770FFF),
        Reg("IRQ_STATUS",   IRQ_STATUS,   "W1C", 0x0, 0x7F),
        Reg("IRQ_ENABLE",   IRQ_ENABLE,   "RW",  0x0, 0x7F),
        Reg("FRAME_NUMBER", FRAME_NUMBER, "RO",  0x0, 0xFFFFFFFF),
        Reg("TIMING0",      TIMING0,      "SH",  0x00101000, 0xFFFFFFFF),
        Reg("TIMING1",      TIMING1,      "SH",  0x00010000, 0x00FFFFFF),
        Reg("TIMING2",      TIMING2,      "SH",  0x7FFF0020, 0x7FFF00FF),
        Reg("DESC_BASE",    DESC_BASE,    "RW",  0x0, 0xFFFFFFC0),
        Reg("DESC_CSTRIDE", DESC_CSTRIDE, "RW",  0x0, 0xFFFFFFC0),
        Reg("DESC_HSTRIDE", DESC_HSTRIDE, "RW",  0x0, 0xFFFFFFE0),
        Reg("DESC_PUSH",    DESC_PUSH,    "WO",  0x0, 0x0001FFFF),
        Reg("CPL_FRAME",    CPL_FRAME,    "RO",  0x0, 0xFFFFFFFF),
        Reg("CPL_COUNTS",   CPL_COUNTS,   "RO",  0x0, 0xFFFFFFFF),
        Reg("CPL_ERRORS",   CPL_ERRORS,   "RO",  0x0, 0xFFFFFFFF),
        Reg("CPL_POP",      CPL_POP,      "WO",  0x0, 0x0),
        Reg("ERR_HEAD",     ERR_HEAD,     "RO",  0x0, 0xFFFFFFFF),
        Reg("ERR_DETAIL",   ERR_DETAIL,   "RO",  0x0, 0xFFFFFFFF),
        Reg("ERR_POP",      ERR_POP,      "WO",  0x0, 0x0),
        Reg("ERR_STATUS",   ERR_STATUS,   "RW",  0x0, 0x11F),
        Reg("WIN_ADDR",     WIN_ADDR,     "RW",  0x0, 0x1000 | ((1 << b["log2_nmax"]) - 1)),
        Reg("WIN_DATA",     WIN_DATA,     "RW",  0x0, 0x3FFFF),
        Reg("BASIS_ADDR",   BASIS_ADDR,   "RW",  0x0, basis_addr_mask(b)),
        Reg("BASIS_DATA",   BASIS_DATA,   "RW",  0x0, 0x3FFFF),
    ]
    for name in COUNTERS:
        regs.append(Reg(name, COUNTER_OFFSET[name], "RO", 0x0, 0xFFFFFFFF))
    regs.append(Reg("CNT_CLEAR", CNT_CLEAR, "WO", 0x0, 0x0))
    regs.append(Reg("BASIS_LOADED", BASIS_LOADED, "RW", 0x0, 0x3))
    for p in range(N_PROFILES):
        for name, offset, reset, mask in PROFILE_REGS:
            regs.append(Reg(f"{name}{p}", PROFILE_BASE + 0x40 * p + offset, "SH", reset, mask,
                            "profile"))
    for p in range(N_PROFILES):
        for j in range(N_FD):
            base = SEED_BASE + 0x80 * p + 8 * j
            regs.append(Reg(f"SEED{p}_E{j}_LO", base, "SH", 0x0, 0xFFFFFFFF, "seed"))
            regs.append(Reg(f"SEED{p}_E{j}_HI", base + 4, "SH", 0x0, 0xFFFFFFFF, "seed"))
    for c in range(b["channels"]):
        for name, offset, reset, mask in COND_REGS:
            regs.append(Reg(f"COND{c}_{name}", COND_BASE + 0x20 * c + offset, "SH", reset, mask,
                            "cond"))
    for name, offset, reset, mask in COND_REGS:
        if name.startswith("GAIN"):
            continue
        regs.append(Reg(f"COND_REF_{name}", COND_REF + offset, "SH", reset, mask, "cond"))
    return sorted(regs, key=lambda r: r.offset)


def register_index(build):
    return {r.offset: r for r in register_map(build)}


def unmapped_offsets(build):
    """Addresses that no reading of the map assigns, safe to probe for errors."""
    b = BUILDS[build] if isinstance(build, str) else build
    probes = [0x01C, 0x02C, 0x030, 0x03C, 0x0C8, 0x0FC, 0x12C, 0x13C, 0x1FC,
              0x248, 0x27C, 0x3FC, 0x41C, 0x700, 0xFFC]
    mapped = register_index(b)
    return [a for a in probes if a not in mapped]


def prof_size_ok(value, log2_nmax):
    samples = value & 0xFFF
    log2n = (value >> 12) & 0xF
    order = (value >> 16) & 0x7
    if not 8 <= log2n <= log2_nmax:
        return False
    if not 1 <= samples <= (1 << log2n):
        return False
    return order != 0


def prof_bins_ok(size, bins):
    log2n = (size >> 12) & 0xF
    first = bins & 0x7FF
    count = (bins >> 16) & 0xFFC
    return count != 0 and first < (1 << log2n)
