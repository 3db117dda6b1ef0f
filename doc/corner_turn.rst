.. ----------------------------------------------------------------------------
.. corner_turn.rst : corner turn hrs_corner_turn datasheet
.. ----------------------------------------------------------------------------

=======================
Harar-RSP Corner Turn
=======================

:Release: 1.2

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
A TDM job is read slot by slot within each bin, every slot on its own
chirps. The write side and the tile plan do not depend on the mode.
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

The ports are listed below. Every output comes straight from a flip-flop,
``turn_fetch_half_free`` through an inverter.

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
turn_job_lookup_chirp      out    logic [CHIRP_W-1:0]             chirp k
job_turn_lookup_used       in     logic                           chirp k is used, one cycle later
turn_fft_valid             out    logic                           a sample moves in this advance
turn_fft_data              out    [P-1:0][2*W_DIN-1:0]            lane l is channel gP + l, {q, i}
turn_fft_sb                out    hrs_dop_sb_t                    block sideband
=========================  =====  ==============================  ======================================

3 Tile Buffer
=============

3.1 Banks
---------

A tile word is ``{q, i}``, 24 bits each. A bank row holds two words, those
of bins 2m and 2m + 1 of one beat, one chirp and one channel, so a row is
96 bits. Each half is split into 2P banks, one for every pair m = bit 1 of
the bin and lane l = c mod P. A beat carries four bins of one chirp and one
channel and writes one whole row into each of the two banks of its lane. A
read of P channels of one bin and one chirp takes the P banks of the bin's
pair and keeps the word of bit 0 of the bin. Neither side ever needs two
rows of one bank in a cycle, no write needs a mask, and the two halves are
separate RAMs, so the fetch writing one half never meets the read side in
the other.

Each bank is an ``hrs_ram_sp``, and the RAM wrapper picks the macro tiling
of least area. The bank sizes and the resulting macros are listed below.

=======  =====================  ============  ====================  =================
build    banks a half           rows a bank   macros a bank         macros a half
=======  =====================  ============  ====================  =================
large    4                      4,096         48 fakeram7_256x32    192
small    2                      2,048         24 fakeram7_256x32    48
=======  =====================  ============  ====================  =================

The 96-bit row fills three 32-bit macros exactly, where a fakeram7_2048x39
tiling of the same rows would waste 21 of every 117 bits.

3.2 Word address
----------------

Word (b, k, c) of a tile, bin b, chirp k and channel c, is held in the
bank of pair floor(b / 2) mod 2 and lane c mod P, in the row::

    A = floor(b / 4) x M x C / P + k x C / P + floor(c / P)

where M is the job's chirp count, and in the upper half of the row when b
is odd. The tile plan keeps G x M x C within the half, so A stays below the
bank size. A beat with beat index i writes its two rows at the same address.
The words of a last beat beyond the tile's bin count are written but never
read.

The read side steps A by T x C / P from one sample to the next, which is
C / P in plain and DDMA mode, and by M x C / P from one group of four bins
to the next. The row of chirp t of group 0 is kept in a register. Each
group starts from it, and a new slot adds C / P to it, so the read side
needs no multiplier. T x C / P and M x C / P are formed by shifts once a
tile.

A beat carries its job copy (``hrs_tile_beat_t.copy``), from which the write
side takes M.

4 Write Side
============

4.1 Alignment
-------------

Every component w of a range word (I in the low 32 bits, Q in the high 32
bits) is aligned with the beat's shift s as the interface datasheet,
section 3.1, gives::

    a = sat(rnd(w, s), 24)

Both directions use one shifter. It forms ``y = w >>> (s - 1)`` for
1 <= s <= 32, ``y = w x 2^(1 - s)`` for s <= 0 with the left shift clamped
to 25, and y = 0 for s >= 33. The result is ``(y + 1) >>> 1``, and the
saturation bounds are compared on y (a value above 2^23 - 1 is
y >= 2^24 - 1, one below -(2^23 - 1) is y <= -2^24), so the compares run
beside the rounding add. A left shift of 25 saturates every non-zero word,
so the clamp changes no result.

4.2 Bin peak
------------

For every bin of the tile the unit keeps bitlen(pk_b), where pk_b is the
largest absolute aligned component written for that bin. The bit length of
the largest value equals that of the bitwise or of all values, so each beat
adds the or of the magnitudes of I and Q of a word, and a 5-bit maximum per
bin is kept. The read side turns it into::

    n_b = 22 - bitlen(pk_b)     for 1 <= bitlen(pk_b) <= 22, else 0

A beat marked with an error sets the half's read-error flag. The peaks and
the flag of a half are cleared when the half is freed.

4.3 Pipeline
------------

The write side has the stages below. A beat that arrives in cycle t is in
the half's RAM from cycle t + 4 and in the bin peaks from cycle t + 5.

=======  ====================================================================
stage    operation
=======  ====================================================================
w1       beat registered, shift decoded, M x C / P of its copy, low part of
         the address
w2       shift to y, beat index times M x C / P
w3       ``(y + 1) >>> 1`` and saturation, full address, RAM write
w4       magnitudes of I and Q of each word, or-ed, and the bin peak update
=======  ====================================================================

``fetch_turn_tile_valid`` passes through the same four stages, so a tile
becomes readable only after its last beat is in the RAM and in the peaks.
Readable tiles wait in a two-entry queue (``hrs_fifo``) in the order they
completed, so the fetch may fill the halves in any order.

5 Read Side
===========

5.1 Order
---------

A tile is read in the order of the interface datasheet, section 2.5. For
every bin b of the tile, for every slot t = 0 to T - 1 and for every
channel group g = 0 to C / P - 1, it gives the N_D samples n = 0 to N_D - 1
of one block, lane l carrying channel gP + l. Sample n is taken from chirp
k = n T + t in TDM mode and from chirp k = n otherwise. A plain or DDMA
tile is read as one slot (T = 1), so the two modes read alike. Sample n
reads the tile when n < M_s and the chirp table marks chirp k used
(``job_turn_lookup_used``), and is zero otherwise. The fields of
``job_run`` that the read side takes at the start of a tile are listed
below.

=========  =======================================  ===========================
mode       M_s                                      T and slot table
=========  =======================================  ===========================
plain      ``chirps`` (M)                           not read
TDM        ``slot_chirps`` (M / T)                  ``slots``, ``slot_tx``
DDMA       ``chirps`` (M = N_D)                     not read
=========  =======================================  ===========================

A plain job therefore depends on neither ``slot_chirps`` nor ``slots``.
Every word of the tile, that is every used chirp, channel and bin below the
tile's bin count, is read exactly once, because k = n T + t with n < M_s
takes every chirp below M = T M_s once. The next tile follows the last
sample of a tile in the next advance when it is readable.

The Doppler FFT needs N1 - N2 idle advances between a block of N1 points and
a following block of N2 < N1 points (the interface datasheet, section 2.5).
The read side counts the advances in which it gives no sample since its
last sample, and holds the first sample of a smaller block until the count
reaches N1 - N2.

5.2 Normalization and window
----------------------------

Each sample becomes::

    x = rnd((a << n_b) x WIN[n], 17)

where WIN[n] is entry n of the job's window bank, read through
``turn_regs_win_addr`` = {WIN_BANK, n}. The entry follows the sample index
n in every mode, not the chirp k. With a inside its bounds a << n_b
lies within -2^22 to 2^22. A saturated a has n_b = 0, so a << n_b always
fits the 24-bit word and x fits the 25 bits of W_DIN. The product is formed
in two parts, the upper 12 bits and the lower 12 bits of the shifted word
each times the 18-bit entry, and added in the next stage.

5.3 Sideband
------------

The sideband ``hrs_dop_sb_t`` is constant over a block. A row has
T x C / P blocks, so it is framed by ``row_first`` and ``row_last`` and
never by the group. The fields are listed below.

===========  =================================================================
field        value
===========  =================================================================
first        sample 0 of the block
last         sample N_D - 1 of the block
row_first    t = 0 and g = 0, the first block of the row
row_last     t = T - 1 and g = C / P - 1, the last block of the row
job_last     a block of the job's last row (the last bin of a tile marked last)
read_error   a beat of the tile had an error
copy         the tile's job copy
row          tile's first row plus b
vgroup       SLOT_TX[t] x C / P + g in TDM mode, g otherwise
slot         t in TDM mode, 0 otherwise
log2n        LOG2ND of the job
exponent     E_f - n_b, the same for every slot of the bin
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
r0       bin, slot, group, sample and chirp counters, lookup addresses, RAM
         address, FFT size gap
r1       chirp-table and window answers taken, n_b and sideband formed
r2       used flag and window entry registered, RAM read
r3       row of the pair and half selected
r4       word of the row, zero when not read
r5       shift left by n_b
r6       two partial products with the window entry
r7       sum of the partial products
r8       ``rnd(p, 17)``, output registers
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
The ones marked proved are also immediate assertions of the harness
``dv/formal/hrs_corner_turn_formal.sv``, proved unbounded by PDR on a tile
of four bins, two chirps and one channel group of two lanes, with N_D = 2,
the RAM read data cut free and a fetch model that fills a free half with
every used chirp and channel in any order. The ones marked assumed are
rules of that fetch model. The job's mode, T and M are chosen freely and
held, as listed below.

=======  ====================================================================
mode     jobs of the proof
=======  ====================================================================
plain    M of 1 or 2, with T and M_s free (0 to 15 and 0 to 3)
TDM      T = 1 with M_s of 1 or 2, and T = 2 with M_s = 1, so that chirp 0
         is read in slot 0, chirp 1 in slot 1 and sample 1 of each slot is
         padding
DDMA     M = N_D = 2, T of 1 or 2
=======  ====================================================================

=========================================================  ===========
assertion                                                  proof
=========================================================  ===========
a beat only goes to a free half                            assumed
a tile is only given for a half that is free               assumed
a RAM write never meets a half that the read side holds    proved
a RAM read only goes to a half that holds a complete tile  proved
a readable half is never shown free                        proved
a read and a write never meet on one bank                  proved
the tile queue never overflows                             proved
no word is read twice before its half is freed             proved
only words of the tile are read                            proved
every word of the tile is read before its half is freed    proved
a read is of the word of its bin, chirp n T + t and        no
channel gP + l
a read only for a sample n < M_s                           no
the write address stays inside the bank                    no
first and last flags, N_D samples a block, no gap inside   no
a block, sideband constant over a block
blocks of a row in slot order and group order, vgroup      no
SLOT_TX[t] x C / P + g in TDM mode, row_first on the
first and row_last on the last of T x C / P blocks, one
row and copy over them
a smaller block follows a larger one after N1 - N2 idle    no
advances
=========================================================  ===========

In simulation the exactly-once checks are a scoreboard of one written and
one read bit per word of both halves, which also keeps the bin, chirp and
channel that wrote each word. The proof tracks one freely chosen word
instead. Its reachability task reaches a tracked word read and its half
freed, the same in a TDM job of two slots, both halves readable at once,
and a half refilled and read again.

The same harness with four chirps (``CHIRPS`` = 4, ``TILE_WORDS`` = 32)
adds TDM with T = 2 and M_s = 2, which reads chirps 0 and 2 in slot 0 and
chirps 1 and 3 in slot 1. It proved every property in one run, in 16 min of wall
time and 594 s of processor time on a shared machine. That is too long for
``make formal``, which runs the two-chirp harness only.

8 Verification
==============

The unit tests run on both simulators with expected samples and sidebands
from ``dv/unit/frame/turn/turn_ref.py``, written from the interface
datasheet, sections 3.1 and 3.2. The fetch model fills a random free half,
with beats in the order of the interface datasheet, section 2.5, random gaps
and a random delay of one to three cycles before the tile. ``cell_dop_en``
is low at random in the given share of cycles. The tests are listed below.

========================  =====  ======  =========================================
test                      build  stall   jobs (M, N_D, R)
========================  =====  ======  =========================================
turn_large                large  20 %    (32, 32, 70), (5, 16, 9), (100, 128, 25),
                                         (512, 512, 5), (16, 16, 4) all missing,
                                         (3, 64, 7) with words beyond PEAK_BITS,
                                         (1, 16, 3)
turn_small                small  20 %    the same
turn_large_stall          large  70 %    (24, 32, 36), (7, 16, 5) all missing,
                                         (60, 64, 10), (2, 16, 6) with words
                                         beyond PEAK_BITS
turn_small_stall          small  70 %    the same
turn_large_rate           large  none    (32, 32, 192), every chirp used, no gaps
                                         between beats, no empty advance allowed
                                         after the first sample
turn_large_modes          large  20 %    (32, 32, 20), TDM T = 3 (300, 128, 9),
                                         DDMA T = 4 B = 8 (32, 32, 10), TDM T = 12
                                         (384, 32, 5), (16, 16, 12), TDM T = 12
                                         (240, 32, 6), TDM T = 3 (384, 128, 5),
                                         DDMA T = 12 B = 16 (512, 512, 3), TDM
                                         T = 1 (16, 16, 6), TDM T = 2 (32, 16, 4)
                                         all missing, (3, 16, 5) with words beyond
                                         PEAK_BITS
turn_small_modes          small  20 %    the same
turn_large_modes_stall    large  70 %    TDM T = 3 (150, 128, 4), DDMA T = 2 B = 4
                                         (16, 16, 5), TDM T = 12 (120, 32, 3),
                                         (8, 16, 5)
turn_small_modes_stall    small  70 %    the same
turn_large_tdm_rate       large  none    TDM T = 4 (64, 16, 96), every chirp used,
                                         no gaps between beats, no empty advance
                                         allowed after the first sample
turn_large_reset          large  30 %    TDM T = 3 (300, 128, 9), (32, 32, 10),
                                         DDMA T = 4 B = 8 (32, 32, 8), TDM T = 12
                                         (240, 32, 6), (16, 16, 9), TDM T = 4
                                         (64, 16, 6), with a reset in the first
                                         tile of the first, third and fifth job
turn_small_reset          small  30 %    the same
========================  =====  ======  =========================================

Every job marks about a fifth of its chirps missing, takes shifts from -22
to 33 per chirp, scales the words of each bin so that peaks of every bit
length occur, and marks about one beat in a hundred with an error. Jobs
alternate between the two copies, and a smaller N_D follows a larger one, so
the FFT size gap is taken. The saturation job holds one chirp with a shift
below -24 and one beat with both ends of the rounding interval of every
saturation edge. ``turn_large_rate`` runs three tiles of the throughput job
of the interface datasheet, section 8, and gave 49,152 samples with no empty
advance after the first.

The TDM and DDMA tests take T = 3 and T = 12 at N_D = 128 and 32, the
largest N_D whose row N_D x T x C fits either build, both with M_s = N_D
and with M_s below N_D. Every TDM job with T > 1 has a slot table that is
not the identity, and the entries past T - 1 are random. A plain job gets
random T, M_s and slot table, which the unit must ignore. In place of the
job sequencer the testbench drives ``job_run`` itself, ``slots``,
``slot_chirps`` and ``slot_tx`` included.
``turn_large_tdm_rate`` runs three tiles of the TDM throughput job of the
interface datasheet, section 8 (G = 32), and gave 49,152 samples with no
empty advance after the first. The reset tests assert ``rst_n`` for four
cycles while a tile is read and the next one is written, check that both
halves are free and no sample leaves, and then go on with the next job.

Run on Verilator with coverage counted (``make test COVERAGE=1
ONLY_SIMS=verilator`` of the twelve tests) and merged by the coverage
report script of ``make coverage-report``, the tests reach 330 of 330 lines
and 114 of 114 branch arms of ``rtl/hrs_corner_turn.sv``. The first five
tests also passed with the checkers of ``hrs_fifo`` and ``hrs_ram_sp``
bound, in a run made before TDM and DDMA were added and not repeated
since.

9 Timing
========

The unit was synthesized on its own at the slow corner against the unit
constraints (3.125 ns, a quarter of the period charged at each port). The
results are listed below. They come from ``make synth-unit
UNIT=hrs_corner_turn`` with ``PARAMS="N_CHANNELS=4 N_LANES=1"`` for the
small build and ``DESIGN_F`` naming a flat copy of the frame file list.
The synthesis script now reads the nested list of ``rtl/hrs_frame.f`` as
it stands, so the copy is no longer needed.

=======  ==================  =====================  ==========  =============
build    slack, estimate     slack, ideal clock     registers   macros
=======  ==================  =====================  ==========  =============
large    +314 ps             +268.0 ps              3,952       384
small    +629 ps             +319.3 ps              3,235       96
=======  ==================  =====================  ==========  =============

Neither report has a failing end. The worst paths are the partial
products of the window multiply in the large build and the enable of the
tile RAMs in the small one. The read side's counters at r0 end at +772 ps
or more in both builds. The slot counter, the slot's row register and the
tile's slot table take 159 registers of the large build over the unit
that read plain jobs only.

The unit is laid out in both frame builds, with its tile RAM macros placed
in columns and hold repaired to a 50 ps margin, from the layout settings and
unit constraints that every unit shares. The large build is the entry
``hrs_corner_turn@N_CHANNELS=16,N_LANES=2`` of ``make pnr-frame`` and the
small build the entry ``hrs_corner_turn@N_CHANNELS=4,N_LANES=1`` of ``make
pnr-frame-small``, and plain ``make pnr`` runs both.

Both layouts below come from one plain ``make pnr`` on a clean clone of
f6e7fd7 (groups frame and frame_small), made while the CI run went on the
same machine. Slacks are the worst at each corner after extraction of the
routed wires, in ps.

=======  ======  ==========  ========  ========  =======  =======  ====  ========  ===  ======  ======
build    cells   area (um2)  setup WC  setup BC  hold WC  hold BC  gaps  unrouted  DRC  equiv.  result
=======  ======  ==========  ========  ========  =======  =======  ====  ========  ===  ======  ======
large    51,919  140,802.7   +863.6    +1,601.2  +64.9    +42.0    0     0         0    proved  pass
small    29,757  37,282.0    +1,027.6  +1,742.1  +50.0    +43.9    0     0         0    proved  pass
=======  ======  ==========  ========  ========  =======  =======  ====  ========  ===  ======  ======

Both builds end below the 50 ps hold margin at BC, though not negative.
The flow took 385 s for the large build and 183 s for the small one, and
the equivalence proof 27 s and 18 s.

10 Known Issues
===============

- The RAM wrapper picks 256-row macros by area, which gives 192 macros a
  half in the large build. A tiling of fakeram7_2048x39 macros, three wide,
  would take 24 a half (6 in the small build) for about 22 % more macro
  area, but the wrapper has no way to request a shape.
- ``turn_fetch_half_free`` cannot fall before the fetch's first request into
  a half, because the unit does not see the requests. The fetch must keep
  its own claim from its first request through the cycle in which it gives
  the tile (section 6).
- A beat outside the tile plan (a beat index at or beyond G / 4, or a chirp
  at or beyond M) is written at an address that can meet another word. The
  checker reports only a write beyond the bank.
- ``make formal`` proves exactly-once reading for TDM jobs whose slots
  each read one chirp. Two reads in a slot, T x C / P rows apart, are
  proved only by the four-chirp run of section 7, which is not repeated by
  any target, and are otherwise checked by the scoreboard in simulation.
