.. ----------------------------------------------------------------------------
.. verification.rst : verification method, tests, mutants, coverage, proofs
.. ----------------------------------------------------------------------------

=================================
Harar-RSP Verification Sheet
=================================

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
reference samples at the extractor to the order of their own chirp.

The hardest units also have testbenches of their own, in ``dv/unit``, whose
expected values come from Python implementations of the specification or
from SciPy, never from the design.

2 Tests
=======

The tests declared for ``make test`` are summarized below. Each runs on
both simulators with its fixed seed. The test plan (Harar-RSP Test Plan)
maps every feature and corner case to its test.

==================  =====  ====================================================
group               tests  scope
==================  =====  ====================================================
top-level cases     15     both builds, end to end against the model, with the
                           measured figures of the README
front end           2      conditioner bit-exact, every chirp flag case
FFT engine          8      every size, both directions, both modes
rotation units      10     sine and cosine, compensator, deskew, window, bins
control             4      registers, queues, output DMA with memory stalls
mitigation and      8      review cases, wrap with a burst, saturation, SNR
reference
estimator           9      fits, every rejection cause, stale, tags, fit
                           identity across its wrap, banks without a basis
primitives          3      FIFO, skid, every RAM tiling
==================  =====  ====================================================

Two top-level cases are known failing on a figure of merit and are listed
with their reasons in ``dv/known_failing.txt``: they run, and their failure
does not fail ``make test``. The top-level model does not cover the
estimator yet. The eight top-level cases run since the estimator joined
``hrs_top`` match it in every bin but differ in the header's fit words and
in the estimator's error records, so they fail until the model covers the
estimator. They are not listed as known failing.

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
once, and lines already in the table are left out of later draws.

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
   drop a term of an add        ``a + b`` becomes ``a``
   swap ``+`` and ``-``         ``a + b`` becomes ``a - b``
   stuck at 0 or 1              the right-hand side becomes ``'0`` or ``'1``
   swap two mux inputs          ``s ? a : b`` becomes ``s ? b : a``
   ===========================  =============================================

Rows are appended to ``dv/mutants.tsv`` and never rewritten. The table holds
the columns id, unit, file, line, old text, new text and the test that should
catch the fault.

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

The mutants of the units whose own tests pass run in CI (``make mutants``).
Of the 30 rows, 29 are killed by their tests and M0001 is waived in
``dv/mutants_waived.tsv``. M0001 swaps the two implementations of the FFT tag
delay, which give the same outputs for blocks of at least 256 contiguous
samples. The waiver rests on that reasoning, and no equivalence proof was
run. Two rows, M0017 and M0019, left the table when their lines moved into
``hrs_phase_rotate``, and M0031 and M0032 were drawn in their place.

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
there fails here too.

The requirement is 90 % of the lines and 90 % of the branch arms, each
counted on its own, with every test plan cover point hit. A branch arm is
every arm of an ``if``, ``case`` or ``?:``, the implied ``else`` included.
Lines left out are listed in ``dv/coverage_exclusions.txt``, each with its
reason, and the report lists every exclusion with the points it removed. The
target fails when a figure is under 90 %, when a cover point is missed, when
a run leaves no coverage file, when a design file has no coverage point, or
when an exclusion matches nothing. Cover points count only hits under the
top-level testbench ``hrs_tb_top``, while lines and branches count every
test.

The figures below were measured by ``make coverage`` over 57 tests, before
the estimator and the extractor joined ``hrs_top``, and were not measured
again since. Two of the runs are known failing on a figure of merit
(top_linearization_wide and top_interference). They finish their simulation
and are merged.

.. table:: Coverage of the design

   ======================  ===============  ==========  ========
   Measure                 Hit / total      Measured    Target
   ======================  ===============  ==========  ========
   lines                   3136 / 3171      98.9 %      90 %
   branch arms             1346 / 1367      98.5 %      90 %
   test plan cover points  13 / 18          72 %        18 / 18
   ======================  ===============  ==========  ========

The least-covered files are listed in the table below, lines and branch arms
taken together.

.. table:: Least-covered files

   ============================  ==========  ==========  ==========
   File                          Lines       Branches    Together
   ============================  ==========  ==========  ==========
   ``hrs_condition.sv``          91.7 %      88.9 %      90.9 %
   ``hrs_cordic_vec.sv``         100.0 %     75.0 %      93.1 %
   ``hrs_mit_repair.sv``         92.6 %      97.1 %      94.0 %
   ``hrs_chirp_buffer.sv``       95.3 %      93.8 %      94.9 %
   ``hrs_est_coef.sv``           96.6 %      94.7 %      96.1 %
   ``hrs_chirp_timing.sv``       100.0 %     96.7 %      99.2 %
   ``hrs_mit_detect.sv``         100.0 %     98.8 %      99.6 %
   ``hrs_est_decide.sv``         100.0 %     99.0 %      99.7 %
   ``hrs_bin_select.sv``         100.0 %     100.0 %     100.0 %
   ``hrs_chirp_records.sv``      100.0 %     100.0 %     100.0 %
   ============================  ==========  ==========  ==========

The cover points of the test plan that were not met are given in the table
below. The beat held by ``tready`` low is counted as met because it was never
hit, as the plan requires.

.. table:: Cover points not met

   =============================================  ==========================================
   Cover point                                    Statement with no hit
   =============================================  ==========================================
   S = 1, S = N and S < N                         ``samples_one_c`` (no case uses S = 1)
   each error code in the log                     ``log_fit_reject_c``, ``log_stale_c``,
                                                  ``log_input_wait_c``
   eight bursts outstanding                       ``outstanding_full_c``
   reset while ``bvalid`` waits and during an     ``c_reset_bvalid_waiting``,
   APB access                                     ``c_reset_in_access``
   an event beside a W1C clear                    ``event_beside_clear_c``
   =============================================  ==========================================

FIT_REJECT and STALE needed the estimator, which was not in ``hrs_top``
then. INPUT_WAIT needs a beat held by ``tready``, which the block never does.

The target therefore fails on the missed cover points. Toggle and
expression coverage were not collected, and the simulator used by
``make test`` alongside Verilator counts no coverage. Verilator places points
only in code that a test elaborates, so a generate branch that no build
selects is absent from the figure rather than counted as missed.

5 Formal
========

The FIFO, the skid buffer and the chirp buffer's bank and slot control are
proved with SymbiYosys at small sizes. Each unit has a wrapper in
``dv/formal/`` (``hrs_<unit>_formal.sv``) that instantiates it, drives its
inputs from free signals or from a small model of its neighbours, and states
every property as a clocked assertion of one expression. The wrappers hold no
assumption. Reset is asserted in the first cycle only.

``make formal`` runs every task of every ``.sby`` file in ``dv/formal/`` and
prints one line per property with its result, its bound and the engine. A
failed, undecided or timed-out proof fails the target, and each task is
stopped after 1,800 s. The target is not part of CI.

Order, loss and duplication are proved by following one word. A free input
picks one accepted word, the wrapper keeps its value and counts down the words
ahead of it, and the word popped when the count reaches zero must be the kept
word. The pick is free, so the property holds for every word. The chirp
buffer is driven by a model of chirp timing (a request closes the open chirp
and opens the next, which is dropped when no bank is free), beat tags delayed
by the conditioner latency, and a DMA that releases a slot only after the last
block of its chirp has left the read side. Its RAMs are cut, so their read
data is free and the proofs cover control only.

The tasks are listed in the table below. Every property was proved by
``abc pdr`` without a bound, and the last ``make formal`` passed all 110
property runs.

.. table:: Formal tasks

   =====================  ==================================  ==========  =========  ======
   Task                   Unit and size                       Engine      Bound      Result
   =====================  ==================================  ==========  =========  ======
   fifo_flops_4           hrs_fifo, DEPTH 4, WIDTH 8          abc pdr     unbounded  pass
   fifo_flops_5           hrs_fifo, DEPTH 5, WIDTH 8          abc pdr     unbounded  pass
   fifo_ram_16            hrs_fifo on RAM, DEPTH 16,          abc pdr     unbounded  pass
                          WIDTH 257, control only
   fifo_ram_16_bit<b>     as above, data bit b compared       abc pdr     unbounded  pass
                          (b = 0, 46, 92, 138, 184, 230)
   skid_width_8           hrs_skid, WIDTH 8                   abc pdr     unbounded  pass
   chirp_buffer_small_8   hrs_chirp_buffer, 4 channels,       abc pdr     unbounded  pass
                          1 stream, 1 lane, LOG2_NMAX 8
   =====================  ==================================  ==========  =========  ======

The properties and their concurrent twins in the bound checkers are listed in
the table below. The twins run in every simulation that elaborates the unit.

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
   ===========================  =================================================  ==========================

The last two properties name the wrapper's release model, so they have no
twin. They serve as lemmas, and without them ``cbuf_block_slot_valid_a`` was
still undecided after 320 s. Note that the FIFO on RAM reads its words through
the register-file models, which sit behind ```ifndef SYNTHESIS``, so the
sources are read with ``--no-synthesis-define``.

The following was not proved:

- The output DMA's burst rules (AWLEN at most 15, no 4 KB crossing, at most
  eight bursts outstanding, WLAST on the last beat) and the register unit's
  descriptor, completion and error-log queues have no formal task yet. Their
  checkers cover them in simulation only.
- The data compare of the FIFO on RAM takes one bit per task, one in each
  register-file column. A proof of seven bits at once with ``abc pdr`` was
  still open after 2 minutes, and a bounded run with ``smtbmc`` reached 18
  cycles in 8 minutes. A fault that moves data between bits of one column is
  therefore not covered.
- Progress of the chirp buffer (a closed chirp starts its read within a bound)
  is not stated, and its data path and RAM contents are outside the proofs.
- The proofs run at the sizes in the task table only, and the large build is
  not proved.
