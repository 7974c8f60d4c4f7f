Design review
=============

The plan was reviewed before design work by reviewers who had no part in it,
against the requirements alone. A second review of the plan followed, and the
designers added the faults they found while building the units. Each row gives
the failing case, its severity, the fix or the reason for none, and the test or
run that covers it. A test name is a make target (``make test-<name>``).

Review of the plan
------------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - The equalizer held both frame stores and the only channel buffer while it
       waited on TREADY, so a sink stall of 0.43 frame (FH420, large build)
       already dropped frame k+2.
     - serious
     - A one-frame output buffer after the equalizer frees the stores about
       3,800 cycles after it starts. The interface document states the exact
       stall before the first drop.
     - sched_stall_09, sched_stall_16, sched_stall_edge, sched_stall_edge_over,
       top_stall
   * - DR-2
     - Every commit swapped the phase-table banks, so an unrelated commit after
       a table commit activated the stale table and lock never came back.
     - serious
     - Banks swap only when the staging bank was written since the last commit.
       The new staging bank is refilled from the active one, and the derived
       tables are rebuilt from the active bank.
     - regs_commit, top_table_quiet
   * - DR-3
     - The circular CIR window is clean only for paths up to G - L - m (165 - m
       at FH420). Paths beyond L - m alias, and only echoes beyond G were
       flagged, so an echo at 250 symbols corrupted every frame silently.
     - serious
     - The clean estimation span is stated with its margin, a path beyond it
       raises the span warning, and a path beyond G raises the long-echo flag.
     - chest_small, chest_large, chest_fh945, top_span_beyond (span warning),
       top_echo_beyond, top_irq_long_echo (long-echo flag), top_echo_guard
       (aliasing case)
   * - DR-4
     - On a main-path switch the fine offset mixed two paths' phases, and the
       mean of the CIRs of heads k and k+1 during the slew nulled carrier 1890.
     - serious
     - Switch hysteresis, the fine offset on one physical path in both heads, and
       every CIR carrying its boundary and re-indexed before it is combined.
     - acq_prepath, chest_small (boundary moves), top_switch (every move
       logged, lock held). No run compares the carriers bit for bit through
       the switch or holds the carrier to 3 Hz there.
   * - DR-5
     - At +375 kHz the D=10 estimate wraps to -381 kHz. The 756 kHz error is
       invisible to the D=50 stage and the fine loop, so code search never
       finds a peak and acquisition hangs.
     - serious
     - Code-search timeout back to the coarse stages, and both wrap candidates
       are tried near the wrap.
     - acq_wrap370, acq_wrap385, acq_timeout
   * - DR-6
     - With a pre-echo the first body samples arrive before t0 + G and were
       never stored, and head k+1's pre-echo inside the body end was not
       subtracted (about 1.1 dB MER lost for a -6 dB pre-echo at -20).
     - serious
     - The store runs from t0 + G - m to t0(k+1) + L - m, and PN removal and
       overlap-add cover the full lag range at both ends.
     - pnr_fh420, pnr_fh945, top_multipath_prepath
   * - DR-7
     - Combining weighted by H only lost to a single antenna when the two
       antennas' noise levels differed (25 and 15 dB SNR gave 20.7 dB).
     - serious
     - ``X = sum(H* Y / sigma^2) / (sum |H|^2 / sigma^2 + 1)``, CSI from
       ``sum |H|^2 / sigma^2``.
     - eq_large
   * - DR-8
     - The fine loop started only at lock, so the first locked frames carried
       the D=50 residual and 16 locked frames gave about 30 Hz RMS.
     - serious
     - Fine and timing loops run from the first code-search peaks.
     - trk_dpll, top_cfo
   * - DR-9
     - An ADC-only reset looked like an empty FIFO. A short one looked like a
       path switch, and frames spanning the gap were delivered.
     - serious
     - The FIFO flush marks a stream break. The core drops lock at once and
       discards frames in flight.
     - leaves_fifo, fe_reset, acq_break, sched_discard, top_reset_adc
   * - DR-10
     - A coarse peak is known only when its frame-length window closes, so a
       correction due a fixed offset after the head was skipped, and the
       12-frame budget was not counted.
     - minor
     - Corrections apply a fixed offset after their window closes. The budget
       is counted by stage.
     - acq_cfo200k, top_acq (lock time per seed; the stage times are not
       logged)
   * - DR-11
     - Before the timing loop settles, 50 ppm SCO moves the peak 0.21 symbol per
       frame, so a slip read off by one could hit a wrong unique entry.
     - minor
     - The slip is formed from fractional peak positions with the drift
       removed, and confirmation catches the rest.
     - acq_rotate, top_rotating, top_bittrue_rotating
   * - DR-12
     - A commit while unlocked, or at a boundary while a stalled frame was being
       equalized, split a frame between two configurations.
     - minor
     - Each frame's jobs carry a configuration snapshot taken at its head.
     - sched_own, top_stall_commit (carriers equal to the equalizer's words,
       CSI level of each configuration; no model run of the old
       configuration)
   * - DR-13
     - Derived tables and a 40-bit CIR-average word broke the 4,096-bit and
       39-bit macro limits, and the twiddle table had no macro.
     - minor
     - Derived tables packed into one macro, CIR average rows of 36 bits,
       twiddles and reciprocal seeds as constant tables in logic.
     - make synth memory report
   * - DR-14
     - The exact bias term sum c carries as much noise as a tap, which doubles
       the noise on every retained tap.
     - minor
     - The bias is estimated from the retained taps.
     - chest_small, chest_large, chest_fh945 (bit for bit against the model,
       whose bias follows the retained taps; the tap error against the
       double model is not measured)
   * - DR-15
     - The boundary invariant allows one sample per frame while the boundary
       slews in symbols.
     - minor
     - That sample is one step of the 7.56 MS/s symbol index.
     - Boundary monitor in the top-level tests
   * - DR-16
     - The matched filter folds over 25 cycles against 25.40 on average, and
       FIFO jitter can bunch samples.
     - minor
     - A two-entry skid at the filter input, with bunched samples waiting in
       the resampler's sample ring.
     - rsmp_random, rsmp_reset

Second review of the plan
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-17
     - FH420, m = 40, paths at 0 and +100. The first path fades, the later one
       becomes the main path, and a boundary that slews toward the strongest
       path leaves the first path at lag -41, where it aliases to +214 and its
       first body samples are no longer stored.
     - serious
     - The boundary follows the earliest significant path, never the
       strongest. A late slew stops at half the margin beyond the earliest path
       seen since lock, and confirmation places the boundary on the earliest
       path. The strongest path serves only as phase and timing reference.
     - acq_prepath (static paths), top_prepath_fade (the first path fading)
   * - DR-18
     - A D=50 residual with 70 of 255 products taken from body data reads a
       1,000 Hz residual as -800 Hz, outside the +/-900 Hz fine range, and the
       carrier loop settles 1,800 Hz off with lock held.
     - serious
     - Two single-lag search correlations per head, at t0 and t0 + L, give a
       phase over the repeated chips. It is summed over a programmed number of
       heads, and only whole multiples of the frame rate are corrected. The
       return to the coarse stages on a low MER is not built.
     - acq_alias_0db
   * - DR-19
     - FH420, m = 20, a -6 dB echo at 300 symbols lies inside the guard but
       beyond L - m. The circular correlation puts it at lag 45, PN removal
       subtracts it at the wrong place and the store misses its tail.
     - serious
     - The rule is specified: each tap takes its true delay from the linear
       correlation of the long-echo scan, and PN removal, overlap-add and the
       store extend to G (the store is sized for it), as built for DR-55.
       Such a channel raises the span warning.
     - chest_small (span warning), top_bittrue_echo, top_echo_guard (noise
       variance still a known failure, DR-73)
   * - DR-20
     - Software stages configuration A and requests a commit, then stages B
       while the commit waits for the boundary. Whether A is activated intact
       or with half of B, and whether a table write during the bank refill is
       lost, was left open.
     - serious
     - From the commit request until the bank swap and refill finish, the
       shadow set, the staging bank and the commit register are frozen. Writes
       in that time are answered with PSLVERR, and a commit-busy status bit
       shows the freeze. A commit pending when lock is lost applies at once.
     - regs_commit, regs_map

Found while building the units
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-21
     - A symmetric 129-tap filter needs 65 pre-added products per component and
       sample, and one multiplier over the 25-cycle fold gives only 25.
     - serious
     - Three pre-add and multiply lanes per component, a 22-cycle fold started
       every 25 cycles.
     - rsmp_random
   * - DR-22
     - A phase step counted in input samples spans one sample, but half a
       symbol is 2.01 input samples, so the half-symbol step could not be
       expressed.
     - minor
     - The step is counted in 2-sps samples.
     - rsmp_tone, rsmp_random
   * - DR-23
     - The first FFT pass cannot see the input range, so every unused bit of
       input range costs about 6 dB of SQNR (53 to 59 dB on a small input).
     - serious
     - A headroom field in the FFT request declares the unused bits.
     - fft_sqnr, fft_bittrue
   * - DR-24
     - The twiddle table became one 36,864-bit ROM, over the flow's 4,096-bit
       limit, with the address register folded into it.
     - serious
     - Thirty blocks of 1,152 bits behind one more register stage.
     - make synth (hfs_fft)
   * - DR-25
     - After a few heads of averaging the noise floor fell below the
       m-sequence bias, so 10 to 20 noise taps per head passed the threshold
       (about 0.4 dB MER at 25 dB).
     - serious
     - The candidate test uses the tap power with the off-window mean removed.
     - chest_small, chest_large, chest_fh945, model_chain
   * - DR-26
     - A CIR pass cut short by a correlator flush used up the boundary moves
       and the discard, so the next average was indexed wrongly.
     - minor
     - Moves, discard and mode are taken only when a pass completes.
     - chest_small
   * - DR-27
     - Stage shifts of the CORDIC and the DC loop sat in packed arrays, so the
       arithmetic shift was logical and negative values went wrong.
     - serious
     - Unpacked stage arrays.
     - leaves_cordic, fe_dc, fe_bittrue
   * - DR-28
     - A reset of one FIFO side moves its gray pointer in many bits at once,
       and the other side can capture a mix of old and new bits.
     - serious
     - A four-phase flush handshake. Control crosses in two flops and pointers
       in four, so each side stops using the other's pointer first.
     - leaves_fifo_jitter, fe_reset, formal_fifo_flush (PDR, unbounded)
   * - DR-29
     - Correlator blocks started before their newest sample was in the ring,
       after a change of delay or pass, and read stale entries.
     - serious
     - The block extent is computed first and readiness tested two cycles
       later.
     - corr_vectors, corr_vectors_two
   * - DR-30
     - The timing error was formed from the powers one lag either side of the
       peak, which for a Nyquist pulse have no first-order term, so the
       sampling phase wandered.
     - serious
     - The error is Re(conj(R0) (R+1 - R-1)).
     - trk_dpll, acq_cfo0, top_mer, top_cfo
   * - DR-31
     - With register reset values the coarse stage ran with a delay of 0, and
       the correlator's range assertion fired after a core reset.
     - serious
     - The acquisition unit holds in its settle state until the configuration
       can run.
     - acq_unconfigured, top_reset_core
   * - DR-32
     - After a relock, a head with index k+1 but frames later was paired with
       frame k, which was then delivered corrupt. A head without CIRs held a
       store forever.
     - serious
     - Head k+1 is accepted only at a distance of d in {-1, 0, +1}, otherwise
       frame k is abandoned. A frame without CIRs is abandoned two heads later
       with a deadline-miss pulse.
     - sched_relock, sched_gap, sched_cir_missing
   * - DR-33
     - A head-mode commit is not taken by the acquisition unit, so no frame
       event carries the discard mark and frames in flight would run PN removal
       with the new table.
     - serious
     - The acquisition unit takes the commit pulse, discards the frames in
       flight and restarts code search (DR-44).
     - acq_mode_commit, sched_mode_discard, top_mode_change
   * - DR-34
     - The acquisition unit's CIR request offset ran from the configuration
       inputs through a 32-bit add to its request port in one cycle, 264 ps
       short at the slow corner.
     - serious
     - The request offsets are registered.
     - make synth (hfs_acq)

Accuracy, head phases, channels and the large build
---------------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-35
     - White noise over the whole ADC band aliases through the cubic Farrow
       onto the signal band, which adds 1.66 dB of in-band noise and cost 1.5
       dB of MER at 25 dB.
     - serious
     - An 11-tap half-band anti-alias filter at the input rate ahead of the
       Farrow.
     - rsmp_random, rsmp_tone, top_mer
   * - DR-36
     - The loops had not settled at lock, so the first locked frames carried
       -0.13 symbol and up to 19 Hz.
     - serious
     - Both loops run at full gain until they settle. The first timing update
       only aligns the phase, which is the one-time half-symbol step before
       lock.
     - top_mer, top_cfo, top_mer_sco0_t00 to top_mer_sco100_t50,
       top_mer_scom100_t50
   * - DR-37
     - Code-search peaks measured before a loop's previous update had reached
       the symbols were used again, so the full-gain loops rang by 0.45 symbol.
     - serious
     - A loop uses only peaks measured after its last update applied.
     - acq_alias_0db, top_mer_sco100_t50
   * - DR-38
     - The confirmation head reports no early and late values, and a timing
       step moves the sampling instants without the carrier phase, so at 50 and
       100 ppm the loops settle only in the third locked frame.
     - serious
     - Early and late values in the confirmation report (DR-69), and a
       carrier phase step with each timing step (DR-70).
     - top_mer_sco50_t25, top_mer_sco50_t50; top_mer_sco50_t00 and the
       top_mer_sco100 cases stay known failures (DR-71)
   * - DR-39
     - The symbol-spaced early-late detector reads the skirt of a second path,
       a bias of 0.144 symbol for a -6 dB path at 1.5 symbols.
     - moderate
     - Early and late correlations half a symbol either side, from the
       two-samples-per-symbol stream during the head.
     - trk_ted
   * - DR-40
     - With a rotating head whose shift puts 2b beyond G, the base-sequence
       peak lies L before t0 + b and confirmation always missed.
     - serious
     - The peak offset is b or b - L, whichever window overlaps more head
       chips.
     - acq_rotate
   * - DR-41
     - The drift learned across the half-symbol step before lock spoiled every
       later slip lookup.
     - serious
     - A miss with a nonzero drift is looked up again with drift 0.
     - acq_ambiguous
   * - DR-42
     - With rotating heads the D = 50 window reached into the body, and the
       frame-rate alias check assumed a shift of 0.
     - serious
     - The alias windows sit at t0 + b on heads with b + 32 <= G - L.
     - acq_rotate, top_rotating
   * - DR-43
     - With the alias resolution off, a lock 1,800 Hz off was never left.
     - serious
     - The MER rule (ACQ_MER) drops such a lock to the coarse stages, counts it
       and raises FALSE_LOCK. At the top level a lock exactly one frame rate
       off shifts the body by one carrier with clean decisions, so the MER
       estimate reads 16.8 dB at 20 dB and the rule does not fire. The alias
       exit rule leaves that lock (DR-80).
     - acq_false_lock, top_false_lock
   * - DR-44
     - A head-mode commit changed the configuration and the table answer under
       a waiting correlator request, and frames of the old mode stayed in
       flight.
     - serious
     - The waiting request is held until it is taken or flushed, code search
       restarts on the registered commit pulse, and the scheduler counts each
       discarded frame.
     - acq_mode_commit, sched_mode_discard, top_mode_change
   * - DR-45
     - With the registered table read, a request issued in the cycle the phase
       changed carried the previous head's state.
     - serious
     - Requests wait until the table index has been steady for the read
       latency.
     - acq_rotate, acq_ambiguous, acq_ident_fail
   * - DR-46
     - Frames locked before the alias check has measured its heads are
       delivered 1,800 Hz off (FH420, seed 201, frame 0 at -3.2 dB).
     - serious
     - Frame events of a new lock carry neither the locked nor the discard bit
       until the alias check has sent its last report, so no frame starts
       before it. The confirming head is measured first.
     - acq_rotate, acq_alias_sides, top_rotating
   * - DR-47
     - With an ambiguous phase table the alias check moved a correct lock 1,800
       Hz off after the fourth locked head.
     - serious
     - The check took only the window one sequence length after the base
       window, which repeats as few as 32 chips of a head with a large offset.
       Each head now uses the early or late side, whichever repeats more (at
       least 83 chips at FH420).
     - acq_alias_sides, top_table_ambiguous
   * - DR-48
     - The phase-table banks and derived tables sat in flops behind 256- and
       511-way multiplexers, and hfs_regs took 19,044 um2.
     - moderate
     - RAMs with a read latency of one cycle, readers adapted. hfs_regs took
       11,772 um2 after the change (today's figure is in Synthesis, timing and
       layout).
     - regs_tables, regs_commit, synth-hfs_regs
   * - DR-49
     - APB reads of a table page compete with the commit sequencer for the bank
       RAM's read port.
     - serious
     - The read in the APB setup cycle has priority, and the sequencer waits
       one cycle, which adds one cycle of BUSY per read.
     - regs_table_reads
   * - DR-50
     - Table RAMs are not reset, so pages would show stale words after a core
       reset.
     - moderate
     - Per-entry flags, reset to 0, mask the RAM words.
     - regs_reset
   * - DR-51
     - TREADY reached the scheduler's event outputs combinationally.
     - moderate
     - The events are registered.
     - sched tests, top_stall. The registered events were read in the RTL,
       and no timing run queries a path from TREADY.
   * - DR-52
     - The resampler's rate register reset to 0, and the MER status was
       undefined until the first equalized frame.
     - serious
     - The rate register resets to the nominal rate and the equalizer's
       response is reset.
     - regs_reset, eq_small, eq_large, top_reset_values
   * - DR-53
     - The large build counted one FIFO flush twice, because the antennas
       finish their handshakes in different cycles.
     - minor
     - One pulse once every antenna is through.
     - top_reset_adc_large
   * - DR-54
     - An echo at 400 symbols at FH420 (m = 20) puts no chips in the CIR
       window, and the long-echo flag was tied to 0.
     - serious
     - The long-echo scan raises the span warning and the long-echo flag.
     - echo_fh420_250, echo_fh420_400, echo_fh945_800, echo_fh420_beyond,
       top_echo_beyond
   * - DR-55
     - Taps of an echo between L - m and G keep their aliased delay (an echo at
       300 appears at 45 with 0.39 of its amplitude).
     - serious
     - Four far slots per antenna average a one-lag linear correlation at each
       published delay and send the tap at its true delay in place of its
       circular image. PN removal reads both heads' taps first and reaches the
       latest of them.
     - chest_small, chest_large, chest_fh945, echo_fh420_250, echo_fh420_400,
       echo_fh945_800, pnr_fh420, pnr_fh945, top_bittrue_echo
   * - DR-56
     - After a long common fade the first coarse stage applies a correction
       measured on noise, and the carrier NCO walks one D = 10 period off, so
       the block does not reacquire.
     - serious
     - A coarse window whose peak is below 1/256 of its power sum restarts the
       stage and sends nothing, so a relock starts from the carrier word held
       at the loss.
     - acq_deep_fade, acq_fade_eight, top_fade_all
   * - DR-57
     - With the alias check at its reset value of 0, two of seven channel seeds
       locked 1,800 Hz off with no offset in the stimulus.
     - serious
     - The channel tests program two alias heads, as a user of the block
       must, and check every locked estimate against the stimulus.
     - top_echo_beyond, top_fade_all
   * - DR-58
     - The top level compared only the resampler, the FFT and the equalizer
       with the model.
     - moderate
     - Every unit is compared on its own recorded traffic, and both ends of
       every connection are compared.
     - top_bittrue
   * - DR-59
     - The front end's configuration in force in the ADC domain cannot be seen
       at the ports.
     - minor
     - The specification names cfg_adc as the probe point.
     - top_bittrue
   * - DR-60
     - Two antennas on their own channels at 25 and 15 dB combine 2.4 dB below
       the better antenna alone at the top level.
     - serious
     - The equalizer matched the double-precision MMSE of its own recorded
       inputs. The loss came from the loops at the first locked frame and from
       the AGC ripple inside each frame (DR-67).
     - top_large_mrc, top_mer_large
   * - DR-61
     - The AGC word drifts 34.3 codes from the ideal code after a -20 dB tuner
       step.
     - minor
     - The straight-line log2 of the detector read up to 0.26 dB low in
       mid-octave. A 64-entry correction table fixes it (DR-67 covers the
       wander).
     - fe_agc, fe_bittrue, top_frontend, top_frontend_large
   * - DR-62
     - The span warning and long-echo interrupts are not raised in the top-
       level interrupt tests.
     - serious
     - The span test ran with the scan off, and the echo's circular image lies
       inside the clean span, so the test now enables the scan. The echo at
       500 fell in a band the scan did not cover (490 to 744 at FH420), so a
       third scan rank was added.
     - top_irq_span, top_irq_long_echo, echo_fh420_500
   * - DR-63
     - The configuration, the commit pulse, the MER input and the coarse result
       reached the correlator flush in one cycle, 242 ps short.
     - serious
     - All of them are registered.
     - synth-hfs_acq
   * - DR-64
     - The tracking unit's worst stage, a barrel shift and two 32-bit adds,
       kept only 130 ps of slack.
     - moderate
     - The stage is split over three states and the gain shifts are registered.
     - synth-hfs_trk
   * - DR-65
     - The double model could not place a path beyond the clean span either, so
       it could not set the target for long echoes.
     - moderate
     - The double model can equalize with the true channel of the run.
     - model_fading, top_echo_guard
   * - DR-66
     - A job accepted in the response cycle of the previous FFT job took its
       first-pass headroom from that job's last write, so pass 2 shifted one
       bit too far (8,568 values on the large build).
     - serious
     - The bound pipeline is flushed at every pass start.
     - fft_job, top_bittrue_large
   * - DR-67
     - The AGC changed its word 50 to 60 times per frame, a ripple 37 to 45 dB
       below the carriers inside the body and a level step against the two-
       head channel estimate.
     - moderate
     - After acquiring, the loop settles for 16 blocks and then takes one step
       per 16 blocks from their mean error. A 3 dB error still reacquires at
       once.
     - fe_agc, fe_bittrue, top_frontend, top_mer_large, top_large_mrc,
       top_multipath
   * - DR-68
     - The carrier pair that spans the previous carrier update measured a
       time-weighted mix of the old and new word, so up to 40% of the coarse
       residual came back after lock.
     - serious
     - The pair phase puts back the share of the word in force before the
       latest update.
     - trk_dpll, top_mer_scoS_tT, top_fh945
   * - DR-69
     - The confirmation head carried no timing measurement, so the timing loop
       settled only in the third locked frame.
     - serious
     - The tracking windows keep the powers of the lags next to the strongest
       one, and the confirmation report carries them.
     - acq_rotate, top_mer_scoS_tT
   * - DR-70
     - A timing step moved the sampling instant without turning the derotation
       phase, which a carrier offset turns into a phase step.
     - moderate
     - Every timing step also turns the carrier NCO phase by the offset times
       the step.
     - rsmp_tone, top_cfo
   * - DR-71
     - At 100 ppm the timing integral is still about 15% short at lock,
       because the drift between a measured head and its update is not stepped
       away.
     - moderate
     - Open. A deadbeat integral gain fixed 0 ppm and half a symbol but made
       100 ppm worse, because the step clip sits at half a symbol.
     - top_mer_sco100_t00, top_mer_sco100_t25, top_mer_sco100_t50,
       top_mer_sco50_t00, top_mer_scom100_t50 (known failures)
   * - DR-72
     - In fading the fine carrier loop follows the Rayleigh phase of its
       reference path, and its word swings by up to 386 Hz with no offset.
     - serious
     - Open. Drift reports over every lag and both antennas and a narrowed
       locked loop are built, but stay off at reset, because with them on the
       100 Hz seeds still read 0.30 to 0.86 dB.
     - top_fading (known failure)
   * - DR-73
     - An echo past L - m fills the off-window lags with its previous body and
       partial head, so the noise variance reads about 50 times too high and
       MMSE shrinks the carriers.
     - serious
     - Open. The far taps are right, but the noise estimate must leave out the
       far echo's interference.
     - top_echo_guard, top_echo_guard_long, top_echo_fh420_250,
       top_echo_fh420_350, top_echo_fh420_410, top_echo_fh945_600,
       top_echo_fh945_900 (known failures)
   * - DR-74
     - The frame-rate alias report of a head could miss its deadline behind
       the CIR pass, and a second carrier update then arrived while one was
       pending in the NCO.
     - serious
     - The alias windows are issued ahead of the CIR, and each report is sent
       once the last symbol of its window has been received.
     - acq_alias_sides, top_rotating
   * - DR-75
     - The frame store and channel buffer between units were not compared on
       the running chain, and neither were the far slots of a long echo.
     - moderate
     - The link checker compares the store rows with the body transform inputs
       and the transform outputs with the equalizer inputs, and a chain run
       with a -6 dB echo at 300 symbols compares the far slots.
     - top_bittrue, top_bittrue_large, top_bittrue_echo
   * - DR-76
     - The acquisition probe compared the spacing of locked heads across a
       loss of lock, although a relock may continue the frame index at any
       distance.
     - minor
     - Testbench fix. A loss of lock starts a new row of locked heads.
     - top_registers, top_registers_large
   * - DR-77
     - With 64 taps in both heads and an echo at 800 at FH945, PN removal
       takes 34,907 cycles against its 33,000-cycle budget.
     - moderate
     - Block writes overlap the next block's taps (27,282 cycles at an echo
       of 800). With an echo at G a full tap list still needs a margin of at
       most 54, so the register block refuses a larger margin with PSLVERR.
     - pnr_fh945_full, pnr_fh945_margin54, pnr_fh420_margin63, regs_map,
       top_occupancy_worst, top_occupancy_worst_scan
   * - DR-78
     - FH945 seed 240 of the rotating-head test: the carrier and timing loops
       run away after lock (residual 404 to 1,205 Hz, timing errors up to 0.49
       symbol).
     - serious
     - The identification read the first search pair's slip on its rounding
       edge and took the neighbouring table entry, and the confirmation passed
       on a partial overlap. The halfway rule of DR-82 refuses such a reading.
     - top_rotating, top_bittrue_rotating, top_rotating_long
   * - DR-79
     - A -6 dB echo at 300 symbols (FH420) lost about 5 dB of MER against
       the true channel, and the MER target compared it with a double model
       that used the true channel, so the test measured the estimator rather
       than the datapath. Every far slot was also thrown away by the discard
       of the first delivered event, and a circular tap past the clean span
       kept only (G - m - p)/L of its amplitude.
     - serious
     - The double model follows the long-echo path of the specification in
       double precision and every delivered frame is held to 0.25 dB against
       it, with the noise variance at most twice the true one. Circular taps
       past the span are scaled by L/(G - m - p), far slots survive the
       discard and are averaged over the aligned heads, a lag past the span
       is kept only above four times the threshold, and a late echo holds the
       last clean residual variance. The noise variance still misses its
       factor of two in seven of nine echo cases (known failures).
     - top_echo_guard, top_echo_guard_long, top_echo_fh420_170 to 410,
       top_echo_fh945_450 to 900, top_bittrue_echo, top_bittrue_echo_large,
       chest_small, model_chain
   * - DR-80
     - After a relock on the frame-rate alias was dropped by the alias exit
       rule, the held carrier was the aliased one, so the relock landed 1,800
       Hz off again and the rule did not fire a second time.
     - serious
     - The exit's last alias report moves the held carrier by the frame-rate
       multiple read, code search relocks on that word, and the rule stays
       armed on every later lock.
     - top_span_clean, top_false_lock, top_alias_twice, acq_alias_exit,
       acq_alias_twice
   * - DR-81
     - After a head-mode commit the code search restarts without a coarse
       measurement, so the timing loop kept its settled gains at the relock
       and swung for about six frames (MER 0.967 dB low after the third
       commit).
     - moderate
     - A peak report without a pair restarts the timing settling and is
       measured as the aligning step, with the integral left alone.
     - top_mode_change
   * - DR-82
     - At FH945 with 50 ppm the first search pair read a slip exactly halfway
       between 387 and 388 and rounded to 388. The entry before the true one
       was taken, its own-phase confirmation passed on the window that
       overlaps the true head one lag away, and the lock walked one lag per
       head, so every delivered frame was wrong.
     - serious
     - A reading exactly halfway between two slips is a failed lookup and
       keeps its drift. A reading pushed past the halfway point by drift and
       estimator error is still accepted (listed as a weakness).
     - top_rotating, top_rotating_long, top_bittrue_rotating, acq_rotate,
       acq_ambiguous
   * - DR-83
     - An alias exit did not count toward the re-acquisition limit, so a
       channel that biases the alias reading could cycle through lock, exit
       and relock without a coarse stage.
     - moderate
     - Every alias exit counts toward the limit, and the exit that reaches
       it goes back to the first coarse stage after its carrier move.
     - top_alias_limit, acq_alias_limit, acq_alias_twice
   * - DR-84
     - On the third alias exit in a row the tracking unit summed the check
       onto the spans and count left by the two earlier checks, because only
       the phase sum was cleared and a report taken under the NCO hold was
       dropped. The count wrapped, the frame-rate multiple read 0, the word
       stayed 1,800 Hz off, and a relock on the alias delivered a frame of
       other data.
     - serious
     - The closing alias report clears every sum, the sums stay clear under
       the hold, the count is 4 bits, and a late alias move applies at the
       soonest symbol instead of being skipped.
     - top_alias_limit, trk_hold
   * - DR-85
     - The PN-removal netlist left its response fields, the tap and table read
       indices and part of the memory write data unknown after reset, because
       the job fields had no reset and a lane without a hit read a chip bit
       that was never written.
     - minor
     - The job fields and the response are reset, and a lane reads its chip
       only when it has a hit.
     - gate-pnr, pnr_fh420
   * - DR-86
     - With the blind IQ correction on and no carrier offset, the weight
       settled on an image of the frame head's own second moment, because
       the BPSK head is real and so not proper. A clean FH420 signal lost
       5.4 dB of MER.
     - serious
     - The update is held from reset until lock and, once locked, over every
       frame head with at least 7 symbols of margin either side, by a level
       that the core builds from the frame events and the ADC side takes
       through a synchronizer. After its first 16,384 updates the loop steps
       at a quarter of the rate.
     - top_mer_iq, top_mer_iq_imbalance, fe_iq_hold, fe_bittrue,
       top_bittrue_iq
   * - DR-87
     - A closing alias report that arrived while the head's drift update was
       still waiting in the carrier NCO sent its move at once, so the NCO
       replaced the waiting update against its one-update rule.
     - moderate
     - The move is held until the waiting update has applied and then goes
       out for the soonest index after it, with a word that includes the
       waiting update. A drift report that meets a waiting move yields no
       update.
     - top_alias_drift, trk_alias_wait
   * - DR-88
     - The PN-removal netlist still let the lane and partner words and the
       tap sums reach the memory write data unknown, because those words had
       no reset and a tap sum bit fed back into itself through its own
       inverse.
     - minor
     - The lane and partner words and the tap sums are reset.
     - gate-pnr
   * - DR-89
     - The MER false-lock rule compared its low-report count plus one in the
       count's own 8 bits, so a count saturated at 255 read as zero, and a
       rule turned on after 255 low reports never dropped the lock.
     - moderate
     - The compare is made in 9 bits.
     - acq_mer_saturate, acq_mer_rule_on
   * - DR-90
     - The long-echo scan left its wait state only on the one-cycle end of
       the last rank's chunk. With three far measurements that pulse came
       while the third request still waited, and the scan stopped for good.
     - serious
     - The chunk end is held until the head is taken.
     - echo_fh420_three, echo_fh420_many
   * - DR-91
     - The channel estimate restarted its average only on the first head
       after reset, a discard or a change of mode or margin. A loss of lock
       marks none of these, so a lock regained after five frames of noise went
       on averaging the noise-only heads, and its first four frames came out
       1.40 to 1.14 times too large with up to 43% wrong decisions.
     - serious
     - The acquisition's lock pulse reaches the channel estimate. The first
       head of every lock is not aligned, so it restarts the average, keeps no
       far slot and forgets the variance held for late echoes.
     - chest_relock, top_relock_scale
   * - DR-92
     - Both noise floors subtracted the square of a floored mean. With the
       average on, the m-sequence bias of about 17 LSB against about 32 LSB^2
       of noise let the floor fall to a third or to 0 on many heads, and a
       clean channel raised the span warning with 31 noise taps kept.
     - serious
     - The floor is formed from the exact sums, K Sp less the square of the
       sum over K^2, rounded half up, and the selection mean is rounded.
     - chest_clean_floor, top_floor_clean, top_floor_clean_scan
   * - DR-93
     - The frame-rate alias check closed after a fixed number of heads. On
       rotating heads whose longer repeat is as short as 83 chips, the summed
       reading of two heads crossed half the frame rate on a right lock, the
       carrier word moved by one frame rate and frames of random data were
       delivered until the exit rule left the lock.
     - serious
     - The check and the exit run close only on a set of heads whose summed
       reading is sure by the repeat-length rule of the acquisition section,
       or after 15 heads.
     - acq_alias_repeat, top_alias_rotating_large
   * - DR-94
     - In the macro build a RAM wrapper passed the tile's read data through,
       but the ASAP7 macro drives unknown read data after every edge without
       a read, so the reader tables and the PN states of code search and PN
       removal were undefined between index changes.
     - serious
     - The wrapper keeps the word of the last read and passes it on until the
       next read, and the macro models follow the platform's.
     - leaves_ram_macro_table, gate-regs
