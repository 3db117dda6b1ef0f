.. ----------------------------------------------------------------------------
.. testplan.rst : verification plan of Harar-RSP
.. ----------------------------------------------------------------------------

========================
Harar-RSP Test Plan
========================

:Release: 1.2

1 Method
========

Harar-RSP is verified at the top level against a bit-exact Python reference
model. A case generator writes the stimulus of each top-level case (pulses,
stream beats, host program, resets and memory behaviour), the top testbench
runs it on ``hrs_top`` in the team simulator and in Verilator, and a checker
compares the memory image, the register reads and the counters with the
model and measures the figures of merit. The testbench adds its own checks
of every bus protocol and of the reset rules at the ports. Unit testbenches
cover the arithmetic of each unit in more depth and are not listed here.

A feature is listed with the case that exercises it and the check that
judges it. The status column states whether a case drives the feature now
(``case``), whether it waits for a unit that is not built or not yet driven
by any case (``waits``), or whether no case drives it although it could
(``gap``). The cases were matched to features from their contents as the
generator describes them, not from a coverage measurement. A listed case is
not a claim that it passes. The results of ``make test`` and the known
failures in ``dv/known_failing.txt`` give that.

The checks are named as below.

======  ==================================================================
check   meaning
======  ==================================================================
image   every expected chirp is in memory bit-exact (header and bins),
        nothing is written outside the expected regions
apb     reads match the model under their mask, refused accesses give
        ``pslverr``, wait states as specified
log     error-log records, completion records and counters read over APB
        match the model
axi     the memory checker and model (burst shape, handshakes, outstanding
        bursts, ``wlast``, strobes)
ports   the port checker (reset rules, ``tready`` high out of reset) and
        the testbench's assertion on ``active``
strobe  the frame numbers of the completion strobe, in order and with the
        resets before each, match the model's completions
figure  a measured figure against its target
cover   a cover statement counted by ``make coverage``, for an event
bound   the bound assertion checkers of the units and of ``hrs_top``
        whose cycle the model cannot place
======  ==================================================================

2 Cases
=======

The top-level cases are listed below. Each runs on the build named, from
seed 1, in both simulators.

=======================  =====  ==============================================
case                     build  contents
=======================  =====  ==============================================
top_basic_small          small  one frame of four chirps, S = N = 256,
                                rectangular window through WIN_ADDR and
                                WIN_DATA, identity correction
top_small_sizes          small  N = 256 and 1024 interleaved, S < N
top_basic_large          large  two frames of three chirps, S = N = 1024, Hann
                                window, random conditioner, seed coefficients
                                of a third-order phase error, curvature
top_sizes                large  N = 256 and 2048 in one frame from two
                                profiles, S < N, a SAMPLES and LOG2N change in
                                a shadow mid-frame
top_flags                large  short, long, misaligned (skew and ``tlast``),
                                late and stray beats, clipped samples, a chirp
                                over COUNT, a frame without descriptor
top_regs                 large  reset values and access types, refused
                                writes, shadows, queues full and empty,
                                error-log overflow, IRQ_STATUS and ``irq``
top_mem_errors           large  error responses by address range, strides
                                that split bursts at 4 KB, CTRL.ENABLE cleared
                                mid-frame
top_long_stall           large  a memory hold that fills every chirp-buffer
                                entry
top_reset                large  resets in traffic and during a DMA burst,
                                an access in the first cycle after reset, a
                                clean frame after reconfiguration
top_throughput           large  one 32-chirp frame at the full sample rate
                                with 2 us gaps and random memory stalls
top_sqnr                 large  N = 1024 and 2048, full-scale random data,
                                non-zero E and curvature
top_linearization        large  a point target near maximum range with a
                                phase error of orders 3 to 7 corrected through
                                the seed coefficients
top_linearization_wide   large  the same target and error with a 100 MHz
                                chirp, where the uncorrected spectrum misses
                                the targets
top_deskew_sign          large  the same target and error with the beat at
                                f = +kT and DESKEW_CURVATURE negative
top_interference         large  clean chirps, then the same data with bursts
                                on six channels in taper and interpolate
                                mode, one burst straddling two chirps
top_est_basic_large      large  a frame fitted at order 7 from a delay-line
                                reference with an error of orders 3 to 7 and
                                2 rad, every chirp accepted
top_est_basic_small      small  the same at order 6, S < N, basis bank 1
top_lin_fitted           large  a point target near maximum range, 100 MHz
                                sweep, S = 768 of N = 1024, corrected by the
                                fitted coefficients
top_est_robust           large  reference burst, clipped, SHORT, LONG,
                                MISALIGNED and saturated references, held
                                fit, STALE, recovery
top_est_wrap_burst       large  reference bursts where its phase crosses the
                                branch cut and the half turn, one longer than
                                the jump limit and held, two shorter and
                                accepted, seeds 1 to 5
top_est_weak_burst       large  bursts of 0.2, 0.5 and 0.9 of the reference
                                on 5% of its chirp, at the recommended and
                                the reset fit limits, every chirp held or
                                within the linearization targets
top_est_review           large  reference start phase, changes of K, basis
                                bank and S, basis table refusals, RESET_FIT
top_est_reset            large  resets between a chirp's close and its fit
                                decision, accesses in the first cycle after
                                them, one table word written back after each
top_est_no_basis         small  chirps of a basis bank not written since
                                reset, before and after a refused write and
                                after a reset that keeps the RAM, then one
                                written word that makes the bank fit
top_size_alternate       large  one 32-chirp frame alternating S = N = 1024
                                and 512 at the full sample rate with 2 us
                                gaps and random memory stalls
top_size_mix             large  the same frame alternating S = N = 2048 and
                                256
top_small_length_change  small  N = 1024, 256 and 512 from three profiles in
                                one frame, S = 1, a PROF_SIZE shadow write
                                mid-frame
top_overrun              large  S = N = 2048 chirps at one beat a cycle, so
                                the third overruns the chirp buffer
top_flag_storm           large  300 chirps of S = 1 eleven cycles apart, each
                                with SHORT, LONG, MISALIGNED, LATE, CLIP and
                                TIMEOUT, slow log pops, W1C clears during
                                the storm
top_irq_clear            small  200 chirps in a frame without descriptor, six
                                records each, W1C clears of IRQ_STATUS while
                                the full log loses records
top_single_sample        small  S = 1 at N = 256 and 1024, S = 2 at N = 512
                                from three profiles
top_slow_response        large  write responses on 3 % of the cycles, eight
                                bursts outstanding
top_data_first           large  a memory that takes each address only after
                                W data of its burst, 30 % AW and W stalls
top_reset_waits          large  a reset in a cycle after ``bvalid``, a reset
                                in the access phase of an APB read
top_input_wait           small  a beat in the cycle out of reset before
                                ``tready`` rises, after two resets
top_basis_unwritten      small  BASIS_DATA reads of both tables of both banks
                                before any write and after a second reset,
                                one written word read back, RAM kept through
                                the reset
top_addr_wrap            small  a frame of three chirps whose middle chirp
                                runs across 2^32, the ignored low bits of
                                BASE and both strides set, memory stalls
top_frame_full           large  a memory hold keeps eight frames awaiting
                                completion, a pulse on an empty queue, a
                                refused take of a queued descriptor, four
                                completions lost, then a frame that takes
                                the kept descriptor
top_slot_tail            large  a chirp of S = N = 512 keeping bins 0 to 35,
                                then two keeping bins 270 to 511 at one beat
                                a cycle, the second read loading the first
                                chirp's slot while the tail of its last
                                block passes bin selection
top_slot_tail_small      small  the same on the small build
top_seq_glitch           large  a LOADED bank, two fits, then 200 chirp
                                pulses one a cycle (four stored, two of them
                                BUSY, the rest dropped at open), records
                                popped unread, then chirps closing 10, 100
                                and 171 cycles apart and three fitted chirps
                                of S = N = 1024
top_seq_glitch_small     small  the same on the small build
top_seq_short_chirps     large  S = 8 chirps with a beat every cycle at
                                order 7, in four frames of six chirps 13,
                                40, 100 and 180 cycles apart, four stored in
                                each and the rest dropped at open
top_seq_short_small      small  the same on the small build
top_basis_partial        small  a bank written in part and not LOADED, then
                                completed and LOADED, cleared by one table
                                write, LOADED writes while the bank is in
                                use, and a reset that clears LOADED and
                                keeps the RAM
top_basis_partial_large  large  the same on the large build
top_basis_switch         large  bank 1 loaded between the chirps of a frame
                                on bank 0, PROF_SIZE shadow writes that move
                                the profile to bank 1 and back at frame
                                pulses, table and LOADED writes refused on
                                the bank in use
top_basis_switch_small   small  the same on the small build
=======================  =====  ==============================================

The cases below measure the linearization at long delays and the
robustness under interference.

========================  =====  ===========================================
case                      build  contents
========================  =====  ===========================================
top_linearization_padded  large  the target and error of
                                 top_linearization_wide with S = 896 of
                                 N = 1024 and the window zero from sample S
                                 on (Harar-RSP Interface Datasheet, deskew
                                 delay range)
top_robustness            large  weak targets (clean SNR 10 to 30 dB) on all
                                 16 channels, S = N = 2048, under sweeping
                                 bursts on up to 5 % of each chirp, one
                                 straddling two chirps, with taper repair,
                                 interpolation and no mitigation, and a
                                 strong near target beside a weak far one
                                 (Harar-RSP Interference Mitigation,
                                 robustness measurement)
========================  =====  ===========================================

The cases below show the rules of the control interface at the ports.
top_ctrl_points and top_pool_late drive every APB access with a non-zero
``apb_pprot`` and answer with a non-zero ``m_axi_bid`` that changes every
cycle.

===============  =====  ======================================================
case             build  contents
===============  =====  ======================================================
top_ctrl_points  small  CTRL.ENABLE written in the cycle of a pulse and one
                        cycle after it, a beat in the cycle of the write,
                        DESC_PUSH against a full queue in the cycle of a
                        frame pulse and in the cycle after it, DESC_PUSH into
                        an empty queue in the cycle of a frame pulse, six
                        completions lost on a full queue, clipped samples on
                        NO_DESC, OVER_COUNT, DROPPED and overrun chirps and
                        on a LONG beat, four records lost on a full log
top_size_mix512  large  the frame of top_size_mix alternating S = N = 2048
                        and 512, the last sequence of the pool table of the
                        datasheet, random memory stalls
top_pool_late    large  S = N = 1024 on 16 channels at 25 Msps with 2 us
                        gaps, memory holds of 4,500 cycles between closes
                        (no chirp may be lost), then a hold of 45,000 cycles
                        in which chirps are lost, and recovery
===============  =====  ======================================================

The cases below hold a back-end slot against the tail of a chirp's last
block. A chirp whose kept bins end early in its block can have its header
written while its discarded bins are still in bin selection, and a read that
starts then must not take its slot before that tail has left (Harar-RSP
Interface Datasheet, sections 4.1 and 5.1). The sweep spacings are derived
from the read timing of that section and the FFT latencies of the FFT
engine document.

============================  =====  ==============================================
case                          build  contents
============================  =====  ==============================================
top_slot_release_large        large  S = N = 512 at one beat a clock, bins 0 to 35
                                     of the first chirp, two chirps of bins 270
                                     to 511 opening 6,117 and 12,072 cycles
                                     after it
top_slot_release_small        small  both basis banks LOADED with a zero matrix, a
                                     LATE chirp of S = 51 and a MISALIGNED chirp
                                     of S = 273 on its seed coefficients (fit 0),
                                     then S = 51 and S = 482 of bins 402 to 511
                                     (fits 2 and 3), N of 256 and 512
top_slot_release_sweep        large  21 pairs of S = N = 256 chirps, bins 0 to 15
                                     then bins 128 to 255, the pulse spacing in a
                                     pair swept in steps of N / 8 across the
                                     first chirp's header and its tail
top_slot_release_sweep_small  small  the same with random AW, W and B stalls
============================  =====  ==============================================

3 Features
==========

3.1 Input streams and sequencer
-------------------------------

The stream and pulse features are listed below.

============================================  ===================  ==========  ======
feature                                       case                 check       status
============================================  ===================  ==========  ======
beat format, lanes 0 to 3 to channels 4x+l    top_basic_large      image       case
lane 4 of stream 0 as reference, others       top_est_basic_large  image       case
ignored
reference samples reach the extractor in      every case           bound       case
order, between their own chirp's open and
close
reference sample 0 in the cycle where one     none                 bound       gap
chirp closes and the next opens
one beat per clock accepted, ``tready`` high  every case           ports       case
``tlast`` checked, never ends a chirp         top_flags            image, log  case
pulses in one cycle handled in order (close,  top_flags,           image, log  case
frame, chirp)                                 top_regs
chirp pulse before the first frame pulse      top_regs             log         case
(frame 0, NO_DESC)
chirp pulse with CTRL.ENABLE clear ignored    top_regs,            log         case
                                              top_mem_errors
``seq_profile`` sampled only with the pulse   every case           image       case
non-zero ``apb_pprot`` and ``m_axi_bid``      top_ctrl_points,     apb, image  case
ignored                                       top_pool_late
============================================  ===================  ==========  ======

The sequencer model drives a random profile outside chirp pulses, so every
case checks the last row.

3.2 Chirps and flags
--------------------

The chirp timing features and flags are listed below.

=============================================  ========================  ==========  ======
feature                                        case                      check       status
=============================================  ========================  ==========  ======
chirp record captured at open, later writes    top_sizes,                image       case
do not reach it                                top_regs
close on S beats plus CLOSE_GUARD              top_basic_large           image       case
close on next pulse                            top_flags                 image, log  case
close on CLOSE_TIMEOUT, flag TIMEOUT           top_flags                 log         case
SHORT, missing samples read as zero            top_flags                 image, log  case
LONG, uniform long chirp flagged by the guard  top_flags                 image, log  case
MISALIGNED by skew and by ``tlast``            top_flags                 log         case
LATE, late beats stored                        top_flags                 image, log  case
STRAY beats, one record per run                top_flags                 log         case
CLIP[c] and REF_CLIP, CNT_CLIP                 top_flags                 image, log  case
drop at open: NO_DESC, OVER_COUNT              top_flags                 log         case
S = 1, one stored sample                       top_single_sample,        image       case
                                               top_small_length_change,
                                               top_flag_storm
drop at open: DROPPED detail 0 (no free        top_long_stall,           log         case
entry)                                         top_flag_storm
drop by overrun of the chirp buffer,           top_overrun               log, image  case
DROPPED detail 1
dropped chirp still timed and flagged          top_long_stall,           log         case
                                               top_flag_storm
=============================================  ========================  ==========  ======

3.3 Back end and numerics
-------------------------

The processing features are listed below. The arithmetic itself is checked
bit-exact through the memory image.

=============================================  =======================  ==========  ======
feature                                        case                     check       status
=============================================  =======================  ==========  ======
conditioner, reset values pass samples         top_basic_small          image       case
conditioner, random IQ, gain, DC removal       top_basic_large          image       case
conditioner coefficients change at the frame   top_flags                image       case
pulse
chirp exponent and normalization               top_basic_large          image       case
phase synthesizer from seed coefficients E     top_basic_large,         image       case
                                               top_sqnr
identity correction with E zero                top_basic_small          image       case
deskew curvature                               top_basic_large,         image       case
                                               top_sqnr
negative deskew curvature                      none                     image       gap
negative deskew curvature, beat at f = +kT     top_deskew_sign          image,      case
                                                                        figure
FFT sizes 256 to 2048, odd and even LOG2N      top_sizes,               image       case
                                               top_small_sizes
block floating point of engines A and B        top_sqnr                 image       case
fixed mode of engine C, header e_out           top_basic_large          image       case
window banks, table load, bank in use          top_basic_small,         image, apb  case
refused                                        top_regs
bin selection, BIN_COUNT truncated at N-1      top_sizes                image       case
slot loaded by the next chirp while the        top_slot_tail,           image       case
discarded tail of a last block passes bin      top_slot_tail_small
selection, tail discarded whole
smaller N after a larger one, 3 (N1 - N2)      top_size_alternate,      image       case
advances later, no drain                       top_size_mix,
                                               top_small_length_change
sizes alternating at the full sample rate      top_size_alternate,      image, log  case
without a drop                                 top_size_mix,
                                               top_size_mix512
fit decision, residual, hold count, jumps in   top_est_robust,          image       case
the header                                     top_est_basic_large
residual RMS and energy, header words 5 and    top_est_basic_large      image       case
12
fit identity, header word 7                    top_est_basic_large,     image       case
                                               top_est_reset
phase synthesizer from fitted coefficients E   top_est_basic_large,     image,      case
                                               top_lin_fitted           figure
reference unwrapped across the branch cut and  top_est_wrap_burst       image       case
the half turn
short reference burst coasted and the fit      top_est_wrap_burst       image       case
taken from the samples left, a burst over the
jump limit held, and no chirp applying the
fit of a corrupted reference
weak reference burst flagged on every sample,  top_est_weak_burst       image,      case
the chirp held or fitted within the                                     figure
linearization targets
reference start phase kept out of E            top_est_review           image       case
gate, hold count, held fit, STALE and          top_est_robust           image, log  case
recovery
profile restarted by a change of S, K or       top_est_review           image       case
basis bank
chirp of a basis bank not LOADED left          top_est_no_basis,        image, log  case
unfitted, with cause NO_BASIS, seed E and no   top_basis_partial,
profile, counter or log change                 every case without a
                                               basis
chirps decided in chirp order at any spacing,  top_seq_glitch,          image, log  case
condemned chirps rejected without a fit, no    top_seq_short_chirps
decision for a chirp dropped at open
BUSY for a chirp that finds both accumulator   top_seq_short_chirps,    image, log  case
buffers held, at the cycles of the estimator   top_seq_glitch
timing table
interference mitigation, burst counts          none                     image       waits
interference mitigation, both repair modes,    top_interference         image,      case
burst counts in header words 8 to 11                                    figure
interference mitigation on all 16 channels,    top_robustness           image,      case
bursts from the noise to full scale, 8 to                               figure
128 samples
fit identity of the header equal to that of    every case               bound       case
every block of its chirp
slot held until its header, a read that        top_slot_release_large,  image,      case
starts while the previous chirp's discarded    top_slot_release_small,  bound
bins are in bin selection, only the kept       top_slot_release_sweep
bins of each chirp written                     (both builds)
=============================================  =======================  ==========  ======

3.4 Output memory
-----------------

The output DMA features are listed below.

============================================  =================  ==========  ======
feature                                       case               check       status
============================================  =================  ==========  ======
header layout and reserved words zero         top_basic_large    image       case
PEAK_BITS in header word 13                   every case         image       case
chirp and channel strides                     top_mem_errors     image       case
addresses wrap at 2^32                        top_addr_wrap      image, axi  case
low bits of BASE and the strides ignored      top_addr_wrap      image       case
bursts INCR, at most 16 beats, all strobes    every case         axi         case
no 4 KB crossing                              top_mem_errors     axi         case
at most eight bursts outstanding              top_throughput,    axi         case
                                              top_slow_response
no W beat offered before its burst's address  every case         axi         case
is offered
address taken only after its W data           top_data_first     image, axi  case
header after every bin burst of its chirp     top_basic_large    image       case
error response counted, logged, frame still   top_mem_errors     log         case
completes
memory backpressure stalls without loss       top_long_stall,    image, log  case
                                              top_throughput
descriptor queue of four, DESC_EMPTY          top_regs           log         case
completion record, order, queue full          top_regs           log         case
completion lost on a full queue, CPL_OVF      top_frame_full     log         case
completion strobe with the frame number, for  every case,        strobe      case
every pushed record, lost ones included       top_frame_full
frame end on COUNT, next pulse, ENABLE clear  top_flags,         log         case
                                              top_mem_errors
frame pulse with eight frames awaiting        top_frame_full     image, log  case
completion takes no descriptor (NO_DESC
detail 1, CNT_FRAME_FULL), the next takes it
============================================  =================  ==========  ======

3.5 Registers
-------------

The register features are listed below.

=============================================  =====================  ==========  ======
feature                                        case                   check       status
=============================================  =====================  ==========  ======
reset value of every register                  top_regs               apb         case
RW, RO, W1C, WO and SH access types            top_regs               apb         case
refused writes: pstrb, RO, unmapped, bad       top_regs               apb         case
PROF_SIZE
no wait state, one for table reads             every case             apb         case
shadow write mid-frame, active at the next     top_regs,              image       case
frame pulse                                    top_sizes
shadow write in the cycle of a frame pulse     none                   image       gap
reaches the following frame
shadow write completing in the cycle of a      top_regs               image, apb  case
frame pulse, placed with WAITC
PROF_SIZE and PROF_BINS writes refused for an  top_regs               apb         case
empty bin span
WIN_DATA read refused while its bank is in     top_regs               apb         case
use
frame pulse with CTRL.ENABLE clear ignored     top_regs               apb, log    case
chirp after a frame ended by CTRL.ENABLE       top_mem_errors         log         case
dropped with NO_DESC
BUILD of each build                            top_regs,              apb         case
                                               top_basic_small
CNT_CLEAR                                      top_regs               log         case
counters wrap                                  none                   log         gap
basis and matrix load, auto-increment, reads   every top_est case     apb, image  case
with one wait state
BASIS_DATA reads zero for a bank not written   top_basis_unwritten,   apb         case
since reset, any written word marks the bank   top_est_reset
BASIS_DATA refused for a bank in use and for   top_est_review,        apb         case
matrix index 72                                top_basis_switch
BASIS_LOADED set, cleared by a table write     top_basis_partial,     apb, image  case
and by reset, refused only where it would      top_basis_switch
change a bank in use, STATUS bits 3:2
CTRL.RESET_FIT, of the profile and of another  top_est_review         image, apb  case
CNT_FIT_REJECT, CNT_FIT_ACCEPT, CNT_STALE      top_est_robust         log         case
PROF_REF_STEP, PROF_FIT0 to PROF_FIT3 and      top_est_robust,        image       case
PROF_SCALE act on the fit                      top_est_review
PROF_MIT and PROF_MIT_SEED act on the          top_interference       image       case
mitigation
=============================================  =====================  ==========  ======

3.6 Interrupts and error log
----------------------------

The interrupt and error-log features are listed below.

=============================================  ==============  =====  ======
feature                                        case            check  status
=============================================  ==============  =====  ======
``irq`` is IRQ_STATUS & IRQ_ENABLE             top_regs        apb    case
W1C                                            top_regs        apb    case
an event beside a clearing write stays set     top_irq_clear,  cover  case
                                               top_flag_storm
FRAME_DONE, ERROR, BRESP, DROPPED, DESC_EMPTY  top_regs,       log    case
                                               top_mem_errors
LOG_OVF and ERR_STATUS overflow (17 records)   top_regs,       log    case
                                               top_flag_storm
records lost by chirp timing's record          top_flag_storm  log    case
queue count as log overflow
records of one chirp in code order             top_flags       log    case
FIT_REJECT and STALE records, STALE irq        top_est_robust  log    case
=============================================  ==============  =====  ======

3.7 Control interface points
----------------------------

The rules of the pulses, queues and counters that decide a single cycle are
listed below. The cycle in which a record or a completion reaches its queue,
and the cycle in which a chirp's records leave chirp timing's queue, are not
given at the ports, so no top-level case can place a push and a pop in
exactly one cycle. The unit tests ctrl_regs and fe_control_points drive
those two rows, and the top-level cases check only that every record is
either read or counted.

=============================================  ================  ==========  ======
feature                                        case              check       status
=============================================  ================  ==========  ======
ENABLE set by a write in the cycle of a frame  top_ctrl_points   image, log  case
and chirp pulse: both taken
ENABLE cleared in the cycle of a chirp pulse:  top_ctrl_points   log         case
pulse ignored, frame ended with its chirps
ENABLE written one cycle after a pulse does    top_ctrl_points   image, log  case
not change that pulse, an open chirp closes
on its guard with its beats kept
beat in the cycle of an ENABLE write sees the  top_ctrl_points   log         case
written value (STRAY)
DESC_PUSH into a full queue refused in the     top_ctrl_points   apb         case
cycle of a frame pulse, accepted in the cycle
after it
DESC_PUSH in the cycle of a frame pulse gives  top_ctrl_points   image, log  case
that frame its descriptor
completion lost on a full queue:               top_ctrl_points   log         case
CNT_CPL_LOST, CPL_OVF record, FRAME_DONE,
older completions kept
CLIP record and CNT_CLIP of NO_DESC,           top_ctrl_points   log         case
OVER_COUNT, DROPPED (detail 0) and overrun
(detail 1) chirps, clipped LONG beat left
out
CNT_LOG_LOST counts records lost on a full     top_ctrl_points   log         case
log
every record read or counted in CNT_LOG_LOST,  top_irq_clear,    log         case
also records lost in chirp timing's queue      top_flag_storm
chirp closing as the oldest of four leaves     none              log         gap
the record queue keeps its records
record or completion arriving in the cycle of  none              log         gap
ERR_POP or CPL_POP on a full queue is kept
no chirp lost at 25 Msps, S = N = 1024, with   top_pool_late     image, log  case
memory holds under 5,000 cycles between
closes, CNT_STALL read between the closes
chirp lost while a memory hold keeps the back  top_pool_late     log,        case
end from freeing the pool: DROPPED record,                       figure
CNT_DROPPED, dropped in the completion
=============================================  ================  ==========  ======

3.8 Reset and flow control
--------------------------

The reset and flow-control rules are listed below.

=============================================  ===============  ==========  ======
feature                                        case             check       status
=============================================  ===============  ==========  ======
outputs low in reset and for two edges after   every case       ports       case
release
``active`` low from ``rst_n`` low until the    every case       ports       case
second edge after release, high after it
everything returns to reset values             top_reset        apb, image  case
writes in flight abandoned, subordinate reset  top_reset,       axi         case
                                               top_reset_waits
reset while ``bvalid`` is high                 top_reset_waits  axi, image  case
reset in the access phase of an APB access     top_reset_waits  apb         case
beat in the cycle before ``tready`` rises,     top_input_wait   log, ports  case
INPUT_WAIT record and CNT_INPUT_WAIT
with the block
access in the first cycle after reset held,    top_reset        apb         case
then completes
front end never waits                          every case       ports,      case
                                                                figure
a chirp is lost only whole, at open or by      top_long_stall,  log         case
                                               top_overrun
overrun
reset between a chirp's close and its fit      top_est_reset    image, apb  case
decision
=============================================  ===============  ==========  ======

4 Corner Cases
==============

The corner cases below are named in the requirements.

============================================  =======================  ==========  ======
corner case                                   case                     check       status
============================================  =======================  ==========  ======
interference burst straddling the chirp       top_interference,        image       case
boundary
interference burst straddling the chirp       top_interference         image       case
boundary, mitigation wired at the top         top_robustness
phase wrap of the reference in the same       top_est_wrap_burst       image       case
samples as a burst on the reference channel
chirp-length change through shadow registers  top_sizes,               image       case
                                              top_small_length_change
mid-frame
reference saturated for several consecutive   top_est_robust           image, log  case
chirps
reset during a DMA burst                      top_reset                axi, image  case
============================================  =======================  ==========  ======

The reference extractor and the estimator are driven at the top level by
the top_est cases and top_lin_fitted. They fail against an ``hrs_top`` that
does not apply the fit yet and are listed in ``dv/known_failing.txt`` until
it does.

5 Invariants
============

The invariants below hold for every chirp of every case.

=============================================  ================================  ======
invariant                                      how it is checked                 status
=============================================  ================================  ======
every input sample of a chirp appears exactly  bit-exact image of every case,    case
once in the FFT input order                    S < N in top_sizes, SHORT in
                                               top_flags
no chirp is corrected with coefficients from   bound checkers in every case:     case
two different fits                             a held slot keeps its E and fit,
                                               steps 1 and 3 read the block's
                                               own fit, every block of a chirp
                                               and its header carry one fit
                                               identity
the block exponents never let a stage          full-scale data in top_sqnr,      case
overflow                                       image and SQNR figure
=============================================  ================================  ======

The model fixes one E for every chirp at its decision, and the image of the
top_est cases checks every block of every chirp against it while the fits
change from chirp to chirp.

The assertions of the second invariant run in every case. In the cases run

6 Targets
=========

The figures of merit are measured by the checker in the cases below. Their
targets are those of the requirements.

============================  ========================  ================
figure                        case                      target
============================  ========================  ================
SQNR against float64          top_sqnr                  70 dB or more
input wait cycles             top_throughput,           0
                              top_long_stall,
                              top_size_alternate,
                              top_size_mix
dropped samples               top_throughput,           0
                              top_size_alternate,
                              top_size_mix,
                              top_size_mix512
dropped chirps                top_size_alternate,       0
                              top_size_mix,
                              top_size_mix512
peak sidelobe ratio vs ideal  top_linearization         within 1 dB
ISLR vs ideal                 top_linearization         within 1 dB
peak position error           top_linearization         within 0.05 bin
the same three, S < N         top_linearization_padded  as above
target SNR loss, targets of   top_robustness            1 dB or less per
10 to 30 dB clean SNR                                   repair mode
PSLR vs ideal, fitted E       top_lin_fitted            within 1 dB
ISLR vs ideal, fitted E       top_lin_fitted            within 1 dB
peak position, fitted E       top_lin_fitted            within 0.05 bin
============================  ========================  ================

The linearization figures use seed coefficients computed from the injected
error. The estimator rejects the fits of that case (JUMPS), so its chirps
apply their seeds. The cases top_linearization_wide
and top_deskew_sign are measured against the same three targets. The SNR
loss of top_interference is measured against the 1 dB target of the
requirements.

7 Cover Points
==============

The events below should each be seen at least once over the top-level
cases, and ``make coverage`` counts them. A lost completion and a refused
push into a full descriptor queue are aimed at by top_ctrl_points. S = 1 is
aimed at by top_single_sample, INPUT_WAIT by top_input_wait, eight bursts
outstanding by top_slow_response, the resets while ``bvalid`` is high and
during an APB access by top_reset_waits, and an event beside a W1C clear by
top_irq_clear.
FIT_REJECT and STALE need the estimator cases.

* a beat held by ``tready`` low (must never happen)
* frame and chirp pulse in one cycle
* every profile used, with N of 256, 512, 1024 and 2048
* S = 1, S = N and S < N
* each flag of a chirp header set, and two flags on one chirp
* each error code in the log, and a full log
* descriptor queue full, empty and refused push
* completion queue full and lost completion
* a frame pulse refused a descriptor by a full frame table
* a W beat taken ahead of its address
* eight bursts outstanding
* a burst ending exactly at a 4 KB boundary
* a response other than OKAY on a header burst and on a bin burst
* awready and wready low together for a HOLD window
* reset while a burst is open, while ``bvalid`` waits and during an APB access
* an access in the first cycle after reset
* WIN_DATA write refused while its bank is in use
* a shadow write in the cycle of a frame pulse
* ``irq`` rising and an event beside a W1C clear
