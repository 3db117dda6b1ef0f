#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# gen_frame_reset_program.py : register program of the frame power-on run
# ----------------------------------------------------------------------------

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from hrsmodel import frame_top as T                               # noqa: E402
from reset_program import SECOND_RESET, main, write_value         # noqa: E402


# ============================================================================
# Program
# ============================================================================

def reset_reads(model):
    """Every readable register at its reset value, the first one in the first cycle."""
    lines = []
    for name, (offset, access, _reset, _mask) in T.REGS.items():
        if access == "WO":
            continue
        value, error = model.read(offset)
        assert error == 0, name
        lines.append(("R", offset, value, 0xFFFFFFFF, name))
    return lines


def write_backs(model):
    """A write and read back of every RW register."""
    lines = []
    plain = [name for name, spec in T.REGS.items() if spec[1] == "RW"]
    for index, name in enumerate(plain):
        offset, _access, reset, mask = T.REGS[name]
        value = write_value(index, mask, reset)
        assert model.write(offset, value) == 0, name
        expected, _error = model.read(offset)
        lines.append(("W", offset, value, 0, name))
        lines.append(("R", offset, expected, 0xFFFFFFFF, name))
    return lines


def program(build):
    model = T.FrameTop(build, None)
    lines = reset_reads(model)
    lines[0] += ("@first",)
    lines += write_backs(model)

    # A write in the first cycle of a second reset, and a written register
    # back at its reset value
    model.reset()
    size = T.REGS["JOB_SIZE"]
    enable = T.REGS["IRQ_ENABLE"]
    lines.append(("RESET", SECOND_RESET))
    lines.append(("W", enable[0], enable[3], 0, "IRQ_ENABLE", "@first"))
    lines.append(("R", enable[0], enable[3], 0xFFFFFFFF, "IRQ_ENABLE"))
    lines.append(("R", size[0], model.read(size[0])[0], 0xFFFFFFFF, "JOB_SIZE"))
    lines.append(("END",))
    return lines


if __name__ == "__main__":
    sys.exit(main("register program of the frame power-on run", T.F.FRAME_BUILDS, program,
                  "dv/gate/gen_frame_reset_program.py"))
