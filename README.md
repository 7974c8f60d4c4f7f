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
  a false-lock exit on a low MER estimate, alias windows at the reference
  path on every locked head with a false-lock exit after a programmed number
  of alias readings in a row (`ACQ_ALIAS_EXIT`), coarse windows that restart
  on noise and a search timeout after a loss that restarts code search on the
  held carrier word, frame delivery held until the long-echo scan has
  settled, and head-mode commits that discard the frames in flight and
  restart code search.
- Long-echo scan (`ACQ_LOSS.SCAN_ENABLE`): paired linear correlations over the
  circular lag range and, at L = 255, a third rank reaching 744 symbols, one
  chunk per locked head. It raises the span warning and the long-echo flag with
  their interrupts, publishes the true delays of up to four paths beyond
  L - m, and measures each of them every head with a one-lag correlation.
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
  has settled (`TRK_NARROW`); both are off at reset.
- Channel estimate: bias from the retained taps, phase-aligned and
  boundary-re-indexed averaging, noise floor, threshold and streaming top-N
  selection, noise variance and the span warning, and four far slots per
  antenna that send a long echo's tap at its true delay in place of its
  circular image. When a path may lie past the clean span, the noise
  variance comes from the window residual (the last 16 window samples less
  the estimate rebuilt from the head's chips) instead of the off-window
  floor, and a lag past the span raises the span warning only above four
  times the tap threshold.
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
ones equivalent, and `make coverage` runs the tests on coverage models and
prints line and branch coverage per unit. `make synth` synthesizes and times
each unit on ASAP7 before placement, `make synth-hfs_top` times the whole
block over the unit netlists, `make pnr-<unit>` lays a unit out with the
stock flow, and `make gate-<unit>` replays a unit test on its netlist in
Icarus Verilog from power-on (see `doc/synthesis.rst`). None of these four
runs in CI.

## Measured results

Each figure names the make target that measured it. Unless a row says
otherwise, the figures come from one clean-clone run of `.ci/run` on this
8-core machine.

| figure | requirement | measured | target |
| --- | --- | --- | --- |
| FFT SQNR, full-scale random 12-bit input | at least 62 dB | 66.38 dB minimum over 17 transforms | `make test-fft_sqnr` |
| FFT cycles per transform | about 22,700 | 22,818 | `make test-fft_sqnr` |
| First valid frame, 200 kHz, 50 ppm, 20 dB | within 12 frames in 19 of 20 seeds | 20 of 20 (20 of 20 on the large build) | `make test-top_acq`, `make test-top_acq_large` |
| MER loss against the double model, 25 dB, 64QAM, AWGN, 8 frames | at most 0.25 dB | 0.069 dB (24.616 against 24.686 dB); 0.152 dB on the large build | `make test-top_mer`, `make test-top_mer_large` |
| The same over 50 frames, lock never left | at most 0.25 dB | 0.125 dB, one lock | `make test-top_mer_long` |
| The same at 0, 50 and 100 ppm and 0, 0.25 and 0.5 symbol, and at -100 ppm and 0.5 symbol | at most 0.25 dB | 0.118 to 0.236 dB in five cells (0 ppm at every offset, 50 ppm at 0.25 and 0.5); 0.326 dB at 50 ppm and 0, 0.468 to 0.516 dB at 100 ppm, 0.558 dB at -100 ppm (fail) | `make test-top_mer_scoS_tT`, `make test-top_mer_scom100_t50` |
| MER loss, FH945 | at most 0.25 dB | 0.073 dB | `make test-top_fh945` |
| MER loss, static three paths | at most 0.25 dB | 0.057, 0.124 and 0.199 dB over three seeds | `make test-top_multipath` |
| MER loss, pre-path fade with a stronger path at +100 | at most 0.25 dB | 0.086 and 0.062 dB over 30 frames | `make test-top_prepath_fade` |
| MER loss, pre-echo 6 dB above the main path, alias check on | at most 0.25 dB, no frame at a wrong index | 0.150 dB, none at a wrong index | `make test-top_prepath_strong` |
| MER loss, three paths in fading, 50 frames | at most 0.25 dB | 0.061 dB at 10 Hz; 0.808 dB at 50 Hz and 0.861 to 1.444 dB at 100 Hz, lock held and no frame lost (fail) | `make test-top_fading` |
| MER loss, -6 dB echo at 300 symbols (FH420) and 800 (FH945) | at most 0.25 dB | 5.054 and 5.710 dB (fail; 11.63 and 12.92 dB before the window-residual noise estimate) | `make test-top_echo_guard` |
| MER loss, echo sweep, FH420 at 170, 250, 350, 410 and FH945 at 450, 600, 900 symbols | at most 0.25 dB | 2.394, 5.299, 5.949, 13.080; 1.379, 6.731, 5.806 dB (fail) | `make test-top_echo_fh420_D`, `make test-top_echo_fh945_D` |
| Relock after all paths fade for eight heads | first valid frame within 12 frames of the signal's return | 5.90 frames (both seeds) | `make test-top_fade_all` |
| Residual CFO, first 16 locked frames, 20 dB | at most 3 Hz RMS | 2.051 Hz (worst 5.766 Hz); 1.688 Hz on the large build; 2.314 Hz at FH945 | `make test-top_cfo`, `make test-top_cfo_large`, `make test-top_fh945` |
| Lock one frame rate (1,800 Hz) off | dropped, relock right | dropped at frame 15.68 by the alias exit rule, worst residual 1.2 Hz after the relock | `make test-top_false_lock` |
| Every unit bit-true on the running chain | no mismatch | no mismatch over 11 checkers, 57 connections and the frame-store and equalizer buffers, on both builds; with a -6 dB echo at 300 symbols every checker but acquisition matches on both builds (2 of 362 acquisition values differ, see known issues) | `make test-top_bittrue`, `make test-top_bittrue_large`, `make test-top_bittrue_echo`, `make test-top_bittrue_echo_large` |
| Busiest shared resource per frame, FH945, 64 taps, echo at 800, two antennas | within 213,333 cycles | the FFT, 91,268 cycles | `make test-top_occupancy_fh945` |
| PN removal, 64 taps in both heads, echo at 800, FH945 | within 33,000 cycles | 27,282 cycles (32,594 with an echo at 945 and a margin of 40) | `make test-pnr_fh945_full`, `make test-pnr_fh945_guard_full` |
| Rotating heads, 225-entry FH420 and 200-entry FH945 tables, 20 seeds each | first valid frame within 12 frames in 19 of 20, every delivered frame right | FH420 19 of 20, none of 111 frames wrong; FH945 20 of 20, but seed 240 delivers one wrong frame of 116 (fails) | `make test-top_rotating` |
| Ambiguous slip map | no frame with a wrong index | 8 frames, none wrong | `make test-top_table_ambiguous` |
| Head-mode commits while locked | relock within 12 frames, discards counted | first frame of the new mode after 5.54, 5.40 and 7.38 frames; every missing frame counted as a discard or as held by the alias check | `make test-top_mode_change` |
| Phase index wrap, 256-entry table | every frame's TUSER phase | passes, phases 250 to 255, 0, 1, 2 | `make test-top_table_wrap` |
| Span warning | a path past the clean span flagged within 2 locked heads, none on a clean channel | flagged at locked head 2; on the clean channel no warning, but the run locks 1,800 Hz off (fails, see known issues) | `make test-top_span_beyond`, `make test-top_span_clean` |
| Two antennas on own channels at 25 and 15 dB, top level | at least the better antenna, loss at most 0.25 dB | 23.822 dB against 23.350 dB for the better antenna alone; loss 0.196 dB | `make test-top_large_mrc` |
| Front end: DC, IQ 3% and 3 degrees, +/-20 dB tuner steps | MER within 0.25 dB of the clean run, gain word within 32 codes | 19.234 against 19.260 dB, gain word within 10.7 codes | `make test-top_frontend`, `make test-top_frontend_large` |
| Register reset values against `sw/regmap.yaml` | every word | every word after power-on, core reset and ADC reset, both builds | `make test-top_reset_values` |
| Acquisition metric at 10 kHz against sin(pi f T L)/(L sin(pi f T)) | within 0.5 dB | -1.691 dB against -1.691 dB | `make test-acq_metric` |
| Half-symbol timing detector, unit level | bias at most 0.02 symbol with a -6 dB path at 1.5 symbols, slope within 5% of 1, noise as the formula | bias 0.00003 symbol, slope 1.0043, noise 0.00243 and 0.00767 symbol at 20 and 10 dB against 0.00246 and 0.00777 | `make test-trk_ted` |
| Correlator search occupancy at L = 511 | about 44% | 41.5% | `make test-acq_fh945` |
| Long-echo scan, FH420 and FH945 | within the 21,400-cycle budget | 9,956 and 13,189 cycles per head | `make test-echo_fh420_250`, `make test-echo_fh945_800` |
| Two antennas at 25 and 15 dB, equalizer alone | at least the better antenna | 25.36 dB against 24.94 dB | `make test-eq_large` |
| Output stall with nothing lost, small build | 0.9 frame | 0.9 frame none lost; 1.6 frames, one frame dropped and counted | `make test-top_stall` |
| Fading statistics at 10, 50 and 100 Hz (J0 within 0.03, Rayleigh KS within 0.02) | | 0.0098, 0.0040, 0.0027, KS 0.0105 | `make test-model_fading` |
| IQ image rejection, 3% and 3 degrees | | 30.4 dB before, 80.5 dB after | `make test-fe_iq` |
| Resampler chain SNR on a 0.9 MHz tone | | 72 dB | `make test-rsmp_tone` |
| Whole-block setup slack before placement, large build (units' netlists linked) | met at 384 MHz | 530.7 ps at WC, 1,209.3 ps at BC; hold 1.4 ps at BC; none unconstrained (small build not run) | `make synth-hfs_top` |
| Layout of `hfs_fe`, both clocks | routed, DRC clean, setup and hold met at WC and BC | setup 1,072.4 ps (WC), hold 23.1 ps (BC), 0 DRC, 19,139 cells (the other units not laid out) | `make pnr-hfs_fe` |
| Planted faults | every survivor killed by a test or proved equivalent, at most 2 waived | 31 of 35 counted rows killed, M17 and M21 proved equivalent, M20 and M28 waived, none surviving | `make mutants` |
| Line and branch coverage per unit | at least 90% | 87.0 to 100% over 47 unit-test runs (tracking blocks and acquisition, equalizer and scheduler branches below 90%), top-level runs not measured (fails) | `make coverage` |


## Known issues

Failing tests, kept in the suite and listed with their figures in
`dv/known_failures.txt`:

- `top_echo_guard`: MER 5.054 dB (FH420, echo at 300) and 5.710 dB (FH945,
  echo at 800) below the double model with the true channel (limit 0.25 dB);
  the noise variance now comes from the window residual and reads 1.3 to 1.5
  times the true noise, but one far-slot measurement per head is only about 18
  dB clean because the main path's body fills its window, so settled frames
  stay 0.6 to 3 dB low.
- `top_rotating`: FH945 seed 240: the pre-lock timing loop steps the wrong way
  from its first reports (the half-symbol alignment takes the error from
  -0.217 to +0.283 symbol and the next step to -0.453), the timing integral
  sits at +117 ppm against the 50 ppm stimulus at lock and the locked carrier
  residual runs 409 to 716 Hz, so its one delivered frame matches nothing (1
  of 116 FH945 frames wrong); FH945 20 of 20 and FH420 19 of 20 seeds within
  12 frames, none of 111 FH420 frames wrong; the heads are placed and
  identified right.
- `top_fading`: three paths, 25 dB, 50 frames: lock held and no frame lost,
  but MER 0.900, 1.444 and 0.861 dB below the double model at 100 Hz (seeds
  221 to 223) and 0.808 dB at 50 Hz (seed 225), 0.061 dB at 10 Hz (seed 224),
  limit 0.25 dB; with the drift reports and the loop narrowing off at reset
  (their defaults) the fine carrier loop follows the Rayleigh phase of the
  reference path; with both on, the 100 and 50 Hz seeds read 0.308 to 0.794 dB
  on an earlier tree, because the drift phase sums every lag, noise-only lags
  and deep fades included.
- `top_mer_sco50_t00`: MER 0.326 dB below the double model at 50 ppm and 0
  symbol (limit 0.25 dB); before lock a search update lands about a frame
  after its peak, so the drift in between pushes the offset past half a
  symbol, the reference lag moves by one and the fractional reading misses the
  whole symbol.
- `top_mer_sco100_t00`: MER 0.468 dB below the double model at 100 ppm and 0
  symbol (limit 0.25 dB); the timing integral is short at lock, for the same
  pre-lock cause as at 50 ppm.
- `top_mer_sco100_t25`: MER 0.486 dB below the double model at 100 ppm and a
  quarter symbol (limit 0.25 dB); the timing integral is short at lock, for
  the same pre-lock cause as at 50 ppm.
- `top_mer_sco100_t50`: MER 0.516 dB below the double model at 100 ppm and
  half a symbol (limit 0.25 dB); the timing integral is short at lock, for the
  same pre-lock cause as at 50 ppm.
- `top_mer_scom100_t50`: MER 0.558 dB below the double model at -100 ppm and
  half a symbol (limit 0.25 dB); the timing integral is short at lock, for the
  same pre-lock cause as at +50 and +100 ppm.
- `top_echo_fh420_170`: MER 2.394 dB below the true-channel double model, -6
  dB echo at 170 symbols (limit 0.25 dB); the circular tap keeps only (G - m -
  p)/L of the echo's amplitude (0.90 here) and the rescaling by L/(G - m - p)
  is not built.
- `top_echo_fh420_250`: MER 5.299 dB below the true-channel double model, echo
  at 250 (limit 0.25 dB); the loss is spread over all 8 frames; by a
  calculation, not a measurement, one far-slot measurement per head is only
  about 18 dB clean because the main path's body fills its window.
- `top_echo_fh420_350`: MER 5.949 dB below the true-channel double model, echo
  at 350 (limit 0.25 dB); as top_echo_fh420_250.
- `top_echo_fh420_410`: MER 13.080 dB below the true-channel double model,
  echo at 410 (limit 0.25 dB); past G - m - 16 no clean window sample is left,
  so the noise variance reads 60 to 150 times the true noise.
- `top_echo_fh945_450`: MER 1.379 dB below the true-channel double model, echo
  at 450 (limit 0.25 dB); as top_echo_fh420_170 (circular tap 0.93 of the
  echo).
- `top_echo_fh945_600`: MER 6.731 dB below the true-channel double model, echo
  at 600 (limit 0.25 dB); as top_echo_fh420_250.
- `top_echo_fh945_900`: MER 5.806 dB below the true-channel double model, echo
  at 900 (limit 0.25 dB); as top_echo_fh420_250, and past G - m - 16 the noise
  variance comes from no clean window sample.
- `top_span_clean`: the run locks 1,800 Hz off at frame 5.36 with the alias
  check off, the alias exit rule drops it (one false lock, one loss), but the
  relock at frame 13.34 is again 1,800 Hz off and stays there for the
  remaining heads (worst residual 1,794.8 Hz over 53 locked heads); no span
  warning is raised.
- `top_bittrue_echo`: every unit but acquisition matches the model bit for bit
  (channel estimate 360 values, PN removal, FFT, equalizer, stream and 4.17
  million connection values), but the acquisition checker does not model the
  hold of frame delivery until the long-echo scan has settled, so the first
  two locked events read 'not delivered' against the model's 'delivered' (2 of
  362 values).
- `top_bittrue_echo_large`: as top_bittrue_echo, large build.

Not built yet:

- A channel estimate that meets the MER target with an echo past the clean
  span. The far taps carry the echo at its true delay and the noise variance
  comes from the window residual, but one far-slot measurement per head is
  only about 18 dB clean (a calculation), a circular tap between the clean
  span and L - m is not rescaled by L/(G - m - p), and past G - m - 16 no
  clean window sample is left for the noise estimate (`top_echo_guard`, the
  echo sweep).
- A pre-lock timing loop that keeps its sign and its integral: before lock a
  search update lands about a frame after its peak, so at 50 and 100 ppm the
  drift in between pushes the offset past half a symbol and the reference lag
  moves by one (`top_mer_sco50_t00`, `top_mer_sco100_*`,
  `top_mer_scom100_t50`, `top_rotating` seed 240). Two attempts at stepping
  the drift away made the figure worse and were not kept.
- A carrier loop for fading. The drift reports and the narrowed locked loop
  are built and tested bit for bit, but stay off at reset, because with them
  on the 100 Hz seeds still read 0.31 to 0.74 dB (`top_fading`). Summing the
  drift over the retained lags only is the next step.
- Line and branch coverage of at least 90% in every unit, and the top-level
  runs in `make coverage`. The last measurement (47 unit-test runs) reads
  87.0 to 100%, and 193 unreached points have no reason yet, so
  `make coverage` fails.
- `make pnr` for every unit but `hfs_fe`, the sub-unit layouts of the units
  past about 40,000 cells, the post-route hold check of the 1.4 to 2.1 ps
  paths into macro pins in `hfs_corr`, `hfs_sched` and `hfs_regs`, and the
  small build's whole-block timing. None of these was run.
- The gate-level reset check passes for `hfs_fe` only. `gate-sched` finds
  `m_axis_tdata`, `m_axis_tuser` and `fft_scr_rdata` unknown while nothing is
  valid (the output-stage registers have no reset and the scratch read data
  goes straight to the port), `gate-eq` was run for 25 cycles before the fix
  of the equalizer's output word and not since, and `gate-trk` did not finish.

Weaknesses found and left:

- `hfs_acq` keeps 200.8 ps of setup slack before placement and `hfs_trk`
  285.8 ps, below the 300 ps margin the team keeps for wire load and skew
  (`make synth-hfs_acq`, `make synth-hfs_trk`). In `hfs_acq` the correlator
  value drives the squarer of its own metric without a register.
- The acquisition checker of the chain does not model the hold of frame
  delivery until the long-echo scan has settled (`top_bittrue_echo`).
- The drift reports are compared at the tracking end only, not against a
  model of the channel estimate, and a held report that misses its deadline
  can be logged against the wrong sequence number by the tracking probe.
- In `top_mode_change` the timing error reads -0.19 to -0.36 symbol in the
  locked frames 37 to 40 after the second commit; the test does not check it.
- A full tap list with an echo at G takes more than the 33,000 PN-removal
  cycles once the margin is above about 50 symbols.
- The three reader tables of the register block are RAMs with their enable
  held high, so they read every cycle.
- The correlator ring is 2,048 x 64 bits per antenna since it holds the
  off-time samples, twice its earlier macro area.
- `rtl/hfs_trk.sv` (about 930 lines of logic) and `rtl/hfs_chest_lane.sv`
  (about 870 lines) are past the 600-line split size.
- The matched filter takes a sample every 25 cycles against one every 25.40,
  a margin of 1.6%. Bunching far beyond the tested model could fill the FIFOs.
- The Farrow interpolator's own error reaches about 43 dB at the band edge
  against its 45 dB share (a NumPy calculation, not a test).
- The covergroup of PSLVERR causes classifies a write by its address range,
  so a write into an unmapped hole counts as that range's cause.
- The testbenches of `dv/acq`, `dv/sync` (with `tb_trk`) and `dv/echo` repeat
  their clock, reset and correlator-model code, the scheduler proof harness
  repeats the unit testbench's instantiation, and the lane of the channel
  estimate repeats its rotate and residual step counters.
- CI is slower than the 30 minutes asked of it: on a clean clone `.ci/run`
  took 55.5 minutes on this 8-core machine (`make test` about 47 of them,
  with 158 tests passing and the listed failures, then `make mutants` about
  9), while a layout shared the machine. The top-level models
  now compile in about 3 minutes of processor time each (about 10 before),
  but the new channel tests run up to 8 seeds each and `top_span_clean` alone
  simulates for about 15 minutes.
