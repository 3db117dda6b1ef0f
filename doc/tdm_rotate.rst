.. ----------------------------------------------------------------------------
.. tdm_rotate.rst : TDM slot rotation datasheet
.. ----------------------------------------------------------------------------

==========================
Harar-RSP TDM Rotation
==========================

:Release: 1.2

1 Design
========

The TDM rotation (``hrs_tdm_rotate``) sits between the Doppler FFT and the
cell buffer of the frame processor. In a TDM job it turns every Doppler
FFT output of slot t and bin d by the phase of the Harar-RSP Frame
Processor Interface Datasheet, section 3.5, so that the slots of a target
line up in phase. Words of plain and DDMA jobs pass unchanged.

The unit advances on ``cell_dop_en`` like the rest of the Doppler path. Each
advance takes one bin of P lanes, the channels gP to gP + P - 1 of one block,
so every lane of a bin is turned by the same phase. Every word and its
sideband leave exactly ``LATENCY`` advances after they enter, in every mode,
and the output registers change only on an advance. The cell buffer takes a
bin in an advance in which ``rotate_cell_valid`` is high.

The job's MODE, T and LOG2ND are read from ``job_run`` by the copy in the
sideband when the bin enters. They are constant while the job is in
flight, and a job's bins have left the unit before its copy is reused.

1.1 Parameters
--------------

The parameters are listed below.

=============  =======  ====================================================
parameter      default  meaning
=============  =======  ====================================================
N_LANES        2        lanes P, 2 (large build) or 1 (small build)
LATENCY        30       advances from input to output, checked at
                        elaboration against the structure
=============  =======  ====================================================

1.2 Ports
---------

The ports are listed below. The types are those of ``hrs_frame_pkg``.

===================  ===  ==================================  ==================================
port                 dir  type                                meaning
===================  ===  ==================================  ==================================
clk                  in   logic                               320 MHz clock
rst_n                in   logic                               asynchronous reset, active low
job_run              in   hrs_job_run_t [2]                   fields of each job copy
cell_dop_en          in   logic                               one advance of the Doppler path
fft_rotate_valid     in   logic                               a bin enters in this advance
fft_rotate_data      in   logic [P-1:0][63:0]                 lane l, {q, i}, natural order
fft_rotate_sb        in   hrs_dop_sb_t                        block sideband, ``first`` on bin 0
rotate_cell_valid    out  logic                               a bin leaves
rotate_cell_data     out  logic [P-1:0][63:0]                 lane l, {q, i}, rotated in TDM
rotate_cell_sb       out  hrs_dop_sb_t                        the bin's sideband, unchanged
===================  ===  ==================================  ==================================

2 Phase
=======

The phase of bin d of slot t is found by a recurrence over the bins of a
block, with no multiply by d. With the step S = t x RECIP[T] the sum is::

    A(0)        = 0
    A(d + 1)    = A(d) + S            for d + 1 != N_D / 2
    A(N_D / 2)  = -(S << (LOG2ND - 1))

so that A(d) = d_s x S, with d_s the signed bin of the datasheet. The sum
is kept modulo 2^33, because the turn phase P = rnd(A, 4 + LOG2ND) mod 2^20
reads no bit above 23 + LOG2ND <= 32. A block starts on the bin whose
sideband carries ``first``, which clears the sum and the bin count. The
sum and the bin count are reset and advance only on valid bins, so bubbles
between the bins of a block do not disturb them.

RECIP is a 13-entry constant table, entry 0 being zero. The step is zero
for plain and DDMA jobs, and also for a TDM job with T outside 1 to 12,
which the job sequencer rejects, so no such T reaches the table's other
entries. S = t x RECIP[T] is the only product of the phase path, a 4 x 25
bit multiply once per bin.

The turn phase goes to ``hrs_sincos``, the generator of the Harar-RSP
Numeric Format, section 3, which gives (c, s) 20 advances later.

3 Rotation
==========

Each lane is turned by ``hrs_rotate`` of the range processor, whose
products are split into 17 x 10-bit parts over three pipeline stages, and
the result is then saturated::

    Y_i = sat(rnd(X_i c + X_q s, 16), 32)
    Y_q = sat(rnd(X_q c - X_i s, 16), 32)

The rotation runs with 33-bit words, one guard bit above the 32-bit input,
because a full-scale word turned by 45 degrees needs 33 bits before the
saturation. The saturation is symmetric, to -(2^31 - 1) and 2^31 - 1, as
sat of the Numeric Format. A Doppler FFT output is below 2^30.5 in
magnitude, so the saturation acts only on words that no legal job makes.

A plain or DDMA bin takes (c, s) = (2^16, 0) in place of the generator's
output and skips the saturation, so its words leave bit for bit as they
entered, for every 32-bit input. The generator's own value at phase 0 is
(65536, 1), which is not exact, so slot 0 of a TDM job is changed by it as
the datasheet specifies, while plain and DDMA words are not.

4 Pipeline
==========

The stages are listed below, counted in advances from the input. Bins,
bubbles and sidebands move through every stage together.

=========  ===================================================================
stage      work
=========  ===================================================================
1          input registers, RECIP[T] and LOG2ND of the bin's copy
2          step S = t x RECIP[T]
3          jump -(S << (LOG2ND - 1)) and the bin of the jump
4          sum A(d)
5          turn phase P, rounding by 4 + LOG2ND bits
6 to 25    ``hrs_sincos``
26         (c, s) of TDM bins or (2^16, 0), registered
27 to 29   ``hrs_rotate``, products, sums and rounding
30         saturation or pass-through, output registers
=========  ===================================================================

The mode selection of stage 26 is registered, because its fan-out into the
multipliers of every lane would otherwise sit in front of the products.
The words wait in a delay line of flops from stage 1 to stage 26, and the
sideband with a TDM flag from stage 1 to stage 30. Only the valid flags,
the phase sum and the bin count are reset, and the data and sideband
registers carry no reset, because the cell buffer reads them only with a
valid bin.

The unit alone was synthesized at the slow corner against the 3.125 ns
clock by ``make synth-unit UNIT=hrs_tdm_rotate DESIGN_F=rtl/hrs_frame.f``
with the PARAMS given below. Its results are listed below.

==============  ==============  ===========  ========  =========  ===========
PARAMS          slack, layout   slack,       failing   cells      area (um2)
                estimate (ps)   ideal (ps)   ends
==============  ==============  ===========  ========  =========  ===========
N_LANES=2       42              44.0         0         32,917     4,818
N_LANES=1       52              1.9          0         21,809     3,202
==============  ==============  ===========  ========  =========  ===========

The worst path of both runs starts at the registered (c, s) and ends in
the first product stage of ``hrs_rotate``, where each trig bit drives the
partial products of both words of a lane.

5 Checker
=========

``hrs_tdm_rotate_checker`` is bound to every instance. It keeps a delay
line of ``LATENCY`` advances of the inputs and asserts that the output
valid equals the input valid ``LATENCY`` advances earlier, that every
output bin carries the sideband it entered with, that the words of a plain
or DDMA bin leave unchanged, that the outputs change only in an advance,
that the output valid is low in reset and that no block reaches a bin
count of N_D.

6 Verification
==============

The unit tests are listed below. The expected words come from
``dv/unit/frame/rotate/rotate_ref.py``, which applies the datasheet's
formulas with the sincos of the range model and checks its RECIP table
against rnd_away(2^24 / T).

======================  ==============================================================
test                    cases
======================  ==============================================================
rotate_large            P = 2, TDM jobs of every T from 1 to 12 at N_D = 16, 512 and
                        one size between, plain and DDMA jobs at N_D = 16 and 512,
                        words in the FFT's range, at full scale and at the ends,
                        10 % enable stalls and 5 % bubbles
rotate_small            the same with P = 1
rotate_large_stall      P = 2, 40 short jobs of every mode, 60 % stalls, 30 % bubbles
                        and a reset with bins in flight every 397 bins
rotate_small_stall      the same with P = 1
======================  ==============================================================

The testbench checks every output bin against the reference, its sideband
and its latency in advances, drops the bins in flight at a reset and
restarts at the next block.
