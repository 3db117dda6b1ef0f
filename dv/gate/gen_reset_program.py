#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# gen_reset_program.py : register program of the power-on gate-level run
# ----------------------------------------------------------------------------

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from hrsmodel import regs as R                                   # noqa: E402
from reset_program import SECOND_RESET, main, write_value        # noqa: E402

# Registers whose writes have side effects or depend on other registers
NO_WRITE = {R.CTRL, R.IRQ_STATUS, R.ERR_STATUS, R.WIN_DATA, R.BASIS_DATA}


# ============================================================================
# Program
# ============================================================================

def reset_reads(regmap):
    """Every readable register at its reset value, the first one in the first cycle."""
    lines = []
    for reg in regmap:
        if reg.access in ("WO", "RZ"):
            continue
        # The window RAM is not reset and the host writes it before use
        if reg.offset == R.WIN_DATA:
            continue
        # A bank never written since reset reads zero in the table bits
        mask = 0x3FFFF if reg.offset == R.BASIS_DATA else 0xFFFFFFFF
        lines.append(("R", reg.offset, reg.reset, mask, reg.name))
    return lines


def write_backs(regmap):
    """A write and read back of every plain RW and SH register."""
    plain = [reg for reg in regmap if reg.access in ("RW", "SH") and reg.offset not in NO_WRITE
             and reg.group != "profile" and not reg.name.endswith("_HI")]
    lines = []
    for index, reg in enumerate(plain):
        value = write_value(index, reg.mask, reg.reset)
        lines.append(("W", reg.offset, value, 0, reg.name))
        lines.append(("R", reg.offset, value, 0xFFFFFFFF, reg.name))
    return lines


def program(build):
    regmap = R.register_map(build)
    index = R.register_index(build)
    lines = reset_reads(regmap)
    lines[0] += ("@first",)
    lines += write_backs(regmap)

    # A write in the first cycle of a second reset, and a written register
    # back at its reset value
    lines.append(("RESET", SECOND_RESET))
    lines.append(("W", R.IRQ_ENABLE, 0x7F, 0, "IRQ_ENABLE", "@first"))
    lines.append(("R", R.IRQ_ENABLE, 0x7F, 0xFFFFFFFF, "IRQ_ENABLE"))
    timing0 = index[R.TIMING0]
    lines.append(("R", timing0.offset, timing0.reset, 0xFFFFFFFF, timing0.name))
    lines.append(("END",))
    return lines


if __name__ == "__main__":
    sys.exit(main("register program of the power-on gate-level run", R.BUILDS, program,
                  "dv/gate/gen_reset_program.py"))
