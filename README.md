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
| scripts/ | generators of the constant tables and the planted-fault runner |

## Running

The test command is

```
make lint test elab mutants
```

`make lint` runs Verilator `-Wall` and slang on each build and the Verible
format check, `make test` runs every unit and top-level test in parallel and
prints `N passed, N failed`, `make elab` reads each build into Yosys and fails
on an unintended latch, a combinational loop, or an undriven or multiply
driven net, and `make mutants` runs the planted faults of
`dv/mutants/mutants.tsv` against their tests. One test runs alone with
`make test-<name>`. Unit tests with the same testbench and sources share one
Verilator model, `make test` starts the top-level models first and then the
tests from the longest down, and every test log ends its steps with their
times (`$(BUILD)/results/times.txt` lists them, slowest first). `.ci/run`
runs lint and elaboration beside the tests. The tools are Verilator 5, slang, Yosys with read_slang,
SymbiYosys, Verible, gcc and Python 3 with NumPy and PyYAML.

## Features

This section lists only what is built and tested. Both builds lint, elaborate
and come from one RTL tree through the configuration struct.

- Front end per antenna in the ADC domain: programmable DC removal, digital AGC
  loop with acquire, settle and track modes (one step per 16 blocks while
  tracking, so the gain holds still inside a frame), a corrected log2
  detector and a dB-linear 12-bit gain word, ADC
  saturation count, blind LMS IQ gain and phase correction, and a gray-pointer
  FIFO into the core that is flushed by a reset of either side and marks the
  stream break.
- Resampler: lockstep FIFO reads, an 11-tap half-band anti-alias filter at the
  input rate, cubic Farrow interpolator from 30.4 to 15.12 MS/s under one
  timing NCO, one 32-bit carrier NCO with CORDIC derotation per antenna, a
  programmable symmetric matched filter of up to 129 taps, and NCO updates
  that apply at a stated symbol index.
- Correlator with 24 complex lanes per antenna and a sample ring, serving the
  coarse, code-search, tracking-window, circular CIR and long-echo passes.
- Acquisition: coarse stages at D = 10 and D = 50, code search with the
  normalized metric and adaptive threshold, both wrap candidates near the
  D = 10 wrap with a search timeout, head-phase identification for rotating
  heads (fractional slip with the drift removed, slip-map lookup with retries,
  own-phase confirmation), locked tracking with search windows, a boundary
  that follows the earliest path, loss of lock and re-acquisition, frame-rate
  alias resolution with frame delivery held until it has measured its heads,
  a false-lock exit on a low MER estimate, coarse windows that restart on
  noise so a relock starts from the held carrier word, and head-mode commits
  that discard the frames in flight and restart code search.
- Long-echo scan (`ACQ_LOSS.SCAN_ENABLE`): paired linear correlations over the
  circular lag range and, at L = 255, a third rank reaching 744 symbols, one
  chunk per locked head. It raises the span warning and the long-echo flag with
  their interrupts, publishes the true delays of up to four paths beyond
  L - m, and measures each of them every head with a one-lag correlation.
- Tracking: fine offset into a first-order DPLL and a PI timing loop, both
  running from the first code-search peaks at full gain until they settle,
  with a first alignment-only timing step, updates that carry their symbol
  index, and a sticky deadline error. The fine offset removes the share of a
  carrier update that falls inside its measurement, the confirmation head
  carries early and late values, and every timing step turns the carrier
  phase with it.
- Channel estimate: bias from the retained taps, phase-aligned and
  boundary-re-indexed averaging, noise floor, threshold and streaming top-N
  selection, noise variance and the span warning, and four far slots per
  antenna that send a long echo's tap at its true delay in place of its
  circular image.
- PN removal in four lanes at both body ends, with overlap-add, reaching the
  latest tap of either head (up to the guard).
- 3780-point FFT (4x3x3x3x5x7, Winograd kernels) with 16-bit block floating
  point and 18-bit twiddles, for bodies and channel responses.
- MMSE equalizer with noise-weighted maximal-ratio combining, Newton-Raphson
  reciprocal, 8-bit CSI and an MER estimate that reads 0 until the first
  equalized frame.
- Scheduler with two frame stores and one channel buffer per antenna, one FFT
  scratch and one output buffer, the per-frame configuration snapshot, the
  AXI4-Stream output with registered events, the whole-frame drop policy and
  the count of frames discarded by a head-mode commit.
- Registers: APB4 with PSLVERR, a shadow set committed at a frame boundary or
  at once while unlocked and frozen while a commit is pending, two phase-table
  banks and their derived tables in RAMs, the commit-time LFSR walk with the
  primitivity check, the slip-map port, status, counters, the boundary-move
  log, the CIR snapshot and the interrupt. The rate register resets to the
  nominal rate. The C header `sw/hfs_regs.h` and the register tables of the
  interface document are generated from `sw/regmap.yaml` by `sw/gen_regs.py`.

## Verification

Every unit has a self-checking testbench that runs from random initial state
with assertions on. Bit-true comparisons use the C reference model in
`dv/model/`, written from the specification, and NumPy checks the FFT. The
top-level testbench in `dv/top/` builds one Verilator model per build and
drives it with tuner and ADC models per antenna, an APB driver and a stream
sink with random backpressure. `top_bittrue` compares every unit of the
running chain bit for bit with the model fed with that unit's recorded inputs
(front end, resampler, correlator, acquisition, tracking, channel estimate, PN
removal, both FFTs, equalizer and the output stream with TUSER), and both ends
of every connection in `hfs_top`. The generator makes rotating heads, static
multipath, Rayleigh fading with the classic Doppler spectrum, CFO, SCO and
AWGN. `make formal` runs the SymbiYosys proofs (the fast ones also run in
`make test`), `make mutants` runs the planted faults and proves the surviving
ones equivalent, and `make synth` synthesizes and times each unit on ASAP7
before placement (see `doc/synthesis.rst`).

## Measured results

Each figure names the make target that measured it.

| figure | requirement | measured | target |
| --- | --- | --- | --- |
| FFT SQNR, full-scale random 12-bit input | at least 62 dB | 66.38 dB minimum over 17 transforms | `make test-fft_sqnr` |
| FFT cycles per transform | about 22,700 | 22,818 | `make test-fft_sqnr` |
| First valid frame, 200 kHz, 50 ppm, 20 dB | within 12 frames in 19 of 20 seeds | 20 of 20 (20 of 20 on the large build) | `make test-top_acq`, `make test-top_acq_large` |
| MER loss against the double model, 25 dB, 64QAM, AWGN, 8 frames | at most 0.25 dB | 0.072 dB (24.61 against 24.69 dB); 0.159 dB on the large build | `make test-top_mer`, `make test-top_mer_large` |
| The same at 0, 50 and 100 ppm and 0, 0.25 and 0.5 symbol | at most 0.25 dB | 0.117 to 0.183 dB in four cases (0 ppm at 0 and 0.25, 50 ppm at 0.25 and 0.5); 0.271 to 0.538 dB in the other five (fail) | `make test-top_mer_scoS_tT` |
| MER loss, FH945 | at most 0.25 dB | 0.078 dB | `make test-top_fh945` |
| MER loss, static three paths | at most 0.25 dB | 0.062, 0.089 and 0.177 dB over three seeds | `make test-top_multipath` |
| MER loss, pre-path fade with a stronger path at +100 | at most 0.25 dB | 0.092 and 0.071 dB over 30 frames | `make test-top_prepath_fade` |
| MER loss, three paths at 100 Hz Doppler, 50 frames | at most 0.25 dB | 0.864 to 1.310 dB, lock held and no frame lost (fails) | `make test-top_fading` |
| MER loss, -6 dB echo at 300 symbols (FH420) and 800 (FH945) | at most 0.25 dB | 11.63 and 12.92 dB (fails) | `make test-top_echo_guard` |
| Residual CFO, first 16 locked frames, 20 dB | at most 3 Hz RMS | 2.031 Hz (worst 5.64 Hz); 1.702 Hz on the large build; 2.277 Hz at FH945 | `make test-top_cfo`, `make test-top_cfo_large`, `make test-top_fh945` |
| Every unit bit-true on the running chain | no mismatch | no mismatch over 11 checkers, 57 connections and the frame-store and equalizer buffers, on both builds and with a -6 dB echo at 300 symbols | `make test-top_bittrue`, `make test-top_bittrue_large`, `make test-top_bittrue_echo` |
| Rotating heads, 225-entry FH420 and 200-entry FH945 tables, 20 seeds each | first valid frame within 12 frames in 19 of 20, every delivered frame right | FH420 19 of 20, no wrong frame in 111; FH945 20 of 20, but seed 240 delivers 6 wrong frames (fails) | `make test-top_rotating` |
| Ambiguous slip map | no frame with a wrong index | 8 frames, none wrong | `make test-top_table_ambiguous` |
| Head-mode commits while locked | relock within 12 frames, discards counted | relock after 5.51, 5.39 and 7.39 frames; every missing frame counted as a discard or as held by the alias check | `make test-top_mode_change` |
| Phase index wrap, 256-entry table | every frame's TUSER phase | passes, phases 250 to 255, 0, 1, 2 | `make test-top_table_wrap` |
| Two antennas on own channels at 25 and 15 dB, top level | at least the better antenna, loss at most 0.25 dB | 23.83 dB against 23.35 dB for the better antenna alone; loss 0.184 dB | `make test-top_large_mrc` |
| Front end: DC, IQ 3% and 3 degrees, +/-20 dB tuner steps | MER within 0.25 dB of the clean run, gain word within 32 codes | 19.233 against 19.250 dB (19.939 against 19.935 dB on the large build) | `make test-top_frontend`, `make test-top_frontend_large` |
| Register reset values against `sw/regmap.yaml` | every word | every word after power-on, core reset and ADC reset, both builds | `make test-top_reset_values` |
| Acquisition metric at 10 kHz against sin(pi f T L)/(L sin(pi f T)) | within 0.5 dB | -1.691 dB against -1.691 dB | `make test-acq_metric` |
| First locked head, 8-entry rotating table, 200 kHz, 20 dB | | 5.29 frames | `make test-acq_rotate` |
| Timing detector S-curve and noise at 10 and 20 dB, unit level | slope 1, noise as the formula | slope 1.004, 0.0031 and 0.0097 symbol | `make test-trk_ted` |
| Correlator search occupancy at L = 511 | about 44% | 41.5% | `make test-acq_fh945` |
| Long-echo scan, FH420 and FH945 | within the 21,400-cycle budget | 9,956 and 13,189 cycles per head | `make test-echo_fh420_250`, `make test-echo_fh945_800` |
| Two antennas at 25 and 15 dB, equalizer alone | at least the better antenna | 25.36 dB against 24.94 dB | `make test-eq_large` |
| Output stall with nothing lost, small build | 0.9 frame | 0.9 and 1.6 frames, none lost | `make test-top_stall` |
| Fading statistics at 10, 50 and 100 Hz (J0 within 0.03, Rayleigh KS within 0.02) | | 0.0098, 0.0040, 0.0027, KS 0.0105 | `make test-model_fading` |
| IQ image rejection, 3% and 3 degrees | | 30.4 dB before, 80.5 dB after | `make test-fe_iq` |
| Resampler chain SNR on a 0.9 MHz tone | | 72 dB | `make test-rsmp_tone` |
| Register block area, ASAP7 before placement | | 11,772 um2 (19,044 before the tables moved to RAMs) | `make synth-hfs_regs` |
| Planted faults | every survivor killed by a test or proved equivalent, at most 2 waived | 25 of 31 counted rows killed, M17 and M21 proved equivalent, M20 and M28 waived; M31 and M33 survive and are listed (miss) | `make mutants` |

## Known issues

Failing tests, kept in the suite and listed with their figures in
`dv/known_failures.txt`:

- `trk_ted`: timing detector bias 0.144 symbol with a second path at 1.5
  symbols, -6 dB (limit 0.02); the symbol-spaced early-late detector reads the
  echo skirt.
- `top_fade_all`: lock holds through the common and the three-head fade and is
  lost in the eight-head fade, but seed 251 has not locked again by frame 40
  (12.5 frames after the signal returns) and seed 252 locks again only at
  frame 38.34, so neither delivers a frame after the relock (a cold start
  locks at frame 5.36).
- `top_echo_guard`: MER 11.63 dB (FH420, echo at 300) and 12.92 dB (FH945,
  echo at 800) below the double model with the true channel (limit 0.25 dB);
  the far taps now carry the echo at its true delay, but the noise variance of
  the channel estimate reads about 50 times too high, because with an echo
  past L - m the off-window lags hold the echo's previous body and partial
  head.
- `top_false_lock`: a lock exactly one frame rate (1,800 Hz) off is never
  dropped by the MER rule: the body lands one carrier off with clean
  decisions, so the MER register reads 16.8 dB at 20 dB SNR against the 12 dB
  threshold.
- `top_rotating`: FH945 seed 240: the carrier and timing loops run away after
  lock (residual 404 to 1,205 Hz over five frames, timing errors up to 0.49
  symbol), so its 6 delivered frames match nothing (6 of 122 FH945 frames
  wrong); the first valid frame comes within 12 frames in 19 of 20 FH420
  seeds, with none of 111 frames wrong, and in 20 of 20 FH945 seeds, and no
  frame is delivered before the frame-rate alias check.
- `top_fading`: three paths at 100 Hz Doppler, 25 dB, 50 frames: lock held and
  no frame lost, but MER 0.895, 1.310 and 0.864 dB below the double-precision
  model, seeds 221 to 223 (limit 0.25 dB). The fine carrier loop follows the
  Rayleigh phase of the reference path (the carrier word swings by up to 386
  Hz with no offset), which the double model at the generator's carrier does
  not do; replaying the recorded carrier and AGC words in the double model
  reproduced an earlier run of seed 221 within 0.02 dB, on which the per-block
  AGC had gained 0.3 dB.
- `top_mer_sco100_t50`: MER 0.538 dB below the double model at 100 ppm and
  half a symbol (limit 0.25 dB); the timing integral is still about 15 % short
  at lock at 100 ppm (the drift between a measured head and its update is not
  stepped away) and the first two locked frames lose most of it.
- `top_mer_sco0_t50`: MER 0.271 dB below the double model at 0 ppm and half a
  symbol (limit 0.25 dB); the clipped first timing step leaves an offset that
  the second measurement takes for drift, and the locked loop removes it over
  three frames.
- `top_mer_sco50_t00`: MER 0.334 dB below the double model at 50 ppm and 0
  symbol (limit 0.25 dB); the timing integral is short at lock as at 100 ppm,
  and the other 50 ppm cells pass (0.168 and 0.117 dB).
- `top_mer_sco100_t00`: MER 0.483 dB below the double model at 100 ppm and 0
  symbol (limit 0.25 dB); the timing integral is still about 15 % short at
  lock at 100 ppm (the drift between a measured head and its update is not
  stepped away) and the first two locked frames lose most of it.
- `top_mer_sco100_t25`: MER 0.533 dB below the double model at 100 ppm and a
  quarter symbol (limit 0.25 dB); the timing integral is still about 15 %
  short at lock at 100 ppm (the drift between a measured head and its update
  is not stepped away) and the first two locked frames lose most of it.
- `pnr_fh945_full`: 64 nonzero taps in both heads and an echo at 800 at FH945:
  PN removal takes 34,907 cycles against the 33,000 budget, because both
  passes lengthen to 820 rows and every block still streams its taps between
  separate reads and writes.

Not built yet:

- A noise estimate that leaves out the interference of an echo past L - m.
  The far taps carry such an echo at its true delay with the right gain, but
  the noise variance reads about 50 times too high, so the MMSE weights shrink
  the carriers (`top_echo_guard`). The first one or two delivered frames of a
  lock still use the circular image, because the scan publishes after lock.
- A carrier loop that does not follow the Rayleigh phase of its reference path
  in fading (`top_fading`), and a timing integral that has settled at lock at
  100 ppm (`top_mer_sco100_*`).
- The half-symbol early-late timing detector on the two-samples-per-symbol
  stream (`trk_ted`).
- A false-lock rule that sees a lock exactly one frame rate off with the alias
  check switched off (`top_false_lock`). Keeping the alias measurement running
  on every locked head is the planned rule.
- Coverage measurement, and `make pnr` (placement, routing and the gate-level
  X check). `make synth-hfs_top` ran in both builds for over four hours and was
  still in technology mapping when it was stopped, so the whole block has not
  been timed.

Weaknesses found and left:

- Planted faults M31 and M33 survive their tests and are listed in
  `dv/mutants/surviving.txt`. M31 reads one phase-table entry past the end
  only for a count above 256, which the count rule already rejects. M33 breaks
  the saturating arm of the equalizer's output scaling, which no equalizer job
  reaches (an output shift of 16 or more). M05 and M08 left the table because
  their lines were rewritten, and M19 does not build, so 31 of the 34 rows
  count.
- `hfs_trk` drops a peak report that arrives while its engine is busy, and it
  scales a summed alias phase by the span of the last report only.
- The alias windows sit at the boundary rather than at the reference path, so
  with a strong pre-echo they measure the weaker path.
- A path found by the third scan rank whose image in the far rank passes the
  path test is also published as a far path.
- At FH945 an echo within m - 11 symbols of G spills partly beyond the last
  frame-store row, and that part is not folded back.
- `top_bittrue_echo` runs on the small build only, and the buffer check of the
  chain does not cover the body rows written into the frame store directly.
- The matched filter takes a sample every 25 cycles against one every 25.40,
  a margin of 1.6%. Bunching far beyond the tested model could fill the FIFOs.
- The Farrow interpolator's own error reaches about 43 dB at the band edge
  against its 45 dB share (a NumPy calculation, not a test).
- A single noise tap beyond G - L - m raises the span warning on a clean
  three-path channel, because the flag is defined per retained tap.
- `hfs_acq` keeps exactly 300 ps of setup slack before placement, the margin
  the team keeps for wire load and skew, and the registers' high-fanout nets
  are unbuffered before placement (hold slack 1.4 ps in `hfs_regs`).
- Several testbenches repeat their clock, reset and correlator-model code
  (`dv/acq`, `dv/sync`, `dv/echo`), and the two scheduler proof harnesses
  share their instantiation code. In the RTL the long-echo scan keeps two
  copies of its sorted slot list (near and far rank), and the far slots of
  the channel estimate repeat the lane's beat scaling.
- CI is slower than the 30 minutes asked of it. On a clean clone `.ci/run`
  (lint, test, elaboration and mutants) took 1,953 s on this 8-core machine,
  with 139 tests passing and the 12 listed failures, while a synthesis run
  shared the machine for part of it. The top-level models take about 9
  minutes each to compile, most of it in the testbench's inlined tasks.
