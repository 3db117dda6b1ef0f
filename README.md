# Harar-RSP

Harar-RSP is an FMCW radar range-processing block in SystemVerilog. It takes
up to four transceiver streams of 16-bit complex samples, corrects every chirp
for the synthesizer's phase error in three steps (time-domain rotation,
frequency-domain deskew, second rotation), and writes windowed range spectra
to memory over a 256-bit AXI4 write port. It runs on one clock at 320 MHz and
targets ASAP7.

## Block diagram

```
 AXIS x4 ──> ingest ──> conditioner ──> chirp buffer (2 banks) ──┐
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
- Phase-error correction from nine forward-difference coefficients per
  chirp, quadratic-phase deskew by a second-order recurrence, block floating
  point radix-2^2 SDF FFTs at run-time sizes 256 to 2,048.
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

The test command is `make test`; `.ci/run` installs what it needs and runs
lint, test and elab. Tools and their versions are described in
`tools/README.rst`. The documents are in `doc/`: the interface datasheet
(ports, registers, memory layout), the numeric format, the architecture, the
unit designs, the design review and the test plan.

## Measured results

Figures are filled in from the make target named in each row.

| figure | target | measured | make target |
|---|---|---|---|

## Known issues
