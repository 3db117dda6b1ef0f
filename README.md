# Harar-RSP

Harar-RSP is an FMCW radar range-processing block in SystemVerilog. It takes
up to four transceiver streams of 16-bit complex samples, corrects every chirp
for the synthesizer's phase error in three steps (time-domain rotation,
frequency-domain deskew, second rotation), and writes windowed range spectra
to memory over a 256-bit AXI4 write port. It runs on one clock at 320 MHz and
targets ASAP7.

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
  extraction with unwrapping and plausibility limits, a polynomial fit of
  order 1 to 7 against a host-loaded basis, a tracking gate, held and stale
  fits, and a fit identity and residual RMS in every chirp header.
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
  error log, counters and a level interrupt. C register header in
  `sw/hrs_regs.h`.

## Using it

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | unit and top-level tests on both simulators |
| `make elab` | synthesis lint of both builds |
| `make mutants UNITS="..."` | runs the mutant table rows of those units |
| `make coverage` | line, branch and test-plan cover points over every test |
| `make formal` | the proofs in `dv/formal` |
| `make synth` | synthesis of the large build at the slow corner |

The test command is `make test`; `.ci/run` installs what it needs and runs
lint, elab, the mutants, coverage, the proofs and the tests. The tools behind each step and their
versions are described in `tools/`. The documents are in `doc/`: the interface datasheet
(ports, registers, memory layout), the numeric format, the architecture, the
unit designs, the design review and the test plan.

## Measured results

Each figure below was measured by the make target in its row, on seed 1. The
top-level cases run on the large build unless named small, in both
simulators.

| figure | target | measured | make target |
|---|---|---|---|
| input backpressure cycles, 32-chirp frame, 16 channels, S = N = 1,024, 2 us gap | 0 | 0 | `make test TESTS=top_throughput` |
| dropped samples, same frame | 0 | 0 | `make test TESTS=top_throughput` |
| input backpressure cycles, 32-chirp frame, 16 channels, S = N = 1,024 and 512 alternating, 2 us gap | 0 | 0 | `make test TESTS=top_size_alternate` |
| dropped chirps, same frame | 0 | 8 of 32 (missed) | `make test TESTS=top_size_alternate` |
| input backpressure cycles, 32-chirp frame, 16 channels, S = N = 2,048 and 256 alternating, 2 us gap | 0 | 0 | `make test TESTS=top_size_mix` |
| dropped chirps, same frame | 0 | 8 of 32 (missed) | `make test TESTS=top_size_mix` |
| SQNR against the float64 model of the same correction | >= 70 dB | 87.95 dB | `make test TESTS=top_sqnr` |
| peak sidelobe change against an ideal chirp, orders 3 to 7, 2 rad, 1 GHz sweep (host-seeded coefficients) | <= 1 dB | 0.006 dB | `make test TESTS=top_linearization` |
| integrated sidelobe change, same | <= 1 dB | 0.007 dB | `make test TESTS=top_linearization` |
| peak position error, same | <= 0.05 bin | 0.0000 bin | `make test TESTS=top_linearization` |
| peak sidelobe change, 100 MHz sweep (host-seeded coefficients) | <= 1 dB | 1.181 dB (missed) | `make test TESTS=top_linearization_wide` |
| integrated sidelobe change, 100 MHz sweep | <= 1 dB | 0.915 dB | `make test TESTS=top_linearization_wide` |
| peak position error, 100 MHz sweep | <= 0.05 bin | 0.0151 bin | `make test TESTS=top_linearization_wide` |
| peak sidelobe change, 100 MHz sweep, S = 896 of N = 1,024, window zero from S on (host-seeded coefficients) | <= 1 dB | 0.021 dB | `make test TESTS=top_linearization_padded` |
| integrated sidelobe change, same | <= 1 dB | 0.025 dB | `make test TESTS=top_linearization_padded` |
| peak position error, same | <= 0.05 bin | 0.0001 bin | `make test TESTS=top_linearization_padded` |
| peak sidelobe change, orders 3 to 7, 2 rad, 100 MHz sweep over S = 768 of N = 1,024 (fitted coefficients) | <= 1 dB | not yet measured on the RTL | `make test TESTS=top_lin_fitted` |
| integrated sidelobe change, same (fitted coefficients) | <= 1 dB | not yet measured on the RTL | `make test TESTS=top_lin_fitted` |
| peak position error, same (fitted coefficients) | <= 0.05 bin | not yet measured on the RTL | `make test TESTS=top_lin_fitted` |
| target SNR loss, bursts on 5% of each chirp, taper repair | <= 1 dB | 15.55 dB (missed) | `make test TESTS=top_interference` |
| target SNR loss, same, interpolation repair | <= 1 dB | 14.77 dB (missed) | `make test TESTS=top_interference` |
| SNR loss of targets at 10 to 30 dB clean SNR, bursts from the noise to full scale on up to 5% of each chirp, 16 channels, taper repair | <= 1 dB | 0.83 dB | `make test TESTS=top_robustness` |
| same, interpolation repair (anchors of 8 samples) | <= 1 dB | 0.74 dB | `make test TESTS=top_robustness` |
| worst slack at 3.125 ns, slow corner, whole top, synthesis estimate | >= 0 | +58 ps | `make synth` |
| worst slack, same netlist, ideal-clock report | >= 0 | -502 ps | `make synth` |
| mutants killed, of 30 drawn | all but at most two waived | 29 killed, 1 waived | `make mutants` |
| line coverage of the design RTL, all tests (not yet in CI) | >= 90% | 98.9% | `make coverage` |
| branch coverage, same | >= 90% | 98.5% | `make coverage` |
| test plan cover points hit | all 18 | 13 (missed) | `make coverage` |
| properties proved, FIFO, skid, chirp-buffer control, output DMA bursts and register queues (not yet in CI) | all, every cover point reached, under 10 min on 2 cores | 197 of 197, unbounded; 16 of 16 cover points reached; 4 min 5 s and 4 min 26 s with `JOBS=2` | `make formal` |

The size frames were measured on the RTL with the two-bank chirp buffer,
before the chirp-buffer pool. The testbench stops those runs at its first
error, so the dropped chirps are the CNT_DROPPED read in the run's APB log,
and the input wait is the testbench's count.

The synthesis estimate includes wires and the clock tree as the synthesis
tool predicts them for layout; the ideal-clock report times the same netlist
with wires by fan-out only. Layout has not been run, so neither is a sign-off
figure (Harar-RSP Synthesis and Timing Sheet, section 4).

## Known issues

- Coverage and formal proofs run outside CI (`make coverage`, `make formal`)
  and join it with the estimator's wiring, when every unit runs at the top
  level. At the last full `make coverage`, five of the test plan's 18 cover
  points were never hit: S = 1, the FIT_REJECT, STALE and INPUT_WAIT error
  codes, eight bursts outstanding, resets while `bvalid` waits and during an
  APB access, and an event beside a W1C clear, so `make coverage` fails.
  `top_single_sample`, `top_input_wait`, `top_slow_response`,
  `top_reset_waits` and `top_irq_clear` were added for all but FIT_REJECT
  and STALE, and a coverage run of those cases alone hit their cover
  statements. The full `make coverage` has not been rerun since. The DMA proofs
  cover its lane and burst modules, not the whole of `hrs_dma` (Harar-RSP
  Verification Sheet, section 5).
- `top_linearization_wide` misses the peak sidelobe target (1.181 dB against
  1 dB) for a 100 MHz sweep with S = N, where the target is 115 samples
  away. The deskew advances the target by its delay circularly, so the part
  pushed before sample 0 reappears at the end of the block, where step 3
  applies the phase error of the wrong end of the chirp. The float64 model
  gives 1.180 dB with the circular deskew and 0.022 dB without the wrap
  (`python3 dv/model/lin_wrap.py`). With S = N the correction holds up to
  56 samples of delay; longer delays need S < N with N - S at least the
  largest delay and the window zero from sample S on (interface datasheet,
  deskew delay range), which `top_linearization_padded` meets. Listed as
  known failing.
- `top_interference` misses the robustness target by far: 15.55 dB (taper)
  and 14.77 dB (interpolation) of target SNR loss against 1 dB, at a clean
  target SNR of about 53 dB (`make test TESTS=top_interference`). Discarding
  5% of a strong tone's samples spreads about 5% of its power over the
  spectrum, roughly 12 dB above the thermal floor, so no repair that
  discards samples can hold such a target within 1 dB. Listed as known
  failing.
- `top_robustness` meets the robustness target on seed 1 with 0.17 dB
  (taper) and 0.26 dB (interpolation) to spare
  (`make test TESTS=top_robustness`). On seeds 1 to 5 the model gives
  0.60 to 0.87 dB (taper) and 0.60 to 0.79 dB (interpolation)
  (`python3 dv/model/rob_study.py --seeds 1 2 3 4 5`), and the test runs
  seed 1 only. In its reported scene a strong target beside a weak one costs
  the weak target up to 14.17 dB (taper) and 16.65 dB (interpolation), for
  the same cause as `top_interference`.
- Profiles that alternate chirp lengths at the full input rate drop chirps,
  because a chirp whose N differs from the previous one waits until the
  back end has drained (design review, case S5). `top_size_alternate`,
  `top_size_mix` and `top_small_length_change` fail on it, and `top_overrun`
  finds a drop at open where the pool design drops by overrun. They are
  listed as known failing until the chirp-buffer pool replaces the two
  banks.
- `make pnr` is not set up, and the layout, hold, fast-corner and
  equivalence steps of a release have not been run.
- The 1 GHz linearization case does not tell a corrected chirp from an
  uncorrected one (0.37 dB uncorrected); `top_linearization_wide` and
  `top_linearization_padded` do.
- Every test runs one fixed seed.
- Chirp timing queues the error records of at most four closing chirps; more
  chirps with records closing while earlier ones are still being logged lose
  records, and a checker assertion fires. `top_flag_storm` drives it and is
  listed as known failing.
- The FFT engines carry an 8-bit exponent that wraps without a check, and
  the span-1,024 delay line is tiled from 23 small one-port macros, which
  costs area.
- The output DMA may send W beats before their address, which AXI4 allows
  but some subordinates refuse.
- Mutant M0001 is waived as equivalent by reasoning; no equivalence proof was
  run for it.
