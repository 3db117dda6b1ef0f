.. ----------------------------------------------------------------------------
.. fft.rst : FFT engine hrs_fft datasheet
.. ----------------------------------------------------------------------------

======================
Harar-RSP FFT Engine
======================

1 Design
========

``hrs_fft`` is a streaming radix-2^2 single-path delay-feedback (SDF) FFT
with decimation in frequency. P lanes (``N_LANES``) run in lockstep through
one set of stages and share the control, the twiddle tables and the block
exponent. The engine takes one sample per lane on every advance (a clock
with ``be_en`` high) and gives one output sample per lane on every advance,
in natural bin order. Its arithmetic is the Harar-RSP Numeric Format,
section 5, which this document does not repeat.

The block is instantiated three times. The instances are listed below.

=========  =========  ==========  ======  =======  ===================
engine     INVERSE    FIXED       W_IN    W_OUT    output scaling
=========  =========  ==========  ======  =======  ===================
A          0          0           22      22       block floating point
B          1          0           22      22       block floating point
C          0          1           29      32       fixed, R_C bits
=========  =========  ==========  ======  =======  ===================

The run-time size N = 2^n, n = 8 to ``LOG2_NMAX``, is taken from the
``log2n`` field of each block's sideband. Smaller sizes skip the leading
stages, so every size uses the tail of one pipeline.

2 Ports and Parameters
======================

The parameters are listed below.

=============  =======  ====================================================
parameter      default  meaning
=============  =======  ====================================================
N_LANES        2        lanes P, 1 or 2
LOG2_NMAX      11       largest size, 11 (large build) or 10 (small build)
W_IN           22       input width of I and of Q
W_OUT          22       output width of I and of Q
INVERSE        0        1 for the inverse transform (conjugate twiddles, +j)
FIXED          0        0 for block floating point, 1 for fixed mode
=============  =======  ====================================================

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
fft_in_sb       in     hrs_block_sb_t                      input block sideband
fft_out_valid   out    logic                               output sample valid
fft_out_data    out    [N_LANES-1:0][2*W_OUT-1:0]          output bin per lane
fft_out_sb      out    hrs_block_sb_t                      output block sideband
fft_empty       out    logic                               no sample of any block inside
==============  =====  ==================================  =================================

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

3.2 Stages per size
-------------------

A block enters at the stage of span N/2. The stages used for each size are
listed below (large build; the small build has the same rows for n = 8 to
10).

====  ============  =================================  =========
n     entry span    butterflies                        twiddles
====  ============  =================================  =========
11    1024          radix-2, then five pairs           5
10    512           five pairs                         4
9     256           radix-2, then four pairs           4
8     128           four pairs                         3
====  ============  =================================  =========

For n = 9 the span-256 stage is a BF2II stage whose h bit is always zero
inside a 512-sample block. It therefore acts as a plain radix-2 butterfly,
and the twiddle multiplier after it applies t g with table step N_MAX / 512,
which is the radix-2 twiddle of the Numeric Format, section 5.1.

3.3 Twiddle table
-----------------

``hrs_fft_twiddle_rom`` holds one octant (257 entries) of the cosine and
sine table for N_MAX = 2048 and folds the rest by symmetry. A small build
reads every second entry. The generator ``scripts/gen_fft_twiddle.py``
rebuilds every entry of every table from 2^8 to 2^11 from the folded octant
and stops if any value differs from the formula of the Numeric Format,
section 5.2. The ROM takes two advances, an octant lookup and a quadrant
rotation.

3.4 Twiddle multiplier
----------------------

``hrs_fft_twiddle_mult`` takes six advances. The steps are listed below.

========  =====================================================
advance   step
========  =====================================================
1         table index from the sample position
2, 3      ROM lookup and quadrant rotation
4         eight partial products of up to 39 x 10 bits
5         sums and the rounding constant (rot_neg forward,
          rot_pos inverse)
6         drop 16 fraction bits
========  =====================================================

Each table value is split into a signed upper part (bits 17 to 9) and an
unsigned lower part (bits 8 to 0), as in the rotator, so that no product in
advance 4 is wider than the stage word by 10 bits. The sum in advance 5
gives the same bits as a full product followed by a rounding add.

An exponent of zero reads (2^16, 0), which returns the sample unchanged, so
no bypass is needed.

3.5 Reorder and output scaling
------------------------------

The reorder buffer writes the sample at stream position p to address
bitrev_n(p) and reads addresses 0 to N-1 in order. It has two banks, and
each block takes the other bank. Reading starts on the advance after the
last write, so a bank is free again exactly one block later. Back-to-back
blocks then never write and read the same one-port bank in one advance.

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
T = floor((n - 1) / 2) twiddle multipliers in use::

    L(n) = 2N + n + 6T + C

with C = 8 for block floating point with P = 2, C = 7 for block floating
point with P = 1, and C = 5 for fixed mode. The measured values are listed
below. They are printed by the testbench of ``make test TESTS="fft_fwd_large
fft_fixed_large fft_fwd_small"``.

====  ===============  ===============  ===============
n     A, B large       A, B small       C, both builds
====  ===============  ===============  ===============
8     546              545              543
9     1065             1064             1062
10    2090             2089             2087
11    4145             --               4142
====  ===============  ===============  ===============

5 Memories
==========

A delay line whose array exceeds 4,096 bits is placed in ``hrs_ram_sp``.
Because a delay line needs a read and a write on every advance, the RAM
word holds two samples. Even advances read a word and odd advances write
the pair collected over the last two advances back to the same address. Two
output flops unpack the word and add two advances, so the RAM rotates over
M/2 - 1 of its M/2 words. Smaller delay lines are shift registers.

The RAMs of each engine are listed below. The macro tiling is the one that
``hrs_ram_sp`` chooses (rows x columns of the macro named).

=======  ============  ======================  ==========================
engine   memory        depth x width           macros
=======  ============  ======================  ==========================
A, B L   span 1024     512 x 184               1 x 23 of 512x8
A, B L   span 512      256 x 192               1 x 6 of 256x32
A, B L   span 256      128 x 200               2 x 8 of 64x25
A, B L   span 128      64 x 208                1 x 10 of 64x21
A, B L   span 64       32 x 216                1 x 5 of 32x46
A, B L   reorder       2 banks 2048 x 132      8 x 4 of 256x34 each
C L      span 1024     512 x 248               1 x 31 of 512x8
C L      span 512      256 x 256               1 x 8 of 256x32
C L      span 256      128 x 264               2 x 12 of 64x22
C L      span 128      64 x 272                1 x 13 of 64x21
C L      span 64       32 x 280                1 x 7 of 32x46
C L      span 32       16 x 288                1 x 7 of 32x46
C L      reorder       2 banks 2048 x 128      8 x 4 of 256x32 each
A, B S   span 512      256 x 92                8 x 2 of 32x46
A, B S   span 256      128 x 96                2 x 4 of 64x25
A, B S   span 128      64 x 100                1 x 4 of 64x25
A, B S   reorder       2 banks 1024 x 66       16 x 3 of 64x22 each
C S      span 512      256 x 124               4 x 5 of 64x25
C S      span 256      128 x 128               1 x 2 of 128x64
C S      span 128      64 x 132                1 x 6 of 64x22
C S      span 64       32 x 136                1 x 3 of 32x46
C S      reorder       2 banks 1024 x 64       4 x 2 of 256x32 each
=======  ============  ======================  ==========================

The remaining shift-register delay lines hold 7,284 bits (A, B large),
4,692 bits (C large), 6,844 bits (A, B small) and 4,524 bits (C small). The
block sidebands wait in an eight-entry ``hrs_fifo``.

6 Stall and Flush
=================

Every register of the engine has ``be_en`` in its enable, and every RAM is
accessed only in an advance, so a clock with ``be_en`` low changes nothing.
A RAM holds its read data until its next read, which covers stalls between
the read and the use of a word.

The pipeline advances on every advance whether or not a sample is valid.
A block followed by idle advances therefore leaves completely and without a
bubble. Valid, first and last travel beside the data. Through a delay line
they are rebuilt from two countdowns, one for the next first and one for the
next last, because the starts of two blocks are always further apart than
the delay.

``fft_empty`` is high when the sideband FIFO is empty. A block enters the
FIFO with its first sample and leaves it when its last bin is loaded into
the output register. A block whose ``log2n`` differs from the one before
must enter only while ``fft_empty`` is high, because the entry stage and the
reorder size follow the size of the last block that entered.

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
block. It may be negative. The exponent is an 8-bit sum and wraps outside
-128 to 127.

8 Verification
==============

The tests are declared in ``dv/unit/fft/fft.mk`` and run on both simulators
from random state with the bound checker ``hrs_fft_checker``. The vector
generator writes impulses, tones on and between bins, full-scale random
data, the normalized (1+j) block at 0.9 of full scale and its rotations,
small random blocks and zero blocks, for every size, with random stalls,
back-to-back blocks and random gaps. ``fft_sizes_large`` and
``fft_sizes_small`` change the size after a drain in both directions.

Every output word and exponent is compared with ``dv/unit/fft/fft_ref.py``,
a model written from the Numeric Format, section 5. ``check.py`` compares
the same output, scaled by 2^exponent, with ``scipy.fft`` in float64 and
fails a full-scale random block of engine A or B at 90 dB SQNR or below.
It also compares ``fft_ref.py`` with the project model
``dv/model/hrsmodel/fft.py`` on every block.

The checker asserts the stage width of every butterfly and twiddle output,
the input magnitude bound of engines A and B, the normalized output range,
size changes only while empty, framing and a constant sideband on both
sides, and the sideband FIFO and reorder bank rules.
