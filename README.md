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
`dv/mutants/mutants.tsv` against their tests (`.ci/run` runs them as jobs
beside the tests with `make test WITH_MUTANTS=1`, and `make mutant-<id>` runs
one row). One test runs alone with `make test-<name>`. Unit tests with the same testbench and sources share one
Verilator model, `make test` builds every model first and then runs the
tests from the longest down, with each seed of a multi-seed test as a job of
its own, and every test log ends its steps with their
times (`$(BUILD)/results/times.txt` lists them, slowest first). `.ci/run`
runs lint, elaboration and the proofs that `make test` does not run (`make formal-long`) on one core beside the tests, so each proof runs once. The tools are Verilator 5, slang, Yosys with read_slang,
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
  stream break. The IQ loop is held until lock and then over every frame
  head, by a level that the core builds from the frame events, because the
  real BPSK head would pull the weight off.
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
  a reading exactly halfway between two slips refused as a failed lookup,
  own-phase confirmation), locked tracking with search windows, a boundary
  that follows the earliest path, loss of lock and re-acquisition, frame-rate
  alias resolution with frame delivery held until its heads are sure by
  their repeat lengths (at least `ACQ_ALIAS` heads, at most 15), a false-lock
  exit on a low MER estimate, alias windows at the reference path on every
  locked head with a false-lock exit once a run of at least
  `ACQ_ALIAS_EXIT` alias readings in a row is sure (or holds 15), whose last
  report moves the
  held carrier word by the multiple of the frame rate read, after which code
  search relocks on that word and the exit rule stays armed (an alias exit
  counts toward the re-acquisition limit, and the exit that reaches it goes
  back to the first coarse stage), coarse windows that restart
  on noise and a search timeout after a loss that restarts code search on the
  held carrier word, frame delivery held until the long-echo scan has
  settled, and head-mode commits that discard the frames in flight and
  restart code search.
- Long-echo scan (`ACQ_LOSS.SCAN_ENABLE`): paired linear correlations over the
  circular lag range and, at L = 255, a third rank reaching 744 symbols, one
  chunk per locked head. It raises the span warning and the long-echo flag with
  their interrupts, publishes the true delays of up to four paths beyond
  L - m, and measures each of them every head over a block of 13 lags.
  A rotating search report whose slip lookup hits carries its nominal peak
  distance, and a first confirmation whose window closes late counts its
  window from the close of the search window, so the timing loop pairs the
  search peaks on rotating heads as on constant ones.
- Correlator half values: each ring entry holds its symbol and the off-time
  2-sps sample half a symbol before it, and the search and tracking passes
  also return the correlation half a symbol before each lag.
- Tracking: fine offset into a first-order DPLL and a PI timing loop, both
  running from the first code-search peaks at full gain until they settle,
  with a first alignment-only timing step, updates that carry their symbol
  index, and a sticky deadline error. The fine offset removes the share of a
  carrier update that falls inside its measurement, the confirmation head
  carries early and late values, and every timing step turns the carrier
  phase with it. The timing error comes from the half-symbol early-late
  detector. One coarse measurement and one peak report that arrive while the
  engine is busy are held and served in order; a third is counted as lost
  (`REPORT_LOST_COUNT`, interrupt bit 15). Drift reports of the channel
  estimate (the frame-to-frame correlation of every lag over the antennas)
  can carry the locked carrier loop, and the locked loop can narrow once it
  has settled (`TRK_NARROW`); both are off at reset. A peak report without a
  pair (a new search after a head-mode commit or a loss) restarts the timing
  settling, so the relock aligns the phase again without touching the
  integral. A frame-rate move of an alias exit that would miss its deadline
  applies at the soonest symbol it can meet instead of being skipped.
- Channel estimate: bias from the retained taps, phase-aligned and
  boundary-re-indexed averaging that restarts on the first head of every
  lock, a noise floor formed from the exact sums (the mean power less the
  power of the mean, rounded once), threshold and streaming top-N
  selection, noise variance and the span warning, and four far slots per
  antenna that send a long echo's taps at their true delays in place of its
  circular image. A far slot fits one raised-cosine pulse at 64 fractions of
  a symbol to the averages of its 13 lags (jointly over the antennas, the
  centre kept unless another fraction beats it by the block's outer-lag
  power, and the fit used only when it holds three quarters of the block's
  power) and sends the fitted pulse over 23 lags, 11 either side of its delay,
  with the centre lag and the neighbours that stand out as the fallback. Its
  lags run from the end of the clean span to G, so a pulse just below L - m
  is carried whole. When a path may lie past the clean span, the noise
  variance comes from the window residual (the last 16 window samples less
  the estimate rebuilt from the head's chips) instead of the off-window
  floor, and a lag past the span raises the span warning and is kept only
  above four times the tap threshold. Retained circular taps past the clean
  span are scaled by L/(G - m - p) from a constant table, far slots are
  averaged over the aligned heads and survive the discard of the first
  delivered event, and a head whose published echo lies past G - m - 16
  holds the last clean residual variance.
- PN removal in four lanes at both body ends, with overlap-add, reaching the
  latest tap of either head (up to the guard), with the reads, taps and
  writes of successive blocks overlapped.
- 3780-point FFT (4x3x3x3x5x7, Winograd kernels) with 16-bit block floating
  point and 18-bit twiddles, for bodies and channel responses.
- MMSE equalizer with noise-weighted maximal-ratio combining, Newton-Raphson
  reciprocal, 8-bit CSI and an MER estimate that reads 0 until the first
  equalized frame.
- Scheduler with two frame stores of 5,159 rows (body, longest head and
  largest margin, so an echo at the guard fits) and one channel buffer per antenna, one FFT
  scratch and one output buffer, the per-frame configuration snapshot, the
  AXI4-Stream output with registered events (TDATA, TUSER and TLAST read 0
  while TVALID is low), the whole-frame drop policy and
  the count of frames discarded by a head-mode commit.
- Registers: APB4 with PSLVERR, a shadow set committed at a frame boundary or
  at once while unlocked and frozen while a commit is pending, two phase-table
  banks and their derived tables in RAMs, the commit-time LFSR walk with the
  primitivity check, the slip-map port, status, counters, the boundary-move
  log, the CIR snapshot and the interrupt. The reader tables are read only
  when their index changes or after a rebuild. `ACQ_PHASE.MARGIN` is at most
  54 (a larger write answers PSLVERR), so PN removal of a full tap list with
  an echo at G fits its share of the frame. The rate register resets to the
  nominal rate. The C header `sw/hfs_regs.h` and the register tables of the
  interface document are generated from `sw/regmap.yaml` by `sw/gen_regs.py`.

## Verification

Every unit has a self-checking testbench that runs from random initial state
with assertions on. Bit-true comparisons use the C reference model in
`dv/model/`, written from the specification, and NumPy checks the FFT. The
equalizer, FFT, front-end, resampler, tracking and synchronization
testbenches call the model over DPI and stop at the first wrong value. The
other testbenches record their traffic, and the model's programs compare it
after the run. The
top-level testbench in `dv/top/` builds one Verilator model per build and
drives it with tuner and ADC models per antenna, an APB driver and a stream
sink with random backpressure. `top_bittrue` compares every unit of the
running chain bit for bit with the model fed with that unit's recorded inputs
(front end, resampler, correlator, acquisition, tracking, channel estimate, PN
removal, both FFTs, equalizer and the output stream with TUSER), and both ends
of every connection in `hfs_top`. The generator makes rotating heads, static
multipath, Rayleigh fading with the classic Doppler spectrum, CFO, SCO and
AWGN. `make formal` runs the SymbiYosys proofs (the fast ones run inside
`make test`, the rest with `make formal-long`), `make mutants` runs the planted faults and proves the surviving
ones equivalent, and `make coverage` runs the tests on coverage models and
prints line and branch coverage per unit. `make synth` synthesizes and times
each unit on ASAP7 before placement, `make synth-hfs_top` times the whole
block over the unit netlists, `make pnr-<unit>` lays a unit out with the
stock flow, and `make gate-<unit>` replays a unit test on its netlist in
Icarus Verilog from power-on (see Synthesis, timing and layout). None of these four
runs in CI.

## Measured results

Each figure names the make target that measured it. The figures of the
first-frame, MER, multipath, CFO, rotating-head, echo and long-echo rows, and
of the listed failures of those rows, come from runs of their targets on the
RTL of this release (2026-12-23); the pre-lock, SCO and realignment rows
gave the same figures there as in the clean-clone `.ci/run` of 9275ba9, which
the other rows of `make test` keep. Every test passed, or failed only on its
listed checks, in the clean-clone `.ci/run` of 40da95e named in the CI-time row, whose tree differs from this one in documents only. Rows
outside `make test` name their own runs.

| figure | requirement | measured | make target |
| --- | --- | --- | --- |
| FFT SQNR, full-scale random 12-bit input | at least 62 dB | 66.38 dB minimum over 17 transforms | `make test-fft_sqnr` |
| FFT cycles per transform | about 22,700 | 22,818 | `make test-fft_sqnr` |
| First valid frame, 200 kHz, 50 ppm, 20 dB, the first delivered frame and every frame after it at most 0.5 dB below the double model and within its decision limit | within 12 frames in 19 of 20 seeds | 20 of 20 (7.048 to 7.993 frames, first frames 19.31 to 19.87 dB with 195 to 285 wrong decisions against limits of 292 to 349, least margin 64 decisions on seed 102, largest loss 0.248 dB); 20 of 20 on the large build (7.288 to 8.233 frames, first frames 22.30 to 22.64 dB with 12 to 36 wrong decisions against limits of 48 to 59, least margin 14 decisions on seed 106, largest loss 0.451 dB) | `make test-top_acq`, `make test-top_acq_large` |
| MER loss against the double model, 25 dB, 64QAM, AWGN, 8 frames | at most 0.25 dB | 0.059 dB; 0.132 dB on the large build | `make test-top_mer`, `make test-top_mer_large` |
| The same over 50 frames, lock never left | at most 0.25 dB | 0.118 dB, one lock | `make test-top_mer_long` |
| The same at 0, 50 and 100 ppm and 0, 0.25 and 0.5 symbol, and at -100 ppm and 0.5 symbol | at most 0.25 dB | 0.131, 0.178 and 0.138 dB at 0 ppm; 0.198, 0.119 and 0.099 dB at 50 ppm; 0.125, 0.137 and 0.165 dB at 100 ppm; 0.227 dB at -100 ppm and 0.5 symbol | `make test-top_mer_scoS_tT`, `make test-top_mer_scom100_t50` |
| MER loss, FH945 | at most 0.25 dB | 0.067 dB | `make test-top_fh945` |
| MER loss, static three paths | at most 0.25 dB | 0.061, 0.113 and 0.192 dB over three seeds (paths at 0, 7.3 and 23.6 symbols); with a -6 dB pre-echo 20 symbols early 0.074 dB (run of 9275ba9); on the large build 0.261 dB (seed 215, fail) | `make test-top_multipath`, `make test-top_multipath_prepath`, `make test-top_multipath_large` |
| MER loss, three static paths spread over the FH420 guard (0, 110.3 and 290.6 symbols), long-echo scan on | at most 0.25 dB, noise variance at most twice the true one | 0.057 dB against the double model with the long-echo path, but the noise variance reads 3.34 to 6.23 times the true one (fail); against the true channel 5.550 dB | `make test-top_multipath_guard` |
| MER loss, pre-path fade with a stronger path at +100 | at most 0.25 dB | 0.086 and 0.051 dB over 30 frames | `make test-top_prepath_fade` |
| MER loss, pre-echo 6 dB above the main path, alias check on | at most 0.25 dB, no frame at a wrong index | 0.133 dB, none at a wrong index | `make test-top_prepath_strong` |
| MER loss, three paths in fading, 50 frames | at most 0.25 dB | 0.080 dB at 10 Hz; 0.831 dB at 50 Hz and 0.864 to 1.449 dB at 100 Hz, lock held and no frame lost (fail) | `make test-top_fading` |
| MER loss against the double model of the same estimator (long-echo path included), -6 dB echo at 300 symbols (FH420) and 800 (FH945), every delivered frame | at most 0.25 dB, noise variance at most twice the true one | 0.147 and 0.606 dB, noise variance up to 4.42 and 2.69 times the true one (fail); against the true channel 1.483 and 1.254 dB | `make test-top_echo_guard` |
| The same at 300 over 24 delivered frames | as above | 0.147 dB, noise variance up to 4.42 times on 2 frames (fail); against the true channel 1.483 dB over frames 1 to 8 and 0.980 dB over frames 17 to 24 (run of 9275ba9) | `make test-top_echo_guard_long` |
| The same, echo sweep, FH420 at 170, 250, 350, 410 and FH945 at 450, 600, 900 symbols | as above | 0.108, 0.230, 0.242, -0.034; 0.098, 0.155, 0.065 dB; noise variance within twice the true one at 170 and 450 (both pass), 2.34 to 2.82 times elsewhere and 106 to 179 times at 410 (fail); against the true channel 0.277, 0.864, 2.349, 13.544; 0.137, 2.225, 1.621 dB | `make test-top_echo_fh420_D`, `make test-top_echo_fh945_D` |
| Two echoes past the clean span in one run, FH420 at 250 and 350, FH945 at 600 and 850 symbols | as above, both delays published | at -6 and -9 dB 0.019 and -0.013 dB, noise variance up to 32.48 and 30.81 times the true one, the -9 dB echo at the scan's path threshold and published on some heads only (fail); both at -6 dB 0.135 and 0.162 dB, noise variance up to 5.70 and 2.76 times (fail); against the true channel 10.902, 8.012, 1.800 and 1.480 dB | `make test-top_echo_two_far`, `make test-top_echo_two_far_strong` |
| All paths fading together | lock held through a 15 dB common fade and a three-head fade, and after an eight-head fade the first valid frame within 12 frames of the signal's return | lock held (worst locked residual 55.5 Hz), first valid frame 5.90 frames after the return (both seeds) | `make test-top_fade_all` |
| Residual CFO, first 16 locked frames, 20 dB | at most 3 Hz RMS | 1.486 Hz (worst 4.273 Hz); 1.688 Hz on the large build and 2.314 Hz at FH945 (run of 9275ba9) | `make test-top_cfo`, `make test-top_cfo_large`, `make test-top_fh945` |
| Lock one frame rate (1,800 Hz) off | dropped, relock right | dropped at frame 6.39 by the alias exit rule, the held carrier moved by the frame rate read (0.0 Hz off after the drop), worst residual 0.9 Hz after the relock from code search | `make test-top_false_lock` |
| Two locks one frame rate off in a row | each left, final lock within 3 Hz | both left by code search (re-acquisition limit 3), final lock 0.422 Hz RMS; unit level: both left after 3 locked events, third lock within 1.3 Hz | `make test-top_alias_twice`, `make test-acq_alias_twice` |
| Three locks one frame rate off, re-acquisition limit 3 | every exit moves the carrier word by the frame rate, the third exit goes to the first coarse stage, final lock within 3 Hz | word 2.1, -1.6 and -1.1 Hz off after the exits, states SEARCH, SEARCH, COARSE1, final lock 0.947 Hz RMS | `make test-top_alias_limit`, `make test-acq_alias_limit` |
| A closing alias report that meets a drift update still waiting in the carrier NCO | no carrier update reaches the NCO before the one ahead of it has applied, relock within 3 Hz RMS, every frame after it right | the move held until symbol 36066 (it left at 35222 before the fix) and sent for 36071, no update early, word 0.1 Hz off after the exit, relock 0.781 Hz RMS over 16 locked heads, 14 frames after the relock right; unit level: both orders, every update equal to the model | `make test-top_alias_drift`, `make test-trk_alias_wait` |
| Every unit bit-true on the running chain | no mismatch | no mismatch over 11 checkers, the drift reports of the channel estimate, 57 connections and the frame-store and equalizer buffers, on both builds; with a -6 dB echo at 300 symbols no mismatch on both builds (the scan's delivery hold included); with every tracking update skipped, 19 skips of 17 measurements logged against their own reports; on rotating FH945 heads (seed 240 of the rotating test) no mismatch; with two echoes past the clean span (FH945 at 600 and 850, FH420 at 250 and 350) and with the IQ correction on, no mismatch | `make test-top_bittrue`, `make test-top_bittrue_large`, `make test-top_bittrue_echo`, `make test-top_bittrue_echo_large`, `make test-top_bittrue_skips`, `make test-top_bittrue_rotating`, `make test-top_bittrue_two_far`, `make test-top_bittrue_two_far_420`, `make test-top_bittrue_iq` |
| Busiest shared resource per frame, FH945, 64 taps, echo at 800, two antennas | within 213,333 cycles | the FFT, 91,268 cycles (42.8%, against about 43% expected for four transforms) | `make test-top_occupancy_fh945` |
| Frame budget at the worst legal setting: FH945, large build, 64 taps in both heads, echo at G, margin 54 (the bound), long-echo scan on | every shared resource and the store reuse within the frame, PN removal within its 33,000-cycle share | longest PN-removal job 32,978 cycles, FFT 91,268 cycles per frame, least store-reuse slack 46,110 cycles | `make test-top_occupancy_worst`, `make test-top_occupancy_worst_scan` |
| PN removal, 64 taps in both heads, echo at 800, FH945 | within 33,000 cycles | 27,282 cycles (32,594 with an echo at 945 and a margin of 40) | `make test-pnr_fh945_full`, `make test-pnr_fh945_guard_full` |
| PN removal, 64 taps in both heads, echo at G, largest margin within the bound | within the mode's share (16,000 at FH420, 33,000 at FH945) | 15,941 cycles at FH420 margin 63, 32,978 at FH945 margin 54; margins 165 and 76, which the register block now refuses, take 19,269 and 33,746 (listed) | `make test-pnr_fh420_margin63`, `make test-pnr_fh945_margin54`, `make test-pnr_fh420_worst`, `make test-pnr_fh945_worst` |
| Frame-rate alias check on rotating heads, large build, 256-entry tables with repeats down to 83 chips, 22 dB, 151 Hz, 14 seeds | no right lock moved, no lock left, every delivered frame right | every word within 10 Hz of the offset while locked (worst residual 5.5 Hz), no lock left, none of 182 frames wrong; first frame after 8.25 to 10.38 frames on the seeds whose lock meets the shortest repeats | `make test-top_alias_rotating_large` |
| Rotating heads, 225-entry FH420 and 200-entry FH945 tables, 20 seeds each | first valid frame within 12 frames in 19 of 20, every delivered frame right and within its decision limit, `TRK_SCO` within 15% of the clock error at the first locked head | FH420 19 of 20 (8.043 to 11.735 frames, seed 205 delivers none in 14), none of 103 frames wrong; FH945 20 of 20 (8.121 to 9.325 frames), none of 120 wrong; every frame of the 39 seeds that deliver within its limit (worst 0.141 and 0.142 dB below the double model), `TRK_SCO` 1.8% over to 4.4% short (FH420) and 0.9 to 6.4% short (FH945) at lock | `make test-top_rotating` |
| The same over 40 seeds per head mode (outside `make test`) | first valid frame within 12 frames in 95% of the seeds, no wrong frame | FH420 39 of 40 (seed 427 at 12.003 frames), none of 231 frames wrong; FH945 40 of 40, none of 237 frames wrong; run on the RTL of 6a95aa8, before the held alias move and the IQ hold; on this release seeds 401 and 441 alone, both within the decision and `TRK_SCO` limits | `make test-top_rotating_long` |
| Ambiguous slip map | no frame with a wrong index | 8 frames, none wrong | `make test-top_table_ambiguous` |
| Head-mode commits while locked | relock within 12 frames, discards counted, timing within 0.1 symbol and MER within 0.25 dB after each commit | relock after 5.54, 5.40 and 7.38 frames; every missing frame counted as a discard or as held by the alias check; every locked frame's timing error within 0.1 symbol, MER loss 0.088, 0.097 and 0.113 dB | `make test-top_mode_change` |
| Phase index wrap, 256-entry table | every frame's TUSER phase | passes, phases 250 to 255, 0, 1, 2 | `make test-top_table_wrap` |
| Head mode by table size, both builds | every delivered frame right with its TUSER phase, the wrap seen on a 256-entry table | FH420 with 256 entries and FH945 with 12 on the small build; FH420 with 16, 225 and 256 and FH945 with 1, 12, 200 and 256 on the large build; first frame after 8.65 to 9.01 frames, every frame right | `make test-top_table_fh420_full`, `make test-top_table_fh945_few`, `make test-top_table_fh945_one_large` and the other `top_table_*_large` tests |
| A head-mode commit in every acquisition state | the state after it as the acquisition specification gives it, applied at once when unlocked and at the boundary when locked, counters and discards | all seven states on both builds, 3 index gaps = 2 discards + 1 held by the alias check, every frame right | `make test-top_commit_states`, `make test-top_commit_states_large` |
| Relock after each kind of loss: missed heads below the re-acquisition limit, at it, and a stream break | the exit state of the specification, counters and flags, relock within 12 frames of the signal's return | exits to SEARCH, COARSE1 and SETTLE; relock after 3.02, 11.02 and 5.66 frames (small) and 3.02, 5.02 and 5.42 frames (large) | `make test-top_relock`, `make test-top_relock_large` |
| A stream break in every state before lock | SETTLE from each, one flush counted, then lock | all five states, frames right after the lock | `make test-top_break_states` |
| A configuration commit while the output is stalled | frames up to the boundary at the old configuration, the rest at the new, nothing lost | CSI scale 65 to 68 (old level 66) up to the boundary frame and 144 and 130 after it, 26,460 carriers equal to the equalizer's words | `make test-top_stall_commit` |
| A table commit while locked, then a commit of other fields | lock, drops and index gaps unchanged over the second commit | 19 of 19 frames right with their phases, lock held | `make test-top_table_quiet` |
| Relock after five frames of noise, and after the first of two paths fades for good | every frame of the new lock at the equalizer's scale, within 0.5 dB of the double model and its wrong decisions within the model's prediction | gain 0.997 to 1.001 and 0.988 to 0.990, within 0.14 dB of the double model | `make test-top_relock_scale` |
| One path, channel average on (shift 2), threshold factor 128 | no span warning, only noise taps at the rate the threshold admits, 0.25 dB over the first 8 frames | no warning on 19 locked heads, 2 noise taps in 9 snapshots (limit 4), 0.121 dB; with the long-echo scan on, no warning, no noise tap, 0.127 dB | `make test-top_floor_clean`, `make test-top_floor_clean_scan` |
| Pre-lock timing loop at 66 ppm (FH420, -263 Hz, sampling phase 0.27 and 0) and -14 ppm (FH945, phase 0.5), 25 dB | `TRK_SCO` within 15% of the clock error at lock, first 8 frames within 0.25 dB of the double model, every frame within its decision limit | 1.4%, 3.6% and 9.6% short at lock (22.1% and 35.1% before this release), 0.149, 0.251 (fail by 0.001 dB) and 0.166 dB, no frame over its limit; unit level, nine cases from -100 to +100 ppm with retries and realignment, I within 1.3% at lock, every update equal to the model | `make test-top_prelock_sco44`, `make test-top_prelock_sco44_t00`, `make test-top_prelock_fh945_sco14`, `make test-trk_settle` |
| Realignment after the reference path fades (paths at 0 and +100, the first stepping to -15 and -30 dB, 35 dB, FSW 120) | every frame after the fade within its decision limit | at most 11 wrong decisions (limit 17, true-channel model at most 5); unit level, the switching head steps 0 and the next realigns (0.000 then -0.002 symbol, and 0.233 symbol with the later path at +100.25), I moves by 0.18 and 1.44 ppm | `make test-top_realign_fade`, `make test-acq_switch_fade`, `make test-acq_switch_offset`, `make test-acq_ref_edge` |
| Echoes past L - m, long-echo scan on, wrong decisions per delivered frame, every far path placed before delivery | at most twice the true-channel model's worst frame (250 at FH420, 300 at FH945, 25 on the large build) | integer echoes: at most 181 (FH420, 300), 235 (FH945, 800 on seed 403), 25 (large, 250 and 350); 300.2: 215 on seed 401, 201 on seed 413, but 278, 297 and 488 on seeds 412, 414 and 415 (fail); 300.5: 267 to 364 (fail), on the large build 1 to 5 (pass); 300.25, 300.75, 240.5 and 380.5: up to 315, 461, 792 and 327 (fail); FH945 800.5 up to 349, 800 up to 489 on seed 432 (fail) and 205 on seed 433; every echo placed before the first delivered frame; 234.5 at the rank border: 920 to 2,782 on the small build and 70 to 2,427 on the large one, delivered before any publication on five of six seeds (fail); FH945 800 at 0.9 rad: at most 262 and 239 on seeds 457 and 458, the 262 on the first delivered frame, and 17 on the large build (pass); 250 and 350 at 0.4 and -1.3 rad: at most 498 against a limit of 574, twice the true-channel model's 287 (pass) | `make test-top_long_echo_300`, `make test-top_long_echo_945`, `make test-top_long_echo_two_large`, `make test-top_long_echo_frac`, `make test-top_long_echo_frac_seeds`, `make test-top_long_echo_half`, `make test-top_long_echo_half_large`, `make test-top_long_echo_frac_sweep`, `make test-top_long_echo_945_seeds`, `make test-top_long_echo_border`, `make test-top_long_echo_border_large`, `make test-top_long_echo_945_first`, `make test-top_long_echo_945_first_large`, `make test-top_long_echo_two_phase` |
| Span warning | a path past the clean span flagged within 2 locked heads, none on a clean channel, residual carrier within 3 Hz after at most one alias exit | flagged at locked head 2; on the clean channel no warning over 50 frames, one alias exit, worst residual 1.1 Hz over the 51 heads of the last lock | `make test-top_span_beyond`, `make test-top_span_clean` |
| Two antennas on own channels at 25 and 15 dB, top level | at least the better antenna, loss at most 0.25 dB | 23.824 dB against 23.350 dB for the better antenna alone; loss 0.194 dB | `make test-top_large_mrc` |
| Front end: DC, IQ 3% and 3 degrees, +/-20 dB tuner steps, IQ correction on in both runs | MER within 0.25 dB of the run without impairments, gain word within 32 codes | 24.517 against 24.523 dB (27.290 against 27.298 dB on the large build), gain word within 10.7 codes | `make test-top_frontend`, `make test-top_frontend_large` |
| MER with the IQ correction on, stimulus of `top_mer`, no imbalance and 3% with 3 degrees | at most 0.25 dB below the double model | 0.115 dB (24.571 against 24.686 dB) without imbalance, 0.121 dB with it; 0.352 dB with it on seed 29 (fail) | `make test-top_mer_iq`, `make test-top_mer_iq_imbalance`, `make test-top_mer_iq_imbalance_s29` |
| IQ loop held over the frame heads | weight kept over every head with at least 7 symbols of margin either side | held over every generated head with the margin, 26.0 dB image rejection with the loop free against 53.6 dB held on real BPSK heads, every unit bit-true with the correction on | `make test-top_mer_iq`, `make test-fe_iq_hold`, `make test-top_bittrue_iq` |
| Register reset values against `sw/regmap.yaml` | every word | every word after power-on, core reset and ADC reset, both builds | `make test-top_reset_values` |
| Stream invariant | exactly 3,780 carriers per frame, consecutive frame indices, nothing lost or duplicated under backpressure | checked by the stream sink in every top-level run at 70% TREADY; 64,260 streamed carriers of 17 frames equal to the equalizer's words | every top-level test, `make test-top_stall` |
| Boundary invariant | while locked, at most one sample per frame, every move logged | largest step between locked heads and the move log checked in every top-level run; 8 early moves, all logged, in `top_switch` | every top-level test, `make test-top_irq_moves`, `make test-top_switch` |
| Pre-echo growing stronger than the main path | lock held, the boundary follows, moves logged | both seeds: 8 early moves and 8 log entries, main-path switch at head 32 | `make test-top_switch` |
| Reset of each clock domain alone, in traffic | an access in the first cycle after it, no transfer accepted in reset, whole frames again | ADC reset: gain word 2048 for the 250 ADC edges after the release, first word after the break from ADC edge 9, `ID` read in the first core cycle after the release, every delivered frame matched to its generated frame and none reaching into the lost samples, MER 0.094 dB (0.136 dB large) below the double model over the 4 frames after the reset; core reset: PREADY and TVALID low in reset, a `FRAME_COUNT` read set up in the first cycle after it completes after one wait state with 0, the index restarts at 0, 0.088 dB (0.205 dB large) over the 4 frames after it | `make test-top_reset_adc`, `make test-top_reset_core` and their `_large` twins |
| Offset near the 378 kHz wrap of the D = 10 stage | acquires or retries, never hangs | 370 kHz locks after 5.29 frames and 385 kHz after 9.29 frames, both after trying the wrap candidates; the search timeout returns to the coarse stages | `make test-acq_wrap370`, `make test-acq_wrap385`, `make test-acq_timeout` |
| Echo longer than the guard | flagged, lock held | long-echo flag and interrupt raised, lock held, 6 frames delivered | `make test-top_echo_beyond`, `make test-top_irq_long_echo` |
| The 3780-point transform against numpy.fft | model and RTL checked | double model within a relative error of 1.2e-15, bit-true model 67.80 to 73.86 dB and 67.86 to 69.60 dB, RTL at least 66.38 dB | `make test-model_fft_numpy`, `make test-fft_model_numpy`, `make test-fft_sqnr` |
| Lint and elaboration, both builds | Verilator -Wall and slang clean with every waiver reasoned; no unintended latch, loop, undriven or multiply driven net | clean | `make lint`, `make elab` |
| Acquisition metric at 10 kHz against sin(pi f T L)/(L sin(pi f T)) | within 0.5 dB | -1.691 dB against -1.691 dB | `make test-acq_metric` |
| Half-symbol timing detector, unit level | bias at most 0.02 symbol with a -6 dB path at 1.5 symbols, slope within 5% of 1, noise as the formula | bias 0.00003 symbol, slope 1.0043, noise 0.00243 and 0.00767 symbol at 20 and 10 dB against 0.00246 and 0.00777 | `make test-trk_ted` |
| Correlator throughput, L = 511 | one full correlation per symbol within about 50 cycles | 41.5% of the search time, about 21 of the 50.79 cycles per symbol | `make test-acq_fh945` |
| Long-echo scan, FH420 and FH945 | within the 21,400-cycle budget | 9,968 and 13,725 cycles per head | `make test-echo_fh420_250`, `make test-echo_fh945_800` |
| Two antennas at 25 and 15 dB, equalizer alone | at least the better antenna | 25.36 dB against 24.94 dB | `make test-eq_large` |
| Output stall | nothing lost up to the stall limit of the interface document (about 1.66 frames small, 1.35 large at FH420), whole frames dropped and counted beyond it | small build: 0.9 and 1.6 frames none lost, 2.2 frames one frame dropped; large build: 0.9 frames none, 1.6 frames one, 2.2 frames two; every index gap counted | `make test-top_stall`, `make test-top_stall_large` |
| Fading statistics at 10, 50 and 100 Hz (J0 within 0.03, Rayleigh KS within 0.02) | | 0.0098, 0.0040, 0.0027, KS 0.0105 | `make test-model_fading` |
| IQ image rejection, 3% and 3 degrees | | 30.4 dB before, 80.5 dB after | `make test-fe_iq` |
| Resampler chain SNR on a 0.9 MHz tone | | 72 dB | `make test-rsmp_tone` |
| Whole-block slack before placement (units' netlists linked), worst per clock | met at 384 MHz and 30.4 MHz | large build, unit netlists of the RTL of this release: core 275.5 ps setup at WC (`u_chest/antenna` into `u_regs/u_snap.taps_q`), 1,189.6 ps at BC, hold 1.4 ps at BC; ADC clock 2,439.7 ps setup at WC, hold 30.8 ps; 1,180,032 cells, none unconstrained, 751 crossings all of a known kind; small build (units' netlists of c41a832 and older): core 461.3 ps setup at WC, hold 2.0 ps, 376 crossings | `make synth-hfs_top`, `make synth-hfs_top HFS_BUILD=small` |
| Unit setup slack before placement, every unit | at least 300 ps kept | this release, every unit of the large build: `hfs_chest` 390.7 ps on the RTL of 6040b94 with the far-tap correction and the 23-lag far pulse (473,067 cells; a far unit's rotation product; the `tap` port path that missed at 115.6 ps now takes the far tap from registers); `hfs_acq` 335.3 ps on 6040b94 (the scan with border pairs), `hfs_trk` 679.4 ps (RTL of 8b168fa, with its engine split out), `hfs_regs` 476.2 ps (the commit walk's latched mode), the others 630.3 ps or more (see the synthesis notes); the small build last ran on earlier RTL (least `hfs_regs` 461.3 ps) | `make synth-<unit>`, `make synth-<unit> HFS_BUILD=small` |
| Layout per unit (`hfs_fe` with both clocks) | routed, DRC clean, setup and hold met at WC and BC | core ports timed from a reference pin, RTL of this release: `hfs_acq_lock` setup 374.2 ps (WC), hold 37.4 ps (BC), 18,921 cells; `hfs_acq_echo` setup 903.8 ps, hold 28.2 ps, 19,469 cells; `hfs_regs_commit` (the reader tables and phase-table banks with their six macros) setup 56.7 ps, hold 37.0 ps, 44,281 cells, every macro pin within hold by 42.8 ps at BC; `hfs_trk` by sub-unit: `hfs_trk_intake` setup 791.3 ps, hold 46.5 ps, 5,642 cells; on 8b168fa `hfs_trk_timing` setup 439.5 ps, hold 33.4 ps (WC), 24,361 cells, `hfs_trk_carrier` setup 164.7 ps, hold 36.5 ps, 9,458 cells, and `hfs_trk_engine` (engine, CORDIC and divider) setup 232.4 ps, hold 25.1 ps, 29,810 cells, its detailed routing resumed from the global route after the machine ran out of memory; all 0 DRC, no unrouted net. Earlier RTL: `hfs_trk` whole (RTL of 2c66ec1, timed again) setup 70.0 ps, hold 22.6 ps, 45,982 cells; `hfs_sched_taps` (d380bea, RTL unchanged since) setup 531.3 ps, hold 1.2 ps, 3,939 cells; `hfs_regs_snap` setup 142.0 ps, hold 37.5 ps, 16,587 cells, `hfs_fft_kernel5` setup 817.0 ps, hold 17.7 ps, 14,973 cells, `hfs_fft_kernel7` setup 831.0 ps, hold 22.6 ps, 29,597 cells (6a95aa8); `hfs_fe` setup 1,072.4 ps, hold 23.1 ps, 19,139 cells and `hfs_pnr` setup 279.2 ps, hold 24.9 ps, 36,769 cells on older RTL and port constraints. `hfs_sched` a miss after three attempts (the third placed, stopped in detailed routing for lack of memory), `hfs_acq_peak` not routed to the end in three; the other units and sub-units not laid out | `make pnr-hfs_acq_lock`, `make pnr-hfs_acq_echo`, `make pnr-hfs_regs_commit`, `make pnr-hfs_trk_intake`, `make pnr-hfs_trk_timing`, `make pnr-hfs_trk_carrier`, `make pnr-hfs_trk_engine`, `make pnr-hfs_trk` with `make pnr-sta-hfs_trk`, `make pnr-hfs_sched_taps`, `make pnr-hfs_regs_snap`, `make pnr-hfs_fft_kernel5`, `make pnr-hfs_fft_kernel7`, `make pnr-hfs_fe`, `make pnr-hfs_pnr`, `make pnr-hfs_sched`, `make pnr-grt-sta-hfs_sched`, `make pnr-hfs_acq_peak` |
| Gate-level reset check from power-on | no unknown output after reset, outputs equal to the RTL | with macro models that drive unknown read data after every edge without a read, as the platform's do: `hfs_acq` (24,995 cycles), `hfs_chest` (7,995) and `hfs_regs` (9,015) pass on netlists of the RTL of this release, `hfs_trk` (99,995) on the netlist of 8b168fa, with its engine split out, `hfs_sched` (9,995), `hfs_corr` (24,995), `hfs_fe` (16,270) and `hfs_pnr` (11,284) on netlists of d380bea, whose RTL of these units is that of this release; `hfs_fft` (24,996), `hfs_rsmp` (9,995) and `hfs_eq` (29,995) passed on earlier netlists of unchanged RTL | `make gate-fe`, `make gate-sched`, `make gate-regs`, `make gate-trk`, `make gate-pnr`, `make gate-acq`, `make gate-chest`, `make gate-eq`, `make gate-corr`, `make gate-fft`, `make gate-rsmp` |
| Proofs | unbounded or bounded with a stated depth | all six proofs pass unbounded (k-induction for fifo_order, sched_own, sched_wait, regs_entry; PDR for fifo_flush, fifo_mark) | `make formal` |
| Planted faults | every survivor killed by a test or proved equivalent, at most 2 waived | 34 of 39 counted rows killed (42 rows, M05 and M08 left out because their lines were rewritten, M19 because it does not build), M17 and M21 proved equivalent, M20 and M28 waived, M42 listed as surviving (fail) | `make mutants` (in `.ci/run`) |
| CI time on a clean clone, 8 cores | about half an hour | 52 min 34 s for `.ci/run` of 40da95e on 2026-12-23 (lint, elaboration and the proofs beside 265 passing tests, 20 listed failures and 42 planted-fault rows; 18,667 processor seconds in 455 test and fault jobs, 1,880 in 53 model builds), with a synthesis, a layout and two gate-level runs at low priority beside it; the run misses the half hour (fail) | `.ci/run` |
| Line and branch coverage per unit | at least 90%, every uncovered point with a reason, every cover point | 97.6% of blocks (`hfs_fe`, `hfs_pnr`) and 98.0% of branches (`hfs_acq`) at the least, with all 231 tests of 6a95aa8 run on coverage models of its RTL, 89 of 93 covergroup bins hit and the other four listed with reasons; of the 24 points that run left without a reason, 13 are reached by new unit tests (each by its own coverage run), 5 have reasons and 6 stay open, and the merged table was not run again on this release, so it fails | `make coverage-run`, `make coverage-report`, `make coverage-run COVER_TESTS=<test>` |


## Release status

This is version 1.0 of the block, and the `VERSION` register reads 1.0
(0x0001_0000). The release rules of the requirements are not all met yet:

| release rule | state |
| --- | --- |
| every feature built | every unit and feature of the requirements is built; the accuracy misses below are listed |
| no known data corruption or hang | not met: with this release's far-slot changes (23 sent lags, far lags past the clean span, pairs across rank borders, far taps' share taken out of the retained lags) every echo past L - m in the tests is placed before delivery, and 300.5, 234.5 and most 300.2 seeds are within their limits, but 240.5 (up to 714 wrong decisions per frame), 300.75 (432 on its first frame), 300.2 on seeds 414 and 415, FH945 800 on seed 432 (419 on its first frame) and the rank-border echo on the large build stay above them (`top_long_echo_frac_sweep`, `top_long_echo_frac_seeds`, `top_long_echo_945_seeds`, `top_long_echo_border_large`); with the alias check off, a lock one frame rate off delivers one frame of other data before the alias exit rule leaves it (see Known issues) |
| `make pnr`: every unit routed, DRC clean, setup and hold met at both corners | met on the RTL of this release by `hfs_acq_lock`, `hfs_acq_echo`, `hfs_regs_commit`, `hfs_trk_intake` and `hfs_sched_taps`, by `hfs_trk_timing`, `hfs_trk_carrier` and `hfs_trk_engine` on 8b168fa, which cover all of `hfs_trk`, and by `hfs_trk` whole, `hfs_regs_snap`, `hfs_fft_kernel5`, `hfs_fft_kernel7`, `hfs_fe` and `hfs_pnr` on earlier RTL; not met for the other units (see Layout state below) |
| the synthesized netlist passes one top-level test | not run |
| gate-level reset check from X | met: every unit passes on a netlist of its present RTL (`hfs_acq`, `hfs_chest` and `hfs_regs` on this release's), `hfs_eq`, `hfs_rsmp` and `hfs_fft` on earlier netlists of unchanged RTL |
| full-size design synthesized and timed | met for the large build on the RTL of this release (`make synth-hfs_top`, 275.5 ps at WC, over an `hfs_chest` netlist from before the mend of its `tap` port path); the small build last ran on older unit netlists |
| coverage of 90% of lines and branches per unit, and the cover points | every unit above 97% of blocks and branches on the RTL of 6a95aa8, but 6 points without a test or a reason and the merged table not run again, so `make coverage` fails; not in `.ci/run` (not met) |
| testbench calls the reference model over DPI | the equalizer, FFT, front-end, resampler, tracking and synchronization testbenches do; the leaf, acquisition, echo, channel-estimate, PN-removal, scheduler and register testbenches, the correlator and acquisition traffic of the synchronization tests and the top-level testbench record files that the model checks after the run (not met) |
| assertions in each module | every hand-written module has them |
| proofs | all six unbounded (`make formal`) |
| planted faults | see the table above (`make mutants`) |

## Known issues

Failing tests stay in the suite. Each one is listed in
`dv/known_failures.txt` with the checks it may fail, named as in their
`RESULT: FAIL` lines (a check of one seed ends in the seed, as in
`mer_loss/221`), and with its figures. `make test` counts such a test as a
known failure only when those checks are its only failures and each of them
reported a verdict, so an assertion, a time-out, a seed or check that is not
named, or a missing verdict still fails the run. The listed tests are:

- `top_echo_guard`: seed 261 (FH420, -6 dB echo at 300): MER 0.147 dB below
  the double model with the long-echo path (limit 0.25 dB), but the noise
  variance reads up to 4.42 times the true noise on 2 of 8 frames (limit 2);
  seed 262 (FH945, echo at 800): MER 0.606 dB below that model, most of it
  on the first two delivered frames, where the fit of the young far slot
  moves off the centre fraction, and the noise variance up to 2.69 times the
  true noise on one frame; the window residual carries whatever the estimate
  misses (a far slot's body-data error, a false tap of the echo's previous
  body); true-channel loss 1.483 and 1.254 dB (figure only).
- `top_echo_guard_long`: FH420, -6 dB echo at 300, 24 delivered frames: MER
  0.147 dB below the double model with the long-echo path (limit 0.25 dB), but
  the noise variance reads up to 4.42 times the true noise on 2 of 24 frames
  (limit 2), as top_echo_guard; true-channel loss 1.483 dB over delivered
  frames 1 to 8 and 0.980 dB over 17 to 24 (figures only).
- `top_fading`: three paths, 25 dB, 50 frames: lock held and no frame lost,
  but MER 0.900, 1.449 and 0.864 dB below the double model at 100 Hz (seeds 221 to 223) and 0.831 dB at 50 Hz (seed 225), 0.080 dB at 10 Hz (seed 224),
  limit 0.25 dB, with the drift reports and the loop narrowing off at reset
  (their defaults); no make target turns them on at the top level, and runs
  with both on (earlier RTL, a testbench setting that was not kept) stayed
  above the limit at 100 Hz, with or without the drift summed over the
  retained taps only, so the loss comes from the carrier word that the
  wide-gain updates leave at narrowing, not from the noise-only lags.
- `top_echo_fh420_250`: MER 0.230 dB below the double model with the long-echo
  path (limit 0.25 dB), but the noise variance reads 2.71 times the true noise
  on one frame (limit 2), as top_echo_guard; true-channel loss 0.864 dB
  (figure only).
- `top_echo_fh420_350`: MER 0.166 dB below the double model with the long-echo
  path (limit 0.25 dB), but the noise variance reads 1.56 to 3.42 times the
  true noise, above twice on 5 of 8 frames (limit 2), as top_echo_guard;
  true-channel loss 3.689 dB (figure only), in part from the two neighbour
  lags that a far slot sends (about 1.2 dB at 350 in the double model).
- `top_echo_fh420_410`: MER 0.033 dB above the double model with the long-echo
  path, but the noise variance reads 106 to 179 times the true noise on every
  delivered frame (limit 2): the echo lies past G - m - 16 from the first
  locked head, so every residual window sample holds its previous body and no
  head gave a clean variance to hold; true-channel loss 13.544 dB (figure
  only), most of it from the variance.
- `top_echo_fh945_600`: MER 0.155 dB below the double model with the long-echo
  path (limit 0.25 dB), but the noise variance reads up to 2.34 times the true
  noise on one frame (limit 2), as top_echo_guard; true-channel loss 2.225 dB
  (figure only), because the main path's body fills 383 of the 511 samples of
  each far-slot measurement.
- `top_echo_fh945_900`: MER 0.065 dB below the double model with the long-echo
  path (limit 0.25 dB), but the noise variance reads up to 3.20 times the true
  noise on one frame (limit 2), as top_echo_guard; true-channel loss 1.621 dB
  (figure only).
- `pnr_fh420_worst`: the PN-removal job takes 19,269 cycles against its
  16,000-cycle share with 64 taps in both heads, an echo at G and margin 165,
  which the register block refuses since its margin bound of 54; margin 63
  fits (15,941 cycles, pnr_fh420_margin63) and 64 does not (16,005 by the
  block count).
- `pnr_fh945_worst`: the PN-removal job takes 33,746 cycles against its
  33,000-cycle share with 64 taps in both heads, an echo at G and margin 76,
  the largest at which the long-echo scan publishes the echo at FH945 and
  which the register block refuses since its margin bound of 54; margin 54
  fits (32,978 cycles, pnr_fh945_margin54) and 55 does not (33,042 by the
  block count).
- `top_multipath_guard`: Three static paths spread over the FH420 guard (0,
  110.3 at -9 dB, 290.6 at -6 dB), seed 216, 25 dB, long-echo scan: MER 15.009
  dB, 0.057 dB below the double model with the long-echo path (limit 0.25 dB),
  but the noise variance reads 3.34 to 6.23 times the true noise on all 8
  frames (limit 2), and the true-channel model is 5.550 dB better (figure
  only), so the estimate with two echoes, one past the clean span and between
  two lags, is the weak part and not the RTL.
- `top_mer_iq_imbalance_s29`: the stimulus of `top_mer_iq_imbalance` (3%
  and 3 degrees, IQ correction on) on seed 29 loses 0.352 dB against the
  double model (limit 0.25 dB), because the loop pulls in only after the lock
  and the first three delivered frames (23.87, 24.03 and 24.19 dB) still
  carry part of the image. A longer pull-in or a three-step settle trades
  this seed against the others, and none of the settings tried passes all
  four runs of seeds 23 and 29 with and without the imbalance.
- `top_echo_two_far`: Two echoes past L - m in one run, at -6 and -9 dB, the
  second near the scan's path threshold (path_thr 32 stands for -9.03 dB):
  seed 288 (FH420, 250 and 350): MER 0.216 dB below the double model with the
  long-echo path (limit 0.25 dB), but the noise variance reads 0.98 to 3.26
  times the true noise, above twice on 2 of 8 frames (limit 2); seed 289
  (FH945, 600 and 850): MER 0.043 dB below that model, and the noise variance
  1.38 to 3.93 times the true noise, above twice on 3 of 8 frames;
  true-channel loss 2.491 and 2.946 dB (figure only). A published delay now
  stays while its pair passes half the path level, so the -9 dB echo is no
  longer lost between scans, and what remains is the variance of young far
  slots, as in `top_echo_two_far_strong`.
- `top_echo_two_far_strong`: Two -6 dB echoes past L - m in one run, both
  published on every locked head: seed 290 (FH420, 250 and 350): MER 0.135 dB
  below the double model with the long-echo path (limit 0.25 dB), but the
  noise variance 0.98 to 5.70 times the true noise, above twice on 2 of 8
  frames (limit 2); seed 291 (FH945, 600 and 850): MER 0.162 dB below that
  model, the noise variance 1.30 to 2.76 times the true noise, above twice on
  4 of 8 frames; true-channel loss 1.800 and 1.480 dB (figure only).
- `top_multipath_large`: three static paths (0, 7.3 and 23.6 symbols),
  large build, 25 dB, seed 215: MER 0.261 dB below the double model over 8
  frames (limit 0.25 dB), frames 2 to 6 0.18 to 0.46 dB below it. With the
  front end's DC loop off the same run loses 0.063 dB, so most of the loss is
  the DC loop (see the weaknesses below). The seed passed at 0.247 dB before
  the full-gain timing loop set the integral from drift pairs, and that
  0.014 dB moves with the sampling phase of the stimulus (0.231 to 0.268 dB
  over four phases, on the RTL before and after that change alike), through
  two precursor taps that lie about 1 dB above the tap threshold.
- `top_long_echo_frac_seeds`: the channel of `top_long_echo_frac` (FH420, a
  -6 dB echo at 300.2 symbols past L - m, long-echo scan on, 25 dB) on seeds
  412 to 415. Seed 413 stays within 201 wrong decisions per frame, but seeds
  412, 414 and 415 deliver 5 of 8 frames over the limit of 250 (at most 278,
  297 and 488, against at most 108, 126 and 118 for the true-channel model).
  The estimating double model of the same rule gives about the same, so the
  far-slot estimate is short. Its 13-lag block leaves the pulse beyond six
  lags out (about 1% of the echo's power, 26 dB below the main path), the
  fraction of the young averages lies a few 1/64 steps off at delivery, and
  seed 415 also carries false circular taps on its two worst frames.
- `top_long_echo_half`: the same channel with the echo at 300.5 symbols,
  halfway between two lags. The scan publishes it at 301 from the first
  complete scan on, but every delivered frame carries 267 to 364 wrong
  decisions (18.9 to 19.8 dB) against at most 111 for the true-channel model
  (limit 250). The estimating double model makes 254 to 366. The 13-lag
  block leaves 1.26% of a half-lag pulse outside it (25.0 dB below the main
  path), and the slot's averages add their own noise.
- `top_long_echo_frac_sweep`: the same channel with the echo at 300.25,
  300.75, 240.5 and 380.5 symbols. Every echo is placed before the first
  delivered frame, but frames carry up to 315, 461, 792 and 327 wrong
  decisions (limit 250, true-channel model at most 119), and the estimating
  double model is about as far off, as in `top_long_echo_half`.
- `top_long_echo_945_seeds`: FH945 with the echo at 800.5 (seed 434) and at
  800 (seeds 432 and 433). Both are placed before delivery. At 800.5 six of
  eight frames carry 301 to 349 wrong decisions (limit 300, true-channel
  model at most 149). At 800 seed 432 delivers its first two frames with 489
  and 305, from the young averages of the far slot, and seed 433 passes.
- `top_long_echo_border`: FH420, the -6 dB echo at 234.5 symbols at the rank
  border. The scan now pairs lags across the border and publishes 235, and
  the far slot sends the pulse on its lags below L - m, so all three seeds
  are placed and within the limit (at most 194, 246 and 234 wrong decisions
  against 250). The list line stays so that the run reports it as passing.
- `top_long_echo_border_large`: the same echo on the large build, seeds 454
  to 456: placed before delivery now, but up to 40, 36 and 84 wrong
  decisions against a limit of 25 (true-channel model at most 4), on the
  first frames of the young far slot.
- `top_long_echo_two_large`: two -6 dB echoes at 250 and 350 on the large
  build: one frame of eight carries 26 wrong decisions against 25 (double
  model of the same estimator 22 on that frame) since the far taps' share is
  taken out of the retained lags; it passed at 25 before.
- `top_echo_fh420_350`: MER 0.257 dB below the double model (limit 0.25 dB,
  0.242 dB before this release's far-slot changes) and the noise variance
  above twice the true one on some frames.
- `top_prelock_sco44_t00`: FH420, -263 Hz, 66.372 ppm, sampling phase 0,
  25 dB: `TRK_SCO` 3.6% short at lock and no frame over its decision limit,
  but the first 8 frames lie 0.251 dB below the double model (limit
  0.25 dB); the loss sits in the frames of the first two locked heads while
  the 0.40 symbol step of the confirmation settles. With the DC loop off the
  run loses 0.123 dB, and a timing lead counted from the middle of the
  sequence gave 0.159 dB in a trial (not built, see the weaknesses below).

Missed targets and sign-off work not done:

- A window-residual noise variance that stays within twice the true noise
  while a far slot has been measured on few heads or a false tap of a long
  echo's previous body is retained, and a clean variance for an echo that is
  already past G - m - 16 on the first locked head (`top_echo_guard`,
  `top_echo_guard_long`, `top_echo_fh420_250/350/410`,
  `top_echo_fh945_600/900`). The far slots are averaged over the aligned heads
  with a running mean of their own, not with the near taps' coefficient.
- A far path at a fractional delay past L - m estimated as well as one on a
  lag (`top_long_echo_frac_seeds`, `top_long_echo_half`,
  `top_long_echo_frac_sweep`, `top_long_echo_945_seeds`, above). The scan
  now places every such echo before delivery, so no frame carries the
  circular image, and `top_long_echo_frac`, `top_long_echo_half_large` and
  the integer echoes pass. What is left is the estimate of the far slot. In
  the double model a block of 23 measured lags halves the missing tail and
  kept seeds 401 and 412 to 414 within 225 wrong decisions, but it needs
  wider measurement requests from the scan, a longer pulse table and more
  taps per slot than a 32-tap build can give two echoes, so it was not
  built. Seed 415 stays above the limit even then (439).
- An echo at the border between the near and the far rank (234.5 at FH420)
  found, placed and estimated as well as one on a lag (`top_long_echo_border`,
  `top_long_echo_border_large`, above). The pair rule joins lags of one rank
  only, so the first scan often publishes nothing, and even a published 235
  leaves the frames near 14.6 dB on the small build.
- Layouts of the RTL of this release. The units that this release and the
  one before it change were laid out again where they fit this machine:
  `hfs_acq_lock`, `hfs_acq_echo` and `hfs_regs_commit` meet every check.
  `hfs_trk` (54,972 cells) is laid out by sub-unit, and on 8b168fa all four
  sub-units meet every check. The engine moved into `hfs_trk_engine`, and
  the loops hand their divider operands and decisions to it from registers,
  so no path runs from an input to an output of a loop or the engine.
  `hfs_chest` (393,000 cells) is not laid out.
- A carrier loop for fading. The drift reports and the narrowed locked loop
  are built and tested bit for bit, but stay off at reset, because with them
  on the 100 Hz seeds still missed the limit in runs of earlier RTL
  (`top_fading` has no setting for them). Summing the drift over the
  retained taps only was tried and changed nothing, so it was not kept. The
  loss comes from the carrier word that the full-gain updates leave when the
  loop narrows.
- Coverage. Every unit reaches 90% of its blocks and branches with every test
  run on coverage models of the RTL of 6a95aa8. Of the 24 points that had
  neither a test nor a reason, 13 are now reached by new unit tests, each
  shown by its own coverage run (two of them, `acq_mer_saturate` and
  `echo_fh420_three`, found the saturated MER count that blocked the false-lock
  rule and a long-echo scan that stopped after three far paths, both fixed
  in this release), 5 have reasons in
  `dv/coverage/uncovered.txt`, and 6 stay open: a stale-data overrun in the
  correlator, one clip of the carrier change, one clip of the residual noise
  estimate, two edge cases of head identification and an earliest path on
  the last beat of the tracking window. The merged measurement has not been
  run again with the new tests and the RTL of this release, so `make
  coverage` still fails. Four covergroup bins stay empty, each listed with
  its reason in `dv/coverage/missed_bins.txt`. A coverage model runs about
  twice as slowly as a plain one, so `make coverage` does not run in
  `.ci/run`; the top-level tests can be measured a few at a time with `make
  coverage-run COVER_TESTS=...` and merged with `make coverage-report`.
- A synthesized netlist in a top-level test.
- CI time: the clean-clone `.ci/run` of 40da95e took 52 min 34 s against
  about half an hour (31 min 39 s for 438b549 on an idle machine). The tests
  and planted faults kept 85% of the 8 cores busy for 46 minutes, beside a
  unit synthesis, a layout and two gate-level runs at low priority.
- `make pnr` for most units (see Layout state below). No unit of the small
  build has been laid out. Of the 2.0 to 2.1 ps hold paths into macro pins,
  only the tap store of `hfs_sched` has been routed (`hfs_sched_taps`,
  15.7 ps or more after routing at BC); the whole `hfs_sched` has been timed
  on global routes only (1.9 ps at BC, an estimate), the reader tables and
  banks of `hfs_regs` in `hfs_regs_commit` (42.8 ps or more at BC after
  routing), and `hfs_corr` not after placement.
- Only the equalizer, FFT, front-end, resampler, tracking and
  synchronization unit testbenches call the reference model over DPI. The
  other unit testbenches and the top-level testbench write their traffic to
  files, and `hfs_check`, `hfs_ref` and `top_eval` compare after the run.
- The long-echo scan is tested with two far paths at the top level and three
  at the unit level (`echo_fh420_three`); four were not run.
- Planted fault M42 survives and is listed: the lane it adds past the last
  one indexes past every lane array, so `make lint` and slang reject the
  mutated tree and the test build drops its writes.

Layout state. The core ports are timed from the clock arrival at one of the
unit's own flops (a reference pin), so that a port path follows the unit's
tree at each corner as a neighboring unit on the same tree would. The port
budgets are unchanged. On the RTL of this release `hfs_acq_lock`,
`hfs_acq_echo` and `hfs_regs_commit` are routed with every check met, the
last with a 25 ps hold margin for its repair, because the macro models carry
one corner and the routed reader-table write-data pins fell 15.2 ps short at
BC without it. `hfs_trk` is laid out by sub-unit (`hfs_trk_intake`,
`hfs_trk_timing`, `hfs_trk_carrier`, `hfs_trk_engine`), and every sub-unit
meets every check. Earlier layouts that still stand: `hfs_trk` whole (RTL of
2c66ec1, timed again with `make pnr-sta-hfs_trk`), `hfs_sched_taps`,
`hfs_regs_snap`, `hfs_fft_kernel5` and `hfs_fft_kernel7`, and `hfs_fe` and
`hfs_pnr` on older RTL and the earlier port constraints. `hfs_sched` failed
twice in placement (RAM tiles packed with channels that hold no row), and its
third attempt was placed and then killed for lack of memory (about 21 GB) in
detailed routing; timed on its global routes (`make pnr-grt-sta-hfs_sched`,
an estimate) it meets setup and hold. `hfs_acq_peak` was not routed to the
end in three attempts, and the rest of `hfs_acq` has not been laid out. No
layout needed an ECO or a metal change, so the tree holds no such scripts.
`hfs_eq`, `hfs_acq`, `hfs_regs`, `hfs_fft`, `hfs_chest`, `hfs_corr` and
`hfs_rsmp` are above the size this machine lays out; their sub-units are
synthesized (see the synthesis notes), and the lane bank, the matched filter
and the channel-estimate lane are still two to four times the size that
fits.

Weaknesses found and left:

- The front end's DC loop at the testbench's DC shift of 15 (a corner near
  150 Hz) follows the data of carrier 0, which holds still for a whole frame
  body, and spreads the error onto its neighbours. With the loop off
  `top_multipath_large` seed 215 loses 0.063 dB instead of 0.261 dB and
  `top_mer` 0.011 dB instead of 0.059 dB, and leaving carriers -2 to 2 out of
  the MER takes every frame of seed 215 to 0.06 to 0.13 dB. The double model
  has no DC loop. A DC estimate that does not follow carrier 0 needs a time
  constant above about 2^20 samples (a wider shift field and accumulator) or
  an estimate taken over the heads only (found by a probe, not built).
- A drift pair counts its lead from `pos`, while a reading belongs to the
  middle of its sequence, so I lands about L/(2N) short at lock (3% at FH420,
  5% at FH945; FH945 seeds 228, 238 and 239 of `top_rotating` lock 5.2 to
  6.4% short). The peak report does not carry the sequence length. Counted
  from the middle, a trial locked 0.5% short in `top_prelock_sco44_t00`.
- A search peak's timing reading is biased by the echoes, because a search
  window begins at the head start and takes in the previous body's spill
  through the later paths (0.1037 symbol read for 0.1105 in
  `top_multipath_large` seed 215, the same at 60 dB), and a drift pair counts
  that bias as drift.
- A reference switch on a paired head (no miss before it) is taken at the
  settled gains: in a hand-run case like `acq_switch_offset` the next head
  stepped 0.110 symbol, I moved by 10.2 ppm and five frames stepped about
  -0.025 symbol. Only the switch after a miss realigns at full gain.
- A reference on the last lag of the tracking window never carries a timing
  reading, so the loop then runs on I alone. The forward window must reach a
  lag past the latest path that can become the reference.
- With the long-echo scan on and a far echo, delivery starts three frames
  later than before (the sixth locked head at FH420, the seventh at FH945),
  and a change of the published list does not restart the four-head count, so
  a slot that restarts after a scan flicker can still be delivered young.
- On young averages the pulse fit can take a fraction off the centre for an
  echo that lies on a lag (the first heads of `top_echo_guard` seed 262),
  and a slot then sends 23 lags. A fitted slot takes up to 23 taps, so a
  32-tap build sends no second fractional far echo.
- The long-echo scan decides on lag pairs, so a path on a lag takes two of
  the eight near entries of a chunk, and a crowded chunk drops its weakest
  paths sooner than a rule on single lags would.
- `top_acq` and `top_acq_large` stop one frame after the first delivered
  frame, so the frame limits there hold two frames per seed.
- A lock on rotating heads whose first heads repeat few chips now waits for
  up to 12 alias readings before it delivers, so such seeds of
  `top_alias_rotating_large` deliver their first frame after 8.25 to 10.38
  frames, closer to the 12-frame limit than before (about 6.3 to 6.8).
- The macro models store a written word, where the platform's models OR it
  into the old one; an array that starts unknown would otherwise never become
  known in simulation. A `hfs_ram_1r1w` write address must stay known at every
  edge once its user has left reset, because the register-file model then
  makes the whole array unknown.
- `hfs_acq_alias` forms the two sides of its sure test with two chunked-sum
  functions of the same shape and different widths.
- The head identification refuses only a slip reading that lies exactly
  halfway between two slips. A first pair whose drift and estimator error
  together reach three quarters of a slip can still be read one slip off, and
  the own-phase confirmation of the wrong entry passes, because its window
  overlaps the true head one lag away. None of 80 seeds of
  `top_rotating_long` and 40 of `top_rotating` did this. A refused reading
  costs a frame (FH420 seed 202 of `top_rotating` now delivers at 11.74
  frames).
- With the alias check off (`ACQ_ALIAS` 0) and the alias exit rule on, a
  lock one frame rate off delivers one frame before the rule leaves it
  (frames 0, 3 and 6 of `top_alias_limit`, before its check window).
- The hold value and the coarse corrections can still reach the carrier NCO
  while another update waits there (`trk_hold` issues a wrap step behind a
  waiting fine update, which that testbench cannot see because it has no
  NCO), and a second closing alias report within about 1,000 symbols would
  replace a held move (its word still carries the first). Neither case was
  built at the top level.
- The DPI check of the tracking testbenches matches the unit's updates in
  record order across both kinds, so a held alias move that leaves after
  the timing update of a later report would be reported as a kind mismatch.
  No test reaches it, and the file checker of the top level keeps the kinds
  apart.
- In `hfs_fe_dc` the assertion `a_difference_fits` fires if `DC_SHIFT` is
  lowered while the loop holds an estimate, because the scaled accumulator
  then no longer fits the 15-bit difference. No test lowers it at run time,
  and the front-end specification does not say what the loop does then.
- `DEADLINE_COUNT` steps by one at the second and third alias exits of
  `top_alias_limit`, although the tracking unit reports no missed deadline
  there; the count comes from another source of the deadline error (the
  scheduler or the NCO's late flag), which was not traced.
- The boundary invariant is held to one symbol (one sample of the 7.56 MS/s
  sequence) between locked heads, as the specification defines it.
- The correlator ring is 2,048 x 64 bits per antenna since it holds the
  off-time samples, twice its earlier macro area.
- The matched filter takes a sample every 25 cycles against one every 25.40,
  a margin of 1.6%. Bunching far beyond the tested model could fill the FIFOs.
- The Farrow interpolator's own error reaches about 43 dB at the band edge
  against its 45 dB share (a NumPy calculation, not a test).
- The frame stores are still sized for a margin of 434 symbols, above the
  margin bound of 54.
- Repeated code: the C model repeats loaders and checks between
  `check_corr.c`, `check_leaves.c`, `check_chest.c`, `check_trk.c` and
  `hfs_bittrue.c`; the scheduler proof and its SVA twin write the claim
  bookkeeping twice, and the register-entry proof and its twin the entry rule;
  the FIFO proofs repeat the FIFO instance of its unit testbench.
- The layouts of `hfs_fe` and `hfs_pnr` are of older RTL and of the earlier
  port constraints, as the synthesis notes say.
- Split for layout, the remainder of `hfs_regs` keeps only 260.7 ps before
  placement, because its worst path crosses into the commit walk and back
  (`make synth-hfs_regs-rest`); the whole unit keeps 494.1 ps.
- Each lane of the matched filter selects from the whole 129-entry history,
  although it only reads 22 entries from either end. A select over the lane's
  own window would be far smaller (found by reading, not measured).
- PN removal converts a signed tap position to a row index without a clip; a
  negative position would give a very large reach. Whether the channel
  estimate can send one was not checked.
- No top-level stimulus can raise `REPORT_LOST` from a known cause: it needs
  a drift report taken within about 300 cycles before a head's tracking
  report, and no port sets that timing. `trk_hold` reaches it at the unit
  level, and every top-level run checks the count and flag against the
  tracking unit's pulses.
- The first two or three locked frames of the large build lie about 0.3 dB
  below the double model (0.298 dB before the ADC reset of
  `top_reset_adc_large`, 0.280 dB before the core reset of
  `top_reset_core_large`), against 0.147 dB over the first 8 in
  `top_mer_large`. The reset tests hold the 0.25 dB limit on the frames
  after each reset only.
- `OVERFLOW_COUNT` counts the core cycles in which an overflow pulse of any
  antenna arrives. The two antennas drop the same samples, but their pulses
  cross separate synchronizers and can land a cycle apart, so in the large
  build the count lies between the dropped samples and twice that number.
- `top_rotating_long` (40 seeds per head mode, outside `make test`) was run
  on the RTL of 6a95aa8, before the held alias move and the IQ hold, and not
  again.
- `top_acq` logs the lock time per seed but not the time of each
  acquisition stage.
- In `top_relock` (small build) the relock at the re-acquisition limit takes
  11.02 of the 12 frames allowed: the first coarse window after the signal
  returns, with the AGC still at full gain, moves the carrier word from 200.0
  to 553.5 kHz.
- The first draw of planted faults put none in `hfs_trk` or `hfs_corr`. A
  later draw added four there (M39 to M42), and 12 of the 42 rows are in
  `hfs_eq`.
- `.ci/run` checks for Verilator, slang, Yosys, SymbiYosys, Yices and Verible
  but installs only make, gcc, ccache and Python with NumPy and PyYAML; the
  others are taken from the machine.
- Planted faults M05 and M08 are left out of the count because their old
  text no longer matches one line, and M19 does not build.
