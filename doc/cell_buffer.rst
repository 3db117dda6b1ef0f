.. ----------------------------------------------------------------------------
.. cell_buffer.rst : Doppler cell buffer datasheet
.. ----------------------------------------------------------------------------

=======================
Harar-RSP Cell Buffer
=======================

:Release: 1.2

1 Design
========

The cell buffer (``hrs_cell_buffer``) sits between the TDM rotation and the
cube writer of the frame processor. It collects the Doppler FFT output of
one range bin (a row) in one of two row halves and hands each complete row
to the cube writer as a stream of 256-bit beats in the order of the Frame
Processor Interface Datasheet, section 4: the row header, the cells in cell
order and the power row.

A row arrives as V_FFT / P blocks, each of N_D bins in natural order with P
lanes. The block of channel group g and slot t carries ``vgroup`` =
SLOT_TX[t] x C / P + g in TDM mode and g otherwise, and its lanes fill
virtual channels vgroup x P to vgroup x P + P - 1 of every bin. The blocks
of a row are framed by the sideband's ``row_first`` and ``row_last``. The
buffer writes every bin into the half that the row owns, keeps the row
peak, and adds the P power terms of each bin into the half's accumulator.

In plain and TDM mode a cell is one Doppler bin, so once the last block is
summed every cell power is final and its power word is formed in the
stream. In DDMA mode the accumulator ends with the bin powers P[m] of the
row. The band choice then reads them, picks the band of every output cell
and writes the power row. The half is complete when its power row is
written, and the read side may then start it.

A row is written into one half and read from it in whole. The halves are
taken in turn, so rows leave in the order they were written. While one half
is read, the other is filled. The Doppler path stops (``cell_dop_en`` low)
only when both halves hold a row that has not left yet, and the stream to
the cube writer stops only on ``write_cell_ready``.

The counts of each mode are those of the interface datasheet, section 2.2,
and are listed below.

=====  ===========  ========  ===============  ===========================
mode   V_FFT        V         cells N_c        cell beats, power beats
=====  ===========  ========  ===============  ===========================
plain  C            C         N_D              N_D C / 4, N_D / 8
TDM    T x C        T x C     N_D              N_D T C / 4, N_D / 8
DDMA   C            T x C     W = N_D / B      W T C / 4, ceil(W / 8)
=====  ===========  ========  ===============  ===========================

1.1 Parameters
--------------

The parameters are listed below.

=============  =======  ===============================================
parameter      default  meaning
=============  =======  ===============================================
N_CHANNELS     16       receive channels C, 16 (large) or 4 (small)
N_LANES        2        lanes P of the Doppler FFT, 2 (large) or 1 (small)
=============  =======  ===============================================

C must be a multiple of 4 and of P, and C / 4 a power of two.

1.2 Ports
---------

The ports are listed below. The types are those of ``hrs_frame_pkg``. The
bin inputs come from ``hrs_tdm_rotate`` (``rotate_cell_*`` at the top).

===================  ===  =======================  ==========================================
port                 dir  type                     meaning
===================  ===  =======================  ==========================================
clk                  in   logic                    320 MHz clock
rst_n                in   logic                    asynchronous reset, active low
job_run              in   hrs_job_run_t [2]        fields of each job copy
cell_dop_en          out  logic                    one advance of the Doppler path
fft_cell_valid       in   logic                    a bin arrives
fft_cell_data        in   [P-1:0][63:0]            lane l is virtual channel vgroup P + l,
                                                   {q, i}
fft_cell_sb          in   hrs_dop_sb_t             block sideband
cell_write_valid     out  logic                    one output beat
cell_write_data      out  logic [255:0]            the beat, as written to memory
cell_write_tag       out  hrs_write_tag_t          kind, copy, row, last flags
write_cell_ready     in   logic                    the cube writer takes the beat
===================  ===  =======================  ==========================================

A bin is taken in a cycle with ``cell_dop_en`` and ``fft_cell_valid`` both
high, because the rotation's output register only changes on an advance.

1.3 Modules
-----------

The unit is built from the modules below. Records shared between them are
in ``hrs_cell_pkg``.

=====================  ==================================================================
module                 job
=====================  ==================================================================
``hrs_cell_buffer``    halves, flow control, row sideband, cell RAMs, power RAMs
``hrs_cell_power``     squares, accumulators, row peak, power words of plain and TDM rows
``hrs_cell_band``      DDMA band choice and the power row of a DDMA row
``hrs_cell_read``      read order, BAND fetch, row header, beat formatting, output queue
=====================  ==================================================================

2 Write Side
============

2.1 Row halves
--------------

Each half holds up to 512 x C words of 2 x 32 bits (W_DOUT) in four banks.
Word v of bin d is in bank v mod 4 at address d V_FFT / 4 + floor(v / 4).
In plain and TDM mode a bin is a cell, so one read of the four banks at
address k gives cell beat k. In DDMA mode the half holds the FFT output as
it comes, and the read side gathers each output cell from it. The P
words of one bin are consecutive virtual channels, so they fall into P
different banks. A block of vgroup g starts at address floor(gP / 4) and
steps by V_FFT / 4 from bin to bin, so the write address is a running sum
with no multiplier. Each bank is a one-port RAM (``hrs_ram_sp``), which the
half's owner drives alone: the write side while the row is written, the
read side while it is read.

The memories and their tiling by ``hrs_ram_sp`` and ``hrs_ram_1r1w`` are
listed below. The wrappers keep arrays of up to 4,096 bits in flops.

===========  =============  ===================  ==========================
build        memory         depth x width        macros
===========  =============  ===================  ==========================
large        cell bank      2048 x 64, 8 banks   8 x 2 of 256x32 each
large        power row      64 x 256, 2 halves   1 x 13 of 64x20 each
large        accumulator    512 x 72, 2 halves   4 x 2 of 128x64 (1R1W) each
small        cell bank      512 x 64, 8 banks    2 x 2 of 256x32 each
small        power row      64 x 256, 2 halves   1 x 13 of 64x20 each
small        accumulator    512 x 72, 2 halves   4 x 2 of 128x64 (1R1W) each
===========  =============  ===================  ==========================

The wrappers pick the tiling of least area. For the large cell banks the
2048x39 shape would take two macros a bank for 22 % more area, against 16
of 256x32. The wrapper has no override of its choice, so the large build
holds 128 cell-bank macros and the small build 32. The second accumulator
is the cost of DDMA (section 3.1): eight more 128x64 register files of
275.2 um2 each, 2,201.5 um2 in either build.

2.2 Row ownership and flow control
----------------------------------

The write side fills the half named by its own pointer. The bin that carries
``row_last`` and ``last`` ends the row. In that cycle the half is marked busy
and the pointer moves to the other half. The read side releases a busy half
in the clock in which it issues the read of its last power beat.
``cell_dop_en`` is a register, set to the complement of "both halves busy"
as it will be in the next cycle, so a bin is never taken into a busy half.

The block sideband is kept per half at the first bin of the block that
carries ``row_first``: copy, row, log2n, exponent, read error and job last.
The blocks of a row must come in slot order and within a slot in group
order, with one copy, one row and one size. The bound checker asserts this,
and the unit does not repair a row that breaks it. The ``slot`` field is
read by the checker only.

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
s6     power sum                           accumulator write, DDMA row end
                                           to the band choice
s7     bit length of the sum (last block,
       plain and TDM)
s8     power word
s9     power beat of eight cells           power RAM write, row complete
                                           after the last
=====  ==================================  ===================================

The sum of bin m is read in s1 and written back in s6, five clocks later.
The next access to bin m comes at least N_D >= 16 bins later, so the
read-modify-write needs no bypass. The block with ``row_first`` does not
read the accumulator and starts from zero. The last block writes its sums
back in DDMA mode only. The lane terms are added in two halves at bit 36,
the low halves in s4 and the high halves with the low carry in s5, and the
72-bit sum is split over s5 and s6 at the same bit. I^2 + Q^2 is formed
from sums of the partial products of both components, so that no clock
holds a carry chain longer than about 64 bits.

2.4 Power word
--------------

The sum S_d is exact and 72 bits wide (W_POWER_SUM). Each I^2 + Q^2 is
below 2^63, so a cell of V = 192 words stays below 1.5 x 2^70 even with
every component at 2^31 - 1, and a legal row stays far below that. The
power word is formed as in the interface datasheet, section 3.7: PE =
bitlen(S_d) - 22 and PM = S_d >> PE for S_d >= 2^22, else PE = 0 and PM =
S_d, with BAND in bits 3:0 (0 in plain and TDM mode).

3 DDMA Band Choice
==================

3.1 Bin power storage
---------------------

The band choice of a row needs every P[m] of that row, while the next row
is already summed. Each half therefore has its own accumulator, and a DDMA
row's final sums stay in its half's accumulator until the band choice has
read them. The power path reads and writes only the accumulator of the half
it fills, and the band choice reads only the accumulator of a finished
half, so the two never share a port. A copy of the final sums in one shared
RAM would cost 9 macros of 512x8 (1,548 um2) instead of 2,201.5 um2, but
would be safe only as long as the band choice of a row ends before the next
DDMA row's last block, which depends on the FFT's idle advances between
jobs. The second accumulator needs no such argument.

BAND of every cell is not kept in a table of its own. It is written in
bits 3:0 of the cell's power word, and the read side fetches it from the
power RAM before it reads the cell (section 4.2).

3.2 Method
----------

The band choice starts on a finished half two clocks after the row's last
sum is written, and waits while it is busy with the other half. It reads
the bin powers of cell d in the order b = 0 to B - 1, bin d + bW, one a
clock with no gap between cells, and forms the prefix sums A(k) = P[d] + ...
+ P[d + (k - 1)W] for k = 1 to B. A delay line of 16 prefix sums gives
A(k - E) and A(k - T) in the clock of A(k). A start s of section 3.6 of the
interface datasheet belongs to one of two groups:

- s = 0 to T, whose run of E bands does not wrap. Its power Q(s) = A(s +
  E) - A(s) is ready at k = s + E.
- s = T + 1 to B - 1, whose run wraps but whose T code bands s - T to s -
  1 do not. Their power R(s) = A(s) - A(s - T) is ready at k = s, and Q(s)
  = A(B) - R(s).

The least Q of the first group and the greatest R of the second are kept,
each replaced only by a strictly better value, because the starts come in
ascending order. The first group wins a tie with the second, because its
starts are smaller. It wins when Q1 <= A(B) - R2, that is when R2 <= A(B) -
Q1, its own cell power. The cell power S_d is A(B) - Q1 when the first
group wins and R2 otherwise, and BAND = (s* + E) mod B. With E = 1 the
second group is empty. Every sum is exact, and every add and compare of 72
bits is split at bit 36 over two clocks or into halves compared at once.

3.3 Stages
----------

The stages of the band choice are listed below, each a register of the
clock named.

=====  ================================================================
stage  register holds
=====  ================================================================
i1     accumulator read port (address, half), cell and band counters
i2     tag of the read
i3     bin power
p1     low half of A(k) and its carry
p2     high half of A(k), delay line push
c0     A(k), A(k - E) (zero at k = E) and A(k - T)
c1     low halves of A(k) - A(k - E) and A(k) - A(k - T), borrows
c2     Q and R of this k
m      least Q1, greatest R2 and their starts; at k = B the cell's
       result with A(B)
f1     low half of A(B) - Q1
f2     A(B) - Q1
f3     S_d and BAND
f4     bit length of S_d
f5     power word
f6     power beat of eight cells, or the row's last with zero words
       past W - 1
=====  ================================================================

A DDMA row is complete N_D + 23 clocks after its last bin is taken, against
10 clocks for plain and TDM rows. A row of fewer than eight cells writes
one power beat with zero words past cell W - 1 (interface datasheet,
section 4.2).

3.4 Throughput
--------------

The band choice takes N_D + 13 clocks more than the power row of a plain
row, and works on the finished half while the Doppler path fills the
other, so the Doppler path keeps its rate of P words a clock. A row is
written in N_D V_FFT / P >= 4 N_D clocks. A DDMA row is complete N_D + 23
clocks after its last bin and is then read in 1 + W T C / 4 + ceil(W / 8)
beats after a one-clock wait, which is less than the next row's write in
both builds,
so with ``write_cell_ready`` high the Doppler path never stops between rows
of one job. The tests ``cell_rate_large`` and ``cell_rate_small`` show this
for the DDMA and TDM jobs of the interface datasheet, section 8, and for
DDMA jobs of T = 7, B = 8 and of N_D = 512, T = 1, B = 16.

A DDMA row holds its half N_D + 13 clocks longer than a plain row of the
same V_FFT x N_D words, and then reads fewer beats. This is the one case
in which the Doppler path can stop longer than for such a plain row: when
``write_cell_ready`` is low so often that the read of the half before is
still running when the next row ends, the stop can be longer by at most N_D
+ 14 clocks a row (the band choice and the one-clock BAND fetch of section
4.2). A TDM row of V_FFT x N_D words is read in 1 + N_D V / 4 + N_D / 8
beats, no more than a plain row of the same words.

4 Read Side
===========

4.1 Row order
-------------

The read side takes the halves in the same turn as the write side and waits
until the half it names is complete. It then sends the beats below and
releases the half in the clock in which it issues the read of the last
power beat.

===============  ===================  ================  ===================
beats            content              region_last       job_last
===============  ===================  ================  ===================
1                row header           0                 0
N_c V / 4        cells, beat k        on the last cell  0
ceil(N_c / 8)    power, beat j        on the last beat  on the last beat of a
                                                        row with ``job_last``
===============  ===================  ================  ===================

Cell beat k holds cell floor(4k / V), words 4k mod V to 4k mod V + 3, word
j of the beat at bits 64j + 63 to 64j with I in the low half and Q in the
high half, each sign-extended from W_DOUT to 32 bits (no change while both
are 32). Power beat j holds the power words of cells 8j to 8j + 7, cell 8j
+ i at bits 32i + 31 to 32i. Plain and TDM rows are read in address order.

4.2 DDMA read order
-------------------

Cell d of a DDMA row is read transmitter by transmitter, x = 0 to T - 1,
each as C / 4 beats. Transmitter x takes code t with SLOT_TX[t] = x, and
its words are those of bin m = d + ((BAND_d + t) mod B) W, read at
addresses m C / 4 to m C / 4 + C / 4 - 1. The code of every transmitter is found at the row's start
from ``job_run`` as the inverse of the slot table and kept for the row.

BAND_d comes from bits 3:0 of the cell's power word. The power beat of each
group of eight cells is fetched into one of two group registers before the
group is read: groups 0 and 1 in the row's first two clocks, group j + 2
when the last beat of group j is issued. A fetch returns two clocks after
it is issued, so the first cell beat of a DDMA row waits one clock, and
later groups, of at least eight beats each, never wait. Fetches use the
power RAM port of the half, which the read side owns, before its power row
is read.

4.3 Row header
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
above 0. The row peak is the largest component of every bin taken for the
row, which in DDMA mode covers every band, as section 3.4 requires.

4.4 Output queue
----------------

Every cell RAM pin is driven from a port register, which the read side
loads in the clock it issues a read, so the data of a read issued in clock
t is formatted in clock t + 2 and pushed into the four-entry output queue
(``hrs_fifo``). The power RAM read waits one clock for the same reason. A
read is issued only when the queue has room for it, counting every read in
flight. The queue's head drives ``cell_write_valid``, ``cell_write_data``
and ``cell_write_tag``. Beats therefore leave at one a clock while
``write_cell_ready`` is high.

4.5 Cube writer
---------------

The cube writer closes each region on ``region_last`` and keeps the start of
each copy's next row as a running sum, so rows of 1 + N_c V / 4 beats and
power rows of ceil(N_c / 8) beats, one beat in a DDMA row with W < 8, need
no change there. Section 2.1 of the cube writer's document still gives the
region lengths in the terms of a plain row.

4.6 Timing
----------

Synthesis of the unit alone at the slow corner, with the constraints of a
unit run on its own, gave the results below (``make synth-unit
UNIT=hrs_cell_buffer DESIGN_F=rtl/hrs_frame.f PARAMS="N_CHANNELS=16
N_LANES=2"`` and the same with ``PARAMS="N_CHANNELS=4 N_LANES=1"``). The
memory macros are counted in neither cells nor registers, and are counted
in the area.

=========================================  ========  ==============  ==============
figure                                     target    large build     small build
=========================================  ========  ==============  ==============
worst slack at 3.125 ns, estimate          >= 0      +410 ps         +294 ps
worst slack, ideal-clock report            >= 0      +281.9 ps       +318.0 ps
cells / registers                          --        39,165 / 9,202  32,977 / 8,621
area (um2)                                 --        55,612.9        21,788.9
=========================================  ========  ==============  ==============

5 Verification
==============

5.1 Bound checkers
------------------

The bound checker ``hrs_cell_buffer_checker`` asserts the properties below.

=========================  ==================================================
property                   meaning
=========================  ==================================================
half ownership             no cell or power write into a complete half, no
                           read of a half that is not complete, and a power
                           row written by the power path or the band choice,
                           never both
busy half                  no bin taken while the write half is busy, and
                           ``cell_dop_en`` low only with both halves busy
row blocks                 ``row_first`` on exactly the first block of a row,
                           blocks in slot order and group order with vgroup
                           SLOT_TX[t] C / P + g in TDM and g otherwise,
                           ``row_last`` on the last of V_FFT / P blocks, and
                           the row's copy, row, size, exponent and flags on
                           every block
complete rows              a half completes once, with N_D V_FFT cell writes
                           and ceil(N_c / 8) power writes counted by the
                           checker
row order                  each header leaves for the oldest completed row,
                           and every beat of a row carries its copy and row
stream                     a beat held by ``write_cell_ready`` low keeps its
                           data and tag, and the beats of a row come in the
                           order, number and flags of section 4.1
=========================  ==================================================

``hrs_cell_power_checker`` asserts that the band choice reads only a half
that has no bin in the power pipeline and never meets the power path on
one accumulator port. ``hrs_cell_band_checker`` asserts that a DDMA row
never ends in a half whose band choice is pending or running, that E and T
are within the delay line, that accumulator reads come only from the busy
half, and that every row gives W values of BAND in cell order, each below
B, before its last power beat. ``hrs_cell_read_checker`` asserts the output
queue's room, BAND fetches only ahead of the power row, and DDMA reads
within the N_D C / 4 beats of the row.

The half ownership, busy half and accumulator rules above are also proved
without a bound by ``make formal`` (task ``cell_buffer_prove``) on the small
build with the RAMs cut, free Doppler rows of legal jobs and a free output
stall. The harness is ``dv/formal/hrs_cell_buffer_formal.sv``, and its
properties are listed in the Harar-RSP Verification Sheet, section 5.4. The
band choice's result is not part of the proof.

5.2 Unit tests
--------------

The unit tests are declared in ``dv/unit/frame/cell/cell.mk`` and run on
both simulators. ``cell_ref.py`` is written from the interface datasheet,
sections 2.2, 2.7, 3.4, 3.6, 3.7, 4.1 and 4.2, and gives the stimulus and
every expected beat. It takes BAND from a direct search over every start s
and checks that the sum of the cell's written words equals the total less
the least run. The tests are listed below.

=========================  ===========================================================
test                       stimulus
=========================  ===========================================================
cell_large                 plain jobs on both copies, every N_D from 16 to 512, rows
                           of random, full-scale, zero, small and random-length words,
                           random bin gaps, ready high 70 % of clocks
cell_small                 the same on the small build
cell_stall_large           plain jobs, no bin gaps, ready high 20 % of clocks, so both
                           halves fill and the Doppler path must stop for at least
                           1,000 clocks
cell_stall_small           the same on the small build
cell_modes_large           plain, TDM and DDMA jobs in random order: TDM at T = 3
                           and T = 12 at the largest legal N_D, DDMA T = 4, B = 8 at
                           N_D = 512, T = 12, B = 16 down to W = 1, T = 1, B = 2
                           at N_D = 512 (W = 256, the most cells of a row) and
                           below, slot tables other than the identity, and DDMA rows of one
                           target, two targets sharing cells, two targets apart,
                           targets with one code silent so that two runs tie,
                           equal power in every band, zero and random words;
                           random bin gaps, ready high 70 % of clocks
cell_modes_small           the same on the small build
cell_modes_stall_large     the same jobs, no bin gaps, ready high 20 % of clocks
cell_modes_stall_small     the same on the small build
cell_reset_large           the mixed jobs with a reset inside a DDMA job and inside a
                           TDM job, after some of their blocks and up to 80 clocks
                           more, ready high 60 % of clocks; the beats before a reset
                           must be a prefix of the interrupted job's
cell_reset_small           the same on the small build
cell_rate_large            the throughput jobs of the interface datasheet, section 8,
                           and DDMA jobs of T = 7, B = 8 and of N_D = 512, T = 1,
                           B = 16, six rows each, no bin gaps, ready always high:
                           the Doppler path must never stop
cell_rate_small            the same jobs on the small build
=========================  ===========================================================

The testbench compares every beat's data and tag with the reference.
Eighteen deliberate test bugs, each applied to a copy of the tree and not
kept as a test, were run. Thirteen of TDM and DDMA were each caught by
``cell_modes_large`` and ``cell_modes_small``: ties given to the larger
start in either group or to the wrapped run, the slot table used in place
of its inverse, a TDM stride of C / 4, the band choice reading the other
half's accumulator (by the checker), no zero words in a short power row,
the accumulator cleared on vgroup 0 instead of ``row_first``, the code tap
one band off, a DDMA row peak over the last block only, the carry dropped
from the prefix sum, one BAND group register for both groups, and no wait
for the first BAND fetch. Five of plain rows were caught by ``cell_large``
and ``cell_small``, or by ``cell_stall_large`` and ``cell_stall_small``
for the last: the row exponent kept on a zero row, swapped lanes in the
bank choice (large build only, since the small build has one lane), an
accumulator not cleared by a row's first block, a row peak carried over
from the row before and ``cell_dop_en`` taken from the current busy flags
instead of the next ones (by the checker).
