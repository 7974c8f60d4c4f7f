# hornfels-demod

hornfels-demod is a DTMB multi-carrier inner receiver in SystemVerilog. It takes
12-bit I/Q samples at 30.4 MS/s from one or two antennas and delivers equalized
carriers of the 3780-carrier frame body with per-carrier CSI on an AXI4-Stream
port. Frame-head timing, two-stage carrier acquisition, PN-correlation channel
estimation, PN removal, a 3780-point FFT and MMSE equalization sit between the
two. The large build has two antennas and 64 retained channel taps, the small
build one antenna and 32 taps.

```
 ADC domain (30.4 MHz)            core domain (384 MHz)
 +--------+   async   +---------+   symbols   +----------+  events  +---------+
 | hfs_fe |==FIFO====>| hfs_rsmp|--+--------->| hfs_corr |<-------->| hfs_acq |
 | DC AGC |           | Farrow  |  |          | 24 lanes |  passes  | timing  |
 | IQ     |           | NCO, MF |  |          +----------+          +---------+
 +--------+           +---------+  |               | CIR                |  ^
     | AGC word           ^        |               v                    v  |
                          | NCO    |          +-----------+        +---------+
                          +--------+----------| hfs_trk   |<-------| peaks   |
                                   |          | DPLL, PI  |        +---------+
                                   v          +-----------+
                              +-----------------------------------------------+
                              | hfs_sched: frame stores, channel buffers,     |
                              | jobs: hfs_pnr -> hfs_fft (H) -> hfs_fft (Y)   |
                              |       -> hfs_eq -> output buffer -> AXI4-S    |
                              +-----------------------------------------------+
              APB4 <-> hfs_regs (shadow set, phase tables, status, irq)
```

## Layout

| folder | content |
| --- | --- |
| rtl/ | the design, one module per file, and the build file lists `hfs_small.f` and `hfs_large.f` |
| dv/ | unit testbenches (one folder per unit), the C reference model and generator in `dv/model/` |
| doc/ | `interface.rst` (ports and registers), `spec.rst` and `spec/` (units to the bit), `design_review.rst` |
| sw/ | register description, its generator and the generated C header `hfs_regs.h` |
| syn/ | elaboration script and synthesis support |
| scripts/ | generators of the constant tables |

## Running

The test command is

```
make lint test elab
```

`make lint` runs Verilator `-Wall` and slang on each build and the Verible
format check, `make test` runs every unit test in parallel and prints
`N passed, N failed`, and `make elab` reads each build into Yosys and fails on
an unintended latch, a combinational loop, or an undriven or multiply driven
net. One test runs alone with `make test-<name>`. The tools are Verilator 5,
slang, Yosys with read_slang, Verible, gcc and Python 3 with NumPy and PyYAML.

## Features

This section lists only what is built and tested. Both builds lint, elaborate
and come from one RTL tree through the configuration struct.

- Front end per antenna in the ADC domain: programmable DC removal, digital AGC
  loop with acquire and track modes and a dB-linear 12-bit gain word, ADC
  saturation count, blind LMS IQ gain and phase correction, and a gray-pointer
  FIFO into the core that is flushed by a reset of either side and marks the
  stream break.
- Resampler: lockstep FIFO reads, cubic Farrow interpolator from 30.4 to
  15.12 MS/s under one timing NCO, one 32-bit carrier NCO with CORDIC
  derotation per antenna, a programmable symmetric matched filter of up to 129
  taps, and NCO updates that apply at a stated symbol index.
- Correlator with 24 complex lanes per antenna and a sample ring, serving the
  coarse, code-search, tracking-window and circular CIR passes.
- Acquisition: coarse stages at D = 10 and D = 50, code search with the
  normalized metric and adaptive threshold, both wrap candidates near the
  D = 10 wrap with a search timeout, confirmation, locked tracking with
  search windows, a boundary that follows the earliest path, loss of lock and
  re-acquisition, and frame-rate alias resolution for the fine loop.
- Tracking: fine offset into a first-order DPLL and a PI timing loop, both
  running from the first code-search peaks, with updates that carry their
  symbol index and a sticky deadline error.
- Channel estimate: bias from the retained taps, phase-aligned and
  boundary-re-indexed averaging, noise floor, threshold and streaming top-N
  selection, noise variance and the span warning.
- PN removal in four lanes over the full lag range at both body ends, with
  overlap-add.
- 3780-point FFT (4x3x3x3x5x7, Winograd kernels) with 16-bit block floating
  point and 18-bit twiddles, for bodies and channel responses.
- MMSE equalizer with noise-weighted maximal-ratio combining, Newton-Raphson
  reciprocal, 8-bit CSI and an MER estimate.
- Scheduler with two frame stores and one channel buffer per antenna, one FFT
  scratch and one output buffer, the per-frame configuration snapshot, the
  AXI4-Stream output and the whole-frame drop policy.
- Registers: APB4 with PSLVERR, a shadow set committed at a frame boundary or
  at once while unlocked and frozen while a commit is pending, two phase-table
  banks, the commit-time LFSR walk with the primitivity check and derived
  tables, status, counters, the boundary-move log, the CIR snapshot and the
  interrupt. The C header `sw/hfs_regs.h` and the register tables of the
  interface document are generated from `sw/regmap.yaml` by `sw/gen_regs.py`.

## Verification

Every unit has a self-checking testbench that runs from random initial state
with assertions on. Bit-true comparisons use the C reference model in
`dv/model/`, written from the specification, and NumPy checks the FFT. The
top-level testbench in `dv/top/` drives the small build with tuner and ADC
models, an APB driver and a stream sink with random backpressure.
`make formal` runs the SymbiYosys proofs (the fast ones also run in
`make test`), `make mutants` runs the table of deliberate test bugs in
`dv/mutants/mutants.tsv`, and `make synth` synthesizes and times each unit on
ASAP7 before placement (see `doc/synthesis.rst`).

## Measured results

Each figure names the make target that measured it.

| figure | requirement | measured | target |
| --- | --- | --- | --- |
| FFT SQNR, full-scale random 12-bit input | at least 62 dB | 66.38 dB minimum over 17 transforms | `make test-fft_sqnr` |
| FFT cycles per transform | about 22,700 | 22,818 | `make test-fft_sqnr` |
| First valid frame, 200 kHz, 50 ppm, 20 dB | within 12 frames in 19 of 20 seeds | 20 of 20, 7.05 to 7.99 frames | `make test-top_acq` |
| MER loss against the double model, 25 dB, 64QAM, AWGN, 8 frames | at most 0.25 dB | 2.37 dB (fails) | `make test-top_mer` |
| Residual CFO, first 16 locked frames, 20 dB | at most 3 Hz RMS | 5.64 Hz (fails) | `make test-top_cfo` |
| Acquisition metric at 10 kHz against sin(pi f T L)/(L sin(pi f T)) | within 0.5 dB | -1.691 dB against -1.691 dB | `make test-acq_metric` |
| DPLL residual from a 150 Hz offset, unit level | at most 3 Hz RMS | 0.71 Hz | `make test-trk_dpll` |
| Correlator search occupancy at L = 511 | about 44% | 41.5% | `make test-acq_fh945` |
| Two antennas at 25 and 15 dB, combined MER | at least the better antenna | 25.36 dB against 24.94 dB | `make test-eq_large` |
| Output stall with nothing lost, small build | 0.9 frame | 0.9 and 1.6 frames, none lost | `make test-top_stall` |
| IQ image rejection, 3% and 3 degrees | | 30.4 dB before, 80.5 dB after | `make test-fe_iq` |
| Resampler chain SNR on a 0.9 MHz tone | | 72.1 dB | `make test-rsmp_tone` |

## Known issues

Failing tests, kept in the suite and listed in `dv/known_failures.txt`:

- `top_mer`: the MER of the equalized carriers is 2.37 dB below the
  double-precision model at 25 dB SNR against a limit of 0.25 dB. The loss sits
  upstream of the equalizer and follows the sampling phase, which the timing
  loop does not hold on the peak. A KI shift of 14 gave 2.0 dB in a run outside
  the suite.
- `top_cfo`: the residual carrier offset over the first 16 locked frames is
  5.64 Hz RMS against 3 Hz, because the first locked frames still carry up to
  19 Hz.

Not built yet:

- Rotating frame heads: head-phase identification and the slip-map read port
  of the acquisition unit (the top level drives that port of the registers
  with 0). Only one-entry phase tables work.
- The long-echo scan, so an echo beyond the clean estimation span but inside
  the guard is placed at an aliased delay and only raises the span warning,
  and the long-echo flag is never raised (the top level drives the channel
  estimate's long-echo input with 0).
- A head-mode commit while running does not reach the acquisition unit, so
  frames in flight are not discarded and would be processed with the new
  table.
- The half-symbol timing step before lock, and the return to the coarse
  stages when the MER stays low while locked.
- A per-frame bit-true model of the whole chain. At the top level the
  resampler, FFT and equalizer are compared bit for bit on the running chain,
  the other units only in their own testbenches.
- Top-level tests of the large build, of the second antenna, of static
  multipath and of fading.
- Coverage measurement, and `make pnr` (placement, routing and the gate-level
  X check). `hfs_top` has not been synthesized whole.

Checks that do not pass yet and so stay out of CI:

- `make mutants`: 25 of the 29 buildable planted faults are killed (one of
  the 30 rows does not build). Four survive: M17 (a logical instead of an
  arithmetic shift whose differing top bit is cut off by the 16-bit cast), M20
  (`>` against `>=` where both arms give the same value at equality), M21 (one
  more bit of sign extension on a signed multiplier operand) and M28 (the reset
  value of the FFT read-enable flag, which every pass start overwrites and the
  state gates). We read all four as equivalent, but none is proved by eqy yet
  (the runs on the phasor's feedback path and the equalizer's seed table did
  not finish), and at most two may be waived.
- `make synth` stops short of `hfs_top`, whose synthesis did not finish in the
  time given, so the whole block has not been timed.

Weaknesses found and left:

- The matched filter takes a sample every 25 cycles against one every 25.40,
  a margin of 1.6%. Bunching far beyond the tested model could fill the FIFOs.
- The Farrow interpolator's own error reaches about 43 dB at the band edge
  against its 45 dB share (a NumPy calculation, not a test).
- The noise variance comes from the off-window lags of one head and varies by
  about 15 to 20% from frame to frame.
- The resampler's rate register resets to 0, so after a core reset the
  resampler runs at rate 0 until software commits a configuration.
- The MER status register reads an undefined value until the first frame has
  been equalized.
- The registers' derived tables are flops rather than a macro, because the
  table read ports answer in the same cycle.
- Pre-placement timing margins are thin in `hfs_trk` (about 130 ps) and the
  registers' high-fanout nets are unbuffered before placement.
