.. ----------------------------------------------------------------------------
.. frame_testplan.rst : verification plan of the frame processor
.. ----------------------------------------------------------------------------

====================================
Harar-RSP Frame Processor Test Plan
====================================

:Release: 1.2

1 Method
========

The frame processor is verified at the top level against the bit-exact
Python model of the Frame Processor Interface Datasheet (``hrsmodel``,
frame modules). The case generator writes a range cube in the range
processor's layout, the host program and the memory behaviour of each case.
The testbench runs it on ``hrs_frame_top`` in the simulator named sim and in
Verilator, and the checker compares every row, power row, register read,
completion record and error record with the model, and measures the
figures of merit. The model and the cases were written from the datasheet
without reading the RTL. The case format and the generator are described
in ``dv/frame/README.rst``.

The port checker bound to ``hrs_frame_top`` judges the AXI4 read and write
rules, the APB4 rules and the reset rules at the ports in every case. The
bound checkers of the units judge their queues, the tile-half and
row-half ownership, the exactly-once reading of every tile word and the
rows that never mix two jobs. The unit testbenches of ``dv/unit/frame``
and the Doppler cases of ``dv/unit/fft`` cover each unit in more depth and
are listed in the units' design documents.

2 Cases
=======

The top-level cases are listed below. Each runs on the large build, and on
the small build under the same name with ``_small`` added, from seed 1 in
both simulators, except the three plain throughput cases, which run on the
large build only.

==============================  =========================================================
case                            what it judges
==============================  =========================================================
frame_top_regs                  reset values, access types, refused and unmapped accesses
frame_top_m16 to _m512          plain jobs at M = 16, 32, 64, 128 and 512, other first bins
frame_top_r1, _rows_max         R = 1 and R = 2,048
frame_top_two_jobs              two jobs in flight, both window banks
frame_top_sqnr                  SQNR against the float64 model, a Doppler tone in its bin
frame_top_power_full            full-scale cells in every channel, power past 2^32
frame_top_near_reflector        SQNR of jobs 40 dB and 60 dB below a reflector in a kept
                                bin outside their bins, chirp exponents spread by 8
frame_top_thermal               SQNR of a full-scale tone over complex Gaussian noise in
                                every channel, and of the rows that hold only the noise
frame_top_missing               every missing-chirp condition, chirp-length changes (N
                                changed, S alone changed), an overlapping header pass
frame_top_all_missing           every chirp missing, zero rows and no tile read
frame_top_illegal               every rejection cause with no memory access
frame_top_offset_reject         an offset not a multiple of 4 rejected
frame_top_read_error            read error responses on a header and a tile burst
frame_top_write_error           write error responses on a row and a power row
frame_top_job_queue_full        a job pushed into a full queue
frame_top_cpl_full              a completion into a full queue
frame_top_flush                 a flush of queued WAIT jobs
frame_top_order                 completion order of rejected, flushed and done jobs
frame_top_wait                  WAIT jobs started before and after they are queued, and
                                across the frame-number wrap
frame_top_range_active          the range processor reset alone while a WAIT job waits
frame_top_window_busy           window writes against the bank in use
frame_top_reset_read            reset in a read burst, the job again after it
frame_top_reset_write           reset in a write burst, the job again after it
frame_top_reset_between         reset between jobs, an access in the first cycle after it
frame_top_size_mix              N_D 512, 16, 128 and 32 back to back (the FFT size gap)
frame_top_wrap                  addresses that wrap at 2^32
frame_top_log_full              a full error log and a lost record
frame_top_random                random jobs, errors and stalls on seeds 1 to 3
frame_top_throughput            the throughput job within 439,910 cycles (large)
frame_top_throughput_queue      four throughput jobs back to back (large)
frame_top_short_bursts          M = 512, R = 64 at a read latency of 100 cycles (large)
frame_top_tdm1                  TDM at T = 1 with M_s = 40 on N_D = 64, so that every
                                block ends in 24 padded samples
frame_top_tdm3, _tdm12          TDM at T = 3 and T = 12 on the largest legal N_D, moving
                                targets, a slot table not the identity, missing chirps in
                                one slot, slot phases and the virtual array's phase step
frame_top_ddma8, _ddma16        DDMA at T = 4, B = 8 (W = 8) and T = 12, B = 16 (W = 4, 1),
                                targets over the whole Doppler range, two targets in one
                                range bin, noise-only and zero rows (band ties)
frame_top_ddma_tie              the band tie rule on zero rows, on rows of equal nonzero
                                power in every band and on a job whose chirps are all
                                missing, at E = 4, 4, 1 and 2
frame_top_tdm_sqnr, _ddma_sqnr  SQNR against the float64 model in TDM and DDMA mode
frame_top_mode_reject           every TDM and DDMA rejection cause with no memory access,
                                then slot entries past T - 1 and a plain job's ignored T,
                                LOG2B and slot table
frame_top_mode_change           plain, TDM, DDMA and plain jobs queued at once on other
                                N_D, T, B, slot tables and banks, each starting while the
                                one ahead drains, so that no row mixes two jobs' settings
frame_top_tdm_throughput        the TDM budget job within 879,821 cycles
frame_top_ddma_throughput       the DDMA budget job within 439,910 cycles
system_basic_small, _large      ``hrs_top`` and ``hrs_frame_top`` on one memory, WAIT jobs
                                started by the completion strobe, against the chained
                                model
system_tdm_small, _large        the same with TDM frames from the range processor and TDM
                                jobs on them
system_range_reset_done_small,  the range processor reset alone in the cycle of a
_large                          completion strobe: the strobe is lost, LAST_FRAME keeps
                                its number with the valid bit clear, STATUS bit 3 follows
                                the reset, every other register holds, a WAIT job for a
                                frame not yet reached never starts and is flushed, and
                                the range processor numbers its frames from 0 again
system_range_reset_near_small,  range resets one cycle after a strobe and one before the
_large                          next record is pushed (the strobe is lost under the
                                three-cycle take), and two cycles after a strobe (taken),
                                on strobes one and two cycles apart
==============================  =========================================================

3 Targets
=========

The figures the cases measure are listed below with their targets. The
README gives their values.

==========================================  =============================  ==============
figure                                      case                           target
==========================================  =============================  ==============
cycles from the job's start to completion   frame_top_throughput           439,910
the same, TDM budget job                    frame_top_tdm_throughput       879,821
the same, DDMA budget job                   frame_top_ddma_throughput      439,910
jobs started while the one ahead drains     frame_top_mode_change          3 of 3
jobs queued at each push, four jobs         frame_top_throughput_queue     below 4
SQNR against the float64 model              frame_top_sqnr                 70 dB
SQNR against the float64 model, TDM         frame_top_tdm_sqnr             70 dB
SQNR against the float64 model, DDMA        frame_top_ddma_sqnr            70 dB
SQNR, reflector 40 dB and 60 dB above       frame_top_near_reflector       70 dB
SQNR, full-scale tone over thermal noise    frame_top_thermal              70 dB
SQNR of the rows holding only noise         frame_top_thermal              reported
words of the target cells against the       frame_top_tdm3, _tdm12,        70 dB
float64 model, TDM slots and DDMA codes     _tdm_sqnr, _ddma8, _ddma16,
                                            _ddma_sqnr, _ddma_tie
phase step across the virtual array         frame_top_tdm3, _tdm12,        3.2e-4 rad
against the target's angle                  _tdm_sqnr, _ddma16,
                                            _ddma_sqnr, _ddma_tie
DDMA cells at the model's BAND              frame_top_ddma8, _ddma16,      every cell
                                            _ddma_sqnr, _ddma_tie
cells of tie rows at BAND = E               frame_top_ddma_tie             every cell
==========================================  =============================  ==============

4 Cover Points
==============

The events below should each be seen at least once over the frame
processor's top-level cases, and ``make coverage`` counts them under the
frame testbench. Events that must meet in one cycle cannot be timed from a
case's program. The unit tests frame_regs and frame_ctrl place them: a job
push in the cycle of a start on a full queue, a record in the cycle of a
pop, an interrupt event in the cycle of its clear, and a flush in the cycle
of a start.

* job queue full and a refused job push
* job completion queue full and a lost job completion
* a full frame error log
* a flush of queued jobs
* a Doppler WIN_DATA write refused while its bank is in use
* the frame ``irq`` rising and a write-one clear of a set bit
* a frame write beat taken ahead of its address
* 64 read bursts and eight write bursts outstanding
* a read burst and a write burst ending at a 4 KB boundary
* reset of the frame processor with reads and with writes outstanding
* a frame APB access in the first cycle after reset
* the Doppler path held by two full row halves, and an output beat held by the writer
* a TDM row of one slot (T = 1)
* a TDM row of twelve slots (T = 12)
* a TDM slot padded with zero samples past its M_s chirps
* a DDMA run equal to the least run kept, which the smaller start keeps
* a DDMA row of one cell a band (W = 1)
* a DDMA run wrapping past band B - 1 chosen as the least
* a row of another mode taken while the other row half still holds its row
