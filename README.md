# Harar-RSP

Harar-RSP is an FMCW radar range-processing block in SystemVerilog. It takes
up to four transceiver streams of 16-bit complex samples, corrects every chirp
for the synthesizer's phase error in three steps (time-domain rotation,
frequency-domain deskew, second rotation), and writes windowed range spectra
to memory over a 256-bit AXI4 write port. It runs on one clock at 320 MHz and
targets ASAP7.

This is release 1.0. The release sign-off and what it did not cover are
listed under "Release sign-off" below.

## Block diagram

```
 AXIS x4 ──> ingest ──> conditioner ──> chirp buffer (pool) ───────┐
 stream 0 lane 4 ──> reference extractor ──> estimator (fit, E) ──┤
 sequencer ─> chirp timing (record, flags, tags) ─────────────────┤
                                                                  v
   step 1 rotation ──> FFT A ──> deskew ──> FFT B (inverse) ──> step 3 rotation
     ──> window ──> FFT C (range) ──> bin select ──> output DMA ──> AXI4
 APB4 ──> registers (shadows, profiles, tables, queues, error log, irq)
```

## Features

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
- APB4 registers with shadow copies applied at the frame pulse, a 16-entry
  error log, counters and a level interrupt. Every place where two requests
  meet on one queue, register or bank has a stated outcome in the interface
  datasheet, and every lost record, completion or refused frame is counted.
  C register header in `sw/hrs_regs.h`.

## Using it

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | unit and top-level tests on both simulators |
| `make elab` | synthesis lint of both builds |
| `make mutants UNITS="..."` | runs the mutant table rows of those units |
| `make coverage` | line, branch and test-plan cover points over every test |
| `make coverage-report` | the same report, read from the runs of `make test COVERAGE=1` |
| `make formal` | the proofs in `dv/formal` |
| `make synth` | synthesis of the large build at the slow corner |
| `make synth-small` | synthesis of the small build at the slow corner, the netlist of the small gate-level runs |
| `make pnr [UNIT=u PARAMS=...]` | release step: layout of each unit at the WC and BC corners, with an equivalence check of the routed netlist |
| `make gate-test [GATE_BUILD=large]` | release step: top-level cases on the synthesized netlist, checked against the model |
| `make gate-reset [GATE_BUILD=large]` | release step: the synthesized netlist from unknown state through reset and its first register accesses |

The test command is `make test`; `.ci/run` installs what it needs and runs
lint, elab, the mutants, the proofs, the tests with coverage counted, and the
coverage report. The tools behind each step and their
versions are described in `tools/`. The documents are in `doc/`: the interface datasheet
(ports, registers, memory layout), the numeric format, the architecture, the
unit designs, the design review and the test plan.

## Measured results

Each figure below was measured by the make target in its row, on seed 1. The
top-level cases run on the large build unless named small, in both
simulators, and both gave the same figures.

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
| SNR loss of targets at 10 to 30 dB clean SNR, bursts from the noise to full scale on up to 5% of each chirp, 16 channels, taper repair | <= 1 dB | 0.83 dB | `make test TESTS=top_robustness` |
| same, interpolation repair (anchors of 8 samples) | <= 1 dB | 0.74 dB | `make test TESTS=top_robustness` |
| target SNR loss of a 53 dB target, bursts on 5% of each chirp, taper repair | <= 1 dB | 15.55 dB (missed) | `make test TESTS=top_interference` |
| same, interpolation repair | <= 1 dB | 14.77 dB (missed) | `make test TESTS=top_interference` |
| worst slack at 3.125 ns, slow corner, whole top, synthesis estimate | >= 0 | +63 ps | `make synth` |
| worst slack, same netlist, ideal-clock report | >= 0 | -57 ps, 10 ends (missed; +18.6 ps before the control fixes) | `make synth` |
| units routed at 3.125 ns with no DRC violation, no negative setup or hold slack at WC and BC, and equivalence proved | all | 14 of 18 (estimator undecided, mitigation stopped, FFT engines A and C not run), on the RTL before this work's timing and control fixes | `make pnr` |
| mutants killed, of 38 in the table | all but at most two waived | 37 killed, 1 waived | `make mutants` |
| line coverage of the design RTL, all tests | >= 90% | 99.3% | `make coverage` |
| branch coverage, same | >= 90% | 98.8% | `make coverage` |
| test plan cover points hit | all 18 | 18 | `make coverage` |
| properties proved, FIFO, skid, chirp-buffer control, output DMA bursts and register queues | all | 334 of 334 (331 unbounded, 3 to depth 24); 16 of 16 cover points reached | `make formal` |

The synthesis estimate includes wires and the clock tree as the synthesis
tool predicts them for layout; the ideal-clock report times the same netlist
with wires by fan-out only. Layout has not been run, so neither is a sign-off
figure (Harar-RSP Synthesis and Timing Sheet, section 4).

## Known issues

- The whole top meets 3.125 ns by the synthesis estimate (+63 ps) but not
  by the ideal-clock report of the same netlist (-57 ps on 10 ends, all in
  the estimator's coefficient multiply and decision filter, `make synth`).
  The tree before the chirp timing and register fixes, with the same
  estimator RTL, met both (+72 ps and +18.6 ps), so the move comes from
  synthesis sizing the design anew; the figures of one unit in the top have
  moved by up to about 200 ps when another unit changed. Three rounds of
  RTL changes took the report from -499 ps to these figures. Listed as a
  miss (Harar-RSP Synthesis and Timing Sheet, sections 4 and 7).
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
- Chirps whose basis bank is loaded must close at least 172 cycles apart,
  or the estimator's queue overflows (asserted in its checker, not
  enforced). Chirps of a bank that was never written have no such limit.
- One written word marks a whole basis bank as loaded, so a partly loaded
  bank is fitted from unwritten words, and a host read of a word never
  written in a marked bank returns whatever the RAM holds. A bank not
  written since reset reads zero.
- The whole-top proofs stop at units: the DMA's lane and burst modules, the
  register queues, overflow flag and STATUS, and the chirp-buffer control at
  a small size. Three chirp-buffer properties are proved to depth 24 only
  (write-queue overflow, no write into a held word, no read ahead of a
  queued write). Counters, RESET_FIT and the table ports are not proved.
- Verilator 5.052 zero-extends a signed size cast in the reference
  extractor when the estimator is elaborated in the same design. The RTL
  sign-extends by replication there, and an assertion checks the step. A
  second cast of the same kind in the estimator is harmless; lint does not
  guard against others.
- The whole top is far past 40,000 cells, so `make pnr` lays out unit by
  unit from one config (`pnr/config.mk`) and one SDC (`pnr/hrs_unit.sdc`).
  It was run on 16 units of the RTL before the mitigation, estimator,
  chirp timing and register changes of this work, and not again after them.
  The estimator's equivalence check ended undecided, the mitigation's was
  stopped for time, and FFT engines A and C were not laid out, so the
  release sign-off is not complete (Harar-RSP Synthesis and Timing Sheet,
  section 6). Hold slack at BC is 11 to 20 ps on most units. Only the FIFO's
  routed netlist was run from unknown values through reset.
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
  the coverage report in one pass. A clean-clone `.ci/run` took 18 minutes
  on eight cores with nothing else running. The layout flow (`make pnr`) is
  not part of it.
- Mutant M0034 (chirp buffer) is waived as equivalent by reasoning; no
  equivalence proof was run for it.
