.. ----------------------------------------------------------------------------
.. timing.rst : synthesis and timing of Harar-RSP at 320 MHz
.. ----------------------------------------------------------------------------

=====================================
Harar-RSP Synthesis and Timing Sheet
=====================================

1 Setup
=======

Harar-RSP is synthesized for one clock, ``clk``, at 320 MHz (3.125 ns), at
the slow corner of the ASAP7 kit. The settings are listed below.

=====================  ======================================================
item                   setting
=====================  ======================================================
corner                 SS, 0.63 V, 100 C (NLDM Liberty)
cells                  regular Vt only, with the platform's dont-use list
macros                 fake RAM and register-file Liberty models, read last
build                  large (N_CHANNELS=16, N_STREAMS=4, N_LANES=2,
                       LOG2_NMAX=11), SYNTHESIS defined
registers              kept in their own polarity
constraints, top       ``syn/hrs_top.sdc``
constraints, unit      ``syn/hrs_unit.sdc``
=====================  ======================================================

Only regular-Vt cells are allowed. They are the platform's primary Vt, whose
cell LEF the layout reads, and the low-Vt sets would add leakage to a design
that is pipelined to meet the clock without them.

The constraints are listed below. Times are in ps, the unit of the cell
libraries.

=====================  ==============  ==============
item                   top             unit
=====================  ==============  ==============
period                 3125            3125
setup uncertainty      150             150
hold uncertainty       30              30
input delay, max       1250 (40%)      781 (25%)
input delay, min       40              40
output delay, max      1250 (40%)      781 (25%)
output delay, min      40              40
=====================  ==============  ==============

The setup uncertainty holds room for jitter and for the skew of the clock
tree, which synthesis does not build. At the top every port is taken to meet
a register of the neighbouring block, whose logic takes up to 40% of the
period. Inside the top a unit port meets another unit, so each side of a
unit gets a quarter of the period. ``rst_n`` is not timed from its port. At
the top it only clears the reset synchronizer, and inside the top it reaches
asynchronous clear pins only, whose recovery is timed after layout builds
the reset tree. The APB inputs that the protocol holds from the setup phase
(``apb_psel``, ``apb_pwrite``, ``apb_paddr``, ``apb_pwdata``, ``apb_pstrb``,
``apb_pprot``) have two clocks to ``apb_prdata``, ``apb_pready`` and
``apb_pslverr``, because the read data is sampled at the end of the access
phase. This is the only multicycle path.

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
of high fan-out, which layout buffers. A unit is taken to meet the clock
when its estimate slack is zero or more. ``make synth`` and
``make synth-unit`` fail otherwise.

3 Units
=======

Every unit was synthesized on its own with ``make synth-unit UNIT=<unit>``,
with ``PARAMS`` where the table names parameters, after the changes of
section 5. The figures are listed below.

=============================================  ========  ===========  ======  =========
unit (parameters)                              estimate  ideal        cells   area
                                               (ps)      clock (ps)           (um2)
=============================================  ========  ===========  ======  =========
hrs_ingest                                     1083      1035         869     115
hrs_condition                                  12        -269         28570   3969
hrs_chirp_timing                               2         59           8394    1213
hrs_chirp_buffer                               4         -444         22913   110498
hrs_mitigate                                   8         -131         35213   5664
hrs_compensate (W_IN=18 NORMALIZE=1)           30        -161         24189   3516
hrs_compensate (W_IN=22 STEP3=1)               7         -165         24022   3520
hrs_fft, engine A (W_IN=22 W_OUT=22)           421       87           126998  49742
hrs_fft, engine C (W_IN=29 W_OUT=32 FIXED=1)   84        74           138174  53077
hrs_deskew                                     16        -260         21714   3182
hrs_window                                     16        49           8074    5254
hrs_bin_select                                 884       755          1285    186
hrs_dma                                        84        175          29393   6328
hrs_regs                                       18        -82          48307   8154
hrs_ref_extract                                3         -67          9266    1552
=============================================  ========  ===========  ======  =========

Every unit meets the clock by the estimate, and both FFT engines also meet
it by the ideal clock. The latest path of each unit by
the estimate and its worst path by the ideal clock are listed below, with
the register tags of the netlist left out.

==================  ==========================================  ==========================================
unit                latest path, estimate                       worst path, ideal clock
==================  ==========================================  ==========================================
hrs_ingest          cfg_clip_level to ingest_cond_clip          the same
hrs_condition       regs_cond_cfg to dc_q_q (DC loop)           regs_cond_cfg to dc_i_q (DC loop)
hrs_chirp_timing    regs_timing_enable to timing_cond_tag       regs_timing_enable to frame_active_q
hrs_chirp_buffer    cond_cbuf_clip to peak_s1                   c  ond_cbuf_clip to peak_s1
hrs_mitigate        read_ptr to acc_i (repair)                  ctrl_s to product_high (detect)
hrs_compensate      be_en to diff_s1                            b  e_en to diff_s1
hrs_fft, A          be_en to a twiddle table copy               write bank to a reorder RAM address
hrs_fft, C          span-8 output to the span-4 delay           write_valid_w1 to a reorder RAM address
hrs_deskew          be_en to bin_step                           b  e_en to bin_phase_s1
hrs_window          table read_q to product_hi_s2               table read_q to product_hi_s2
hrs_bin_select      bs_in_sb to span_stop_s1                    b  s_in_sb to span_stop_s1
hrs_dma             cbuf_be_slots to m_axi_wdata                frame_index_s2 to chirp_low_s3
hrs_regs            apb_paddr to apb_prdata                     a  pb_paddr to counter_q
hrs_ref_extract     sample_s4 to residual                       s  ample_s4 to residual
==================  ==========================================  ==========================================

Most of the worst paths by the ideal clock start at a port that is a
register in the top (``regs_cond_cfg``, ``be_en``, ``cond_cbuf_clip``) and
carry the unit's input budget of 781 ps, or start at a register of high
fan-out (the sine and cosine register of ``hrs_sincos``).

4 Top
=====

The whole top was synthesized with ``make synth`` in the large build. It
took 80 s on the machine's threads. Its figures are listed below.

=====================  ============
item                   value
=====================  ============
estimate slack         +64 ps
ideal-clock slack      -499 ps
cells                  635,018
registers              118,399
area                   305,598 um2
=====================  ============

The top meets the clock by the estimate. The latest path by the estimate
runs from the sine table of engine C's last twiddle stage to its product
registers. The worst path by the ideal clock is the same product
(``rom_cos`` to ``i_cos_hi_s4``, -499 ps), a table output of high fan-out
that layout is expected to buffer. A first run of the top missed by 27 ps
by the estimate, from ``apb_penable`` through the register read path to
``apb_prdata``. The read data now follows ``apb_psel``, which is held from
the setup phase, so the enable left that path. A run before the APB
multicycle path was added missed by 449 ps, on ``apb_paddr`` to
``apb_prdata``.

5 Changes for timing
====================

The changes of the first table below were made to shorten the paths named.
They keep the behaviour at the unit's ports and its latency. The slacks are
those of ``make synth-unit`` before and after the change.

=========================  ==================================  ==============  ==============
file                       path                                estimate (ps)   ideal (ps)
=========================  ==================================  ==============  ==============
hrs_fft_twiddle_mult.sv    table value to product, engine C    8 to 1          -477 to -334
hrs_fft_twiddle_mult.sv    table value to product, engine A    16 to 9         -288 to -239
hrs_chirp_buffer.sv        stream peak, stage p1               1 to 4          -433 to -444
hrs_chirp_buffer.sv        bank peak, stage p2                 met             -202 to -42
=========================  ==================================  ==============  ==============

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

The FFT engines were changed again to meet the clock by the ideal-clock
report as well. The changes are listed below. They were measured together,
because synthesis sizes every path anew on each run.

==========================  ======================================================
file                        change
==========================  ======================================================
hrs_fft_twiddle_mult.sv     sample and table value split into halves, the
                            partial products of one weight summed over the two
                            terms first and the weights joined over two more
                            advances (seven advances instead of six), one kept
                            sample copy for each table
hrs_fft_twiddle_rom.sv      one kept output register for each half of every
                            sample component
hrs_fft_delay.sv            separate kept phase flops for the RAM pointer and
                            the output select
hrs_fft_bf_stage.sv         plain and turned sums and differences formed as
                            eight kept nets, the span-1 delay input kept as a
                            net
hrs_fft_reorder.sv          write address registered ahead of the RAMs
==========================  ======================================================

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

=========================  ==============  ==============  =============
engine                     estimate (ps)   ideal (ps)      area (um2)
=========================  ==============  ==============  =============
A, before                  6               -321            46260
A, after                   421             87              49742
C, before                  1               -1451           49676
C, after                   84              74              53077
=========================  ==============  ==============  =============

The before figures are a new run of the unchanged engines. For engine C it
gave -1,451 ps on the reorder buffer's write address, not the -334 ps on
the twiddle product that the first table of this section was measured
with. The engines grew by 8% (A) and 7% (C) in area, mostly for the
registers of the split product and the copies. The other parameter sets
gave the slacks below after the change, from the same target. Engine B adds
``INVERSE=1`` to engine A's parameters, and the small build adds
``N_LANES=1 LOG2_NMAX=10``.

==============================  ==============  ==============
engine                          estimate (ps)   ideal (ps)
==============================  ==============  ==============
B                               405             516
A and B, small build            743             550
C, small build                  256             283
==============================  ==============  ==============

Each engine's latency grew by one advance for each twiddle multiplier and
one for the reorder write register, and the result is the same bit for
bit. The FFT unit tests passed on both simulators after the change.

6 Not run and open items
========================

The items below were not run or are not closed.

- Layout was not run, so no figure here includes a real clock tree, routed
  wires or repair. The two slacks of section 2 bracket what layout may show.
- Hold, the fast corner and the recovery of the asynchronous resets are not
  timed by synthesis.
- The ideal-clock misses of section 3 were not chased further. Those on
  nets of high fan-out (``be_en``, the sine and cosine registers) are left
  to the buffering of layout.
- The top meets the clock by the estimate only (section 4). The
  ideal-clock report of the same netlist misses by up to 499 ps, and only
  layout can settle which figure holds.
- The per-unit figures of ``hrs_chirp_timing`` and ``hrs_regs`` were taken
  while those units were still changing and were not run again.
