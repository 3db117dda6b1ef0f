.. ----------------------------------------------------------------------------
.. fft.rst : FFT engine hrs_fft datasheet
.. ----------------------------------------------------------------------------

======================
Harar-RSP FFT Engine
======================

:Release: 1.2

1 Design
========

``hrs_fft`` is a streaming radix-2^2 single-path delay-feedback (SDF) FFT
with decimation in frequency. P lanes (``N_LANES``) run in lockstep through
one set of stages and share the control, the twiddle tables and the block
exponent. The engine takes one sample per lane on every advance (a clock
with ``be_en`` high) and gives one output sample per lane on every advance,
in natural bin order. Its arithmetic is the Harar-RSP Numeric Format,
section 5, which this document does not repeat.

The block is instantiated three times in the range processor and once in
the frame processor. The instances are listed below.

=========  =========  ==========  ======  =======  ==============  ===================
engine     INVERSE    FIXED       W_IN    W_OUT    sizes n         output scaling
=========  =========  ==========  ======  =======  ==============  ===================
A          0          0           22      22       8 to LOG2_NMAX  block floating point
B          1          0           22      22       8 to LOG2_NMAX  block floating point
C          0          1           29      32       8 to LOG2_NMAX  fixed, R_C bits
D          0          1           25      32       4 to 9          fixed, R_D = 2 bits
=========  =========  ==========  ======  =======  ==============  ===================

Engine D is the Doppler FFT of the frame processor (Harar-RSP Frame
Processor Interface Datasheet, section 3.3), with P = N_LANES of its build.
The run-time size N = 2^n, n = ``LOG2_NMIN`` to ``LOG2_NMAX``, is taken from the
``log2n`` field of each block's sideband. Every block enters at the first
stage. The stages of span N and above pass a block of size N through as a
plain delay, so every size has the latency of N_MAX through the stages and
only the reorder buffer's latency depends on N. Each sample carries its
valid flag, its first flag and the size of its block as tags, and every
stage, twiddle multiplier and the reorder buffer work on the size of the
sample's own block. Blocks of different sizes therefore follow each other
without a drain, several small blocks can be inside one long delay line at
once, and a smaller block only has to keep the gap of section 4.

2 Ports and Parameters
======================

The parameters are listed below.

=============  ===============  ==============================================
parameter      default          meaning
=============  ===============  ==============================================
N_LANES        2                lanes P, 1 or 2
LOG2_NMAX      11               largest size, 11 (large build), 10 (small
                                build) or 9 (engine D)
LOG2_NMIN      8                smallest size, 8 (``hrs_pkg::MIN_LOG2N``) or
                                4 (engine D), at least 2
W_IN           22               input width of I and of Q
W_OUT          22               output width of I and of Q
INVERSE        0                1 for the inverse transform (conjugate
                                twiddles, +j)
FIXED          0                0 for block floating point, 1 for fixed mode
SB_T           hrs_block_sb_t   type of the block sideband
=============  ===============  ==============================================

The ports are listed below. Each lane is packed as ``{q, i}`` with I in the
low half.

==============  =====  ==================================  =================================
port            dir    type                                meaning
==============  =====  ==================================  =================================
clk             in     logic                               320 MHz clock
rst_n           in     logic                               asynchronous reset, active low
be_en           in     logic                               back-end enable, one advance
fft_in_valid    in     logic                               a sample moves in this advance
fft_in_data     in     [N_LANES-1:0][2*W_IN-1:0]           input sample per lane
fft_in_sb       in     SB_T                                input block sideband
fft_out_valid   out    logic                               output sample valid
fft_out_data    out    [N_LANES-1:0][2*W_OUT-1:0]          output bin per lane
fft_out_sb      out    SB_T                                output block sideband
fft_empty       out    logic                               no sample of any block inside
==============  =====  ==================================  =================================

The sideband type must be a packed struct with the fields ``first``,
``last``, ``log2n`` (4 bits) and ``exponent`` (8 bits, signed). The engine
uses only these and carries every other field through unchanged. The range
engines take ``hrs_pkg::hrs_block_sb_t`` and engine D takes
``hrs_frame_pkg::hrs_dop_sb_t``.

The sideband is a type parameter because every tool of the flow accepts
one in a module's ports: lint in Verilator and slang, both simulators, the
synthesis lint (``make elab`` on the range processor, and engine D on its
own) and synthesis. Synthesis of engine D with P = 2 alone, through a
wrapper module that is not kept, at the slow corner with the unit
constraints of ``make synth-unit``, met 3.125 ns with +377 ps (estimate)
and +461 ps (ideal clock). A bind statement that passes a type parameter on to a checker is
refused by slang, so the bound checker takes the four named fields and the
rest of the sideband as a bit vector of ``$bits(SB_T)``, which the engine
forms for it. A sideband of plain bits with separate ports for the four
fields would have changed the ports of every range instance, so it was not
taken.

3 Structure
===========

3.1 Pipeline
------------

Every element of the pipeline below advances on every advance, whether or
not it holds a sample. A stage of span M holds an M-word feedback delay. In
the first M samples of each 2M group it fills the delay and sends on what
the delay gives back. In the next M samples it adds and subtracts against
the delay, sends the sum and stores the difference. Each stage output is
registered, so a stage delays its stream by M + 1 advances.

The physical pipeline of the large build is listed below, in stream order.
The small build starts at the span-512 stage.

=======  =======  ==========  ===========  ==========  ====================
element  span M   butterfly   -j (+j)      twiddle     word width (A and B)
=======  =======  ==========  ===========  ==========  ====================
0        1024     radix-2     no           after       23
1        512      BF2I        no           no          24
2        256      BF2II       second half  after       25
3        128      BF2I        no           no          26
4        64       BF2II       second half  after       27
5        32       BF2I        no           no          28
6        16       BF2II       second half  after       29
7        8        BF2I        no           no          30
8        4        BF2II       second half  after       31
9        2        BF2I        no           no          32
10       1        BF2II       second half  no          33
=======  =======  ==========  ===========  ==========  ====================

Word widths follow the Numeric Format, section 5.3. Engine C starts from 30
bits (input sign-extended by one guard bit), so its words are 8 bits wider.
A twiddle product keeps the width of its stage.

The twiddle multiplier after a span-M stage forms the exponent t(h + 2g)
from the position p = 2Mh + Mg + t of each sample within its 4M group, and
reads the table at index t(h + 2g) N_MAX / 4M. After the leading radix-2
stage the position has no h bit, which gives the radix-2 twiddle t g.

The butterfly forms both the plain and the turned (-j or +j) sums and
differences of its two operands. The position bits, which reach every bit
of the stage, then choose among finished results and never feed a carry
chain.

3.2 Stages per size
-------------------

A valid sample runs the butterfly of a span-M stage when its block is
longer than M, and the twiddle multiplier after that stage uses the
exponent t(h + 2g) under the same condition. Otherwise the stage keeps its
fill path for the sample, writes it into the delay and sends on what the
delay gives back M advances later, and the twiddle multiplier uses
exponent zero, which returns the sample unchanged (section 3.4). A block of
size N therefore passes the stages of span N and above unchanged except for
the sign extension to each stage's output width, and runs its butterflies
from the span-N/2 stage on. The stages used for each size in the large
build are listed below. The small build has the same rows for n = 8 to 10,
without the span-1,024 stage.

====  ===================  =================================  ===============
n     passed through       butterflies                        twiddles in use
====  ===================  =================================  ===============
11    none                 radix-2, then five pairs           5
10    1024                 five pairs                         4
9     1024, 512            radix-2, then four pairs           4
8     1024 to 256          four pairs                         3
====  ===================  =================================  ===============

For n = 9 the span-256 stage is a BF2II stage whose h bit is always zero
inside a 512-sample block. It therefore acts as a plain radix-2 butterfly,
and the twiddle multiplier after it applies t g with table step N_MAX / 512,
which is the radix-2 twiddle of the Numeric Format, section 5.1.

Engine D starts at the span-256 stage, a leading radix-2 stage with a
twiddle multiplier after it like the span-1024 stage of the large build,
and ends at span 1. A block of 2^n points, n = 4 to 9, passes the stages of
span 2^n and above, runs a radix-2 stage first for odd n, and uses
(n - 1) / 2 twiddle multipliers (rounded down), which is one for n = 4.

Invalid samples also keep the fill path, so the differences stored in a
block's last group leave the delay in their own positions whatever follows
the block.

3.3 Twiddle table
-----------------

``hrs_fft_twiddle_rom`` holds one octant (257 entries) of the cosine and
sine table for N_MAX = 2048 and folds the rest by symmetry. A small build
reads every second entry. The generator ``scripts/gen_fft_twiddle.py``
rebuilds every entry of every table from 2^8 to 2^11 from the folded octant
and stops if any value differs from the formula of the Numeric Format,
section 5.2. The ROM takes two advances, an octant lookup and a quadrant
rotation. Its output register is kept in 4P copies, one for each half of
every sample component, so that no table bit drives more than one partial
product.

3.4 Twiddle multiplier
----------------------

``hrs_fft_twiddle_mult`` takes seven advances. The steps are listed below.

========  =============================================================
advance   step
========  =============================================================
1         table index from the sample position, zero for a block that
          the stage before passed through
2, 3      ROM lookup and quadrant rotation
4         sixteen partial products per lane, each sample half (signed
          upper and unsigned lower W/2 bits) times each table half
          (signed bits 17 to 9, unsigned bits 8 to 0)
5         for each output component, the partial products of one
          weight summed over the two terms of rot_neg (forward) or
          rot_pos (inverse), the rounding constant with the lowest
          weight
6         upper and lower sample weights joined
7         whole sum, 16 fraction bits dropped
========  =============================================================

All sums are exact, so the result has the same bits as a full product
followed by a rounding add. No advance holds a carry chain much longer than
half the product. The sample is held in two copies in advance 3, one for
the cosine and one for the sine products.

An exponent of zero reads (2^16, 0), which returns the sample unchanged, so
no bypass is needed.

3.5 Reorder and output scaling
------------------------------

The sample at the chain output is the last of its block when it is valid
and its position, counted from its first flag, is N - 1 for the size in its
tag. The reorder buffer writes the sample at stream position p to address
bitrev_n(p), with n from the sample's own tag, through one register stage
ahead of the RAM. It reads addresses 0 to N-1 in order, with the size of
the block being read. It has two banks, and each block takes the other
bank. Reading starts on the advance after the last write, so a bank is
free again exactly one block later. Back-to-back blocks then never write
and read the same one-port bank in one advance.

If a block of N2 followed a block of N1 > N2 directly, its last write would
come N1 - N2 advances before the last read of the N1 block, and its own
read would start too early. It therefore keeps the gap of section 4.

In block floating point mode the peak max(abs(I), abs(Q)) is taken over
every lane and every sample while the block is written, because the lanes
share one sideband exponent. The peak tree is pipelined, one comparison
level per advance. The shift r is stored per bank. The read data waits
``clog2(2P) + 1`` advances so that it meets the shift of its own block, then
passes a registered barrel shifter and a registered rounding add.

In fixed mode the result is rounded and saturated before the reorder
buffer, in two advances, so the buffer holds W_OUT-bit words.

4 Latency
=========

The latency is counted in advances, from the advance that moves sample 0
of a block in to the advance that moves bin 0 of that block out. It is fixed
for each size and build, and a block leaves in N consecutive advances. With
T the number of twiddle multipliers in the chain (5 in the large build, 4 in
the small one and in engine D)::

    L(n) = N + (N_MAX - 1) + LOG2_NMAX + 7T + C

with C = 10 for block floating point with P = 2, C = 9 for block floating
point with P = 1, and C = 7 for fixed mode. The measured values are listed
below. They are printed by the testbench of ``make test TESTS="fft_fwd_large
fft_fixed_large fft_fwd_small fft_fixed_small"``.

====  ============  ============  ============  ============
n     A, B large    A, B small    C large       C small
====  ============  ============  ============  ============
8     2359          1326          2356          1324
9     2615          1582          2612          1580
10    3127          2094          3124          2092
11    4151          --            4148          --
====  ============  ============  ============  ============

Because only the term N depends on the size, a block of N2 that follows a
block of N1 > N2 must enter at least N1 - N2 idle advances after the last
sample of the N1 block. A block of equal or larger size may follow with no
gap, and the gap rule holds between consecutive blocks only. At the back
end's input the three engines add up to 3 (N1 - N2) (Harar-RSP
Architecture, section 3).

Engine D has the latencies below in both builds, printed by the testbench
of ``make test TESTS="fft_doppler_large fft_doppler_small"``.

====  ====  ====  ====  ====  ====  ====
n     4     5     6     7     8     9
====  ====  ====  ====  ====  ====  ====
D     571   587   619   683   811   1067
====  ====  ====  ====  ====  ====  ====

A block of 256 samples is inside an engine for L(8) + 255 advances, so up
to 11 blocks (large build) or 7 blocks (small build) are inside one engine
at once. A block of 16 samples is inside engine D for L(4) + 15 advances,
so up to 37 are inside at once. The sideband queue holds the next power of
two at or above that count, and at least 16 entries, so engine D's queue
has 64.

5 Memories
==========

A delay line whose array exceeds 4,096 bits is placed in ``hrs_ram_sp``.
Every sample in a delay line carries its tags: valid, first and a size
code n - ``LOG2_NMIN`` of two bits in the range engines and three bits in
engine D. Because a delay line needs a read and a write on
every advance, the RAM word holds two samples with their tags. Even
advances read a word and odd advances write the pair of the last two
advances back to the same address. The read word is unpacked through one
output flop, which takes the first sample on the odd advance and the second
from the still-held RAM output on the next one. With the RAM's own output
register this adds two advances, so the RAM rotates over M/2 - 1 of its M/2
words. Smaller delay lines are shift registers. The pointer and the output
select have their own phase flops, which synthesis keeps apart.

The RAMs of each engine are listed below. The macro tiling is the one that
``hrs_ram_sp`` chooses (rows x columns of the macro named).

=======  ============  ======================  ==========================
engine   memory        depth x width           macros
=======  ============  ======================  ==========================
A, B L   span 1024     512 x 192               2 x 6 of 256x32
A, B L   span 512      256 x 200               4 x 8 of 64x25
A, B L   span 256      128 x 208               2 x 10 of 64x21
A, B L   span 128      64 x 216                1 x 10 of 64x22
A, B L   span 64       32 x 224                1 x 5 of 32x46
A, B L   reorder       2 banks 2048 x 132      8 x 4 of 256x34 each
C L      span 1024     512 x 256               2 x 8 of 256x32
C L      span 512      256 x 264               4 x 12 of 64x22
C L      span 256      128 x 272               2 x 13 of 64x21
C L      span 128      64 x 280                1 x 10 of 64x28
C L      span 64       32 x 288                1 x 7 of 32x46
C L      span 32       16 x 296                1 x 7 of 32x46
C L      reorder       2 banks 2048 x 128      8 x 4 of 256x32 each
A, B S   span 512      256 x 100               4 x 4 of 64x25
A, B S   span 256      128 x 104               2 x 5 of 64x21
A, B S   span 128      64 x 108                1 x 5 of 64x22
A, B S   reorder       2 banks 1024 x 64       4 x 2 of 256x32 each
C S      span 512      256 x 132               4 x 6 of 64x22
C S      span 256      128 x 136               4 x 3 of 32x46
C S      span 128      64 x 140                1 x 5 of 64x28
C S      span 64       32 x 144                1 x 4 of 32x46
C S      reorder       2 banks 1024 x 64       4 x 2 of 256x32 each
D L      span 256      128 x 226               4 x 5 of 32x46
D L      span 128      64 x 234                1 x 12 of 64x20
D L      span 64       32 x 242                1 x 6 of 32x46
D L      reorder       2 banks 512 x 128       2 x 4 of 256x32 each
D S      span 256      128 x 118               2 x 6 of 64x20
D S      span 128      64 x 122                1 x 5 of 64x25
D S      reorder       2 banks 512 x 64        2 x 2 of 256x32 each
=======  ============  ======================  ==========================

The remaining shift-register delay lines hold 7,536 bits (A, B large),
4,816 bits (C large), 7,352 bits (A, B small), 4,776 bits (C small),
8,103 bits (D large) and 8,241 bits (D small), tags included. The block
sidebands wait in a 16-entry ``hrs_fifo``, 64 entries in engine D
(section 4).

6 Stall and Flush
=================

Every register of the engine has ``be_en`` in its enable, and every RAM is
accessed only in an advance, so a clock with ``be_en`` low changes nothing.
A RAM holds its read data until its next read, which covers stalls between
the read and the use of a word.

The pipeline advances on every advance whether or not a sample is valid.
A block followed by idle advances therefore leaves completely and without a
bubble. Valid, first and the size code travel with every sample through
every register stage and delay line, so any number of blocks may be inside
one delay line. Tag registers are reset. RAM contents are not, so each RAM
delay line reads its tags back as zero until it has written every word of
its rotation once after reset.

``fft_empty`` is high when the sideband queue is empty. A block enters the
queue with its first sample and leaves it when its last bin is loaded into
the output register. A size change needs no drain, only the gap of
section 4.

7 Exponent
==========

The output sideband carries the input sideband of its block, with first and
last regenerated and the exponent replaced as below.

==========================  ===========================================
engine                      output exponent
==========================  ===========================================
A (forward, BFP)            e_in + r
B (inverse, BFP)            e_in + r - n
C (fixed)                   e_in + R_C, R_C = W_IN + LOG2_NMAX - W_OUT
==========================  ===========================================

The shift r = bitlen(pk) - 20 for a block peak pk > 0, and 0 for an all-zero
block. It may be negative.

The exponent is an 8-bit signed value (W_EXP), and its range follows from
the chain. Engines A and C take the chirp exponent -L with
L = 20 - bitlen(pk) over samples below 2^17, so -20 to -3 (Numeric Format,
sections 2.3 and 7). The peak pk of engine A or B is a magnitude of a
W_FULL-bit word, so 1 <= bitlen(pk) <= W_FULL and r lies in -19 to
W_FULL - 20 (13 in the large build, 12 in the small). Engine B takes engine
A's output exponent, because the deskew and step 3 keep it (Numeric Format,
section 6). The ranges are listed below.

========  ===============  ===============  ===============
engine    input            output, large    output, small
========  ===============  ===============  ===============
A         -20 to -3        -39 to 10        -39 to 9
B         A's output       -69 to 15        -68 to 13
C         -20 to -3        -12 to 5         -13 to 4
========  ===============  ===============  ===============

Every exponent of the chain lies within -69 to 15, which leaves 59 values
below and 112 above the 8-bit range, so W_EXP stays 8 bits. The bound
checker asserts each engine's input and output range, the range of r, and
that the sum loaded into the output register equals the sum of the same
terms as integers.

Engine D takes the bin exponent E_f - n_b of the frame processor, which
the frame datasheet bounds only by its 8-bit field, and gives it back plus
R_D = 2. Its checker therefore asserts an input range of -128 to 125, so
that the output cannot wrap, in place of the ranges of the table.

8 Verification
==============

The tests are declared in ``dv/unit/fft/fft.mk`` and run on both simulators
from random state with the bound checker ``hrs_fft_checker``. The vector
generator writes impulses, tones on and between bins, full-scale random
data, the normalized (1+j) block at 0.9 of full scale and its rotations,
small random blocks and zero blocks. Input exponents are drawn from the
engine's input range of section 7, ends included, and the other sideband
fields from one random word per block, which must come out unchanged. The
test groups are listed below.

==============================  ============================================
tests                           stimulus
==============================  ============================================
fft_fwd, fft_inv, fft_fixed     every size in rising order, every kind,
                                random stalls, back-to-back blocks and
                                random gaps
fft_sizes                       sizes 11, 8, 10, 9, 11, 8 (large) and 10, 8,
                                9, 10, 8 (small), each change after a drain
fft_mixed_fwd, _inv, _fixed     mixed sizes at exactly the least gap, every
                                fall and rise of size, N1 > N2 < N3 triples,
                                small blocks first after reset, stalls inside
                                the gaps in four of the six
fft_runs_large, _fixed_small    the largest size, then runs of 256-sample
                                blocks at the least gap, which must fill the
                                sideband queue to 11 (large) or 7 (small)
fft_mixed_random_large          mixed sizes, random gaps above the least,
                                40% stalls
fft_reset                       a reset while unchecked 256-sample blocks
                                fill every delay line, then mixed sizes
fft_doppler                     engine D, every size 16 to 512 in rising
                                order, every kind twice, inputs within
                                2^23, random stalls and gaps
fft_doppler_mixed               engine D, mixed sizes at exactly the least
                                gap
fft_doppler_runs_large          engine D, 512 points, then runs of 16-point
                                blocks at the least gap, which must fill the
                                sideband queue to 37
==============================  ============================================

Each name without a build suffix stands for its ``_large`` and ``_small``
test.

Every output word and exponent is compared with ``dv/unit/fft/fft_ref.py``,
a model written from the Numeric Format, section 5. ``check.py`` compares
the same output, scaled by 2^exponent, with ``scipy.fft`` in float64 and
fails a full-scale random block of engine A or B at 90 dB SQNR or below.
It also compares ``fft_ref.py`` with the project model
``dv/model/hrsmodel/fft.py`` on every block of the range engines. That
model holds the range engines' widths only, so engine D's blocks are not
compared with it. For engine D, ``check.py --numpy-budget`` compares every
bin, scaled back by 2^R_D, with ``numpy.fft`` and fails a block whose error
exceeds its rounding budget. The budget adds, for each rank of twiddle
products, M times the largest error of one product (half an LSB of
rounding per component plus the table's 2^-17 per component times the
sample's magnitude bound), where M is the size of the sub-transform after
that rank, and half an output LSB per component. The testbench also checks
that every block of one size has the same latency.

The checker is listed in ``rtl/hrs_checkers.f`` for the range processor and
in ``rtl/hrs_frame_checkers.f`` for engine D in the frame processor. It
asserts the stage width of every butterfly and twiddle output
for the size in each sample's tag, the input magnitude bound of engines A
and B, the normalized output range, the gap before a smaller block,
framing and a constant sideband on both sides, the exponent ranges and sums
of section 7, the sideband queue's room, and the reorder bank and read
rules. At the output of every stage and twiddle multiplier, and at the
reorder input, it asserts that each valid sample carries the size of its
block, that first marks sample 0 and that no block has a bubble.

Probes on copies of the tree, not kept as tests, showed that a gap one
advance short of N1 - N2 trips the gap assertion and, with that assertion
removed, the reorder read assertion. Unmasked RAM tags, a tag mask that a
reset does not clear (``fft_reset_large``) and an eight-entry sideband queue
(``fft_runs_large``) each fail.
