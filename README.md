# Harar-RSP

Harar-RSP is FMCW radar signal-processing IP in SystemVerilog, made of two
blocks on one 320 MHz clock for ASAP7.

- The range processor, `hrs_top`, takes up to four transceiver streams of
  16-bit complex samples, corrects every chirp for the synthesizer's phase
  error in three steps (time-domain rotation, frequency-domain deskew,
  second rotation), and writes windowed range spectra to memory over a
  256-bit AXI4 write port. It was first released as 1.0, release 1.1
  added the follow-ups listed in its features and results, and release 1.2
  holds a back-end slot that no unit reads or writes after its chirp's
  header.
- The frame processor, `hrs_frame_top`, reads each frame's range cube back
  over its own 256-bit AXI4 read port, turns it on chip, runs the Doppler
  FFT with plain, TDM or DDMA MIMO demodulation, and writes the
  range-Doppler cube and a power map over its own AXI4 write port. CFAR
  detection, the angle FFT and compressed cube storage are not built yet
  (known issues).

## Block diagrams

The range processor:

```
 AXIS x4 ──> ingest ──> conditioner ──> chirp buffer (pool) ───────┐
 stream 0 lane 4 ──> reference extractor ──> estimator (fit, E) ──┤
 sequencer ─> chirp timing (record, flags, tags) ─────────────────┤
                                                                  v
   step 1 rotation ──> FFT A ──> deskew ──> FFT B (inverse) ──> step 3 rotation
     ──> window ──> FFT C (range) ──> bin select ──> output DMA ──> AXI4
 APB4 ──> registers (shadows, profiles, tables, queues, error log, irq)
 output DMA ──> frame_done_valid, frame_done_number; reset ──> active
```

The frame processor:

```
 APB4 ──> registers (job queue, completion queue, error log, window banks, irq)
 hrs_top frame_done, active ──> job sequencer (checks, start rule, chirp tables)
 job sequencer ──> cube fetch (AXI4 AR/R: chirp headers, then tiles)
   ──> corner turn (two tile halves: align, bin peak, block-order read
       by TDM slot, zero fill, normalize, Doppler window)
   ──> Doppler FFT (16 to 512 points, fixed scaling)
   ──> TDM rotation (exp(-j 2 pi d t / (N_D T)) of slot t, TDM jobs only)
   ──> cell buffer (two row halves: row peak, power sums, DDMA band
       choice, row header)
   ──> cube writer (AXI4 AW/W/B: row headers, cells, power rows)
```

## Features

Range processor:

- Two builds from one source: 16 channels, 4 streams, 2 samples per clock
  and FFTs up to 2,048 points, or 4 channels, 1 stream, 1 sample per clock
  and FFTs up to 1,024 points.
- Four AXI4-Stream inputs of five 32-bit lanes (four receive channels and
  the reference delay-line input), never back-pressured.
- Per-chirp timing with SHORT, LONG, MISALIGNED, LATE, TIMEOUT, STRAY, CLIP
  and DROPPED reporting, chirp records captured at open, four profiles.
- Per-channel DC removal, 2x2 IQ matrix and complex gain.
- Per-chirp phase-error estimation from the reference lane: CORDIC phase
  extraction with unwrapping, phase and magnitude plausibility limits, a
  polynomial fit of order 1 to 7 against a host-loaded basis, a tracking
  gate, held and stale fits, and a fit identity and residual RMS in every
  chirp header.
- Chirps at any spacing. Every queue has room by a stated bound or refuses
  with a counted record, so pulses one a clock or chirps of a few beats never
  overflow a queue or pair a fit with another chirp. A chirp that finds the
  estimator's two accumulator buffers taken is held with its own cause
  (BUSY), and chirps condemned at close are held without a fit.
- Basis banks used only once the host marks them loaded (BASIS_LOADED). A
  write into a bank clears its mark, and a chirp on an unloaded bank takes
  its seed coefficients.
- Phase-error correction from nine forward-difference coefficients per
  chirp, quadratic-phase deskew by a second-order recurrence, block floating
  point radix-2^2 SDF FFTs at run-time sizes 256 to 2,048.
- A chirp buffer shared as one pool of samples by up to four chirps, and
  FFT engines that take a chirp of another size after a fixed gap, so
  profiles of different lengths can alternate at the full input rate.
- Interference mitigation with a difference and a window detector, and
  raised-cosine or interpolation repair between averaged anchors.
- Window table, exponent alignment, bin span selection, chirp-major output
  with a 64-byte header per chirp, frame descriptors and completion records.
  The header gives the bits the chirp's largest bin needs (PEAK_BITS).
- Outputs for a frame processor: a strobe with the frame number in the cycle
  each completion record is pushed, and `active`, low while the block is in
  reset.
- APB4 registers with shadow copies applied at the frame pulse, a 16-entry
  error log, counters and a level interrupt. Every place where two requests
  meet on one queue, register or bank has a stated outcome in the interface
  datasheet, and every lost record, completion or refused frame is counted.
  C register header in `sw/hrs_regs.h`.

Frame processor:

- Two builds from one source: 16 channels at two samples per clock, or 4
  channels at one, both with Doppler sizes 16 to 512 and chirp counts up to
  512.
- A four-entry job queue of host jobs that name the cube, the chirps they
  expect (profile, LOG2N, S, BIN_FIRST), the bins (an offset that is a
  multiple of 4 and a count up to 2,048), the Doppler size and window bank,
  and the output regions. Illegal jobs are rejected with their causes and
  make no memory access.
- WAIT jobs started by the range processor's completion strobe, compared as
  serial numbers across the wrap, with the last number cleared by either
  block's reset, and a flush with FLUSHED completions. The completion and
  `range_active` pass through synchronizers, so a reset of the range
  processor alone, at any time, starts no job.
- A header pass that uses only chirps whose header equals the job's, so a
  chirp-length change or a dropped chirp reads as missing, never mixed in,
  with a chirp table for each of two jobs in flight.
- A frame exponent from every used chirp's output exponent and PEAK_BITS,
  24-bit tile words aligned to it, a per-bin normalization and an 18-bit
  Doppler window.
- On-chip corner turn in two tile halves, read in block order at the FFT's
  rate, every tile word read exactly once (asserted, and proved at a small
  size).
- The range FFT engine in fixed mode as the Doppler FFT, 32-bit cells on a
  row exponent, and a 32-bit power word per cell that cannot overflow.
- Plain, TDM and DDMA jobs, chosen per job and mixed back to back. A TDM
  job of T = 1 to 12 transmitter slots reads slot t as chirps n T + t,
  zero-filled to N_D, and rotates bin d of slot t by
  exp(-j 2 pi d t / (N_D T)) from a phase recurrence, with no divide. A
  host slot table (JOB_SLOTS0, JOB_SLOTS1) maps slots to transmitters and
  so numbers the virtual channels.
- DDMA jobs of T transmitters in B = 4, 8 or 16 bands (T < B): the bin
  powers summed over the receive channels pick, for each output cell, the
  run of B - T empty bands with the least power, with ties going to the
  smallest start, and the T transmitters' words are read from their bands.
  Every cell carries its unambiguous Doppler bin and chosen band.
- A power map of every cell in every mode: the sum of its words' squared
  magnitudes over all virtual channels.
- AXI4 reads with one ID, bursts of up to 16 beats that never cross 4 KB,
  up to 64 outstanding and RREADY always high; AXI4 writes with the range
  processor's rules. Error responses are counted, logged and reported in
  the completion record.
- APB4 registers, completion queue, 16-entry error log, counters, two
  window banks refused while in use, and a level interrupt. C register
  header in `sw/hrs_frame_regs.h`.

## Using it

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds of both processors |
| `make test` | unit and top-level tests on both simulators |
| `make elab` | synthesis lint of both builds of both processors |
| `make mutants UNITS="..."` | runs the mutant table rows of those units |
| `make coverage` | line, branch and test-plan cover points over every test |
| `make coverage-report` | the same report, read from the runs of `make test COVERAGE=1` |
| `make formal` | the proofs in `dv/formal` |
| `make synth` | synthesis and timing of all four tops at the slow corner, one after the other: `synth-range`, `synth-small`, and `synth-frame` with FRAME_BUILD large and small. Each top must meet the clock in the layout estimate and in the ideal-clock report, and a run that fails fails the target after the others ran |
| `make synth-range` | synthesis of the range processor's large build at the slow corner, the netlist of the large gate-level runs |
| `make synth-small` | synthesis of the small build at the slow corner, the netlist of the small gate-level runs |
| `make synth-frame [FRAME_BUILD=small]` | synthesis of the frame processor's large (or small) build at the slow corner, with the check that its AXI4 outputs and `irq` leave flip-flops |
| `make pnr` | release step: layout of every unit of both processors in both builds, the four groups of the layout table below (53 unit layouts), then `make gate`. PARAMS without UNIT is refused |
| `make pnr UNIT=u [PARAMS=...]` | release step: one layout of unit u, at its default parameters unless PARAMS names others, in `build/pnr` (or `PNR_ROOT`) |
| `make pnr-range [UNIT=u [PARAMS=...]]` | the range group alone, in `build/pnr`. With UNIT only that unit's entries of the group, with UNIT and PARAMS that one run in the group's folder |
| `make pnr-small [UNIT=u [PARAMS=...]]` | the same for the small group, in `build/pnr-small` |
| `make pnr-frame [UNIT=u [PARAMS=...]]` | the same for the frame group, in `build/pnr-frame` |
| `make pnr-frame-small [UNIT=u [PARAMS=...]]` | the same for the frame_small group, in `build/pnr-frame-small` |
| `PNR_JOBS=n` | with `make pnr` and the group targets, the unit layouts run at once (default `auto`, the smaller of the cpus divided by NUM_CORES and the available memory divided by 5 GiB) |
| `NUM_CORES=n` | cores of one unit layout and its equivalence check, and in a group run of its synthesis too (default 2) |
| `make gate` | release step: `gate-reset` and `gate-test` on all four builds at once, each build's output in `build/gate/<build>/` |
| `make gate-test [GATE_BUILD=b]` | release step: top-level cases on the synthesized netlist of build b (small, large, frame_small, frame_large), checked against the model. A netlist older than a file of `rtl/` or `syn/`, the synthesis script or the Makefile fails it |
| `make gate-reset [GATE_BUILD=b]` | release step: the synthesized netlist from unknown state through reset and its first register accesses, with the same netlist rule |

The test command is `make test`; `.ci/run` installs what it needs and runs
lint, elab, the mutants, the proofs, the tests with coverage counted, and the
coverage report. The tools behind each step and their
versions are described in `tools/`. The documents are in `doc/`: for the range processor the
interface datasheet (ports, registers, memory layout), the numeric format,
the architecture, the unit designs and the test plan; for the frame
processor its interface datasheet, its design with the unit boundaries, the
unit designs and its test plan; and the design review and the synthesis
and timing sheet of both. The register headers are `sw/hrs_regs.h` and
`sw/hrs_frame_regs.h`.

### Layout

Each processor is past 40,000 cells in synthesis (`make synth`: the range
processor 850,952 cells in its large build and 465,193 in its small build,
the frame processor 254,944 and 189,153), so neither is laid out whole. Past
that size the release rule allows a block to be laid out at reduced sizes or
unit by unit (Harar-RSP requirements, Verification and sign-off), and both
processors are laid out unit by unit, at their full sizes. Every unit is
placed, routed and signed off whole from one configuration
(`pnr/config.mk`) and one constraint file (`pnr/hrs_unit.sdc`), and its
routed netlist is proved equal to its RTL. No unit is reduced in size or
split, and the units that are themselves past 40,000 cells in synthesis,
the FFT engines and the estimator among them, are laid out whole as well.
The configuration holds the few settings that depend on the unit: memory
macros placed in columns for the estimator, the corner turn and the cell
buffer, and a hold repair margin of 50 ps rather than 20 ps for the chirp
buffer, the corner turn and the cell buffer. The constraint file gives only
the range processor's register file an exception, the two-cycle APB path
of its top.

Each unit is first synthesized anew with the unit constraints of synthesis
(`syn/hrs_unit.sdc`), which hold the same clock, uncertainty and port
budgets. Layout needs a file of its own because it takes the port delays
from the clock pin of a flip-flop of the mapped netlist, which does not
exist before synthesis. The unit syntheses are not held to the ideal-clock
report, and their sign-off is the routed slack.

Plain `make pnr` lays out the four groups below, each in a result folder of
its own, and then runs `make gate`. An entry is a unit at the parameters of
its instance in that build, and the four lists are fixed in the Makefile.

| group | target | list in the Makefile | entries | result folder | what it holds |
|---|---|---|---|---|---|
| range | `make pnr-range` | `PNR_UNITS` | 23 | `build/pnr` | every range processor unit at the large build's parameters, the stream-0 ingest and conditioning (`HAS_REF=1`) beside those of the other streams, and the three FFT engines |
| small | `make pnr-small` | `PNR_SMALL_UNITS` | 14 | `build/pnr-small` | every range processor unit whose parameters differ in the small build |
| frame | `make pnr-frame` | `PNR_FRAME_UNITS` | 9 | `build/pnr-frame` | every frame processor unit at its large build's parameters |
| frame_small | `make pnr-frame-small` | `PNR_FRAME_SMALL_UNITS` | 7 | `build/pnr-frame-small` | every frame processor unit whose parameters differ in its small build |

A unit that takes the same parameters in both builds is laid out once, in
the group of the large build. For the range processor these are the
reference extractor, the reference delay line, the stream-0 ingest and
conditioning (the small build's only instances of the two) and the reset
synchronizer, and for the frame processor the reset synchronizer and the
cube writer. The skid buffer and the FIFO are laid out alone as well, at
their default parameters, which match no instance of `hrs_top`. Their
instances are laid out inside the units that hold them, and the FIFO's own
entry carries the routed-netlist reset run.

The runs go PNR_JOBS at once, largest units first. Each run writes its
make output to `make.log` and its summary line to `summary.txt` in its
folder, and a unit that passes keeps only its final results, since the
stage databases of all 53 outgrew the free disk in an earlier run (it held
73 GB of them when it filled). The runner prints the free
disk at its start and the largest process of each run with its line.
`make gate` then runs the gate-level release steps on the four netlists of
`make synth`, because the release rule puts the gate-level test and the
reset from unknown values inside `make pnr`. A miss in either part fails
`make pnr` after the rest has run. A UNIT or PARAMS taken from the
environment stops the layout targets, since it would turn a group into a
single run.

## Measured results

Each figure below was measured by the make target in its row, on seed 1. The
top-level cases run on the large build unless named small, in both
simulators, and both gave the same figures. The range processor's figures
come first.

| figure | target | measured | make target |
|---|---|---|---|
| input backpressure cycles, 32-chirp frame, 16 channels, S = N = 1,024, 2 us gap | 0 | 0 | `make test TESTS=top_throughput` |
| dropped samples, same frame | 0 | 0 | `make test TESTS=top_throughput` |
| input backpressure cycles, 32-chirp frame, S = N = 1,024 and 512 alternating, 2 us gap, random memory stalls | 0 | 0 | `make test TESTS=top_size_alternate` |
| dropped chirps, same frame | 0 | 0 | `make test TESTS=top_size_alternate` |
| input backpressure cycles, 32-chirp frame, S = N = 2,048 and 256 alternating, 2 us gap, random memory stalls | 0 | 0 | `make test TESTS=top_size_mix` |
| dropped chirps, same frame | 0 | 0 | `make test TESTS=top_size_mix` |
| input backpressure cycles, 32-chirp frame, S = N = 2,048 and 512 alternating, 2 us gap, random memory stalls | 0 | 0 | `make test TESTS=top_size_mix512` |
| dropped chirps, same frame | 0 | 0 | `make test TESTS=top_size_mix512` |
| SQNR against the float64 model of the same correction | >= 70 dB | 87.95 dB | `make test TESTS=top_sqnr` |
| peak sidelobe change against an ideal chirp, orders 3 to 7, 2 rad, 100 MHz sweep over S = 768 of N = 1,024, fitted coefficients (uncorrected 2.201 dB) | <= 1 dB | 0.022 dB | `make test TESTS=top_lin_fitted` |
| integrated sidelobe change, same, fitted coefficients | <= 1 dB | 0.009 dB | `make test TESTS=top_lin_fitted` |
| peak position error, same, fitted coefficients (uncorrected 0.181 bin) | <= 0.05 bin | 0.0008 bin | `make test TESTS=top_lin_fitted` |
| peak sidelobe change, orders 3 to 7, 2 rad, 1 GHz sweep, host-seeded coefficients | <= 1 dB | 0.006 dB | `make test TESTS=top_linearization` |
| integrated sidelobe change, same | <= 1 dB | 0.007 dB | `make test TESTS=top_linearization` |
| peak position error, same | <= 0.05 bin | 0.0000 bin | `make test TESTS=top_linearization` |
| peak sidelobe change, 100 MHz sweep, S = N = 1,024, host-seeded coefficients | <= 1 dB | 1.181 dB (missed) | `make test TESTS=top_linearization_wide` |
| integrated sidelobe change, same | <= 1 dB | 0.915 dB | `make test TESTS=top_linearization_wide` |
| peak position error, same | <= 0.05 bin | 0.0151 bin | `make test TESTS=top_linearization_wide` |
| peak sidelobe change, 100 MHz sweep, S = 896 of N = 1,024, window zero from S on, host-seeded coefficients | <= 1 dB | 0.021 dB | `make test TESTS=top_linearization_padded` |
| integrated sidelobe change, same | <= 1 dB | 0.025 dB | `make test TESTS=top_linearization_padded` |
| peak position error, same | <= 0.05 bin | 0.0001 bin | `make test TESTS=top_linearization_padded` |
| peak sidelobe change against an ideal chirp, reference bursts of 0.2, 0.5 and 0.9 of its amplitude on 5% of the chirp, recommended and reset fit limits, 100 MHz sweep over S = 768 of N = 1,024 (uncorrected 2.201 dB) | <= 1 dB | 0.186 dB | `make test TESTS=top_est_weak_burst` |
| integrated sidelobe change, same | <= 1 dB | 0.040 dB | `make test TESTS=top_est_weak_burst` |
| peak position error, same (uncorrected 0.181 bin) | <= 0.05 bin | 0.0016 bin | `make test TESTS=top_est_weak_burst` |
| SNR loss of targets at 10 to 30 dB clean SNR, bursts from the noise to full scale on up to 5% of each chirp, 16 channels, taper repair | <= 1 dB | 0.83 dB | `make test TESTS=top_robustness` |
| same, interpolation repair (anchors of 8 samples) | <= 1 dB | 0.74 dB | `make test TESTS=top_robustness` |
| target SNR loss of a 53 dB target, bursts on 5% of each chirp, taper repair | <= 1 dB | 15.55 dB (missed) | `make test TESTS=top_interference` |
| same, interpolation repair | <= 1 dB | 14.77 dB (missed) | `make test TESTS=top_interference` |
| worst slack at 3.125 ns, slow corner, whole top, synthesis estimate | >= 0 | +76 ps | `make synth` (`synth-range`) |
| worst slack, same netlist, ideal-clock report | >= 0 | +11.9 ps, 0 failing ends | `make synth` (`synth-range`) |
| worst slack at 3.125 ns, small build, synthesis estimate | >= 0 | +39 ps | `make synth` (`synth-small`) |
| worst slack, same netlist, ideal-clock report | >= 0 | +28.0 ps, 0 failing ends | `make synth` (`synth-small`) |
| range processor unit layouts at the large build's parameters (group range), routed at 3.125 ns: every net routed, no router DRC violation, no negative setup or hold slack at WC and BC, no constraint gap, routed netlist proved equal to its RTL, every unit whole, the FFT engines, the estimator with its basis RAM macros in columns, the reset synchronizer, the reference delay line and the stream-0 ingest and conditioning included | all 23 | 23 of 23 | `make pnr` |
| the same at the small build's parameters, every unit whose parameters differ (group small); the reference extractor, the reference delay line and the stream-0 ingest and conditioning take the same parameters in both builds and are counted in the row above | all 14 | 14 of 14 | `make pnr` |
| mutants of 144 in the table, both processors, killed or proved equivalent | all but at most two waived | 136 killed, 6 proved equivalent, 2 waived | `make mutants` |
| line coverage of the design RTL of both processors, all tests | >= 90% | 99.5% | `make coverage` |
| branch coverage, same | >= 90% | 99.1% | `make coverage` |
| cover points of both test plans hit | all | all 38 (19 and 19) | `make coverage` |
| properties proved, FIFO, skid, chirp-buffer control, output DMA bursts, register queues, the corner turn's tile-half ownership and exactly-once reading, and the cell buffer's row-half and accumulator ownership | all | 372 of 372 (369 unbounded, 3 to depth 24); 25 of 25 cover points reached | `make formal` |

The table below adds the figures of the range processor's later top-level
cases and of its gate-level release steps, measured on this tree.

| figure | target | measured | make target |
|---|---|---|---|
| chirp pulses one a cycle for 200 cycles, then 10, 100 and 171 cycles apart, then fitted chirps of S = 1,024: decisions, records, headers and counters equal to the model, large and small | exact | exact | `make test TESTS="top_seq_glitch top_seq_glitch_small"` |
| chirps of S = 8 with a beat every clock, BUSY decisions, large and small | exact | exact | `make test TESTS="top_seq_short_chirps top_seq_short_small"` |
| partly loaded bank never fitted, bank 1 loaded while chirps use bank 0, profiles switched at a frame pulse | exact | exact | `make test TESTS="top_basis_partial top_basis_switch"` |
| a frame start while eight frames await completion takes no descriptor | exact | exact | `make test TESTS=top_frame_full` |
| chirps lost with the memory held under 5,000 cycles between closes, S = N = 1,024, 16 channels | 0 | 0 | `make test TESTS=top_pool_late` |
| a slot freed at its header and loaded by the next chirp while the discarded tail of the old chirp's last block is in bin selection: kept bins at their own addresses only, the fit of each header, large and small, pulse spacings swept over 21 offsets, seeds 1 and 2 | exact | exact | `make test TESTS="top_slot_release_large top_slot_release_small top_slot_release_sweep top_slot_release_sweep_small top_slot_tail top_slot_tail_small"` |
| netlist of the small build, three top-level cases, memory image against the model | exact | exact | `make pnr` (`make gate`, GATE_BUILD=small) |
| netlist of the large build, three top-level cases (memory stalls and errors, reset in traffic) | exact | exact | `make pnr` (`make gate`, GATE_BUILD=large) |
| control outputs known in reset and after it, `frame_done_valid` and `active` among them, every flip-flop started unknown, register access in the first cycle after reset, both builds | all | all | `make pnr` (`make gate`, GATE_BUILD small and large) |

The frame processor's figures are listed below. The TDM, DDMA and
numerics cases run on both builds unless the row says otherwise.

| figure | target | measured | make target |
|---|---|---|---|
| cycles from the start of the throughput job (M = 32, C = 16, R = 1,024, N_D = 32) to its completion, stalls of 20% on every AXI channel, read latency 32 to 128 | <= 439,910 | 273,536 | `make test TESTS=frame_top_throughput` |
| same job four times, pushed every 439,910 cycles: cycles each, and pushes that found the queue full | <= 439,910, none | 273,460 to 273,584, none | `make test TESTS=frame_top_throughput_queue` |
| cycles of the short-burst job (M = 512, R = 64), read latency 100 | none stated | 279,662 | `make test TESTS=frame_top_short_bursts` |
| cycles of the TDM job M = 64, T = 4, C = 16, R = 1,024, random stalls (small build: C = 4) | <= 879,821 | 535,945 (small 265,887) | `make test TESTS="frame_top_tdm_throughput frame_top_tdm_throughput_small"` |
| cycles of the DDMA job M = 32, T = 4, B = 8, random stalls (small build: C = 4) | <= 439,910 | 273,553 (small 134,744) | `make test TESTS="frame_top_ddma_throughput frame_top_ddma_throughput_small"` |
| SQNR of the range-Doppler cube against the float64 model, plain job | >= 70 dB | 103.05 dB | `make test TESTS=frame_top_sqnr` |
| Doppler bin of a tone placed in bin 11 of 64 | bin 11 | bin 11 in every row | `make test TESTS=frame_top_sqnr` |
| SQNR of a TDM job (T = 4) against the float64 model, large and small | >= 70 dB | 97.15 dB, 97.15 dB | `make test TESTS="frame_top_tdm_sqnr frame_top_tdm_sqnr_small"` |
| SQNR of a DDMA job (T = 4, B = 8) against the float64 model, large and small | >= 70 dB | 105.40 dB, 105.38 dB | `make test TESTS="frame_top_ddma_sqnr frame_top_ddma_sqnr_small"` |
| SQNR of the compensated slot words, TDM T = 3 (N_D = 128) and T = 12 (N_D = 32), moving targets | >= 70 dB | 96.33 dB in both, both builds | `make test TESTS="frame_top_tdm3 frame_top_tdm12"` (and `_small`) |
| error of the phase step across the virtual array of a target at a known angle, TDM T = 3 and T = 12 | <= 3.16e-4 rad | 6.4e-7 and 1.4e-7 rad (small 2.1e-6 and 5.1e-7 rad) | `make test TESTS="frame_top_tdm3 frame_top_tdm12"` (and `_small`) |
| BAND of every cell equal to the model, DDMA T = 4, B = 8 and T = 12, B = 16, two targets in one range bin, noise-only rows | every cell | every cell (80 of 80; 32 of 32 and 4 of 4) | `make test TESTS="frame_top_ddma8 frame_top_ddma16"` (and `_small`) |
| BAND = E on rows whose bands tie (zero rows, impulse rows, an all-missing job) | every cell | every cell | `make test TESTS="frame_top_ddma_tie frame_top_ddma_tie_small"` |
| plain, TDM, DDMA and plain jobs back to back, each starting while the one before drains | exact, 3 of 3 overlapping | exact, 3 of 3 | `make test TESTS="frame_top_mode_change frame_top_mode_change_small"` |
| SQNR with a reflector 40 dB and 60 dB above the job's bins | >= 70 dB | 92.62 dB and 72.63 dB (small 92.66 dB and 72.68 dB) | `make test TESTS="frame_top_near_reflector frame_top_near_reflector_small"` |
| SQNR with thermal noise in every channel under a full-scale tone | >= 70 dB | 103.04 dB (small 103.03 dB) | `make test TESTS="frame_top_thermal frame_top_thermal_small"` |
| rows, power rows, records and registers against the model, 45 cases on both builds (one on two more seeds) and 3 on the large build | exact | exact | `make test` (frame_top_*) |
| `hrs_top` and `hrs_frame_top` on one memory, WAIT jobs started by the completion strobe, plain and TDM frames, against both models | exact | exact | `make test TESTS="system_basic_small system_basic_large system_tdm_small system_tdm_large"` |
| a reset of the range processor alone in the cycle of a completion push, one cycle after one and two cycles after one, WAIT jobs for later frames queued: jobs started, LAST_FRAME and its valid bit, other registers changed, access in the first cycle after the reset | none, exact, none, completes | none, exact, none, completes | `make test TESTS="system_range_reset_done_small system_range_reset_done_large system_range_reset_near_small system_range_reset_near_large"` |
| worst slack at 3.125 ns, slow corner, `hrs_frame_top` large build, synthesis estimate | >= 0 | +35 ps | `make synth` (`synth-frame`) |
| worst slack, same netlist, ideal-clock report | >= 0 | +94.0 ps, 0 failing ends | `make synth` (`synth-frame`) |
| worst slack, small build, synthesis estimate and ideal-clock report | >= 0 | +34 ps and +56.8 ps, 0 failing ends | `make synth` (`synth-frame FRAME_BUILD=small`) |
| paths from any input to an AXI4 output or `irq`, both builds | 0 | 0 of 407 outputs | `make synth` (both `synth-frame` runs) |
| frame processor unit layouts at its large build's parameters (group frame), the checks of the range processor's layouts, every unit whole | all 9 | 9 of 9 | `make pnr` |
| the same at the small build's parameters, every frame unit whose parameters differ (group frame_small) | all 7 | 7 of 7 | `make pnr` |
| netlist of each build, top-level cases against the model (large: five cases and a TDM job; small: three cases and a TDM job) | exact | exact | `make pnr` (`make gate`, GATE_BUILD frame_large and frame_small) |
| control outputs known in reset and after it, every flip-flop started unknown, register access in the first cycle after reset, both builds | all | all | `make pnr` (`make gate`, GATE_BUILD frame_large and frame_small) |

The synthesis estimate includes wires and the clock tree as the synthesis
tool predicts them for layout. The ideal-clock report times the same netlist
with wires by fan-out only (Harar-RSP Synthesis and Timing Sheet, section
4). The layout figures are those of routed units at both corners (the same
sheet, section 6), and the frame processor's synthesis is in section 7.

The synthesis, layout and gate-level rows of the tables above come from
one `make synth` and then one `make pnr` on a clean clone of commit f6e7fd7
with an empty HOME, on a machine of 8 cpus and 23 GiB. `.ci/run` ran on
another clone at the same time, so the times are those of a loaded machine.
`make synth` took 3 min 38 s of wall-clock time. `make pnr` started with
72 GiB free on the disk and ran with PNR_JOBS=auto, which chose 4 runs at
once, and NUM_CORES=2. Its 53 unit layouts took 55 minutes, and the whole
target, `make gate` included, took 1 h 14 min 58 s of wall-clock time and
ended with exit status 0. The largest single process of any run took
3.1 GiB (the small build's chirp buffer).

## Release sign-off

Release 1.2 holds both blocks: the range processor of release 1.1 with a
back-end slot that no unit reads or writes after its chirp's header, and
the frame processor of release 1.1 with the range processor's completion
and `range_active` taken through synchronizers. It was signed off by the
steps below, each of whose figures is in the tables above.

| step | ran | result |
|---|---|---|
| lint, elab, mutants, formal, tests with coverage, both processors | `.ci/run` on a clean clone | passed: 670 test runs passed, 12 known failing, figures above |
| synthesis and timing of all four tops at the slow corner, each held to the clock in both reports, with the check of the frame processor's registered outputs | `make synth` on a clean clone of commit f6e7fd7 (`synth-range`, `synth-small`, `synth-frame` of both builds), 3 min 38 s of wall-clock time | all four met 3.125 ns on both reports, no failing end, no input path to an AXI4 output or `irq` |
| layout of every range processor unit at the large build's parameters | `make pnr` on the same clone (PNR_JOBS=auto, 4 at once, NUM_CORES=2, 55 min for the layouts), group range, 23 unit runs | 23 passed every check |
| the same at the small build's parameters, for every unit whose parameters differ | the same `make pnr`, group small, 14 unit runs | 14 passed every check |
| the same for every frame processor unit, large build | the same `make pnr`, group frame, 9 unit runs | 9 passed every check |
| the same at the frame processor's small-build parameters, for every unit whose parameters differ | the same `make pnr`, group frame_small, 7 unit runs | 7 passed every check |
| top-level cases on the synthesized netlists | the same `make pnr`, its `make gate` (`gate-test` with GATE_BUILD small, large, frame_small and frame_large) | 3, 3, 4 and 6 cases passed |
| reset from unknown values, control outputs, first access after reset | the same `make gate` (`gate-reset`, the same four builds) | passed on all four |

A unit layout passes only when every check below holds at 3.125 ns. The
layout script in `tools/` fails the unit on any other outcome.

| check | pass rule |
|---|---|
| flow | the flow runs to its end, GDS merge included, without an error, and its final report times the extracted parasitics |
| sign-off figures | exactly nine, one `NAME VALUE` a line, each read as a count, a flag or a number |
| routing | every net routed, and the design marked as routed |
| DRC | no violation in the router's last count or in its report |
| setup | worst slack, rounded down to 0.1 ps, not negative at WC and at BC |
| hold | the same for hold |
| constraint gaps | none: every input but the clock and every output has a minimum and a maximum delay, each for rise and for fall, every register input and unit output ends a timed path, and no loop or unclocked register is found |
| equivalence | the routed netlist proved equal to its RTL |
| reset | for a unit with a reset testbench (`hrs_fifo`), every control output known after reset from unknown values |

The constraint gaps are counted in two ways. The timing tool's own check
lists the ports without delays, the unconstrained endpoints, the loops and
the unclocked registers, each name on its own line under its count, and
any other line stops the run. Its own result must agree with the count.
The constraints that the tool holds are then written out and read back,
and every delay that a port lacks is one more gap
(`signoff_port_delays.rpt`), so a port with some of its four delays cannot
pass as constrained. A corner with no timed path also stops the run. On a
copy of `pnr/hrs_unit.sdc` without the minimum delay of `rst_async_n` (a
deliberate test bug, never in the product), `make pnr UNIT=hrs_reset_sync`
failed with three gaps, one from the check and two from the read-back
(minimum rise and minimum fall). The constraint file therefore gives
`rst_async_n` both delays ahead of its false path.

The layout checks were also tried with `make pnr UNIT=hrs_skid` on copies
of commit 8e0b959, each with one deliberate fault: a clock of 300 ps, a
minimum port delay of -1,500 ps, a missing cells figure, an unrouted count
that is not a number, a data input with a maximum delay only, `rst_n`
without its minimum delay, an unread line in the check's report, and RTL
changed after synthesis. Each failed the unit. An indented unread line
passed on that commit, and the hook has since required every name to
follow its count line. These trials are not make targets.

Every figure of the synthesis, layout and gate-level steps above was
measured on commit f6e7fd7, the last change to the design, its constraints
and the release flow, and none is carried over from an earlier tree. The
commits after it change documents and one comment of the layout script, so
no synthesis, layout or gate-level run was repeated after them. Each
unit layout is signed off against the unit constraints alone, so the paths
across unit ports are timed in one cycle only by the whole-top synthesis
(known issues). The sign-off did not run these: layout of either top as a
whole, a routed netlist of either top, gate-level runs with delays, reset
from unknown values of any routed netlist but `hrs_fifo`, a formal proof
of the estimator's queue bounds or of the DDMA band choice, and DRC or LVS
beyond the router's own checks (the PDK has no other sign-off deck here).
CFAR detection, the angle FFT and compressed cube storage are not part of
this release.

## Known issues

- `top_linearization_wide` misses the peak sidelobe target (1.181 dB against
  1 dB) for a 100 MHz sweep with S = N, where the target is 115 samples
  away. The deskew advances the target by its delay circularly, so the part
  pushed before sample 0 reappears at the end of the block, where step 3
  applies the phase error of the wrong end of the chirp. The float64 model
  gives 1.180 dB with the circular deskew and 0.022 dB without the wrap
  (`python3 dv/model/lin_wrap.py`). With S = N the correction holds up to
  56 samples of delay. Longer delays need S < N with N - S at least the
  largest delay and the window zero from sample S on (interface datasheet,
  deskew delay range), which `top_linearization_padded` and
  `top_lin_fitted` meet. Listed as known failing.
- `top_interference` misses the robustness target by far for a strong
  target: 15.55 dB (taper) and 14.77 dB (interpolation) of SNR loss against
  1 dB at about 53 dB of clean SNR. Discarding 5% of a strong tone's samples
  spreads about 5% of its power over the spectrum, roughly 12 dB above the
  thermal floor, so no repair that discards samples can hold such a target
  within 1 dB. The robustness target is measured on targets of 10 to 30 dB
  (`top_robustness`), as the mitigation document defines. Listed as known
  failing.
- `top_robustness` meets its target on seed 1 with 0.17 dB (taper) and
  0.26 dB (interpolation) to spare. On seeds 1 to 5 the simulation gives
  0.60 to 0.87 dB and 0.60 to 0.79 dB, equal to the model
  (`python3 dv/model/rob_study.py --seeds 1 2 3 4 5`), and seed 5 runs as
  `top_robustness_seed5`. The default anchor of 8 samples
  interpolates strong low-frequency tones worse than an anchor of 1
  (ANCHOR = 3). No top case drives ANCHOR 1 to 3. A burst found only by the
  window test can end up to 7 samples early.
- `hrs_chirp_buffer` is proved equal to its RTL in three steps rather than
  in one: each of its three sub-modules, kept whole in synthesis, against
  its RTL, the unit with them as boxes, and the routed netlist against the
  synthesized one (Harar-RSP Synthesis and Timing Sheet, section 6.1). The
  one-step check of the routed unit ended undecided. Its hold is repaired
  to a margin of 50 ps, which inserts about 39,000 hold buffers against
  about 18,000 with the 20 ps margin of the other units.
- Hold slack at BC ends below the unit's repair margin, though not
  negative, in 47 of the 53 unit layouts of the final `make pnr`. The
  margin is 20 ps, and 50 ps for the chirp buffer, the corner turn and the
  cell buffer. The lowest are FFT engine C at 8.9 ps (14.3 ps in the small
  build), the Doppler engine at 11.1 ps (15.3 ps small), FFT engine A at
  13.5 ps (16.5 ps small), the estimator at 14.7 ps (13.5 ps small), the
  interference mitigation at 14.9 ps and the output DMA at 15.3 ps
  (15.1 ps small). Of the units repaired to 50 ps, the chirp buffer ends at
  24.7 ps (42.0 ps small), the corner turn at 42.0 ps (43.9 ps small) and
  the cell buffer at 27.7 ps (20.8 ps small). Only the skid buffer, the
  FIFO, both ingest layouts and the reset synchronizer end at 20 ps or
  more.
- Paths across unit ports are not signed off after layout. Each processor
  is laid out unit by unit and neither top as a whole. A unit is
  constrained with a quarter of the period (781 ps at 3,125 ps) outside
  each port, which leaves it 3,125 - 781 - 150 = 2,194 ps on its side of
  a port, at an output and at an input alike, so a path from a flip-flop
  of one unit through its output logic and the next unit's input logic to
  a flip-flop can pass both unit layouts with up to 4,388 ps against one
  period. Budgets compose only where the delays on the two sides of a port
  add up to at least the period less the setup uncertainty (1,488 ps each).
  These paths, among them `be_en` into every back-end unit, the handshakes
  between units and the register file's APB read path, and the top's own
  logic outside every unit (such as `hrs_top`'s adder of the lost-error
  counts), are timed in one cycle only by whole-top synthesis of the four
  tops, before layout (`make synth`, figures above). A trial of unit
  synthesis with composing budgets (`make synth-unit UNIT=u
  UNIT_INPUT_MAX=1488 UNIT_OUTPUT_MAX=1487`, and 975 and 2,000) met the
  clock in 20 of 28 unit runs in both splits. The other eight (chirp timing,
  chirp buffer, output DMA, range and frame register files, estimator, job
  sequencer, cube fetch) miss by 51 to 642 ps on paths from a unit input
  to a unit output, which no split of the period can sign off alone, so
  they need registered ports, a budget per port pair or a layout of the
  whole top (Harar-RSP Synthesis and Timing Sheet, section 6.5). No unit
  was laid out with such budgets.
- The unit constraints give the register file's APB ports an input and an
  output delay of 781 ps where the top gives 1,250 ps. A smaller port
  delay is a looser budget, so its unit layout times the paths to and from
  these ports 469 ps looser than the top at each APB port (from a register
  to `apb_prdata`, 2,194 ps against the top's 1,725 ps), and only whole-top
  synthesis times them at the top's budget. The CPL_POP and ERR_POP pops
  have a decode of their own that equals the old one for every APB4
  transfer with a setup phase. An equivalence check without the APB4 rules found a difference
  only for inputs that break APB4, and that case was not proved under an
  APB4 assumption.
- The small build of the range processor meets 3.125 ns by +39 ps on the
  synthesis estimate (`make synth`, its `synth-small` run), a margin that
  a change elsewhere can take away. Its basis RAM controls, reference
  extractor outputs and window table write were registered or decoded
  apart to get there (Harar-RSP Synthesis and Timing Sheet, section 9).
  The ideal-clock report counts nets of many macro pins as buffered, and
  only the basis RAM nets were timed as written. Every unit of the small
  build was laid out at its parameters in the final `make pnr`, the 14
  whose parameters differ in the group small and the others, the stream-0
  ingest and conditioning among them, in the group range. The small top
  was not laid out as a whole, and the hold item above gives its lowest
  hold figures.
- The gate-level runs use the synthesis netlist with the cell models'
  timing off. No routed netlist of the whole top exists, and no delays were
  annotated. Only `hrs_fifo` has a routed-netlist reset run.
- A chirp dropped at open is not decided by the estimator (it has no header
  and no coefficients), so it makes no FIT_REJECT record and is not counted
  in CNT_FIT_REJECT. It adds one to its profile's hold count, so a run of
  drops still leads to STALE. A chirp that finds both accumulator buffers
  taken is rejected with BUSY, which depends on the cycle timing of the
  estimator's sequencer (Harar-RSP Polynomial Estimator, section 3.2). The
  decision-queue bound of four chirps is asserted in simulation and not
  proved, because the estimator is too large for the formal setup.
- A decision can follow its chirp's close by up to 730 cycles when chirps
  with a basis close closer than 174 cycles apart. The model's estimate of
  the back end's read start still assumes 256 cycles, and the margin of the
  sample pool covers the difference.
- BASIS_LOADED is not checked against the words written, so a host that
  sets it on a partly written bank gets fits from words never written since
  reset. No top-level case sets LOADED on a partly written bank or writes
  RESET_FIT while chirps of its profile wait for a decision.
- The reference extractor flags a sample outside its phase window or more
  than an eighth away from the average magnitude of good samples. With a
  plausibility limit above 32 a burst stronger than the reference can still
  be accepted step by step and slip the unwrap by 2 pi. Bursts of 0.2, 0.5
  and 0.9 of the reference on 5% of a chirp are flagged on every sample at
  the recommended and at the reset limits (`top_est_weak_burst`), and
  every burst of 0.2 or more is at a plausibility limit of 6 or less. A
  weaker burst, below about 0.16 of the reference at the reset limit of 4,
  can still be partly accepted, and only the residual limit catches those
  samples, whose reset value catches nothing. In the float64 model, bursts
  of 0.1 and 0.15 of the reference on 5% of the chirp of
  `top_est_weak_burst` (seeds 1 and 2) were accepted at the reset limits
  with a peak sidelobe change of up to 13.2 dB, and held for RESIDUAL at
  the recommended limits. No test case drives such a burst.
  A chirp whose reference has up to the jump limit of flagged samples (64
  at reset) still updates the coefficients from the samples around them, so
  a host that wants every burst held must set the jump limit to 0
  (Harar-RSP Reference Extractor, sections 2.4 and 5).
- The cycle in which a record or completion reaches its queue is not seen
  at the ports, so the same-cycle rules of ERR_POP, CPL_POP and a chirp
  closing as the oldest of four leaves chirp timing's record queue are shown
  by the unit tests `ctrl_regs` and `fe_control_points`. The top-level
  cases check that every record is read or counted in CNT_LOG_LOST.
- A frame refused a descriptor by a full frame table and holding no chirp
  leaves no error record. CNT_FRAME_FULL counts it, with no interrupt.
- The model's write and completion times are estimates. A completion that
  the model places less than 2,000 cycles before a reset, or a frame that
  has ended but not completed when a reset comes, may give a
  `frame_done_valid` strobe or not, and the checker accepts either. Every
  other completion strobe is judged in order against the model.
- Verilator 5.052 zero-extends a signed size cast in the reference
  extractor when the estimator is elaborated in the same design. The RTL
  sign-extends by replication there, and an assertion checks the step. A
  second cast of the same kind in the estimator is harmless; lint does not
  guard against others.
- The 1 GHz linearization case does not tell a corrected chirp from an
  uncorrected one (0.37 dB uncorrected); `top_lin_fitted`,
  `top_linearization_wide` and `top_linearization_padded` do.
- The top-level cases run on seeds 1 and 2, and the unit tests on their
  own seed only. `make test SEED=N` runs every test on seed N.
  `top_est_wrap_burst` runs on seeds 1 to 5.
- Flops behind the reset synchronizer keep their start values until the
  first clock edge in simulation when the synchronizer starts low, so a
  check must not judge that first edge. The RAM range checks and the
  extractor testbench were mended for this. Other checks were not reviewed
  for it, and the simulator named sim randomizes the start state of the
  named modules only.
- CI runs lint, elab, the mutants, the proofs, the tests with coverage and
  the coverage report in one pass. A clean-clone `.ci/run` of commit
  7d95666 took 33.6 minutes on eight cores with no other job (670 test
  runs passed, 12 known failing; mutants 3.2 minutes, proofs 6.3 minutes,
  tests 23.3 minutes), a little over its aim of about half an hour. On
  f6e7fd7 it passed with the same counts in 68.6 minutes, with `make synth`
  and `make pnr` running on the same machine, so that time is not
  comparable. No case was split or trimmed for it. The release steps are not part of it:
  `make synth` (with its four runs `synth-range`, `synth-small` and
  `synth-frame` of both builds) and `make pnr` (with its four groups
  `pnr-range`, `pnr-small`, `pnr-frame` and `pnr-frame-small`, and
  `make gate`, which runs `gate-test` and `gate-reset`).
- The four layout lists are kept by hand against the two tops. A trace of
  every instance of both tops in both builds found each one covered, and
  nothing checks the lists when a top changes. The frame processor's small
  group lays out `hrs_frame_job` at N_CHANNELS=4, which gives the same
  netlist as its large entry (the same figures in both groups).
- `make -n pnr` still starts the layout runner, because its command line
  names the make. The runner then prints the commands of its runs and
  starts none.
- Mutants M0034 (chirp buffer) and M0138 (cell buffer package) are waived
  as equivalent by reasoning, with no proof. M0138 drops the top bit of a
  72-bit band sum in a compare, and the bound that keeps that bit zero
  comes from the power path ahead of the band choice, which the proof's
  module boundary leaves free. M0055, M0113, M0114, M0127, M0142 and M0155
  are proved equivalent by equivalence proofs that `make mutants` runs, each on
  the smallest module that holds the line and at the large build's
  parameters only; the M0113 and M0114 proofs read `$onehot` rewritten as
  an equal expression in both copies.
- The frame processor's CFAR detection (CA and OS), its angle FFT and
  compressed cube storage are not built. The power map of every mode is
  written in the format the CFAR will read.
- The frame processor is laid out unit by unit in both builds (`make pnr`,
  groups frame and frame_small, Harar-RSP Synthesis and Timing Sheet,
  section 7.7), and `hrs_frame_top` is not laid out as a whole in either
  build, so the wires between its units and its reset tree are not timed.
  Its synthesis meets 3.125 ns by +35 ps (estimate) and +94.0 ps (ideal
  clock) in the large build and +34 ps and +56.8 ps in the small build,
  and paths untouched by a change moved by up to 338 ps from one run to
  the next, so a later change can bring one below zero. The RAM wrapper
  maps the corner turn's tile halves to 384 macros of 256 by 32 bits and
  the cell buffer to 170 macros, its least-area tiling.
- The frame processor's synchronizers of the range processor's completion
  and `range_active` rest on an order that `hrs_top` gives: `active`, the
  root of its reset tree, falls no later than `frame_done_valid` and
  `frame_done_number` change, and rises on a clock edge (Interface
  Datasheet, section 9). No run shows a range reset inside the setup and
  hold window of an edge, because the simulators change the reset away
  from the edge. The unit tests `frame_job` and `frame_job_small` drive the
  sample that such a reset can leave, and the system cases check the rule
  at the ports. A completion strobe in the last two cycles before a range
  reset is dropped (Frame Processor Interface Datasheet, section 2.3).
- The top checker's assertion that every beat reading the slot table finds
  its slot held and of its own fit cannot tell apart two chirps that share
  a fit identity (seed coefficients, for example). Bin selection's own
  checker and the slot cases' memory images catch a tail judged against
  another chirp's span.
- In DDMA mode a window widens each target's peak, so a target in the
  neighbouring cell can leave a cell fewer than E empty bands and the cell
  then takes the other target's band (`frame_top_ddma8`, 7 of 8 target
  cells on their true band, the RTL equal to the model on every cell).
- No formal proof covers the DDMA band choice's result or its tie rule;
  simulation checks both against the model and counts the ties.
- The frame exponent follows the largest kept bin of each chirp, not only
  the job's bins, so a job far below a near reflector keeps fewer bits.
  `frame_top_near_reflector` measures 92.62 dB of SQNR for a reflector
  40 dB above the job's bins and 72.63 dB for one 60 dB above (large
  build; 92.66 dB and 72.68 dB small), so the 60 dB case meets the 70 dB
  target by less than 3 dB, and a reflector much above 60 dB would miss it.
- A range frame with write errors can leave stale bins under a header with
  the right frame number, which the frame processor cannot see. The host
  must check the range completion record before using the rows (Frame
  Processor Interface Datasheet, section 10).
- Events that meet in one cycle at the frame processor's registers (a job
  push in the cycle of a start, an interrupt event in the cycle of its
  clear, a flush in the cycle of a start) cannot be timed from a top-level
  case, so the unit tests `frame_regs` and `frame_ctrl` show them. Partial
  APB strobes are tested in `frame_regs` only.
- The corner turn's proof runs one channel group at N_D = 2, below the
  datasheet's smallest size, with M of 1 or 2 and four bins, and does not
  reach the FFT size gap, which its bound checker asserts in simulation.
  The frame model's self-tests (`dv/model/test_frame_model.py`)
  and the range model's are not run by CI.
- The frame port checker expects `apb_pready`, `m_axi_rready` and
  `m_axi_bready` from the third edge after reset is released, one edge
  later than the datasheet's reading.
- The frame testbenches repeat the port lists and some helper tasks of the
  range testbench and of each other, as the duplicates tool lists. The two
  power-on testbenches share their program reader and checks in one
  include file; the port lists and shells were not factored.
