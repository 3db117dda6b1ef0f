.. ----------------------------------------------------------------------------
.. frame_interface.rst : frame processor interface datasheet
.. ----------------------------------------------------------------------------

==============================================
Harar-RSP Frame Processor Interface Datasheet
==============================================

:Release: 1.2

1 Overview
==========

``hrs_frame_top`` turns the range cube of a frame, as the range processor
writes it (Harar-RSP Interface Datasheet, section 5), into a range-Doppler
cube and a power map. The host pushes jobs into a queue. A job reads the
chirp headers of its frame, then the cube tile by tile over the AXI4 read
port, turns every tile on chip, runs the Doppler FFT for every range bin and
channel, and writes one row per range bin and one power row per range bin
over the AXI4 write port. Its completion record is then pushed into a
completion queue. A job is plain (one transmitter), TDM (T transmitters
in turn, one a chirp) or DDMA (T transmitters on every chirp, each with its
own phase code), as section 2.6 describes.

1.1 Builds
----------

The block is built in two sizes, selected by its parameters. The range
processor of the same build writes the cube.

==============  ===========  ===========  ====================================
parameter       large        small        meaning
==============  ===========  ===========  ====================================
N_CHANNELS      16           4            receive channels C
N_LANES         2            1            samples per clock P
==============  ===========  ===========  ====================================

The limits that follow from the build are listed below.

================================  ===========  ===========
limit                             large        small
================================  ===========  ===========
Doppler size N_D                  16 to 512    16 to 512
chirps M                          1 to 512     1 to 512
words per range bin, M x C        8,192        2,048
words per row, N_D x V_FFT        8,192        2,048
tile buffer, words per half       32,768       8,192
rows R                            1 to 2,048   1 to 2,048
================================  ===========  ===========

1.2 Ports
---------

The ports of ``hrs_frame_top`` are listed below. Every input is sampled on
the rising edge of ``clk``. Every AXI4 output and ``irq`` is driven from a
flip-flop. The APB4 outputs may depend on the APB4 inputs of the same
cycle. The AXI4 read and write ports are 256 bits wide with
32-bit addresses. Signals of AXI4 not listed (lock, QoS, region, user) are
not present, and a subordinate must take them as zero.

=====================  =====  ======  ===========================================
port                   dir    width   meaning
=====================  =====  ======  ===========================================
clk                    in     1       clock, 320 MHz
rst_n                  in     1       asynchronous reset, active low
range_done_valid       in     1       range processor frame completion strobe
range_done_number      in     32      its frame number
range_active           in     1       range processor out of reset
apb_psel               in     1       APB4 select
apb_penable            in     1       APB4 enable
apb_pwrite             in     1       APB4 write
apb_paddr              in     12      APB4 byte address
apb_pwdata             in     32      APB4 write data
apb_pstrb              in     4       APB4 write strobes
apb_pprot              in     3       APB4 protection, ignored
apb_prdata             out    32      APB4 read data
apb_pready             out    1       APB4 ready
apb_pslverr            out    1       APB4 error
m_axi_arid             out    4       read ID, always 0
m_axi_araddr           out    32      read address
m_axi_arlen            out    8       beats - 1, at most 15
m_axi_arsize           out    3       always 5 (32 bytes)
m_axi_arburst          out    2       always 1 (INCR)
m_axi_arcache          out    4       always 0
m_axi_arprot           out    3       always 0
m_axi_arvalid          out    1       read address valid
m_axi_arready          in     1       read address ready
m_axi_rid              in     4       read ID, ignored
m_axi_rdata            in     256     read data
m_axi_rresp            in     2       read response
m_axi_rlast            in     1       last beat of a burst
m_axi_rvalid           in     1       read data valid
m_axi_rready           out    1       high outside reset
m_axi_awid             out    4       write ID, always 0
m_axi_awaddr           out    32      write address
m_axi_awlen            out    8       beats - 1, at most 15
m_axi_awsize           out    3       always 5 (32 bytes)
m_axi_awburst          out    2       always 1 (INCR)
m_axi_awcache          out    4       always 0
m_axi_awprot           out    3       always 0
m_axi_awvalid          out    1       write address valid
m_axi_awready          in     1       write address ready
m_axi_wdata            out    256     write data
m_axi_wstrb            out    32      all ones
m_axi_wlast            out    1       last beat of a burst
m_axi_wvalid           out    1       write data valid
m_axi_wready           in     1       write data ready
m_axi_bid              in     4       write ID, ignored
m_axi_bresp            in     2       write response
m_axi_bvalid           in     1       write response valid
m_axi_bready           out    1       high outside reset
irq                    out    1       level interrupt
=====================  =====  ======  ===========================================

The three ``range_*`` inputs come from the ports ``frame_done_valid``,
``frame_done_number`` and ``active`` of ``hrs_top``. The strobe is high for
one cycle in the cycle in which the range processor pushes a frame's
completion record, and ``range_active`` is low while ``hrs_top`` is in
reset. ``range_active`` falls without waiting for a clock edge when the
range processor's reset is asserted, and it rises on an edge of ``clk``.
The strobe and its number are sampled on ``clk`` and change between edges
only when that reset clears them. Each of the three inputs is read only by
the first stage of a two-flop synchronizer, so a sample taken at the edge
of a range reset reaches no other logic (section 2.3).

2 Jobs
======

2.1 Descriptor
--------------

The host writes the fields of a job into staging registers (section 6.2)
and pushes it with a write of JOB_PUSH. The fields are listed below.

================  ==============================================================
field             meaning
================  ==============================================================
ID                16-bit tag chosen by the host, echoed in rows and records
CUBE_BASE         byte address of chirp 0's header, bits 5 to 0 ignored
CHIRP_STRIDE      bytes from one chirp to the next, bits 5 to 0 ignored
CHANNEL_STRIDE    bytes from one channel to the next, bits 4 to 0 ignored
FRAME             frame number of the range cube
PROFILE, LOG2N,   the header fields every used chirp must carry
S, BIN_FIRST
M                 chirps in the frame
LOG2ND            Doppler size N_D = 2^LOG2ND
OFFSET            first range bin of the job, counted from BIN_FIRST
R                 range bins (rows) of the job
MODE              0 plain, 1 TDM, 2 DDMA
T, LOG2B          transmitter slots and DDMA bands B = 2^LOG2B (TDM and
                  DDMA only)
SLOT_TX           transmitter of each slot t = 0 to 11, 4 bits each (TDM
                  and DDMA only)
WIN_BANK          Doppler window bank
WAIT              start only once the range processor has completed FRAME
IRQ               raise JOB_DONE when the job completes
ROW_BASE          byte address of row 0, bits 4 to 0 ignored
ROW_STRIDE        bytes from one row to the next, bits 4 to 0 ignored
POWER_BASE        byte address of power row 0, bits 4 to 0 ignored
POWER_STRIDE      bytes from one power row to the next, bits 4 to 0 ignored
================  ==============================================================

Chirp k of the cube has its header at CUBE_BASE + k x CHIRP_STRIDE and
channel c's kept bin BIN_FIRST + i at CUBE_BASE + k x CHIRP_STRIDE + 64 +
c x CHANNEL_STRIDE + 8i. The job uses bins BIN_FIRST + OFFSET to BIN_FIRST
+ OFFSET + R - 1, and row r holds bin BIN_FIRST + OFFSET + r. Addresses wrap
at 2^32.

2.2 Checks
----------

A job is checked when it reaches the head of the queue, before it waits
for its frame. A job that fails a check is rejected. The counts that the
checks use are listed below, where C is the build's channel count.

=======  ==================  ===========  ===========  ======================
mode     virtual channels V  V_FFT        cells N_c    chirps per slot M_s
=======  ==================  ===========  ===========  ======================
plain    C                   C            N_D          M
TDM      T x C               T x C        N_D          M / T
DDMA     T x C               C            W = N_D / B  M
=======  ==================  ===========  ===========  ======================

V is the number of words in a cell, V_FFT the number of FFT blocks of P
lanes times P in a row, and N_c the number of cells in a row. The checks
and their cause bits are listed below.

====  =============  ============================================================
bit   cause          the job fails when
====  =============  ============================================================
0     DOPPLER_SIZE   LOG2ND is below 4 or above 9
1     MODE           MODE = 3
2     CHIRPS         plain: M = 0 or M > N_D. TDM: M = 0, M not a multiple
                     of T, or M / T > N_D. DDMA: M differs from N_D
3     WORDS          M x C or N_D x V_FFT exceeds the words per range bin of
                     the build (section 1.1)
4     ROWS           R = 0 or R > 2,048
5     OFFSET         OFFSET is not a multiple of 4
6     SLOTS          TDM or DDMA: T outside 1 to 12, or one of the entries
                     SLOT_TX[0] to SLOT_TX[T - 1] is T or more or equals
                     another of them. DDMA also: LOG2B outside 1 to 4, or
                     T >= B
====  =============  ============================================================

A TDM job with T outside 1 to 12 sets CHIRPS only when M = 0. WORDS takes
V_FFT = T x C with T as written, 0 to 15. The checks of T, LOG2B and the
slot table are not made for plain jobs, whose T, LOG2B and SLOT_TX are
ignored. A job with MODE = 3 is checked as a plain job for
every other cause.

A rejected job makes no memory access. It writes one REJECT record with
its causes into the error log, adds one to CNT_REJECTED, raises REJECT and
pushes a completion record with status REJECTED, its causes and zero
counts. The next job is checked in the following cycle.

2.3 Start rule
--------------

The block keeps the frame number of the last range completion it has seen
(LAST_FRAME) with a valid bit. ``range_active`` passes a two-flop
synchronizer, and the strobe and its number pass three register stages.
A strobe leaving the third stage sets the valid bit and LAST_FRAME at the
end of that cycle if the synchronized ``range_active`` is high in it. The
valid bit is cleared by the block's own reset, which also clears the
synchronizer and the stages, and at the end of every cycle in which the
synchronized ``range_active`` is low. That clear wins over a strobe leaving
the stages.

For inputs that change on clock edges the timing is listed below. Cycle t
is the cycle of the strobe or the first cycle with ``range_active`` low,
and cycle u the first cycle with ``range_active`` high again.

=======================================  ======================================
event                                    result
=======================================  ======================================
strobe in cycle t, ``range_active``      LAST_FRAME and the valid bit set at
high in cycle t + 1                      the end of cycle t + 3, a waiting job
                                         can start in cycle t + 4
strobe in cycle t, ``range_active`` low  strobe dropped
in cycle t + 1
``range_active`` falls in cycle t        valid bit cleared at the end of cycle
                                         t + 2, strobes in t - 1 to u - 2
                                         dropped, a strobe in t - 2 or earlier
                                         taken
``range_active`` falls inside the        valid bit cleared at the end of cycle
setup and hold window of the edge that   t + 3 at the latest, a strobe in
ends cycle t                             t - 1 taken or dropped whole
STATUS bit 3                             ``range_active`` two cycles late, and
                                         0 in the first two cycles after the
                                         block leaves reset
=======================================  ======================================

A strobe in t - 2 of a fall is taken at the end of cycle t + 1 and can
start a waiting job in cycle t + 2, the cycle at whose end the valid bit
clears, while STATUS bit 3 already reads 0. Strobes in consecutive cycles
are all taken. A strobe is therefore lost only in the cycles around a
reset of either block, and once a reset has cleared the valid bit, only a
strobe given after that reset sets it again.

A job at the head of the queue that passes its checks starts when both of
these hold:

- WAIT is clear, or the valid bit is set and LAST_FRAME is at or past
  FRAME as serial numbers, that is (LAST_FRAME - FRAME) mod 2^32 < 2^31,
- the previous job has issued every read of its tiles, and at most one job
  is in flight (a job is in flight from its start to its completion).

The rule is evaluated on the registered LAST_FRAME. A completion that
arrives before the job is queued starts it as soon as it reaches the head.
A job pushed into an empty queue in cycle t reaches the head in cycle t + 1.
A TDM job is started or rejected no earlier than three cycles after it
reaches the head, because M_s is found then, so one pushed into an empty
queue in cycle t leaves it in cycle t + 4 at the earliest.

The host must not let the range processor write a cube again before the
job that reads it has completed. A WAIT job whose frame never completes
waits until it is flushed.

2.4 Flush
---------

A write of CTRL with FLUSH set removes every job in the queue that has not
started. A job that starts in the cycle of the write is not removed. Each
removed job gets a completion record with status FLUSHED and zero counts,
pushed one per cycle in queue order, and adds one to CNT_FLUSHED. Jobs in
flight are not stopped. A JOB_PUSH after the flush write is queued behind
the flushed jobs and is not removed.

2.5 Processing
--------------

A job first reads the 64-byte header of every chirp 0 to M - 1, in chirp
order, as one 2-beat burst each. Chirp k is used when every condition below
holds, and is missing otherwise:

- no read error in its header burst,
- header word 0 (frame number) equals FRAME, and word 1 bits 15:0 (chirp
  number) equal k,
- its profile, LOG2N, S and BIN_FIRST equal the job's,
- its effective bin count is at least OFFSET + R.

A missing chirp is not read again, its samples are zero, and it is counted
in the job's missing chirps. The chirps of another length after a chirp
length change of the range processor are therefore missing, never mixed in.
When the header pass ends with missing chirps, one MISSING record with the
count is written to the error log and CNT_MISSING is advanced by the count.

The range bins are then read in tiles of G consecutive bins, G the largest
multiple of 4 with G x M x C at most the tile half of the build, capped at
64. Tile j holds rows jG to min(R, (j + 1)G) - 1. For each used chirp k in
ascending order, and for each channel c in ascending order, the tile's bins
of that chirp and channel are read as one burst of ceil(bins / 4) beats,
split where it would cross a 4 KB boundary. A tile of a job whose chirps
are all missing makes no read and is complete as soon as it is issued. The
next job's header pass can overlap the processing of the previous job's
last tiles.

For each range bin the FFT takes the row's blocks in slot order t = 0 to
T - 1 (t = 0 alone in plain and DDMA mode) and, within a slot, in channel
group order g = 0 to C / P - 1. Sample n (0 to N_D - 1) of the block of
slot t and channel c is taken from chirp k = n T + t in TDM mode and from
chirp k = n otherwise, and is zero when n >= M_s or chirp k is missing.

The Doppler FFT needs N1 - N2 idle advances between the last sample of a
block of N1 points and the first sample of a following block of N2 < N1
points (Harar-RSP FFT Engine, section 4). The first block of a job whose
N_D is smaller than the previous job's therefore waits that long.

Every row is then computed as section 3 gives and written as section 4
gives. The job completes when every write of every row has its response.

2.6 Job cost
------------

The Doppler FFT takes P words per clock, so a job takes about
N_D x V_FFT x R / P cycles, plus the header pass, the first tile fill and
the last row drain. The host must budget for that figure. A job with M_s < N_D
pays for the padding, so it can take longer than its frame.

2.7 Modes
---------

In TDM mode the transmitters fire in turn, slot t on the chirps k with
k mod T = t, and the host's slot table gives the transmitter SLOT_TX[t] of
each slot. Every slot is transformed on its own M_s chirps, so a target
moving at d Doppler bins gains a phase of 2 pi d t / (N_D T) from slot 0 to
slot t, which the TDM rotation of section 3.5 removes.

In DDMA mode every transmitter sends on every chirp, and the transmitter
of code t (0 to T - 1) advances its phase by 2 pi t / B from one chirp to
the next, so it appears shifted by t W Doppler bins, W = N_D / B. The
spectrum of a row is cut into B bands of W bins. The T codes of a target
fill T neighbouring bands, counted circularly, and the E = B - T bands
after them hold no target. The cell buffer finds the run of E empty bands
for each output cell and reads every code from its band (section 3.6).
SLOT_TX[t] is the transmitter of code t.

In both modes the words of slot or code t and channel c form virtual
channel v = SLOT_TX[t] x C + c, so a cell holds the words of transmitter x
at v = x C to x C + C - 1 whatever the order of the slots. The host sets
the table so that the virtual array follows the antenna positions. The reset
value of the table is SLOT_TX[t] = t. In plain mode v = c. The throughput
job of section 8 is the budget's reference case.

3 Numerics
==========

3.1 Alignment
-------------

The operators are those of the Harar-RSP Numeric Format, section 1. A range
cube word w of chirp k stands for w x 2^e_k, where e_k is the chirp's output
exponent (header word 1, bits 31:24), and every component of the chirp lies
in -2^L_k to 2^L_k - 1, where L_k is its PEAK_BITS (header word 13,
bits 5:0). Over the used chirps the job's frame exponent is::

    E_f = max_k(L_k + e_k) - 22

and E_f = 0 when every chirp is missing. Chirp k's shift is
s_k = E_f - e_k, and each component of its words is aligned to::

    a = sat(rnd(w, s_k), 24)   (rnd gives 0 when s_k >= 33 and is a left
                                shift when s_k < 0)

so every aligned component of a chirp whose PEAK_BITS is right lies in
-2^22 to 2^22, and the tile word is 24 bits wide (I and Q). The saturation
only guards against a header whose PEAK_BITS is too small.

E_f follows the largest kept bin of every used chirp, not only the job's
bins. A job whose bins are far weaker than the strongest kept bin of its
chirps therefore keeps fewer bits. With 22 bits of alignment, bins 40 dB
below the strongest one still keep about 15 bits. Section 3.9 gives the
SQNR measured in such scenes.

3.2 Normalization and window
----------------------------

For each range bin b of a tile, pk_b is the largest absolute component of
its aligned words over all used chirps and channels of the job, and::

    n_b = 22 - bitlen(pk_b)    for 0 < pk_b < 2^22, else 0

Sample n (0 to N_D - 1) of a block of bin b, taken from chirp k as
section 2.5 gives, is::

    x[n] = rnd((a[k] << n_b) * WIN[n], 17)     for n < M_s and chirp k used
    x[n] = 0                                   otherwise

where a[k] is the aligned word of chirp k of that channel and bin and
WIN[n] is entry n of the job's window bank, an unsigned 18-bit value with
1.0 = 2^17. x is 25 bits wide (I and Q). Every slot of a TDM job uses the
same normalization and window.

3.3 Doppler FFT
---------------

The Doppler FFT is the forward transform of the Harar-RSP Numeric Format,
section 5, in fixed mode with W_IN = 25, LOG2_NMAX = 9 and W_OUT = 32, so
its shift is R_D = 2, and its twiddle table is that of N_MAX = 512::

    X[d] = sat(rnd(v[d], 2), 32)

for d = 0 to N_D - 1 in natural order. No stage can overflow and the
saturation is never reached.

3.4 Row exponent and cells
--------------------------

Every word of row b is written as its Doppler FFT output, 32 bits (I and
Q), after the TDM rotation of section 3.5 in TDM mode and the band choice
of section 3.6 in DDMA mode. The row exponent is::

    E_row = E_f - n_b + 2       when the row peak is above 0, else 0

so a written word X stands for X x 2^E_row in the units of the range
cube's words times 2^e_k, the same units for every chirp. The row peak is
the largest absolute component of the row's written words in plain and TDM
mode, and of every Doppler FFT output of the row, in every band, in DDMA
mode. A row of a job whose chirps are all missing is zero with exponent 0.

3.5 TDM rotation
----------------

In TDM mode every Doppler FFT output X of slot t and bin d is rotated.
With d taken as signed, d_s = d for d < N_D / 2 and d_s = d - N_D
otherwise, the phase in 2^-20 turns and the rotated word are::

    P = rnd(d_s x t x RECIP[T], 4 + LOG2ND) mod 2^20
    (c, s) = sincos(P)
    Y_i = sat(rnd(X_i c + X_q s, 16), 32)
    Y_q = sat(rnd(X_q c - X_i s, 16), 32)

where sincos is the generator of the Harar-RSP Numeric Format, section 3,
and RECIP[T] = rnd_away(2^24 / T) is taken from the table below. P is
about 2^20 d_s t / (N_D T), so Y is X turned by exp(-j 2 pi d_s t /
(N_D T)). Slot 0 is rotated by sincos(0) like the others. Words of plain
and DDMA jobs pass unchanged. The magnitude of a Doppler FFT output is
below 2^30.5, so the saturation is never reached.

===  ==========  ===  ==========  ===  ==========  ===  ==========
T    RECIP[T]    T    RECIP[T]    T    RECIP[T]    T    RECIP[T]
===  ==========  ===  ==========  ===  ==========  ===  ==========
1    16,777,216  4    4,194,304   7    2,396,745   10   1,677,722
2    8,388,608   5    3,355,443   8    2,097,152   11   1,525,201
3    5,592,405   6    2,796,203   9    1,864,135   12   1,398,101
===  ==========  ===  ==========  ===  ==========  ===  ==========

3.6 DDMA band choice
--------------------

In DDMA mode a row holds the Doppler FFT output X_c[m] of every channel c
and bin m = 0 to N_D - 1. The bin power and the power of a run of E bands
starting at band s are, for each output cell d = 0 to W - 1::

    P[m]    = sum over c of (X_c,i[m]^2 + X_c,q[m]^2)
    Q_d(s)  = sum over e = 0 to E - 1 of P[d + ((s + e) mod B) W]

both exact. The start s* is the smallest s in 0 to B - 1 at which Q_d(s)
is smallest, and the band of code 0 is BAND = (s* + E) mod B. Word v =
SLOT_TX[t] x C + c of cell d is X_c[d + ((BAND + t) mod B) W], for t = 0 to
T - 1. The cell's unambiguous Doppler bin is d + BAND x W, in the natural
order of section 4.1.

Equal runs are resolved by the smallest s alone, never by the order of the
comparisons. A row whose bands hold equal power, such as a zero row or
noise whose sums happen to tie, therefore takes s* = 0 and BAND = E. Two
targets of one range bin whose bins differ by a multiple of W share every
output cell d that they reach. Their codes then fill up to 2T bands, the
choice above still takes the run of least power, and the cell carries the
words of the bands after that run, which belong to one target, to the
other or to both. Targets whose bins differ by other than a multiple of W
have their peaks in different cells. A window widens each peak over the
neighbouring bins, so a target one cell away still puts power into the
bands of the other's cell, and where that leaves fewer than E empty bands
the cell can take the other target's band (a Hann window over N_D = 64,
B = 8, T = 4, targets in cells 4 and 5).

3.7 Power
---------

The power of cell d is the exact sum over the cell's V virtual channels of
I_v^2 + Q_v^2 of its written words, S_d < 2^70 for every legal V. In DDMA
mode it equals the sum of P[m] over the T chosen bands, that is the sum of
P[d + bW] over every band b less Q_d(s*). It is written as a 32-bit word::

    PE = bitlen(S_d) - 22, PM = S_d >> PE     for S_d >= 2^22
    PE = 0,                PM = S_d           otherwise

with PE in bits 31:26, PM in bits 25:4 and BAND in bits 3:0 (BAND of
section 3.6 in DDMA mode, 0 otherwise). The power is PM x 2^PE x
2^(2 E_row) in the units of section 3.4, so within a row the words compare
as unsigned integers after a shift right by 4, and rows on different
exponents compare after 2(E_row1 - E_row2) is added to PE. No legal V or
full-scale row can overflow the word.

3.8 Rounding points
-------------------

The rounding points of the Doppler path are listed below, each with its
noise against a complex tone whose components fill the tile word
(2^22), per sample before the FFT's gain. A tone reaches SQNR well above
70 dB when the points add up to less than -80 dB against it.

==========================  ===============================  ==================
point                       rounding                         noise against tone
==========================  ===============================  ==================
alignment (3.1)             rnd to the tile LSB              about -140 dB
window (3.2)                rnd by 17 bits                   about -140 dB
FFT twiddles                each twiddle product, 4 stages   about -134 dB
FFT output (3.3)            rnd by R_D = 2 bits              below -150 dB
TDM rotation (3.5)          18-bit sine and cosine, rnd by   about -100 dB
                            16 bits
==========================  ===============================  ==================

The alignment noise of a range bin rises by its distance below the frame
exponent's peak, so a bin 40 dB below the loudest kept bin of its chirps
keeps about 100 dB. The case frame_top_sqnr measures the whole path against
the float64 model, and frame_top_tdm_sqnr and frame_top_ddma_sqnr do so in
TDM and DDMA mode. The band choice of section 3.6 is a decision, and a
float64 sum can choose another band than the exact sum where two runs
nearly tie, which moves whole words. The float64 model of a DDMA job
therefore takes BAND from the exact sums and computes the words in
float64, so the SQNR measures the data path.

3.9 Measured SQNR
-----------------

The float64 model of a job starts from the range cube's words as stored,
each scaled by 2^e_k of its chirp, and applies the ideal window and the
Doppler FFT. Its difference from the rows is therefore the frame
processor's own loss, and the rounding of the range processor is not part
of it. The scenes below are measured over every cell of the job's rows,
each with ``make test TESTS=<case>`` on both builds, and every figure meets
the target of 70 dB except the last, which is reported.

========================  ==========  ==========  =============================================
case                      large       small       scene
========================  ==========  ==========  =============================================
frame_top_sqnr            103.05 dB   103.05 dB   Doppler tone on per-chirp exponents
frame_top_near_reflector  92.62 dB    92.66 dB    reflector 40 dB above the job's strongest bin,
                                                  in a kept bin outside the job's bins, chirp
                                                  exponents spread by 8
frame_top_near_reflector  72.63 dB    72.68 dB    the same reflector 60 dB above
frame_top_thermal         103.04 dB   103.03 dB   full-scale tone over complex Gaussian noise
                                                  100 dB below it per cell, in every channel
frame_top_thermal         39.26 dB    39.31 dB    rows of that scene that hold only the noise
========================  ==========  ==========  =============================================

The reflector scenes lie about 7 dB below the estimate of section 3.8,
because the job's bins average 3.5 dB below their strongest bin and the
reflector's largest component sits 3 dB below 2^L. At 60 dB the job keeps
about 12 bits and is within 3 dB of the target, so a job whose bins lie
much further below the strongest kept bin of its chirps misses 70 dB,
whatever its own bins hold, because PEAK_BITS covers every kept bin. In the
noise scene the rounding stays about 39 dB below the noise of the rows
without the tone, so it raises their noise floor by less than 0.001 dB.

4 Output Memory
===============

4.1 Rows
--------

Row r of a job is written at A = ROW_BASE + r x ROW_STRIDE: a 32-byte
header, then the N_c cells of section 2.2. Cell d is at A + 32 + 8 V d,
and its word for virtual channel v (section 2.7) at 8 v from there, with I
in the low 32 bits and Q in the high 32 bits, both signed and
little-endian. A row occupies 32 + 8 V N_c bytes. In plain and TDM mode
cell d is Doppler bin d in natural FFT order, bins N_D / 2 and above
standing for negative frequencies. In DDMA mode cell d is the output cell
of section 3.6, whose unambiguous Doppler bin is d + BAND x W with BAND
from its power word.

The row header is eight 32-bit words, word w at byte 4w. Reserved bits are
zero.

=====  ===========  ===========================================================
word   bits         field
=====  ===========  ===========================================================
0      31:0         frame number
1      15:0         job ID
1      31:16        row index r
2      10:0         range bin BIN_FIRST + OFFSET + r (modulo 2^11)
3      7:0          row exponent E_row, signed
3      11:8         LOG2ND
3      13:12        mode
3      19:16        T, as the job gives it in every mode
3      22:20        LOG2B, as the job gives it in every mode
4      31:0         row peak
5      15:0         chirps missing in the job
6      0            a read error zeroed data of this row
6      1            every chirp of the job is missing
7                   reserved
=====  ===========  ===========================================================

4.2 Power rows
--------------

Power row r is written at POWER_BASE + r x POWER_STRIDE, one 32-bit power
word per cell (section 3.7), cell d at byte 4d. It occupies
32 x ceil(N_c / 8) bytes, because it is written in whole beats, and the
words past cell N_c - 1 in its last beat are zero. Only a DDMA row with
W < 8 has such words.

4.3 Write rules
---------------

Bursts are INCR of 32-byte beats with every strobe set, at most 16 beats,
and never cross a 4 KB boundary. Up to eight bursts are outstanding. The W
data of a burst is offered from the cycle its address is offered and never
waits for ``m_axi_awready``. The header, cells and power row of a row can
be written in any order, and rows in any order within a job. A write
response other than OKAY is counted in CNT_BRESP and the job's write
errors, logged with the burst address and raises BRESP. The job still
completes.

4.4 Read rules
--------------

Reads use ARID 0, so data returns in request order. Bursts are INCR of
32-byte beats, at most 16 beats, and never cross a 4 KB boundary. Up to 64
bursts are outstanding. ``m_axi_rready`` is high outside reset, because a
burst is requested only when its space in the tile buffer is free. A read
response other than OKAY on any beat zeroes the data of that beat. The
burst is counted once in CNT_RRESP and the job's read errors, logged once
with its address, and raises RRESP. A header burst with an error makes its
chirp missing. A tile burst with an error sets bit 0 of word 6 in the
headers of the tile's rows.

5 Completion
============

When a job completes, is rejected or is flushed, its completion record is
pushed into a four-entry queue, and JOB_DONE is raised if the job asked for
it with IRQ (done jobs only). Records are pushed in the order in which
jobs finish. A job finishes when its last write response is in, and a
rejected or flushed job when it leaves the queue. When a done job and a
rejected or flushed job finish in one cycle, the done job's record is
pushed first and the other one cycle later. The record holds the fields
below.

================  =============================================================
field             meaning
================  =============================================================
ID                the job's ID
STATUS            0 DONE, 1 REJECTED, 2 FLUSHED
CAUSE             rejection causes (section 2.2), 0 otherwise
FRAME             the job's FRAME
ROWS              rows written (R when done, else 0)
MISSING           chirps missing
READ_ERRORS       read bursts with an error response, saturating at 65,535
WRITE_ERRORS      write bursts with an error response, saturating at 65,535
================  =============================================================

A record that finds the queue full, and no CPL_POP in the same cycle, is
lost. It is counted in CNT_CPL_LOST and a CPL_OVF record with the job ID
and the frame number as detail is written to the error log. JOB_DONE is
still raised for a done job that asked for it.

6 Registers
===========

6.1 Access
----------

Registers are 32 bits wide on a 12-bit APB4 byte address. A write with
``apb_pstrb`` other than all ones is refused. An access to an unmapped
address, a write to a read-only register and a refused write complete with
``apb_pslverr`` high and change nothing. A read of a write-only register
returns zero. Every access completes in its access phase without wait
states. The access types are RW, RO, W1C and WO as in the range
processor's datasheet.

6.2 Map
-------

The registers are listed below with their reset values.

=======  ================  ====  ================  ====================================
offset   name              type  reset             fields
=======  ================  ====  ================  ====================================
0x000    ID                RO    0x48524650        block identifier
0x004    BUILD             RO    build             4:0 N_CHANNELS, 13:12 N_LANES,
                                                   19:16 LOG2 of the largest N_D (9)
0x008    CTRL              WO    0x0               0 FLUSH
0x00C    STATUS            RO    0x0               0 job in flight, 1 job running
                                                   its header pass, 2 LAST_FRAME
                                                   valid, 3 ``range_active`` through
                                                   its synchronizer (2.3), 6:4 jobs
                                                   queued, 10:8 completions queued,
                                                   13:12 window banks in use
0x010    LAST_FRAME        RO    0x0               last range completion seen
0x014    IRQ_STATUS        W1C   0x0               one bit per interrupt (6.4)
0x018    IRQ_ENABLE        RW    0x0               one bit per interrupt
0x040    JOB_CUBE_BASE     RW    0x0               CUBE_BASE
0x044    JOB_CHIRP_STRIDE  RW    0x0               CHIRP_STRIDE
0x048    JOB_CHAN_STRIDE   RW    0x0               CHANNEL_STRIDE
0x04C    JOB_FRAME         RW    0x0               FRAME
0x050    JOB_EXPECT        RW    0x0               1:0 PROFILE, 7:4 LOG2N, 19:8 S,
                                                   30:20 BIN_FIRST
0x054    JOB_SIZE          RW    0x0               10:0 M, 19:16 LOG2ND
0x058    JOB_BINS          RW    0x0               10:0 OFFSET, 27:16 R
0x05C    JOB_MODE          RW    0x0               1:0 MODE, 7:4 T, 10:8 LOG2B,
                                                   12 WIN_BANK, 13 WAIT, 14 IRQ
0x060    JOB_ROW_BASE      RW    0x0               ROW_BASE
0x064    JOB_ROW_STRIDE    RW    0x0               ROW_STRIDE
0x068    JOB_POWER_BASE    RW    0x0               POWER_BASE
0x06C    JOB_POWER_STRIDE  RW    0x0               POWER_STRIDE
0x070    JOB_PUSH          WO    --                15:0 ID; pushes the staged job
0x074    JOB_SLOTS0        RW    0x76543210        SLOT_TX[t] in bits 4t + 3:4t,
                                                   t = 0 to 7
0x078    JOB_SLOTS1        RW    0x0000BA98        SLOT_TX[8 + i] in bits
                                                   4i + 3:4i, i = 0 to 3
0x080    CPL_JOB           RO    0x0               15:0 ID, 17:16 STATUS,
                                                   31:24 CAUSE
0x084    CPL_FRAME         RO    0x0               FRAME
0x088    CPL_ROWS          RO    0x0               11:0 ROWS, 31:16 MISSING
0x08C    CPL_ERRORS        RO    0x0               15:0 READ_ERRORS,
                                                   31:16 WRITE_ERRORS
0x090    CPL_POP           WO    --                removes the oldest record
0x0A0    ERR_HEAD          RO    0x0               3:0 code, 31:16 job ID
0x0A4    ERR_DETAIL        RO    0x0               detail
0x0A8    ERR_POP           WO    --                removes the oldest record
0x0AC    ERR_STATUS        RO    0x0               4:0 records held, 8 a record was
                                                   lost (cleared with LOG_OVF)
0x0C0    CNT_JOBS          RO    0x0               jobs done
0x0C4    CNT_JOB_REFUSED   RO    0x0               JOB_PUSH writes refused
0x0C8    CNT_REJECTED      RO    0x0               jobs rejected
0x0CC    CNT_FLUSHED       RO    0x0               jobs flushed
0x0D0    CNT_MISSING       RO    0x0               chirps missing
0x0D4    CNT_RRESP         RO    0x0               read bursts with an error
0x0D8    CNT_BRESP         RO    0x0               write bursts with an error
0x0DC    CNT_CPL_LOST      RO    0x0               completion records lost
0x0E0    CNT_LOG_LOST      RO    0x0               error records lost
0x100    WIN_ADDR          RW    0x0               8:0 index, 12 bank
0x104    WIN_DATA          WO    --                17:0 value; written at WIN_ADDR,
                                                   which then advances by one
=======  ================  ====  ================  ====================================

Counters are 32 bits and wrap. ERR_HEAD and ERR_DETAIL and the CPL
registers read zero when their queue is empty.

6.3 Queues and tables
---------------------

A write of JOB_PUSH pushes a job made of the staged registers and the
written ID. It is refused, and counted in CNT_JOB_REFUSED, when the queue
holds four jobs and no job leaves the queue (starts, is rejected or is
flushed) in that cycle. A write of CPL_POP or ERR_POP removes the oldest
entry and is refused when its queue is empty, even when a push arrives in
the same cycle. Every queue takes a push in the cycle in which its oldest
entry is removed, even when it is full.

A write of WIN_DATA stores the value at entry WIN_ADDR[8:0] of bank
WIN_ADDR[12] and then advances the index by one (from 511 to 0). It is
refused when the bank is in use. A bank is in use from the cycle in which a
job that names it starts through the cycle in which its completion record is
pushed, whether or not the completion queue keeps the record, so a window
write in a job's start cycle to its bank is refused.
The window banks are RAM and are not reset, so a job must only use a bank
that the host has written. Window entries are read back by no register.

6.4 Interrupts
--------------

``irq`` is high while any bit of IRQ_STATUS & IRQ_ENABLE is set. The bits
are set by the events below and cleared by writing one. An event in the
cycle of a write that clears its bit leaves the bit set.

===  ===========  ===================================================
bit  name         set when
===  ===========  ===================================================
0    JOB_DONE     a done job with IRQ set pushes its completion
1    ERROR        any record is written to the error log
2    LOG_OVF      a record is lost because the error log is full
3    RRESP        a read response other than OKAY
4    BRESP        a write response other than OKAY
5    REJECT       a job is rejected
===  ===========  ===================================================

7 Error Log
===========

The error log holds 16 records. A record holds a code, the job ID and a
32-bit detail. Records that meet in one cycle are written in the order
CPL_OVF, job sequencer, cube fetch, cube writer. The job sequencer gives
its own records one at a time in the order of their events. A record that finds the log full, and
no ERR_POP in the same cycle, is lost, counted in CNT_LOG_LOST, and sets
ERR_STATUS bit 8 and LOG_OVF. The codes are listed below.

====  ==========  ==============================================================
code  name        detail
====  ==========  ==============================================================
1     REJECT      rejection causes
2     MISSING     chirps missing, written when the header pass ends
3     RRESP       address of the read burst
4     BRESP       address of the write burst
5     CPL_OVF     the job's FRAME
====  ==========  ==============================================================

8 Flow Control and Throughput
=============================

The read side stops only when both tile halves are taken. The Doppler path
stops only when both row halves of the cell buffer are full, and the cube
writer drains a full row half at its own pace. Nothing is dropped inside
the block, so backpressure on either AXI port only slows the job.

The throughput job (M = 32, C = 16, R = 1,024, N_D = 32) passes its 524,288
words through the FFT at two a clock in 262,144 cycles and must complete
within 439,910 cycles of its start with random stalls on every AXI channel
and a read latency of 32 to 128 cycles. Four such jobs back to back never
fill the job queue when the host pushes one every 439,910 cycles.

Under the same stalls and latency, the TDM job of the same channels and
bins (M = 64, T = 4, N_D = 16, V_FFT = 64) passes 1,048,576 words in
524,288 cycles and must complete within its frame's 879,821 cycles, and the
DDMA job (M = N_D = 32, T = 4, B = 8, V_FFT = 16) passes 524,288 words in
262,144 cycles and must complete within 439,910 cycles.

9 Reset
=======

``rst_n`` is asserted asynchronously and released through a two-flop
synchronizer, so the block leaves reset on the second rising edge of
``clk`` after ``rst_n`` rises. While in reset:

- ``m_axi_arvalid``, ``m_axi_rready``, ``m_axi_awvalid``, ``m_axi_wvalid``,
  ``m_axi_bready``, ``apb_pready`` and ``irq`` are low,
- every register, queue, counter, state machine and the error log return to
  their reset values, and no job is in flight,
- reads and writes in flight are abandoned, so the AXI subordinate must
  tolerate a manager reset with transfers in flight,
- a strobe on ``range_done_valid`` is lost.

An APB access started in the first cycle after ``rst_n`` rises is held with
wait states until the block leaves reset and then completes normally. The
window banks are not reset.

A reset of the range processor alone, at any time, clears LAST_FRAME's
valid bit, starts no job on a completion sampled at the reset and changes
nothing else. The range processor's ``active`` falls no later than its
completion outputs change (Harar-RSP Interface Datasheet, section 9) and
stays low until the second edge after that block's ``rst_n`` rises, so the
synchronizer takes a clean 0 at the edge after the one near the fall. A
sample taken at an edge near the fall can mix two frame numbers, but it
leaves the third stage in a cycle in which the synchronized
``range_active`` is low, so it is dropped. A strobe sampled cleanly before
the reset is taken or dropped whole, because only the synchronized
``range_active`` and the third stage's valid bit decide it. With the range
processor's ``rst_n`` asserted in cycle t, no strobe of cycle t or later is
taken until the range processor has left reset, and the valid bit is clear
from the end of cycle t + 3 until a strobe given after that is taken.

10 Limits
=========

A chirp's header is written once every bin burst of the chirp has been
issued, before their responses. A range frame with write errors can
therefore leave stale bins under a header that carries the right frame
number, and the frame processor cannot see it. The host must check the
range processor's completion record (its write errors) before it uses the
rows of a job on that frame.
