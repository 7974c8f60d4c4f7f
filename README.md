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
`make test-<name>`. The tools are Verilator 5, slang, Yosys with read_slang,
SymbiYosys, Verible, gcc and Python 3 with NumPy and PyYAML.

## Features

This section lists only what is built and tested. Both builds lint, elaborate
and come from one RTL tree through the configuration struct.

- Front end per antenna in the ADC domain: programmable DC removal, digital AGC
  loop with acquire and track modes and a dB-linear 12-bit gain word, ADC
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
  alias resolution, a false-lock exit on a low MER estimate, and head-mode
  commits that discard the frames in flight and restart code search.
- Long-echo scan (`ACQ_LOSS.SCAN_ENABLE`): paired linear correlations over the
  circular lag range, one chunk per locked head, which raise the span warning
  and the long-echo flag with their interrupts and publish the true delays of
  paths beyond L - m.
- Tracking: fine offset into a first-order DPLL and a PI timing loop, both
  running from the first code-search peaks at full gain until they settle,
  with a first alignment-only timing step, updates that carry their symbol
  index, and a sticky deadline error.
- Channel estimate: bias from the retained taps, phase-aligned and
  boundary-re-indexed averaging, noise floor, threshold and streaming top-N
  selection, noise variance and the span warning.
- PN removal in four lanes over the full lag range at both body ends, with
  overlap-add.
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
| First valid frame, 200 kHz, 50 ppm, 20 dB | within 12 frames in 19 of 20 seeds | 20 of 20, 7.05 to 7.99 frames (20 of 20 on the large build) | `make test-top_acq` |
| MER loss against the double model, 25 dB, 64QAM, AWGN, 8 frames | at most 0.25 dB | 0.190 dB (24.50 against 24.69 dB); 0.301 dB on the large build (fails) | `make test-top_mer` |
| The same at 0, 50 and 100 ppm and 0, 0.25 and 0.5 symbol | at most 0.25 dB | 0.219 dB at 0 ppm and 0 symbol; 0.345 to 9.4 dB in the other eight cases (fail) | `make test-top_mer_scoS_tT` |
| MER loss, FH945 | at most 0.25 dB | 0.246 dB | `make test-top_fh945` |
| MER loss, static three paths | at most 0.25 dB | 0.531, 0.247 and 0.288 dB over three seeds (fails) | `make test-top_multipath` |
| Residual CFO, first 16 locked frames, 20 dB | at most 3 Hz RMS | 2.575 Hz (worst 8.24 Hz); 2.651 Hz on the large build; 3.97 Hz at FH945 (fails) | `make test-top_cfo` |
| Every unit bit-true on the running chain, 16 frames, 100 kHz, 50 ppm | no mismatch | no mismatch over 11 checkers and 56 connections (small build); the FFT checker differs on the large build (fails) | `make test-top_bittrue` |
| Head-mode commits while locked | relock within 12 frames, discards counted | passes: discards equal the missing frames and every new-mode frame carries the generator's phase | `make test-top_mode_change` |
| Phase index wrap, 256-entry table | every frame's TUSER phase | passes, phases 250 to 255, 0, 1, 2 | `make test-top_table_wrap` |
| Two antennas on own channels at 25 and 15 dB, top level | at least the better antenna, loss at most 0.25 dB | 23.47 dB against 23.35 dB for the better antenna alone; loss 0.544 dB (fails) | `make test-top_large_mrc` |
| Register reset values against `sw/regmap.yaml` | every word | every word after power-on, core reset and ADC reset, both builds | `make test-top_reset_values` |
| Acquisition metric at 10 kHz against sin(pi f T L)/(L sin(pi f T)) | within 0.5 dB | -1.691 dB against -1.691 dB | `make test-acq_metric` |
| First locked head, 8-entry rotating table, 200 kHz, 20 dB | | 5.29 frames | `make test-acq_rotate` |
| Timing detector S-curve and noise at 10 and 20 dB, unit level | slope 1, noise as the formula | slope 1.004, 0.0031 and 0.0097 symbol | `make test-trk_ted` |
| Correlator search occupancy at L = 511 | about 44% | 41.5% | `make test-acq_fh945` |
| Long-echo scan, FH420 and FH945 | within the 21,400-cycle budget | 6,402 and 12,448 cycles per head | `make test-echo_fh420_250`, `make test-echo_fh945_800` |
| Two antennas at 25 and 15 dB, equalizer alone | at least the better antenna | 25.36 dB against 24.94 dB | `make test-eq_large` |
| Output stall with nothing lost, small build | 0.9 frame | 0.9 and 1.6 frames, none lost | `make test-top_stall` |
| Fading statistics at 10, 50 and 100 Hz (J0 within 0.03, Rayleigh KS within 0.02) | | 0.0098, 0.0040, 0.0027, KS 0.0105 | `make test-model_fading` |
| IQ image rejection, 3% and 3 degrees | | 30.4 dB before, 80.5 dB after | `make test-fe_iq` |
| Resampler chain SNR on a 0.9 MHz tone | | 72 dB | `make test-rsmp_tone` |
| Register block area, ASAP7 before placement | | 11,772 um2 (19,044 before the tables moved to RAMs) | `make synth-hfs_regs` |
| Planted faults | every survivor proved, waived (at most 2) or listed | 24 of 28 counted rows killed, M17 and M21 proved equivalent, M20 and M28 waived | `make mutants` |

## Known issues

Failing tests, kept in the suite and listed with their figures in
`dv/known_failures.txt`:

- `trk_ted`: timing detector bias 0.144 symbol with a second path at 1.5
  symbols, -6 dB (limit 0.02); the symbol-spaced early-late detector reads the
  echo skirt.
- `top_multipath`: MER 0.531, 0.247 and 0.288 dB below the double-precision
  model over 8 frames of three static paths at 25 dB, seeds 211 to 213 (limit
  0.25 dB).
- `top_large_mrc`: combined MER 23.47 dB with antennas at 25 and 15 dB on
  their own two-path channels, above the better antenna alone (23.35 dB in the
  double model), but 0.544 dB below the combined double-precision model (24.02
  dB, limit 0.25 dB).
- `top_fade_all`: seed 251: no second lock within 12 frames after an eight-
  head deep fade (the coarse stages walk the carrier NCO to -755 kHz), and the
  first lock is 1,800 Hz off; seed 252: one locked head spaced unlike its move
  after the relock.
- `top_echo_guard`: MER 16.25 dB (FH420, echo at 300) and 15.56 dB (FH945,
  echo at 800) below the double model with the true channel (limit 0.25 dB);
  the taps of such an echo still come from the circular CIR.
- `top_echo_beyond`: long-echo flag and irq raised and frames keep coming, but
  seed 271 locks 1,863 Hz off (limit 450 Hz).
- `top_false_lock`: a lock exactly one frame rate (1,800 Hz) off is never
  dropped by the MER rule: the body lands one carrier off with clean
  decisions, so the MER register reads 16.8 dB at 20 dB SNR against the 12 dB
  threshold.
- `top_rotating`: first valid frame within 12 frames in 19 of 20 seeds (FH420,
  225 entries) and 20 of 20 (FH945, 200 entries), but 6 of 130 and 7 of 141
  delivered frames carry the 1,800 Hz alias because they were locked before
  the alias check measured its heads (every delivered frame must match).
- `top_prepath_fade`: MER 0.287 dB (seed 231) and 0.223 dB (seed 232) below
  the double-precision model over 30 frames (limit 0.25 dB); the boundary
  slews 10 symbols late and back and lock holds as required.
- `top_fading`: three paths at 100 Hz Doppler, 25 dB, 50 frames: lock held and
  no frame lost, but MER 0.553, 1.023 and 0.706 dB below the double-precision
  model, seeds 221 to 223 (limit 0.25 dB).
- `top_mer_sco100_t50`: MER 9.005 dB below the double model at 100 ppm and
  half a symbol (limit 0.25 dB); the loops settle only in the third locked
  frame, because the confirmation head carries no timing measurement and
  timing steps before lock shift the carrier phase.
- `top_frontend`: after a -20 dB tuner step the gain word settles 34 codes
  above the ideal (2,649 against 2,614.7, limit 32 codes from 16 blocks on);
  MER after settling 18.83 dB against 18.75 dB unimpaired, within 0.25 dB.
- `top_mer_sco0_t25`: MER 0.345 dB below the double model at 0 ppm and a
  quarter symbol (limit 0.25 dB); the frames range around the double model's
  MER with the timing within 0.01 symbol, so the cause is not isolated.
- `top_registers`: one check fails: after a loss and relock one locked head is
  spaced unlike its boundary move in the acquisition probe (every register,
  counter, interrupt and commit check passes).
- `top_irq_span`: SPAN_WARN not raised in 3 locked frames with a -6 dB echo at
  300 symbols, margin 20, FH420 (beyond the clean span of 235 symbols).
- `top_irq_long_echo`: LONG_ECHO not raised in 3 locked frames with a -6 dB
  echo at 500 symbols and the long-echo scan on.
- `top_mer_sco0_t50`: MER 0.631 dB below the double model at 0 ppm and half a
  symbol (limit 0.25 dB); the frames range around the double model's MER with
  the timing within 0.01 symbol, so the cause is not isolated.
- `top_mer_sco50_t00`: MER 4.676 dB below the double model at 50 ppm and 0
  symbol (limit 0.25 dB); the loops settle only in the third locked frame,
  because the confirmation head carries no timing measurement and timing steps
  before lock shift the carrier phase.
- `top_mer_sco50_t25`: MER 3.035 dB below the double model at 50 ppm and a
  quarter symbol (limit 0.25 dB); the loops settle only in the third locked
  frame, because the confirmation head carries no timing measurement and
  timing steps before lock shift the carrier phase.
- `top_table_ambiguous`: identification gives the right phases, but after the
  4th locked head the alias check moves a right lock 1,800 Hz off (residual
  44, 18, 3, -2, then 1,795 Hz), and frames 3 to 8 are delivered at -2.9 dB.
- `top_mer_sco50_t50`: MER 3.307 dB below the double model at 50 ppm and half
  a symbol (limit 0.25 dB); the loops settle only in the third locked frame,
  because the confirmation head carries no timing measurement and timing steps
  before lock shift the carrier phase.
- `top_mer_sco100_t00`: MER 8.993 dB below the double model at 100 ppm and 0
  symbol (limit 0.25 dB); the loops settle only in the third locked frame,
  because the confirmation head carries no timing measurement and timing steps
  before lock shift the carrier phase.
- `top_mer_sco100_t25`: MER 9.406 dB below the double model at 100 ppm and a
  quarter symbol (limit 0.25 dB); the loops settle only in the third locked
  frame, because the confirmation head carries no timing measurement and
  timing steps before lock shift the carrier phase.
- `top_fh945`: MER 0.246 dB below the double-precision model (limit 0.25 dB)
  passes, but the residual carrier offset is 3.97 Hz RMS over 16 locked frames
  (worst 13.5 Hz, limit 3 Hz).
- `top_mer_large`: MER 0.301 dB below the double-precision model at 25 dB on
  the large build (27.42 against 27.72 dB, limit 0.25 dB).
- `top_bittrue_large`: on the large build the FFT checker finds 8,568 of
  317,548 recorded values different from the model (every other unit and
  connection matches); the two-antenna FFT recording or job order is not yet
  isolated.
- `top_frontend_large`: as top_frontend on the large build: the gain word
  settles at 2,648 against the ideal 2,612.2 after a -20 dB step (limit 32
  codes); MER within 0.25 dB of the unimpaired run.
- `top_registers_large`: as top_registers on the large build: one locked head
  after a relock is spaced unlike its boundary move in the acquisition probe.

Not built yet:

- True delays of long echoes in the channel estimate, PN removal and the frame
  store. The scan publishes them, but an echo between L - m and G keeps its
  aliased circular tap (`top_echo_guard`). The scan covers the lags from -m to
  2L - m - 1, not the whole +/-G.
- The half-symbol early-late timing detector on the two-samples-per-symbol
  stream (`trk_ted`), early and late values in the confirmation report, and a
  carrier phase step with each timing step (the `top_mer_sco` cases).
- Holding the output until the frame-rate alias check has measured its heads
  (`top_rotating`), and a false-lock test that sees a lock exactly one frame
  rate off (`top_false_lock`).
- Coverage measurement, and `make pnr` (placement, routing and the gate-level
  X check). `make synth-hfs_top` ran in both builds for over four hours from the start of the session and was still in technology mapping at landing, so the whole block has not been timed.

Weaknesses found and left:

- The matched filter takes a sample every 25 cycles against one every 25.40,
  a margin of 1.6%. Bunching far beyond the tested model could fill the FIFOs.
- The Farrow interpolator's own error reaches about 43 dB at the band edge
  against its 45 dB share (a NumPy calculation, not a test).
- The noise variance comes from the off-window lags of one head and varies by
  about 15 to 20% from frame to frame.
- A single noise tap beyond G - L - m raises the span warning on a clean
  three-path channel (two of three seeds), because the flag is defined per
  retained tap.
- With more than eight passing lags in one scan chunk the weakest are dropped,
  and an image of a dropped path can be taken for a far path.
- `hfs_acq` keeps 302 ps of setup slack before placement, just above the
  300 ps the team keeps for wire load and skew, and the registers' high-fanout
  nets are unbuffered before placement (hold slack 1.4 ps in `hfs_regs`).
- The slip indices of `hfs_regs` fill exactly 4,096 bits and stay in flops.
- Several testbenches repeat their clock, reset and correlator-model code
  (`dv/acq`, `dv/sync`, `dv/echo`), and the connection probes of `top_binds.sv`
  repeat one bind shape for each of 113 connections.
- CI is slower than the 30 minutes asked of it: `make test` took 39 minutes
  on this 8-core machine with a fresh build folder, while two synthesis runs held
  two of its cores, and the top-level models alone take about 8 minutes to
  compile. `make mutants` and the lint and elaboration steps come on top.
