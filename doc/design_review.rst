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
     - regs_commit
   * - DR-3
     - The circular CIR window is clean only for paths up to G - L - m (165 - m
       at FH420). Paths beyond L - m alias, and only echoes beyond G were
       flagged, so an echo at 250 symbols corrupted every frame silently.
     - serious
     - The clean estimation span is stated with its margin, a path beyond it
       raises the span warning, and a path beyond G raises the long-echo flag.
     - chest_small, chest_large, chest_fh945 (span warning). The long-echo scan
       and flag are not built yet.
   * - DR-4
     - On a main-path switch the fine offset mixed two paths' phases, and the
       mean of the CIRs of heads k and k+1 during the slew nulled carrier 1890.
     - serious
     - Switch hysteresis, the fine offset on one physical path in both heads, and
       every CIR carrying its boundary and re-indexed before it is combined.
     - acq_prepath, chest_small (boundary moves)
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
     - pnr_fh420, pnr_fh945
   * - DR-7
     - Combining weighted by H only lost to a single antenna when the two
       antennas' noise levels differed (25 and 15 dB SNR gave 20.7 dB).
     - serious
     - X = sum(H* Y / sigma^2) / (sum |H|^2 / sigma^2 + 1), CSI from
       sum |H|^2 / sigma^2.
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
     - acq_cfo200k, top_acq
   * - DR-11
     - Before the timing loop settles, 50 ppm SCO moves the peak 0.21 symbol per
       frame, so a slip read off by one could hit a wrong unique entry.
     - minor
     - The slip is formed from fractional peak positions with the drift
       removed, and confirmation catches the rest.
     - Not built yet (rotating heads).
   * - DR-12
     - A commit while unlocked, or at a boundary while a stalled frame was being
       equalized, split a frame between two configurations.
     - minor
     - Each frame's jobs carry a configuration snapshot taken at its head.
     - sched_own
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
     - chest_small, chest_large, chest_fh945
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
