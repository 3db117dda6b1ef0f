# ----------------------------------------------------------------------------
# frame_top.py : frame processor registers, queues and program replay
# ----------------------------------------------------------------------------

from collections import deque

import numpy as np

from . import frame as F

# ============================================================================
# Register map
# ============================================================================

REGS = {
    # name: (offset, access, reset, mask)
    "ID": (0x000, "RO", 0x48524650, 0xFFFFFFFF),
    "BUILD": (0x004, "RO", 0, 0xFFFFFFFF),
    "CTRL": (0x008, "WO", 0, 0x1),
    "STATUS": (0x00C, "RO", 0, 0xFFFFFFFF),
    "LAST_FRAME": (0x010, "RO", 0, 0xFFFFFFFF),
    "IRQ_STATUS": (0x014, "W1C", 0, 0x3F),
    "IRQ_ENABLE": (0x018, "RW", 0, 0x3F),
    "JOB_CUBE_BASE": (0x040, "RW", 0, 0xFFFFFFFF),
    "JOB_CHIRP_STRIDE": (0x044, "RW", 0, 0xFFFFFFFF),
    "JOB_CHAN_STRIDE": (0x048, "RW", 0, 0xFFFFFFFF),
    "JOB_FRAME": (0x04C, "RW", 0, 0xFFFFFFFF),
    "JOB_EXPECT": (0x050, "RW", 0, 0x7FFFFFF3),
    "JOB_SIZE": (0x054, "RW", 0, 0x000F07FF),
    "JOB_BINS": (0x058, "RW", 0, 0x0FFF07FF),
    "JOB_MODE": (0x05C, "RW", 0, 0x000077F3),
    "JOB_ROW_BASE": (0x060, "RW", 0, 0xFFFFFFFF),
    "JOB_ROW_STRIDE": (0x064, "RW", 0, 0xFFFFFFFF),
    "JOB_POWER_BASE": (0x068, "RW", 0, 0xFFFFFFFF),
    "JOB_POWER_STRIDE": (0x06C, "RW", 0, 0xFFFFFFFF),
    "JOB_PUSH": (0x070, "WO", 0, 0xFFFF),
    "JOB_SLOTS0": (0x074, "RW", 0x76543210, 0xFFFFFFFF),
    "JOB_SLOTS1": (0x078, "RW", 0x0000BA98, 0x0000FFFF),
    "CPL_JOB": (0x080, "RO", 0, 0xFFFFFFFF),
    "CPL_FRAME": (0x084, "RO", 0, 0xFFFFFFFF),
    "CPL_ROWS": (0x088, "RO", 0, 0xFFFFFFFF),
    "CPL_ERRORS": (0x08C, "RO", 0, 0xFFFFFFFF),
    "CPL_POP": (0x090, "WO", 0, 0),
    "ERR_HEAD": (0x0A0, "RO", 0, 0xFFFFFFFF),
    "ERR_DETAIL": (0x0A4, "RO", 0, 0xFFFFFFFF),
    "ERR_POP": (0x0A8, "WO", 0, 0),
    "ERR_STATUS": (0x0AC, "RO", 0, 0xFFFFFFFF),
    "CNT_JOBS": (0x0C0, "RO", 0, 0xFFFFFFFF),
    "CNT_JOB_REFUSED": (0x0C4, "RO", 0, 0xFFFFFFFF),
    "CNT_REJECTED": (0x0C8, "RO", 0, 0xFFFFFFFF),
    "CNT_FLUSHED": (0x0CC, "RO", 0, 0xFFFFFFFF),
    "CNT_MISSING": (0x0D0, "RO", 0, 0xFFFFFFFF),
    "CNT_RRESP": (0x0D4, "RO", 0, 0xFFFFFFFF),
    "CNT_BRESP": (0x0D8, "RO", 0, 0xFFFFFFFF),
    "CNT_CPL_LOST": (0x0DC, "RO", 0, 0xFFFFFFFF),
    "CNT_LOG_LOST": (0x0E0, "RO", 0, 0xFFFFFFFF),
    "WIN_ADDR": (0x100, "RW", 0, 0x000011FF),
    "WIN_DATA": (0x104, "WO", 0, 0x3FFFF),
}
OFFSETS = {name: spec[0] for name, spec in REGS.items()}
BY_OFFSET = {spec[0]: name for name, spec in REGS.items()}

COUNTERS = ["CNT_JOBS", "CNT_JOB_REFUSED", "CNT_REJECTED", "CNT_FLUSHED", "CNT_MISSING",
            "CNT_RRESP", "CNT_BRESP", "CNT_CPL_LOST", "CNT_LOG_LOST"]
STAGING = [name for name in REGS if name.startswith("JOB_") and name != "JOB_PUSH"]

# Interrupt bits
JOB_DONE = 0
ERROR = 1
LOG_OVF = 2
RRESP = 3
BRESP = 4
REJECT = 5

# Error log codes
ERR_REJECT = 1
ERR_MISSING = 2
ERR_RRESP = 3
ERR_BRESP = 4
ERR_CPL_OVF = 5

# A strobe in cycle t is taken at the end of cycle t + 3 if the synchronized
# range_active is high then, and a fall of range_active in cycle t makes the
# synchronized copy low from cycle t + 2, so a fall fewer than this many
# cycles after a strobe loses it
TAKE_FALL_CYCLES = 2

JOB_QUEUE_DEPTH = 4
CPL_QUEUE_DEPTH = 4
LOG_DEPTH = 16


def build_word(build):
    spec = F.FRAME_BUILDS[build]
    return spec["channels"] | (spec["lanes"] << 12) | (F.LOG2_NDMAX << 16)


# ============================================================================
# Block model
# ============================================================================

class FrameTop:
    """Registers, queues and jobs of hrs_frame_top at the resolution of host events.

    Jobs start as soon as the start rule allows. A started job completes at the
    next sync point (a poll, an irq wait or a settle), which is where the host
    program waits for it.
    """

    def __init__(self, build, mem):
        self.build = build
        self.mem = mem
        self.windows = [np.zeros(512, dtype=np.int64), np.zeros(512, dtype=np.int64)]
        self.window_written = [np.zeros(512, dtype=bool), np.zeros(512, dtype=bool)]
        self.read_errors = []
        self.write_errors = []
        self.bresp_oracle = deque()      # error write bursts of the run, in B order
        self.results = []                # JobResult of every completed job
        self.aborted = []                # JobResult of jobs cut by a reset
        self.segments = []               # reads of each job: (full or prefix, mark, list)
        self.output = {}                 # expected final image, address -> bytes
        self.job_seq = 0
        self.range_active = 1
        self.reset()

    # ========================================================================
    # Reset
    # ========================================================================

    def reset(self):
        self.regs = {name: spec[2] for name, spec in REGS.items()}
        self.regs["BUILD"] = build_word(self.build)
        self.counters = {name: 0 for name in COUNTERS}
        self.job_queue = deque()
        self.cpl_queue = deque()
        self.log = deque()
        self.log_lost_flag = 0
        self.irq_status = 0
        self.last_frame = 0
        self.last_valid = 0
        self.last_take = None            # (jobs out of the queue, LAST_FRAME before) at a strobe
        self.in_flight = []              # started jobs awaiting completion
        self.banks_in_use = [0, 0]

    def abort_in_flight(self, mark=None):
        for job in self.in_flight:
            res = F.run_job(job, self.build, self.mem, self.windows, self.read_errors)
            self.aborted.append(res)
            self.segments.append(("prefix", mark, res.reads))
        self.reset()

    # ========================================================================
    # Records
    # ========================================================================

    def log_record(self, code, job_id, detail):
        if len(self.log) >= LOG_DEPTH:
            self.counters["CNT_LOG_LOST"] += 1
            self.log_lost_flag = 1
            self.irq_status |= 1 << LOG_OVF
            return
        self.log.append((code, job_id & 0xFFFF, detail & F.MASK32))
        self.irq_status |= 1 << ERROR

    def push_completion(self, job, status, cause=0, rows=0, missing=0, read_errors=0,
                        write_errors=0):
        record = dict(id=job.id, status=status, cause=cause, frame=job.frame, rows=rows,
                      missing=missing, read_errors=min(read_errors, F.COUNT_MAX),
                      write_errors=min(write_errors, F.COUNT_MAX))
        if len(self.cpl_queue) >= CPL_QUEUE_DEPTH:
            self.counters["CNT_CPL_LOST"] += 1
            self.log_record(ERR_CPL_OVF, job.id, job.frame)
        else:
            self.cpl_queue.append(record)
        if status == F.DONE and job.irq:
            self.irq_status |= 1 << JOB_DONE

    def count(self, name, amount=1):
        self.counters[name] = (self.counters[name] + amount) & F.MASK32

    # ========================================================================
    # Jobs
    # ========================================================================

    def advance(self):
        """Checks and starts jobs at the head while the start rule allows."""
        while self.job_queue:
            job = self.job_queue[0]
            causes = F.reject_causes(job, self.build)
            if causes:
                self.job_queue.popleft()
                self.log_record(ERR_REJECT, job.id, causes)
                self.count("CNT_REJECTED")
                self.irq_status |= 1 << REJECT
                self.push_completion(job, F.REJECTED, cause=causes)
                continue
            if job.wait and not (self.last_valid
                                 and F.serial_at_or_past(self.last_frame, job.frame)):
                return
            if self.in_flight:
                return
            taps = F.job_shape(job, self.build).slot_chirps
            if not self.window_written[job.win_bank][:taps].all():
                raise ValueError(f"job {job.id:04x} uses window entries of bank {job.win_bank} "
                                 "that were never written")
            self.job_queue.popleft()
            self.in_flight.append(job)
            self.banks_in_use[job.win_bank] += 1

    def complete_one(self):
        job = self.in_flight.pop(0)
        res = F.run_job(job, self.build, self.mem, self.windows, self.read_errors)

        # header pass records, then the missing record, then tile records
        header_count = sum(1 for a, _ in res.header_reads if F.in_ranges(a, self.read_errors))
        for addr in res.rresp_records[:header_count]:
            self.log_record(ERR_RRESP, job.id, addr)
        if res.missing:
            self.log_record(ERR_MISSING, job.id, res.missing)
            self.count("CNT_MISSING", res.missing)
        for addr in res.rresp_records[header_count:]:
            self.log_record(ERR_RRESP, job.id, addr)
        if res.read_errors:
            self.count("CNT_RRESP", res.read_errors)
            self.irq_status |= 1 << RRESP

        # write responses
        write_errors = self.take_write_errors(res)
        for addr in write_errors:
            self.log_record(ERR_BRESP, job.id, addr)
        if write_errors:
            self.count("CNT_BRESP", len(write_errors))
            self.irq_status |= 1 << BRESP
        res.write_errors = write_errors

        self.output.update(res.write_beats())
        self.results.append(res)
        self.segments.append(("full", None, res.reads))
        self.banks_in_use[job.win_bank] -= 1
        self.count("CNT_JOBS")
        self.push_completion(job, F.DONE, rows=job.rows, missing=res.missing,
                             read_errors=res.read_errors, write_errors=len(write_errors))

    def take_write_errors(self, res):
        """Error bursts of this job: from the run when known, else none expected."""
        beats = res.write_beats()
        out = []
        while self.bresp_oracle and self.bresp_oracle[0] in beats:
            out.append(self.bresp_oracle.popleft())
        return out

    def settle(self):
        self.advance()
        while self.in_flight:
            self.complete_one()
            self.advance()

    # ========================================================================
    # Host events
    # ========================================================================

    def range_done(self, number):
        if self.range_active:
            started = self.job_seq - len(self.job_queue)
            self.last_take = (started, self.last_frame)
            self.last_frame = number & F.MASK32
            self.last_valid = 1
        else:
            self.last_take = None
        self.advance()

    def set_range_active(self, level):
        self.range_active = level
        if not level:
            self.last_valid = 0
        self.last_take = None
        self.advance()

    def range_fall_after(self, cycles):
        """range_active falls cycles after the last strobe, which is lost if that is too soon."""
        if cycles >= TAKE_FALL_CYCLES or self.last_take is None:
            return
        started, previous = self.last_take
        if self.job_seq - len(self.job_queue) != started:
            raise ValueError("a strobe lost to a range reset has started or rejected a job "
                             "in the model")
        self.last_frame = previous

    def irq(self):
        return int(bool(self.irq_status & self.regs["IRQ_ENABLE"]))

    def status(self):
        banks = sum(1 << b for b in range(2) if self.banks_in_use[b])
        return (int(bool(self.in_flight)) | (self.last_valid << 2) | (self.range_active << 3)
                | (min(len(self.job_queue), 7) << 4) | (len(self.cpl_queue) << 8)
                | (banks << 12))

    def read(self, addr):
        name = BY_OFFSET.get(addr)
        if name is None:
            return 0, 1
        access = REGS[name][1]
        if access == "WO":
            return 0, 0
        if name == "STATUS":
            return self.status(), 0
        if name == "LAST_FRAME":
            return self.last_frame, 0
        if name == "IRQ_STATUS":
            return self.irq_status, 0
        if name in self.counters:
            return self.counters[name], 0
        if name.startswith("CPL_"):
            if not self.cpl_queue:
                return 0, 0
            rec = self.cpl_queue[0]
            value = {
                "CPL_JOB": rec["id"] | (rec["status"] << 16) | (rec["cause"] << 24),
                "CPL_FRAME": rec["frame"],
                "CPL_ROWS": (rec["rows"] & 0xFFF) | ((rec["missing"] & 0xFFFF) << 16),
                "CPL_ERRORS": (rec["read_errors"] & 0xFFFF) | ((rec["write_errors"] & 0xFFFF) << 16),
            }[name]
            return value, 0
        if name in ("ERR_HEAD", "ERR_DETAIL"):
            if not self.log:
                return 0, 0
            code, job_id, detail = self.log[0]
            return (code | (job_id << 16)) if name == "ERR_HEAD" else detail, 0
        if name == "ERR_STATUS":
            return len(self.log) | (self.log_lost_flag << 8), 0
        return self.regs[name] & REGS[name][3], 0

    def write(self, addr, data):
        name = BY_OFFSET.get(addr)
        data &= F.MASK32
        if name is None:
            return 1
        access = REGS[name][1]
        if access == "RO":
            return 1
        if access == "RW":
            self.regs[name] = data & REGS[name][3]
            return 0
        if name == "IRQ_STATUS":
            self.irq_status &= ~data
            if data & (1 << LOG_OVF):
                self.log_lost_flag = 0
            return 0
        if name == "CTRL":
            if data & 1:
                self.flush()
            return 0
        if name == "JOB_PUSH":
            if len(self.job_queue) >= JOB_QUEUE_DEPTH:
                self.count("CNT_JOB_REFUSED")
                return 1
            self.job_seq += 1
            self.job_queue.append(F.Job.from_regs(self.regs, data & 0xFFFF, self.job_seq))
            self.advance()
            return 0
        if name == "CPL_POP":
            if not self.cpl_queue:
                return 1
            self.cpl_queue.popleft()
            return 0
        if name == "ERR_POP":
            if not self.log:
                return 1
            self.log.popleft()
            return 0
        if name == "WIN_DATA":
            where = self.regs["WIN_ADDR"]
            bank, index = (where >> 12) & 1, where & 0x1FF
            if self.banks_in_use[bank]:
                return 1
            self.windows[bank][index] = data & 0x3FFFF
            self.window_written[bank][index] = True
            self.regs["WIN_ADDR"] = (where & 0x1000) | ((index + 1) & 0x1FF)
            return 0
        raise AssertionError(name)

    def flush(self):
        while self.job_queue:
            job = self.job_queue.popleft()
            self.count("CNT_FLUSHED")
            self.push_completion(job, F.FLUSHED)


# ============================================================================
# Program replay
# ============================================================================

def parse_number(text):
    return int(text, 0) if text.lower().startswith("0x") else int(text, 10)


def parse_program(path):
    """Commands and the model directives ('#@ ...') of a program file, in order."""
    out = []
    with open(path) as f:
        for number, line in enumerate(f, 1):
            stripped = line.strip()
            if stripped.startswith("#@"):
                out.append((number, ["@" + w if i == 0 else w
                                     for i, w in enumerate(stripped[2:].split())]))
                continue
            text = stripped.split("#", 1)[0].strip()
            if text:
                out.append((number, text.split()))
    return out


class Replay:
    """Plays a program through FrameTop and gives the expected APB log."""

    def __init__(self, build, mem, bresp_errors=()):
        self.top = FrameTop(build, mem)
        self.top.bresp_oracle = deque(bresp_errors)
        self.expect = []           # dicts, one per logged line
        self.marks = []
        self.armed = None
        self.resets = []           # (program line, event) of every reset_at taken

    def run(self, program):
        for number, words in program:
            self.step(number, words)
        return self

    def step(self, number, words):
        top = self.top
        op = words[0]
        named = op in ("mark", "reset_at", "@reset_done", "mem_stalls", "range_wait")
        arg = words[1:] if named else [parse_number(w) for w in words[1:]]
        if op == "write":
            addr, data = arg
            slverr = top.write(addr, data)
            self.expect.append(dict(line=number, kind="write", addr=addr, data=data,
                                    slverr=slverr))
        elif op == "read":
            value, slverr = top.read(arg[0])
            self.expect.append(dict(line=number, kind="read", addr=arg[0], data=value,
                                    slverr=slverr, mask=F.MASK32))
        elif op == "poll":
            addr, mask, value, _ = arg
            top.settle()
            data, slverr = top.read(addr)
            if (data & mask) != value:
                raise ValueError(f"program line {number}: the model never meets this poll "
                                 f"(reads {data:08x})")
            self.expect.append(dict(line=number, kind="read", addr=addr, data=data,
                                    slverr=slverr, mask=mask))
        elif op == "wait_irq":
            top.settle()
            if not top.irq():
                raise ValueError(f"program line {number}: the model never raises irq")
        elif op == "expect_irq":
            self.expect.append(dict(line=number, kind="irq", data=top.irq()))
        elif op == "range_done":
            top.range_done(arg[0])
        elif op == "range_active":
            top.set_range_active(arg[0])
        elif op == "@range_fall_after":
            top.range_fall_after(arg[0])
        elif op == "range_wait":
            if words[1] == "fall":
                top.set_range_active(0)
            elif words[1] == "active":
                top.set_range_active(1)
            elif words[1] != "release":
                raise ValueError(f"program line {number}: unknown range event '{words[1]}'")
        elif op == "reset":
            top.abort_in_flight()
        elif op == "reset_at":
            self.armed = (number, words[1])
        elif op == "@reset_done":
            if self.armed is None:
                raise ValueError(f"program line {number}: no reset armed")
            self.resets.append((words[1], words[2]))
            top.abort_in_flight(words[2])
            self.armed = None
        elif op == "@settle":
            top.settle()
        elif op == "read_error":
            top.read_errors.append((arg[0], arg[1]))
        elif op == "write_error":
            top.write_errors.append((arg[0], arg[1]))
        elif op == "mark":
            self.marks.append(words[1])
        elif op in ("idle", "mem_stalls", "read_latency", "end"):
            pass
        else:
            raise ValueError(f"program line {number}: unknown command '{op}'")
