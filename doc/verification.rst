.. ----------------------------------------------------------------------------
.. verification.rst : verification method, tests, mutants, coverage, proofs
.. ----------------------------------------------------------------------------

=================================
Harar-RSP Verification Sheet
=================================

:Release: 1.2

1 Method
========

Harar-RSP is verified against its specification, the interface datasheet
and the numeric format, with one transaction-level reference model. The
model (``dv/model``) is written in Python with NumPy from the specification
alone, without the RTL. It writes each top-level case (stimulus, register
program, memory behaviour) and checks the run bit for bit: the header and
bins of every chirp in memory, the completion records, the error log and the
counters. A float64 model of the same correction measures SQNR, and SciPy's
FFT is the independent check of the FFT engine.

The top-level testbench (``dv/tb``) is module-based SystemVerilog with
bus-functional models for the four streams and the sequencer, an APB4 host
and an AXI4 memory with random and windowed stalls, error responses by
address and reset. It checks the port protocols and the reset rules with
concurrent assertions and ends a hung run on a cycle watchdog. Every test
runs on the team simulator and on Verilator, from random initial state, with
the bound checkers of every unit on. The checker bound to ``hrs_top`` holds
the fit identity of each chirp's header to that of its blocks, and the
reference samples at the extractor to the order of their own chirp. It also
requires that every beat on which a unit reads the slot table (a block's
first beat at bin selection) names a slot that is held and holds the beat's
fit identity.

The hardest units also have testbenches of their own, in ``dv/unit``, whose
expected values come from Python implementations of the specification or
from SciPy, never from the design.

2 Tests
=======

The tests declared for ``make test`` are summarized below. Each runs on
both simulators with the fixed seed of its declaration, unless its
declaration names one simulator. The test plan (Harar-RSP Test Plan) maps
every feature and corner case to its test.

==================  =====  ====================================================
group               tests  scope
==================  =====  ====================================================
top-level cases     53     both builds, end to end against the model, with the
                           measured figures of the README
top-level, further  55     the same cases on seed 2 (``<case>_seed2``), and
seeds                      the cases that failed on seeds 3 and 5
front end           8      conditioner bit-exact, every chirp flag case, the
                           chirp-buffer pool and its overrun, chirps after an
                           ENABLE end, stray records before an open, table
                           banks around a chirp pulse
FFT engine          24     every size, both directions, both modes, blocks of
                           mixed sizes back to back at the minimal gap, and
                           the Doppler sizes 16 to 512 against NumPy
rotation units      12     sine and cosine, compensator, deskew, window, bins,
                           bins with the slot entry rewritten inside a block
control             4      registers, queues, output DMA with memory stalls
mitigation and      15     review cases, wrap with a burst, saturation, SNR,
reference                  weak bursts, anchor means, the extractor cases
                           again on seed 2
estimator           15     fits, host table reads, every rejection cause,
                           stale, tags, fit identity across its wrap, banks
                           without a basis,
                           unfitted chirps at the highest rate
primitives          3      FIFO, skid, every RAM tiling
frame top-level     97     48 cases of the frame processor, both builds unless
                           named large, random jobs on three seeds, against
                           the frame model (Harar-RSP Frame Processor Test
                           Plan)
system              4      ``hrs_top`` and ``hrs_frame_top`` on one memory,
                           plain and TDM frames, small and large, against
                           both models
frame units         39     registers, job sequencer, both together, cube
                           fetch and writer, corner turn, TDM rotation, cell
                           buffer
frame memory model  1      the frame testbench's AXI4 memory against a byte
                           reference
==================  =====  ====================================================

Six tests are listed as known failing in ``dv/known_failing.txt``,
each with its reason. They run, and their failure does not fail
``make test``. top_linearization_wide and top_interference miss a figure of
merit on seed 1. The other four are their runs on seeds 2 and 3
(section 2.2). Every other run, 670 on the two simulators, passed in the
clean-clone ``.ci/run`` of this tree.

2.1 Seeds
---------

Every test has one seed, the ``+seed=N`` of its arguments. A test with a
pre-step passes the same number to its generator as ``--seed N``. The
top-level cases take theirs from ``TOP_SEED`` (1), and ``<case>_seedN``
declares a case on seed N. ``make test SEED=N`` replaces the seed of every
test, so the whole set can be run on another seed with one command, and the
declarations stay as they are. ``DEFAULT_SEED`` applies only to a test
without ``+seed=N``, and no test is declared that way.

The seed reaches the parts listed in the table below. The simulator start
state is every variable of the Verilator model (``+verilator+rand+reset+2``
and ``+verilator+seed+N``), and the random two-state values of the modules
in ``name_DUT`` on the simulator named sim. In a top-level case the
testbench does not read ``+seed=N``: its memory model and sequencer draw
from the ``seed`` line of ``params.txt``, which the generator writes from its
own seed.

.. table:: What a seed changes

   ==================  =========================  ==================================  ==================================
   Tests               Start state                Testbench draws                     Generated case
   ==================  =========================  ==================================  ==================================
   top_*               yes                        AW, W and B stalls at the case's    every random draw of
                                                  rates, sequencer profile value      ``gen_case.py``: data, noise,
                                                  outside pulses                      targets, phase errors,
                                                                                      conditioner settings, bursts,
                                                                                      chirp timing
   ctrl_regs,          yes                        register values, addresses, byte    no pre-step
   ctrl_regs_small                                strobes, counter increments
   ctrl_dma_*          yes                        block sizes and positions, slot     no pre-step
                                                  contents, AW, W and B stalls,
                                                  response delays
   dsp_*               yes                        back-end stalls, gaps between       vectors of ``gen_dsp.py``
                                                  blocks
   fe_condition        yes                        none                                vectors of ``cond_ref.py``
   fe_frontend,        yes                        chirp lengths, periods and skew,    no pre-step
   fe_overrun,                                    back-end stalls, coefficients
   fe_control_points
   fft_*               yes                        back-end stalls, filler in unused   data and random gaps of
                                                  input bits                          ``gen_vectors.py``
   est_*               yes                        error-port stalls, flags of other   seed coefficients and stimulus
                                                  streams, unused record fields       of ``est_cases.py``
   refmit_ref_*        yes                        none                                chirps and bursts of
                                                                                      ``refmit_cases.py``
   refmit_mit_*        yes                        back-end stalls                     chirps and bursts of
                                                                                      ``refmit_cases.py``
   prim_*              yes                        push, pop, valid and ready rates,   no pre-step
                                                  data, addresses
   ==================  =========================  ==================================  ==================================

2.2 Runs on other seeds
-----------------------

Every test declared before the further seeds was run on seeds 2 and 3 on
Verilator only, with ``make test ONLY_SIMS=verilator SEED=2`` and the same
with ``SEED=3``. The results are given in the table below.

.. table:: Runs on seeds 2 and 3

   ======  ======  ======  =============  ======
   Seed    Runs    Passed  Known failing  Failed
   ======  ======  ======  =============  ======
   2       94      87      2              5
   3       94      91      2              1
   ======  ======  ======  =============  ======

The failures found on these seeds, and on the robustness seeds 4 and 5, are
listed below. Each is kept as a test named after its seed. The start seed is
the one that Verilator takes from ``+verilator+seed+N``. The last two rows
were faults of the checks, not of the design, and the top_est_wrap_burst row
was a fault of the extractor. All three were mended (see below), so those
tests pass and are no longer listed in ``dv/known_failing.txt``.

.. table:: Failures on other seeds

   ============================  =======  ==========================================
   Test                          Seeds    Observed
   ============================  =======  ==========================================
   top_linearization_wide        2, 3     peak sidelobe change 1.926 dB (seed 2)
                                          and 1.801 dB (seed 3), integrated
                                          sidelobe change 3.040 dB and 2.829 dB,
                                          against 1 dB, the float64 model giving
                                          the same. The uncorrected chirp of seed
                                          2 changes by 0.540 dB only.
   top_interference              2, 3     target SNR loss 15.37 and 14.98 dB
                                          (seed 2), 14.80 and 15.27 dB (seed 3),
                                          against 1 dB, as on seed 1
   top_est_wrap_burst            2, 3     the case check of the pre-step failed:
                                          only 8 to 10 of the 12 strong burst
                                          samples of chirp 1 were implausible,
                                          and its fit was held for RESIDUAL where
                                          the case expected it accepted. The
                                          model did the same on seed 4 and met
                                          the case on seed 5. With the check
                                          skipped, the RTL matched the model on
                                          seeds 2 and 3.
   top_robustness                5        on Verilator the run stops in the
                                          initial reset, 20 ns after start, on
                                          ``rd_addr_range_a`` of the estimator's
                                          matrix RAM (read address 96, depth 72).
                                          Start seeds 5, 7, 11 and 30 of 1 to 60
                                          stop every top-level case of either
                                          build this way. The simulator named sim
                                          passes.
   refmit_ref_review,            2        on Verilator the first check after
   refmit_ref_wrap_burst,                 reset fails (residual -913,164,373 and
   refmit_ref_saturation,                 implausible 1, expected 0 and 0). Start
   refmit_ref_random                      seeds 4 to 6, 8, 13, 14, 16 and 17 of 1
                                          to 21 fail refmit_ref_review the same
                                          way or with a chirp end while no chirp
                                          is open. The simulator named sim passes.
   ============================  =======  ==========================================

The top_robustness failure came from the reset synchronizer. On some start
states its output starts low, so the flops behind it see no falling reset
edge and keep their start values until the first clock edge clears them,
which silicon does at once through the asynchronous clear. The estimator's
coefficient sequencer and table write stage then address the matrix RAMs
outside their depth at that first edge only. The RAM checker's range
assertions now skip the first simulated edge, as the DMA, register and skid
checkers already did. The extractor failures came from the testbench, whose
clock could start high, so that its output check ran at time 0 before the
reset had asserted. The check now waits for the end of the first reset. On
Verilator, start seeds 1 to 60 of the small build's case and 1 to 21 of
refmit_ref_review passed after the change.

The top_est_wrap_burst failure came from the extractor. Burst samples whose
phase happened to lie within the plausibility limit of the prediction were
taken as measured, entered the fit, and moved the coasted prediction of the
rest of the burst. A plausible sample must now also lie within a quarter of
the average magnitude of the good samples before it (Harar-RSP Reference
Extractor, section on the unwrapper), which flags every sample of the case's
bursts. The case now adds a burst longer than the jump limit, expects that
chirp held and the chirps with short bursts accepted, and checks that no
chirp applies the fit of a corrupted reference. It runs on seeds 1 to 5 as
top_est_wrap_burst and top_est_wrap_burst_seed2 to _seed5, and all five
passed on both simulators after the change. The new unit test
refmit_ref_slip drives added tones that slipped the unwrap by one turn
without a single implausible sample before the change.

The robustness figures of top_robustness on seeds 1 to 5 are given below,
as worst SNR loss of a scene-A target against the 1 dB target. On every
seed the run matched the model bit for bit, and ``rob_study.py`` gives the
same figures.

.. table:: Robustness on seeds 1 to 5

   ====  ==============  =======  =============  ==========  ==================================================
   Seed  Clean SNR (dB)  Taper    Interpolation  Simulator   Make command
   ====  ==============  =======  =============  ==========  ==================================================
   1     11.89 to 27.40  0.83 dB  0.74 dB        both        ``make test TESTS=top_robustness``
   2     11.62 to 27.09  0.60 dB  0.69 dB        Verilator   ``make test TESTS=top_robustness SEED=2``
   3     11.14 to 27.16  0.63 dB  0.60 dB        Verilator   ``make test TESTS=top_robustness SEED=3``
   4     11.77 to 27.23  0.87 dB  0.73 dB        Verilator   ``make test TESTS=top_robustness SEED=4``
   5     12.28 to 27.44  0.67 dB  0.79 dB        sim         ``make test TESTS=top_robustness_seed5``
   ====  ==============  =======  =============  ==========  ==================================================

Seeds 2 to 4 ran with ``ONLY_SIMS=verilator``. The figures of seed 5 come
from the simulator named sim, taken before the Verilator run stopped at
reset was mended.

2.3 Second seeds in the suite
-----------------------------

Each top-level case runs on seed 2 as well, as ``<case>_seed2``, where its
pre-step and runs took under a minute together. top_throughput,
top_size_alternate and top_size_mix took 75 s to 101 s on both simulators
and 35 s to 49 s on the simulator named sim alone, so their second seed runs
there only. top_size_mix512 took 86 s on both and 46 s on sim alone (three
jobs at a time), and is run the same way. top_robustness took 129 s on both
and 64 s on sim alone, and its second seed is ``top_robustness_seed5``. Every
seed-2 case passed on both of its simulators, apart from the two known
failing ones above (top_linearization_wide_seed2 and top_interference_seed2).

The times were measured from the run folders of
``make test ONLY_SIMS=verilator SEED=2`` and of
``make test ONLY_SIMS=sim TESTS="<the seed-2 cases>"`` with one job, on a
machine shared with other work (load about 25 on 8 cores). Together the 34
seed-2 cases take about 720 s of pre-steps and runs, one after the other. The
42 tests of sections 2.2 and 2.3, with the two shared Verilator builds and
the four unit builds, took 14 min 9 s of wall time with
``make test TESTS="<every test ending in _seedN>" JOBS=2``.

The memory checker fails a run in which the output DMA offers a W beat
before the address of its burst has been offered (Harar-RSP Interface
Datasheet, section 5.2). W data never waits for AWREADY, as AXI4 requires,
and top_data_first runs the block against a memory that takes each address
only after W data of its burst has been offered. On the RTL they were first
run against, every read of a bank never written since reset returned the RAM
contents instead of zero, which fails top_basis_unwritten and the BASIS_DATA
reads of top_regs and top_est_reset.

2.4 Chirps at any spacing and basis loading
-------------------------------------------

Eight top-level cases drive the estimator's decision order and the LOADED
bits of the basis banks. The model decides every chirp at the cycles of the
estimator's timing table, so a BUSY decision, a record and a counter read
are judged against one cycle each, and a run that takes another buffer or
another order fails. The cases are listed below.

.. table:: Fast-chirp and basis-loading cases

   =======================  =====  ==================================================
   Case                     Build  Rule driven
   =======================  =====  ==================================================
   top_seq_glitch           large  a chirp pulse every cycle for 200 cycles on a
                                   LOADED bank: four chirps stored, two of them
                                   BUSY, 196 dropped at open and not decided, then
                                   chirps closing 10, 100 and 171 cycles apart and
                                   fitted chirps after them
   top_seq_glitch_small     small  the same
   top_seq_short_chirps     large  S = 8 at one beat a cycle and K = 7 in bursts 13,
                                   40, 100 and 180 cycles apart, BUSY in the first
                                   two bursts only
   top_seq_short_small      small  the same
   top_basis_partial        small  a partly written bank never fitted, LOADED set,
                                   cleared by a table write and by a reset, and
                                   LOADED writes refused only where they would
                                   change a bank in use
   top_basis_partial_large  large  the same
   top_basis_switch         large  bank 1 loaded while chirps use bank 0, the
                                   profile moved to bank 1 and back at frame
                                   pulses, refusals on the bank in use
   top_basis_switch_small   small  the same
   =======================  =====  ==================================================

The records of the 200-cycle storm overflow the log, and the order in which
chirp timing's and the estimator's records reach it is not specified under
such a load. The case pops them without reading their contents and then
checks ERR_STATUS, the counters and every later record.

The cases and the estimator cases were run on the integrated design, with
the register file's LOADED bits and the estimator's queueing change, on both
simulators. Every run listed below passed.

.. table:: Runs of the estimator cases on the integrated design

   ============================================  ====  =======
   Tests                                         Runs  Passed
   ============================================  ====  =======
   the eight cases above and their seed-2 runs   32    32
   top_est_basic_large, top_est_basic_small,     40    40
   top_lin_fitted, top_est_robust,
   top_est_wrap_burst, top_est_review,
   top_est_reset, top_est_no_basis,
   top_basis_unwritten, top_regs and their
   seed-2 runs
   top_flag_storm, top_irq_clear, top_overrun,   10    10
   top_long_stall, top_single_sample
   ============================================  ====  =======

The runs were started with ``make test TESTS="<tests>"`` in three groups.
top_est_robust, top_est_robust_seed2 and top_est_review pass and have left
``dv/known_failing.txt``.

Before the integration, the earlier estimator stopped the four fast-chirp
cases on its spacing assertion or a fit queue overflow and then ran into the
cycle limit, and gave top_est_robust and top_est_review residuals for
chirps that the changed estimator rejects without a fit. With the queueing
change alone, and a bank taken as LOADED from its first written word for
that run only, the fast-chirp cases and the estimator cases already matched
the model. The glitch cases run about 250,000 cycles (large) and 160,000
cycles (small) in under 20 s a simulator, and every pre-step of the eight
takes under 10 s. Each of them also runs on seed 2 (``<case>_seed2``).

3 Mutants
=========

Mutants measure whether the tests notice a fault in the RTL. Each mutant is a
deliberate test bug of one line, and it is applied only to a copy of the tree.
The design itself never carries a switch for it.

Lines are drawn by ``scripts/draw_mutants.py`` from the RTL files of the named
units (``rtl/hrs_<unit>.sv`` and ``rtl/hrs_<unit>_*.sv``). The script sorts the
lines that an operator can change into control logic (state machines, enables,
handshakes, counters and pointers) and datapath, and draws half of the faults
from each class with ``shuf``. The random source of ``shuf`` is the fixed file
``scripts/mutant_random_source.txt``, so a draw can be repeated. A line is drawn
once, and lines already in the table are left out of later draws. Elaboration
checks are never drawn: a generate ``if`` whose named block holds only an
``$error`` or ``$fatal`` carries no logic, however many lines its condition
takes. With ``--since REVISION`` only lines whose text is new since that
revision are drawn.

Each drawn line gets one fault from the operators of the table below, taken in
turn among those that change the line.

.. table:: Fault operators

   ===========================  =============================================
   Operator                     Example
   ===========================  =============================================
   invert a condition           ``if (x)`` becomes ``if (!(x))``
   swap ``==`` and ``!=``       ``a == b`` becomes ``a != b``
   off-by-one on a constant     ``2'd1`` becomes ``2'd2``
   replace ``&`` with ``|``     ``a && b`` becomes ``a || b``
   drop a term of an add        ``a + b`` becomes ``a``, and only a term whose
                                brackets balance is dropped
   swap ``+`` and ``-``         ``a + b`` becomes ``a - b``
   stuck at 0 or 1              the right-hand side becomes ``'0`` or ``'1``
   swap two mux inputs          ``s ? a : b`` becomes ``s ? b : a``
   ===========================  =============================================

The script appends rows to ``dv/mutants.tsv`` and never rewrites them. The
table holds the columns id, unit, file, line, old text, new text and the test
that should catch the fault.

``make mutants UNITS="fft deskew"`` runs the rows of the named units through
``scripts/run_mutants.py``. Every row is applied to its own copy of the tree in
``build/mutants/<id>/``, and its test is run there on the team simulator. The
verdicts are listed in the table below.

.. table:: Mutant verdicts

   ==================  =========================================================
   Verdict             Condition
   ==================  =========================================================
   killed              a run fails, the testbench's cycle watchdog included
   survived            every run passes
   does not build      the copy does not compile, which is not a kill
   timed out           a run passes its wall-clock limit, which is not a kill
   stale               the line no longer holds the old text
   ==================  =========================================================

A mutant that survives because it does not change the behaviour (an equivalent
mutant) stays in the table with its verdict.

The rows of the units named in ``MUTANT_UNITS`` of the Makefile run in CI
(``make mutants``), ``top`` and the frame processor's units included. The
table holds 137 rows, 68 over the range processor and 69 over the frame
processor. The first draw gave 30 rows across eleven units. Five of them left
the table because their lines are gone (M0001 with the FFT tag delay, M0009 to
M0012 with the two-bank chirp buffer, M0026 with the old DC offset of the
conditioner), and rows M0033 to M0038 were drawn in their place. Rows M0039
to M0046 are a later draw over the estimator, the reference extractor and
its CORDIC. M0043 survived the test it was drawn with (est_fast_unfitted,
which never writes a table after unfitted chirps) and names
top_est_no_basis, which kills it. M0039 and M0043 later left the table when
the estimator's triage at the reference end replaced their lines, and
M0040 to M0042 were re-pointed at their moved statements. Two rows, M0017
and M0019, left the table earlier when their lines moved into
``hrs_phase_rotate``, and M0031 and M0032 were drawn in their place. Rows
M0062 to M0066 were drawn with ``--since`` from the lines new in the
estimator's record queue, the output DMA's peak bits and the outputs of
``hrs_top``. Rows M0150 and M0151 were drawn with ``--since`` from the lines
of bin selection that are new with its per-block span (the load condition of
the stage-1 bounds and their register enable, the only new lines), and they
name dsp_bin_select_rewrite_large, which kills both (``make mutants
UNITS=bin_select``). They and the rows of the completion crossing below are
numbered after M0149, the highest id the table has held, so no id of a row
that left the table is given again.

Rows M0067 to M0096 were drawn over the frame processor as the table below
gives, each half from control lines, and each row names a unit test of its
own unit. The FFT rows come from the lines of the engine that are new with
its smallest size and sideband type, drawn with ``--since`` on the revision
before that change, and their test runs the Doppler instance.

.. table:: Frame processor mutant rows

   ===============  ================================================  ====  =======================
   Unit             Files                                             Rows  Test
   ===============  ================================================  ====  =======================
   ``frame_regs``   ``hrs_frame_regs.sv``, ``hrs_frame_regs_log.sv``  4     frame_regs
   ``frame_job``    ``hrs_frame_job.sv``                              4     frame_job
   ``cube_fetch``   ``hrs_cube_fetch.sv``                             4     axi_fetch_large
   ``cube_write``   ``hrs_cube_write.sv``                             4     axi_write_large
   ``corner_turn``  ``hrs_corner_turn.sv``                            4     turn_large
   ``cell_buffer``  ``hrs_cell_buffer.sv``                            6     cell_large
   ``fft``          ``hrs_fft.sv``, ``hrs_fft_reorder.sv``            4     fft_doppler_mixed_large
   ===============  ================================================  ====  =======================

Every frame row is killed, seven of them by the testbench's cycle watchdog.
M0095 survived its first run. It sets the input sideband bits that only the
FFT's bound checker reads, so no port of ``hrs_fft`` changes, and the
checker's rule that a block's sideband holds went silent. The FFT testbench
now compares those bits, and their output twins, with the sideband ports at
every clock, and it kills M0095 with that check.

Rows M0097 and M0098 were drawn with ``--since`` from the lines new in the
register file and the reference delay line.

The cell buffer was later split into its power path, band choice and read
side (``hrs_cell_power``, ``hrs_cell_band`` and ``hrs_cell_read``, with their
functions in ``hrs_cell_pkg``), and the TDM rotation was added before it.
Every row was then checked against the tree again. Rows whose text moved
within their file took the new line. M0085 and M0088 keep their fault on the
current text of their statement, and M0087 and M0091 moved with their
statements to ``hrs_cell_read.sv`` and to the unit ``cell_read``. M0090 and
M0092 left the table, because the power path now carries its stage fields as
one record and neither line exists, and M0099 and M0100 were drawn from
``hrs_cell_power.sv`` in their place. Rows M0101 to M0149 were drawn with
``--since`` on the last revision before these changes, over the units whose
RTL changed, as the table below gives. M0147 and M0149 then left the table because they do not build: each
moves a reject cause of the frame package onto the number of the next one.
The frame top was not drawn, since its new lines are port connections and a
constant that no operator takes.

.. table:: Rows drawn on the TDM and DDMA changes

   ===============  =============  =======================================================
   Unit             Rows           Test
   ===============  =============  =======================================================
   ``tdm_rotate``   M0101 - M0106  rotate_large
   ``corner_turn``  M0107 - M0110  turn_large_modes
   ``frame_job``    M0111 - M0114  frame_job
   ``frame_regs``   M0115 - M0118  frame_regs
   ``cell_buffer``  M0119 - M0122  cell_modes_large
   ``cell_power``   M0123 - M0126  cell_modes_large
   ``cell_band``    M0127 - M0130  cell_modes_large
   ``cell_read``    M0131 - M0134  cell_modes_large
   ``cell_pkg``     M0135 - M0138  cell_modes_large, one control line and three datapath
   ``est``          M0139, M0140   est_orders, est_no_basis
   ``estimator``    M0141, M0142   est_no_basis, est_orders
   ``ref_extract``  M0143, M0144   refmit_ref_random
   ``regs``         M0145, M0146   ctrl_regs
   ``frame_pkg``    M0148          frame_job
   ===============  =============  =======================================================

Six rows survived their first run and are now killed. M0086 (window bank
stuck at 0) passed turn_large, whose one job on bank 1 now reads only the
three entries that both banks share, and it names turn_large_modes instead.
M0140 and M0141 fault the flag and bank that the estimator prepares a cycle
ahead for the next chirp's first sample. est_orders sends one chirp at a
time, so both name est_no_basis, which sends chirps in groups. M0143 and
M0144 fault the reference extractor's early outputs, which its testbench did
not read. It now checks them against the next cycle's outputs. M0133 faults
the read side's guard against the wrap of its group counter, which no job
reached until the mixed-mode cell tests took a DDMA job of T = 1, B = 2 at
N_D = 512 (256 cells).

Rows M0152 to M0158 were drawn with ``--since`` on the last revision before
the completion crossing of the job sequencer: four over ``frame_job``, the
two datapath lines of the synchronizer wrapper ``hrs_sync`` (unit ``sync``,
which has no control line and names frame_job), and the one new line of
``frame_regs``. In ``make mutants
UNITS="frame_job sync frame_regs" JOBS=2`` six of them were killed, and
M0155, which builds the synchronizer of ``range_active`` two bits wide, is
proved equivalent. The crossing moved the statement of M0071 down 47 lines,
and its text occurs twice in the file, so the row was re-pointed at its
statement.

3.1 Equivalent survivors
------------------------

A survivor can be accepted as an equivalent mutant in two ways. It is listed
in ``dv/mutants_proved.tsv`` when an equivalence proof of its module against a
copy with the row applied passes, or in ``dv/mutants_waived.tsv`` with a
reason alone, which holds two rows at most. ``scripts/run_mutants.py`` runs the
proof of every listed survivor in the same run as the tests. A proof that
fails, passes its 600 s limit or cannot run (no checker installed, a rewrite
that no longer applies) fails the run, and a row in both files stops it.

Each proof is ``dv/formal/mutant_equiv/<row>.eqy``, run by eqy in a folder
that holds two copies of ``rtl/``: the design (gold) and the design with the
row applied (gate). The runner makes both copies and rewrites their file lists
with absolute paths, so no mutated file is committed. Both sides are read with
``read_slang --keep-hierarchy`` on the smallest module that holds the line, at
the parameters that module has in the large build. Submodules are blackboxed
on both sides, which is sound because they are the same unchanged code and
their inputs are among the proved points. Every matched net splits the module
into partitions, and each partition is proved by temporal induction with the
``sat`` strategy, or with sby (smtbmc and yices) if that does not decide it.
The proof passes only when eqy ends with every partition proved. Where the
fault crosses registers, the registers that differ are left unmatched
(``gold-nomatch`` and ``gate-nomatch``), so that their cone and its readers
stay inside one partition.

``hrs_frame_job`` uses ``$onehot``, which the SystemVerilog reader lacks. The
runner replaces ``$onehot(busy_q)`` by ``(busy_q != '0 && (busy_q & (busy_q -
1'b1)) == '0)`` in both copies before those two proofs, as a ``#rewrite``
line in the config states. That proof is therefore of the rewritten text.

The proofs are listed in the table below. The command that runs only the
proofs is ``python3 scripts/run_mutants.py --units estimator ref_extract
frame_job cell_band --proofs-only``.

.. table:: Equivalence proofs

   =====  ===============  ==============  ==============================  ==========  ======
   Row    Module           Parameters      Unmatched signals               Partitions  Time
   =====  ===============  ==============  ==============================  ==========  ======
   M0055  hrs_ref_extract  defaults        none                            143         7 s
   M0113  hrs_frame_job    N_CHANNELS 16   divide pipeline, mode and slot  111         147 s
                                           checks, chirp check, causes,
                                           pass and start
   M0114  hrs_frame_job    N_CHANNELS 16   divide pipeline                 198         45 s
   M0127  hrs_cell_band    none            stage m and valid_m             212         34 s
   M0142  hrs_estimator    LOG2_NMAX 11    none                            46          8 s
   M0155  hrs_frame_job    N_CHANNELS 16   the synchronizer of             214         28 s
                                           ``range_active``
   =====  ===============  ==============  ==============================  ==========  ======

Every proof passed in the run of ``make mutants JOBS=3`` given below, and the
times are from that run, with eqy on three jobs. M0113 takes the longest,
because every partition that reads the start holds the divide pipeline and
its two multipliers. Its run records share one partition (``merge r*_q``), so
that cone is solved once for them. M0113 is above the one minute that a proof
should take in CI. The figures of M0155 come from the later run of ``make
mutants UNITS="frame_job sync frame_regs" JOBS=2``, with eqy on two jobs.

The reasons behind the proofs are these. M0055 widens the first operand of
the upper magnitude bound, but the sum is cut to W_MAG + 1 bits. The earlier
proof of M0055 ran at MAG_WINDOW 2, and this one runs at the present window of
3. M0113 and M0114 raise the reciprocal of T = 9 or T = 6 by one. For T = 6 the
quotient of M x RECIP[T] >> 14 is unchanged for every M below 2,048. For T = 9
it is one higher where M is 8 modulo 9 and above 1,170, where the check of the
quotient fails with either reciprocal, so the job is rejected and the quotient
is never taken. M0127 loads the stage m registers in more cycles, but f1 reads
them only after a valid last bin, when both designs loaded the same values.
M0142 puts a 3-bit slice into a 2-bit signal, which keeps the same bits.
M0155 builds the synchronizer of ``range_active`` two bits wide, with the
input zero-extended and the output cut back to bit 0, so bit 0 is the same
chain. Its proof flattens the synchronizers into the job sequencer instead
of blackboxing them, because the row changes a parameter of one.

Two rows are waived by reason alone. M0034 (chirp buffer) can move a read
start by one cycle at most and cannot change a sample read. M0138 drops bit 71
of one operand in ``sum_less``, and every compared sum covers at most 15 bands
of a bin power below 16 x 2^63, so it stays below 2^71. No proof was run for
either. The bound of M0138 comes from the power path ahead of
``hrs_cell_band``, whose accumulator input is free at the module boundary, so
a proof on that module alone cannot show it.

The proofs ran only at the large build's parameters. ``hrs_ref_extract`` and
``hrs_cell_band`` take the same parameters in both builds, but M0113 and M0114
at the small build's N_CHANNELS 4 and M0142 at its LOG2_NMAX 10 were not
proved. Their equivalence arguments do not depend on those parameters, but no
proof checked that.

The mutant step of the clean-clone ``.ci/run`` of this tree, ``make mutants``
over every unit of ``MUTANT_UNITS`` on eight jobs, passed, with 136 of the 144
rows killed, six survivors proved equivalent (M0055, M0113, M0114, M0127,
M0142 and M0155) and two waived by reason (M0034 and M0138). No row failed to
build, timed out or was stale. The step took 3.2 minutes, proofs included.

4 Coverage
==========

Line and branch coverage of the design is measured with Verilator. The
figure counts the design files ``rtl/*.sv``, without the memory models in
``rtl/macros/`` and the checkers in ``rtl/checkers/``. ``make coverage``
builds the Verilator run of every declared test with ``--coverage-line`` and
``--coverage-user``, runs each test once with the seed of its declaration,
merges the files with ``verilator_coverage`` and writes the report to
``build/coverage/report/report.txt``, next to annotated copies of the sources.
The runs are those of ``make test`` with ``COVERAGE=1``, so a test that fails
there fails here too. CI runs ``make test COVERAGE=1`` once and then
``make coverage-report``, which reads the coverage files of those runs, so no
test is run twice. A run's compiled model is deleted once the run is judged,
because a full set does not fit the disk of a CI machine, and its coverage
file is kept. A passing run also loses every file over a megabyte but its
logs and coverage file (memory images and dumps), a shared build keeps only
its linked model, no file a run writes may pass 256 MB (a fault that prints
every clock then stops the run, which fails), and a judged mutant row keeps
its results and the first megabyte of each log. A clean-clone CI run once
stopped on a full disk before these rules; ``KEEP_OBJ=1`` keeps every file
of a passing run.

The requirement is 90 % of the lines and 90 % of the branch arms, each
counted on its own, with every test plan cover point hit. A branch arm is
every arm of an ``if``, ``case`` or ``?:``, the implied ``else`` included.
Lines left out are listed in ``dv/coverage_exclusions.txt``, each with its
reason, and the report lists every exclusion with the points it removed. The
target fails when a figure is under 90 %, when a cover point is missed, when
a run leaves no coverage file, when a design file has no coverage point, or
when an exclusion matches nothing. A failing run of a test listed in
``dv/known_failing.txt`` that leaves no coverage file, because it stopped
early or its pre-step failed, is listed in the report as not merged and does
not fail the target. Cover points count only hits under the top-level
testbench of their plan, ``hrs_tb_top`` for the range processor's test plan
and ``hrs_frame_tb_top`` for the frame processor's, while lines and
branches count every test.

The figures below were measured by ``make coverage-report`` on the runs of
``make test COVERAGE=1`` in a clean-clone ``.ci/run``, over the 329
declared tests of both processors. Six of the runs are known failing. They
miss a figure of merit, finish their simulation and are merged. The
coverage builds compile at -O1, because the instrumented large testbench
took over 45 minutes at the default level.

.. table:: Coverage of the design

   ======================  ===============  ==========  ========
   Measure                 Hit / total      Measured    Target
   ======================  ===============  ==========  ========
   lines                   6035 / 6067      99.5 %      90 %
   branch arms             2525 / 2549      99.1 %      90 %
   test plan cover points  38 / 38          100 %       38 / 38
   ======================  ===============  ==========  ========

The least-covered files are listed in the table below, lines and branch arms
taken together.

.. table:: Least-covered files

   ============================  ==========
   File                          Together
   ============================  ==========
   ``hrs_tdm_rotate.sv``         92.0 %
   ``hrs_condition.sv``          92.5 %
   ``hrs_cordic_vec.sv``         93.1 %
   ``hrs_mit_repair.sv``         95.3 %
   ``hrs_est_coef.sv``           96.6 %
   ``hrs_chirp_buffer_entries``  98.7 %
   ``hrs_chirp_buffer_write``    99.1 %
   ``hrs_chirp_timing.sv``       99.3 %
   ``hrs_frame_job.sv``          99.5 %
   ============================  ==========

Every cover point of the test plan was met. The beat held by ``tready``
low counts as met because it was never hit, as the plan requires.

Toggle and
expression coverage were not collected, and the simulator used by
``make test`` alongside Verilator counts no coverage. Verilator places points
only in code that a test elaborates, so a generate branch that no build
selects is absent from the figure rather than counted as missed.

4.1 Frame processor with TDM and DDMA
-------------------------------------

The frame processor's files were measured again once TDM and DDMA had
been added, over the 131 declared tests whose names start with
``frame_``, ``rotate_``, ``turn_``, ``cell_`` or ``system_``. These are every
top-level case of the frame processor, the system cases and the unit tests
of the registers, the job sequencer, the TDM rotation, the corner turn and
the cell buffer. The cube fetch and writer tests (``axi_*``) were not part
of the set. The runs and the report were made with the two commands below,
the test list written out in ``TESTS``.

.. code-block:: text

   make test ONLY_SIMS=verilator COVERAGE=1 BUILD=<build> JOBS=2 TESTS="<tests>"
   make coverage-report COVERAGE_BUILD=<build> TESTS="<tests>"

All 131 runs passed and every run left its coverage file. The report of
such a subset fails as a whole, because the range processor's files are
reached only through the system cases and its cover points only under its
own testbench, so the totals and the range processor's cover points of
that report do not apply. The frame processor's files are listed in the
table below.

.. table:: Coverage of the frame processor's files

   =========================  ===============  ========  ===============  ========
   File                       Lines            Measured  Branch arms      Measured
   =========================  ===============  ========  ===============  ========
   ``hrs_frame_regs.sv``      211 / 211        100 %     99 / 99          100 %
   ``hrs_frame_regs_log.sv``  59 / 59          100 %     18 / 18          100 %
   ``hrs_frame_job.sv``       306 / 307        99.7 %    118 / 119        99.2 %
   ``hrs_cube_fetch.sv``      232 / 234        99.1 %    101 / 102        99.0 %
   ``hrs_corner_turn.sv``     329 / 329        100 %     112 / 112        100 %
   ``hrs_tdm_rotate.sv``      72 / 78          92.3 %    32 / 35          91.4 %
   ``hrs_cell_buffer.sv``     84 / 84          100 %     33 / 33          100 %
   ``hrs_cell_power.sv``      135 / 135        100 %     52 / 52          100 %
   ``hrs_cell_band.sv``       215 / 215        100 %     83 / 83          100 %
   ``hrs_cell_read.sv``       125 / 125        100 %     91 / 91          100 %
   ``hrs_cell_pkg.sv``        19 / 19          100 %     2 / 2            100 %
   ``hrs_cube_write.sv``      114 / 114        100 %     52 / 52          100 %
   =========================  ===============  ========  ===============  ========

Every file meets the 90 % target, so no exclusion was added. The points
missed in ``hrs_tdm_rotate.sv`` all lie in ``cell_word``, the function that
saturates a rotated word. Its saturation arms are never reached, as the
Frame Processor Interface Datasheet, section 3.5, shows. Verilator also
counts its arm for plain and DDMA words as never hit, although every plain
job passes through it, apparently because the function returns from inside
an ``if``. The point missed in ``hrs_frame_job.sv`` is the
``default`` arm of its pass state, and the one in ``hrs_cube_fetch.sv`` is
an empty tile found at a job's last lookup with no read pending.

All 19 cover points of the frame test plan were hit under the frame
testbench, the seven points of TDM and DDMA among them. Their hits are
given below.

.. table:: TDM and DDMA cover points

   ==============================================  ====================  ======
   Cover point                                     Statement             Hits
   ==============================================  ====================  ======
   a TDM row of one slot (T = 1)                   tdm_one_slot_c        16
   a TDM row of twelve slots (T = 12)              tdm_twelve_slots_c    12
   a TDM slot padded past its M_s chirps           tdm_padded_c          10,944
   a DDMA run equal to the least run kept          ddma_tie_c            210
   a DDMA row of one cell a band (W = 1)           ddma_one_cell_c       8
   a DDMA run wrapping past band B - 1 chosen      band_wrap_c           1,706
   a row of another mode beside a held row         mode_change_c         1
   ==============================================  ====================  ======

No top-level case ran a TDM job of one slot, so frame_top_tdm1 was added
for it, both builds. Its job has T = 1 and M_s = 40 on N_D = 64, so every
block also ends in 24 padded samples. It matched the frame model on both
simulators. mode_change_c is hit once only, by frame_top_mode_change_small,
and the large build's run of that case does not reach it, so the point
rests on the timing of one case.

5 Formal
========

The FIFO, the skid buffer, the chirp buffer's pool control, the output
DMA's burst rules, the register file's queues, and the frame processor's
corner turn and cell buffer ownership rules are proved with SymbiYosys.
Each unit has a wrapper in ``dv/formal/`` (``hrs_<unit>_formal.sv``) that
instantiates it, drives its inputs from free signals or from a small model
of its neighbours, and states every property as a clocked assertion of one
expression. Reset is asserted in the first cycle only. The FIFO, skid
buffer, chirp buffer and corner turn wrappers hold no assumption; the DMA,
register and cell buffer wrappers state the rules of their neighbours as
assumptions (table Environment assumptions, and section 5.4) and nothing
else.

``make formal`` runs every task of every ``.sby`` file in ``dv/formal/`` and
prints one line per property with its result, its bound and the engine, then
the number of property runs proved and of cover points reached. A failed,
undecided or timed-out proof and a cover point not reached fail the target.
Each task stops at the timeout of its ``.sby`` file (1,800 s), and
``run_formal.py`` ends any task still running after 2,100 s. Each task runs
in a process group of its own, and the limit ends the whole group, solvers
included, so a task past it leaves nothing running. CI runs the target with
one job a core. With two jobs (``make formal JOBS=2``) the whole target took
10 min 36 s of wall time (21 min of CPU) on eight cores with no other job.
The chirp buffer's bounded task alone took 366 s of it, and the chirp
buffer's induction, the corner turn and the FIFO data-bit tasks most of the
rest. The times of every task are in section 5.3.

Two kinds of unbounded proof are used. ``abc pdr`` finds its own inductive
invariant. sby starts pdr with its anytime schedule, which gives each
property a slice of wall-clock time in turn, so that the search, and how
long it takes, depend on the machine's speed and load: the corner turn's
task took 161 s, 413 s and 1,043 s in three runs of one model on one
machine with the schedule on. Every pdr task therefore turns the schedule
off with a second ``-l`` in its engine line (engine ``abc pdr -l`` in the
``.sby`` files). pdr then proves a task's properties together and takes the
same steps on every machine; a property that fails still ends the run with
its counterexample and its assertion named (a false bound planted in a copy
of the skid wrapper failed so), and the properties not yet proved are then
undecided, which fails the task. ``smtbmc`` with yices proves by k-induction: the properties hold in
the first k cycles from reset, and any k cycles in which they all hold are
followed by a cycle in which they hold. The engine column gives k. For
k-induction the wrappers add lemmas (properties named ``*_lemma_*``) that
state how the unit's queue storage and the wrapper's counts agree; each
lemma is proved with the rest, and together they make the properties
inductive. ``abc pdr`` left the DMA order proofs and the 16-entry error log
order proof undecided after 6 minutes, and k-induction decides each of
these tasks in under 30 s. The lemmas name the storage of ``hrs_fifo`` and
the registers of ``hrs_dma_lane`` and ``hrs_dma_burst``, so a change of those
internals needs the same change in the wrapper.

A wrapper with assumptions could be satisfied vacuously, by assumptions that
rule out the very cases the proofs are about. Each such wrapper therefore has
a cover task (mode cover, ``smtbmc`` with bitwuzla, bounded by its depth)
whose cover points must all be reached under the same assumptions: eight
bursts outstanding, a 16-beat burst written, a burst's data written before
its AW handshake, a response matched while later bursts wait, a burst cut at
a 4 KB boundary, a full burst queue, a push refused by a full descriptor
queue, a lost completion logged, a record lost by the full error log, a
record lost in chirp timing in the cycle of a clearing write of ERR_STATUS.

Order, loss and duplication are proved by following one entry. A free input
picks one accepted entry (a word, a burst, a descriptor, a record); the
wrapper keeps its value and counts down the entries ahead of it as they
leave, and the entry that leaves when the count reaches zero must be the kept
one. The pick is free, so the property holds for every entry. The chirp
buffer is driven by a model of chirp timing (a request closes the open chirp
and opens the next, which is dropped when no bank is free), beat tags delayed
by the conditioner latency, and a DMA that releases a slot only after the last
block of its chirp has left the read side. Its RAMs are cut, so their read
data is free and the proofs cover control only.

5.1 Output DMA
--------------

The burst rules are proved on the two modules that own them, each with its
neighbours free under their documented rules, rather than on ``hrs_dma``
whole. ``abc pdr`` left the whole of ``hrs_dma`` (1,691 state bits after the
address arithmetic was cut) undecided after 10 minutes.

- ``dma_lane`` proves one ``hrs_dma_lane`` at its full size (64-beat staging
  on RAM, 16-entry burst queue). Its bins arrive as at stage s5 of
  ``hrs_dma``: free valid, data, positions, gaps and channel addresses, with
  one rule, that a block's first bin comes only between blocks. The staging
  RAM is cut, so the proofs look at the pushes into staging and into the
  burst queue, and at the queue heads. They show that every burst closes by
  its sixteenth beat, on the block's last beat at the latest, covers exactly
  the beats staged for it at consecutive addresses from its queued address,
  never crosses a 4 KB boundary, and that every burst held in the queue (so
  the head the arbiter sees) keeps to the page. A staged beat stays shown
  until it is popped.
- ``dma_burst`` proves ``hrs_dma_burst`` (header queue, arbitration, AW, W and
  B channels) with two lanes (large build) and with one (small build), at its
  full limits: eight bursts outstanding, an 8-entry W job queue and response
  queue, four headers. The lanes are free under the two guarantees that
  ``dma_lane`` proves (their burst queue head keeps to its page, a staged
  beat stays shown until popped), and so are the headers, the slots and the
  error queue's hold on ``bready``. The AXI subordinate is free under the
  AXI4 rules below. The proofs show the AW rules (at most 16 beats, no 4 KB
  crossing, size 32 bytes, INCR, aligned, held until accepted), at most eight
  bursts outstanding, W data never ahead of its AW, held until accepted, with
  ``wlast`` exactly on beat AWLEN + 1 of every burst, and that every
  response taken is counted against the oldest burst without one, at that
  burst's address, with every issued burst in the response queue until then.

5.2 Register queues
-------------------

- ``regs_log`` proves ``hrs_regs_log`` with every input free, at its full
  depths (4 descriptors, 4 completions, 16 records) and full widths. The
  wrapper keeps each queue's level as the datasheet states it (a push that
  finds the queue full and a pop that finds it empty change nothing, a
  completion that finds its queue full is lost) and builds each record as
  the datasheet orders them (a lost completion as CPL_OVF in the next cycle,
  then chirp timing, output DMA, estimator). The proofs show that count,
  full, empty, lost, written and overflow agree with that model, that each
  queue's head is its oldest entry kept (order kept, nothing lost or
  doubled) and holds until popped, and that each unit's ready follows the
  record order.
- The overflow flag is set by a record that finds the log full and by a
  record that chirp timing reports lost from its own queue
  (``timing_regs_err_lost``), and a write of one to ERR_STATUS bit 8 clears
  it (Harar-RSP Interface Datasheet, sections 6.2 and 7). The datasheet does
  not say which wins when a loss and a clearing write meet in one cycle,
  unlike the rule for IRQ_STATUS in section 6.5. The proofs and the checker
  twins take the design's order, in which the loss wins and the flag stays
  set.
- ``regs`` proves ``hrs_regs`` (small build parameters, which leave the queues
  unchanged) under an APB4 manager, with every other input free. It shows
  that a push of a fifth descriptor or of COUNT zero and a pop of an empty
  completion queue or error log complete with ``pslverr`` and change
  nothing, that the same accesses with room or an entry are taken, that
  nothing else pushes or pops, that a pushed descriptor is the staged one
  with the written COUNT and IRQ, that only a write of ERR_STATUS bit 8
  clears the overflow flag, that a record lost in the log or in chirp timing
  sets the flag and LOG_OVF, and that STATUS and ERR_STATUS show the queues
  and the chirp-buffer entries as they are. The register file copies
  ``apb_pwdata`` in the setup phase and every write takes its data from that
  copy. The properties are stated on ``apb_pwdata``, and one more shows that
  the copy equals it in the access phase of every write. The manager rule is
  assumed from the reset cycle on, with no transfer before it, because an
  access phase without its setup phase would find the copy free.

5.3 Tasks, properties and assumptions
-------------------------------------

The tasks are listed in the table below, with the number of properties of
each (cover points for a cover task) and its wall time in the last
``make formal JOBS=2``, which passed all 372 property runs and reached
all 25 cover points. The chirp buffer's properties and invariants are
described in Harar-RSP Front End, section 5, and the corner turn's in
Harar-RSP Corner Turn, section 7.

.. table:: Formal tasks

   =====================  ==================================  ==============  =========  =====  ========  ======
   Task                   Unit and size                       Engine          Bound      Props  Time      Result
   =====================  ==================================  ==============  =========  =====  ========  ======
   fifo_flops_4           hrs_fifo, DEPTH 4, WIDTH 8          abc pdr         unbounded  10     2 s       pass
   fifo_flops_5           hrs_fifo, DEPTH 5, WIDTH 8          abc pdr         unbounded  10     6 s       pass
   fifo_ram_16            hrs_fifo on RAM, DEPTH 16,          abc pdr         unbounded  8      1 s       pass
                          WIDTH 257, control only
   fifo_ram_16_bit<b>     as above, data bit b compared       abc pdr         unbounded  10     68 to     pass
                          (b = 0, 46, 92, 138, 184, 230),                                105 s
                          10 properties each
   skid_width_8           hrs_skid, WIDTH 8                   abc pdr         unbounded  7      0 s       pass
   chirp_buffer_prove     hrs_chirp_buffer, 4 channels,       k-induction     unbounded  149    98 s      pass
                          1 stream, 2 lanes, LOG2_NMAX 3,     k = 10, yices
                          COND_DELAY 2, RAMs cut
   chirp_buffer_bounded   as above, queue bound and write     abc bmc3        24 cycles  3      366 s     pass
                          order
   dma_lane_full          hrs_dma_lane, STAGE_DEPTH 64,       k-induction     unbounded  11     1 s       pass
                          BURST_DEPTH 16, staging RAM cut     k = 3, yices
   dma_lane_cover         as above, cover points              bitwuzla        20 cycles  3      1 s       pass
   dma_burst_lanes_2      hrs_dma_burst, 2 lanes,             k-induction     unbounded  18     2 s       pass
                          LOG2_NMAX 11                        k = 4, yices
   dma_burst_lanes_1      hrs_dma_burst, 1 lane,              k-induction     unbounded  18     2 s       pass
                          LOG2_NMAX 10                        k = 4, yices
   dma_burst_cover_2      as lanes_2, cover points            bitwuzla        20 cycles  5      23 s      pass
   regs_log_full          hrs_regs_log, full depths and       k-induction     unbounded  23     13 s      pass
                          widths                              k = 3, yices
   regs_log_cover         as above, cover points              bitwuzla        20 cycles  6      2 s       pass
   regs_small             hrs_regs, 4 channels, 1 stream,     abc pdr         unbounded  23     19 s      pass
                          1 lane, LOG2_NMAX 10
   regs_cover             as above, cover points              bitwuzla        14 cycles  4      11 s      pass
   corner_turn_prove      hrs_corner_turn, 2 channels,        abc pdr         unbounded  11     71 s      pass
                          2 lanes, tile of 4 bins, 2 chirps,
                          RAMs cut
   corner_turn_reach      as above, cover points              yices           40 cycles  4      23 s      pass
   cell_buffer_prove      hrs_cell_buffer, 4 channels,        abc pdr         unbounded  21     25 s      pass
                          1 lane, RAMs cut
   cell_buffer_reach      as above, cover points              yices           40 cycles  3      24 s      pass
   =====================  ==================================  ==============  =========  =====  ========  ======

The properties and their concurrent twins in the bound checkers are listed in
the table below. The twins run in every simulation that elaborates the unit.
The twins of the DMA and queue proofs are in ``hrs_dma_checker``,
``hrs_dma_lane_checker``, ``hrs_dma_burst_checker``, ``hrs_regs_checker`` and
``hrs_regs_log_checker``; where the proof follows one entry, the twin keeps a
model queue of every entry and compares each one.

.. table:: Formal properties

   ===========================  =================================================  ==========================
   Property                     Statement                                          Checker assertion
   ===========================  =================================================  ==========================
   fifo_order_a                 the followed word leaves in its turn, unchanged    word_order_a
   fifo_kept_a                  the followed word stays inside until popped        model_count_a
   fifo_count_a                 count equals pushes less pops accepted             model_count_a
   fifo_count_bound_a           count never exceeds DEPTH                          count_bound_a
   fifo_full_a                  full exactly at DEPTH words                        full_flag_a
   fifo_almost_full_a           almost-full exactly at ALMOST_FULL words or more   almost_full_flag_a
   fifo_empty_a                 no word shown with a count of zero                 empty_count_a
   fifo_fill_lag_a              a held word is shown within 0 cycles (flops) or    fill_lag_a
                                2 cycles (RAM)
   fifo_head_held_a             an unpopped head stays shown                       head_stable_a
   fifo_head_stable_a           an unpopped head keeps its value                   head_stable_a
   skid_order_a                 the followed word leaves in its turn, unchanged    word_order_a
   skid_kept_a                  the followed word stays inside until taken         word_order_a
   skid_level_bound_a           at most two words held                             model_ready_a
   skid_valid_a                 out_valid exactly when a word is held              model_valid_a
   skid_ready_a                 in_ready exactly when a place is free, from the    model_ready_a
                                second cycle after reset
   skid_out_stable_a            a stalled output holds its word                    out_valid_held_a,
                                                                                   out_data_stable_a
   skid_reset_a                 in_ready and out_valid low in reset                ready_in_reset_a,
                                                                                   valid_in_reset_a
   cbuf_write_open_a            a bank is written only while its chirp is open     write_open_a
   cbuf_read_closed_a           a bank is read only after its close, while it      read_closed_a
                                is being read out
   cbuf_open_free_a             a bank is opened only when free                    open_free_a
   cbuf_close_open_a            a close reaches only an open bank                  close_open_a
   cbuf_read_order_a            chirps are read in the order they closed           read_oldest_a,
                                                                                   read_closed_head_a
   cbuf_slot_take_free_a        a read takes only a free slot                      slot_take_free_a
   cbuf_read_slot_valid_a       the slot of the chirp being read is valid          read_slot_valid_a
   cbuf_block_slot_valid_a      every block names a valid slot                     block_slot_valid_a
   cbuf_chirp_one_slot_a        every block of a chirp names one slot              chirp_one_slot_a
   cbuf_block_slot_open_a       no block names a slot whose chirp has left         none
   cbuf_done_slot_valid_a       a slot whose chirp has left stays valid until      none
                                released
   lane_close_beat_a            a burst is queued only with a staged beat          close_beat_a
   lane_close_last_a            the last beat of a block closes its burst          close_last_a
   lane_burst_len_a             at most 16 beats are staged for one burst          burst_len_a
   lane_burst_beats_a           the queued length counts the beats staged for      burst_beats_a
                                the burst
   lane_burst_addr_a            the queued address is that of the first beat       burst_addr_a
   lane_beat_contiguous_a       beat k of a burst is staged for its address        beat_contiguous_a
                                plus 32k bytes
   lane_burst_page_a            no queued burst crosses a 4 KB boundary            burst_page_a
   lane_head_page_a             the burst queue head keeps to its page             head_page_a
   lane_beat_held_a             a staged beat stays shown until popped             head_stable_a (staging
                                                                                   FIFO)
   lane_lemma_open_a,           lemmas: the open burst and every queued burst      none
   lane_lemma_queue_a           keep to a page, queue pointers agree with the
                                count
   dma_aw_len_a                 AWLEN at most 15                                   aw_length_a
   dma_aw_page_a                no burst crosses a 4 KB boundary                   aw_page_a
   dma_aw_fixed_a               32-byte beats, INCR, aligned address               aw_fixed_a
   dma_aw_held_a                AW valid, address and length held until ready      aw_held_a
   dma_outstanding_a            at most eight bursts accepted and not answered     outstanding_a
   dma_resp_counted_a           every response taken is counted against a burst    resp_counted_a
   dma_resp_queue_a             the response queue holds exactly the bursts        resp_queue_a
                                issued and not answered
   dma_resp_order_a             the followed burst's response is counted at its    resp_order_a
                                address, in its turn
   dma_w_jobs_a                 the W job queue holds exactly the bursts shown     w_jobs_a
                                and not fully written
   dma_w_after_aw_a             no W beat before its burst's AW is shown           w_after_aw_a
   dma_w_held_a                 W valid and WLAST held until ready                 w_held_a
   dma_wlast_a                  WLAST exactly on beat AWLEN + 1 of the followed    wlast_a, wlast_length_a
                                burst
   dma_w_beats_a                no burst has more than AWLEN + 1 W beats           w_beats_a
   dma_lemma_counts_a,          lemmas: the wrapper's channel counts agree, the    none
   dma_lemma_w_queue_a,         queues' pointers and flags agree with their
   dma_lemma_w_followed_a,      counts, and the followed burst's W job and
   dma_lemma_b_queue_a,         response entry sit the bursts ahead of it past
   dma_lemma_b_followed_a       the queue heads
   log_desc_count_a             descriptor count as the datasheet's queue          desc_count_a
   log_desc_full_a              full exactly at four descriptors                   desc_flags_a
   log_desc_empty_a             empty exactly at none; a frame pulse then pops     desc_flags_a
                                nothing
   log_desc_order_a             the followed descriptor leaves in its turn,        desc_head_a
                                unchanged
   log_desc_kept_a              the followed descriptor stays until popped         desc_head_a
   log_desc_head_stable_a       an unpopped head keeps its value                   desc_head_a
   log_cpl_count_a              completion count as the datasheet's queue          cpl_count_a
   log_cpl_empty_a              empty exactly at none                              cpl_flags_a
   log_cpl_lost_a               a completion is lost exactly when it finds four    cpl_flags_a
   log_cpl_order_a,             as for descriptors                                 cpl_head_a
   log_cpl_kept_a,
   log_cpl_head_stable_a
   log_err_ready_a              records are taken in the order CPL_OVF, chirp      err_ready_a
                                timing, output DMA, estimator
   log_err_count_a              record count as the datasheet's log                err_count_a
   log_err_empty_a              empty exactly at none                              err_count_a
   log_err_written_a            a record is written, or lost exactly when it       err_written_a
                                finds sixteen
   log_err_overflow_a           a record lost in the log or reported lost by       err_overflow_a
                                chirp timing sets the overflow flag, which only
                                a clear without a loss clears
   log_err_order_a,             records leave in arrival order, unchanged, and     err_head_a
   log_err_kept_a,              the head holds until popped
   log_err_head_stable_a
   log_lemma_desc_a,            lemmas: queue pointers and flags agree with the    none
   log_lemma_cpl_a,             count, the followed entry sits its count of
   log_lemma_err_a              entries past the head
   regs_setup_data_a            a write's access phase sees the setup-phase copy   setup_data_a
                                of ``apb_pwdata`` equal to the input
   regs_desc_push_refused_a     a push to a full queue, or of COUNT zero, ends     desc_push_refused_a
                                with pslverr and pushes nothing
   regs_desc_push_taken_a       a push with room is taken                          desc_push_taken_a
   regs_desc_push_only_a        nothing but a DESC_PUSH write pushes               desc_push_only_a
   regs_desc_staged_a           staged fields hold the last writes                 desc_staged_a
   regs_desc_push_data_a        the pushed descriptor is the staged one with the   desc_push_data_a
                                written COUNT and IRQ
   regs_cpl_pop_refused_a,      a pop of an empty queue ends with pslverr and      cpl_pop_refused_a,
   regs_err_pop_refused_a       pops nothing                                       err_pop_refused_a
   regs_cpl_pop_taken_a,        a pop of a queue with an entry is taken            cpl_pop_taken_a,
   regs_err_pop_taken_a                                                            err_pop_taken_a
   regs_cpl_pop_only_a,         nothing but a CPL_POP or ERR_POP write pops        cpl_pop_only_a,
   regs_err_pop_only_a                                                             err_pop_only_a
   regs_ovf_clear_a             only a write of ERR_STATUS bit 8 clears overflow   ovf_clear_a
   regs_ovf_flag_a              a record lost in the log or in chirp timing sets   ovf_flag_a
                                the overflow flag, which only a clear without a
                                loss clears
   regs_ovf_irq_a               a record lost in the log or in chirp timing sets   ovf_irq_a
                                LOG_OVF
   regs_status_queues_a         STATUS shows the queues' full, empty and counts    status_queues_a
                                and the chirp-buffer entries in use
   regs_err_status_a            ERR_STATUS shows the overflow flag and the count   err_status_a
   ===========================  =================================================  ==========================

The assumptions are listed below. Each is checked in simulation too, by the
twin named, so that the tests would show a neighbour that breaks it.

.. table:: Environment assumptions

   ===========================  =========  ================================================  ========================
   Assumption                   Task       Statement                                         Checked in simulation by
   ===========================  =========  ================================================  ========================
   lane_first_between_blocks_m  dma_lane   a block's first bin comes only between blocks     first_between_blocks_a
                                           (Rotation and Output Units, checkers)
   dma_lane_head_page_m         dma_burst  a lane's burst queue head keeps to its page       lane_head_page_a
                                           (proved by dma_lane)
   dma_lane_beat_held_m         dma_burst  a staged beat stays shown until popped (proved    head_stable_a (staging
                                           by dma_lane)                                      FIFO)
   dma_b_after_aw_w_m           dma_burst  a response only for a burst whose address and     b_after_aw_w_a
                                           last W beat were accepted in an earlier cycle,
                                           in order (AXI4, one ID); awready, wready and
                                           bresp free
   dma_b_held_m                 dma_burst  bvalid held until taken (AXI4)                    a_b_held (memory model
                                                                                             checker)
   regs_apb_access_m            regs       an access phase follows a setup phase or a        access_after_setup_a,
                                           wait state of the same transfer, signals held     master_holds_a,
                                           (APB4), from the reset cycle on                   write_data_held_a
   ===========================  =========  ================================================  ========================

The following was not proved:

- ``hrs_dma`` as a whole: its input pipeline, block address arithmetic,
  frame table, completion records, error queue and back-end enable are
  outside the proofs. The DMA proofs meet at the lane's burst queue head and
  staging head, which ``dma_lane`` proves and ``dma_burst`` assumes, so the
  split holds only as wired in ``hrs_dma``, which the tests cover.
- Data: which staged beat leaves on which W beat, the header beats, and the
  frame, chirp and kind carried with a burst. The response proof compares the
  burst address only.
- Progress: that every burst is issued and every response arrives. The
  proofs show that nothing is lost or miscounted while the subordinate takes
  its time, not that it ever answers. Reset is asserted only in the first
  cycle, so a reset with writes in flight is not proved.
- The header order rule (a chirp's header after all its bin bursts) and the
  back-end enable's margins.
- The register proofs cover the queue registers, the overflow flag, LOG_OVF
  and STATUS only. The other registers, the counters (CNT_FIT_ACCEPT and
  CNT_STALE included), the other interrupts, RESET_FIT and the window and
  basis ports are not proved. ``regs`` runs at the small build, whose
  queues are those of the large build.
- The data compare of the FIFO on RAM takes one bit per task, one in each
  register-file column. A proof of seven bits at once with ``abc pdr`` was
  still open after 2 minutes, and a bounded run with ``smtbmc`` reached 18
  cycles in 8 minutes. A fault that moves data between bits of one column is
  therefore not covered.
- Progress of the chirp buffer (a closed chirp starts its read within a bound)
  is not stated, and its data path and RAM contents are outside the proofs.
- The proofs run at the sizes in the task table only. No size was cut to
  meet the time limit: the DMA proofs run at its full limits (16 beats,
  eight bursts, 64-beat staging, 16-burst queue) and the queues at their full
  depths and widths.

5.4 Frame processor
-------------------

The corner turn's tile-half ownership and exactly-once reading are proved
by ``corner_turn_prove`` for plain, TDM and DDMA jobs, as its datasheet
describes (Harar-RSP Corner Turn, section 7). Its four-chirp size, which
adds two reads in one slot, is not a task of ``make formal``.

The cell buffer's proof, ``hrs_cell_buffer_formal.sv``, drives the whole
``hrs_cell_buffer`` (write side, power path, band choice and read side) at
the small build's four channels and one lane. Its cell, power row and
accumulator RAMs are cut, so their read data is free and the proofs cover
control only. The two job copies are chosen freely at the start and held.
Each is a legal plain, TDM or DDMA job (T of 1 to 12 in TDM, B of 2 to 16
and T below B in DDMA). The Doppler path offers bins at will, with free
block and row flags, so that rows of any length and block order are taken,
and a row may even open without its first bin. A row keeps its job copy and
N_D (16 to 512, and at most 512 words a channel in TDM) from its first bin
on, and the output is stalled at will. These rules are the assumptions
listed below.

.. table:: Cell buffer assumptions

   ==========================  ================================================  ========================
   Assumption                  Statement                                         Checked in simulation by
   ==========================  ================================================  ========================
   job_mode_m, job_tdm_m,      each job copy is a legal plain, TDM or DDMA job   none; the job sequencer
   job_ddma_m                                                                    rejects other jobs
   size_m, tdm_words_m         a bin's N_D is 16 to 512, and a TDM row holds at  row_size_a
                               most 512 words a channel
   row_copy_m                  a row keeps its copy and N_D from its first bin   row_block_a,
                                                                                 block_sideband_a
   ==========================  ================================================  ========================

The properties are listed below, each with its twin in the bound checkers
where there is one.

.. table:: Cell buffer properties

   ========================  ==================================================  ========================
   Property                  Statement                                           Checker assertion
   ========================  ==================================================  ========================
   write_open_half_a         no cell or power write into a complete half         half_write_a
   read_complete_half_a      no cell or power read of a half that is not         half_read_a
                             complete
   power_one_source_a        a half's power row is never written by the power    power_source_a
                             path and the band choice in one cycle
   release_complete_a        only a busy and complete half is released           release_busy_a
   complete_busy_a           a half completes only while busy, and once          complete_busy_a
   take_free_half_a          no bin is taken into a busy half                    busy_take_a
   stop_both_busy_a          ``cell_dop_en`` is low only with both halves busy   dop_en_a
   band_owned_idle_a         while the band choice holds a half, from its        band_half_a
                             row's end to its last power beat, no stage of the
                             power path holds a bin of that half
   band_read_owned_a         the band choice reads only the accumulator of the   acc_read_a
                             half it holds
   band_read_busy_a,         the band choice reads and writes only a half that   none
   band_write_busy_a         is busy and not yet complete
   acc_one_reader_a          the band choice and the power path never read one   read_port_a
                             accumulator in one cycle
   ========================  ==================================================  ========================

The properties of a half are stated for both halves, 21 in all. The
reachability task reaches a band choice reading one half while the power
path sums a row into the other, both halves busy, and a half refilled after
its band choice. As a check of the harness, the flow control was changed
once by hand on a copy of the tree (a deliberate test bug): with
``cell_dop_en`` taken from the busy flags of the cycle rather than of the
next one, a bounded run of the same harness failed take_free_half_a within
20 s.

The following is not proved for the frame processor:

- The band choice's result. Neither the tie rule of the Frame Processor
  Interface Datasheet, section 3.6 (the smallest start among equal runs),
  nor BAND, nor which cells the band choice writes is a property. No proof
  of the choice was attempted, because its reference over 72-bit sums of
  up to 16 bands would be a large model. The choice is checked bit for
  bit against the frame model in simulation, and ties are counted by the
  cover point ``ddma_tie_c``. A band choice allowed to start a second row
  while still busy was also tried by hand on a copy, and a bounded run of
  40 cycles found no failed property. By reasoning, that fault leaves the
  halves' ownership intact and spoils only the power row of a half, which
  the proof does not judge.
- The data of either unit, the read side's row order and the output
  stream, and progress (that a complete half is read and released).
- The job sequencer, the registers, the TDM rotation and the cube fetch and
  writer have no proof.

6 Gate-level Runs
=================

The netlist of synthesis is simulated as a whole top in two release steps,
which are not part of CI. ``make gate`` runs both on the four netlists, and
plain ``make pnr`` runs ``make gate`` after its unit layouts. This section
describes the runs of the range processor, section 6.4 those of the frame
processor and section 6.5 the release run. ``make synth-small`` writes the
netlist of the small build and ``make synth-range`` that of the large
build, both at the slow corner. Plain ``make synth`` runs both and the
frame processor's two builds. The netlist runs on the platform's functional
cell models with timing off, and its memories on the macro models of
``rtl/macros``. Every flip-flop and every RAM word starts unknown, and no
run gives a random start state. The shell ``dv/gate/hrs_top_shell.sv`` gives the netlist the name and
parameters of ``hrs_top``, so the testbenches instantiate it as they do the
RTL. The checkers bound into the units are left out, since the netlist has
no unit hierarchy.

The targets are listed below. ``GATE_BUILD=large`` selects the large build.
Both fail when the netlist or a cell model is missing, when a file of
``rtl/`` or ``syn/``, the synthesis script or the Makefile is newer than the
netlist, and on a crash, a missing verdict line or a run past
``GATE_TIMEOUT`` (3,600 s). Neither synthesizes, so a stale netlist must be
written again by its synthesis target.

.. table:: Gate-level targets

   ====================  ==================================  ================================================
   Target                Cases                               Passes when
   ====================  ==================================  ================================================
   ``make gate-test``    small: top_basic_small,             the top testbench passes as in ``make test``,
                         top_input_wait, top_small_sizes;    its port checker included, and the model's
                         large: top_basic_large,             checker finds the memory image, completion
                         top_reset, top_mem_errors           records, error log and counters equal to the
                                                             model's
   ``make gate-reset``   the power-on run of section 6.1     every check of section 6.1 holds
   ``make gate``         both targets on the small and       every run of both targets passes on all four
                         large builds and on the frame       builds, and each build writes its summary
                         processor's two (section 6.4),
                         the four builds at once
   ====================  ==================================  ================================================

6.1 Power-on run
----------------

The testbench ``dv/gate/tb_hrs_top_power_on.sv`` drives the netlist from its
unknown start through reset and its first register accesses. The register
program is written by ``dv/gate/gen_reset_program.py`` from the register map
of the reference model, which gives every expected value. The clock, the
output checks, the register access and the program reader are held in
``dv/gate/hrs_power_on_program.svh``, which both power-on testbenches
include, and the program's line format in ``dv/gate/reset_program.py``, which
both program generators import. The valid inputs are held low and ``awready``
and ``wready`` high, while the inputs that no valid qualifies (``tdata``,
``tlast``, ``seq_profile``, the APB address, data, strobe and protection
outside an access, ``bid`` and ``bresp``) are left unknown. The control
outputs are ``s_axis_tready``, ``apb_pready``, ``apb_pslverr``,
``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``, ``irq``,
``frame_done_valid`` and ``active``. The last two must be low in reset.
They were added at commit 70d86d2, so the runs of section 6.2 did not
watch them. ``frame_done_number`` is a data output, whose unknown bits are
reported at the end of the run. The steps and their checks are listed
below.

.. table:: Power-on steps

   ================================  ==================================================
   Step                              Check
   ================================  ==================================================
   clock stopped, ``rst_n`` high     some control output is unknown, which shows that
                                     the start state is unknown
   ``rst_n`` low for 16 cycles       from the third rising edge on, every control
                                     output is known and at its reset value
                                     (Harar-RSP Interface Datasheet, section 9)
   read of ID, setup phase in the    one to three wait states, the reset value, no
   first cycle with ``rst_n`` high   error
   read of every readable register   its reset value in the model's map, every bit of
                                     ``prdata`` known, no wait state (one for
                                     BASIS_DATA), no error
   write and read back of every      the written value under the register's mask
   plain RW and SH register
   second reset of 8 cycles, write   the write is taken with one to three wait
   of IRQ_ENABLE in the first cycle  states and reads back, TIMING0 is back at its
                                     reset value
   64 idle cycles                    none beyond the rule below
   ================================  ==================================================

Every control output is checked on every rising edge after the first reset
is released, to the end of the run. WIN_DATA is not read at reset, because
the window RAM is not reset and the host writes it before use. CTRL,
IRQ_STATUS, ERR_STATUS, WIN_DATA, BASIS_DATA, the profile registers and the
high words of the seed coefficients are not written, because their writes
have side effects or are refused for some values.

The checks were tried once by hand on a copy of the small netlist with a
deliberate test bug: the asynchronous reset pin of the flip-flop
``u_regs.out_of_reset_q`` tied inactive. The run failed from the
third edge of reset on, with ``s_axis_tready``, ``apb_pready`` and
``m_axi_bready`` high in reset. A program line with a wrong ID value also
failed it. Neither trial is a make target.

6.2 Results
-----------

Plain ``make synth`` synthesized the range processor's large build alone
before it came to run all four tops, so the runs of this section that name
it took the netlist that ``make synth-range`` writes now.

The runs below were made on main at 35d5f1c, each
build on its own netlist, with ``make synth-small``, ``make synth``,
``make gate-reset gate-test`` and the same with ``GATE_BUILD=large``. Run
times are wall-clock, with the netlist's elaboration and the model's case
and check included, on a machine shared with other jobs.

.. table:: Gate-level results

   ===================  =====  =========================  ========  ======
   Run                  Build  Netlist                    Run time  Result
   ===================  =====  =========================  ========  ======
   power-on             small  466,974 cells, 106,725 FF  25 s      pass
   top_basic_small      small  same                       82 s      pass
   top_input_wait       small  same                       46 s      pass
   top_small_sizes      small  same                       173 s     pass
   power-on             large  848,137 cells, 169,773 FF  44 s      pass
   top_basic_large      large  same                       391 s     pass
   top_reset            large  same                       178 s     pass
   top_mem_errors       large  same                       183 s     pass
   ===================  =====  =========================  ========  ======

Synthesis of the small build took 64 s and of the large build 153 s, on
three threads. In the power-on run of both builds every control output but
``apb_pslverr`` read unknown before reset, and all were known and at their
reset values from the assertion of ``rst_n``, before the first clock edge.
At the end of the run, ``m_axi_wdata`` and ``m_axi_wlast`` were still
unknown with ``m_axi_wvalid`` low, which AXI4 allows, and every other output
was known. The same runs passed on the tree of the first freeze (10d02da), except
that top_reset was stopped before its end there and top_mem_errors was not
run.

The same targets were run again on commit 309f3d8, which changes the
register file's read gate and queue pops and the reference extractor's
magnitude window. The results are listed below, each run on a machine
loaded well past its cores, so the run times are up to several times those
above.

.. table:: Gate-level results, commit 309f3d8

   ===================  =====  =========================  ========  ======
   Run                  Build  Netlist                    Run time  Result
   ===================  =====  =========================  ========  ======
   power-on             small  463,455 cells, 106,727 FF  28 s      pass
   top_basic_small      small  same                       106 s     pass
   top_input_wait       small  same                       137 s     pass
   top_small_sizes      small  same                       385 s     pass
   power-on             large  849,591 cells, 169,775 FF  25 s      pass
   top_basic_large      large  same                       1,321 s   pass
   top_reset            large  same                       271 s     pass
   top_mem_errors       large  same                       294 s     pass
   ===================  =====  =========================  ========  ======

Synthesis took 152 s for the small build and 210 s for the large build, on
two threads. Every run passed.

The runs were made once more on merge 82b7347 of this tree with main, which
brings the estimator's record queue rule, the renamed chirp-buffer wires,
the DMA's completion outputs and the FFT engines' smallest-size parameter.
The results are listed below.

.. table:: Gate-level results, merge 82b7347

   ===================  =====  =========================  ========  ======
   Run                  Build  Netlist                    Run time  Result
   ===================  =====  =========================  ========  ======
   power-on             small  466,548 cells, 106,807 FF  13 s      pass
   top_basic_small      small  same                       58 s      pass
   top_input_wait       small  same                       42 s      pass
   top_small_sizes      small  same                       108 s     pass
   power-on             large  849,929 cells, 169,857 FF  31 s      pass
   top_basic_large      large  same                       567 s     pass
   top_reset            large  same                       202 s     pass
   top_mem_errors       large  same                       265 s     pass
   ===================  =====  =========================  ========  ======

Every run passed. Synthesis of that tree took 84 s for the small build and
115 s for the large build.

The runs were made again on merge 8179fcc, whose small build meets the
clock after the basis RAM, extractor and register-file changes of the
Harar-RSP Synthesis and Timing Sheet, section 9. The netlists are those of
``make synth-small`` and ``make synth`` on that merge. The results are
listed below.

.. table:: Gate-level results, merge 8179fcc

   ===================  =====  =========================  ========  ======
   Run                  Build  Netlist                    Run time  Result
   ===================  =====  =========================  ========  ======
   power-on             small  465,365 cells, 106,831 FF  74 s      pass
   top_basic_small      small  same                       238 s     pass
   top_input_wait       small  same                       197 s     pass
   top_small_sizes      small  same                       538 s     pass
   power-on             large  850,557 cells, 169,883 FF  45 s      pass
   top_basic_large      large  same                       2,459 s   pass
   top_reset            large  same                       440 s     pass
   top_mem_errors       large  same                       448 s     pass
   ===================  =====  =========================  ========  ======

Every run passed. The runs were made with ``make gate-test gate-reset``
and the same with ``GATE_BUILD=large``, one after the other on one thread,
while layout and other jobs loaded the machine past its cores, so the run
times are up to several times those above. Synthesis took 150 s for the
small build and 261 s for the large build, on three threads.

The runs were made again on merge 617c6e2, in which bin selection takes
each block's span from the slot table on the block's first beat. The
netlists are those of ``make synth-small`` and ``make synth`` on that merge
(Harar-RSP Synthesis and Timing Sheet, section 9.3, runs 7 and 8), and the
runs were made with ``make gate-test`` and ``make gate-reset`` and the same
with ``GATE_BUILD=large``, on a machine of eight cores shared with other
jobs. The results are listed below.

.. table:: Gate-level results, merge 617c6e2

   ===================  =====  =========================  ========  ======
   Run                  Build  Netlist                    Run time  Result
   ===================  =====  =========================  ========  ======
   power-on             small  465,193 cells, 106,831 FF  6 s       pass
   top_basic_small      small  same                       39 s      pass
   top_input_wait       small  same                       44 s      pass
   top_small_sizes      small  same                       106 s     pass
   power-on             large  850,952 cells, 169,883 FF  18 s      pass
   top_basic_large      large  same                       450 s     pass
   top_reset            large  same                       209 s     pass
   top_mem_errors       large  same                       174 s     pass
   ===================  =====  =========================  ========  ======

Every run passed. Synthesis took 59 s for the small build and 86 s for the
large build.

6.3 Not covered
---------------

The runs check function only. No delays are annotated, so setup, hold and
reset recovery are left to static timing. The netlist is that of synthesis,
not of layout, because every unit is laid out on its own (``make pnr``)
and neither top as a whole. Memory stalls and error responses are run by
top_mem_errors and resets during traffic by top_reset, both on the large
build only, and a reset around an input beat by top_input_wait on the small
build. The other cases run without stalls.

The power-on program reads the registers of the model's register map.
BASIS_LOADED, CNT_LOG_LOST and CNT_FRAME_FULL are in the interface
datasheet but not yet in that map, so their reset values are not read.

6.4 Frame processor
-------------------

The frame processor's netlists are run by the same two targets with
``GATE_BUILD=frame_large`` (from ``make synth-frame``) and
``GATE_BUILD=frame_small`` (from ``make synth-frame FRAME_BUILD=small``),
with the rules of the range processor's runs. The shell
``dv/gate/hrs_frame_top_shell.sv`` gives the netlist the name and
parameters of ``hrs_frame_top``, and the cases run on the frame testbench,
its port checker bound to the shell. The targets are listed below.

.. table:: Gate-level targets of the frame processor

   ====================  ==========================================  ================================================
   Target                Cases                                       Passes when
   ====================  ==========================================  ================================================
   ``make gate-test``    frame_large: frame_top_m16,                 the frame testbench passes as in ``make test``,
                         frame_top_regs, frame_top_reset_between,    its port checker included, the model's
                         frame_top_read_error,                       checker finds the rows, power rows, records,
                         frame_top_write_error, frame_top_tdm12;     error log and counters equal to the model's,
                         frame_small: frame_top_m16_small,           and every figure of the case with a target
                         frame_top_regs_small,                       meets it
                         frame_top_reset_between_small,
                         frame_top_tdm12_small
   ``make gate-reset``   the power-on run below                      every check below holds
   ====================  ==========================================  ================================================

The power-on testbench ``dv/gate/tb_hrs_frame_top_power_on.sv`` follows
section 6.1, with the reset rules of the Harar-RSP Frame Processor Interface
Datasheet, section 9. Its program is written by
``dv/gate/gen_frame_reset_program.py`` from the register map and reset of
the frame model. ``range_done_valid`` and ``m_axi_rvalid`` and
``m_axi_bvalid`` are held low, ``range_active``, ``m_axi_arready``,
``m_axi_awready`` and ``m_axi_wready`` high, and the inputs that no valid
qualifies are left unknown. The control outputs are ``m_axi_arvalid``,
``m_axi_rready``, ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``,
``apb_pready``, ``apb_pslverr`` and ``irq``. The steps and their checks are
listed below.

.. table:: Power-on steps of the frame processor

   ================================  ==================================================
   Step                              Check
   ================================  ==================================================
   clock stopped, ``rst_n`` high     some control output is unknown
   ``rst_n`` low for 16 cycles       from the third rising edge on, every control
                                     output is known, and ``m_axi_arvalid``,
                                     ``m_axi_rready``, ``m_axi_awvalid``,
                                     ``m_axi_wvalid``, ``m_axi_bready``,
                                     ``apb_pready`` and ``irq`` are low
   read of ID, setup phase in the    one to three wait states, the reset value, no
   first cycle with ``rst_n`` high   error
   read of every readable register   its reset value in the model, every bit of
                                     ``prdata`` known, no wait state, no error
   write and read back of every RW   the written value as the model reads it back
   register
   second reset of 8 cycles, write   the write is taken with one to three wait
   of IRQ_ENABLE in the first cycle  states and reads back, JOB_SIZE is back at its
                                     reset value
   64 idle cycles                    none beyond the rules below
   ================================  ==================================================

Out of reset every control output is checked on every rising edge to the
end of the run. No job is pushed, so ``m_axi_arvalid``, ``m_axi_awvalid``,
``m_axi_wvalid`` and ``irq`` must stay low, and from the third edge after
``rst_n`` rises ``m_axi_rready`` and ``m_axi_bready`` must be high. CTRL,
JOB_PUSH, CPL_POP, ERR_POP, IRQ_STATUS and WIN_DATA are not written, because
they start, end or clear work, and WIN_DATA is not read, because it is
write-only and the window banks are not reset.

The checks were tried once by hand on a copy of the large netlist with a
deliberate test bug: the asynchronous reset pin of the flip-flop
``u_regs.out_of_reset_q`` tied inactive. The run failed from the third edge
of reset on, with ``m_axi_rready``, ``m_axi_bready`` and ``apb_pready``
high in reset. The trial is not a make target.

The frame port checker cut the slot of its table of burst lengths from an
``int`` count with a size cast, which stays signed, so slots 8 to 15 were
negative indices in a four-state run. Its first gate-level run failed on
``m_axi_wlast`` at the ninth write burst, and a four-state run of the RTL
failed in the same way. In the simulator's two-state mode, which the test
runs use, a small example read such a slot in range, so no test had shown
the fault. The slot is now cut from an unsigned value, and both the
gate-level run and the four-state run of the RTL pass. This was a testbench
fault, and the design was not changed for it.

frame_top_tdm12 is the TDM case of the list. It runs a job of 12 slots
with a shuffled slot table, N_D = 32, three missing chirps and stalls of
15% on every AXI4 channel, so the TDM rotation turns every bin by the
phase of its slot. Its rows are compared with the model's word for word,
and its figures are checked against the targets of ``make test``. Words of
DDMA jobs pass the rotation unchanged, and no DDMA case is in the list.

The runs below were made on the netlists of commit 8179fcc, from runs 15
and 16 of ``make synth-frame`` and ``make synth-frame FRAME_BUILD=small``
(Harar-RSP Synthesis and Timing Sheet, section 7.4), then with
``make gate-reset gate-test`` and each ``GATE_BUILD``, the two builds at
the same time on one thread each. Run times are wall-clock, with
elaboration and the model's case and check included, on a machine loaded
well past its eight cores.

.. table:: Gate-level results of the frame processor

   ===============================  ===========  =========================  ========  ======
   Run                              Build        Netlist                    Run time  Result
   ===============================  ===========  =========================  ========  ======
   power-on                         frame_large  254,703 cells, 56,456 FF   19 s      pass
   frame_top_m16                    frame_large  same                       80 s      pass
   frame_top_regs                   frame_large  same                       45 s      pass
   frame_top_reset_between          frame_large  same                       50 s      pass
   frame_top_read_error             frame_large  same                       47 s      pass
   frame_top_write_error            frame_large  same                       39 s      pass
   frame_top_tdm12                  frame_large  same                       76 s      pass
   power-on                         frame_small  188,749 cells, 46,378 FF   13 s      pass
   frame_top_m16_small              frame_small  same                       46 s      pass
   frame_top_regs_small             frame_small  same                       24 s      pass
   frame_top_reset_between_small    frame_small  same                       40 s      pass
   frame_top_tdm12_small            frame_small  same                       66 s      pass
   ===============================  ===========  =========================  ========  ======

Both targets took 6.0 minutes for the large build and 3.2 minutes for the
small build. In the power-on run of both builds every control output but
``apb_pslverr`` read unknown before reset, and all were known and at their
reset values from the assertion of ``rst_n``, before the first clock edge.
The first access after each reset took two wait states. At the end of the
run ``m_axi_wdata`` (256 bits) and 27 bits of ``m_axi_araddr`` were still
unknown with their valids low, which AXI4 allows, and ``apb_prdata`` and
``m_axi_awaddr`` were known.

The same targets were run again on the netlists of commit 74e090a, from
runs 17 and 18 of ``make synth-frame`` and ``make synth-frame
FRAME_BUILD=small`` (Harar-RSP Synthesis and Timing Sheet, section 7.4).
In that commit the job sequencer takes the range processor's completion
and ``range_active`` through synchronizers and drives STATUS bit 3 of the
frame registers. Run times are wall-clock, as above, on a machine of eight
cores shared with other jobs. The results are listed below.

.. table:: Gate-level results of the frame processor, commit 74e090a

   ===============================  ===========  =========================  ========  ======
   Run                              Build        Netlist                    Run time  Result
   ===============================  ===========  =========================  ========  ======
   power-on                         frame_large  254,944 cells, 56,557 FF   3 s       pass
   frame_top_m16                    frame_large  same                       15 s      pass
   frame_top_regs                   frame_large  same                       8 s       pass
   frame_top_reset_between          frame_large  same                       16 s      pass
   frame_top_read_error             frame_large  same                       15 s      pass
   frame_top_write_error            frame_large  same                       11 s      pass
   frame_top_tdm12                  frame_large  same                       28 s      pass
   power-on                         frame_small  189,153 cells, 46,479 FF   2 s       pass
   frame_top_m16_small              frame_small  same                       8 s       pass
   frame_top_regs_small             frame_small  same                       5 s       pass
   frame_top_reset_between_small    frame_small  same                       8 s       pass
   frame_top_tdm12_small            frame_small  same                       17 s      pass
   ===============================  ===========  =========================  ========  ======

Every run passed.

Before the TDM case was added, both targets also passed with the earlier
list on the netlists of synthesis runs 13 and 14, which gave the figures
of runs 15 and 16. The TDM and DDMA cases below passed on those netlists in
one run each of ``make gate-test`` with ``GATE_TESTS`` naming them, made
while the case of the list was chosen. Only frame_top_tdm12 was put in the
list.

.. table:: Further gate-level runs of the frame processor, commit 8179fcc

   ===============================  ===========  ========  ======
   Run                              Build        Run time  Result
   ===============================  ===========  ========  ======
   frame_top_ddma8                  frame_large  48 s      pass
   frame_top_tdm12                  frame_large  86 s      pass
   frame_top_tdm3                   frame_large  89 s      pass
   frame_top_ddma8_small            frame_small  30 s      pass
   frame_top_tdm12_small            frame_small  66 s      pass
   frame_top_tdm3_small             frame_small  46 s      pass
   ===============================  ===========  ========  ======

The earlier list had also passed on the netlists of commit e5643e3, which
did not hold the TDM and DDMA units, and frame_top_m64 passed on that large
netlist in a run made before the list was settled.

The frame processor's runs check function only, as in section 6.3, on the
netlist of synthesis. No DDMA job and no job of the throughput cases runs
in the list, and DDMA jobs were run at gate level only in the runs of the
table above.

6.5 Release run
---------------

The runs below are the ``make gate`` step of one plain ``make pnr`` on a
clean clone of f6e7fd7, which ran both targets on the four builds at once
after the unit layouts. The netlists are those of ``make synth`` on the same
clone just before. The CI run went on the same machine of eight cpus at the
same time, so the run times are wall-clock on a loaded machine, with
elaboration and the model's case and check included. The results are
listed below.

.. table:: Gate-level results of make pnr (make gate), f6e7fd7

   ===============================  ===========  =========================  ========  ======
   Run                              Build        Netlist                    Run time  Result
   ===============================  ===========  =========================  ========  ======
   power-on                         small        465,193 cells, 106,831 FF  28 s      pass
   top_basic_small                  small        same                       114 s     pass
   top_input_wait                   small        same                       87 s      pass
   top_small_sizes                  small        same                       165 s     pass
   power-on                         large        850,952 cells, 169,883 FF  61 s      pass
   top_basic_large                  large        same                       724 s     pass
   top_reset                        large        same                       181 s     pass
   top_mem_errors                   large        same                       205 s     pass
   power-on                         frame_small  189,153 cells, 46,479 FF   6 s       pass
   frame_top_m16_small              frame_small  same                       27 s      pass
   frame_top_regs_small             frame_small  same                       15 s      pass
   frame_top_reset_between_small    frame_small  same                       23 s      pass
   frame_top_tdm12_small            frame_small  same                       48 s      pass
   power-on                         frame_large  254,944 cells, 56,557 FF   10 s      pass
   frame_top_m16                    frame_large  same                       48 s      pass
   frame_top_regs                   frame_large  same                       20 s      pass
   frame_top_reset_between          frame_large  same                       40 s      pass
   frame_top_read_error             frame_large  same                       38 s      pass
   frame_top_write_error            frame_large  same                       33 s      pass
   frame_top_tdm12                  frame_large  same                       93 s      pass
   ===============================  ===========  =========================  ========  ======

Every run passed, and ``make pnr`` exited with 0. In the power-on run of
both range builds every control output but ``apb_pslverr`` read unknown
before reset, ``frame_done_valid`` and ``active`` included, and all were
known and low from the assertion of ``rst_n``, before the first clock
edge. The first access after each reset took two wait states. At the end
of the run ``m_axi_wdata`` (256 bits) and ``m_axi_wlast`` were still
unknown with ``m_axi_wvalid`` low, which AXI4 allows, and
``frame_done_number`` was known.
