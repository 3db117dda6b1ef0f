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
hrs_fft, engine A (W_IN=22 W_OUT=22)           9         -351         102629  46180
hrs_fft, engine C (W_IN=29 W_OUT=32 FIXED=1)   1         -334         114059  49605
hrs_deskew                                     16        -260         21714   3182
hrs_window                                     16        49           8074    5254
hrs_bin_select                                 884       755          1285    186
hrs_dma                                        84        175          29393   6328
hrs_regs                                       18        -82          48307   8154
hrs_ref_extract                                3         -67          9266    1552
hrs_estimator                                  54        -141         61994   34758
=============================================  ========  ===========  ======  =========

Every unit meets the clock by the estimate. The latest path of each unit by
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
hrs_fft, A          be_en to a delay-line register              phase_q to addr_q (RAM delay line)
hrs_fft, C          rom_cos to q_cos_lo_s4 (twiddle)            rom_cos to i_cos_lo_s4 (twiddle)
hrs_deskew          be_en to bin_step                           b  e_en to bin_phase_s1
hrs_window          table read_q to product_hi_s2               table read_q to product_hi_s2
hrs_bin_select      bs_in_sb to span_stop_s1                    b  s_in_sb to span_stop_s1
hrs_dma             cbuf_be_slots to m_axi_wdata                frame_index_s2 to chirp_low_s3
hrs_regs            apb_paddr to apb_prdata                     a  pb_paddr to counter_q
hrs_ref_extract     sample_s4 to residual                       s  ample_s4 to residual
hrs_estimator       squarer partial product to product          the same (decision squarer)
==================  ==========================================  ==========================================

Most of the worst paths by the ideal clock start at a port that is a
register in the top (``regs_cond_cfg``, ``be_en``, ``cond_cbuf_clip``) and
carry the unit's input budget of 781 ps, or start at a register of high
fan-out (the delay-line ``phase_q``, the table outputs ``rom_cos`` and
``rom_sin``, the sine and cosine register of ``hrs_sincos``).

4 Top
=====

The whole top was synthesized with ``make synth`` in the large build, with
the reference extractor and the estimator in it. It took 349 s on two
threads. Its figures are listed below.

=====================  ============
item                   value
=====================  ============
estimate slack         +58 ps
ideal-clock slack      -502 ps
cells                  702,380
registers              135,190
area                   342,049 um2
=====================  ============

The top meets the clock by the estimate. The latest path by the estimate
runs from a product register of engine C's last twiddle stage to the next
(``data_s3`` to ``i_sin_lo_s4``). The worst path by the ideal clock ends at
the same register (``rom_sin`` to ``i_sin_lo_s4``, -502 ps), from a table
output of high fan-out that layout is expected to buffer. The worst
ideal-clock slacks of the other units among the 200 worst ends are those of
the conditioner (``tag_s`` to ``dc_i_q``, -359 ps) and of the estimator's
decision squarer (``coef_s2`` to ``high_part_s1``, -215 ps). The extractor
has no end among them. The top grew by 16,791 registers and 36,451 um2
against the previous run. The estimator alone has 14,003 registers and
34,758 um2 in its own run, and the extractor 3,223 registers. A first run of the top missed by 27 ps
by the estimate, from ``apb_penable`` through the register read path to
``apb_prdata``. The read data now follows ``apb_psel``, which is held from
the setup phase, so the enable left that path. A run before the APB
multicycle path was added missed by 449 ps, on ``apb_paddr`` to
``apb_prdata``.

5 Changes for timing
====================

The changes below were made to shorten the paths named. Both keep the
behaviour at the unit's ports and its latency. The slacks are those of
``make synth-unit`` before and after the change.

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

6 Not run and open items
========================

The items below were not run or are not closed.

- Layout was not run, so no figure here includes a real clock tree, routed
  wires or repair. The two slacks of section 2 bracket what layout may show.
- Hold, the fast corner and the recovery of the asynchronous resets are not
  timed by synthesis.
- The ideal-clock misses of section 3 were not chased further. Those on
  nets of high fan-out (``be_en``, the delay-line ``phase_q``, the sine and
  cosine registers) are left to the buffering of layout.
- The top meets the clock by the estimate only (section 4). The
  ideal-clock report of the same netlist misses by up to 499 ps, and only
  layout can settle which figure holds.
- The per-unit figures of ``hrs_chirp_timing`` and ``hrs_regs`` were taken
  while those units were still changing and were not run again.
- The estimator's squarer misses the ideal clock in the top by 215 ps. On a
  copy of the tree, its first stage was split into 9-bit partial products
  with one more register stage. ``make synth-unit UNIT=hrs_estimator`` then
  still gave -82 ps on that stage and -149 ps for the unit, because
  synthesis sizes the shorter path down as well, so the change was not
  kept. The estimator meets the clock by the estimate.
