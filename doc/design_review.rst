.. ----------------------------------------------------------------------------
.. design_review.rst : plan review findings and their coverage
.. ----------------------------------------------------------------------------

=========================
Harar-RSP Design Review
=========================

:Release: 1.2

1 Method
========

The architecture plan was reviewed before design work by reviewers who had
only the customer's requirements and the plan. They worked concrete cases
through the plan and recomputed its budgets, and reported only faults they
could show with a failing case. A second review of the same plan added six
cases. The plan was fixed as stated below. The last column names the test,
assertion or run that covers each finding (test names are those of the test
plan), or says that none exists yet and why.

2 First Review
==============

The findings of the first review are listed below.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - Consecutive chirps with different N. The shorter block bypasses
       leading FFT stages and meets the longer block still in them.
     - high
     - A chirp whose N differs from the previous chirp's is read only after
       the previous chirp has left the range FFT (blocks in flight counted at
       the top level).
     - top_sizes, top_small_sizes; FFT checker assertion that a size change
       enters only an empty engine; fft unit tests with size changes.
   * - R2
     - The reference start phase stays in r(n), becomes c_0 and is
       integrated into a linear e(n), which shifts the spectrum.
     - high
     - The first unwrapped phase is subtracted with the nominal linear term.
       c_0 feeds the residual only and is never applied.
     - refmit_ref_review and refmit_ref_random (reference extractor unit
       tests); top_est_review (arbitrary start phases, near pi included,
       give the same E at the top level).
   * - R3
     - A long memory stall holds both coefficient banks, the estimator waits
       and later reference chirps are lost outside the stated loss point.
     - high
     - E is kept with the chirp in its chirp-buffer entry and copied into a
       back-end slot at read start. Dropped chirps take nothing and write
       nothing.
     - top_long_stall (drops accounted for, no input wait); top_overrun
       (a drop by overrun of the pool).
   * - R4
     - A profile changes S, K or basis bank and the first new fit is gated
       against a filter formed under the old basis.
     - medium
     - Tracking state is tagged with S, K and basis bank. A mismatch or a
       profile reset clears it.
     - top_est_review (changes of S, K and basis bank, RESET_FIT, no false
       gate rejection); est_tag (estimator unit test).
   * - R5
     - Mitigation settings change at a frame pulse while the previous
       frame's last chirp is still being repaired.
     - medium
     - Every back-end setting, mitigation included, is captured in the chirp
       record at open.
     - top_sizes (a profile change mid-frame reaches only later chirps);
       top_interference (mitigation settings from the chirp record).
   * - R6
     - The mitigation level starts at zero after reset, the first difference
       starts a burst that never ends.
     - high
     - The level starts from a programmed seed. Only samples 0 to S-1 feed
       detection. A burst ends after 128 samples.
     - refmit_mit_review and refmit_mit_stall (mitigation unit tests).
   * - R7
     - A block normalized to full scale is rotated by a twiddle or the
       deskew and overflows one component.
     - high
     - One guard bit at every engine and rotator input, and every rotation
       counted in the growth budget.
     - fft unit test (worst-case rotation vector); FFT and rotator checker
       overflow assertions in every test.
   * - R8
     - N = 2,048 with a narrow window output misses 70 dB SQNR.
     - high
     - The window output and the range FFT input are 29 bits, the range FFT
       grows to 41 bits and is rounded to the 32-bit output.
     - top_sqnr (figure in the README).
   * - R9
     - The deskew recurrence added D/N^2 per bin and produced half the
       quadratic phase.
     - high
     - Step 2D/N^2 per bin, with the restart at bin N/2 of phase D/4 and
       step -D(N-1)/N^2.
     - Deskew unit test against the closed form; top_basic_large,
       top_linearization.
   * - R10
     - A 0 dBFS burst on one channel sets the chirp exponent and lifts
       rounding noise above thermal noise.
     - high
     - Clipped samples are left out of the chirp peak, and the widened path
       of R8 keeps rounding noise low.
     - top_flags (clipped samples left out of the peak); top_robustness
       (bursts up to full scale on targets of 10 to 30 dB clean SNR, within
       1 dB); top_interference measures the loss of a 53 dB target, which
       misses its target and is listed in the known issues.
   * - R11
     - A time-shared conditioner fills an input FIFO during a burst of
       beats, and tready falls.
     - medium
     - Each conditioner handles a whole beat per clock, with no input FIFO.
     - top_throughput (input wait cycles); ingest checker (tready low only
       in reset).

3 Second Review
===============

The cases of the second review are listed below.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - S1
     - A steady strong tone starts a burst, the level freezes, and each
       reseed to the programmed seed starts the next burst, so a healthy
       channel stays zeroed.
     - high
     - A second running mean of the absolute difference keeps updating
       inside bursts (clipped samples left out), and the 128-sample limit
       reseeds the level from it.
     - refmit_mit_review (the steady-tone case).
   * - S2
     - A frame with more or fewer chirps than its descriptor's count writes
       past the buffer or never completes.
     - high
     - Chirps at or above COUNT are dropped with code OVER_COUNT. A frame
       ends at COUNT, at the next frame pulse or on disable, and completes
       after its writes, reporting missing chirps.
     - top_flags (a chirp over COUNT), top_mem_errors (ENABLE cleared
       mid-frame).
   * - S3
     - A uniformly long chirp closes at S beats, its extra beats read as
       stray, and LONG is never set.
     - medium
     - After the last stream reaches S beats the chirp stays open for
       CLOSE_GUARD cycles, longer than a sample period. Beats in the guard
       set LONG. A MISALIGNED reference is to reject the fit.
     - top_flags (uniformly long chirp); top_est_robust (SHORT, LONG and
       MISALIGNED references reject the fit and hold the last good one).
   * - S4
     - With the other mixer convention (f = +kT) the deskew doubles the
       residual video phase.
     - high
     - The beat-sign convention is stated, and DESKEW_CURVATURE is signed,
       negative for f = +kT.
     - top_linearization (f = -kT) and top_deskew_sign (f = +kT, negative
       curvature).
   * - S5
     - Profiles alternating S = N = 1,024 and 512 at the normal input rate
       drop chirps, because a full drain at every size change takes longer
       than a chirp pair lasts.
     - medium
     - Fixed by the third review's design: the drain became a fixed gap of
       3 (N1 - N2) advances and the two banks a sample pool with four
       chirp entries.
     - top_size_alternate (S = N = 1,024 and 512 alternating at the full
       rate), top_size_mix (2,048 and 256) and top_small_length_change
       (small build, three sizes in a frame). They drop chirps on the
       two-bank RTL and are listed as known failing.
   * - S6
     - Coasting on the last single-sample increment after a burst slips the
       unwrapped phase by 2 pi.
     - high
     - While coasting, the prediction advances by REF_PHASE_STEP plus a
       slowly averaged deviation of good increments.
     - refmit_ref_review (the case's numbers) and refmit_ref_wrap_burst;
       top_est_wrap_burst at the top level.

4 Third Review
==============

Two faults of the finished design (alternating chirp lengths dropped
chirps, case S5) changed the architecture: the chirp buffer became a pool of
two-sample words shared by cycle parity with four chirp entries, and the
drain before a size change became a fixed gap with every FFT engine passing
smaller blocks through its leading stages as a delay. The changed design was
reviewed before its RTL was written by a reviewer who had only the
requirements and the changed documents, and who worked cases through it and
recomputed its budgets with small models of the schedule. The findings are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - P1
     - Back-to-back 256-sample blocks put five block starts into the
       span-1,024 pass-through delay, but the engine rebuilt first, last and
       valid from one countdown each, so every chirp with N below N_MAX
       was corrupted.
     - high
     - Valid, first and the size travel as tag bits with every sample
       through every delay line, masked until the line has filled once
       after reset.
     - fft unit tests with back-to-back blocks of mixed sizes;
       top_size_alternate, top_size_mix.
   * - P2
     - Sequence 2,048, 256, 256. Eleven blocks of 256 are inside one
       engine at once against an eight-entry sideband queue, so blocks take
       another chirp's slot.
     - high
     - Sixteen-entry sideband queue in every engine, with an overflow
       assertion.
     - FFT checker assertion; top_size_mix.
   * - P3
     - A beat on every clock, S odd, close and open in one cycle. The
       flushed half pair takes the next chirp's write cycle and pairs back
       up.
     - low
     - A write queue of three pairs per stream, with an overflow
       assertion.
     - Chirp-buffer checker assertion; top_flag_storm (S = 1 chirps at
       the shortest spacing).
   * - P4
     - Chirps of 2,047, 1 and 2,047 samples fit the limit stated in
       samples but take 2,049 words.
     - low
     - The limit is stated in words, ceil(S / 2) a chirp.
     - Datasheet section 4.1.
   * - P5
     - Two budget figures were wrong (the 2,048 and 512 row, and the extra
       latency of small sizes).
     - low
     - Corrected.
     - Architecture section 4.3.
   * - P6
     - The DMA staging depth was not stated, and runs of refused writes
       with four beats of staging would stall the back end by 25%.
     - low
     - None needed. The DMA stages 64 beats per lane with its mark at 56,
       now stated.
     - top_size_alternate and top_size_mix with random memory stalls.

5 Fourth Review
===============

The estimator lost its rule that chirps with a basis close at least 172
cycles apart. Chirps are now triaged at the end of their reference, only
chirps with a chirp-buffer entry and a basis are decided, in chirp order,
and a chirp without a free accumulator buffer is held with the cause BUSY
(Harar-RSP Polynomial Estimator, sections 2.5, 3, 3.1 and 3.2). The changed
design was reviewed before its RTL was written by a reviewer who had only
the requirements and the design text, and who worked cases through it and
recomputed the latency bound with a small model of the sequencer's timing.
The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - E1
     - An accepted fit, then 20 chirps dropped for lack of an entry while
       the reference saturates. Dropped chirps were not decided at all, so
       the profile turned stale only after H decided rejections, about 40
       chirps late.
     - medium
     - A dropped chirp with a written bank counts as one held chirp of its
       profile. The count is taken by the profile's next chirp that enters
       the decision queue, in chirp order, and added to h before the
       rejection rule.
     - est_dropped (two dropped chirps and a rejection reach STALE at a
       hold limit of 3), est_spacing, est_beat_clock.
   * - E2
     - A host RESET_FIT written while two chirps of the profile wait for
       the sequencer cleared whichever was decided after the write, so the
       outcome depended on queueing.
     - medium
     - The reset is taken at ``timing_est_open`` by the profile's next
       chirp with an entry and a basis and travels with its settings. The
       datasheet states that a bank in use cannot be written, so a queued
       chirp is decided with the tables of its open.
     - est_tag and est_no_basis (resets between chirps). No test writes a
       reset while chirps of the profile are queued.
   * - E3
     - The design said the fill pointer moves when a buffer is closed,
       which could be read as cycle r of the decision, hundreds of cycles
       after the next chirp starts accumulating.
     - low
     - The text states that the pointer moves in cycle D and that the
       close, the clear and the next chirp's first residual meet in the
       accumulators in cycle D + 5. The RTL already did so.
     - est_back_to_back, est_condemned, est_beat_clock, and the checker's
       assertion that no residual enters a buffer waiting for a decision.
   * - E4
     - The design said the checker pairs a fit with the head of the
       decision queue, which is the next chirp while the sequencer sends
       the fit of the one before.
     - low
     - Text corrected. The sequencer latches the chirp at its start, and
       the checker pairs every fit with the oldest undecided chirp of its
       own list in open order.
     - fit_pairing_a in every estimator unit test.
   * - E5
     - A chirp whose only close flag was SHORT of stream 1 fell into no
       decision kind.
     - low
     - Fitted chirps are defined by having no close cause, and only the
       four flags of the cause table are causes. The RTL keeps only those.
     - Text only.
   * - E6
     - The design's cycle figures mixed values from before and after the
       extra register stage of the coefficient unit.
     - low
     - All figures are those after the stage (174 cycles a decision,
       696 after the reference end and 730 after the close at K = 7).
     - est_orders (longest decision 168 cycles at K = 7).

6 Frame Processor Plan
======================

The frame processor's plan was reviewed before its design work by one
reviewer who had only the requirements, the range processor's plan and
output layout, and the new plan. The findings below were fixed in the plan
before the interface datasheet was written. The last column names the
test or run that covers each one.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - F1
     - A plain job with 16 channels at I = 16,400 sums to 4.3e9 in a 32-bit
       power word, which wraps. Rows on different exponents cannot be
       compared.
     - high
     - A power word with an exponent and a mantissa that cannot overflow at
       any legal V, its scale stated against the row exponent.
     - frame_top_power_full and frame_top_power_full_small (full-scale
       cells in every channel, sums past 2^64), cell_large and cell_small.
   * - F2
     - Padded jobs (M = 33, N_D = 64) need more FFT time than their frame,
       so "every job within its frame" cannot hold.
     - high
     - The job cost is the host's budget, and the targets are named jobs.
     - frame_top_throughput (273,506 of 439,910 cycles),
       frame_top_throughput_queue, frame_top_short_bursts.
   * - F3
     - Chirps of two lengths with the same BIN_FIRST both cover the job's
       bins, so one Doppler FFT mixes two range scales.
     - high
     - The job names profile, LOG2N, S and BIN_FIRST, and a chirp is used
       only when its header equals them.
     - frame_top_missing (N changed, S alone changed, profile and
       BIN_FIRST changed), frame_job.
   * - F4
     - A bin offset of 2 reads 16 beats where the bins span 17.
     - high
     - The offset must be a multiple of 4, or the job is rejected.
     - frame_top_offset_reject, frame_top_illegal, frame_job.
   * - F5
     - ``hrs_top`` reset alone restarts its frame numbers at 0, and a WAIT
       job for frame 0 starts at once on a cube still being written.
     - high
     - LAST_FRAME has a valid bit cleared by either block's reset, WAIT
       jobs start only on a valid number, and the host can flush.
     - frame_top_range_active, frame_top_reset_between, frame_top_wait,
       frame_top_flush, system_basic_small and system_basic_large.
   * - F6
     - The next job's header pass overlaps the previous job's last tile,
       and one shared chirp table lets stale tile data enter the FFT.
     - medium
     - One chirp table per job in flight.
     - frame_top_missing (second job's header pass over the first one's
       tiles), frame_top_two_jobs, frame_ctrl.
   * - F7
     - The DDMA band of a cell has no field.
     - medium
     - The band is written in the power word.
     - The field's place (bits 3:0, zero in plain mode) is checked byte for
       byte in every power row of the frame cases. The band choice comes
       with DDMA, which is not built, so no case covers it yet.
   * - F8
     - 16-bit cells leave about 71 dB for one target at N_D = 512.
     - medium
     - Cells are written as 32-bit I and Q on the row exponent.
     - frame_top_sqnr (103.05 dB against the float64 model).

7 Frame Processor Datasheet
===========================

The interface datasheet and unit boundaries of the frame processor were
reviewed before their RTL was written by one reviewer who had only the
requirements, the plan and its findings, and the new design text. The
reviewer worked each case by hand. The datasheet was changed as stated
below before the RTL was written. Finding D14 was found after the RTL was
written, and its mend changes the RTL and the datasheet.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - D1
     - The range processor's header had no PEAK_BITS and ``hrs_top`` no
       completion ports, so a cube of release 1.0 aligns to L = 0 and wraps
       the tile word.
     - high
     - PEAK_BITS in header word 13 and the three ports added to
       ``hrs_top``. The aligned word saturates, so a wrong PEAK_BITS cannot
       wrap it.
     - ctrl_dma_large and ctrl_dma_small (word 13), every top-level case
       of the range processor (word 13 in the memory image, the strobe),
       system_basic_small and system_basic_large, turn_large (edge values
       and saturation).
   * - D2
     - E_f follows the strongest kept bin of the chirp, not the job's bins,
       so a job far below a near reflector keeps fewer bits.
     - high
     - The tile word is widened to 24 bits (22 bits of alignment), and the
       limit is stated in the datasheet's numerics.
     - frame_top_sqnr for the widened path, frame_top_near_reflector for
       reflectors 40 dB and 60 dB above the job's bins.
   * - D3
     - A job with N_D = 16 follows one with N_D = 512 with no gap, and the
       FFT's blocks collide.
     - high
     - The corner turn waits N1 - N2 idle advances before the first block
       of a smaller size.
     - frame_top_size_mix, turn_large, the corner turn checker's gap rule.
   * - D4
     - A job whose chirps are all missing issues no read, so its tiles never
       complete and the block hangs.
     - high
     - A tile with no reads is complete when issued.
     - frame_top_all_missing, axi_fetch_large.
   * - D5
     - With a 19-bit tile word the rounding floor reaches the thermal noise
       of a full-scale scene.
     - medium
     - The tile word is 24 bits.
     - frame_top_sqnr, frame_top_thermal (thermal noise in every channel
       under a full-scale tone).
   * - D6
     - A rejected job's record is pushed ahead of a running job's, and two
       records can meet on one push.
     - medium
     - Records follow the order in which jobs finish, the done job first
       in a shared cycle.
     - frame_top_order, frame_job.
   * - D7
     - A range frame with a write error leaves stale bins under a correct
       header.
     - medium
     - None in the RTL. The datasheet states the limit and the host's rule.
     - Text only.
   * - D8
     - A MISSING and a REJECT record meet on the job sequencer's one port,
       and CPL_OVF's place among the records is not stated.
     - low
     - A stated order (CPL_OVF, job, fetch, writer), and the job sequencer
       gives its records one at a time.
     - frame_regs (four sources in one cycle), frame_top_log_full.
   * - D9
     - 131,072 error bursts wrap the 16-bit READ_ERRORS.
     - low
     - Both error counts saturate.
     - frame_job (saturation at 65,535).
   * - D10
     - An interrupt event meets the write that clears its bit.
     - low
     - The event leaves the bit set.
     - frame_regs.
   * - D11
     - A completion lost to a full queue may leave its window bank claimed.
     - low
     - The bank is freed whether or not the record is kept.
     - frame_top_cpl_full (STATUS and a window write after the lost
       completion), frame_ctrl.
   * - D12
     - The datasheet allowed outputs combinational from inputs on AXI4.
     - low
     - Every AXI4 output comes from a flip-flop.
     - Read in the RTL of the cube fetch (address through a skid buffer)
       and the cube writer. make synth-frame fails on any path from an
       input to these outputs, in both builds.
   * - D13
     - B up to 128 does not fit the 4-bit band field, and cause bit 6 was
       not in the datasheet.
     - low
     - LOG2B is limited to 4 and the SLOTS cause is listed.
     - frame_job, frame_top_illegal.
   * - D14
     - ``hrs_top``'s ``rst_n`` is asserted asynchronously, so ``active``,
       ``frame_done_valid`` and ``frame_done_number`` change without a
       clock edge, and the frame processor sampled them with no
       synchronizer. A range reset inside the setup and hold window of the
       edge that presents frame 16's completion, with LAST_FRAME = 15 valid,
       can leave each bit of LAST_FRAME at 15, 16 or 0 (31, for example)
       with the valid bit set, and a WAIT job for frame 20 then starts on a
       cube never written.
     - high
     - ``range_active`` passes a two-flop synchronizer cleared by the frame
       processor's reset, and only the synchronized copy is read (STATUS
       bit 3 too). The strobe and number pass three register stages and are
       taken three cycles after the strobe only while the synchronized copy
       is high. Its low clears the valid bit and wins over a completion.
     - Cannot fail in zero-delay simulation before the mend, because the
       simulator samples the reset on one side of the edge. Shown by the
       structure (the synchronizer and the delayed, synchronously enabled
       take of the completion) and by frame_job and frame_job_small, which
       drive the corrupted sample (a completion of 31 at the edge of a range
       reset) and fail on the RTL before the mend. Section 10 gives the
       review of the mend. system_range_reset_done_small and _large (reset in the
       strobe's cycle) and system_range_reset_near_small and _large (one
       and two cycles after a strobe) check the rule at the ports.

8 TDM and DDMA Design
=====================

The datasheet and unit design of the TDM and DDMA modes were reviewed before
their RTL was written by one reviewer who had only the requirements and the
changed design text. The reviewer worked concrete jobs through it by hand (a
TDM job of T = 3 with a shuffled slot table, DDMA rows of B = 8 that follow
each other without a gap, jobs of each mode back to back, and jobs with T
outside 1 to 12). The design was changed as stated below before the RTL was
written.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - T1
     - Two DDMA rows follow each other with no gap. The second row starts
       to sum its bin powers P[m] into the accumulator while the band choice
       of the first row still reads its P[m], so the first row's cells take
       bands chosen from a mix of both rows.
     - high
     - The powers P[m] and the BAND of every cell are kept with the row's
       half of the cell buffer until that half is read. A half is complete
       when its band choice and its power row are done.
     - cell_modes_large and cell_modes_small (DDMA rows back to back against
       the unit reference), cell_modes_stall_large and
       cell_modes_stall_small, frame_top_ddma16 (two DDMA jobs pushed back
       to back, band choice equal to the model on every cell).
   * - T2
     - A TDM row with a shuffled slot table has T x C / P blocks, and its
       first block carries the virtual group SLOT_TX[0] x C / P, not 0. A
       cell buffer that opens a row on vgroup 0 opens it in the middle and
       splits the row across two halves.
     - high
     - Rows are framed by ``row_first`` (slot 0, group 0) and ``row_last``
       (slot T - 1, last group) of the sideband, never by the channel group.
     - turn_large_modes and turn_small_modes (row flags and block order in
       the corner turn checker), cell_modes_large and cell_modes_small,
       frame_top_tdm3 and frame_top_tdm12 (shuffled slot tables, bit for
       bit with the model).
   * - T3
     - Where two runs of empty bands nearly tie, a float64 sum can choose
       another band than the exact sum of the RTL, which moves whole words
       and makes the float64 SQNR of a DDMA job measure the decision rather
       than the data path.
     - medium
     - The float64 model of a DDMA job takes BAND from the exact sums and
       computes the words in float64.
     - frame_top_ddma_sqnr and frame_top_ddma_sqnr_small (SQNR against the
       float64 model), test_frame_model (band choice on worked rows with
       ties).
   * - T4
     - The rotation was drawn for every mode, so a plain or DDMA job with a
       nonzero T field would rotate its words.
     - medium
     - The rotation reads the job's MODE and rotates only a TDM job's words.
       Plain and DDMA words pass unchanged with the same latency.
     - rotate_large and rotate_small (exact pass-through of plain and DDMA
       words), frame_top_mode_change (plain, TDM, DDMA and plain jobs back
       to back, bit for bit with the model).
   * - T5
     - A TDM job with T outside 1 to 12 had no stated CHIRPS result, since
       M / T is undefined, and WORDS did not say which T forms V_FFT.
     - low
     - A TDM job with T outside 1 to 12 sets CHIRPS only when M = 0, and
       WORDS takes V_FFT = T x C with T as written (0 to 15).
     - frame_job and frame_job_small (against the unit reference of the
       checks), frame_top_mode_reject and frame_top_mode_reject_small.

9 Back-End Slot Release
=======================

The change that makes bin selection take each block's span at the block's
first beat, with the release rule of the back-end slots, was reviewed before
its RTL was written by one reviewer who had the changed design text. The
reviewer worked chirps whose span ends early in the last block, spans that
start at bin 0, blocks of different N back to back under a stall, and empty
spans through it. The design was changed as stated below.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - B1
     - A chirp with an empty span (BIN_COUNT 0, or BIN_FIRST left at or
       above N by a smaller LOG2N) has no kept bin, so its header is never
       issued and its slot never freed, or with unsigned bounds every bin
       is kept.
     - high
     - No change. The register file refuses a PROF_SIZE write whose LOG2N
       leaves the profile's BIN_FIRST at or above N and a PROF_BINS write
       whose count is zero or whose BIN_FIRST is at or above the profile's
       N, and the frame pulse copies a whole shadow profile, which always
       holds a span of four bins at least (Harar-RSP Interface Datasheet,
       section 6.3). The bounds of bin selection stay signed, so an empty
       span keeps no bin in the unit.
     - ctrl_regs (refused count 0, BIN_FIRST at N and LOG2N shrink);
       dsp_bin_select_large (empty spans in the unit).
   * - B2
     - If the held span loaded at another stage than the compare, or
       without ``be_en``, a span starting at bin 0 would judge bin 0 with
       the previous block's span, and a stall with the next block's first
       beat waiting would judge the previous block's last bin with the
       next span.
     - medium
     - The stage-1 bound registers load only when a valid first beat is
       accepted, and the second stage compares with them, so the first beat
       is judged with the table value read on it and later beats with the
       held value.
     - dsp_bin_select_rewrite_large and dsp_bin_select_rewrite_small (span
       from bin 0, stalls on a first beat and behind a last beat required);
       top_slot_tail and top_slot_tail_small (the slot reloaded under the
       tail of the last block); bin selection checker assertions
       span_held_a and span_of_first_beat_a.
   * - B3
     - A unit that writes a per-slot table on a discarded tail beat, or a
       write response that looks up the slot, would reach the next chirp of
       the slot.
     - medium
     - No unit reads or writes a slot or a per-slot table for a chirp after
       its header is accepted (Harar-RSP Architecture, section 4.4, argues
       it unit by unit), and write responses use the frame index, chirp and
       address carried with each burst.
     - The audit of the RTL readers and writers in Harar-RSP Architecture,
       section 4.4; top checker assertion slot_read_held_a (every reading
       beat finds its slot held and of its fit) on every top-level case;
       top_slot_tail and top_slot_tail_small (fit identity of every header,
       memory image against the model).

10 Range Completion Crossing
============================

A range processor reset asserted inside the setup and hold window of a
clock edge could leave LAST_FRAME holding a mix of two frame numbers with
its valid bit set, so a WAIT job could start on a cube that was never
written. The crossing of the range processor's completion into the job
sequencer was redesigned, and the changed design was reviewed before its
RTL was written by a reviewer who had only the requirements and the
changed design text, and who worked cases through it edge by edge. The
findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 30 25

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - X1
     - The design cut every path from ``range_active``, so neither the skew
       between its fall and the clear of the completion outputs nor the
       hold at its rise was timed. A range ``rst_n`` pulse about as long as
       the reset tree's delay lets the synchronizer's first flop take 1 at
       the edge after a corrupted sample, which then leaves the third stage
       with the synchronized ``range_active`` high and is taken.
     - high
     - ``range_active`` is not cut. Its rise leaves the range processor's
       reset synchronizer on the clock, so it keeps the ordinary input
       delays, and its asynchronous fall reaches only the synchronizer.
       ``active`` is the root of the range processor's reset tree, so it
       falls no later than the completion outputs change and stays low
       until the second edge after that block's ``rst_n`` rises. The
       Interface Datasheet, section 9, states this order as a property of
       ``hrs_top``. The suggested second cycle of qualification was not
       taken, because the order makes it unnecessary.
     - frame_job and frame_job_small (a completion of 31 at an edge with
       ``range_active`` high and low from the next cycle: no start, valid
       bit clear, LAST_FRAME not 31), the job sequencer checker's model of
       the crossing. The skew at the ports is not simulated, because the
       testbenches drive the ports on clock edges.
   * - X2
     - The frame processor's datasheet still gave the old rules (LAST_FRAME
       set at the end of the strobe's cycle, ``range_active`` low in that
       cycle winning, STATUS bit 3 reading the port), from which the tests
       and the model are written.
     - medium
     - The Frame Processor Interface Datasheet gives the cycles exactly in
       sections 2.3, 6.2 and 9: LAST_FRAME set at the end of t + 3 and a
       job started in t + 4, the valid bit cleared at the end of t + 2
       after a fall in t (t + 3 for a fall in the window), a strobe in t - 1
       dropped and one in t - 2 taken, and STATUS bit 3 two cycles late and
       0 in the first two cycles after reset.
     - frame_job and frame_job_small (start in t + 4, clear at the end of
       t + 2, strobes two, one and no cycles before a fall, STATUS bit 3
       after reset and after a fall), frame_ctrl (STATUS reads after reset
       and around ``range_active`` edges), frame_top_range_active and
       frame_top_range_active_small. A fall inside the window is not
       simulated, and the top-level model keeps its strobes clear of the
       crossing.
   * - X3
     - The first completion stage was a plain register that could go
       metastable, and no rule kept other logic from reading the strobe or
       the number before it.
     - medium
     - The strobe and the number pass the same two-stage synchronizer
       wrapper as ``range_active``, with every flop cleared by the frame
       processor's reset. The third stage and the take sit in the job
       sequencer, and nothing else reads the three ports.
     - frame_job and frame_job_small, the checker's rule that the third
       stage holds the strobe and number of three cycles before.
   * - X4
     - The valid bits of the second and third stages had no reset.
     - low
     - Every stage's valid bit is cleared by the frame processor's reset.
     - frame_job and frame_job_small, with the checker's stage rule from
       the first cycle after reset. The gate-level reset run of the frame
       processor is a release step and was not run for this change.
