.. ----------------------------------------------------------------------------
.. corner_turn.rst : corner turn hrs_corner_turn datasheet
.. ----------------------------------------------------------------------------

=======================
Harar-RSP Corner Turn
=======================

1 Design
========

``hrs_corner_turn`` holds the range cube of a job tile by tile and gives it
to the Doppler FFT in block order. It has two tile halves. The cube fetch
fills one half with the read beats of a tile while the read side empties the
other, so the Doppler path runs without a gap between tiles as long as the
fetch keeps up.

On the write side each range word of a beat is aligned to the job's frame
exponent (Harar-RSP Frame Processor Interface Datasheet, section 3.1) and
written into the half, and the largest aligned component of every range bin
of the tile is kept. On the read side the half is read one range bin at a
time, one channel group after the other, and each sample is zero-filled,
normalized by the bin's peak and windowed (the same datasheet, section 3.2).
The unit sits between the cube fetch and the Doppler FFT as the Harar-RSP
Frame Processor Design, sections 2.3 and 2.4, gives.

2 Parameters and Ports
======================

The parameters are listed below. The last two exist for the proofs, which
run the unit on a tile of a few words.

==============  ==============================  ======================================
parameter       default                         meaning
==============  ==============================  ======================================
N_CHANNELS      16                              receive channels C, 16 or 4
N_LANES         2                               samples per clock P, 2 or 1
TILE_WORDS      TILE_WORDS_PER_CHANNEL x C      words of one tile half
TILE_BINS       MAX_TILE_BINS                   range bins of the largest tile
==============  ==============================  ======================================

The ports are listed below. Every output is driven from a flip-flop.

=========================  =====  ==============================  ======================================
port                       dir    type                            meaning
=========================  =====  ==============================  ======================================
clk                        in     logic                           clock
rst_n                      in     logic                           asynchronous reset, active low
job_run                    in     hrs_job_run_t [2]               fields of each job copy
turn_fetch_half_free       out    logic [1:0]                     the half can be filled
fetch_turn_beat_valid      in     logic                           one read beat
fetch_turn_beat            in     hrs_tile_beat_t                 its half, copy, chirp, channel, beat,
                                                                  shift and error
fetch_turn_beat_data       in     logic [255:0]                   four range words
fetch_turn_tile_valid      in     logic                           a half holds a complete tile
fetch_turn_tile_half       in     logic                           which half
fetch_turn_tile            in     hrs_tile_t                      the tile
cell_dop_en                in     logic                           one advance of the Doppler path
turn_regs_win_addr         out    logic [9:0]                     window entry {bank, index}
regs_turn_win_coef         in     logic [17:0]                    the entry, one cycle later
turn_job_lookup_copy       out    logic                           chirp-table copy
turn_job_lookup_chirp      out    logic [CHIRP_W-1:0]             chirp n
job_turn_lookup_used       in     logic                           chirp n is used, one cycle later
turn_fft_valid             out    logic                           a sample moves in this advance
turn_fft_data              out    [P-1:0][2*W_DIN-1:0]            lane l is channel gP + l, {q, i}
turn_fft_sb                out    hrs_dop_sb_t                    block sideband
=========================  =====  ==============================  ======================================

3 Tile Buffer
=============

3.1 Banks
---------

Each half is split into 4P banks, one for every pair of bin phase j = b mod
4 and lane l = c mod P. A beat carries four bins of one chirp and one
channel, which land in the four banks of its lane, and a read of P channels
of one bin and one chirp takes the P banks of its bin phase. Neither side
ever needs two words of one bank in a cycle, and the two halves are separate
RAMs, so the fetch writing one half never meets the read side in the other.

The bank sizes are listed below. Each bank is an ``hrs_ram_sp`` of 38-bit
words, which the RAM wrapper maps to fakeram7_2048x39 macros.

=======  =====  ============  =============  =================
build    banks  words a bank  macros a bank  macros a half
=======  =====  ============  =============  =================
large    8      4,096         2              16
small    4      2,048         1              4
=======  =====  ============  =============  =================

3.2 Word address
----------------

Word (b, k, c) of a tile, bin b, chirp k and channel c, is held in bank
(b mod 4) P + (c mod P) at the address::

    A = floor(b / 4) x M x C / P + k x C / P + floor(c / P)

where M is the job's chirp count. The tile plan keeps G x M x C within the
half, so A stays below the bank size. A beat with beat index i writes its
four words at the same address, with b = 4i + j. The read side steps A by
C / P from one chirp to the next and by M x C / P from one group of four bins
to the next, so it needs no multiplier.

A word is stored as ``{q, i}``, 19 bits each. The bins of a last beat beyond
the tile's bin count are written but never read.

4 Write Side
============

4.1 Alignment
-------------

Every component w of a range word (I in the low 32 bits, Q in the high 32
bits) is aligned with the beat's shift s::

    a = rnd(w, s)     for 1 <= s <= 32
    a = w x 2^(-s)    for s <= 0
    a = 0             for s >= 33

and saturated to the 19-bit range -2^18 to 2^18 - 1. A word inside its
chirp's PEAK_BITS is never saturated (the interface datasheet, section 3.1,
bounds it by 2^17). The saturation only keeps a word that breaks that bound
in range, so that no later stage can overflow.

Both cases use one shifter. It forms ``y = w >>> (s - 1)`` for s >= 1 and
``y = w x 2^(1 - s)`` for s <= 0, the left shift clamped to 20, and the
result is ``(y + 1) >>> 1``. A left shift of 20 saturates every non-zero
word, so the clamp changes no result.

4.2 Bin peak
------------

For every bin of the tile the unit keeps bitlen(pk_b), where pk_b is the
largest absolute aligned component written for that bin. The bit length of
the largest value equals the largest bit length, so a 5-bit maximum per bin
is enough. The read side turns it into::

    n_b = 17 - bitlen(pk_b)     for 1 <= bitlen(pk_b) <= 17, else 0

A beat marked with an error sets the half's read-error flag. The peaks and
the flag of a half are cleared when the half is freed.

4.3 Pipeline
------------

The write side has the stages below. A beat that arrives in cycle t is in
the half's RAM from cycle t + 4 and in the bin peaks from cycle t + 5.

=======  ====================================================================
stage    operation
=======  ====================================================================
w1       beat registered, M x C / P of its copy, low part of the address
w2       shift to y, beat index times M x C / P
w3       ``(y + 1) >>> 1`` and saturation, full address, RAM write
w4       absolute values of the eight components
=======  ====================================================================

``fetch_turn_tile_valid`` passes through the same four stages, so a tile
becomes readable only after its last beat is in the RAM and in the peaks.
Readable tiles wait in a two-entry queue in the order they completed.

5 Read Side
===========

5.1 Order
---------

A tile is read in the order of the interface datasheet, section 3.2: for
every bin b of the tile, for every channel group g = 0 to C / P - 1, the
N_D samples n = 0 to N_D - 1 of one block, lane l carrying channel gP + l.
Sample n reads the tile when n < M and the chirp table marks chirp n used
(``job_turn_lookup_used``), and is zero otherwise. Every word of the tile,
that is every used chirp, channel and bin below the tile's bin count, is
read exactly once. The next tile follows the last sample of a tile in the
next advance when it is readable.

5.2 Normalization and window
----------------------------

Each sample becomes::

    x = rnd((a << n_b) x WIN[n], 17)

where WIN[n] is entry n of the job's window bank, read through
``turn_regs_win_addr`` = {WIN_BANK, n}. With a inside its bounds a << n_b
lies within -2^17 to 2^17 and x within 19 bits. A saturated a has n_b = 0,
and x still fits the 20 bits of W_DIN.

5.3 Sideband
------------

The sideband ``hrs_dop_sb_t`` is constant over a block. Its fields are
listed below.

===========  =================================================================
field        value
===========  =================================================================
first        sample 0 of the block
last         sample N_D - 1 of the block
row_last     group C / P - 1, the last block of the row
job_last     a block of the job's last row (the last bin of a tile marked last)
read_error   a beat of the tile had an error
copy         the tile's job copy
row          tile's first row plus b
vgroup       g
log2n        LOG2ND of the job
exponent     E_f - n_b
===========  =================================================================

5.4 Pipeline and stalls
-----------------------

Every stage of the read side moves only in a cycle with ``cell_dop_en``
high, and a cycle with it low changes no data register. The chirp-table and
window lookups are driven from r0 and answer one cycle later whatever the
enable. r1 takes the answer in its first cycle and holds it while the path
stalls. The stages are listed below.

=======  ====================================================================
stage    operation
=======  ====================================================================
r0       bin, group and sample counters, lookup addresses, RAM address
r1       chirp-table and window answers taken
r2       used flag and window entry registered, RAM read
r3       RAM word of the bin phase and half selected
r4       word, zero when not read, n_b and window entry registered
r5       shift left by n_b
r6       product with the window entry, 20 x 19 bits signed
r7       ``rnd(p, 17)``, output registers
=======  ====================================================================

6 Half Ownership
================

``turn_fetch_half_free[h]`` is high after reset. It falls in the cycle after
``fetch_turn_tile_valid`` names half h and rises in the cycle after the last
sample of that tile has left r3, once no read of the half is pending. The
fetch owns the half from its first request into it up to and including the
cycle in which it gives the tile, and it must not start a tile in a half
whose flag is low. A half is therefore written only while it is free and
read only between its tile's arrival through the write pipeline and its
release.

A tile with no beats, as in a job whose chirps are all missing, is read as
zeros with n_b = 0.

7 Checks
========

The bound checker ``hrs_corner_turn_checker`` carries the assertions below.
The ones marked formal are also proved by ``dv/formal/hrs_corner_turn.sby``
on a tile of four bins, two chirps and one channel group.

=======================================================  ===========
assertion                                                formal
=======================================================  ===========
a beat only goes to a free half                          assumed
a RAM write never meets a half that the read side owns   yes
a RAM read only goes to a half that holds a complete     yes
tile
every word of a tile is read exactly once before the     yes
half is freed
a tile is only given for a half that is not held         assumed
a read and a write never meet on one bank                yes
the tile queue never overflows                           yes
the RAM address stays inside the bank                    no
the output sideband is constant over a block and a       no
block has N_D samples
=======================================================  ===========

In simulation the exactly-once check is a scoreboard of one bit per word,
written and read, per half. The proof tracks one freely chosen word instead.
