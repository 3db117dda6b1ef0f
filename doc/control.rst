.. ----------------------------------------------------------------------------
.. control.rst : registers and output DMA of Harar-RSP
.. ----------------------------------------------------------------------------

==============================
Harar-RSP Control and Output
==============================

:Release: 1.2

1 Registers
===========

1.1 Structure
-------------

``hrs_regs`` is an APB4 subordinate holding the register map of the
interface specification (Harar-RSP Interface Datasheet, registers). It is
built from three files, listed below.

================  ===========================================================
module            contents
================  ===========================================================
hrs_regs          APB access phase, decode, refusals, read mux, control,
                  interrupts, counters, window and basis table ports
hrs_regs_cfg      timing, profile, seed and conditioner shadows and their
                  active copies
hrs_regs_log      descriptor queue, completion queue, error log and the
                  arbitration of error records
================  ===========================================================

A register access completes in its access phase with ``apb_pready`` high,
except a read of WIN_DATA or BASIS_DATA that is carried out, which issues the
table read in the first access cycle and completes one cycle later with the
table data. ``apb_pready`` is
driven from a flop that is cleared by reset and set on the first clock after
reset, so an access started during reset or in the first cycle after it
waits and then completes normally. ``apb_prdata`` is zero outside a
selected read (``apb_psel`` high, ``apb_pwrite`` low) and on every refused
access. Within a selected read it already carries the register value in the
setup phase, and the WIN_DATA and BASIS_DATA entries of the read
multiplexer pass the table data only in the wait cycle of a carried-out
read. The read data is gated with ``apb_psel``, ``apb_pwrite`` and the map
decode only, so ``apb_penable`` and ``apb_pready`` stay off this
port-to-port path, and the read multiplexer stays a two-clock path from the
held APB inputs. A gate on ``apb_penable`` missed the clock by 102 ps
(``make synth``). A read refused because its table bank is busy already
reads zero from the multiplexer, so the gate leaves that refusal out, and
the bank claims of chirp timing reach the read data only through STATUS.
With them in the gate, the unit layout of ``hrs_regs`` missed setup by
86.3 ps from ``timing_regs_basis_claim`` to ``apb_prdata`` (Harar-RSP
Synthesis and Timing Sheet, section 6.3). An APB manager samples the data
only with ``apb_pready``.

The write data is registered in the setup phase (``apb_psel`` high and
``apb_penable`` low), and the access phase takes every write, the refusal of
a DESC_PUSH with COUNT zero included, from that copy. APB4 holds
``apb_pwdata`` from the setup phase to the end of the transfer, so the copy
equals the input, and the bound checker asserts it for every write. The
window and basis table ports take their write data from the input directly.

1.2 Refusals
------------

An access that is refused completes with ``apb_pslverr`` high and changes
nothing. The refusals are listed below.

=========================  ==================================================
access                     refused when
=========================  ==================================================
any write                  ``apb_pstrb`` is not all ones
any access                 the address is unmapped or not word aligned
write of an RO register    always
DESC_PUSH                  four descriptors are queued and no frame start
                           takes one in that cycle, or COUNT is zero
CPL_POP, ERR_POP           the queue is empty
PROF_SIZE                  LOG2N outside 8 to LOG2_NMAX, S outside 1 to
                           2^LOG2N, or ORDER zero
WIN_DATA, read or write    the bank selected by WIN_ADDR is in use
BASIS_DATA, read or write  the bank selected by BASIS_ADDR is in use in the
                           chirp buffer or the estimator, or MATRIX is set
                           and the index is 72 or above
BASIS_LOADED               the write changes the LOADED bit of a bank in use
=========================  ==================================================

A CPL_POP or ERR_POP is decoded apart from the other refusals, from the
access, the strobes, its address and the queue's empty flag, because its
select drives every word of its queue. At these two addresses no other row
of the table can refuse an access in a transfer with a setup phase, so the
pop is taken exactly when the write completes without an error. In the
whole-top synthesis the full refusal on the error log's pop select missed
the ideal clock by 44.2 ps from ``apb_paddr`` (``make synth``, Harar-RSP
Synthesis and Timing Sheet, section 4).

The write of DESC_PUSH and the write enable of the window table port
(``regs_win_en`` on a WIN_DATA write) take the same kind of decode, because
the push enable drives every word of the descriptor queue and the window
enable the write and read tracking of every table macro. The push is
decoded from the access, the strobes, its address, the queue's full flag
with the frame start's take and COUNT, and the window write from the
access, the strobes, its address and the busy flag of the selected bank.
At these addresses no other row of the table can refuse a write in a
transfer with a setup phase, so both equal the full decode there. In the
small build the full refusal on these enables missed the ideal clock by up
to 372 ps from ``apb_paddr`` (``make synth-small``, Harar-RSP Synthesis and
Timing Sheet, section 9).

A refused WIN_DATA or BASIS_DATA access leaves the index unchanged. The refusal of a
WIN_DATA read goes beyond the interface specification, which refuses only
writes. The window table is a one-port RAM that the window unit reads while
a bank is in use, so a host read would take the port from the data path.

In the small build the conditioner registers of channels 4 to 15 are
unmapped, and their active sets hold the reset values.

1.3 Table ports
---------------

The window and basis ports are listed below. Each carries one access per
cycle, and read data is taken one cycle after the access.

========================  =====  =========  ===================================
port                      dir    width      description
========================  =====  =========  ===================================
regs_win_en               out    1          window table access
regs_win_we               out    1          write (1) or read (0)
regs_win_bank             out    1          window bank
regs_win_addr             out    LOG2_NMAX  index
regs_win_wdata            out    18         write value
win_regs_rdata            in     18         read value, one cycle after
regs_basis_en             out    1          basis or matrix table access
regs_basis_we             out    1          write (1) or read (0)
regs_basis_matrix         out    1          matrix (1) or basis (0) table
regs_basis_bank           out    1          table bank
regs_basis_addr           out    L+3        word index, L = LOG2_NMAX
regs_basis_wdata          out    18         write value
est_regs_basis_rdata      in     18         read value, one cycle after
est_regs_basis_busy       in     2          basis banks in use in the
                                            estimator
timing_regs_window_claim  in     2          window banks claimed by chirp
                                            timing
timing_regs_basis_claim   in     2          basis banks claimed by chirp
                                            timing
regs_est_profile_reset    out    4          CTRL.RESET_FIT, one cycle
regs_est_basis_loaded     out    2          LOADED bit of each basis bank
========================  =====  =========  ===================================

A window bank is in use while ``cbuf_regs_window_busy`` or
``timing_regs_window_claim`` shows it, and a basis bank while
``cbuf_regs_basis_busy``, ``est_regs_basis_busy`` or
``timing_regs_basis_claim`` shows it. STATUS bits 7:6 and 5:4 show these
ORs, and the refusals use them in the cycle of the access phase. Chirp
timing claims the banks of a chirp in the two cycles after its pulse, before
the chirp buffer and the estimator hold them (Harar-RSP Front End, section 4).
The basis index is L + 3 bits wide and wraps to zero. A matrix access stops
at index 72, because the refusal keeps the index there until BASIS_ADDR is
written. ``regs_est_profile_reset`` pulses one cycle after the CTRL write
with the written RESET_FIT bits.

``regs_est_basis_loaded`` is the BASIS_LOADED register itself. It changes
in the cycle after a BASIS_LOADED write or a BASIS_DATA write, which clears
the bit of the bank selected by BASIS_ADDR. The refusal compares the
written bits with the current ones and with the banks in use, so a write
that keeps every bank in use as it is goes through. The estimator samples
the bit of a chirp's bank when chirp timing opens the chirp, two cycles
after the chirp pulse, and by then chirp timing already claims the bank.

1.4 Shadows
-----------

Every SH register has a shadow, which is read and written over APB, and an
active copy, which the data path uses. All active copies load at
``timing_frame_start``. A write that completes in the cycle of the pulse
lands in the shadow after the copy, so it reaches the active copy at the
following pulse. The conditioner has two active sets selected by frame
parity. At the pulse the shadow loads into the set that ``regs_cond_parity``
does not select, and the parity then flips, so beats of the running frame
keep their set until the pulse.

1.5 Queues and error log
------------------------

The queues are ``hrs_fifo`` instances held in flops. Their sizes are given
below. An ``hrs_fifo`` takes a push into a full queue in the cycle of a pop,
because the pop frees the slot that the push writes, so each overflow below
applies only when the queue is full and not popped in that cycle.

===================  =====  ==============  =================================
queue                depth  entry           overflow
===================  =====  ==============  =================================
descriptors          4      hrs_desc_t      push refused
completions          4      completion      record lost, CNT_CPL_LOST,
                                            CPL_OVF logged
error log            16     hrs_err_rec_t   record lost, CNT_LOG_LOST,
                                            ERR_STATUS bit 8, LOG_OVF
===================  =====  ==============  =================================

The register file refuses a DESC_PUSH to a full queue only when
``timing_desc_take`` does not pop the queue in the same cycle.

A descriptor is popped at ``timing_desc_take``, which chirp timing raises at
``timing_frame_start`` when the queue is not empty and the output DMA's
frame table has room (section 2.5). The head descriptor is on
``regs_desc_head`` in the same cycle, so the output DMA latches it at the
pulse.

One record enters the error log per cycle. A lost completion is logged one
cycle after it arrives and takes priority over the units, because the
record must not wait in a register that the next completion could
overwrite. The units follow in the order chirp timing, output DMA,
estimator. A unit whose ready is low keeps its record. A record that finds
the log full is accepted and lost. ERROR is set for every record written and
LOG_OVF for every record lost. Chirp timing reports the records lost in its
own queue on ``timing_regs_err_lost``, a count per cycle, and any nonzero
count sets ERR_STATUS bit 8 and LOG_OVF in the same way. CNT_LOG_LOST adds
both, so it counts every record lost.

1.6 Interrupts and counters
---------------------------

IRQ_STATUS bits are set by their events and cleared by writing one. An
event in the cycle of a clearing write leaves its bit set. ``irq`` is the
OR of IRQ_STATUS and IRQ_ENABLE. FRAME_DONE is set by every completion whose
descriptor asked for it, whether or not the completion queue had room.

Each counter adds the matching fields of ``timing_regs_count`` and
``dma_regs_count`` in one cycle and wraps at 2^32. CNT_FIT_REJECT,
CNT_FIT_ACCEPT and CNT_STALE also add the estimator's one-cycle pulses
``est_regs_fit_reject``, ``est_regs_fit_accept`` and ``est_regs_irq_stale``.
CNT_STALL counts cycles with ``be_en`` low while ``cbuf_regs_be_busy`` is
high. CNT_FRAME_FULL counts the pulses of ``timing_regs_frame_full``. A
write of CNT_CLEAR clears every counter, CNT_FIT_ACCEPT and CNT_STALE
included, and the events of that cycle are not counted. STATUS
bits 14:12 show ``cbuf_regs_entries_used``.

2 Output DMA
============

2.1 Structure
-------------

``hrs_dma`` writes the kept bins of every chirp and then its header to
memory as a 256-bit AXI4 manager. It is built from the modules listed below.

================  ===========================================================
module            contents
================  ===========================================================
hrs_dma           input pipeline, block address arithmetic, peak bits
                  of each slot, error queue, counters and the back-end
                  enable
hrs_dma_lane      beat packing, burst cutting, staging and burst queue of
                  one lane (one instance per lane)
hrs_dma_burst     header queue, burst arbitration, AW, W and B channels,
                  slot release
hrs_dma_header    header beats from a slot
hrs_dma_frames    frames in flight, response counts and completion records
================  ===========================================================

2.2 Input pipeline and addresses
--------------------------------

A bin is taken when ``be_en`` and ``bs_dma_valid`` are both high. It then
passes five register stages (s1 to s5) that run on every clock, so the DMA
never stalls its own pipeline. The address of a block is computed beside
the data, once per block, from the sample that carries ``sb.first``. The
stages are listed below.

=====  =======================================================================
stage  work
=====  =======================================================================
s1     slot record read (frame and chirp number), group captured
s2     frame table lookup by frame number
s3     descriptor of the frame read from the table and registered
s4     chirp x CHIRP_STRIDE as two 8 x 32 products, channel x CHANNEL_STRIDE,
       BASE + 64
s5     chirp address A and channel addresses summed, bins reach the lanes
=====  =======================================================================

In s5 every bin also adds to the chirp's PEAK_BITS (header word 13). For
each component the bits that differ from its sign bit are found from the
s4 data and registered with the bin, and the words of a chirp are ORed
together. In the cycle of the chirp's last bin, which pushes its header,
the bit length of that word is stored in a six-bit register of the chirp's
slot, and the collection starts again at zero. The header's second beat
reads that register. It leaves at the earliest two cycles after the push,
and a slot is given to another chirp only after its header data has left,
so the value read is always the chirp's own and complete. The checker
asserts that no header is pushed for a slot whose previous header has not
left.

The beat position of a bin is its index less BIN_FIRST, modulo four, so bin
i of a run lands at byte 8(i mod 4) of its beat. A beat is staged when its
fourth bin arrives or when the run ends. A final beat of fewer than four
bins, which happens when the kept bins are truncated at N - 1, is padded
with zero bins and written with full strobes.

2.3 Bursts
----------

Each lane cuts its beats into bursts as they are staged. A burst closes on
its sixteenth beat, on the last beat below a 4 KB boundary, or on the last
beat of the run, and its address, length, frame and chirp enter the lane's
burst queue. A burst is therefore queued only when all its beats are
staged, and its W beats leave the staging buffer back to back.

The arbiter gives the header queue priority once the header is eligible,
and serves the lanes in turn otherwise. A header is eligible when every lane
has issued all bursts it had closed up to the chirp's last beat. No lane
burst of a later chirp is issued ahead of a waiting header. A burst is
issued when the AW register is free, fewer than eight bursts are
outstanding and the W job queue has room. Issue loads the AW register and
pushes one entry into the W job queue and one into the response queue.

The W channel follows the job queue. A job is a lane burst, whose beats
come from that lane's staging buffer, or a header, whose two beats are
formed from ``cbuf_be_slots`` of its slot. A job's beats are offered once its
burst's address is offered, and may precede the AW handshake, because a
manager must not wait for ``m_axi_awready`` before ``m_axi_wvalid``. The second header beat takes the slot's burst
counts from mitigation's table (``mit_dma_bursts``) and the slot's peak
bits. ``dma_cbuf_release``
pulses one cycle after the last header beat is accepted.

The response queue holds the address, frame, chirp and kind of each
outstanding burst. With one ID, responses return in issue order. A header
response counts the chirp as written (``dma_regs_count.written``), whatever
the response code. A response other than OKAY is counted, raises
``dma_regs_irq_bresp`` and queues an error record (BRESP, detail = burst
address) in a four-entry queue towards the register file. ``m_axi_bready``
is low while that queue is full.

2.4 Staging and flow control
----------------------------

The storage of each lane is listed below.

==============  =====  =====================================================
queue           depth  storage
==============  =====  =====================================================
staging         64     64 x 256-bit hrs_fifo in hrs_ram_1r1w (register file
                       macros)
burst queue     16     flops
header queue    4      flops, one entry per back-end slot
W jobs          8      flops
responses       8      flops
errors          4      flops
frame table     8      flops
==============  =====  =====================================================

``dma_be_en`` is registered. It is low in the cycle after any lane holds 56
or more staged beats or 8 or more queued bursts. Up to eight bins per lane
can still arrive after the enable falls: five in the pipeline and up to
three more before the enable reaches the units. Eight bins make at most
four beats and four bursts, so the margin of eight beats and eight bursts
always holds them. The open burst of a lane is at most 15 beats, so the
staging buffer always drains below the mark and the enable cannot lock.

2.5 Frames
----------

At ``timing_desc_take`` the frame number and the head descriptor are written
into the next of eight frame table entries. An entry is in use from that
cycle until its completion record is pushed, and ``dma_timing_frames_full`` is
high while all eight are in use. It is a flop, set when a take fills the
last entry without a completion in that cycle and cleared by a completion
without a take, so a completion record pushed in the cycle of a frame start
has already cleared it.

Chirp timing makes a single decision for the descriptor queue, the frame
table and its own frame state, as listed below. The DMA checker asserts that
``timing_desc_take`` never arrives while the table is full, and that the
flag matches the entry at the table's tail.

==================  ================  ==============================================
descriptor queue    frame table       frame start
==================  ================  ==============================================
not empty           room              ``timing_desc_take``, descriptor popped
not empty           full              no take, descriptor kept, chirps NO_DESC
                                      detail 1, ``timing_regs_frame_full``
empty               either            no take, chirps NO_DESC detail 0,
                                      ``timing_regs_irq_desc_empty``
==================  ================  ==============================================

A frame without a descriptor gets no entry, writes nothing and produces no
completion. ``timing_dma_frame_end`` marks its frame ended and records
``opened`` and ``dropped``. The oldest entry completes when it has ended and
``opened - dropped`` chirps have their header response, and it pushes the
record below, with ``dma_regs_cpl_irq`` taken from the descriptor.

=========  ==================================================================
field      value
=========  ==================================================================
frame      frame number
written    chirps whose header had a response
dropped    ``dropped`` of the frame end
missing    COUNT less ``opened``
errors     responses other than OKAY for bursts of the frame's chirps
=========  ==================================================================

2.6 Reset
---------

Every valid, queue pointer, counter and the frame table are reset. Writes in
flight are abandoned. The staging RAM and the packing registers hold data
only and are not reset.

3 Verification
==============

The unit tests are declared in the make fragment of the control unit tests
and run in the simulator and in Verilator from random initial state, with
the bound checkers ``hrs_regs_checker`` and ``hrs_dma_checker``. The tests
are listed below.

===============  ============================================================
test             content
===============  ============================================================
ctrl_regs        reset value and access type of every register, unmapped
                 and unaligned addresses, partial strobes, PROF_SIZE limits,
                 shadows at the frame pulse (also a write in the pulse
                 cycle), conditioner parity sets, descriptor queue full and
                 empty, completion overflow with CPL_OVF, error log order,
                 overflow and clear, records lost in chirp timing,
                 interrupts, counters with the estimator's pulses and
                 CNT_CLEAR beside events, STATUS entries and basis banks,
                 BASIS_LOADED set, cleared by basis and matrix writes, kept
                 by refused, partial and address writes, refused changes of
                 a bank in use or claimed bank, reset, and its copies in
                 STATUS and on ``regs_est_basis_loaded``,
                 RESET_FIT pulses, window index wrap, busy bank refusal,
                 basis and matrix writes and reads with wrap, matrix index
                 limit and refusal for a bank in use in the chirp buffer or
                 the estimator, table writes with a bank claimed by chirp
                 timing in the setup cycle, the access cycle or both, one
                 wait state on table reads, an access held over reset, and
                 ``apb_prdata`` zero in every cycle outside a selected
                 read, pushes into the full completion queue, error log
                 and descriptor queue in the cycle of a CPL_POP, an ERR_POP
                 and a frame start, a frame start on a full frame table
                 that keeps the head descriptor and refuses the push beside
                 it, CNT_FRAME_FULL, pops of empty queues beside a push, a
                 lost completion with its CNT_CPL_LOST, CPL_OVF record and
                 FRAME_DONE, CNT_LOG_LOST, and every counter carried across
                 its wrap from 2^32 - 2 (the testbench forces the counters
                 there)
ctrl_regs_small  the same on the small build
ctrl_dma_large   eight frames of one to four chirps with random N, bin span
                 and descriptors (one frame without a descriptor, one
                 wrapping at 2^32, one meeting an error address range),
                 bins scaled per chirp so that PEAK_BITS takes 0, 31 and
                 values between, random AWREADY, WREADY and B stalls,
                 every beat (header word 13 included) compared
                 with the layout computed by the testbench, then nine frames
                 started while the memory holds every write response (the
                 ninth finds ``dma_timing_frames_full`` and takes no
                 descriptor) and a tenth that takes the held descriptor in
                 the cycle of the first completion record and completes
ctrl_dma_small   the same on the small build
===============  ============================================================

The DMA testbench also checks that the header is issued after the chirp's
bins, that no write falls outside a chirp, that completion records and
error records match, and that ``dma_be_en`` fell at least once.
