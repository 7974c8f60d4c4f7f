Acquisition (hfs_acq)
=====================

``hfs_acq`` finds the frame heads in the symbol stream and keeps hold of them.
It drives every correlator request, decides on the responses, owns the frame
timer and issues the frame events. Frequency and timing measurements go to
``hfs_trk``, which alone writes the NCOs. The state machine runs from AGC
settle through the two coarse stages and code search to confirmation and
lock, and back to code search or the coarse stages when the heads are lost.

Ports
-----

================================== === ===============================================
port                               dir meaning
================================== === ===============================================
``clk``, ``rst_n``                 in  core clock, asynchronous active-low reset
``cfg``                            in  ``hfs_acq_cfg_t``
``sym_valid``, ``sym_meta``        in  symbol beats (index and stream break)
``corr_req_valid``, ``corr_req``   out correlator requests (``REQ_T``)
``corr_req_ready``                 in  the correlator takes the request
``corr_flush``                     out drops queued and running correlator work
``corr_rsp_valid``, ``corr_rsp``   in  correlator beats (``RSP_T``)
``corr_value``                     in  ``hfs_acc_t [CFG.antennas-1:0]``
``tbl_rd``                         out phase-table read port of ``hfs_regs``
``tbl_rsp``                        in  its combinational answer
``coarse_valid``, ``coarse``       out coarse measurement (``hfs_coarse_meas_t``)
``coarse_done``, ``coarse_result`` in  answer of ``hfs_trk`` (``hfs_coarse_result_t``)
``peak_valid``, ``peak``           out per-frame peak report (``hfs_peak_t``)
``frame_valid``, ``frame_event``   out frame events (``hfs_frame_event_t``)
``status``                         out ``hfs_acq_status_t``
``lock_gained``, ``lock_lost``     out one-cycle pulses
``boundary_move``                  out one-cycle pulse on every boundary move
================================== === ===============================================

Quantities
----------

``L = 2^degree - 1``, ``G = pre_len + L + post_len`` and the frame length is
``F = G + 3780``. ``n`` denotes the index of the latest symbol received.
Every lag decision uses the power of a correlator beat, summed over the
antennas after dropping eight bits of each component:

::

  P = sum_a ((re_a >>> 8)^2 + (im_a >>> 8)^2)        (34-bit unsigned)

where ``>>>`` is an arithmetic shift. With ``E`` the beat's window energy
and ``Eq = E >> 16``, the normalized test at ratio ``r`` (8 bits, units of
1/256) is

::

  pass(r) :  P * 256 >= r * ((Eq << degree) - Eq)

which is ``|R|^2 >= (r / 256) L E`` without a divide. A noiseless peak has
``|R|^2 = L E``, so ``r = 256`` is the ideal peak level and noise alone sits
near ``256 / L``. Ties between beats always go to the earlier lag.

Coarse stages
-------------

Stage 1 uses ``D = coarse_d1`` and stage 2 ``D = coarse_d2``. A stage
correlates windows of ``F`` consecutive lags with COARSE requests of 24 lags
(``lag_first = 0``, ``first`` stepping by 24, the last request of a window
shorter when ``F`` is not a multiple of 24). In each window the beat of
largest ``P`` is taken and its per-antenna values are added into the sum
``C`` (32-bit signed per component, over antennas and windows). After
``max(coarse_avg, 1)`` windows ``hfs_acq`` sends ``C``, ``D`` and the index
of the last sample the stage used (``last_idx = w + F - 1 + L - 1 + D`` for the
last window starting at ``w``) to ``hfs_trk``, which returns the angle of
``C`` and the index at which the correction applies.

The first window of a stage starts at the symbol index at which the previous
correction applies, or at ``n + 1`` when the stage is entered from settle or
restarted. If ``hfs_trk`` reports the correction as skipped the stage runs
again from ``n + 1``.

After stage 1 the angle ``theta1`` (16 bits, units of 2^-16 cycle of the
D-product phase) is compared with the wrap. It lies near the wrap when
``|theta1| >= 32768 - wrap_dist[15:0]``. In that case a second candidate is
kept: the estimate moved across the wrap, downward when ``theta1 > 0`` and
upward otherwise. The step is one full cycle of the stage-1 phase, which
is 756 kHz at ``D = 10`` and a multiple of both the stage-2 range and the
fine range, so stage 2 need not run again for it.

Code search
-----------

Windows of ``F`` lags are searched with SEARCH requests of 24 lags as above.
A beat is a candidate when ``pass(search_eta)`` holds and, once a peak has
been accepted since the search was entered, ``P * 4 >= Pavg`` as well. The
window peak is the candidate of largest ``P``. Its power ``P0``, the powers
``Pm`` and ``Pp`` of the beats just before and after it (0 where the
neighbour lies outside the window), its values, the values of the two
neighbours (``value_early`` and ``value_late`` of the report, 0 outside the
window) and its lag are kept, and at
the window close ``status.peak_r2 = P0`` and ``status.window_energy = E``
(both also follow the strongest lag of every confirmed or hit head).
The average follows every accepted peak:
``Pavg = Pavg + ((P0 - Pavg) >>> search_adapt_shift)`` (40-bit signed
arithmetic), starting from ``P0`` at the first one.

A window with a peak at position ``u`` (the symbol index ``first + lag`` of
its beat) is paired with the previous window when that one also had a peak
at ``u'`` and ``|u - u' - F| <= 2``. Every window with a peak sends a peak
report to ``hfs_trk`` (``pair`` set when paired, ``last_idx`` the last sample of
the window), so both loops run from the first pair of peaks. A paired peak
predicts the next head at ``t = u - ((L - s0) mod L) + F``, where ``s0`` is
the shift of phase-table entry 0, and moves to confirm.

``search_timeout`` windows (0 counts as 1) without moving to confirm are a
timeout. On a timeout with a second wrap candidate pending, that candidate is
sent to ``hfs_trk`` as a wrap step, the search restarts at the index where it
applies, and the candidate is cleared. Otherwise the acquisition returns to
coarse stage 1, or restarts the search when ``coarse_bypass`` is set. The
timeout count is cleared on entering code search from any state but
confirm and on a wrap step, so repeated false pairs cannot hold the search
forever.

Confirm
-------

The predicted head at ``t`` is checked with a TRACK request
(``first = t + pre_len``, ``lag_first = -bsw``, ``lags = bsw + fsw + 1``,
``state`` from phase-table entry ``k mod phase_count``). On entry the path
level ``Pm`` is set to ``P0`` of the search peak, so the significance test
of the locked state (below) already applies. The window's strongest lag
``ls`` confirms the head when ``pass(search_eta)`` holds at it and
``|ls| <= 1``. The head boundary is then placed on the earliest path ``le``
of the window (``ls`` when none is found), so the head starts at ``t + le``
and the next prediction is ``t + le + F``. Before lock the boundary may jump
like this, so a pre-echo weaker than the path that code search found is
taken as the first path from the start. After ``max(confirm_count, 1)``
consecutive confirmations the unit is locked, the first frame event is for
the next predicted head, the path level restarts at ``Pm = P(ls)`` of the
last confirmation and the reference path is ``lr = ls - le``. A miss returns
to code search with the timeout count kept.

Locked
------

For each head ``k`` at ``t0`` the frame event is raised one cycle after the
beat of symbol ``t0 - 1``, which is well before the beat of ``t0``. Then two
requests go out, in this order:

* TRACK at ``first = t0 + pre_len``, ``lag_first = -bsw``,
  ``lags = bsw + fsw + 1``, with the head's state,
* CIR at ``first = t0 + pre_len + post_len - margin``, ``lag_first =
  -margin``, ``lags = L``, with the head's state and ``frame`` set to the
  event's frame index (this one is for ``hfs_chest``).

A tracking lag is significant when both hold:

::

  P * 256 >= path_thr * Pm
  pass(thr_floor)

The first compares with the followed path level, and the second is the
noise-relative floor, so the threshold falls with the paths but never into
the noise. A path is a significant lag whose power is at least that of both
neighbours (a missing neighbour at the window edges counts as 0), so the
pulse skirt of a strong path never counts as an earlier path. Per head the
unit finds the strongest lag ``ls`` (the earliest one on ties), the earliest
path ``le`` and, at the reference lag ``lr``, the values and the
powers at ``lr - 1``, ``lr``, ``lr + 1``. The head is a hit when ``ls`` is
significant. After the window ``Pm = Pm + ((P(ls) - Pm) >>> thr_avg_shift)``,
on hits and misses alike, so the level follows a common fade.

The boundary follows the earliest path, never the strongest one.
When ``le < 0`` for ``max(switch_frames, 1)`` heads in a row, the next head
moves by -1 symbol, and it keeps moving by one per head while the condition
holds. A move by +1 needs ``le > 0`` for as many heads and, in addition,
``anchor > -(margin >> 1)``. The anchor is the lag of the earliest path seen
since lock, relative to the present boundary: it starts at 0 on lock, and
after each hit it becomes ``min(anchor, le) - d``. The boundary therefore
never slews more than ``margin / 2`` symbols later than a path it has seen,
so a first path that fades and returns comes back inside the clean
estimation span from ``-margin`` to ``G - L - margin``. For example, with
paths at 0 and +100 at FH420 and ``margin = 40``, a fade of the first path
lets the boundary slew 20 symbols toward the second and stop there, the
second path then sits at lag 80 (inside the span up to 125), and the first
path returns at lag -20, after which the boundary slews back to it.
The strongest path is only the
phase and timing reference. It replaces ``lr`` when
``P(ls) * 256 > P(lr) * (256 + switch_margin)`` for ``max(switch_frames, 1)``
heads in a row. The report of the switching head still uses the old
reference, and its ``value_next`` carries the values at the new one, so that
``hfs_trk`` measures one physical path in both heads.

The next head starts at ``t0 + F + d``, ``d`` being the move. A move shifts
the reference lag by ``-d`` and raises ``boundary_move``, and the event of the
next head reports it. Each hit sends a peak report (``pair`` set when the
previous head was also a hit, ``pos = t0 + pre_len + lr``, ``pos_next`` the
same for the reference after a switch, ``early``, ``on_time`` and ``late``
the powers and ``value_early``, ``value`` and ``value_late`` the values at
``lr - 1``, ``lr`` and ``lr + 1``, and
``last_idx = t0 + pre_len + fsw + L - 1``).

A miss counts toward ``loss_count`` (0 counts as 1). When that many heads in a
row are missed the lock is lost: ``lock_lost`` pulses, the loops hold, and the
unit returns to code search. The losses since the last coarse stage are
counted, and at ``reacq_limit`` (0 counts as 1) the unit returns to coarse
stage 1 instead (or code search when ``coarse_bypass`` is set).

State machine
-------------

=========== ============================================== ===========
state       leaves when                                    to
=========== ============================================== ===========
SETTLE      ``settle_syms`` symbols received               COARSE1, or
                                                           SEARCH with
                                                           bypass
COARSE1     correction applied                             COARSE2
COARSE1     correction skipped                             COARSE1
COARSE2     correction applied                             SEARCH
COARSE2     correction skipped                             COARSE2
SEARCH      paired peak                                    CONFIRM
SEARCH      timeout, wrap candidate pending                SEARCH
SEARCH      timeout, no candidate                          COARSE1, or
                                                           SEARCH with
                                                           bypass
CONFIRM     confirmations complete                         LOCKED
CONFIRM     miss                                           SEARCH
LOCKED      ``loss_count`` misses, below ``reacq_limit``   SEARCH
LOCKED      ``loss_count`` misses, at ``reacq_limit``      COARSE1
any         stream break (``brk``)                         SETTLE
=========== ============================================== ===========

SETTLE also holds while the configuration cannot run: ``pn_base`` or
``phase_count`` is 0, or a coarse delay is 0 without ``coarse_bypass``. The
register reset values are such a configuration, so after a core reset the
unit waits for software to commit a usable set.

Every transition raises ``corr_flush`` for one cycle, so no request of the
old state is served afterwards. Rotating heads (``phase_count`` above 1) need
the IDENT state between SEARCH and CONFIRM, which forms the slip from the
peak positions with the drift removed and reads the slip map. The present
RTL is built for a one-entry table and goes from SEARCH to CONFIRM directly.
The stream break also marks the first frame event after the next lock with
``discard``.

Frame-rate alias
----------------

The fine loop measures between heads ``F`` symbols apart, so it cannot tell
a residual of ``f`` from ``f +/- 1800 Hz`` at FH420. A D=50 estimate with
part of its products taken from body data can leave a residual beyond 900 Hz
(about 770 Hz RMS at low SNR), and the loop then locks 1,800 Hz off. The
cure is a phase measured inside one head, where chips ``i`` and ``i + L`` are
equal for ``0 <= i < G - L``.

No extra correlator mode is needed for it. For each of the first
``alias_heads`` locked heads (0 turns the measurement off), after the CIR
request, the unit issues two SEARCH requests of one lag each, at
``first = t0`` and ``first = t0 + L``. The first gives ``R0``, a full window
on the head, and the second ``RL``, whose first ``G - L`` products repeat the
first chips of ``R0`` and whose rest is body data. These two beats go to
``hfs_trk`` as an alias report (``alias_pair`` set, ``value = RL``,
``value_next = R0``, ``pair`` set on the first head, ``alias_last`` on the
last, ``frame_len = F``, ``head_len = G``, ``pos = pos_next = t0`` and
``last_idx = t0 + 2 L - 1``). The phase of ``sum_a conj(R0_a) RL_a`` is
``2 pi f T G / 2``, because the head parts of the two windows are centred
``G / 2`` symbols apart (210 at FH420), which is unambiguous up to 18 kHz.
``hfs_trk`` sums it over the reports and corrects only the whole multiples
of the frame rate, which the fine loop cannot see (see the tracking section).
With about 270 Hz of error per head at 20 dB and four heads, a wrong
multiple is negligible at 20 dB and needs a 3.3 sigma error at 0 dB.

The measurement assumes a one-entry table whose entry has shift 0, so that
``R0`` is a full window. While locked, an MER that stays below the
demodulation floor for ``loss_count`` frames should also return the
acquisition to the coarse stages, which would catch a lock that is off by
the alias for any other reason. That rule needs the MER from ``hfs_eq`` and
is not built.

Reset
-----

Reset returns the unit to SETTLE with every counter cleared, no request
pending and the frame index at 0. The first frame event after reset carries
frame index 0. A stream break acts like a reset of the acquisition only: the
frame index keeps counting, the loops in ``hfs_trk`` keep their words, and
the first event after the next lock is marked ``discard``.

Tests
-----

The testbench in ``dv/sync`` runs ``hfs_corr``, ``hfs_acq`` and ``hfs_trk``
together on symbol streams from the model's generator (FH420 with
``pn_taps = 0x1D`` unless noted, 20 dB SNR, one antenna unless noted). A
behavioural NCO in the testbench applies every update of ``hfs_trk`` to the
stream, so both loops are closed.

================== ================================== =======================================
test               stimulus                           checks
================== ================================== =======================================
corr_vectors       0 Hz, 50 ppm                       correlator beats bit-exact (checker)
corr_vectors_two   20 kHz, 50 ppm, two antennas       the same with two antennas
acq_cfo0           0 Hz, 50 ppm                       lock, boundary within one symbol,
                                                      occupancy, residual in the fine range
acq_cfo200k        200 kHz, 50 ppm                    the same
acq_fh945          FH945, 100 kHz, 50 ppm             the same at L = 511
acq_timeout        taps 0x2B programmed               search times out back to coarse
acq_wrap370        370 kHz                            lock, no state held for eight frames
acq_wrap385        385 kHz (D=10 wraps)               second candidate tried, lock
acq_prepath        paths at 0 (-6 dB) and +100        boundary on the first path,
                                                      reference on the second
acq_break          stream break after lock            lock lost once, relock, one discard
acq_metric         10 kHz, NCO held, 40 dB            metric mean within 0.5 dB of
                                                      the sinc ratio
acq_fade           100 Hz Doppler, one path           lock held through the fades
acq_reset          core reset after lock              relock, symbol index restarted
acq_seeds          200 kHz, 50 ppm, 20 seeds          first locked head by 10.4 frames
acq_alias_0db      200 kHz, 50 ppm, 0 dB,             the alias correction brings the
                   ``alias_heads = 4``                loop back into the fine range
trk_deadline       ``apply_offset = 0``               every update skipped, sticky error
trk_dpll           150 Hz, coarse bypassed            at most 3 Hz RMS over 16 locked
                                                      frames, loop vectors (checker)
================== ================================== =======================================

One directed case is not yet covered, because the generator has no per-path
fade schedule: a first path that fades for 40 frames and returns while a
later path at +100 holds (the anchor rule above). In ``acq_alias_0db`` the
D=50 stage leaves -951 Hz, the fine loop runs to -1,811 Hz, and the alias
correction after four locked heads brings it to -11 Hz.

Test vectors
------------

Besides the correlator files the testbench writes ``acq_cfg.txt`` with one
record of the acquisition configuration: ``settle_syms coarse_bypass
coarse_d1 coarse_d2 coarse_avg wrap_dist search_eta search_adapt_shift
search_timeout confirm_count bsw fsw switch_margin switch_frames path_thr
thr_floor thr_avg_shift loss_count reacq_limit phase_count alias_heads`` (all
unsigned),
constant during a run. ``frame.txt`` holds one record per frame event: ``t0 frame phase locked move discard``, where
``move`` is -1, 0 or 1. ``acq_trace.txt`` holds one record per state change:
``idx state``, where ``idx`` is the latest symbol index and ``state`` the
``hfs_acq_state_e`` value entered.
