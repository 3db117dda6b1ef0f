.. ----------------------------------------------------------------------------
.. architecture.rst : block structure, data flow and budgets
.. ----------------------------------------------------------------------------

===========================
Harar-RSP Architecture
===========================

:Release: 1.2

1 Design
========

Harar-RSP is one synchronous block on ``clk`` (320 MHz) with one reset,
released through ``hrs_reset_sync``. A front end runs in real time in sample
order and writes each chirp into a shared chirp-buffer pool. A back end
reads whole chirps in channel order, corrects them, transforms them and
hands the range spectra to the output DMA. Every receive chirp is corrected
with coefficients fixed at its own close, so the back end of a chirp starts
only after the chirp has been captured.

The data flow is shown below. The back-end units carry P lanes in lockstep,
lane l of channel group g carrying channel gP + l.

.. code-block:: text

   stream x --> hrs_ingest x --> hrs_condition x --> hrs_chirp_buffer (write bank)
   seq pulses -> hrs_chirp_timing --> beat tags, chirp open/close, chirp record
   stream 0 lane 4 --> hrs_condition 0 --> hrs_ref_extract --> hrs_estimator
     --> fit decision and E of the chirp's chirp-buffer entry

   hrs_chirp_buffer (read bank) --> hrs_mitigate --> hrs_compensate (step 1) --> hrs_fft A
     --> hrs_deskew --> hrs_fft B (inverse) --> hrs_compensate (step 3)
     --> hrs_window --> hrs_fft C (range) --> hrs_bin_select --> hrs_dma (AXI4)
   APB4 --> hrs_regs (registers, shadows, queues, error log, interrupts)

2 Units
=======

The units of the current build are listed below.

=====================  ===========  ===========================================
module                 instances    job
=====================  ===========  ===========================================
hrs_ingest             X            AXI4-Stream sink, clip flags
hrs_chirp_timing       1            pulses, chirp open and close, flags,
                                    chirp record, beat tags, error records,
                                    chirp events of the estimator
hrs_condition          X            DC removal, IQ matrix, gain and phase,
                                    one beat per clock
hrs_chirp_buffer       1            sample pool and chirp entries, chirp peak
                                    and exponent, read in channel order,
                                    back-end slot table
hrs_ref_extract        1            CORDIC, unwrap, residual phase
hrs_estimator          1            projection, decision, tracking, fit
                                    identity, residual RMS, E
hrs_mitigate           1            interference detection and repair, one
                                    detector per lane, burst counts per
                                    slot and channel
hrs_compensate         2            phase synthesizer, sine and cosine,
                                    rotation (steps 1 and 3)
hrs_fft                3            radix-2^2 SDF, block floating point or
                                    fixed, N = 256 to N_MAX
hrs_deskew             1            quadratic phase recurrence, rotation
hrs_window             1            window table, alignment to the chirp
                                    exponent
hrs_bin_select         1            kept bin span
hrs_dma                1            AXI4 write manager, headers, frames
hrs_regs               1            APB4 registers and host queues
=====================  ===========  ===========================================

The reference extractor and the estimator see every chirp, dropped ones
included, and send the decision and E of every chirp that has a
chirp-buffer entry to that entry. The extractor takes stream 0's reference
lane at the conditioner's output. Chirp timing gives the estimator each
open and close one cycle after the event, and the top delays them by a
further COND_LATENCY - 1 cycles for the extractor, so they reach it with
the reference beats of their own chirp. A chirp is read from the chirp
buffer only once its fit has arrived, and its fit identity travels in the
sideband of every block.

3 Flow Control
==============

The front end never waits. Each conditioner takes a whole beat per clock, so
``s_axis_tready`` is low only in reset and no input FIFO exists.

The back end has no ready signals. Every back-end register and RAM access is
qualified by one enable, ``be_en``, which the output DMA drives from a
register when its staging passes its high-water mark. Memory backpressure
therefore stalls the whole back end in place, and the staging holds the
samples already in flight. Inside a block, valid is high on every enabled
cycle, so the FFT engines keep a fixed schedule. Between blocks there may be
idle cycles, and the engines keep shifting on every enabled cycle so that the
tail of a block always leaves.

Chirps of different sizes follow each other through the back end without
a drain. Every FFT engine has the same latency through its butterfly stages
for every size, and only its reorder buffer's latency depends on N
(section 5). A chirp of size N2 that follows a chirp of size N1 > N2 is
therefore started G = 3 (N1 - N2) advances after the previous chirp's last
block at the read port, which is exactly the reorder latency difference of
the three engines. A chirp of equal or larger size follows with no gap.

4 Chirp Buffer
==============

4.1 Sample pool
---------------

The chirp buffer is one pool of 2 x N_MAX samples per channel, used as a
ring. Each channel has one single-port RAM of N_MAX words, each word holding
two consecutive samples of the channel (2 x 37 bits). The port is shared by
cycle parity: even cycles read, odd cycles write. The write side collects
the two samples of a pair per stream and queues the pair for an odd cycle.
The queue holds three pairs per stream, which covers a pair left incomplete
at close followed at once by the next chirp's pairs while beats arrive on
every clock, so a stream can deliver one beat per clock for any length of
burst. A pair left incomplete at close is written with its second sample
marked missing. The read side reads one word per lane in an even cycle, which
gives two samples every two cycles and keeps a lane busy on every advance,
and holds up to four samples per lane ahead of the back end so a
``be_en`` stall costs nothing. The plan's two banks used the same RAMs
(one 2,048-word RAM per bank and channel in the large build), so the pool
costs no memory.

A chirp takes room in the ring as its samples arrive. Its first pair goes
at the ring's write pointer, and it may grow until it would reach the
oldest sample still held. Samples S to N - 1 are never stored, and missing
samples are read as zero, as before. When a chirp closes, the write pointer
moves past its last stored pair. A chirp's room is freed when its last
channel group has been read. A chirp that would overrun the oldest sample
still held is dropped whole (code DROPPED, detail 1): its stored pairs are
given back by resetting the write pointer to its first pair, its later
beats are discarded, and it is closed, timed, flagged, fitted and logged as
before. The overrun is decided on chirp timing's beat tags in the cycle after
the tag, so chirp timing receives it while the chirp is still open. This is the second loss point of the block, besides a drop at open.

4.2 Chirp entries
-----------------

Each chirp that is stored holds one of four chirp entries from its open to
the end of its read. An entry holds the chirp's record, flags, ring
position, peak, received counts, fit status and E. Chirp timing opens a
chirp only with a free entry, and a chirp that finds none is dropped at open
(code DROPPED, detail 0) as before. Entries are used in open order, so
chirps are read in close order. A chirp is read when it is closed, its fit
decision is in, a back-end slot is free and the gap of section 3 has
passed. An entry of a chirp dropped by overrun is freed when its fit
decision arrives, because the estimator decides every chirp. The entry also
waits for the chirp's own close, which the decision follows in any case, so
that a close still in flight cannot reach the entry's next chirp. The words
of the next chirp are fetched during the gap, so its slot is taken up to G
advances before its first sample leaves the read port.

4.3 Supported sequences
-----------------------

A sequence of chirps is captured without a drop when, for every chirp, the
words held by the chirp being written, the chirps waiting and the chirp
being read stay within N_MAX per channel, a chirp of S samples holding
ceil(S / 2) words, and at most four chirps hold entries. The back-end time of chirp k is (C / P) N_k plus the gap
G_k = 3 max(0, N_(k-1) - N_k), and the back end keeps up when the sum of
the back-end times of any run of chirps, plus 256 cycles of decision wait
for the first of them, is below the time those chirps take to arrive. The
sequences below were worked through for the large build at 25 Msps, 2 us
gaps and a decision wait of 256 cycles, with the back end never stalled by
memory.

=====================  ===========  ============  ==============  ===========
sequence (S = N)       pair period  back-end      most samples    most wait
                                    time a pair   held, channel   before read
=====================  ===========  ============  ==============  ===========
1,024 only             13,747       8,192         1,637           0
1,024, 512 alternate   20,941       13,824        1,587           2,534
2,048, 256 alternate   30,771       23,808        3,251           17,843
2,048, 512 alternate   34,048       25,088        3,251           13,798
256 only               3,917        2,048         389             0
=====================  ===========  ============  ==============  ===========

4.4 Chirp slots
---------------

The plan kept two coefficient banks in the back end and the chirp record in
the chirp-buffer bank. This design keeps one table of four back-end slots
instead. A slot is taken when a chirp's read starts and holds its record,
flags, fit status, chirp exponent and phase coefficients E. The reason is
that the record must outlive the chirp-buffer entry (the entry is freed when
the last group is read, while the chirp is still in the FFTs), so one
ownership mechanism serves both the record and E, and every block of a chirp
uses exactly one coefficient set.

A slot is released when the memory accepts the last beat of the chirp's
header. ``dma_cbuf_release`` is asserted in the cycle after that beat, a read
can start on the freed slot in the cycle after the strobe, and the slot then
holds the new chirp from the cycle after the read start. The header follows
the chirp's last kept bin, which can lie early in the last block, so up to
N - 1 discarded bins of that block can still be in bin selection when the
slot is loaded again. The new chirp's blocks enter the stream after its read
starts, so they reach every unit after that tail.

Mitigation, steps 1 and 3, the deskew, the window, bin selection and the DMA
read the slot named in the block sideband, and mitigation and the DMA also
keep a table per slot of their own. No unit reads or writes a slot, or such
a table, for a chirp after that chirp's header is accepted. FFT C gives bin
0 of a block only after the last sample of that block has entered it, which
bounds the reads of the units ahead of it. The following table gives the
argument for each unit.

====================  ===================================  ===============================================
Unit                  Fields and beats read                Why the read comes before the release
====================  ===================================  ===============================================
hrs_mitigate          S and the mitigation settings, on    every sample of the last block has passed
                      every input beat                     mitigation before FFT C gives the block's
                                                           bin 0, and the header follows a kept bin
hrs_compensate        E of step 1 or 3, on a block's       as for mitigation, the synthesizer holding E
                      first input beat                     in its own registers for the block
hrs_deskew            curvature, on a block's first input  as for mitigation, the curvature and step
                      beat                                 being held for the block
hrs_window            window bank and chirp exponent, on   as for mitigation
                      every input beat
hrs_bin_select        BIN_FIRST and the bin count, on a    the first beat of the last block comes before
                      block's first beat only, held for    the block's first kept bin and so before the
                      the block                            header. The discarded tail after the header
                                                           reads nothing and is discarded whole
hrs_dma input         frame, chirp and BIN_FIRST, on kept  every kept bin comes before the chirp's last
                      bins only                            kept bin, whose beat pushes the header
hrs_dma peak bits     its own PEAK_BITS entry of the       the running total takes kept bins only, and the
                      slot, written when the header is     entry is written again only at the header of a
                      pushed and read by the header beats  later chirp of the slot, which is read after
                                                           the release
hrs_dma_header        the whole slot, the slot's burst     the header beats are those whose acceptance
                      counts and peak bits, while the      releases the slot, and the strobe follows the
                      header beats are sent                last of them by a cycle
====================  ===================================  ===============================================

Mitigation keeps each channel's interference burst count per slot, written
as each block leaves it, and the DMA reads that table on its own port when
it builds a chirp's header. Every block of a chirp leaves mitigation before
FFT C gives the block's bin 0, and the next chirp of the slot writes its
counts only after its read has started, so after the release. The chirp
buffer sets the window and basis busy flags from the slots that are held,
so a freed slot sets none. Write responses, error records and frame
completions take the frame index, chirp number and address that each burst
carries in the queue of outstanding bursts, and never read a slot.

5 Numeric Path
==============

The arithmetic of every stage is fixed bit for bit by the numeric format
document (Harar-RSP Numeric Format). Samples are 18 bits after the
conditioner. The step-1 input normalizes each chirp to the chirp exponent
found from the peak of its unclipped samples, into a 22-bit word with one
guard bit and a 20-bit mantissa. The plan normalized at the chirp-buffer read
port. It moved to the step-1 input so that interference mitigation, which
sits between the two, works on the stored scale and its running levels stay
comparable from chirp to chirp.

Every FFT engine passes a block of size N < N_MAX through its leading stages
of span N and above as a plain delay, with the butterfly idle and the
twiddles after them set to 1, so the stream delay through the butterfly
stages is that of N_MAX for every size. Valid, first and the block's size travel as tag bits with every sample
through the stages and the delay lines, because several small blocks can be
inside one long delay line at once (five 256-sample blocks in the span-1,024
delay). The RAM tags are masked until each delay line has filled once after
reset, because RAM contents are not reset. The reorder buffer writes a
block and reads it from the advance after its last write, so an engine's
latency is 2,103 + N advances (2,100 + N for engine C, Harar-RSP FFT Engine, section 4) for every size,
against 2N plus a few dozen before. Up to 11 blocks of 256 samples are then
inside one engine, so the block sidebands wait in a 16-entry queue, whose
overflow is asserted. The DMA stages 64 beats per lane and clears the
back-end enable at 56, which keeps the stall that runs of refused writes
cause well below what the supported sequences tolerate.

Engines A and B run in block floating point and renormalize every block at
their output. The window aligns every block to the chirp exponent in a 29-bit
word, and engine C runs in fixed mode, so all channels of a chirp leave on
one exponent. W_WIN is 29 bits in both builds. The small build needs one bit
less, and keeps it as extra headroom.

6 Budgets
=========

The cycle budget of the large build at the throughput case (C = 16,
S = N = 1,024, 2 us gap) is listed below.

==========================================  ==================================
item                                        cycles
==========================================  ==================================
chirp period (40.96 us ramp + 2 us gap)     13,747
back-end read of one chirp (C/P x N)        8,192
gap before a smaller N2 after N1             3 (N1 - N2)
==========================================  ==================================

The memories of the large build are listed below.

==============================  ==============================================
store                           size
==============================  ==============================================
chirp buffer                    16 channels x 2,048 words x 2 x 37 bits
FFT delay lines                 3 engines x 2 paths x 2,047 words
FFT reorder buffers             3 engines x 2 paths x 2 x 2,048 words
window table                    2 banks x 2,048 x 18 bits
DMA staging                     per lane, 256-bit beats
==============================  ==============================================
