.. ----------------------------------------------------------------------------
.. architecture.rst : block structure, data flow and budgets
.. ----------------------------------------------------------------------------

===========================
Harar-RSP Architecture
===========================

1 Design
========

Harar-RSP is one synchronous block on ``clk`` (320 MHz) with one reset,
released through ``hrs_reset_sync``. A front end runs in real time in sample
order and writes each chirp into one of two chirp-buffer banks. A back end
reads whole chirps in channel order, corrects them, transforms them and
hands the range spectra to the output DMA. Every receive chirp is corrected
with coefficients fixed at its own close, so the back end of a chirp starts
only after the chirp has been captured.

The data flow is shown below. The back-end units carry P lanes in lockstep,
lane l of channel group g carrying channel gP + l.

.. code-block:: text

   stream x --> hrs_ingest x --> hrs_condition x --> hrs_chirp_buffer (write bank)
   seq pulses -> hrs_chirp_timing --> beat tags, chirp open/close, chirp record
   stream 0 lane 4 --> hrs_condition 0 --> reference output (estimator, not built)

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
                                    chirp record, beat tags, error records
hrs_condition          X            DC removal, IQ matrix, gain and phase,
                                    one beat per clock
hrs_chirp_buffer       1            two banks, chirp peak and exponent, read
                                    in channel order, back-end slot table
hrs_mitigate           1            interference detection and repair, one
                                    detector per lane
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

The reference extractor (``hrs_ref_extract``) exists as a unit with its own
tests and is not yet connected at the top level, because its consumer, the
polynomial estimator, is not built. Until it is, every chirp is corrected
with its profile's seed coefficients.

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

A chirp whose N differs from the previous chirp's is read only when no block
is between the chirp-buffer read port and the range FFT output. The top
level counts blocks entering at the read port and leaving the range FFT.

4 Chirp Slots
=============

The plan kept two coefficient banks in the back end and the chirp record in
the chirp-buffer bank. This design keeps one table of four back-end slots
instead. A slot is taken when a chirp's read starts and holds its record,
flags, fit status, chirp exponent and phase coefficients E, and it is
released when the DMA has issued the chirp's header. Mitigation, steps 1 and 3, the
deskew, the window, bin selection and the DMA all read the slot named in the
block sideband. The reason is that the record must outlive the chirp-buffer
bank (the bank is freed when the last group is read, while the chirp is
still in the FFTs), so one ownership mechanism serves both the record and E,
and every block of a chirp uses exactly one coefficient set.
The top level adds each channel's interference burst count to the slot view
that the DMA reads, from a small table written as each block leaves
mitigation.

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
drain before a chirp with a different N     about 3 x 2N plus pipeline depth
==========================================  ==================================

The memories of the large build are listed below.

==============================  ==============================================
store                           size
==============================  ==============================================
chirp buffer                    2 banks x 16 channels x 2,048 x 37 bits
FFT delay lines                 3 engines x 2 paths x 2,047 words
FFT reorder buffers             3 engines x 2 paths x 2 x 2,048 words
window table                    2 banks x 2,048 x 18 bits
DMA staging                     per lane, 256-bit beats
==============================  ==============================================
