.. ----------------------------------------------------------------------------
.. interface.rst : ports, registers and memory layout of Harar-RSP
.. ----------------------------------------------------------------------------

==============================
Harar-RSP Interface Datasheet
==============================

:Release: 1.2

1 Overview
==========

Harar-RSP takes receive samples from up to four transceivers, corrects every
chirp for the synthesizer's phase error and writes windowed range spectra to
memory. It runs on one clock, ``clk``, at 320 MHz, with one active-low
asynchronous reset, ``rst_n``. The arithmetic of the data path is given in
the numeric format document (Harar-RSP Numeric Format), which is part of this
specification.

1.1 Builds
----------

The block is built in two sizes, selected by the parameters of ``hrs_top``
listed below. N_CHANNELS must equal four times N_STREAMS.

==============  ===========  ===========  ====================================
parameter       large        small        meaning
==============  ===========  ===========  ====================================
N_CHANNELS      16           4            receive channels C
N_STREAMS       4            1            transceiver streams X
N_LANES         2            1            back-end samples per clock P
LOG2_NMAX       11           10           largest FFT size, log2
==============  ===========  ===========  ====================================

1.2 Ports
---------

The ports of ``hrs_top`` are listed below. Every input is sampled on the
rising edge of ``clk``. Array ports are indexed by stream.

=====================  =====  ==============  ================================
port                   dir    width           description
=====================  =====  ==============  ================================
clk                    in     1               clock
rst_n                  in     1               asynchronous reset, active low
s_axis_tvalid          in     X               stream beat valid
s_axis_tready          out    X               stream ready
s_axis_tdata           in     X x 160         five 32-bit lanes per beat
s_axis_tlast           in     X               last beat of a chirp
seq_frame_pulse        in     1               frame start, one cycle
seq_chirp_pulse        in     1               chirp start, one cycle
seq_profile            in     2               profile index, with the pulse
apb_psel               in     1               APB4 select
apb_penable            in     1               APB4 enable
apb_pwrite             in     1               APB4 write
apb_paddr              in     12              APB4 byte address
apb_pwdata             in     32              APB4 write data
apb_pstrb              in     4               APB4 write strobes
apb_pprot              in     3               APB4 protection, ignored
apb_prdata             out    32              APB4 read data
apb_pready             out    1               APB4 ready
apb_pslverr            out    1               APB4 error
m_axi_awid             out    4               always zero
m_axi_awaddr           out    32              burst address
m_axi_awlen            out    8               beats minus one, at most 15
m_axi_awsize           out    3               always 5 (32 bytes)
m_axi_awburst          out    2               always INCR
m_axi_awcache          out    4               always 0011
m_axi_awprot           out    3               always 000
m_axi_awvalid          out    1
m_axi_awready          in     1
m_axi_wdata            out    256
m_axi_wstrb            out    32              always all ones
m_axi_wlast            out    1
m_axi_wvalid           out    1
m_axi_wready           in     1
m_axi_bid              in     4               ignored
m_axi_bresp            in     2
m_axi_bvalid           in     1
m_axi_bready           out    1
irq                    out    1               interrupt, level high
frame_done_valid       out    1               frame completion, one cycle
frame_done_number      out    32              frame number, with the strobe
active                 out    1               high once out of reset
=====================  =====  ==============  ================================

The block is a write-only AXI4 manager and has no read channels.

2 Input Streams
===============

2.1 Beat format
---------------

Each stream carries one beat per sample instant. A beat holds five 32-bit
lanes, lane l in bits 32l+31 to 32l. A lane holds a complex sample with I in
its low 16 bits and Q in its high 16 bits, both signed. Lanes 0 to 3 of
stream x are receive channels 4x to 4x+3. Lane 4 of stream 0 is the
reference delay-line input. Lane 4 of the other streams is ignored.

``s_axis_tready`` rises on the first clock edge after the block leaves reset
(section 9) and stays high until the next reset, so a stream can deliver one
beat per clock for any length of burst. ``s_axis_tlast`` is
checked against the chirp length and is never used to end a chirp.

2.2 Sequencer pulses
--------------------

``seq_frame_pulse`` and ``seq_chirp_pulse`` are single-cycle pulses.
``seq_profile`` is sampled in the cycle of ``seq_chirp_pulse``. The events
are handled in the order below, and all of them may fall in one cycle.

1. The open chirp, if any, closes (section 3.2).
2. A frame pulse starts a new frame. The first frame pulse after reset
   starts frame 0 and each later one increments the number. Every shadow
   register is copied to its active copy, and the output DMA takes the next
   descriptor from its queue.
3. A chirp pulse opens a chirp in the current frame, with the active
   registers after step 2.

A chirp pulse before the first frame pulse after reset opens a chirp of frame
0, which has no descriptor. Frame and chirp pulses while CTRL.ENABLE is
clear are ignored. A pulse is judged by the value ENABLE holds after every
write whose access phase completes in or before the cycle of the pulse, so
a write of ENABLE in the cycle of a pulse decides that pulse. Clearing
ENABLE ends the frame in progress (section 5.4) but does not close an open
chirp, which closes on its guard or on CLOSE_TIMEOUT and keeps its stored
beats. A chirp that opens after its frame was ended by clearing
CTRL.ENABLE is dropped with code NO_DESC, because that frame's descriptor
has been closed.

3 Chirps
========

3.1 Opening
-----------

At open the block captures the chirp record from the active registers and
the profile named by ``seq_profile``: S (SAMPLES), N = 2^LOG2N, fit order,
basis and window banks, whether the basis bank is loaded (section 6.7), bin
span, reference phase step, deskew curvature and mitigation settings. The
chirp number counts chirp pulses within the frame from 0. Register writes
after the open never reach that chirp.

A chirp is dropped whole at open, and nothing of it is written to memory,
when its frame has no descriptor (code NO_DESC), when its chirp number is at
or above the descriptor's chirp count (OVER_COUNT), or when none of the four
chirp-buffer entries is free (DROPPED). Where several apply, the first in that order is the
one logged. A chirp whose frame has reached COUNT is not part of the frame
and is logged as OVER_COUNT. A dropped chirp is still timed and flagged, and
its reference lane still reaches the estimator. It is counted in
CNT_DROPPED and logged.

A chirp is also dropped whole, with code DROPPED and detail 1, when its
samples would overrun the chirp buffer while it is captured, because the
chirps before it still hold the room (section 4.1). It is then handled as
a chirp dropped at open, except that it is logged at its close.

3.2 Closing
-----------

Each stream's beats while a chirp is open are numbered from 0. Beats 0 to
S-1 are stored. A chirp closes at the first of these events:

- every stream has delivered S beats and CLOSE_GUARD further cycles have
  passed,
- the next chirp pulse or frame pulse,
- CLOSE_TIMEOUT cycles after the open (flag TIMEOUT).

A beat that arrives while no chirp is open is discarded. The flags of a
chirp are listed below. They are final at close, travel with the chirp and
appear in its header.

==============  ==============================================================
flag            condition
==============  ==============================================================
SHORT[x]        stream x delivered fewer than S beats. The missing samples
                read as zero.
LONG[x]         stream x delivered a beat numbered S or more before close,
                including the guard. Such beats are discarded and counted
                in CNT_LONG.
MISALIGNED      some stream gave ``tlast`` on a beat other than S-1 or
                delivered beat S-1 without it (a stream that delivers fewer
                than S beats and no ``tlast`` is only SHORT), or the first
                beats of two streams arrived more than SKEW_WINDOW cycles
                apart (a stream without beats takes no part).
LATE            some stream delivered no beat within LATE_WINDOW cycles
                after the open. Its beats are stored when they come. A
                stream is judged once LATE_WINDOW cycles have passed, so a
                chirp that closes earlier is not LATE.
TIMEOUT         the chirp closed on CLOSE_TIMEOUT.
CLIP[c]         a sample of channel c at beats 0 to S-1 was clipped
                (Harar-RSP Numeric Format, clip flag), whether the chirp is
                stored or dropped.
REF_CLIP        a reference sample at beats 0 to S-1 was clipped.
==============  ==============================================================

A dropped chirp writes no header, so its clipped samples show only in its
CLIP record and in CNT_CLIP.

A discarded beat while no chirp is open and CTRL.ENABLE is set is a STRAY
beat, counted in CNT_STRAY. A chirp whose streams all deliver more than S
beats is flagged LONG by the guard, because CLOSE_GUARD (32 cycles after
reset) is longer than one sample period (12.8 cycles at 25 Msps).

4 Back End
==========

4.1 Order of processing
-----------------------

Chirps are read from the chirp buffer in the order they closed. Channel
group g holds channels gP to gP+P-1, and lane l carries channel gP+l. A chirp
is read as C/P blocks, groups in increasing order, each block N samples per
lane, with samples S to N-1 and missing samples read as zero. Groups follow
each other with no idle cycle. Every stored sample of a chirp therefore
appears exactly once, at its own sample index, in the FFT input order.

A chirp is read once its fit decision is in (section 4.2) and a back-end
slot is free (four slots, each holding a chirp's record, flags, fit and
phase coefficients from read start until the slot is freed). A chirp
whose N2 is smaller than the previous chirp's N1 starts 3 (N1 - N2) cycles
of ``be_en`` after the previous chirp's last group, and a chirp of equal or
larger N follows with no gap.

A slot is freed when the memory accepts the last beat of its chirp's header,
and the next chirp's read may load it from the next cycle on. No unit reads
or writes a slot, or a table kept per slot, for a chirp after that chirp's
header is accepted. Bin selection takes the span of each block at the
block's first beat, so the discarded tail of a chirp's last block, which can
follow the header, is discarded whole and records nothing. Write responses
find their frame and chirp from tags carried with each burst, never from a
slot.

The chirp buffer holds 2^LOG2_NMAX words of two samples per channel, shared
by the chirps being captured, waiting and read, and up to four chirps. A
chirp of S samples takes ceil(S / 2) words. A chirp's
room is freed when its last group has been read. Chirps of any sizes and
order are captured without a drop as long as those limits hold. The
sequences below, at 25 Msps with a 2 us gap between chirps and no memory
stall, are within them in the large build.

=========================  =============================================
sequence (S = N)           samples held at most, per channel
=========================  =============================================
1,024 throughout           1,637
1,024 and 512 alternating  1,587
2,048 and 256 alternating  3,251
2,048 and 512 alternating  3,250
=========================  =============================================

A chirp of an input within these limits is lost only when the back end
falls behind. It is dropped when all four entries are held at its open, or
when one of its samples needs a word that an earlier chirp still holds. A
chirp holds its entry and its words from its open until its last word has
been read, and a freed word can be taken from the second cycle after that
read. A chirp dropped by overrun holds no words but keeps its entry until it
has closed and its fit is decided, and entries are handed out again only in
open order. The back end reads a chirp once it is closed and decided
(section 4.2), a back-end slot is free and the chirp before it has been
read, and the read takes C/P x N cycles of ``be_en``. Every cycle with
``be_en`` low, which memory backpressure causes (section 8), moves each later
free one cycle later. How far a read advances before a stall stops it
depends on the output buffer and is not specified.

The input alone therefore never loses a chirp, and none of the sequences
above loses one while ``be_en`` stays high. For S = N = 1,024 throughout, no
chirp is lost while ``be_en`` is low for at most 5,000 cycles between two
consecutive chirp closes, because every chirp is then read before the next
one closes (decision wait, read and stall add up to 13,459 of the 13,747
cycles of the chirp period).

4.2 Phase coefficients
----------------------

The coefficients E (nine signed 48-bit values, Harar-RSP Numeric Format,
phase synthesizer) of a chirp come from its own reference. The reference
extractor turns lane 4 of stream 0 into the residual phase of the chirp,
and the estimator fits it and decides, after the chirp has closed, whether
the fit is accepted (Harar-RSP Reference Extractor and Harar-RSP Polynomial
Estimator, which are part of this specification). The E of a chirp are
those of the accepted fit, of the profile's last good fit when the fit is
rejected, or of the profile's seed coefficients (registers SEED p, zero
after reset, which gives e(n) = 0) while the profile has no accepted fit.
The decision, the fit status and E are fixed once for the chirp.

A chirp whose basis bank is not loaded at its chirp pulse (BASIS_LOADED,
section 6.7) is not fitted. Its decision is SEED with rejection cause bit 7
(NO_BASIS) alone set in header word 7, and its fit identity, residual and
RMS are zero. It applies its profile's seed coefficients, even when the
profile has an accepted fit, and it changes no profile state, fit identity,
counter, interrupt or error log. A block that never loads a basis therefore
corrects every chirp with the host's seed coefficients.

Every fit has an identity. The estimator numbers accepted fits from 1 in
the order they are decided, over all profiles, and wraps from 65535 to 1.
A chirp carries the identity of the fit whose coefficients it applies, or 0
for seed coefficients. The identity travels with every block of the chirp,
steps 1 and 3 of every block use the coefficients of that one fit, and the
header reports it.

A chirp dropped at open is not fitted or decided by the estimator, because
it has no output and chirp timing logs it. When its basis bank is written it
counts as a held chirp towards its profile's hold count, which the next
decided chirp of the profile takes, and it changes no other profile state,
fit identity, counter or error log of the estimator.

A chirp that is written is fitted only when its close flags are clean and
an accumulator buffer of the estimator was free at its open. The estimator
has two. A chirp whose close flags set a rejection cause is rejected without
a fit, and one that found both buffers taken is rejected with cause bit 8
(BUSY). Both are decided in chirp order like a fitted chirp, with a
FIT_REJECT record, and apply the last good fit or the seed coefficients.
The rule for BUSY, in cycles, is given in the estimator's design (Harar-RSP
Polynomial Estimator, section on accumulator buffers). Chirps that close at
least 174 cycles apart are never BUSY. No sequence of sequencer pulses,
profiles or beats can overflow a queue of the estimator or pair a fit with
another chirp.

The back end reads a chirp only once its decision is in. The decision of a
chirp that finds the estimator free follows its close by at most 256
cycles, as listed below, and the estimator never waits for the back end.

===========================================  ============
step                                         cycles
===========================================  ============
last reference sample to residual            28
residual to reference complete and closed    8
decision, order 7, residual RMS included     at most 220
===========================================  ============

Chirps that close at least 174 cycles apart always find the estimator
free. A closer chirp can wait for the decisions of up to three earlier
chirps that hold chirp-buffer entries, and its decision then follows its
close by at most 730 cycles.

The wait fits the chirp period of every supported size. The budget of the
large build at 25 Msps with a 2 us gap is listed below.

==========  ==============  ==================  ===============  ===========
S = N       chirp period    decision wait       back-end read    spare
==========  ==============  ==================  ===============  ===========
256         3,917           256                 2,048            1,613
1,024       13,747          256                 8,192            5,299
2,048       26,854          256                 16,384           10,214
==========  ==============  ==================  ===============  ===========

The small build reads C/P = 4 blocks a chirp, half as many, so its spare
is larger.

4.3 Interference mitigation
---------------------------

Every block passes through interference mitigation between the chirp
buffer and step 1, with the settings of its chirp's profile (PROF_MIT and
PROF_MIT_SEED, captured at open). The detection, the repair and their
arithmetic are specified in the mitigation document (Harar-RSP Interference
Mitigation), which is part of this specification. A chirp whose profile has
mitigation disabled (the reset value) passes unchanged, and its channels'
detector state is left as it was. The bursts found in each channel of a
chirp appear in header words 8 to 11.

4.4 Deskew sign
---------------

The block assumes that a target at delay T appears at beat frequency
f = -kT for an up-chirp of slope k. For that convention DESKEW_CURVATURE is
D = fs^2 / (2k) in turns, positive. A receiver whose beat frequency is
f = +kT programs D negative. The register is signed for this reason.

4.5 Deskew delay range
----------------------

The deskew shifts the content at beat frequency f (cycles per sample) by
2Df samples, circularly within the block, so a target at beat frequency f
is advanced by its delay tau = 2 abs(D f) samples, at most abs(D) =
abs(DESKEW_CURVATURE) / 2^16 samples at f = 1/2. The part advanced before
sample 0 reappears at samples N - tau to N - 1, where step 3 applies e(n)
from the other end of the chirp. The correction holds while the window gives
that part no weight, as listed below.

=======  =====================================================================
profile  condition
=======  =====================================================================
S = N    tau at most 56 samples for every target (Hann window, phase error
         of orders 3 to 7 at 2 rad peak)
S < N    N - S >= 2 abs(D) f_max and WIN[n] = 0 for n >= S, where f_max is
         the largest beat frequency the receive chain passes (1/2 for the
         whole band, which gives N - S >= abs(D))
=======  =====================================================================

With S < N a target's samples end tau samples before sample S after the
deskew, so its window is cut short by its delay, and an ideal chirp is cut
the same way. The measured changes against an ideal chirp through the same
chain are listed below, for a target at 0.9 fs/2, a phase error of orders 3
to 7 at 2 rad peak corrected by seed coefficients and a Hann window over the
S samples. The targets are 1 dB for PSLR and ISLR and 0.05 bin for the peak.

===========================  ====  ========  ========  ==========  ============================================
profile                      tau   PSLR      ISLR      peak        make target
===========================  ====  ========  ========  ==========  ============================================
S = N = 1,024, D = 12.8      11.5  0.006 dB  0.007 dB  0.0000 bin  ``make test TESTS=top_linearization``
S = N = 1,024, D = 128       115   1.181 dB  0.915 dB  0.0151 bin  ``make test TESTS=top_linearization_wide``
S = 896, N = 1,024, D = 128  115   0.021 dB  0.025 dB  0.0001 bin  ``make test TESTS=top_linearization_padded``
===========================  ====  ========  ========  ==========  ============================================

The 56-sample bound for S = N was measured on the float64 model of the same
chain, seeds 1 to 8, with ``python3 dv/model/lin_wrap.py --sweep``: 0.69 dB
PSLR and 0.99 dB ISLR change at 56 samples, 1.17 dB ISLR change at 60.

5 Output Memory
===============

5.1 Descriptors and layout
--------------------------

The host pushes frame descriptors into a four-entry queue. Each frame pulse
takes one. A descriptor holds the fields below.

==============  ==============================================================
field           meaning
==============  ==============================================================
BASE            byte address of chirp 0, bits 5 to 0 ignored (64-byte
                aligned)
CHIRP_STRIDE    bytes from one chirp to the next, bits 5 to 0 ignored
CHANNEL_STRIDE  bytes from one channel to the next, bits 4 to 0 ignored
COUNT           chirps in the frame, 1 to 65535
IRQ             raise FRAME_DONE when the frame completes
==============  ==============================================================

Chirp k of the frame is written at A = BASE + k x CHIRP_STRIDE: a 64-byte
header at A, and channel c's kept bins at A + 64 + c x CHANNEL_STRIDE. Kept
bin BIN_FIRST + i of a channel is at byte offset 8i, with I in the low 32
bits and Q in the high 32 bits, both signed and little-endian. Four bins
fill one 256-bit beat. Addresses wrap at 2^32. The host sizes the strides so
that chirps and channels do not overlap.

5.2 Write rules
---------------

Bursts are INCR, at most 16 beats, with every strobe set, and never cross a
4 KB boundary. Up to eight bursts are outstanding. The order of bursts within
a chirp is free, except that the header is written after every bin burst of
the chirp has been issued. The two lanes carry different channels, so their
writes never meet on one address.

The W data of a burst is offered from the cycle its address is offered
(``m_axi_awvalid``) and never waits for ``m_axi_awready``, as AXI4 requires
of a manager. W beats can therefore be accepted before the address of their
burst, and a subordinate may hold ``m_axi_awready`` until it has seen W data.

A write response other than OKAY is counted in CNT_BRESP, logged with the
burst address and raises BRESP. The data of that burst is lost, and the
chirp and frame still complete.

5.3 Header
----------

The header is sixteen 32-bit words, word w at byte 4w, listed below.
Reserved bits are zero.

=====  ===========  ===========================================================
word   bits         field
=====  ===========  ===========================================================
0      31:0         frame number
1      15:0         chirp number within the frame
1      17:16        profile
1      19:18        fit decision (0 seed, 1 accepted, 2 held, 3 stale)
1      23:20        LOG2N
1      31:24        output exponent e_out, signed
2      11:0         S
2      27:16        effective bin count
3      10:0         BIN_FIRST
3      18:16        fit order
3      19           basis bank
3      20           window bank
4      3:0          SHORT per stream
4      7:4          LONG per stream
4      8            MISALIGNED
4      9            LATE
4      10           TIMEOUT
4      11           REF_CLIP
4      31:16        CLIP per channel
5      15:0         fit residual RMS, 2^-16 turns
6      15:0         hold count
6      31:16        implausible reference samples
7      8:0          fit rejection causes
7      31:16        fit identity (0 for seed coefficients)
8-11   8 per chan   interference bursts of channel c at word 8 + c/4, byte
                    c mod 4, saturating at 255
12     31:0         fit residual energy, 2^-32 turns^2
13     5:0          PEAK_BITS
14-15               reserved
=====  ===========  ===========================================================

A written bin w stands for w x 2^e_out (Harar-RSP Numeric Format, bin
selection and output). The effective bin count is BIN_COUNT, truncated so
that no bin past N-1 is kept. When the effective count is not a multiple of
four, the last beat of each channel is padded with zero bins, so a channel
occupies ceil(count / 4) beats.

PEAK_BITS is the smallest L from 0 to 32 such that every component (I and
Q) of every kept bin of every channel of the chirp, as written, lies in
-2^L to 2^L - 1. The padding bins do not count. A chirp whose components
are all 0 or -1 gives 0, and since a component is 32 bits the largest value
reached is 31. The output DMA collects the value from the bins as it packs
them and keeps it with the chirp's slot, so it is complete when the header
is written.

5.4 Frames and completion
-------------------------

A frame ends at the first of these events: COUNT chirps have opened in it,
the next frame pulse, or CTRL.ENABLE cleared. Chirps after the end of a
frame that has reached COUNT are dropped with code OVER_COUNT. When every
write of an ended frame has its response, the frame completes: its
completion record is pushed into a four-entry queue and FRAME_DONE is raised
if the descriptor asked for it. Frames complete in frame order.

The completion record holds the frame number, the chirps written, the chirps
dropped (opened below COUNT but not written), the chirps missing (COUNT less
the chirps opened below COUNT) and the write errors. A chirp counts as
written when its header's write response arrives, whatever the response.
A completion that finds the queue full, and no CPL_POP in the same cycle, is
lost. It is counted in CNT_CPL_LOST, and a CPL_OVF record with the frame
number is written to the error log in the next cycle, ahead of every other
record. The completions already queued are kept. FRAME_DONE is raised
for a completed frame whose descriptor asks for it even when its completion
record is lost.

``frame_done_valid`` is high for one cycle in the cycle in which a
completion record is pushed, with the frame number on
``frame_done_number``. The strobe is given for every pushed record, also
one that is then lost because the queue is full, and never for a frame
without a descriptor. Strobes therefore come in frame order, one per frame
that stops awaiting completion.

A frame whose pulse finds the descriptor queue empty has no descriptor,
writes nothing, raises DESC_EMPTY and produces no completion record. Its
chirps are dropped with code NO_DESC and detail 0.

The block holds up to eight frames that await completion. A frame awaits
completion from the cycle it takes its descriptor until the cycle its
completion record is pushed, whether or not that record is then lost. A
frame whose pulse finds descriptors queued while eight frames await
completion takes none. The head descriptor stays queued for the next frame
pulse, and a DESC_PUSH to a full queue in that cycle is refused. The frame
is then handled as a frame without a descriptor, except that its chirps
are logged with NO_DESC detail 1, DESC_EMPTY is not raised and
CNT_FRAME_FULL is incremented. The frame number still advances and the
shadows are still copied. The check is made in the cycle the frame takes
its descriptor, and a frame whose completion record is pushed in that
cycle has already left room. A pulse that finds the descriptor queue empty
is handled as above whatever the number of frames awaiting completion.

6 Registers
===========

6.1 Access
----------

Registers are 32 bits wide on a 12-bit APB4 byte address. Accesses with
``apb_pstrb`` other than all ones on a write are refused. An access to an
unmapped address, a write to a read-only register and a refused write
complete with ``apb_pslverr`` high and change nothing. A read of a
write-only register returns zero. Register accesses complete in the access
phase without wait states, except table reads that are carried out, which
take one wait state. A refused access completes without wait states.

The access types used below are RW (read and write), RO (read only), W1C
(write one to clear), WO (write only, reads zero) and SH (read and write
shadow, copied to the active copy at each frame pulse; a read returns the
shadow). A write to a shadow that completes in the cycle of a frame pulse
reaches the active copy at the following frame pulse.

6.2 Map
-------

The registers are listed below with their reset values.

=======  ===============  ====  ==========  ===================================
offset   name             type  reset       fields
=======  ===============  ====  ==========  ===================================
0x000    ID               RO    0x48525350  block identifier
0x004    BUILD            RO    build       4:0 N_CHANNELS, 10:8 N_STREAMS,
                                            13:12 N_LANES, 19:16 LOG2_NMAX
0x008    CTRL             RW    0x0         0 ENABLE, 11:8 RESET_FIT
                                            (write one, reads zero)
0x00C    STATUS           RO    0x200       0 chirp open, 1 back end busy,
                                            3:2 basis banks loaded,
                                            5:4 basis banks in use,
                                            7:6 window banks in use,
                                            8 descriptor queue full,
                                            9 descriptor queue empty,
                                            10 completion available,
                                            11 error log not empty,
                                            14:12 chirp-buffer entries in
                                            use (0 to 4),
                                            18:16 descriptors queued,
                                            22:20 completions queued
0x010    IRQ_STATUS       W1C   0x0         one bit per interrupt, 6.5
0x014    IRQ_ENABLE       RW    0x0         one bit per interrupt
0x018    FRAME_NUMBER     RO    0x0         current frame number
0x020    TIMING0          SH    0x00101000  15:0 LATE_WINDOW (cycles),
                                            31:16 SKEW_WINDOW (cycles)
0x024    TIMING1          SH    0x00010000  23:0 CLOSE_TIMEOUT (cycles)
0x028    TIMING2          SH    0x7FFF0020  7:0 CLOSE_GUARD (cycles),
                                            30:16 CLIP_LEVEL
0x040    DESC_BASE        RW    0x0         BASE, staged
0x044    DESC_CSTRIDE     RW    0x0         CHIRP_STRIDE, staged
0x048    DESC_HSTRIDE     RW    0x0         CHANNEL_STRIDE, staged
0x04C    DESC_PUSH        WO    0x0         15:0 COUNT, 16 IRQ; pushes
0x050    CPL_FRAME        RO    0x0         head completion: frame
0x054    CPL_COUNTS       RO    0x0         15:0 written, 31:16 dropped
0x058    CPL_ERRORS       RO    0x0         15:0 missing, 31:16 errors
0x05C    CPL_POP          WO    0x0         pops the head completion
0x060    ERR_HEAD         RO    0x0         3:0 code, 15:4 frame, 27:16
                                            chirp, 31:28 source
0x064    ERR_DETAIL       RO    0x0         head record detail
0x068    ERR_POP          WO    0x0         pops the head record
0x06C    ERR_STATUS       RW    0x0         4:0 records held (RO), 8
                                            overflow (W1C)
0x070    WIN_ADDR         RW    0x0         10:0 index, 12 bank
0x074    WIN_DATA         RW    undefined   17:0 window value, 1.0 = 2^17
                                (RAM)
0x078    BASIS_ADDR       RW    0x0         L+2:0 index, 16 bank, 20 MATRIX
0x07C    BASIS_DATA       RW    0x0         17:0 table value, signed
0x080    CNT_CHIRPS       RO    0x0         chirps opened, dropped
                                            ones included
0x084    CNT_WRITTEN      RO    0x0         chirps written
0x088    CNT_DROPPED      RO    0x0         chirps dropped
0x08C    CNT_STRAY        RO    0x0         stray beats
0x090    CNT_LONG         RO    0x0         beats past S
0x094    CNT_SHORT        RO    0x0         chirps with SHORT
0x098    CNT_MISALIGNED   RO    0x0         chirps with MISALIGNED
0x09C    CNT_LATE         RO    0x0         chirps with LATE
0x0A0    CNT_CLIP         RO    0x0         clipped receive samples at
                                            beats 0 to S-1
0x0A4    CNT_INPUT_WAIT   RO    0x0         cycles of tvalid with tready low
0x0A8    CNT_BRESP        RO    0x0         error responses
0x0AC    CNT_FIT_REJECT   RO    0x0         rejected fits
0x0B0    CNT_TIMEOUT      RO    0x0         chirps closed on timeout
0x0B4    CNT_STALL        RO    0x0         cycles the back end stalled
0x0B8    CNT_CPL_LOST     RO    0x0         completions lost
0x0BC    CNT_CLEAR        WO    0x0         any write clears every counter
0x0C0    CNT_FIT_ACCEPT   RO    0x0         accepted fits
0x0C4    CNT_STALE        RO    0x0         profiles that became stale
0x0CC    BASIS_LOADED     RW    0x0         1:0 LOADED, one bit per basis
                                            bank, 6.7
0x0D0    CNT_LOG_LOST     RO    0x0         error records lost
0x0D4    CNT_FRAME_FULL   RO    0x0         frame pulses that took no
                                            descriptor because eight frames
                                            awaited completion
0x100    PROFILE p        SH                profile p at 0x100 + 0x40p, 6.3
0x200    SEED p           SH    0x0         profile p's E at 0x200 + 0x80p,
                                            6.4
0x400    COND c           SH                channel c at 0x400 + 0x20c, 6.6
0x600    COND_REF         SH                reference lane, 6.6
=======  ===============  ====  ==========  ===================================

Counters are 32 bits and wrap from 2^32 - 1 to 0 without a flag. A write of
CNT_CLEAR wins over counter events in the same cycle, which are lost. A
counter shows an event from the cycle after it, except CNT_CPL_LOST and
CNT_LOG_LOST, which show a loss in the log or the completion queue from the
second cycle after it. L
stands for LOG2_NMAX.

A write of one to CTRL.RESET_FIT bit 8 + p returns profile p to having no
accepted fit. It takes effect from the next chirp of the profile that opens
with a chirp-buffer entry and a written basis bank, in chirp order, and ENABLE
takes the written bit 0 as usual. CNT_FIT_REJECT counts every rejected fit
and CNT_FIT_ACCEPT every accepted one. Chirps dropped at open are not
decided by the estimator and are not counted there.

6.3 Profiles
------------

Each of the four profiles is a set of shadow registers at 0x100 + 0x40p,
listed below.

======  ==============  ==========  ==========================================
offset  name            reset       fields
======  ==============  ==========  ==========================================
0x00    PROF_SIZE       0x0003A400  11:0 SAMPLES (S), 15:12 LOG2N,
                                    18:16 ORDER, 20 BASIS_BANK,
                                    21 WINDOW_BANK
0x04    PROF_BINS       0x04000000  10:0 BIN_FIRST, 27:16 BIN_COUNT
0x08    PROF_REF_STEP   0x0         REF_PHASE_STEP, signed, 2^-32 turns
0x0C    PROF_CURVATURE  0x0         DESKEW_CURVATURE, signed, 2^-16 turns
0x10    PROF_MIT        0x00004000  0 enable, 1 mode (0 taper,
                                    1 interpolate), 3:2 ANCHOR, 15:8
                                    threshold factor (4 fractional bits)
0x14    PROF_MIT_SEED   0x00000040  15:0 level seed
0x18    PROF_FIT0       0x00100040  15:0 jump limit, 31:16 hold limit
0x1C    PROF_FIT1       0xFFFFFFFF  residual limit
0x20    PROF_FIT2       0xFFFFFFFF  gate limit
0x24    PROF_FIT3       0x00000402  3:0 tracking shift, 15:8 plausibility
                                    limit
0x28    PROF_SCALE      0x0         PHASE_SCALE, signed, 1.0 = 2^16
======  ==============  ==========  ==========================================

ORDER is the fit order K and BASIS_BANK the basis and matrix bank of the
profile's chirps. ANCHOR sets the number of samples averaged into each end
point of an interpolated burst, 8 for the reset value 0 and then 4, 2 and 1
for the values 1 to 3. Long anchors average the noise out of the end
points, and short ones follow a strong low-frequency target more closely
(Harar-RSP Interference Mitigation, section 5). PROF_FIT0 to PROF_FIT3 and
PROF_SCALE set the estimator's jump limit, hold (stale) limit, residual
limit, gate limit, tracking-filter shift, the extractor's plausibility limit
and the scale from fitted coefficients to E, as defined in the estimator and
extractor documents.

The recommended fit limits are listed below beside the reset values. The
residual is a sum over the S samples of a chirp and grows with the noise of
the reference, so its limit is set from the residual energy (header word
12) of clean chirps of the profile. The case ``top_est_weak_burst`` uses
100,000 at S = 768, where its clean chirps give up to about 4,100.

==================  ===========  ===========
limit               recommended  reset value
==================  ===========  ===========
jump limit          16           64
hold limit          8            16
residual limit      see above    0xFFFFFFFF
gate limit          2,000        0xFFFFFFFF
tracking shift      2            2
plausibility limit  4            4
==================  ===========  ===========

A burst on the reference of 0.2 of its amplitude or more is flagged on every
sample at the plausibility limit of either column (Harar-RSP Reference
Extractor, section on bursts). Such a chirp is held by the jump limit when
the burst covers more samples than the limit, and is otherwise fitted from
the samples around the burst. The bound comes from the extractor's
magnitude window, an eighth of the average magnitude, and not from a reset
value. A weaker burst can still be accepted sample by sample, and at the
reset values nothing then rejects the chirp.

A write of PROF_SIZE is refused when LOG2N is outside 8 to LOG2_NMAX, S is
outside 1 to 2^LOG2N, or ORDER is 0. A write of PROF_SIZE or PROF_BINS is
also refused when it would leave BIN_COUNT at zero or BIN_FIRST at or above
2^LOG2N, so every chirp keeps at least four bins. The reset value gives S = 1,024,
LOG2N = 10 and ORDER = 3. BIN_COUNT bits 17 and 16 read zero, so the count
is a multiple of four.

6.4 Seed coefficients
---------------------

Profile p's seed coefficient E_j (j = 0 to 8) is at 0x200 + 0x80p + 8j: the
low 32 bits at the first word and bits 47 to 32, sign-extended, at the
second. They are shadow registers and reset to zero.

6.5 Interrupts
--------------

``irq`` is high while any bit of IRQ_STATUS & IRQ_ENABLE is set. The status
bits are listed below.

===  ===========  ============================================================
bit  name         set when
===  ===========  ============================================================
0    FRAME_DONE   a frame completes whose descriptor has IRQ set
1    ERROR        any record is written to the error log
2    LOG_OVF      a record is lost because the error log is full
3    BRESP        a write response other than OKAY
4    STALE        a profile's coefficients become stale
5    DROPPED      a chirp is dropped (any code)
6    DESC_EMPTY   a frame pulse finds the descriptor queue empty
===  ===========  ============================================================

An event in the same cycle as a write of one to its bit leaves the bit set.

6.6 Conditioner
---------------

Channel c's conditioner registers are at 0x400 + 0x20c and the reference
lane's at 0x600, as listed below. All are shadow registers. The reference
lane has no gain registers. Coefficients are signed 18-bit with 1.0 = 2^16.

======  ========  ==========  ================================================
offset  name      reset       fields
======  ========  ==========  ================================================
0x00    IQ_A      0x00010000  17:0 A
0x04    IQ_B      0x0         17:0 B
0x08    IQ_C      0x0         17:0 C
0x0C    IQ_D      0x00010000  17:0 D
0x10    GAIN_RE   0x00010000  17:0 GR
0x14    GAIN_IM   0x0         17:0 GI
0x18    DC        0x0         3:0 DC_SHIFT
======  ========  ==========  ================================================

Coefficients change at the frame pulse and apply to beats accepted after it.

6.7 Tables
----------

The window table has two banks of 2^LOG2_NMAX entries. Sample n of a block
of N samples is multiplied by entry n of its bank, so a chirp of N samples
uses the first N entries. WIN_ADDR selects the bank and the first index. Each access of WIN_DATA reads or writes that entry
and then increments the index. A window entry not written since reset reads
an undefined value. A bank is in use while a chirp that names it
is open, waits in the chirp buffer or is in the back end (STATUS bits 7:6).
A read or write of WIN_DATA to a bank in use is refused, and the index does
not advance, because the bank's one port belongs to the window unit while a
chirp uses it.

A chirp makes the banks of its profile in use from the cycle after its
chirp pulse. A WIN_DATA, BASIS_DATA or BASIS_LOADED access that completes
in the cycle of the pulse is carried out, and the chirp uses the written
value. When the chirp pulse falls in the cycle of a frame pulse, the
profile's new banks are not yet active, so every window and basis bank is
in use in the cycle after the pulse.

The basis table has two banks of 2^L samples with eight values each,
p_0(n) to p_7(n), with 1.0 = 2^17. The matrix table has two banks of 72
words: word 8j holds SH_j in bits 5:0 (signed) and word 8j + k holds M_jk
(k = 1 to 7), for j = 0 to 8. BASIS_ADDR selects the table (MATRIX), the
bank and the first word. The basis word index is 8n + k for value p_k(n).
Each access of BASIS_DATA reads or writes that word and then increments
the index, which wraps within its field. A basis sample is written when its
row 7 is written, with the rows 0 to 6 written before it, so the host writes
all eight rows of every sample in order. An access of BASIS_DATA to a bank
in use (STATUS bits 5:4) is refused, as is a matrix access at index 72 or
above, and the index does not advance. Reads that are carried out take one
wait state. A read of the basis or the matrix table of a bank that has not
been written since reset returns zero, although the RAM keeps its contents
through a reset. A basis bank is in use while a chirp that names it is open,
waits for its fit or in the chirp buffer, or is in the back end.

Each basis bank has a LOADED bit in BASIS_LOADED, which STATUS bits 3:2
also show. Only the chirps of a loaded bank are fitted (section 4.2). The
host sets the bit once it has written the basis samples and the matrix
words that the bank's chirps use. A write of BASIS_LOADED sets the bit of
each bank to the written value. Every BASIS_DATA write that is carried out
clears the bit of its bank, whichever table it writes, so a bank is never
fitted while it is partly rewritten. Refused writes, reads, BASIS_ADDR
writes and frame pulses leave the bits as they are, and reset clears both.
Table reads do not depend on LOADED. The block does not check which words
were written before the bit was set, and a word not written since reset
holds an undefined value.

Setting or clearing LOADED counts as a table write. A write of BASIS_LOADED
that would change the bit of a bank in use is refused and changes neither
bit. A write that keeps the bit of every bank in use is carried out, so the
host can load one bank while chirps use the other, and then set its bit by
reading BASIS_LOADED and writing it back with that bit set.

A chirp takes the LOADED bit of its basis bank at its chirp pulse, together
with the chirp record. From the next cycle the bank is in use, so the bit
cannot change under the chirp. A profile switch at a frame pulse to another
basis bank applies to the chirps opened after that pulse, each with the bit
of its own bank. The outcome of each host access that meets a chirp on a
basis bank is listed below.

============================================  ===============================
host access                                   outcome
============================================  ===============================
BASIS_DATA read or write to a bank in use     refused, LOADED unchanged
BASIS_LOADED write changing a bank in use     refused, neither bit changes
BASIS_LOADED write keeping every bank in use  carried out
BASIS_DATA write in the chirp pulse cycle     carried out, the bank is not
                                              loaded and the chirp is not
                                              fitted
BASIS_LOADED write in the chirp pulse cycle   carried out, the chirp uses
                                              the new bit
============================================  ===============================

6.8 Descriptor and completion queues
------------------------------------

A write of DESC_PUSH pushes a descriptor made of the staged DESC_BASE,
DESC_CSTRIDE and DESC_HSTRIDE and the written COUNT and IRQ. It is refused
when COUNT is zero, or when the queue holds four descriptors and no frame
pulse takes one in that cycle. A frame pulse takes its descriptor one cycle
after the pulse, so a descriptor pushed by a write that completes in or
before the cycle of the pulse belongs to that frame. Whether the frame takes
one is decided by ENABLE in the cycle of the pulse, so a write that clears
ENABLE in the cycle after the pulse does not stop the take. CPL_FRAME to
CPL_ERRORS show the oldest completion record (zero when none). A write of
CPL_POP removes it and is refused when the queue is empty.

Every queue takes a push in the cycle in which its oldest entry is removed,
even when it is full. A DESC_PUSH in the cycle in which a frame pulse takes
a descriptor from a full queue is accepted, and a completion or error record
that arrives in the cycle of a CPL_POP or ERR_POP is kept. A pop of an empty
queue is refused even when a push arrives in the same cycle.

7 Error Log
===========

Every error sets a status bit, a counter where one is listed, and a record in
a 16-entry log. A record holds a code, the low 12 bits of the frame and chirp
numbers, a source (stream or channel) and a 32-bit detail. ERR_HEAD and
ERR_DETAIL show the oldest record. A write of ERR_POP removes it and is
refused when the log is empty. A record that finds the log full, and no
ERR_POP in the same cycle, is lost. It is counted in CNT_LOG_LOST, and
ERR_STATUS bit 8 and LOG_OVF are set. The codes are listed below.

====  ============  ==========  ==================================================
code  name          source      detail
====  ============  ==========  ==================================================
1     SHORT         stream      beats delivered
2     LONG          stream      beats discarded
3     MISALIGNED    stream      0 for skew, else 1 for ``tlast``; one record
                                per stream
4     LATE          stream      0
5     STRAY         stream      0; one record per stream for the stray beats
                                between two chirps
6     CLIP          0           bit 16 REF_CLIP, 15:0 CLIP per channel
7     DROPPED       0           0 no free chirp-buffer entry at open,
                                1 overrun of the chirp buffer
8     NO_DESC       0           0 no descriptor queued or frame
                                ended by ENABLE, 1 eight frames
                                awaiting completion
9     OVER_COUNT    0           the frame's COUNT
10    TIMEOUT       0           0
11    BRESP         0           burst address
12    FIT_REJECT    profile     rejection causes (bits of word 7 of the
                                header)
13    STALE         profile     hold count
14    INPUT_WAIT    stream      0
15    CPL_OVF       0           frame number
====  ============  ==========  ==================================================

The records of one chirp are written at its close in code order, one per
stream where the source is a stream. STRAY and INPUT_WAIT records carry the
number of the next chirp of the current frame in their chirp field.
Records from different units that meet in one cycle are written in the
order chirp timing, output DMA, estimator. Chirp timing keeps the records of
up to four closed chirps while they wait for the log. A chirp that closes
while four wait loses its records, unless the oldest leaves in that cycle.
A stray or input-wait run whose stream still has the record of its previous
run of that kind waiting loses its record. These records are lost in the
same way as one that finds the log full, so they are counted in
CNT_LOG_LOST and set ERR_STATUS bit 8 and LOG_OVF, and no record is lost
without them.
The estimator's records are written when a chirp's fit is decided, in chirp
order, one FIT_REJECT for every rejected fit and then one STALE when the
profile becomes stale. The estimator keeps up to four records while they
wait for the log. A record that finds that queue full is kept if the oldest
leaves in that cycle, and is otherwise lost in the same way, counted in
CNT_LOG_LOST with ERR_STATUS bit 8 and LOG_OVF set.

8 Flow Control
==============

The front end never waits. The back end advances as a whole on one enable,
which the output DMA clears when its output buffer passes its high-water
mark. Memory backpressure therefore stalls the back end without loss. A chirp can
be lost only as a whole, dropped at open or by overrun of the chirp buffer
(section 3.1), and every such loss is counted, logged and reported in its
frame's completion record.

9 Reset
=======

``rst_n`` is asserted asynchronously and released through a two-flop
synchronizer, so the block leaves reset on the second rising edge of ``clk``
after ``rst_n`` rises. The block has one clock domain, so this is the reset
of the whole block. While in reset:

- ``s_axis_tready``, ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``,
  ``apb_pready``, ``irq`` and ``frame_done_valid`` are low,
- ``active`` is low. It is driven by the synchronized reset, so it falls
  with ``rst_n`` without waiting for a clock edge and rises on the second
  rising edge of ``clk`` after ``rst_n`` rises, in the cycle in which the
  block leaves reset,
- every register, queue, counter, state machine and error log returns to its
  reset value, and no chirp is open,
- writes in flight are abandoned, so the AXI subordinate must share this
  reset.

When ``rst_n`` is asserted, ``active``, ``frame_done_valid`` and
``frame_done_number`` change without waiting for a clock edge. ``active``
is the output of the reset synchronizer, which is the root of the reset
tree that clears the other two, so it falls no later than they change. An
integrator must keep that order and put no other reset on these outputs. A
receiver must synchronize ``active`` and drop a completion sampled at an
edge near its fall.

RAM contents are not reset, and both LOADED bits are cleared, so a fit reads
a basis table only after the host has set its bank loaded again. An
APB access started in the first cycle after ``rst_n`` rises is held with
wait states until the block leaves reset and then completes normally. After
reset the block is disabled (CTRL.ENABLE clear).
