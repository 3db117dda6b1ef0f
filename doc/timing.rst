.. ----------------------------------------------------------------------------
.. timing.rst : synthesis and timing of Harar-RSP at 320 MHz
.. ----------------------------------------------------------------------------

=====================================
Harar-RSP Synthesis and Timing Sheet
=====================================

:Release: 1.2

1 Setup
=======

Harar-RSP is synthesized for one clock, ``clk``, at 320 MHz (3.125 ns), at
the slow corner of the ASAP7 kit. The settings are listed below.

=================  ====================================================
item               setting
=================  ====================================================
corner             SS, 0.63 V, 100 C (NLDM Liberty)
cells              regular Vt only, with the platform's dont-use list
macros             fake RAM and register-file Liberty models, read last
build              large (N_CHANNELS=16, N_STREAMS=4, N_LANES=2,
                   LOG2_NMAX=11), SYNTHESIS defined
registers          kept in their own polarity
constraints, top   ``syn/hrs_top.sdc``
constraints, unit  ``syn/hrs_unit.sdc``
=================  ====================================================

Only regular-Vt cells are allowed. They are the platform's primary Vt, whose
cell LEF the layout reads, and the low-Vt sets would add leakage to a design
that is pipelined to meet the clock without them.

The constraints are listed below. Times are in ps, the unit of the cell
libraries.

=================  ==========  =========
item               top         unit
=================  ==========  =========
period             3125        3125
setup uncertainty  150         150
hold uncertainty   30          30
input delay, max   1250 (40%)  781 (25%)
input delay, min   40          40
output delay, max  1250 (40%)  781 (25%)
output delay, min  40          40
logic inside, max  1725        2194
=================  ==========  =========

The setup uncertainty holds room for jitter and for the skew of the clock
tree, which synthesis does not build. At the top every port is taken to meet
a register of the neighbouring block, whose logic takes up to 40% of the
period. The last row is the time that the maximum port delay leaves to the
logic between a port and a flip-flop inside. The unit budget times a unit
alone and does not add up across a unit port. A path from a flip-flop of one
unit through its output logic and the next unit's input logic to a flip-flop
meets both unit budgets with up to 4,388 ps, against a period of 3,125 ps.
Unit budgets would compose only if the delays on the two sides of a port
added up to at least the period less the setup uncertainty (1,488 ps each).
The paths that this leaves without a layout sign-off are given in section
6.5. For trials, ``make synth-unit`` takes other maximum input and output
delays from ``UNIT_INPUT_MAX`` and ``UNIT_OUTPUT_MAX`` (ps), and without
them it applies the quarter period of the table. ``rst_n`` is not timed from
its port. At the top it only clears the reset synchronizer, and inside the
top it reaches asynchronous clear pins only, whose recovery is timed after
layout builds the reset tree. The APB inputs that the protocol holds from
the setup phase (``apb_psel``, ``apb_pwrite``, ``apb_paddr``,
``apb_pwdata``, ``apb_pstrb``, ``apb_pprot``) have two clocks to
``apb_prdata``, ``apb_pready`` and ``apb_pslverr``, because the read data is
sampled at the end of the access phase. This is the only multicycle path.

2 Reading the figures
=====================

Every run gives two slacks. The estimate slack is the result note of
synthesis, which times the netlist with the wires of a rough placement, the
clock tree and the buffers at the ports, fitted to the router. Synthesis
sizes every path down until it just meets the clock by this estimate, so a
met clock shows a few ps of spare time, and the figure says whether the
clock is met, not by how much. The ideal-clock slack is the static timing of
the same netlist with an ideal clock and wires by fan-out alone. It reads
lower on the paths that were sized down, and lowest on paths through nets
of high fan-out, which layout buffers.

A unit is taken to meet the clock when its estimate slack is zero or more,
and ``make synth-unit`` fails otherwise. Each of the four tops of
``make synth`` must also meet the clock in the ideal-clock report, with a
worst slack of zero or more and no failing end, and ``make synth`` fails
otherwise. The unit syntheses inside ``make pnr`` are held to the estimate
alone, because the routed slack of section 6 signs them off. In the final
``make pnr`` on commit f6e7fd7 (section 6.3) the synthesis of the small
build's chirp buffer read -122.4 ps on 60 failing ends in the ideal-clock
report of its ``make.log``, while its routed unit meets setup at WC by
515.6 ps (section 9.4).

3 Units
=======

Every unit was synthesized on its own with ``make synth-unit UNIT=<unit>``,
with ``PARAMS`` where the table names parameters. The rows of
``hrs_condition``, ``hrs_compensate``, ``hrs_deskew``, ``hrs_window``,
``hrs_dma`` and ``hrs_regs`` were run after the changes of section 5.2, and
the rows of ``hrs_mitigate`` and ``hrs_estimator`` after those of sections
5.5 and 5.6. The row of ``hrs_bin_select`` was run after bin selection came
to take its span once a block. The other rows are
from the runs after the changes of section 5.1 and were not run again. The
figures are listed below.

============================================  ========  ==========  ======  ======
unit (parameters)                             estimate  ideal       cells   area
                                              (ps)      clock (ps)          (um2)
============================================  ========  ==========  ======  ======
hrs_ingest                                    1083      1035        869     115
hrs_condition                                 295       42          34286   4779
hrs_chirp_timing                              2         59          8394    1213
hrs_chirp_buffer                              4         -444        22913   110498
hrs_mitigate (N_CHANNELS=16 N_LANES=2)        120       219         48497   7548
hrs_compensate (W_IN=18 NORMALIZE=1)          338       306         26941   3878
hrs_compensate (W_IN=22 STEP3=1)              143       39          26826   3879
hrs_fft, engine A (W_IN=22 W_OUT=22)          421       87          126998  49742
hrs_fft, engine C (W_IN=29 W_OUT=32 FIXED=1)  84        74          138174  53077
hrs_deskew                                    13        -228        23950   3497
hrs_window                                    252       481         8770    5358
hrs_bin_select                                924       763         1368    199
hrs_dma                                       98        128         29243   6301
hrs_regs                                      58        79          49296   8279
hrs_ref_extract                               3         -67         9266    1552
hrs_estimator (LOG2_NMAX=11)                  44        28          66341   35673
============================================  ========  ==========  ======  ======

Every unit meets the clock by the estimate, and both FFT engines also meet
it by the ideal clock. The latest path of each unit by
the estimate and its worst path by the ideal clock are listed below, with
the register tags of the netlist left out.

================  =====================================  =======================================
unit              latest path, estimate                  worst path, ideal clock
================  =====================================  =======================================
hrs_ingest        cfg_clip_level to ingest_cond_clip     the same
hrs_condition     regs_cond_cfg to dc_i_q (DC loop)      the same
hrs_chirp_timing  regs_timing_enable to timing_cond_tag  regs_timing_enable to frame_active_q
hrs_chirp_buffer  cond_cbuf_clip to peak_s1              cond_cbuf_clip to peak_s1
hrs_mitigate      be_en to line_step_i (repair)          ctrl_s to det_out_close_right (detect)
hrs_compensate    sincos_out_trig to a rotation product  the same
hrs_fft, A        be_en to a twiddle table copy          write bank to a reorder RAM address
hrs_fft, C        span-8 output to the span-4 delay      write_valid_w1 to a reorder RAM address
hrs_deskew        be_en to bin_phase_s1                  the same
hrs_window        window_s2 to a product                 the same
hrs_bin_select    bs_in_sb to span_stop_s1               bs_in_sb to span_stop_s1
hrs_dma           cbuf_be_slots to m_axi_wdata           the same
hrs_regs          apb_paddr to apb_prdata                the same
hrs_ref_extract   sample_s4 to residual                  sample_s4 to residual
hrs_estimator     buffer select to the accumulators      E shift to the fit output
================  =====================================  =======================================

Most of the worst paths by the ideal clock that remain start at a port of
the unit and carry its input budget of 781 ps (``be_en``,
``cond_cbuf_clip``, ``regs_cond_cfg``), or start at a register of high
fan-out (the delay-line ``phase_q``, the table outputs ``rom_cos`` and
``rom_sin``, the sine and cosine register of ``hrs_sincos``). In the top,
``regs_cond_cfg`` and ``be_en`` leave registers.

4 Top
=====

``make synth`` synthesizes and times all four tops in turn. Its steps are
``make synth-range``, the large build of ``hrs_top`` of this section,
``make synth-small`` (section 9), and ``make synth-frame`` with
``FRAME_BUILD=large`` and ``FRAME_BUILD=small`` (section 7). A step that
fails fails the target once the other steps have run. Before commit
7eeb287 plain ``make synth`` was the large build alone, the target now
named ``make synth-range``, and every earlier run of this sheet that names
``make synth`` was made with that target.

Since commit f6e7fd7 each step must meet the clock in both reports of
section 2, with no failing end.

The final run of ``make synth`` was made on a clean clone of commit f6e7fd7
with an empty ``HOME``, on a machine of 8 cpus and 23 GiB, while
``.ci/run`` ran on another clone on the same machine. The times are
therefore those of a loaded machine. The whole target took 218 s of
wall-clock time (3:38) and at most 3.1 GiB of resident memory in one
process. All four steps passed, and their figures are listed below.

======================================  ========  ==========  =====  =======  =======  =======  ====
step                                    estimate  ideal       fail-  cells    regis-   area     time
                                        (ps)      clock (ps)  ing             ters     (um2)    (s)
======================================  ========  ==========  =====  =======  =======  =======  ====
``make synth-range``                    +76       +11.89      0      850,952  169,883  364,119  114
``make synth-small``                    +39       +28.03      0      465,193  106,831  125,188  55
``make synth-frame FRAME_BUILD=large``  +35       +93.98      0      254,944  56,557   230,472  25
``make synth-frame FRAME_BUILD=small``  +34       +56.78      0      189,153  46,479   84,910   24
======================================  ========  ==========  =====  =======  =======  =======  ====

The failing column counts the failing ends among the 5,000 worst by the
ideal clock. Both frame builds also list no input path to any of the 407
bits of AXI4 outputs and ``irq`` (section 7.5). The range processor's RTL
and top constraints are those of merge 617c6e2 and the frame processor's
those of commit 74e090a. Each step gave the slacks, cells, registers, area,
latest path and worst end of the last run of its tree again, those of runs
8 and 7 of section 9.3 and runs 17 and 18 of section 7.4. The margins of
+11.89 ps and +28.03 ps by the ideal clock are small against the moves of
the earlier runs below.

Each earlier run below was made on the tree that it names.

The whole top was synthesized with ``make synth`` in the large build after
the mitigation and estimator changes of sections 5.5 and 5.6, with every
unit in it. It took 439 s on four threads. Both reports meet the clock, and
the figures are listed below.

=================  =======================
item               value
=================  =======================
estimate slack     +72 ps
ideal-clock slack  +18.6 ps
failing ends       0 of the 5,000 listed
cells              845,128
registers          168,933
area               363,461 um2
=================  =======================

The latest path by the estimate runs from the register file's deferred-write
flag to ``apb_prdata`` on the two-cycle APB read path. The worst end by the
ideal clock runs from the block-exponent peak register of FFT engine A to
the address of a reorder RAM macro.

The final tree adds the chirp timing and register fixes of the same work,
with no change to the estimator. Its ``make synth`` run is listed below.

=================  =======================
item               value
=================  =======================
estimate slack     +63 ps
ideal-clock slack  -57 ps
failing ends       10 of the 5,000 listed
cells              845,549
registers          169,135
area               363,529 um2
=================  =======================

Every failing end lies in the estimator: the coefficient unit's multiply
(``operand_b_s1`` to ``low_high_s1``, -57 ps and -32 ps) and the decision's
gate difference and tracking filter (-18 ps and -7 ps). The estimator's RTL
is the same as in the run above, so the move comes from synthesis sizing
the design anew. A run of the same tree with ``apb_penable`` in the gate of
``apb_prdata`` missed by 102 ps by the estimate on that port-to-port path,
and the gate was taken out again (Harar-RSP Control and Output, section
1.1). The earlier runs below led to the changes of section 5.

The release tree adds the estimator's extra register stages and queueing,
the basis LOADED state, the control interface rules and the frame-table
refusal. In a first run of it the ideal-clock report missed by 128.8 ps on
15 ends, all from ``apb_paddr`` through the pop decode of the error log and
the completion queue into CNT_LOG_LOST and CNT_CPL_LOST. The register file
now counts those two losses one cycle late, and the ``make synth`` run of
the release tree is listed below.

=================  =======================
item               value
=================  =======================
estimate slack     +54 ps
ideal-clock slack  +18.4 ps
failing ends       0 of the 5,000 listed
cells              849,124
registers          169,775
area               363,957 um2
=================  =======================

The latest path by the estimate runs from the register file's deferred-write
flag to ``apb_prdata`` on the two-cycle APB read path, and the worst end by
the ideal clock from the block-exponent peak register of FFT engine A to the
address of a reorder RAM macro, as in the first run above.

The sign-off items after release 1.0 changed the read-data gate and the
queue pops of the register file and the reference extractor's magnitude
window. With the gate and window changes alone, ``make synth`` met the
clock by the estimate (+61 ps) and missed by the ideal-clock report
(-44.2 ps on 63 ends), all from ``apb_paddr`` through the full refusal to
the pop select of the error log, which drives its 16 words, and to three
seed shadows. The same target on the release tree (e46f67f) gave +54 ps and
+18.4 ps again, so the move came from synthesis sizing the changed decode
anew. The pops now take a decode of their own (Harar-RSP Control and
Output, section 1.2), and the run of commit 309f3d8 is listed below.

=================  =======================
item               value
=================  =======================
estimate slack     +71 ps
ideal-clock slack  +21.0 ps
failing ends       0 of the 5,000 listed
cells              849,591
registers          169,775
area               363,899 um2
=================  =======================

The latest path by the estimate runs from the register file's deferred-write
flag to ``apb_prdata``, and the worst end by the ideal clock from the
block-exponent peak register of FFT engine A to the address of a reorder RAM
macro, as on the release tree. The run took 210 s on two threads.

The same target on commit 2c08e6b merged with 309f3d8 (section 6.3), and
again on merge 82b7347 of this tree with main, gave the same figures:
+26 ps by the estimate and +0.7 ps by the ideal clock, with no failing end
of the 5,000 listed, 849,929 cells, 169,857 registers and 364,095 um2. Its
worst end by the ideal clock lies in a projection multiply of the
estimator (``basis_s2`` to ``high_low_s1``).

The run before those changes, with the reference extractor, the estimator,
the chirp-buffer pool and the FFT engines of section 5.3 in the top, took
109 s. Its figures are listed below.

=================  =======================
item               value
=================  =======================
estimate slack     +72 ps
ideal-clock slack  -151 ps
failing ends       705 of the 5,000 listed
cells              841,670
registers          167,542
area               362,615 um2
=================  =======================

The top meets the clock by the estimate, whose latest path runs from the
register file's deferred-write flag to ``apb_prdata`` on the two-cycle APB
read path. It misses by the ideal-clock report. The failing ends fall in
four groups, listed below with the worst slack of each.

=============================================  =======  ====
path                                           slack    ends
=============================================  =======  ====
interpolation reciprocal to its product        -151 ps  42
(``u_mitigate`` repair and detector)
``apb_paddr`` to the flops of the estimator's  -147 ps  613
basis and matrix tables
projection residual register to the first      -146 ps  46
products (``u_estimator.u_project``)
gate subtraction of the estimator's decision   -62 ps   4
=============================================  =======  ====

After the estimator changes of section 5.6 the whole top was run again with
``make synth``. Its figures are listed below.

=================  =======================
item               value
=================  =======================
estimate slack     +72 ps
ideal-clock slack  -75 ps
failing ends       28 of the 5,000 listed
cells              841,365
registers          168,687
area               363,204 um2
=================  =======================

Every failing end of that run lies in the interference detector and repair
(``u_mitigate``), which was not changed. The estimator's worst ends by the
ideal clock are +13 ps on the gate subtraction, +119 ps on the projection
products and +301 ps from ``apb_paddr`` to the basis RAM enables, and no
table flop is among the ends listed. A run of an intermediate state, before
the last change of section 5.6, gave +96 ps by the estimate and -12 ps by
the ideal clock with one failing end in ``u_mitigate``. The mitigation's
worst end thus moved between -12 ps and -151 ps without a change of its own.

A run of the previous state of the tree, before the last estimator and
chirp-buffer changes and with the extractor's residual sum and the taper
gain split (section 5.4), gave +105 ps by the estimate and -20 ps by the
ideal clock, with three failing ends. The figures of one unit in the top
move when another unit changes, because synthesis sizes every path anew.
A first run of the top, long before these changes, missed by 27 ps by the
estimate, from ``apb_penable`` through the register read path to
``apb_prdata``. The read data now follows ``apb_psel``, which is held from
the setup phase, so the enable left that path. A run before the APB
multicycle path was added missed by 449 ps, on ``apb_paddr`` to
``apb_prdata``.

5 Changes for timing
====================

Every change below keeps the behaviour at the unit's ports bit for bit and
keeps the unit's latency.

5.1 Twiddle multiplier and chirp buffer
---------------------------------------

The changes below were made to shorten the paths named. The slacks are
those of ``make synth-unit`` before and after the change.

=======================  ================================  =============  ============
file                     path                              estimate (ps)  ideal (ps)
=======================  ================================  =============  ============
hrs_fft_twiddle_mult.sv  table value to product, engine C  8 to 1         -477 to -334
hrs_fft_twiddle_mult.sv  table value to product, engine A  16 to 9        -288 to -239
hrs_chirp_buffer.sv      stream peak, stage p1             1 to 4         -433 to -444
hrs_chirp_buffer.sv      bank peak, stage p2               met            -202 to -42
=======================  ================================  =============  ============

The twiddle multiplier formed four full products of up to 39 x 18 bits in
one advance. Each table value is now split into a signed upper and an
unsigned lower half of 9 bits, as in ``hrs_rotate``, so advance 4 holds
eight products of up to 39 x 10 bits, and advance 5 adds them with the
rounding constant. The result is the same bit for bit. Engine A grew by
1.7% in area and engine C by 1.9%, for the extra product registers.

The chirp buffer took the largest of eight magnitudes per stream, and the
largest of four stream peaks per bank, through chains of compares. Both are
now trees of compares, with clipped samples and streams of the other bank
counting as zero, which gives the same maximum. The stream peak starts at
the unit's input ports and keeps its ideal-clock miss, which comes from the
input budget of the unit.

The FFT unit tests (``fft_fwd_large``, ``fft_inv_large``,
``fft_fixed_large``, ``fft_fwd_small``, ``fft_inv_small``,
``fft_fixed_small``, ``fft_sizes_large``, ``fft_sizes_small``) and the
front-end tests (``fe_frontend``, ``fe_condition``) passed on both
simulators after the changes.

5.2 Front end, compensator, rotation, window, DMA and registers
---------------------------------------------------------------

The changes below were made to shorten the paths named. The slacks are
those of ``make synth-unit`` with the parameters of section 3, run before
the changes on the same tree and again after them.

==========================  ================================  =============  ============
unit (file)                 path                              estimate (ps)  ideal (ps)
==========================  ================================  =============  ============
hrs_condition               parity and shift to the DC state  12 to 295      -269 to 42
hrs_compensate, step 1      log2n to the forward differences  0 to 338       -200 to 306
hrs_compensate, step 3      log2n to the forward differences  3 to 143       -104 to 39
hrs_deskew (hrs_rotate.sv)  sine and cosine to the products   17 to 13       -248 to -228
hrs_window                  table word to the products        8 to 252       52 to 481
hrs_dma                     frame index to the chirp product  50 to 98       30 to 128
hrs_regs                    write data to the enables         36 to 58       147 to 79
==========================  ================================  =============  ============

The ideal figure of ``hrs_deskew`` is that of its ``be_en`` input to its
own phase accumulator, which the change did not touch. Its rotation
products no longer appear among its failing ends. The ideal figure of
``hrs_regs`` is that of ``apb_paddr`` to ``apb_prdata``, which the unit
constraints time in one cycle and the top in two.

The whole top was synthesized with ``make synth`` on the same tree before
the changes and again after them. The figures are listed below.

=========================  ===========  ===========
item                       before       after
=========================  ===========  ===========
estimate slack             +43 ps       +67 ps
ideal-clock slack          -411 ps      -383 ps
failing ends, ideal clock  1,722        1,537
cells                      633,690      661,454
registers                  118,453      123,614
area                       305,634 um2  309,186 um2
=========================  ===========  ===========

After the changes every failing end of the top lies in ``u_fft_a``,
``u_fft_b``, ``u_fft_c`` and ``u_mitigate``. The worst end of each unit of
this section in the list of 5,000 worst ends is given below. A unit that is
not in the list has more slack than its last end (+349 ps after).

=================  ===========  ==========
instance           before (ps)  after (ps)
=================  ===========  ==========
u_condition (any)  -299         +146
u_step1            +42          not listed
u_step3            -64          +262
u_deskew           +37          +330
u_window           +3           +307
u_dma              -66          not listed
u_regs             -12          +91
=================  ===========  ==========

Synthesis sizes every path down until it just meets its estimate, so a
path only keeps ideal-clock slack when even its smallest build is short.
The changes therefore remove long carry chains and high fan-out from the
paths rather than adding margin to them. Synthesis also joins registers
that hold equal values, so plain register copies in the RTL do not split a
load.

The conditioner's DC update was one 34-bit sum behind a variable shift in a
loop of one cycle. The state is now held as ``high * 2^17 + low``, where
``low`` carries a pending carry of -2 to 1 in its two upper bits, and both
parts advance from the old state, so the loop holds sums of at most 19 bits.
The coefficients are read with the shift in s1 and registered, each is split
into two halves of 9 bits, and the gain products of the q sample take -GR
and -GI from registers of their own, so each coefficient register feeds the
products of one sample. The area of the unit grew by 20% and its registers
from 2,392 to 3,568 (Harar-RSP Front End, section 2.4).

The compensator's nine forward-difference registers are held in the same
way, as a 24-bit upper part, a 24-bit lower part and a pending carry of 0 to
3, and the shifted successor takes the sign of its upper part plus carry, so
the 48-bit wrap stays exact (Harar-RSP Rotation and Output Units, section
4.2). ``hrs_rotate`` splits the sample as well as the trig value, so its
first stage holds sixteen products of at most 12 x 10 bits. The window
registers the table word in s2, splits its products the same way, and rounds
and saturates in one stage with the bounds compared before rounding. The DMA
registers the frame descriptor in s3, forms the stride products in s4 and
adds them in s5. The register file takes ``apb_pwdata`` in the setup phase
(Harar-RSP Control and Output, section 1.1), so the late input no longer
reaches the write enables through the refusal of a DESC_PUSH with COUNT
zero.

The unit tests ``fe_condition``, ``fe_frontend``, ``ctrl_regs``,
``ctrl_regs_small``, ``ctrl_dma_large``, ``ctrl_dma_small``,
``dsp_compensate_step1``, ``dsp_compensate_step3``,
``dsp_compensate_small``, ``dsp_deskew_large``, ``dsp_deskew_small``,
``dsp_sincos``, ``dsp_window_large`` and ``dsp_window_small``, and the top
cases ``top_basic_large``, ``top_sqnr`` and ``top_regs``, passed on both
simulators after the changes. The ``dsp_`` tests were run with the block
sideband of their vector generator widened by the ``fit_id`` field, a change
that is not part of this tree. Without it they fail before and after these
changes on ``starts_with_first_a``, because the generator packs the
sideband without that field.

5.3 FFT engines
---------------

The FFT engines were changed again to meet the clock by the ideal-clock
report as well. The changes are listed below. They were measured together,
because synthesis sizes every path anew on each run.

=======================  ==================================================
file                     change
=======================  ==================================================
hrs_fft_twiddle_mult.sv  sample and table value split into halves, the
                         partial products of one weight summed over the two
                         terms first and the weights joined over two more
                         advances (seven advances instead of six), one kept
                         sample copy for each table
hrs_fft_twiddle_rom.sv   one kept output register for each half of every
                         sample component
hrs_fft_delay.sv         separate kept phase flops for the RAM pointer and
                         the output select
hrs_fft_bf_stage.sv      plain and turned sums and differences formed as
                         eight kept nets, the span-1 delay input kept as a
                         net
hrs_fft_reorder.sv       write address registered ahead of the RAMs
=======================  ==================================================

Synthesis joins registers that are equal from reset on. Before the change
one ``phase_q`` drove the pointers and output selects of all five RAM delay
lines of engine A, and the copies of this change therefore carry the
``keep`` attribute. In the span-1 stage the delay register is also the
butterfly's first operand, and synthesis moved the enable into the adder's
operands, which put ``be_en`` ahead of a 33-bit carry chain. In the -j
stages it shared one adder between the plain and the turned operands, which
put the position bits ahead of the carry chain. The slacks of engines A
and C before and after these changes are listed below, both from
``make synth-unit UNIT=hrs_fft`` with the parameters of section 3.

=========  =============  ==========  ==========
engine     estimate (ps)  ideal (ps)  area (um2)
=========  =============  ==========  ==========
A, before  6              -321        46260
A, after   421            87          49742
C, before  1              -1451       49676
C, after   84             74          53077
=========  =============  ==========  ==========

The before figures are a new run of the unchanged engines. For engine C it
gave -1,451 ps on the reorder buffer's write address, not the -334 ps on
the twiddle product that the first table of this section was measured
with. The engines grew by 8% (A) and 7% (C) in area, mostly for the
registers of the split product and the copies. The other parameter sets
gave the slacks below after the change, from the same target. Engine B adds
``INVERSE=1`` to engine A's parameters, and the small build adds
``N_LANES=1 LOG2_NMAX=10``.

====================  =============  ==========
engine                estimate (ps)  ideal (ps)
====================  =============  ==========
B                     405            516
A and B, small build  743            550
C, small build        256            283
====================  =============  ==========

Each engine's latency grew by one advance for each twiddle multiplier and
one for the reorder write register, and the result is the same bit for
bit. The FFT unit tests passed on both simulators after the change.

5.4 Extractor and taper gain
----------------------------

The reference extractor's 48-bit residual sum missed the ideal clock in the
top by 20 ps. It is kept as two 24-bit halves, the low half's carry added
to the high half one sample later, and the output rounding adds the pending
carry, so the residual is the same bit for bit. The taper gain register of
the interference repair drove 43 loads and now has one copy for each of the
I and Q products. The unit tests of both units and ``top_robustness`` passed
on both simulators after the change.

5.5 Interference mitigation
---------------------------

In the top the interpolation step product of the repair missed the ideal
clock by 151 ps, and the detector's level update and close registers by up
to 21 ps (section 4). The changes below were made to shorten those paths.

=================  ===================================================
file               change
=================  ===================================================
hrs_mit_repair.sv  difference split into a signed upper part of 10 bits
                   and an unsigned lower part of 9 bits, so stage 2
                   holds twelve products of at most 10 x 9 bits, joined
                   in stage 3, with one kept reciprocal copy for each
                   part and half
hrs_mit_detect.sv  both tests compared in stage 4 against the joined
                   product and registered, the window's 7 older terms
                   summed one stage early, activity and carry read from
                   the channel table one stage early, the threshold
                   product split over two halves of the level with one
                   kept copy of each threshold nibble for each half
=================  ===================================================

The reciprocal register drove the Booth selects of both parts' products,
and synthesis built each product's carry chain as a ripple of 19 full
adders behind them. The burst state took both compares and the table read
in the cycle that also decides a close, which enables every close
register. Synthesis joins the control records of the two lanes, so one
threshold register drove the threshold products of both lanes. After the
first two changes alone that product was the worst end of the unit
(-62 ps, ideal clock). The slacks of ``make synth-unit UNIT=hrs_mitigate
PARAMS="N_CHANNELS=16 N_LANES=2"`` on the same tree before and after the
changes are listed below.

==========================  ======  ======
item                        before  after
==========================  ======  ======
estimate slack (ps)         +27     +120
ideal-clock slack (ps)      +1      +219
failing ends, ideal clock   0       0
cells                       45,745  48,497
registers                   10,605  10,851
area (um2)                  7,342   7,548
==========================  ======  ======

Before the change the unit met both reports on its own, with its worst
ideal end on the step product (+1 ps), and missed only inside the top,
where synthesis sized the same paths smaller. The output is the same bit
for bit and the latency stays 137 enabled cycles. The unit tests
``refmit_mit_review``, ``refmit_mit_straddle``, ``refmit_mit_snr``,
``refmit_mit_stall``, ``refmit_mit_weak`` and ``refmit_mit_anchor`` and the
top cases ``top_robustness``, ``top_est_robust`` and ``top_est_wrap_burst``
passed on both simulators after the change. ``top_interference`` gave the
same figures as before (15.55 dB and 14.77 dB).

The whole top was synthesized again with ``make synth`` after the change.
Its figures are listed below.

=========================================  =======================
item                                       value
=========================================  =======================
estimate slack                             +59 ps
ideal-clock slack                          -99 ps
failing ends, ideal clock                  162, all in u_estimator
worst end of ``u_mitigate``, ideal clock   +98 ps
cells                                      841,975
area                                       362,855 um2
=========================================  =======================

The worst end of ``u_mitigate`` in the top runs from the sample index of
stage 5 through the burst state to the close registers of the detector.

5.6 Estimator host port, projection and tracking filter
-------------------------------------------------------

The three estimator groups of section 4 were cut in the RTL. A host table
write now passes a register stage in ``hrs_est_tables`` before it reaches
the matrix flops, the row staging and the basis RAMs, and the register file
gives the table read its own short enable, so the APB address reaches one
flop of the tables instead of 613 ends. The equivalence checker found the
register file's netlists before and after that change equivalent (registers
free, four ticks after power-up unseen). A read in the cycle after a write
of the same word takes the value from the stage. The projection multiplier
forms four quarter products, adds them in pairs and then joins the halves,
which adds one cycle from a residual to its accumulator. The decision
stores its gate difference from a register and forms the tracking filter's
next value in two stages behind it, so the profile update only selects
that value. The decision time is unchanged, and the spacing of chirps with
a basis grows from 171 to 172 cycles (Harar-RSP Polynomial Estimator,
section 3). The estimator's unit tests and top-level cases passed on both
simulators after the change.

The slacks of ``make synth-unit UNIT=hrs_estimator PARAMS="LOG2_NMAX=11"``
before and after the change are listed below.

======================  ==============  ==============
figure                  before          after
======================  ==============  ==============
slack, estimate         +13 ps          +44 ps
slack, ideal clock      +67 ps          +28 ps
ends failing, ideal     0               0
registers               14,789          15,942
area                    35,102 um2      35,673 um2
======================  ==============  ==============

The estimator alone does not show the APB path, because its ports carry the
unit budget of 781 ps and not the register file's decode. Only the whole
top showed it (section 4).

6 Layout
========

Every unit is placed and routed on its own. Plain ``make pnr`` lays out
every unit of both processors in both builds, 53 unit layouts in the four
groups below, each group in a result folder of its own. Each list is a
variable of the Makefile, whose entries name a unit and its parameters.

===============  =========================  ===========================  =======  =======
group            list                       folder                       entries  results
===============  =========================  ===========================  =======  =======
``range``        ``PNR_UNITS``              ``build/pnr``                23       6.3
``small``        ``PNR_SMALL_UNITS``        ``build/pnr-small``          14       9.4
``frame``        ``PNR_FRAME_UNITS``        ``build/pnr-frame``          9        7.7
``frame_small``  ``PNR_FRAME_SMALL_UNITS``  ``build/pnr-frame-small``    7        7.8
===============  =========================  ===========================  =======  =======

After the 53 unit layouts plain ``make pnr`` runs ``make gate``, the
gate-level release steps (``make gate-reset`` and ``make gate-test``) on the
four netlists of ``make synth``, the builds ``small``, ``large``,
``frame_small`` and ``frame_large`` at once. Each build writes its output
to ``make.log`` and its results to ``summary.txt`` in
``build/gate/<build>``. A missing netlist, or one older than a file of
``rtl/`` or ``syn/``, the synthesis script or the Makefile, fails the gate
steps, which never synthesize. A miss of any unit layout or gate step fails
``make pnr`` once the other runs have ended. The requirements' release
paragraph (Verification and sign-off) puts the gate-level test and the
reset from unknown values inside ``make pnr``.

``make pnr-range``, ``make pnr-small``, ``make pnr-frame`` and
``make pnr-frame-small`` lay out one group and run no gate step. With
``UNIT=<unit>`` they lay out only that unit's entries of the group, and
with ``UNIT`` and ``PARAMS`` one run in the group's folder.
``make pnr UNIT=<unit>``, with ``PARAMS`` where the unit takes parameters,
is one run in ``build/pnr`` (or ``PNR_ROOT``), which removes the unit's old
summary first. ``PARAMS`` without ``UNIT`` is refused. A ``UNIT`` or
``PARAMS`` taken from the environment stops the layout targets, so that a
stray variable cannot turn plain ``make pnr`` into one run, and the four
lists are fixed in the Makefile, so that the environment does not change
them either.

``PNR_JOBS`` runs go at once. Its default, ``auto``, takes the smaller of
the cpus divided by ``NUM_CORES`` and the available memory divided by
5 GiB, and warns when memory is what limits the runs or when less than one
run's 5 GiB is available. Each run gives ``NUM_CORES`` cores (2 by
default) to its synthesis, its flow and its equivalence check. The units of
``PNR_FIRST``, which take longest, start first. The runner prints the free
disk of the build folder at its start, and each run writes its make output
to ``make.log`` in its folder. The summary line of each run is printed as
it ends, with the resident memory of the run's largest single process (not
the sum over its processes), and the largest of these is printed at the
end.

A run whose summary reads ``PASS`` while its make failed is marked
``(make exit N)`` and counts as a miss, and a run that ends without its
summary line is listed as failed. When a run ends, the runner kills
whatever the run left behind, and a stopped runner gives its runs 10 s to
end before it kills them. Under ``make -n`` the runner still starts,
because its command line names the make, and then only prints the commands
of its runs.

A unit that passes keeps only its final results. The layout script removes
the databases of the flow's stages, the ``6_1_*`` files and
``6_final.def``, because the stage databases of all 53 units outgrew the
free disk in an earlier run, which held 73 GB of them when the disk filled.
A unit that fails keeps every file for its diagnosis.

Each run synthesizes the unit as ``make synth-unit`` does, with the unit
constraints of synthesis, and hands that netlist to the stock OpenROAD
flow scripts on the ASAP7 platform with the router, up to the flow's final
report. The routed
wires are then extracted, the unit is timed at two corners, and the routed
netlist is checked for equivalence with the RTL. The tools behind each step
are listed in ``tools/``.

Every unit is laid out whole, the FFT engines included (144,000 to 159,000
cells after layout), from the one configuration and constraint file of
section 6.1. No unit was reduced in size or split into its sub-units. The
chirp buffer is synthesized with its three sub-modules kept whole, so that
its equivalence can be proved module by module (section 6.1), and is then
laid out whole like the others.

6.1 Settings
------------

The layout settings are kept in ``pnr/config.mk`` and are the same for every
unit. They are listed below.

===================  ==========================================================
item                 setting
===================  ==========================================================
platform             ASAP7 of the OpenROAD flow scripts, regular Vt, NLDM
netlist              the synthesis netlist of section 1, taken as it is
slow corner          WC (SS, 0.63 V, 100 C)
fast corner          BC (FF, 0.77 V, 25 C)
timed at             both corners, for setup and for hold
macros               LEF and Liberty of the platform, whose one Liberty
                     corner (0.7 V, 25 C) is read at WC and at BC
core                 40% utilization, square, 2 um from the die edge,
                     at least 6 um a side
pins                 on M4 and M5, at least 4 tracks apart
pin-bound core       side widened to 4 port bits per um of die edge, and the
                     utilization lowered to match
macro placement      automatic with 10 um halos, then a macro whose pin
                     column an M5 track crosses moved by less than one M5
                     pitch, so that the column lies between two tracks
macro columns        ``hrs_estimator``, ``hrs_corner_turn`` and
                     ``hrs_cell_buffer`` (``MACRO_COLUMN_UNITS``), macros
                     placed in columns by ``pnr/macro_columns.tcl`` before
                     the macro placer, with 2 um halos
placement density    0.60
hold repair margin   20 ps, 50 ps for ``hrs_chirp_buffer`` and the
                     frame processor's ``hrs_corner_turn`` and
                     ``hrs_cell_buffer``
routing layers       M2 to M7, clock from M4 (platform)
parasitics           extraction of the routed wires with the platform's rules
constraints          ``pnr/hrs_unit.sdc``
sign-off figures     slacks at WC and BC, constraint gaps, unrouted nets,
                     routed state, cells and area, from ``pnr/signoff.tcl``
                     after the final report, on the extracted parasitics
equivalence          the routed netlist against the RTL, with every memory
                     macro a black box with ports on both sides, in three
                     steps for ``hrs_chirp_buffer``
checker guidance     the inner stages of synthesis, each given the port
                     declarations of the memory macros
checker time limit   7,200 s of wall-clock time (``EQ_BUDGET_S``)
===================  ==========================================================

The constraints keep the unit figures of section 1, whose port budget times
a unit alone (section 6.5). Layout builds the clock tree, so the
constraints differ from those of synthesis in the four points below.

- The port delays are taken from the clock pin of one flip-flop of the unit
  rather than from the clock root. In the top the registers on the far side
  of a port hang on the same tree as the unit, and a port timed from the
  root would see a clock edge one tree insertion early. Timed from the
  root, ``make pnr UNIT=hrs_chirp_buffer``, with a tree of about 300 ps at
  BC, missed hold by 157 ps at BC and 195 ps at WC on its inputs, padded
  them with hold buffers, and then missed setup by 78 ps at WC.
- ``rst_n`` is not cut. Recovery and removal at the asynchronous clear pins
  are timed from the port delays, through the reset tree that layout builds.
- The APB ports of ``hrs_regs`` are ports of the top. The paths from the
  held APB inputs to ``apb_prdata``, ``apb_pready`` and ``apb_pslverr`` get
  two clocks, the exception of the constraints of the top (section 1),
  because the host holds its address from the setup phase and samples the
  answer at the end of the access phase. Other units have no such ports.
- ``rst_async_n``, the input of ``hrs_reset_sync``, is cut. It changes at
  any time, and the two flip-flops of the unit retime only its release. It
  takes the minimum and maximum port delays before its false path, because
  the constraint check of section 6.2 asks both of every input but the
  clock. Synthesis cuts it without delays.

These are the only timing exceptions in the layout constraints.

The core is sized from the cell area of synthesis. A unit whose ports need
more pin slots than the edge of a 40% core holds gets a larger core at a
lower utilization. Without it the pin placer stops on ``hrs_chirp_timing``
(4,809 port bits). The pins are kept 4 tracks apart, twice the default. At
the default, ``make pnr UNIT=hrs_mitigate`` (3,779 port bits) packed the
pins along one edge, and the router left 468 spacing faults and shorts on
M5 beside them. A core is at least 6 um a side, one pitch of the M5 and M6
supply straps (5.4 um) and a margin. The core of ``hrs_reset_sync`` (two
flip-flops) was 1 um a side without that bound, and the power grid stopped
with no room for its straps.

Hold is repaired to 20 ps above the hold uncertainty, and to 50 ps on
``hrs_chirp_buffer`` and the frame processor's corner turn and cell buffer
(section 7.7). With 20 ps the chirp buffer ended at -1.8 ps at BC,
from a flip-flop of the write queue to the write data of a RAM macro, whose
one Liberty corner asks 50 ps of hold. Repair then inserted 39,202 hold
buffers instead of 18,180, which added 21,023 cells and 1,865 um2 to that
unit.

The memory macros bring their pins out on M4 at one edge, three M4 tracks
apart. Where an M5 track crosses that pin column, the router takes every
pin up through a via on the same track, and neighbouring pins then short.
``make pnr UNIT=hrs_mitigate`` left 503 violations on M4 to M6 at the pins
of its two register-file macros, and 343 with the macro halo widened from
10 um to 20 um. The hook ``pnr/macro_grid.tcl`` therefore moves each placed
macro whose pin column an M5 track crosses by less than one M5 pitch
(48 nm), so that the pin centres lie half-way between two M5 tracks and the
pins are left on M4. With it the same unit routed with no violation. A
macro moves to the side with more room, and is left in place if it would
come within 2 um of another macro. A first form of the hook moved every
macro, and left two M4 spacing violations on ``hrs_window``, where it
brought macros that placement had set 72 and 73 nm apart to 64 nm.

In the units of ``MACRO_COLUMN_UNITS`` in ``pnr/config.mk`` the hook
``pnr/macro_columns.tcl`` places the macros in columns before the macro
placer, which then leaves them in place, and the halo is narrowed to 2 um
so that cells may be placed in the channels beside the pins. Section 7.7
describes the columns. The corner turn and the cell buffer of the frame
processor were the first such units, and ``hrs_estimator`` joined them
because its global placement diverged with the macros where the macro
placer put them (section 6.3).

The equivalence check compares the routed netlist with the RTL, with every
memory macro a black box on both sides. The inner stages of synthesis guide
the checker, and they name the macros without declaring their ports. The
checker could not read such a stage and searched without any guidance, which
left ``hrs_estimator`` undecided. The stages are therefore given the port
declarations of the macros before the check. The guidance only steers the
search and is not taken as proof, so the claim is unchanged. On the
synthesized netlist of ``hrs_estimator`` at commit 20cd118 the check
without guidance ended undecided after about 900 s, and with it gave a
proof in about 100 s.

The chirp buffer is synthesized with ``hrs_chirp_buffer_write``,
``hrs_chirp_buffer_entries`` and ``hrs_chirp_buffer_read`` kept as modules
with the ports of their RTL, and no logic is moved across their borders
(``PNR_KEEP_hrs_chirp_buffer`` in the Makefile). Layout takes that netlist
as it takes every other one. The equivalence is then proved in the three
steps below, each in the mode of the other units, in which every start state
of the candidate acts as some start state of the reference.

1. Each sub-module of the synthesized netlist against its own RTL.
2. The synthesized unit, with the three sub-modules as black boxes on both
   sides, against the RTL of ``hrs_chirp_buffer`` with the same boxes.
3. The routed netlist against the whole synthesized netlist, the memory
   macros as black boxes on both sides.

Steps 1 and 2 prove the synthesized netlist equal to the RTL, because the
kept modules have the ports of the RTL and the boxes of step 2 stand for
modules proved in step 1. Step 3 carries the proof to the routed netlist,
since each step holds for every start state of its candidate. Each step
took less than 10 s. A copy of the routed netlist and one of the
synthesized ``hrs_chirp_buffer_entries``, each with one AND2 cell turned
into an OR2 (deliberate test bugs, not in the tree), were both found
different in steps 3 and 1. The whole routed unit against the RTL, in one
step, had ended undecided in four attempts (section 6.3).

``hrs_reset_sync`` is laid out as its own unit, with its input
``rst_async_n`` as the reset of synthesis. The five-stage delay line that
carries the chirp open and close and the reference settings to the
extractor is the module ``hrs_ref_delay``, which ``hrs_top`` instantiates
and which is laid out as its own unit. The adder of the lost-record counts
of chirp timing and the estimator (``regs_err_lost``) stands in
``hrs_top`` itself and is in no unit layout (section 6.5).

6.2 Pass rule
-------------

A unit passes when every check of the table below holds. A check that cannot
run, a missing report and a figure that cannot be read fail the unit.

=====================  ==================================================
check                  passes when
=====================  ==================================================
constraints            no gap (``gaps 0``): every input but the clock and
                       every output has a minimum and a maximum delay,
                       each at rise and fall, every end is timed, every
                       register has a clock and no loop is left unbroken
parasitics             the routed wires were extracted and the final
                       report timed them
routing                every signal net of two or more pins has wires,
                       and the router finds the design routed
router DRC             no violation in the router's last count and report
setup                  worst slack 0 or more at WC and at BC
hold                   worst slack 0 or more at WC and at BC, removal
                       checks included
equivalence            a proof that the routed netlist equals the RTL,
                       with the memory macros compared at their pins
reset                  only for a unit with a reset testbench, every
                       control output known in reset and after it
=====================  ==================================================

The gaps are counted by ``pnr/signoff.tcl`` in two ways, and their sum is
the figure ``constraint_gaps``. First the timing tool's own setup check
looks for ports without delays, unconstrained ends, registers without a
clock and combinational loops, and writes ``signoff_constraints.rpt`` of
the unit's reports. Each kind of gap is a count line followed by the names
of the gaps, one a line. The hook adds up the counts and stops on any other
line, on a count with fewer names than it states, and on a return value of
the check that disagrees with the count, so that a changed report format or
a lost report fails the unit and is never read as no gap. Then the hook
writes the constraints as the timer holds them to
``signoff_constraints.sdc`` and reads them back. Every input but the clock
and every output must hold a minimum and a maximum delay, each at rise and
at fall, and each delay that is missing counts as one gap and is listed in
``signoff_port_delays.rpt``. The read-back does not rely on the timer's
check counting a port that holds only some of its four delays.

The hook also writes the worst slacks, rounded down to 0.1 ps so that a
slack just below zero never reads as 0.0, and it stops when a corner has no
timed path. The layout script then requires the extracted parasitics
(``6_final.spef``) and a ``signoff.txt`` of exactly the nine figures, one
``NAME VALUE`` line each. Every figure must read as a count, a 0 or 1 flag
or a number, and a slack is negative when it is written with a minus sign.
A unit with any gap fails with both reports named in its summary line.

The check was tried by hand on a routed unit whose constraints had lost one
port's minimum delay, another port's maximum delay and a third port's fall
delay, and it named all three ports. The three ports were inputs, and no
output delay was removed in that trial. The rules of this section were also
tried with the deliberate test bugs below, each planted in a copy of the
tree and never committed. The run of ``hrs_reset_sync`` was made with the
read-back of port delays, and the others on copies of commit 8e0b959.
Tests of the build scripts are outside the scope of the requirements, so
none of these runs is a make target or part of CI.

=======================================  ================================  ============================================
deliberate test bug (copy of the tree)   target                            result
=======================================  ================================  ============================================
clock period of the layout constraints   ``make pnr UNIT=hrs_skid``        FAIL, negative setup slack (-140.0 ps at WC)
300 ps
``port_min`` of the layout constraints   ``make pnr UNIT=hrs_skid``        FAIL, negative hold slack
-1,500 ps
no ``cells`` figure in ``signoff.txt``   ``make pnr UNIT=hrs_skid``        FAIL
``unrouted_nets x`` in ``signoff.txt``   ``make pnr UNIT=hrs_skid``        FAIL
a data input with a maximum delay only   ``make pnr UNIT=hrs_skid``        FAIL, ``gaps 1``
minimum delay of ``rst_n`` removed       ``make pnr UNIT=hrs_skid``        FAIL, ``gaps 1``
an unread line in the constraint report  ``make pnr UNIT=hrs_skid``        hook stopped, FAIL
an indented unread line in the same      ``make pnr UNIT=hrs_skid``        PASS, a weakness of commit 8e0b959
report
RTL changed after synthesis              ``make pnr UNIT=hrs_skid``        FAIL, equivalence ``differ``
a group that names a unit that does not  a layout group target             exit 1 with a ``FAILED`` line
exist
minimum delay of ``rst_async_n``         ``make pnr UNIT=hrs_reset_sync``  FAIL, ``gaps 3``
removed
=======================================  ================================  ============================================

The indented line passed because the hook of commit 8e0b959 passed over
every indented line. It now reads an indented line only as one of the
names under a count line and stops on any other. The same indented line,
added to the report of a routed ``hrs_skid`` with the hook's constraint
section run on its own, now stops the hook with "unread line". That trial
did not run a whole layout. Of the three gaps of ``hrs_reset_sync``, one
came from the timer's check and two from the read-back (the minimum delay
at rise and at fall).

Where the RTL reads past the end of an array, simulation gives x and the
netlist may hold any value. For a unit with such a read the equivalence
check lets
the netlist take any value where the RTL gives x, so the proof says
nothing of the value read there. Of the units of section 6.3 these are
``hrs_mitigate`` and ``hrs_estimator``.

6.3 Results
-----------

The final run of ``make pnr`` was made on the clean clone of commit f6e7fd7
of section 4, right after its ``make synth``, with an empty ``HOME``, on
the same machine (8 cpus, 23 GiB) and with ``.ci/run`` running on another
clone at the same time. ``PNR_JOBS`` was ``auto`` and chose 4 runs at once,
each with ``NUM_CORES=2``, and the runner found 72 GiB free on the disk of
the build folder at its start. The settings are those of section 6.1. The
whole target took 1:14:58 of wall-clock time and at most 3.1 GiB of
resident memory in one process, and ended with exit status 0. All 53 unit
layouts passed every check of section 6.2, the last of them 55 minutes
after the start, and every gate-level step after them passed. The unit
layouts by group are listed below.

===============  ========================  =======  ======  ======  ===============
group            target of the group       entries  passed  failed  largest process
                                                                    (GiB)
===============  ========================  =======  ======  ======  ===============
``range``        ``make pnr-range``        23       23      0       3.1
``small``        ``make pnr-small``        14       14      0       3.1
``frame``        ``make pnr-frame``        9        9       0       2.9
``frame_small``  ``make pnr-frame-small``  7        7       0       1.7
===============  ========================  =======  ======  ======  ===============

The runner named the six runs whose largest process took more than half of
the 5 GiB that ``auto`` allows a run: the chirp buffer in both builds
(3.0 GiB and 3.1 GiB), the three FFT engines of the group ``range``
(2.7 GiB to 3.1 GiB) and the large corner turn (2.9 GiB). No run reached
5 GiB.

The gate-level steps that ``make pnr`` ran after the layouts, through
``make gate``, are listed below from ``summary.txt`` of each build. The
Harar-RSP Verification Sheet, section 6, gives the cases and checks. The
time is that of each run, with the four builds sharing the machine.

===========  ===================  =================================  ======  ========
build        step                 run                                result  time (s)
===========  ===================  =================================  ======  ========
small        ``make gate-reset``  power-on run                       pass    28
small        ``make gate-test``   ``top_basic_small``                pass    114
small        ``make gate-test``   ``top_input_wait``                 pass    87
small        ``make gate-test``   ``top_small_sizes``                pass    165
large        ``make gate-reset``  power-on run                       pass    61
large        ``make gate-test``   ``top_basic_large``                pass    724
large        ``make gate-test``   ``top_reset``                      pass    181
large        ``make gate-test``   ``top_mem_errors``                 pass    205
frame_small  ``make gate-reset``  power-on run                       pass    6
frame_small  ``make gate-test``   ``frame_top_m16_small``            pass    27
frame_small  ``make gate-test``   ``frame_top_regs_small``           pass    15
frame_small  ``make gate-test``   ``frame_top_reset_between_small``  pass    23
frame_small  ``make gate-test``   ``frame_top_tdm12_small``          pass    48
frame_large  ``make gate-reset``  power-on run                       pass    10
frame_large  ``make gate-test``   ``frame_top_m16``                  pass    48
frame_large  ``make gate-test``   ``frame_top_regs``                 pass    20
frame_large  ``make gate-test``   ``frame_top_reset_between``        pass    40
frame_large  ``make gate-test``   ``frame_top_read_error``           pass    38
frame_large  ``make gate-test``   ``frame_top_write_error``          pass    33
frame_large  ``make gate-test``   ``frame_top_tdm12``                pass    93
===========  ===================  =================================  ======  ========

All 20 runs passed, so the netlists of the final ``make synth`` pass the
gate-level release steps in all four builds.

The results of the group ``range`` are listed below, one row for each entry
of ``PNR_UNITS``. ``make pnr-range UNIT=<unit>``, with the entry's
parameters as ``PARAMS``, repeats one row. Cells and area count the routed
netlist without tap, filler and decap cells, memory macros included, and
so exceed the figures of section 3 by the buffers, clock tree and hold cells
that layout adds. Slacks are worst slacks in ps at the corner named, as the
summary line gives them, after the hold uncertainty of 30 ps and rounded
down to 0.1 ps. Gaps is the count of the constraint check, DRC the
router's count of violations, and the peak the resident memory of the
run's largest process. The time is that of the flow plus that of the
equivalence check, in s, with 4 runs sharing the machine with ``.ci/run``.
Every run had no unrouted net.

======================================  =======  =========  =======  =======  ====  ====  ====  ===  ======  =========  =====
entry of ``PNR_UNITS``                  cells    area       setup    setup    hold  hold  gaps  DRC  equiv.  time (s)   peak
                                                 (um2)      WC       BC       WC    BC                                  (GiB)
======================================  =======  =========  =======  =======  ====  ====  ====  ===  ======  =========  =====
``hrs_skid``                            353      43.2       1,853.4  2,025.5  37.7  22.0  0     0    proved  63 + 2     0.4
``hrs_fifo``                            1,358    173.6      1,657.7  1,935.2  32.0  21.9  0     0    proved  62 + 2     0.4
``hrs_reset_sync``                      12       1.3        2,054.1  2,131.0  90.9  25.8  0     0    proved  56 + 2     0.4
``hrs_ref_delay``                       1,205    130.4      2,013.9  2,106.5  35.3  19.0  0     0    proved  64 + 3     0.4
``hrs_ingest``                          1,304    147.5      1,250.8  1,740.8  31.8  20.4  0     0    proved  68 + 3     0.4
``hrs_ingest@HAS_REF=1``                1,563    181.1      1,182.7  1,707.8  35.6  20.4  0     0    proved  73 + 3     0.4
``hrs_bin_select``                      2,203    262.1      1,052.0  1,638.0  32.3  19.8  0     0    proved  72 + 2     0.4
``hrs_chirp_timing``                    16,519   1,935.6    341.3    895.2    36.4  19.4  0     0    proved  158 + 14   1.2
``hrs_window``                          10,404   5,584.0    1,047.8  1,746.7  33.8  18.6  0     0    proved  150 + 9    0.4
``hrs_ref_extract``                     13,746   1,930.6    915.1    1,891.8  35.2  16.8  0     0    proved  85 + 9     0.4
``hrs_chirp_buffer``                    96,692   119,442.3  409.6    920.8    48.9  24.7  0     0    proved  373 + 47   3.0
``hrs_deskew``                          29,268   3,921.3    226.5    1,223.1  38.3  17.8  0     0    proved  130 + 27   0.6
``hrs_compensate@W_IN=22,STEP3=1``      33,492   4,416.1    1,220.2  1,831.0  26.5  15.1  0     0    proved  163 + 36   0.7
``hrs_compensate@W_IN=18,NORMALIZE=1``  33,482   4,404.7    1,192.2  1,720.8  35.8  17.8  0     0    proved  174 + 34   0.7
``hrs_dma``                             40,401   7,235.6    155.3    802.8    32.7  15.3  0     0    proved  204 + 35   1.0
``hrs_condition``                       38,540   5,102.3    715.4    1,462.7  29.8  17.0  0     0    proved  206 + 30   0.7
``hrs_condition@HAS_REF=1``             43,594   5,841.3    622.1    1,428.6  37.5  18.5  0     0    proved  204 + 36   0.8
``hrs_regs``                            75,391   10,347.2   337.4    922.7    38.3  17.5  0     0    proved  367 + 39   2.1
``hrs_estimator``                       94,844   38,857.6   686.7    1,279.4  30.3  14.7  0     0    proved  359 + 106  2.0
``hrs_mitigate``                        59,231   8,401.5    534.5    1,507.2  21.4  14.9  0     0    proved  268 + 43   1.4
``hrs_fft@W_IN=22,W_OUT=22``            145,818  52,663.9   982.4    1,714.4  37.3  13.5  0     0    proved  540 + 89   2.7
``hrs_fft@W_IN=22,W_OUT=22,INVERSE=1``  144,388  52,500.3   951.4    1,649.3  28.2  15.8  0     0    proved  538 + 91   2.8
``hrs_fft@W_IN=29,W_OUT=32,FIXED=1``    158,806  56,073.4   509.8    1,593.3  20.0  8.9   0     0    proved  596 + 100  3.1
======================================  =======  =========  =======  =======  ====  ====  ====  ===  ======  =========  =====

All 23 runs pass every check of section 6.2. The smallest setup slacks at
WC are those of ``hrs_dma`` (155.3 ps), ``hrs_deskew`` (226.5 ps),
``hrs_regs`` (337.4 ps) and ``hrs_chirp_timing`` (341.3 ps). At BC the
hold slack is below the unit's repair margin in 18 of the 23 runs, though
negative in none. The lowest are FFT engine C (8.9 ps), FFT engine A
(13.5 ps), the estimator (14.7 ps) and the interference mitigation
(14.9 ps), all against a margin of 20 ps. The chirp buffer, whose margin
is 50 ps, ends at 24.7 ps at BC and 48.9 ps at WC, below its margin at both
corners. Only ``hrs_skid``, ``hrs_fifo``, ``hrs_reset_sync`` and both
``hrs_ingest`` runs end above 20 ps at BC. Repair works to the margin
before routing, so these ends either lost hold slack in the routed wires or
could not be repaired to the margin. Which of the two applies was not read
from the logs. The reset run of ``hrs_fifo`` passed (``reset known``,
section 6.4).

The large build's estimator had no finished layout on the RTL of the
release before its macros were placed in columns. Its run on merge 4891206,
with its 144 basis RAM macros (512 x 8, 4.18 um by 42 um) placed by the
macro placer with halos of 10 um, did not finish. Timing-driven global
placement reported a repair that added 94 % of the unit's cell area at its
first step and 25 % at its second, and after more than an hour it had not
converged (overflow about 0.82 after 800 iterations). This sheet took the
registered basis RAM controls of section 9.2 for the likely cause, but the
cause lay in the floorplan. The macros and their halos left 12,947 um2 of
rows for 11,885 um2 of cells, a utilization of 93 % against the placement
density of 0.60, and global placement diverged. The estimator now has its
macros placed in columns with halos of 2 um, as the corner turn and the
cell buffer of the frame processor already had (section 6.1), with the RTL
of section 9.2 unchanged. In the final run the unit passed every check. It
meets setup at WC by 686.7 ps and hold at BC by 14.7 ps, below its repair
margin of 20 ps. The small build's estimator, with 72 macros, had passed
with the macro placer's placement and is now placed in columns as well
(section 9.4), because the setting applies to the unit in both builds.

The two misses of release 1.0 were closed as follows.

- ``hrs_regs`` missed setup at WC by 86.3 ps on the path from the input
  ``timing_regs_basis_claim`` through the bank-busy refusal and the gate of
  the read data to ``apb_prdata``, with both port budgets of 781 ps charged
  to it. The gate now takes the map decode alone, because a read refused
  for a busy bank reads zero from the multiplexer already, so the claim
  reaches the read data only through STATUS (Harar-RSP Control and Output,
  section 1.1). The unit constraints were not changed. The register
  file's netlist with this gate was proved equivalent to the RTL of the
  release (e46f67f) by the checker, so the read behaviour at the ports is
  unchanged. With the gate alone the unit met setup at WC by 282.6 ps, and
  with the pops of section 4 added by 348.7 ps, on commit 309f3d8. A check
  of the netlist with the pops against the release RTL found the two apart
  after 538 cycles of inputs that break APB4 (the address changed in the
  access phase, the enable high without the select). Only transfers without
  a setup phase can tell them apart (Harar-RSP Control and Output, section
  1.2), and no check with the protocol as an assumption was run. Earlier
  runs without the APB exception of section 6.1 missed by 94.5 ps, and by
  274 ps with the placement density raised from 0.60 to 0.75.
- The equivalence check of ``hrs_chirp_buffer`` in one step ended with no
  answer (exit 2) after 974 s, 1,390 s and about 700 s in three runs, and a
  fourth by hand found the designs apart only from a state that no run
  reached. The checker related none of the registers of the RTL to the
  netlist, whose synthesis had merged and removed register bits inside
  ``u_entries``. The unit is now proved in the three steps of section 6.1.
  The hold miss of -1.8 ps at BC that the new netlist showed with a repair
  margin of 20 ps was closed by the margin of 50 ps of section 6.1.

FFT engines A and B differ only in ``INVERSE``, which swaps the butterfly
outputs, and both were run.

The antenna check after detailed route found no net or pin violation on
any unit in the layouts before the final run. That count was read from the
router logs of those runs, not from those of the final run, and it is not
part of the pass rule.

The table below names, for every module of the design file list, the runs
of the group ``range`` that hold it.

========================================================  ============================================
module                                                    laid out in
========================================================  ============================================
``hrs_skid``                                              ``hrs_skid``
``hrs_fifo``                                              ``hrs_fifo``, ``hrs_chirp_timing``,
                                                          ``hrs_dma``, ``hrs_regs``,
                                                          ``hrs_estimator``, the FFT engines
``hrs_ram_sp``, ``hrs_macro_sp``                          ``hrs_window``, ``hrs_chirp_buffer``,
                                                          ``hrs_estimator``, the FFT engines
``hrs_ram_1r1w``, ``hrs_macro_rf``                        ``hrs_mitigate``, ``hrs_estimator``
``hrs_ingest``                                            both ``hrs_ingest`` runs
``hrs_condition``                                         both ``hrs_condition`` runs
``hrs_chirp_timing``, ``hrs_chirp_records``               ``hrs_chirp_timing``
``hrs_chirp_buffer`` and its three sub-modules            ``hrs_chirp_buffer``
``hrs_mitigate``, ``hrs_mit_detect``, ``hrs_mit_repair``  ``hrs_mitigate``
``hrs_ref_extract``, ``hrs_cordic_vec``                   ``hrs_ref_extract``
``hrs_estimator`` and the six ``hrs_est_*`` modules       ``hrs_estimator``
``hrs_sincos``, ``hrs_rotate``, ``hrs_phase_rotate``      ``hrs_deskew``, both ``hrs_compensate`` runs
``hrs_compensate``                                        both ``hrs_compensate`` runs
``hrs_deskew``                                            ``hrs_deskew``
``hrs_window``                                            ``hrs_window``
``hrs_bin_select``                                        ``hrs_bin_select``
``hrs_fft`` and the nine ``hrs_fft_*`` modules            the three ``hrs_fft`` runs
``hrs_dma`` and the four ``hrs_dma_*`` modules            ``hrs_dma``
``hrs_regs``, ``hrs_regs_cfg``, ``hrs_regs_log``          ``hrs_regs``
``hrs_reset_sync``                                        ``hrs_reset_sync``
``hrs_ref_delay``                                         ``hrs_ref_delay``
========================================================  ============================================

``hrs_top`` is assembled from the units, the reset synchronizer
``hrs_reset_sync`` (two flip-flops), a delay line of five stages that
carries the chirp open and close and the reference settings to the
extractor (``hrs_ref_delay``, 210 flip-flops) and the adder of the
lost-record counts. The synchronizer and the delay line are laid out as
units of their own (section 6.1), so every module of the design file list
is laid out in the group ``range``, and every run of that group passed in
the final run. The adder, which stands in ``hrs_top`` itself, the wires
between the units and the reset tree of the top are not laid out. The macro
files (``fakeram*``, ``fakeregfile*``) and their simulation models
(``hrs_macro_sp_model``, ``hrs_macro_rf_model``) hold no logic in
synthesis, and the macros are placed from the abstracts of the platform.

6.4 Reset from unknown values
-----------------------------

The routed netlist of ``hrs_fifo`` is run through reset in the simulator by
``dv/gate/tb_hrs_fifo_reset.sv``, which ``make pnr UNIT=hrs_fifo`` starts
after the equivalence check. The netlist runs on the platform's functional
cell models with their timing checks off, and every flip-flop starts
unknown. The inputs are held idle and the push data is left unknown. The
control outputs (``fifo_full``, ``fifo_almost_full``, ``fifo_empty``,
``fifo_count``) must be known after four cycles in reset and on each of the
four cycles after it, and must read empty with a count of 0, then a count of
1 after one push and empty again after one pop. The data output is not
checked, because it shows the storage, which has no reset. In the final run
of ``make pnr`` on commit f6e7fd7 the check passed (``reset known`` in the
summary line of ``hrs_fifo``, section 6.3).

The testbench was also run once by hand on a copy of the routed netlist
with a planted fault, listed below. The fault is a deliberate test bug and
is not in the tree.

=====================================  ====================================
deliberate test bug (copy of netlist)  result
=====================================  ====================================
every clear pin of the netlist tied    11 errors, controls unknown in reset
to 1, so no register is reset          and after it
=====================================  ====================================

6.5 Limits
----------

The points below bound what the figures of this section show.

- The release signs off layout unit by unit, and neither top was laid out.
  Paths across unit ports are therefore not signed off after layout. They
  include ``be_en`` into every back-end unit, the handshakes between units
  and the register file's APB read path from the other units (STATUS from
  ``timing_regs_basis_claim`` to ``apb_prdata``). Each unit layout times its
  side of such a path against the unit budget of section 1, under which the
  two sides may take 4,388 ps of a 3,125 ps period between them. The logic
  that ``hrs_top`` holds itself, the adder of the lost-record counts of
  chirp timing and the estimator into the register file, lies outside every
  unit and is in no layout. Only synthesis of the whole top times these
  paths in one cycle, before layout. The final run of ``make synth`` on
  commit f6e7fd7 (section 4) met the clock in all four tops by both
  reports with no failing end: ``make synth-range`` by +76 ps (estimate)
  and +11.89 ps (ideal clock), ``make synth-small`` by +39 ps and
  +28.03 ps, ``make synth-frame FRAME_BUILD=large`` by +35 ps and
  +93.98 ps, and ``make synth-frame FRAME_BUILD=small`` by +34 ps and
  +56.78 ps.
- A unit port is timed from the clock pin of one of the unit's flip-flops.
  In the top the registers on the far side see their own leaf of the tree,
  which may differ from that pin by the skew between the two units.
- The memory macros have one Liberty corner (0.7 V, 25 C), which is read at
  WC and at BC, so paths into and out of a macro are not timed at the true
  corners.
- At BC the FF libraries hold, for the A input of the XOR2 and XNOR2 cells,
  a non-unate arc to Y besides the conditional arcs that both corners have.
  The timer leaves that extra arc out, and times these cells at BC by the
  conditional arcs.
- The router's own check is the only design-rule check. No sign-off DRC or
  LVS deck exists for this platform in the flow, beyond the flow's own.
- The APB ports of ``hrs_regs`` are ports of the top, whose constraints give
  them input and output delays of 1,250 ps, where the unit constraints give
  781 ps. A smaller port delay is a looser budget, so the unit layout times
  the paths to and from these ports 469 ps looser than the top at each APB
  port. A one-cycle path from a register of the unit to ``apb_prdata``,
  such as the deferred-write flag of section 4, may take 2,194 ps in the
  unit layout where the top allows 1,725 ps. Only whole-top synthesis
  (``make synth-range`` and ``make synth-small``, both steps of
  ``make synth``) times these paths at the top's budget.
- The core of a unit is sized from its synthesis area and its ports. A
  unit of many macros or port bits, such as the chirp buffer, gets a large
  die whose ports lie far from the logic. The layout of a unit is not a
  floorplan of the top.

Budgets that compose were tried in synthesis alone, with two splits of the
2,975 ps that the period leaves after the setup uncertainty. The equal
split was run with ``make synth-unit UNIT=<unit> UNIT_INPUT_MAX=1488
UNIT_OUTPUT_MAX=1487``, and the output-heavy split with
``UNIT_INPUT_MAX=975 UNIT_OUTPUT_MAX=2000``, each with the ``PARAMS`` of the
unit's layout and the frame units with ``DESIGN_F=rtl/hrs_frame.f``. Every
entry of ``PNR_UNITS`` and ``PNR_FRAME_UNITS`` but ``hrs_reset_sync`` was
run, 28 runs per split, as the lists stood before the stream-0 ingest and
conditioning (``HAS_REF=1``) joined ``PNR_UNITS``. Those two were not run
with these splits. The split was applied to every port, the ports of
the top included, so ``hrs_regs`` and ``hrs_frame_regs`` are measured
against a budget that their top does not impose (1,250 ps at an APB port,
and two cycles from the held APB inputs of ``hrs_regs``). The other 20 runs
meet the clock by the estimate in both splits, the nearest being
``hrs_window`` at +3 ps in the equal split and ``hrs_deskew`` at 0 ps in
the output-heavy one. The eight units that miss are listed below, with
their estimate slack in each split and the latest path of the equal split.

=====================  =========  ============  =========================================
unit                   equal      output-heavy  latest path, estimate
                       (ps)       (ps)
=====================  =========  ============  =========================================
``hrs_regs``           -642       -640          ``apb_paddr`` to ``apb_prdata``
``hrs_dma``            -529       -519          ``cbuf_be_slots`` to ``m_axi_wdata``
``hrs_frame_job``      -442       -462          ``regs_job_head`` to
                                                ``job_regs_win_claim``
``hrs_frame_regs``     -316       -313          ``apb_psel`` to ``apb_prdata``
``hrs_chirp_timing``   -276       -327          ``regs_timing_cfg`` to
                                                ``timing_cond_tag``
``hrs_chirp_buffer``   -177       -180          ``timing_cbuf_open`` to
                                                ``cbuf_timing_free``
``hrs_cube_fetch``     -72        -70           ``turn_fetch_half_free`` to
                                                ``fetch_job_tile_ready``
``hrs_estimator``      -63        -51           ``regs_est_err_ready`` to
                                                ``est_regs_err_lost``
=====================  =========  ============  =========================================

Each miss is a path from a unit input to a unit output, and such a path
gets no time at all under a split whose two sides add up to the period less
the uncertainty. No split of the period therefore signs off these eight
units alone. They need registered ports, a budget for each pair of ports,
or a layout of the whole top. No layout was run with such budgets, and the
layout constraints keep the quarter period of section 1.

7 Frame Processor
=================

7.1 Setup
---------

The frame processor ``hrs_frame_top`` is synthesized in its large build
(N_CHANNELS=16, N_LANES=2) with ``make synth-frame``, and in its small build
(N_CHANNELS=4, N_LANES=1) with ``make synth-frame FRAME_BUILD=small``, with
the settings of section 1 and the constraints in ``syn/hrs_frame_top.sdc``.
The clock, the uncertainties and the port budget are those of the range
processor's top. The three ``range_*`` ports keep that budget and are not
cut, because ``range_active`` rises on the clock and its asynchronous fall
reaches only the first flip-flop of its synchronizer.
No path has two cycles. The frame registers decode copies of the address,
direction and strobes registered before the access phase (Harar-RSP Frame
Registers, section 2), so an APB input reaches ``apb_prdata``,
``apb_pready`` and ``apb_pslverr`` only through the gates that qualify the
answer with the phase, and these meet the clock in one cycle. The pass rule
is that of ``make synth``: both reports of section 2 meet the clock, with
no failing end. Both builds must pass it, and no input may reach an AXI4
output or ``irq`` without a flip-flop between them (section 7.5).

7.2 Results
-----------

The runs below were made on commit 74e090a with ``make synth-frame`` and
``make synth-frame FRAME_BUILD=small`` (runs 17 and 18 of section 7.4), on
a machine of eight cores shared with other jobs. The tree holds the TDM
rotation, the cell buffer split into its power path, band choice and read
side, and the synchronizers through which the job sequencer takes the
range processor's completion and ``range_active``. Both builds meet the
clock by both reports, and the figures are listed below.

=======================  =======================  =======================
item                     large                    small
=======================  =======================  =======================
estimate slack           +35 ps                   +34 ps
ideal-clock slack        +94.0 ps                 +56.8 ps
failing ends             0 of the 5,000 listed    0 of the 5,000 listed
input paths to AXI4      0 of 407 ports           0 of 407 ports
outputs and irq
cells                    254,944                  189,153
registers                56,557                   46,479
area                     230,472 um2              84,910 um2
run time                 21 s                     18 s
=======================  =======================  =======================

Against commit 8179fcc (runs 15 and 16) the large build gained 241 cells,
101 registers and 46 um2, and the small build 404 cells, 101 registers and
52 um2. The latest path by the estimate runs from the corner turn's
coefficient register ``coef_r`` to its product ``product_lo_r6`` in the
large build, and from ``apb_pwrite`` to ``apb_prdata[21]`` in the small
build.

The worst end of each part by the ideal clock is listed below, from
``ends.rpt`` of the same runs. A part is named by the instance of its end,
and a part without an end among the 5,000 listed is left out.

====================  =========  =========  ==================================================
part                  large      small      worst path (large, small where it differs)
====================  =========  =========  ==================================================
``u_tdm_rotate``      +94.0 ps   +56.8 ps   trig value ``rotate_trig_s26`` to the partial
                                            products of lane 0, I sample and sine
                                            (``is_s1``), small: Q sample and cosine
                                            (``qc_s1``)
ports                 +101.2 ps  +97.8 ps   ``apb_pwrite`` to ``apb_prdata``
``u_fetch``           +148.7 ps  +480.2 ps  chirp queue read pointer to ``gen_base_q``
``u_cell``            +191.7 ps  +233.8 ps  ``low_sum_s2`` to ``lane_term_s3`` in the
                                            power path
``u_write``           +309.8 ps  +552.1 ps  ``m_axi_awready`` to the burst queue
``u_turn``            +323.3 ps  +207.5 ps  ``shifted_r5`` to ``product_lo_r6`` (small:
                                            ``beat_valid_w3`` to a bank's ``read_row_q``)
``u_doppler_fft``     +478.6 ps  +525.0 ps  stage 6 twiddle table copy to its product
                                            (small: within the stage 8 delay line)
``u_regs``            +503.9 ps  +570.7 ps  ``apb_psel`` to the log's completion queue
                                            (small: to the log's entry count)
``u_job``             +866.3 ps  +944.4 ps  the job queue read pointer to
                                            ``leave_cpl_q`` (small: ``divide_chirps_s1``
                                            to ``divide_quotient_s2``)
====================  =========  =========  ==================================================

The nearest end of both builds is a product of the TDM rotation, whose
trig value register feeds the multipliers of both lanes. The path from
``apb_pwrite`` to ``apb_prdata`` runs from an input port to an output port
through the qualifier of the read data. It has the 20% of the period that
the port budget leaves, less the setup uncertainty.

7.3 Changes for timing
----------------------

The changes below keep the outcomes at the ports of the frame processor
and the latency of every unit but the cube fetch, whose bursts leave one
cycle later at the same rate. The parked record of the last row reaches its
entry one cycle late, when that entry is the newest of a full log, which no
record and no read of ERR_HEAD reaches in that cycle (Harar-RSP Frame
Registers, section 3.3). They are listed below with the path that
each one fixes.

==========================================  =======================================
change                                      path fixed
==========================================  =======================================
frame registers decode copies of the held   ``apb_paddr`` through the write refusal
APB inputs, taken before the access phase   and the ERR_POP decode to the error log
read data qualified by the mapped decode    job queue head through the job
alone, and the write refusals that read     sequencer's pop and the refusal to
queue state applied to their own strobe     ``apb_prdata``, ``apb_pslverr`` and the
only                                        error log entries
error log slots found without the pop,      ``apb_psel`` and ``apb_penable`` through
which enables only the head entry           the free-slot count to the log entries
cell buffer lane terms added in two halves  ``lane_term_s3`` to ``term_s4``, a
over s4 and s5                              64-bit carry chain
cube fetch addresses sent through a skid    ``m_axi_arready`` through the address
buffer                                      load to the chirp and tag queues
cell buffer cross product taken in two      ``data_s0`` to ``product_hl_s1``, a
slices of the low half                      16 x 17 product
APB multicycle path taken out of the        no path, see section 7.1
constraints
error record that lands on the head with    ``apb_penable`` through the ERR_POP
an ERR_POP parked and written to that       decode to every error log entry, in
entry one cycle later                       the small build
==========================================  =======================================

7.4 Runs
--------

Every run of ``make synth-frame`` made in this work is listed below, in
order, each with the changes of the rows above it. The first was made on
the tree before any change, with every unit of the frame processor in it.

===  ======================================  ========  ==========  ======  ===========================
run  change                                  estimate  ideal       fail-   failing ends
                                             (ps)      clock (ps)  ing     (part, start)
===  ======================================  ========  ==========  ======  ===========================
1    none                                    +2        -178.7      131     128 error log
                                                                           (``apb_paddr``), 3 cell
                                                                           buffer
2    registers decode the held copies        +3        -158.3      4       cell buffer ``term_s4``
3    multicycle path taken out               +8        -176.2      220     185 error log and 33 APB
                                                                           answers (job queue head),
                                                                           2 cell buffer
4    read data qualified by mapped           +23       -114.8      3       cell buffer ``term_s4``
5    lane terms in two halves                +45       +22.8       0
6    state refusals on their own strobe      +40       -105.0      53      error log (``apb_psel``)
7    log slots without the pop               +49       -115.8      154     153 cube fetch chirp queue
                                                                           (``m_axi_arready``), 1 cell
                                                                           buffer ``product_hl_s1``
8    address skid buffer                     +39       +21.9       0
9    cross product in two slices             +27       +41.4       0
10   small build, no change                  +32       -72.0       33      33 error log
                                                                           (``apb_penable``)
11   small build, parked head record         +38       +106.6      0
12   large build, parked head record         +40       +58.8       0
13   large build, TDM and DDMA units         +49       +51.9       0
14   small build, TDM and DDMA units         +27       +100.9      0
15   large build, run 13 repeated            +49       +51.9       0
16   small build, run 14 repeated            +27       +100.9      0
17   large build, completion synchronizers   +35       +94.0       0
18   small build, completion synchronizers   +34       +56.8       0
===  ======================================  ========  ==========  ======  ===========================

Runs 1 to 4 were made in a copy of the tree with the same RTL, and runs 2,
3 and 4 were each made twice with the same figures. A trial of the error
log with the pop moved to the end of its free-slot compare alone, made
after run 2, gave -74.2 ps on 11 ends, 8 of them in the log, and was taken
back. Paths that no change touched moved by up to 338 ps between runs,
because synthesis sizes every path anew. The cube fetch's path from
``m_axi_arready`` to its chirp queue read +222.3 ps in run 6 and -115.8 ps
in run 7, and the cell buffer's cross product +130.7 ps in run 5 and
-4.5 ps in run 7. The changes of runs 8 and 9 were made for those two
paths.

Runs 10 to 12 were made later, on commit 0cb3f02 and then with the parked
head record, which was the only change of the RTL between them. The large
build of commit 0cb3f02 gave the figures of run 9 again. In run 10 every
failing end was an error log entry reached from ``apb_penable`` through the
ERR_POP decode and the entry's write enable, 16 levels of logic with nets
of fan-out 30 to 33 behind the enable. The same kind of path was the
nearest end of run 9, at +41.4 ps. With the record parked, the pop reaches
no entry's enable, and the error log has no end among the 5,000 listed in
either build.

Runs 13 to 16 were made on commit 8179fcc, which adds the TDM rotation,
the split cell buffer and the TDM and DDMA changes of the frame package,
the frame registers, the job sequencer and the corner turn. No RTL was
changed for timing. Each repeated run gave the slacks, cells, registers,
area and worst end of every part of its first run. The large build's nearest end moved from the error log and the
APB answer to the TDM rotation (section 7.2), and the small build's
estimate slack fell from +38 ps to +27 ps, with its latest path from the
job queue's read pointer to ``apb_pslverr``.

Runs 17 and 18 were made on commit 74e090a, in which the job sequencer
takes the range processor's completion and ``range_active`` through
synchronizers (``hrs_sync``) and drives STATUS bit 3 of the frame
registers. No RTL was changed for timing. The large build's nearest end
stayed in the TDM rotation, with 42.1 ps more slack than in run 15, and the
small build's moved from the APB answer (``apb_pwrite`` to ``apb_prdata``)
to the TDM rotation (section 7.2).

7.5 Outputs driven from flip-flops
----------------------------------

Every AXI4 output and ``irq`` must be driven from a flip-flop (Harar-RSP
Frame Processor Interface Datasheet, section 1.2). ``make synth-frame``
checks it in both builds. After synthesis the timer lists every path from
any input to the 407 bits of ``m_axi_*`` outputs and ``irq``, one line for
each output with a path and its worst input, in ``outputs.rpt`` of the
result folder. For this report the false path of ``rst_n`` is taken off and
a loose maximum delay is set from every input to those outputs, so that an
input without an input delay, or under a false path, is timed too. The
timer stops at the reset pins of the flip-flops, so ``rst_n``, which reaches
only the synchronizer, lists nothing. The run fails when a path is listed,
and also when the report is missing, names no output or no input, lacks the
marks that open and close its list, or holds a line that is not read. The
APB4 outputs are not checked, because the datasheet lets them follow the
APB4 inputs of the same cycle.

Both builds of commit 74e090a list no path (section 7.2), as did those of
commits 8179fcc and e5643e3. The check was tried on a copy of the tree,
never on the product, with three paths planted in ``hrs_frame_top``:
``m_axi_bready`` gated by ``m_axi_bvalid``, ``m_axi_rready`` gated by
``rst_n``, and ``irq`` ored with ``range_done_valid``. ``make synth-frame``
on that copy listed the three outputs, each from its planted input, and
failed. The failure of the report checks was tried by hand on copies of the
large build's result folder with ``outputs.rpt`` removed, with a line added
that the check does not read, with its closing mark removed, with no output
port named and with its timer line removed. Each failed. Neither trial is a
make target.

7.6 Gate-level runs
-------------------

The netlists of both builds are also simulated from unknown values, with
``make gate-reset gate-test GATE_BUILD=frame_large`` and
``GATE_BUILD=frame_small``. The final ``make pnr`` on commit f6e7fd7 ran
both steps on both frame builds through ``make gate``, on the netlists of
the final ``make synth`` (section 6.3). Both builds passed every run, the
power-on run and their 4 and 6 frame cases. The netlists of runs 17 and 18
had been run through the same steps on commit 74e090a, with the results
below. The Harar-RSP Verification Sheet, section 6.4, gives the cases,
checks and run times.

==========================================  ===========  ======================  ======
target                                      build        runs                    result
==========================================  ===========  ======================  ======
``make gate-test GATE_BUILD=frame_large``   frame_large  6 frame cases           pass
``make gate-reset GATE_BUILD=frame_large``  frame_large  power-on run            pass
``make gate-test GATE_BUILD=frame_small``   frame_small  4 frame cases           pass
``make gate-reset GATE_BUILD=frame_small``  frame_small  power-on run            pass
==========================================  ===========  ======================  ======

7.7 Layout
----------

The frame processor has about 255,000 cells (section 7.2), which is past the
40,000 up to which a block is laid out whole, so it is laid out unit by
unit. ``make pnr-frame`` lays out every entry of ``PNR_FRAME_UNITS``, the
group ``frame`` of plain ``make pnr`` (section 6), from the frame
processor's file list into ``build/pnr-frame``, with the settings,
constraints and pass rule of sections 6.1 and 6.2. With ``UNIT=<unit>`` it
lays out that unit's entries alone, and with ``UNIT`` and ``PARAMS`` one
run. Every unit takes the parameters of its instance in the large build of
``hrs_frame_top``, and the Doppler engine its sideband type as well. The
small build's units are the group ``frame_small`` (section 7.8).

The units are listed below. Synthesis flattens each of them, no sub-module
is kept as a module of its own, and each is laid out whole. The Doppler
engine is past 40,000 cells in synthesis (116,952), and the corner turn,
the cell buffer and the TDM rotation pass that count only after layout
adds its buffers. All four are laid out whole, as the range processor's
engines are (section 6).

=====================  ==============================================  ====================================
unit                   parameters                                      laid out
=====================  ==============================================  ====================================
``hrs_frame_regs``     N_CHANNELS=16 N_LANES=2                         whole, with ``hrs_frame_regs_log``
``hrs_frame_job``      N_CHANNELS=16                                   whole, with ``hrs_sync``
``hrs_cube_fetch``     N_CHANNELS=16                                   whole
``hrs_cube_write``     none                                            whole
``hrs_corner_turn``    N_CHANNELS=16 N_LANES=2                         whole, 384 macros
``hrs_cell_buffer``    N_CHANNELS=16 N_LANES=2                         whole, with ``hrs_cell_power``,
                                                                       ``hrs_cell_band`` and
                                                                       ``hrs_cell_read``, 170 macros
``hrs_tdm_rotate``     N_LANES=2 LATENCY=30                            whole, with ``hrs_sincos`` and
                                                                       ``hrs_rotate``
``hrs_fft``            N_LANES=2 LOG2_NMAX=9 LOG2_NMIN=4 W_IN=25       whole
                       W_OUT=32 FIXED=1
                       SB_T=hrs_frame_pkg::hrs_dop_sb_t
``hrs_reset_sync``     none                                            whole, the module of section 6.3
=====================  ==============================================  ====================================

The settings differ from those of section 6.1 in the points below.

- The corner turn holds 384 macros of 256 x 32, and the cell buffer 170
  (128 of 256 x 32, 26 of 64 x 20 and 16 register files of 128 x 64). In
  these two units, as in the range processor's estimator (section 6.1), the
  hook ``pnr/macro_columns.tcl`` places the macros before the macro placer,
  which then leaves them in place. The macros are stacked in columns in the
  order of their instance names, so that the tiles of one RAM stay
  together, and each column is centred in height.
  Two columns stand back to back with their pins facing outward, 3 um
  apart so that ``pnr/macro_grid.tcl`` can still move them. The width left
  over is shared by the channels between pairs of columns, and a channel
  narrower than 8 um stops the run. The halo is 2 um instead of 10 um, so
  that cells may be placed in the channels beside the pins. The core is
  that of section 6.1, 40% utilization and square.
- The hook places each macro with the placer's own command, which moves it
  by less than one track so that its M4 pins lie on M4 tracks. A first
  trial of the corner turn set the macros at computed positions without
  regard to the M4 tracks, and global routing stopped with no access point
  on 28,800 macro pins.
- The corner turn and the cell buffer are repaired for hold to 50 ps, as
  ``hrs_chirp_buffer`` is. On the RTL of commit 0cb3f02 their trials at
  20 ps ended at 14.9 ps and 6.0 ps at BC, each from a flip-flop to the
  write data of a RAM macro, the path on which ``hrs_chirp_buffer`` ended
  at -1.8 ps.
- The two-clock APB path of section 6.1 applies to ``hrs_regs`` alone. The
  frame top times its APB answer in one cycle (section 7.1), so
  ``hrs_frame_regs`` is timed without it.

The units of both processors whose macros are placed in columns are listed
in the next table. The hook stops a run whose channels would be narrower
than 8 um, so every passed run of these units has channels of at least
that width. The column counts, channel widths and die sides of the final
run were not read from its logs.

===================  =====  ======  =======
unit                 build  macros  results
===================  =====  ======  =======
``hrs_estimator``    large  144     6.3
``hrs_estimator``    small  72      9.4
``hrs_corner_turn``  large  384     7.7
``hrs_corner_turn``  small  96      7.8
``hrs_cell_buffer``  large  170     7.7
``hrs_cell_buffer``  small  74      7.8
===================  =====  ======  =======

The results of the group ``frame`` of the final run of ``make pnr`` on
commit f6e7fd7 (section 6.3) are listed below, one row for each entry of
``PNR_FRAME_UNITS``, with the parameters of the first table of this
section. ``make pnr-frame UNIT=<unit>`` repeats one row. The columns are
those of section 6.3. Every run had no unrouted net.

===================  =======  =========  =======  =======  ====  ====  ====  ===  ======  ========  =====
unit                 cells    area       setup    setup    hold  hold  gaps  DRC  equiv.  time (s)  peak
                              (um2)      WC       BC       WC    BC                                 (GiB)
===================  =======  =========  =======  =======  ====  ====  ====  ===  ======  ========  =====
``hrs_reset_sync``   12       1.3        2,054.1  2,131.0  90.9  25.8  0     0    proved  60 + 2    0.4
``hrs_frame_regs``   20,204   3,720.6    808.2    1,108.0  34.1  17.7  0     0    proved  130 + 13  0.5
``hrs_frame_job``    13,968   2,180.4    467.9    950.8    33.2  18.4  0     0    proved  124 + 13  0.5
``hrs_cube_fetch``   26,032   3,328.5    382.5    1,300.1  38.3  17.6  0     0    proved  129 + 16  0.6
``hrs_cube_write``   11,251   2,382.1    539.6    1,382.3  36.0  18.6  0     0    proved  100 + 6   0.4
``hrs_corner_turn``  51,919   140,802.7  863.6    1,601.2  64.9  42.0  0     0    proved  385 + 27  2.9
``hrs_cell_buffer``  68,818   59,340.5   709.9    1,681.6  74.9  27.7  0     0    proved  352 + 30  2.4
``hrs_tdm_rotate``   40,396   5,421.5    912.4    1,813.7  33.8  18.1  0     0    proved  167 + 30  0.9
``hrs_fft``          134,812  26,383.9   865.4    1,741.6  36.4  11.1  0     0    proved  381 + 78  2.2
===================  =======  =========  =======  =======  ====  ====  ====  ===  ======  ========  =====

All 9 runs pass every check of section 6.2. The smallest setup slack is
that of ``hrs_cube_fetch`` (382.5 ps at WC). ``hrs_frame_job`` meets setup
at WC by 467.9 ps. Its earlier runs found the worst path from the input
``regs_job_head`` to the output ``job_regs_win_claim``, which runs from
port to port, so both port budgets of 781 ps are charged to it. In the top
it continues into the frame registers, where only synthesis of the whole
top times it. At BC every hold slack but that of ``hrs_reset_sync`` is
below the unit's repair margin, though none is negative. The Doppler engine
ends at 11.1 ps against 20 ps, and its margin stays at the 20 ps that the
three range engines share. The frame registers, the job sequencer, the cube
fetch, the cube writer and the TDM rotation end between 17.6 ps and
18.6 ps against 20 ps. The corner turn ends at 42.0 ps and the cell buffer
at 27.7 ps against their margin of 50 ps. The earlier runs on commit
746968d, with the same slacks to the rounding of their table, found the
Doppler engine's end on a path from a flip-flop of the first butterfly
stage's delay line to the write data of a RAM macro, and the cell buffer's
on a path from its power path to a power-row RAM macro. The paths of the
final run were not read.

The table below names, for every module of the frame processor's file
list that holds logic, the runs of the group ``frame`` that hold it.

==============================================================  ==========================================
module                                                          laid out in
==============================================================  ==========================================
``hrs_frame_regs``, ``hrs_frame_regs_log``                      ``hrs_frame_regs``
``hrs_frame_job``, ``hrs_sync``                                 ``hrs_frame_job``
``hrs_cube_fetch``                                              ``hrs_cube_fetch``
``hrs_cube_write``                                              ``hrs_cube_write``
``hrs_corner_turn``                                             ``hrs_corner_turn``
``hrs_cell_buffer``, ``hrs_cell_power``, ``hrs_cell_band``,     ``hrs_cell_buffer``
``hrs_cell_read``
``hrs_tdm_rotate``, ``hrs_sincos``, ``hrs_rotate``              ``hrs_tdm_rotate``
``hrs_fft`` and the nine ``hrs_fft_*`` modules                  ``hrs_fft``
``hrs_reset_sync``                                              ``hrs_reset_sync``
``hrs_skid``                                                    ``hrs_cube_fetch``
``hrs_fifo``                                                    ``hrs_frame_regs``, ``hrs_cube_fetch``,
                                                                ``hrs_cube_write``, ``hrs_corner_turn``,
                                                                ``hrs_cell_buffer``, ``hrs_fft``
``hrs_ram_sp``                                                  ``hrs_frame_regs``, ``hrs_corner_turn``,
                                                                ``hrs_cell_buffer``, ``hrs_fft``
``hrs_macro_sp``                                                the runs of ``hrs_ram_sp`` and
                                                                ``hrs_frame_job``
``hrs_ram_1r1w``, ``hrs_macro_rf``                              ``hrs_cube_write``, ``hrs_cell_buffer``
==============================================================  ==========================================

``hrs_frame_top`` holds no logic of its own beyond its instances and
wires. Every module of the file list that holds logic is laid out
in the group ``frame``, and every run of that group passed in the final
run. The wires between the units and the reset tree of
the top have not been laid out.

7.8 Small build layout
----------------------

Every unit whose instance in ``hrs_frame_top`` takes other parameters in
the frame processor's small build (N_CHANNELS=4, N_LANES=1) is laid out at
those parameters by ``make pnr-frame-small``, the group ``frame_small`` of
plain ``make pnr``, in ``build/pnr-frame-small``. The settings,
constraints and pass rule are those of sections 6.1 and 6.2. The units and
their parameters are those of ``PNR_FRAME_SMALL_UNITS``, listed below.
``hrs_cube_write`` and ``hrs_reset_sync`` take the same parameters in both
builds and are laid out once, in the group ``frame`` (section 7.7).

=====================  =============================================
unit                   parameters
=====================  =============================================
``hrs_frame_regs``     N_CHANNELS=4 N_LANES=1
``hrs_frame_job``      N_CHANNELS=4
``hrs_cube_fetch``     N_CHANNELS=4
``hrs_corner_turn``    N_CHANNELS=4 N_LANES=1, 96 macros
``hrs_cell_buffer``    N_CHANNELS=4 N_LANES=1, 74 macros
``hrs_tdm_rotate``     N_LANES=1 LATENCY=30
``hrs_fft``            N_LANES=1 LOG2_NMAX=9 LOG2_NMIN=4 W_IN=25
                       W_OUT=32 FIXED=1 SB_T=hrs_frame_pkg::hrs_dop_sb_t
=====================  =============================================

The results of the group in the final run of ``make pnr`` on commit
f6e7fd7 (section 6.3) are listed below, one row for each entry.
``make pnr-frame-small UNIT=<unit>`` repeats one row. The columns are
those of section 6.3. Every run had no unrouted net.

===================  ======  ========  =======  =======  ====  ====  ====  ===  ======  ========  =====
unit                 cells   area      setup    setup    hold  hold  gaps  DRC  equiv.  time (s)  peak
                             (um2)     WC       BC       WC    BC                                 (GiB)
===================  ======  ========  =======  =======  ====  ====  ====  ===  ======  ========  =====
``hrs_frame_regs``   20,342  3,727.2   773.7    1,095.8  37.6  19.3  0     0    proved  130 + 13  0.5
``hrs_frame_job``    13,968  2,180.4   467.9    950.8    33.2  18.4  0     0    proved  122 + 12  0.5
``hrs_cube_fetch``   25,498  3,261.7   389.9    1,306.8  53.2  17.9  0     0    proved  128 + 12  0.5
``hrs_corner_turn``  29,757  37,282.0  1,027.6  1,742.1  50.0  43.9  0     0    proved  183 + 18  1.2
``hrs_cell_buffer``  59,882  24,529.2  806.8    1,693.8  82.7  20.8  0     0    proved  321 + 25  1.4
``hrs_tdm_rotate``   26,663  3,590.8   909.2    1,766.7  34.4  18.3  0     0    proved  124 + 19  0.7
``hrs_fft``          91,143  16,198.3  908.6    1,746.4  27.7  15.3  0     0    proved  253 + 50  1.7
===================  ======  ========  =======  =======  ====  ====  ====  ===  ======  ========  =====

All 7 runs pass every check of section 6.2. The smallest setup slack is
that of ``hrs_cube_fetch`` (389.9 ps at WC), and ``hrs_frame_job`` meets
setup at WC by 467.9 ps, as in the large build. At BC every hold slack is
below the unit's repair margin, though none is negative. The Doppler engine
ends at 15.3 ps, and the frame registers, the job sequencer, the cube fetch
and the TDM rotation between 17.9 ps and 19.3 ps, all against 20 ps. The
corner turn ends at 43.9 ps and the cell buffer at 20.8 ps against 50 ps.
The cell buffer's end is 29.2 ps short of its margin, the widest gap of
any unit of the final run.

The entry ``hrs_frame_job@N_CHANNELS=4`` gives the job sequencer the same
netlist as its entry in the group ``frame``, so it adds no coverage. In the
final run the two synthesis netlists are identical, byte for byte, and the
two rows agree in every figure but the times.

8 Not run and open items
========================

The items below were not run or are not closed.

- Layout was run on units only (sections 6, 7.7, 7.8 and 9.4). No figure
  of the top includes a real clock tree, routed wires or repair, and the two
  slacks of section 2 bracket what layout of the top may show.
- Hold, the fast corner and the recovery of the asynchronous resets are not
  timed by synthesis. Layout times them for each unit (section 6).
- The current tree meets the clock by both reports in all four tops (the
  final ``make synth`` on commit f6e7fd7, section 4), the range processor's
  large build by +76 ps and +11.89 ps (``make synth-range``). These margins
  are small against the moves of up to about 200 ps that one unit's figures
  show when another unit changes, as the item below shows.
- The ideal-clock misses of section 3 that start at unit ports (``be_en``
  to the deskew phase accumulator, ``cond_cbuf_clip`` in the chirp buffer)
  were not chased further, because those ports leave registers in the top.
- The ideal-clock figures of one unit in the top move when another unit
  changes. Two builds of this work that differed only in the conditioner's
  DC shifter gave -484 ps and -351 ps for the worst end of ``u_fft_c``. The
  slacks of section 5.2 are those of one run each.
- The conditioner reads its matrix and gain coefficients in s1. This is
  exact only while the register file reloads a set at the end of a cycle
  whose beats take its parity and not again before two more frame pulses,
  as ``hrs_regs_cfg`` does and the ``fe_condition`` testbench models.
- The register file takes the write data of every write from the setup
  phase. A manager that changes ``apb_pwdata`` between the setup and the
  access phase breaks APB4 and would see the setup value used. The bound
  checker flags it.
- The per-unit figures of ``hrs_chirp_timing`` were taken while that unit
  was still changing and were not run again.
- The frame processor meets the clock by +35 ps and +93.98 ps in its large
  build and +34 ps and +56.78 ps in its small build (the final
  ``make synth`` on commit f6e7fd7, section 4, with the figures of section
  7.2), margins that are small against the moves of up to 338 ps between
  its runs (section 7.4). The nearest end of both builds is a product of the TDM
  rotation, and the small build's latest path by the estimate runs from
  ``apb_pwrite`` to ``apb_prdata``.
- The figures of sections 7.2 and 7.5 are those of commit 74e090a, and the
  final ``make synth`` on commit f6e7fd7, whose frame RTL is that of
  74e090a, gave them again (section 4). A later change of the frame RTL
  needs ``make synth-frame`` in both builds and the gate-level runs of
  section 7.6 again.
- The final ``make pnr`` on commit f6e7fd7 passed (section 6.3). All 53
  unit layouts passed every check of section 6.2 and all 20 gate-level runs
  passed, in 1:14:58 of wall-clock time on a machine that ran ``.ci/run``
  at the same time. An earlier run on commit 8e0b959 is void, because the
  stage databases of its units filled the disk, and since then a passed
  unit keeps only its final results (section 6).
- The frame processor was laid out unit by unit in both builds (sections
  7.7 and 7.8). A unit whose RTL changes after commit f6e7fd7 must be laid
  out again with the target of its group. No layout of ``hrs_frame_top`` as
  a whole was run, so the wires between its units and its reset tree are
  not timed. Of the units that the TDM and DDMA work changed or added, the
  corner turn, the cell buffer and the TDM rotation were synthesized alone
  in both builds, as their datasheets give.
- Paths across unit ports, and the logic that ``hrs_top`` holds itself (the
  adder of the lost-record counts of chirp timing and the estimator), are
  timed only by synthesis of the whole top, before layout (section 6.5).
  The unit layout of ``hrs_frame_job`` times its path from
  ``regs_job_head`` to ``job_regs_win_claim``, which runs from port to
  port, with both port budgets charged (467.9 ps at WC in both builds of
  the final run, sections 7.7 and 7.8). In the top that path continues into
  the frame registers.
- The four layout lists are kept by hand against the two tops. A trace of
  the requirements found every instance of both tops covered in both
  builds, and no check of the build compares the lists with the tops.
- Unit synthesis, in ``make synth-unit`` and inside ``make pnr``, takes
  the constraints ``syn/hrs_unit.sdc``, while layout takes
  ``pnr/hrs_unit.sdc``. The layout constraints take their port delays from
  the clock pin of a flip-flop of the mapped netlist, which does not exist
  before synthesis, so one file cannot serve both steps. The two must be
  kept in step by hand.
- The entries ``hrs_skid`` and ``hrs_fifo`` of the group ``range``, at their
  default parameters, match no instance of ``hrs_top``. The skid buffer is
  laid out inside ``hrs_cube_fetch`` of the frame processor, and the FIFO
  entry carries the reset run of a routed netlist (section 6.4). The entry
  ``hrs_frame_job@N_CHANNELS=4`` of the group ``frame_small`` gives the
  same netlist as the large build's entry (section 7.8).
- Unit syntheses are not held to the ideal-clock report, only the four tops
  of ``make synth`` are (section 2). A unit is signed off by its routed
  slacks.
- ``make -n pnr`` still starts the layout runner, because its command line
  names the make. The runner then prints the commands of its runs and
  starts none.
- An indented line that the sign-off hook did not read passed on commit
  8e0b959 (section 6.2). The hook now reads an indented line only as a
  name under its count line, and this sheet records no run of that probe
  since.
- In the final ``make pnr``, 47 of the 53 unit layouts end below their hold
  repair margin at BC, though none is negative, and the range processor's
  chirp buffer also at WC (48.9 ps against 50 ps). The lowest slack is that
  of the range processor's FFT engine C (8.9 ps against 20 ps), then the
  frame processor's Doppler engine (11.1 ps in the large build, 15.3 ps in
  the small one), whose end an earlier run found on the write data of a RAM
  macro, whose one Liberty corner is read at BC (section 6.5). The widest
  gap is that of the frame processor's small cell buffer (20.8 ps against
  50 ps). The margin is not part of the pass rule, and why the ends fell
  below it after repair was not read from the logs.
- Eight units hold a path from a unit input to a unit output that misses
  the clock in synthesis under both composing splits of the port budget
  that were tried (section 6.5). No split of the period signs them off
  alone, and no layout was run with composing budgets.
- The small build meets the clock by +39 ps and +28.03 ps (the final
  ``make synth`` on commit f6e7fd7, section 4, as run 7 of section 9.3),
  its nearest end by the ideal clock on the DMA's job queue read pointer to
  ``m_axi_wdata``. Every unit whose parameters differ in it was laid out at
  its small parameters (section 9.4), but its top was not.
- The ideal-clock report counts nets of many macro or register pins as
  buffered, and the large build's basis RAM nets of 72 pins and more met it
  only so (section 9.1). Other nets of that kind that a single small cell
  drives were not searched for.

9 Small Build
=============

The small build (N_CHANNELS=4, N_STREAMS=1, N_LANES=1, LOG2_NMAX=10) is a
product on the same clock. It is synthesized with ``make synth-small``, with
the settings of section 1 and the constraints in ``syn/hrs_top.sdc``, and
its netlist is the one of the gate-level runs. The pass rule is that of
``make synth``: both reports of section 2 meet the clock, with no failing
end.

9.1 Cause
---------

On the tree before this work (commit 0cb3f02) ``make synth-small`` met the
estimate with 0 ps to spare and missed the ideal clock by 894 ps, on 864
ends. The failing ends fall in the groups below, with the worst slack of
each. ``make synth`` met both reports on the same tree (+26 ps and +0.7 ps,
section 4).

===================================================  =======  ====
path                                                 slack    ends
===================================================  =======  ====
``u_ref_extract.ref_out_done`` to the address pins   -894 ps  612
of the estimator's basis RAM macros
the same start to their chip enables                 -43 ps   18
``apb_paddr`` to the window table's read tracking    -372 ps  10
(``read_row_q``, ``read_q``)
``apb_paddr`` to the window table's write enables    -67 ps   32
``apb_paddr`` to the descriptor queue of             -23 ps   192
``u_regs.log``
===================================================  =======  ====

The estimator keeps a basis RAM of 2^LOG2_NMAX words of 144 bits for each
bank, which ``hrs_ram_sp`` tiles from 512 x 8 macros in both builds, 4 rows
of 18 in the large build and 2 rows of 18 in the small one. The projection
formed the RAM's enable, write enable and address in the cycle of the read,
from the extractor's registered outputs through the chirp queue's bank
select. Synthesis used the write enable, a net to all 36 macros of a bank,
also as the select of the address multiplexer, whose output drives the same
36 macros, and drove each of the two nets with one cell of the smallest
size. The ideal-clock report times such a net as it stands, 1,347 ps and
1,268 ps here, one behind the other. It counts only very wide nets as
buffered by layout, and the large build's nets of the same structure, of
80 and 72 pins, were of that kind. Timed with every net as written, by
the synthesis tool in a script outside the make targets, the large netlist
of the same tree gave -3,892 ps at the same pin, and the small one the
-894 ps of its report. The large build therefore met the
report on these paths only through the count of wide nets as buffered.

The window table is 2^LOG2_NMAX words of 18 bits. The large build tiles it
from 4 rows of 3 macros of 512 x 8, and the small build from 16 rows of one
64 x 20 macro. A host write of WIN_DATA enabled the table from the register
file's full refusal decode, which ``apb_paddr`` reached at 2,278 ps, and in
the small build that enable passed the 16-pin write enable net to the read
tracking of the row multiplexer. The descriptor queue's push took the same
decode and missed by 23 ps, against +274 ps for the same ends in the large
build, by the sizing of synthesis alone.

9.2 Fix
-------

The changes below keep every cycle at the ports of ``hrs_top`` and the
latency of every unit. The units' design documents give the new ports and
decodes.

==========================  ====================================================
file                        change
==========================  ====================================================
``hrs_est_tables.sv``       each basis RAM's enable, write enable and address
                            registered from the read and commit of the next
                            cycle (``ctl_en_q``, ``ctl_we_q``, ``ctl_addr_q``);
                            only the host read, whose address is a register of
                            the register file, is added after them
``hrs_est_project.sv``      the projection's read of the next cycle
                            (``proj_basis_early_*``), from the extractor's next
                            values and the chirp queue's next head entries
``hrs_estimator.sv``        inputs ``ref_est_early_valid``, ``_index`` and
                            ``_done``; the next head entries of the bank queue
``hrs_ref_extract.sv``      outputs ``ref_out_early_valid``, ``_index`` and
                            ``_done``, the stage-6 values that the output
                            registers take
``hrs_top.sv``              the three early signals wired from the extractor to
                            the estimator
``hrs_regs.sv``             the window table write and the descriptor push
                            decoded apart from the refusals of other
                            addresses, as the queue pops already were
``hrs_estimator_checker``   asserts that the early signals equal the
                            extractor's outputs of the next cycle
==========================  ====================================================

The estimator's RAMs see the same accesses in the same cycles as before,
since each registered control is the value that the old logic formed in its
own cycle. The decodes of the register file equal the full decode at their
addresses in every transfer with a setup phase (Harar-RSP Control and
Output, section 1.2). The window unit and the RAM wrapper were not changed.
No clock, constraint or timing exception was changed.

On merge 8179fcc, ``make test`` ran the unit tests of the estimator
(``est_*``), the reference extractor (``refmit_ref_*``) and the register
file (``ctrl_regs``, ``ctrl_regs_small``), 26 tests and 52 runs on both
simulators. It also ran 20 top-level cases of both builds that use the
estimator, its basis tables and the registers, and their seed-2 runs, 80
runs on both simulators. These cases are top_basic_small,
top_basic_large, top_est_basic_large, top_est_basic_small, top_lin_fitted,
top_est_robust, top_est_wrap_burst, top_est_review, top_est_reset,
top_est_no_basis, top_basis_unwritten, top_regs, top_seq_glitch,
top_seq_glitch_small, top_seq_short_chirps, top_seq_short_small,
top_basis_partial, top_basis_partial_large, top_basis_switch and
top_basis_switch_small. Every run passed. The other top-level cases were
not run on this merge.

9.3 Runs
--------

Every run of this work is listed below in order. Cells and area are those
of the netlist, in um2. Runs 5 and 6 were made on merge 8179fcc, which holds
the changes of section 9.2 and no other change to the range processor's RTL
or constraints. Runs 7 and 8 were made on merge 617c6e2, the current
tree's range processor, in which bin selection takes each block's span from
the slot table on the block's first beat.

===  =================  ======================  ========  ==========  ======  =======  =======
run  tree               target                  estimate  ideal       fail-   cells    area
                                                (ps)      clock (ps)  ing
===  =================  ======================  ========  ==========  ======  =======  =======
1    before (0cb3f02)   ``make synth-small``    0         -893.98     864     466,548  125,231
2    before (0cb3f02)   ``make synth``          +26       +0.71       0       849,929  364,095
3    after the changes  ``make synth-small``    +8        +47.06      0       465,365  125,207
4    after the changes  ``make synth``          +105      +27.39      0       850,557  364,131
5    merge 8179fcc      ``make synth-small``    +8        +47.06      0       465,365  125,207
6    merge 8179fcc      ``make synth``          +105      +27.39      0       850,557  364,131
7    merge 617c6e2      ``make synth-small``    +39       +28.03      0       465,193  125,188
8    merge 617c6e2      ``make synth``          +76       +11.89      0       850,952  364,119
===  =================  ======================  ========  ==========  ======  =======  =======

Run 3 has 106,831 registers (106,807 before) and run 4 169,883 (169,857
before). Run 3 took 167 s and run 4 317 s on four threads of a shared
machine. Runs 5 and 6 gave the figures, registers, worst paths and latest
paths of runs 3 and 4, and took 150 s and 261 s on three threads. In run 3
the worst end by the ideal clock runs from a control record of the
interference detector to its window sum (+47.1 ps), which no change
touched, and the latest path by the estimate from the DMA's job queue
pointer to ``m_axi_wdata``. The estimator's worst end is +131.9 ps, on the
projection products, and the register file's +173.3 ps, from ``apb_paddr``
to a seed shadow. No end of the basis RAM, the window table or the
descriptor queue is among the 5,000 listed, whose last has +518 ps. In run
4 the worst end runs from the block-exponent peak of FFT engine B to a
reorder RAM address (+27.4 ps), and the latest path by the estimate from
the register file's deferred-write flag to ``apb_prdata``. Timed as
written, as in section 9.1, the basis RAM pins of run 4 have +17.6 ps on
the address (from ``ctl_en_q``), +311 ps on the write enable and +371 ps on
the chip enable, and those of run 3 +1,287 ps, +1,562 ps and +727 ps.

Run 7 has 106,831 registers and took 59 s, and run 8 169,883 registers and
86 s, on a machine of eight cores shared with other jobs. In run 7 the
latest path by the estimate runs from the register file's deferred-write
flag to ``apb_prdata``, and the worst end by the ideal clock from the read
pointer of the DMA's job queue to ``m_axi_wdata``. In run 8 the latest path
by the estimate is the same as in run 4, and the worst end by the ideal
clock runs from the block-exponent peak of FFT engine A to a reorder RAM
address (+11.9 ps).

9.4 Layout
----------

Every unit whose instance in ``hrs_top`` takes other parameters in the
small build is laid out at the parameters of its instance at the small
build's top parameters, with the settings of section 6.1.
``make pnr-small`` lays them out from the list ``PNR_SMALL_UNITS`` in the
Makefile into ``build/pnr-small``, as the group ``small`` of plain
``make pnr``. The
stream-0 ingest and conditioning (``HAS_REF=1``), the reference extractor
and the reference delay line take the same parameters in both builds and
are laid out once, in the group ``range`` (section 6.3). The units whose
small parameters give them another macro tiling are listed below, by macros
of the netlists of runs 3 and 4.

======================  ====================================  ====================================
unit                    large build                           small build
======================  ====================================  ====================================
``hrs_chirp_buffer``    32 of 2048 x 39                       192 of 64 x 25
``hrs_estimator``       144 of 512 x 8 (4 rows a bank)        72 of 512 x 8 (2 rows a bank)
``hrs_window``          24 of 512 x 8 (4 rows a bank)         32 of 64 x 20 (16 rows a bank)
FFT engines A and B     256 x 32, 256 x 34, 64 x 21,          256 x 32, 64 x 21, 64 x 25,
                        64 x 25, 32 x 46, 64 x 22             64 x 22
FFT engine C            256 x 32, 64 x 21, 64 x 28,           256 x 32, 64 x 28, 32 x 46,
                        32 x 46, 64 x 22                      64 x 22
``hrs_dma``             8 register files of 64 x 64           4 of the same (one lane)
``hrs_mitigate``        2 register files of 128 x 64          the same
======================  ====================================  ====================================

The results of the group in the final run of ``make pnr`` on commit
f6e7fd7 (section 6.3) are listed below, one row for each entry of
``PNR_SMALL_UNITS``. ``make pnr-small UNIT=<unit>``, with the entry's
parameters as ``PARAMS``, repeats one row. The columns are those of section
6.3. Every run had no unrouted net.

====================================================================  ======  ========  =======  =======  ====  ====  ====  ===  ======  =========  =====
entry of ``PNR_SMALL_UNITS``                                          cells   area      setup    setup    hold  hold  gaps  DRC  equiv.  time (s)   peak
                                                                              (um2)     WC       BC       WC    BC                                  (GiB)
====================================================================  ======  ========  =======  =======  ====  ====  ====  ===  ======  =========  =====
``hrs_chirp_buffer@N_CHANNELS=4,N_STREAMS=1,N_LANES=1,LOG2_NMAX=10``  62,201  22,308.8  515.6    961.3    91.1  42.0  0     0    proved  354 + 35   3.1
``hrs_estimator@LOG2_NMAX=10``                                        92,063  25,855.9  720.7    1,306.4  29.2  13.5  0     0    proved  346 + 103  1.9
``hrs_regs@N_CHANNELS=4,N_STREAMS=1,N_LANES=1,LOG2_NMAX=10``          55,072  7,414.0   302.7    826.1    50.7  18.1  0     0    proved  301 + 24   2.0
``hrs_window@N_LANES=1,LOG2_NMAX=10``                                 6,561   2,758.4   983.2    1,686.2  42.3  17.5  0     0    proved  94 + 9     0.4
``hrs_dma@N_CHANNELS=4,N_LANES=1,LOG2_NMAX=10``                       27,297  4,734.3   208.8    828.2    42.4  15.1  0     0    proved  178 + 37   0.9
``hrs_fft@N_LANES=1,LOG2_NMAX=10,W_IN=22,W_OUT=22``                   78,832  18,455.1  1,034.9  1,797.2  27.0  16.5  0     0    proved  331 + 38   1.4
``hrs_fft@N_LANES=1,LOG2_NMAX=10,W_IN=22,W_OUT=22,INVERSE=1``         77,882  18,390.4  1,050.3  1,788.8  30.9  16.8  0     0    proved  238 + 41   1.4
``hrs_fft@N_LANES=1,LOG2_NMAX=10,W_IN=29,W_OUT=32,FIXED=1``           77,885  19,220.9  638.7    1,664.3  23.3  14.3  0     0    proved  242 + 47   1.4
``hrs_mitigate@N_CHANNELS=4,N_LANES=1``                               29,772  4,615.2   594.2    1,574.7  33.4  17.6  0     0    proved  195 + 29   1.0
``hrs_bin_select@N_LANES=1,LOG2_NMAX=10``                             1,541   183.5     1,050.9  1,635.7  32.3  19.9  0     0    proved  65 + 2     0.4
``hrs_chirp_timing@N_STREAMS=1,N_CHANNELS=4,LOG2_NMAX=10``            13,436  1,506.7   467.1    943.7    23.8  16.4  0     0    proved  143 + 10   1.1
``hrs_compensate@N_LANES=1,W_IN=22,STEP3=1``                          24,760  3,241.2   1,216.8  1,825.6  34.9  18.0  0     0    proved  151 + 26   0.6
``hrs_compensate@N_LANES=1,W_IN=18,NORMALIZE=1``                      24,724  3,232.6   1,164.8  1,735.5  42.0  18.0  0     0    proved  149 + 24   0.6
``hrs_deskew@N_LANES=1,LOG2_NMAX=10``                                 20,167  2,717.2   274.9    1,249.4  35.3  18.4  0     0    proved  109 + 19   0.5
====================================================================  ======  ========  =======  =======  ====  ====  ====  ===  ======  =========  =====

All 14 runs pass every check of section 6.2. The estimator has its macros
placed in columns (section 6.1), since the setting applies to the unit in
both builds. The smallest setup slack is that of ``hrs_dma`` (208.8 ps at
WC), whose large build meets 155.3 ps (section 6.3), and the next are
those of ``hrs_deskew`` (274.9 ps) and ``hrs_regs`` (302.7 ps). At BC every
hold slack is below the unit's repair margin, though none is negative. The
lowest are those of the estimator (13.5 ps) and FFT engine C (14.3 ps)
against 20 ps, and the chirp buffer ends at 42.0 ps against its margin of
50 ps. ``hrs_bin_select`` ends at 19.9 ps. The chirp buffer's equivalence
was proved in the three steps of section 6.1, each kept module at the
unit's parameters of the same name. Its synthesis in this run missed the
ideal-clock report, which units are not held to (section 2), and the
routed unit meets setup at WC by 515.6 ps.

The changes of section 9.2 to ``hrs_top`` are wires between the extractor
and the estimator and add no logic of its own.

9.5 Gate-level runs
-------------------

The final ``make pnr`` on commit f6e7fd7 ran the gate-level release steps
on both builds through ``make gate``, on the netlists of the final
``make synth`` (section 6.3). Its power-on run of ``hrs_top`` also watches
``frame_done_valid`` and ``active``, which the testbench left unconnected
before commit 70d86d2. Both builds passed every run, the power-on run and
the 3 top-level cases of each.

The netlists of runs 7 and 8 had been run through the same steps on merge
617c6e2, before that change. Each step is listed below with its result,
and the Harar-RSP Verification Sheet, section 6, gives the cases, checks
and run times. The same steps had passed on the netlists of runs 5 and 6.

==============================================  =====  ======================  ======
target                                          build  runs                    result
==============================================  =====  ======================  ======
``make gate-test``                              small  3 top-level cases       pass
``make gate-reset``                             small  power-on run            pass
``make gate-test GATE_BUILD=large``             large  3 top-level cases       pass
``make gate-reset GATE_BUILD=large``            large  power-on run            pass
==============================================  =====  ======================  ======
