# ----------------------------------------------------------------------------
# case.py : case builder and case-folder reader and writer
# ----------------------------------------------------------------------------

import json
import os

import numpy as np

from .frontend import LANES, pack_beat
from .regs import BUILDS

ACCESS_LO = 2
ACCESS_HI = 4
TABLE_READ_HI = 5


class Case:
    """Stimulus of one top-level test, with the APB program's time bounds."""

    def __init__(self, name, seed, build, max_cycles=0):
        self.name = name
        self.seed = seed
        self.build = BUILDS[build]
        self.max_cycles = max_cycles
        self.apb = []
        self.pulses = []
        self.resets = []
        self.reset_slack = {}
        self.reset_strobes = {}
        self.input_waits = []
        self.streams = [dict(cycle=[], tlast=[], i=[], q=[])
                        for _ in range(self.build["streams"])]
        self.mem = dict(stall=(0, 0, 0), holds=[], errs=[], data_first=False)
        self.bus = dict(pprot_nonzero=False, bid_nonzero=False)
        self.drop_windows = []
        self.allow_partial_before = None
        self.info = {}
        self.basis_loaded = 0
        self.t_lo = 0
        self.t_hi = 0

    # ========================================================================
    # APB program
    # ========================================================================

    def _push(self, op, hi=ACCESS_HI, **fields):
        self.t_lo += ACCESS_LO
        self.t_hi += hi
        cmd = dict(op=op, t_lo=self.t_lo, t_hi=self.t_hi, **fields)
        self.apb.append(cmd)
        return cmd

    def drain_marker(self, final=False, scan=False):
        """Placeholder for popping every record the log holds at this point.

        With scan set, the records read are judged as a run of the model's
        record order rather than one by one against the model's log.
        """
        self.apb.append(dict(op="DRAIN", final=final, scan=scan, t_lo=self.t_lo,
                             t_hi=self.t_hi))

    def retime(self):
        """Recompute the lower and upper time bounds of every command."""
        lo = hi = 0
        for cmd in self.apb:
            op = cmd["op"]
            if op == "WAITC":
                lo, hi = max(lo, cmd["cycle"]), max(hi, cmd["cycle"])
            elif cmd.get("first"):
                cycle, length = max(r for r in self.resets if r[0] <= cmd["t_hi"])
                lo, hi = max(lo, cycle + length + 1), max(hi, cycle + length + 6)
            elif op in ("END", "DRAIN"):
                pass
            else:
                lo += ACCESS_LO
                hi += TABLE_READ_HI if op in ("D", "R") and cmd.get("table") else ACCESS_HI
            cmd["t_lo"], cmd["t_hi"] = lo, hi
        self.t_lo, self.t_hi = lo, hi

    def expand_drains(self, counts, only=None):
        """Replace DRAIN markers by reads and pops of counts[index] records."""
        out = []
        for index, cmd in enumerate(self.apb):
            if cmd["op"] != "DRAIN" or (only is not None and index != only):
                out.append(cmd)
                continue
            scan = cmd.get("scan", False)
            for _ in range(counts.get(index, 0)):
                out.append(dict(op="D", addr=0x060, mask=0xFFFFFFFF, label="ERR_HEAD", scan=scan))
                out.append(dict(op="D", addr=0x064, mask=0xFFFFFFFF, label="ERR_DETAIL",
                                scan=scan))
                out.append(dict(op="W", addr=0x068, data=1, label="ERR_POP"))
            if cmd["final"]:
                out.append(dict(op="D", addr=0x06C, mask=0xFFFFFFFF, label="ERR_STATUS"))
                out.append(dict(op="WE", addr=0x068, data=1, label="ERR_POP on empty"))
        self.apb = out
        self.retime()

    def write(self, addr, data, refused=False, label="", **extra):
        return self._push("WE" if refused else "W", addr=addr, data=data & 0xFFFFFFFF,
                          label=label, **extra)

    def write_strobe(self, addr, data, strobe, label=""):
        return self._push("WEP", addr=addr, data=data & 0xFFFFFFFF, strobe=strobe, label=label)

    def read(self, addr, mask=0xFFFFFFFF, label="", table=False, **extra):
        return self._push("D", hi=TABLE_READ_HI if table else ACCESS_HI, addr=addr, mask=mask,
                          label=label, table=table, **extra)

    def pop_scan(self, label="", **extra):
        """Read the log head and pop it, judged as part of the record order."""
        self.read(0x060, label=f"ERR_HEAD {label}".strip(), scan=True, **extra)
        self.read(0x064, label=f"ERR_DETAIL {label}".strip(), scan=True, **extra)
        self.write(0x068, 1, label=f"ERR_POP {label}".strip(), **extra)

    def read_check(self, addr, expected, mask=0xFFFFFFFF, label="", first=False, table=False):
        return self._push("R", hi=TABLE_READ_HI if table else ACCESS_HI, addr=addr,
                          expected=expected, mask=mask, label=label, first=first, table=table)

    def read_refused(self, addr, label=""):
        return self._push("RE", addr=addr, label=label)

    def wait(self, cycle):
        self.t_lo = max(self.t_lo, cycle)
        self.t_hi = max(self.t_hi, cycle)
        self.apb.append(dict(op="WAITC", cycle=cycle, t_lo=self.t_lo, t_hi=self.t_hi))

    def poll(self, addr, mask, value, max_cycles, done_by, label=""):
        self.t_lo += ACCESS_LO
        self.t_hi = max(self.t_hi + ACCESS_HI, done_by)
        cmd = dict(op="POLL", addr=addr, mask=mask, value=value, max_cycles=max_cycles,
                   t_lo=self.t_lo, t_hi=self.t_hi, label=label)
        self.apb.append(cmd)
        return cmd

    def wait_irq(self, level, max_cycles, done_by):
        self.t_hi = max(self.t_hi, done_by)
        self.apb.append(dict(op="IRQ", level=level, max_cycles=max_cycles, t_lo=self.t_lo,
                             t_hi=self.t_hi))

    def first_after_reset(self, op, addr, data=0, expected=0, mask=0xFFFFFFFF, label=""):
        cycle, length = self.resets[-1]
        start = cycle + length
        self.t_lo = max(self.t_lo, start + 1)
        self.t_hi = max(self.t_hi, start + 6)
        cmd = dict(op=op, addr=addr, data=data, expected=expected, mask=mask, first=True,
                   t_lo=self.t_lo, t_hi=self.t_hi, label=label)
        self.apb.append(cmd)
        return cmd

    def end(self):
        self.apb.append(dict(op="END", t_lo=self.t_lo, t_hi=self.t_hi))

    # ========================================================================
    # Pulses, beats, resets
    # ========================================================================

    def pulse(self, cycle, frame, chirp, profile=0):
        self.pulses.append((int(cycle), int(frame), int(chirp), int(profile)))

    def reset(self, cycle, length, on_bvalid_within=None, on_strobe=None):
        """A reset from cycle, or from the first cycle after a bvalid within the given slack.

        on_strobe (frame, offset, slack) places the reset offset cycles after the
        completion strobe of frame, which comes within slack cycles of cycle.
        """
        self.resets.append((int(cycle), int(length)))
        self.basis_loaded = 0
        if on_bvalid_within is not None:
            self.reset_slack[int(cycle)] = int(on_bvalid_within)
        if on_strobe is not None:
            frame, offset, slack = on_strobe
            self.reset_slack[int(cycle)] = int(slack) + int(offset)
            self.reset_strobes[int(cycle)] = (int(frame), int(offset))

    def model_resets(self):
        """Resets as the model sees them, a triggered one covering its whole slack."""
        return [(cycle, length + self.reset_slack.get(cycle, 0)) for cycle, length in self.resets]

    def input_wait(self, stream, cycle):
        """Declare that the beat of stream in cycle is held one cycle by tready low."""
        self.input_waits.append((int(stream), int(cycle)))

    def beats(self, stream, cycles, data_i, data_q, tlast):
        s = self.streams[stream]
        s["cycle"].extend(int(c) for c in cycles)
        s["tlast"].extend(bool(t) for t in tlast)
        s["i"].append(np.asarray(data_i, dtype=np.int64).reshape(-1, LANES))
        s["q"].append(np.asarray(data_q, dtype=np.int64).reshape(-1, LANES))

    def finish(self):
        """Sort pulses and beats and freeze the beat arrays."""
        self.pulses.sort()
        for s in self.streams:
            cycle = np.array(s["cycle"], dtype=np.int64)
            order = np.argsort(cycle, kind="stable")
            s["cycle"] = cycle[order]
            s["tlast"] = np.array(s["tlast"], dtype=bool)[order]
            s["i"] = (np.concatenate(s["i"]) if s["i"] else np.zeros((0, LANES), np.int64))[order]
            s["q"] = (np.concatenate(s["q"]) if s["q"] else np.zeros((0, LANES), np.int64))[order]
            if len(cycle) > 1:
                assert np.all(np.diff(s["cycle"]) > 0), "two beats of a stream in one cycle"
        return self

    # ========================================================================
    # Files
    # ========================================================================

    def write_files(self, out):
        os.makedirs(os.path.join(out, "expected"), exist_ok=True)
        gen = f"# generated by dv/model/gen_case.py --case {self.name} --seed {self.seed}\n"
        with open(os.path.join(out, "params.txt"), "w") as f:
            f.write(gen)
            f.write(f"build {self.build['name']}\n")
            f.write(f"max_cycles {self.max_cycles}\n")
            f.write(f"seed {self.seed}\n")
            f.write(f"n_streams {self.build['streams']}\n")
            for key, value in self.bus.items():
                if value:
                    f.write(f"{key} 1\n")
        with open(os.path.join(out, "pulses.txt"), "w") as f:
            f.write(gen)
            merged = {}
            for cycle, frame, chirp, profile in self.pulses:
                old = merged.get(cycle, (0, 0, 0))
                merged[cycle] = (old[0] | frame, old[1] | chirp, profile if chirp else old[2])
            for cycle in sorted(merged):
                frame, chirp, profile = merged[cycle]
                f.write(f"{cycle} {frame} {chirp} {profile}\n")
        for x, s in enumerate(self.streams):
            with open(os.path.join(out, f"stream{x}.txt"), "w") as f:
                f.write(gen)
                lines = []
                for k in range(len(s["cycle"])):
                    word = pack_beat(s["i"][k], s["q"][k])
                    cycle = s["cycle"][k] - self.slip(x, s["cycle"][k])
                    lines.append(f"{cycle} {int(s['tlast'][k])} {word:040x}\n")
                f.writelines(lines)
        with open(os.path.join(out, "apb.txt"), "w") as f:
            f.write(gen)
            for cmd in self.apb:
                f.write(apb_line(cmd) + "\n")
        if self.resets:
            with open(os.path.join(out, "resets.txt"), "w") as f:
                f.write(gen)
                for cycle, length in self.resets:
                    trigger = " bvalid" if cycle in self.reset_slack else ""
                    if cycle in self.reset_strobes:
                        trigger = " done {} {}".format(*self.reset_strobes[cycle])
                    f.write(f"{cycle} {length}{trigger}\n")
        with open(os.path.join(out, "mem.txt"), "w") as f:
            f.write(gen)
            f.write("STALL {} {} {}\n".format(*self.mem["stall"]))
            if self.mem["data_first"]:
                f.write("DATA_FIRST 1\n")
            for start, length in self.mem["holds"]:
                f.write(f"HOLD {start} {length}\n")
            for lo, hi, resp in self.mem["errs"]:
                f.write(f"ERR {lo:x} {hi:x} {resp:x}\n")


    def slip(self, stream, cycle):
        """Cycles the testbench adds to a beat of stream taken in cycle.

        A held beat and every later beat of its stream move by one cycle per
        hold, so the file gives them one cycle earlier than they are taken.
        """
        return sum(1 for x, held in self.input_waits if x == stream and held < cycle)


def apb_line(cmd):
    op = cmd["op"]
    tail = " @first" if cmd.get("first") else ""
    if op in ("W", "WE"):
        return f"{op} {cmd['addr']:x} {cmd['data']:x}{tail}"
    if op == "WEP":
        return f"WEP {cmd['addr']:x} {cmd['data']:x} {cmd['strobe']:x}"
    if op == "R":
        return f"R {cmd['addr']:x} {cmd['expected']:x} {cmd['mask']:x}{tail}"
    if op in ("RE", "D"):
        return f"{op} {cmd['addr']:x}"
    if op == "WAITC":
        return f"WAITC {cmd['cycle']}"
    if op == "POLL":
        return f"POLL {cmd['addr']:x} {cmd['mask']:x} {cmd['value']:x} {cmd['max_cycles']}"
    if op == "IRQ":
        return f"IRQ {cmd['level']} {cmd['max_cycles']}"
    if op == "END":
        return "END"
    raise ValueError(op)


def save_json(path, obj):
    with open(path, "w") as f:
        json.dump(obj, f, indent=1, default=_json_default)


def _json_default(value):
    if isinstance(value, (np.integer,)):
        return int(value)
    if isinstance(value, (np.bool_,)):
        return bool(value)
    if isinstance(value, np.ndarray):
        return value.tolist()
    raise TypeError(type(value))
