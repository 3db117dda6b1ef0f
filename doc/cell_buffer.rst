.. ----------------------------------------------------------------------------
.. cell_buffer.rst : Doppler cell buffer datasheet
.. ----------------------------------------------------------------------------

=======================
Harar-RSP Cell Buffer
=======================

1 Design
========

The cell buffer (``hrs_cell_buffer``) sits between the Doppler FFT and the
cube writer of the frame processor. It collects the FFT output of one range
bin (a row) in one of two row halves and hands each complete row to the cube
writer as a stream of 256-bit beats in the order of the Frame Processor
Interface Datasheet, section 4: the row header, the cells in cell order and
the power row.

The FFT gives a row as C / P blocks, one per channel group g, each of N_D
bins in natural order with P lanes (channels gP to gP + P - 1). The buffer
writes every bin into the half that the row owns, keeps the row peak, and
adds the P power terms of each bin into a per-cell accumulator. When the
last block of the row is written, every accumulated sum S_d is final and is
turned into its 32-bit power word, which is stored beside the cells. The
half is then complete and the read side may start it.

A row is written into one half and read from it in whole. The halves are
taken in turn, so rows leave in the order they were written. While one half
is read, the other is filled. The Doppler path stops (``cell_dop_en`` low)
only when both halves hold a row that has not left yet, and the stream to
the cube writer stops only on ``write_cell_ready``.

In this release every job is plain, so a row has V = C virtual channels and
a cell has C words.

1.1 Parameters
--------------

The parameters are listed below.

=============  =======  ===============================================
parameter      default  meaning
=============  =======  ===============================================
N_CHANNELS     16       receive channels C, 16 (large) or 4 (small)
N_LANES        2        lanes P of the Doppler FFT, 2 (large) or 1 (small)
=============  =======  ===============================================

C must be a multiple of 4 and of P.

1.2 Ports
---------

The ports are listed below. The types are those of ``hrs_frame_pkg``.

===================  ===  =======================  ==========================================
port                 dir  type                     meaning
===================  ===  =======================  ==========================================
clk                  in   logic                    320 MHz clock
rst_n                in   logic                    asynchronous reset, active low
job_run              in   hrs_job_run_t [2]        fields of each job copy
cell_dop_en          out  logic                    one advance of the Doppler path
fft_cell_valid       in   logic                    a bin leaves the FFT
fft_cell_data        in   [P-1:0][63:0]            lane l is channel gP + l, {q, i}
fft_cell_sb          in   hrs_dop_sb_t             block sideband
cell_write_valid     out  logic                    one output beat
cell_write_data      out  logic [255:0]            the beat, as written to memory
cell_write_tag       out  hrs_write_tag_t          kind, copy, row, last flags
write_cell_ready     in   logic                    the cube writer takes the beat
===================  ===  =======================  ==========================================

A bin is taken in a cycle with ``cell_dop_en`` and ``fft_cell_valid`` both
high, because the FFT output register only changes on an advance.

2 Write Side
============

2.1 Row halves
--------------

Each half holds up to 512 x C words of 2 x 32 bits (W_DOUT) in four banks.
Word v of cell d is in bank v mod 4 at address d C / 4 + floor(v / 4), so
one read of the
four banks at address k gives cell beat k, and the P words of one bin, which
belong to consecutive channels gP + l, fall into P different banks. Each
bank is a one-port RAM (``hrs_ram_sp``), which the half's owner drives
alone: the write side while the row is written, the read side while it is
read.

The row halves and the other RAMs are listed below, with the tiling that
``hrs_ram_sp`` and ``hrs_ram_1r1w`` choose.

===========  =============  ===================  ==========================
build        memory         depth x width        macros
===========  =============  ===================  ==========================
large        cell bank      2048 x 64, 8 banks   8 x 2 of 256x32 each
large        power row      64 x 256, 2 halves   1 x 13 of 64x20 each
large        accumulator    512 x 72             4 x 2 of 128x64 (1R1W)
small        cell bank      512 x 64, 8 banks    2 x 2 of 256x32 each
small        power row      64 x 256, 2 halves   1 x 13 of 64x20 each
small        accumulator    512 x 72             4 x 2 of 128x64 (1R1W)
===========  =============  ===================  ==========================

The wrappers pick the tiling of least area. For the large cell banks the
2048x39 shape would take two macros a bank for 22 % more area, against 16
of 256x32. The wrapper has no override of its choice, so the large build
holds 128 cell-bank macros and the small build 32.

2.2 Row ownership and flow control
----------------------------------

The write side fills the half named by its own pointer. The bin that carries
``row_last`` and ``last`` ends the row. In that cycle the half is marked busy
and the pointer moves to the other half. The read side releases a busy half
in the clock in which it issues the read of its last power beat.
``cell_dop_en`` is a register, set to the complement of "both halves busy"
as it will be in the next cycle, so a bin is never taken into a busy half.

The block sideband is kept per half at the first bin of the row's first
block (``vgroup`` = 0): copy, row, log2n, exponent, read error and job last.
The blocks of a row must come in group order with one copy, one row and one
size. The bound checker asserts this, and the unit does not repair a row
that breaks it.

2.3 Write pipeline
------------------

The write pipeline runs on every clock, not on ``cell_dop_en``, because every
bin it holds has already been taken. Its registers and the step made in the
clock each holds are listed below.

=====  ==================================  ===================================
stage  register holds                      step in that clock
=====  ==================================  ===================================
s0     the bin taken, and the cell RAM     cell RAM write
       port registers with the bank and
       address of each lane
s1     partial products of every           accumulator read
       component square (xh^2, xl^2 and
       xh xl in two slices of xl), the
       component magnitudes
s2     the partial products of I and Q
       of each lane summed, lane peaks
s3     I^2 + Q^2 of each lane, bin peak,
       accumulator word
s4     low half of the bin's power
       term and its carry, high half of
       each lane's I^2 + Q^2, running row
       peak
s5     low half of the power sum and its
       carry, high half of the power term
s6     power sum                           accumulator write
s7     bit length of the sum (last block)
s8     power word
s9     power beat of eight cells           power RAM write, row complete
                                           after the last
=====  ==================================  ===================================

The sum of cell d is read in s1 and written back in s6, five clocks later.
The next access to cell d comes at least N_D >= 16 bins later, so the
read-modify-write needs no bypass. The first block of a row does not read
the accumulator and starts from zero. The lane terms are added in two
halves at bit 36, the low halves in s4 and the high halves with the low
carry in s5, and the 72-bit sum is split over s5 and s6 at the same bit.
I^2 + Q^2 is formed from sums of the partial products of both components,
so that no clock holds a carry chain longer than about 64 bits.

2.4 Power word
--------------

The sum S_d is exact and 72 bits wide (W_POWER_SUM). For plain rows it
stays below 2^67, because each component is at most 2^31 in magnitude. The
power word is formed as
in the interface datasheet, section 3.5, with BAND = 0: PE = bitlen(S_d) -
22 and PM = S_d >> PE for S_d >= 2^22, else PE = 0 and PM = S_d.

3 Read Side
===========

3.1 Row order
-------------

The read side takes the halves in the same turn as the write side and waits
until the half it names is complete, that is until the last power beat of
the row has been written from s9. It then sends the beats below and releases
the half in the clock in which it issues the read of the last power beat.

===========  ===================  ================  ===================
beats        content              region_last       job_last
===========  ===================  ================  ===================
1            row header           0                 0
N_D C / 4    cells, beat k        on the last cell  0
N_D / 8      power, beat j        on the last beat  on the last beat of a
                                                    row with ``job_last``
===========  ===================  ================  ===================

Cell beat k holds cell floor(4k / C), words 4k mod C to 4k mod C + 3, word j
of the beat at bits 64j + 63 to 64j with I in the low half and Q in the high
half, each sign-extended from W_DOUT to 32 bits (no change while both are
32). Power beat j holds the power words of cells 8j to 8j + 7, cell 8j + i
at bits 32i + 31 to 32i.

3.2 Row header
--------------

The header beat is built from ``job_run[copy]`` of the row's copy and from
the sideband and peak kept for the half, as the interface datasheet, section
4.1, gives. The fields and their sources are listed below.

=====  ==========  ===========================================================
word   bits        source
=====  ==========  ===========================================================
0      31:0        ``frame``
1      15:0        ``id``
1      31:16       sideband ``row``
2      10:0        ``bin_first`` + ``bin_offset`` + row, modulo 2^11
3      7:0         sideband exponent when the row peak is above 0, else 0
3      11:8        ``log2nd``
3      13:12       ``mode``
3      19:16       ``slots``
3      22:20       ``log2b``
4      31:0        row peak
5      15:0        ``missing``
6      0           sideband ``read_error``
6      1           ``all_missing``
=====  ==========  ===========================================================

The sideband exponent is the FFT's output exponent, E_f - n_b + R_D, so it
is E_row of section 3.4 of the interface datasheet when the row peak is
above 0.

3.3 Output queue
----------------

Every cell RAM pin is driven from a port register, which the read side
loads in the clock it issues a read, so the data of a read issued in clock
t is formatted in clock t + 2 and pushed into the four-entry output queue
(``hrs_fifo``). The power RAM read waits one clock for the same reason. A
read is issued only when the queue has room for it, counting every read in
flight. The queue's head drives ``cell_write_valid``, ``cell_write_data``
and ``cell_write_tag``. Beats therefore leave at one a clock while
``write_cell_ready`` is high, and a row takes 1 + N_D C / 4 + N_D / 8 beats
against N_D C / P bins to fill it.

3.4 Timing
----------

Synthesis of the unit alone at the slow corner, with the constraints of a
unit run on its own, gave the results below (``make synth-unit
UNIT=hrs_cell_buffer DESIGN_F=rtl/hrs_frame.f PARAMS="N_CHANNELS=16
N_LANES=2"`` and the same with ``PARAMS="N_CHANNELS=4 N_LANES=1"``). The
memory macros are counted in neither cells nor registers.

=========================================  ========  ==============  ==============
figure                                     target    large build     small build
=========================================  ========  ==============  ==============
worst slack at 3.125 ns, estimate          >= 0      +432 ps         +488 ps
worst slack, ideal-clock report            >= 0      +260.9 ps       +336.7 ps
cells / registers                          --        23,797 / 5,221  18,080 / 4,643
=========================================  ========  ==============  ==============

4 Verification
==============

4.1 Bound checker
-----------------

The bound checker ``hrs_cell_buffer_checker`` asserts the properties below.

=========================  ==================================================
property                   meaning
=========================  ==================================================
half ownership             no cell or power write into a half that the read
                           side owns
busy half                  no bin taken while the write half is busy, and
                           ``cell_dop_en`` low only with both halves busy
row blocks                 the blocks of a row come in group order with the
                           row's copy, row, size, exponent and flags,
                           ``row_last`` marks group C / P - 1, and N_D
                           matches ``job_run[copy]``
complete before read       the read side starts a half only once the
                           checker has counted N_D C cell writes and N_D / 8
                           power writes into it
row order                  each header leaves for the oldest completed row,
                           and every beat of a row carries its copy and row
stream                     a beat held by ``write_cell_ready`` low keeps its
                           data and tag, and the beats of a row come in the
                           order, number and flags of section 3.1
=========================  ==================================================

4.2 Unit tests
--------------

The unit tests are declared in ``dv/unit/frame/cell/cell.mk`` and run on
both simulators. ``cell_ref.py`` is written from the interface datasheet,
sections 3.4 to 4.2, and gives the stimulus and every expected beat. Each
test runs eight jobs or more on both copies, with every N_D from 16 to 512,
and rows of random words, full-scale words (every component at 2^31 - 1 in
magnitude in every channel, so the power sums exceed 2^32), zero rows,
small words (power below 2^22) and words of random bit length. The tests
are listed below.

===================  ===========================================================
test                 stimulus
===================  ===========================================================
cell_large           large build, random bin gaps, ready high 70 % of clocks
cell_small           the same on the small build
cell_stall_large     large build, no bin gaps, ready high 20 % of clocks, so
                     both halves fill and the Doppler path must stop for at
                     least 1,000 clocks
cell_stall_small     the same on the small build
===================  ===========================================================

The testbench compares every beat's data and tag with the reference. Five
deliberate test bugs, each applied to a copy of the tree and not kept as a
test, were each caught: the row exponent kept on a zero row, swapped lanes
in the bank choice, an accumulator not cleared by a row's first block, a
row peak carried over from the row before (all by the beat comparison) and
``cell_dop_en`` taken from the current busy flags instead of the next ones
(by the checker).
