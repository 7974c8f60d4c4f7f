Tracking loops (hfs_trk)
========================

``hfs_trk`` owns the carrier-NCO frequency word and the timing-NCO rate. It
turns the measurements of ``hfs_acq`` into NCO updates: the coarse
corrections, a first-order DPLL on the phase between adjacent head peaks, and
a proportional-integral timing loop on the fractional position of the peak.
Every update names the symbol at which it applies, and an update that cannot
be presented in time is dropped with a sticky deadline error. The one
exception is the move of a frame-rate alias report, which is then issued at
the soonest symbol it can still meet. One sequential engine with a CORDIC in vectoring mode and a divider serves all three,
because each runs at most a few times per frame.

The engine, the CORDIC and the divider sit in ``hfs_trk_engine``, and
``hfs_trk`` itself only connects it to the intake and the two loops. The state
that each function keeps between measurements sits in a module of its own,
which follows the engine state and works on the engine's registered report:

========================= ========================================================
module                    content
========================= ========================================================
``hfs_trk_engine``        the engine state, the CORDIC and the divider, the values
                          of the kept peak and the alias sums
``hfs_trk_intake``        the two measurement slots, their order and the lost count
``hfs_trk_carrier``       ``W``, where the kept peak and drift report lie, the old
                          word's share of a pair, settling and narrowing, the
                          alias move and the held word
``hfs_trk_timing``        the early-late products, ``I``, the gains and the step
``hfs_trk_pkg``           the engine states and the widths that the modules share
========================= ========================================================

No path runs straight from an input to an output of the engine or of either
loop, so each can be laid out on its own. A loop hands every operand and
decision to the engine from a register. The pair distance and ``fine_ok`` are registered
during the freshness steps that come before them anyway, while the timing
error takes two engine cycles more, one for its magnitude and one for the gain
product. Every update still names its symbol index, so the extra cycles change
no update as long as the deadline is met.

Ports
-----

============================== ===== ================================================
port                           dir   meaning
============================== ===== ================================================
``clk``, ``rst_n``             in    core clock, asynchronous active-low reset
``cfg``                        in    ``hfs_trk_cfg_t``
``tnco_nominal``               in    nominal timing rate (``rsmp.tnco_nominal``)
``sym_valid``, ``sym_meta``    in    symbol beats, for the latest index ``n``
``coarse_valid``, ``coarse``   in    coarse measurement (``hfs_coarse_meas_t``)
``coarse_done``                out   one-cycle answer to a coarse measurement
``coarse_result``              out   ``hfs_coarse_result_t``: angle, apply index, skipped
``peak_valid``, ``peak``       in    peak report (``hfs_peak_t``)
``drift_valid``, ``drift``     in    drift report of ``hfs_chest`` (``hfs_drift_t``)
``drift_ready``                out   the drift report is taken in this cycle
``busy``                       out   a measurement is being processed or waits
``cnco_valid``, ``cnco_upd``   out   carrier-NCO update (``hfs_cnco_upd_t``)
``tnco_valid``, ``tnco_upd``   out   timing-NCO update (``hfs_tnco_upd_t``)
``status``                     out   ``hfs_trk_status_t``: ``cfo`` = W, ``sco`` = I
``deadline_miss``              out   one-cycle pulse on every skipped update
``deadline_error``             out   sticky, cleared by reset
``report_lost``                out   one-cycle pulse for every measurement dropped
============================== ===== ================================================

The engine needs about 300 cycles for a peak report. A measurement that
arrives while it is busy waits in a slot of its kind, one for a coarse
measurement and one for a peak report, and the engine serves the slots in
arrival order. A drift report waits in ``hfs_chest`` instead and is taken
(``drift_ready``) only when the engine is idle and both slots are empty. A
peak report and a coarse measurement of the same cycle are served peak first, which is the order in which the testbenches record them.
In lock the tracking report of a head and its alias report can come in
consecutive cycles, and the slot holds the second. A measurement that finds
its slot still full is dropped and ``report_lost`` pulses, which the
registers count (``REPORT_LOST_COUNT``) and flag (``IRQ_STATUS.REPORT_LOST``).
``hfs_acq`` waits for the answer to a coarse measurement before it sends the
next, so only a third peak report within one engine run can be lost.

Word formats
------------

The formats are those of the NCOs in ``hfs_rsmp``. The carrier word ``W``
(32 bits, two's complement) is the phase increment per 2-sps sample that the
carrier NCO removes, one turn being 2^32, so 1 Hz is 284.05 LSB. The timing
rate ``R`` (2 integer and 30 fractional bits) is the advance in input
samples per 2-sps sample, and ``I`` is the integral of the timing loop in the
same units, with ``R = tnco_nominal + I`` modulo 2^32. The port
``tnco_nominal`` is registered before that add, because it arrives late in
the cycle, so a new nominal rate is used from the next cycle on. A phase step
(31 bits, two's complement, 30 fractional bits of a 2-sps sample) moves the
sampling instants later when positive. Angles are 16-bit two's complement in
units of 2^-16 cycle.

After reset ``W = 0``, ``I = 0`` and no update is issued. While
``nco_hold`` is set, every measurement is ignored (a coarse measurement is
answered as skipped), the alias sums are cleared and ``W`` equals
``nco_hold_freq``. The hold value goes out as one update with
``apply_at = n + 1 + UPD_LEAD_SYMS`` on the first symbol beat that sees the
hold set, after reset or after a release.

Arithmetic
----------

``angle(x, y)`` is the vectoring result of ``hfs_cordic`` (``WIDTH = 24``,
``ANGLE_W = 16``) for the vector ``(x, y)``, see the leaves section. Before
the CORDIC both components are shifted right arithmetically by the smallest
``k >= 0`` for which both lie in [-2^20, 2^20 - 1]. ``div(a, b)`` is the
quotient truncated toward zero, for ``b > 0``, and ``>>>`` is an arithmetic
shift.

Coarse correction. For a measurement ``C = (Cr, Ci)`` with delay ``D``:

::

  theta = angle(Cr, Ci)
  dW    = div(theta * 2^15, D)

because the D-product phase builds up over D symbols, which are 2D samples
of the NCO. For a wrap step ``dW = -div(2^31, D)`` when ``down`` is set and
``div(2^31, D)`` otherwise. The word becomes ``W + dW`` modulo 2^32, and the
result returns ``theta`` (0 for a wrap step).

Fine offset. A report with ``pair`` set is measured against the values kept
from the previous report (its ``value_next``):

::

  p_a = prev_a >>> 8,   c_a = value_a >>> 8           (16 bits per component)
  Xr  = sum_a (pr_a cr_a + pi_a ci_a)
  Xi  = sum_a (pr_a ci_a - pi_a cr_a)
  phi = angle(Xr, Xi)
  N   = pos - prev_pos                                 (32-bit difference)
  s   = A_c - prev_pos    when 0 < s < 8192, else 0    (32-bit difference)
  c   = clip(W_b - W, -2^23, 2^23 - 1)
  e   = div(phi * 2^15 + s * c, N)
  dW  = e >>> ds

which is ``arg(sum_a R_k* R_(k+1))`` turned into a frequency over the
measured peak distance. ``A_c`` is the ``apply_at`` of the latest carrier
update issued (see fresh measurements below), ``W`` the word it set and
``W_b`` the word before it, and ``s = 0`` before the first carrier update.
The first ``s`` symbols of the pair ran under ``W_b``, and the term
``s * c`` puts back their share of the phase. Without it the first paired
search peaks feed their own correction into the next pair: at 0 ppm and a
quarter symbol the D = 50 residual of 46 Hz, removed at the first pair, came
back as -17.5 Hz from the confirmation pair (``top_mer_sco0_t25``). Only the
latest update is counted this way, and ``div`` of a negative dividend
truncates toward zero like the others. Note that the phase of a correlation
belongs to the middle of its sequence, about ``L / 2`` symbols after
``pos``, so ``s`` overstates the old word's share by ``L / (2 N)`` of the
change (3 % at FH420), which the next measurement removes.

The shift ``ds`` is 0 for the first two carrier updates of fine
measurements after reset or after a coarse measurement whose angle lies
within a quarter turn (``|phi| < 2^14``). A reading near the ends of the
fine range is likely an alias, so it never gets full gain. Every later
update is a settled one and uses ``ds = dpll_shift``, until
``narrow_after`` settled updates have been issued since the restart. From
then on ``ds = min(31, dpll_shift + narrow_shift)``, and ``narrow_shift = 0``
keeps ``dpll_shift``. The measurement is taken only when ``fine_enable`` is
set and ``1 <= N <= 8191``. The report's ``value_next`` and ``pos_next``
are kept for the next report in every case, so that after a change of the
reference path both heads of the next pair are measured on the new path.

Drift reports. In lock ``hfs_chest`` sends one drift report per head: the
sum over the antennas of the correlation ``z`` between the head's taps and
the average of the earlier heads (see the channel-estimate section), with
``pos`` the first symbol of the head's CIR window. Because ``z`` adds
``conj(h_old) h_new`` over every lag, each path counts with its power, and
under a symmetric Doppler spectrum the sum has no mean rotation. The phase
between the heads of the reference path alone carries that path's Rayleigh
phase, which at 100 Hz Doppler swings the word by a few hundred hertz. A
drift report with ``locked`` set is measured, when ``drift_enable`` is set,
like a peak pair, with

::

  phi = angle(re, im),   N = pos - pos_d

where ``pos_d`` is the ``pos`` of the previous drift report, ``s`` is
taken against ``pos_d``, and the same ``ds``, settling counts and update
rule apply. It is measured only when ``fine_enable`` is set, a previous
drift report exists, ``1 <= N <= 8191`` and ``pos - A_c >= 64``. Every
drift report, measured or not, becomes the previous one.

The first drift update after reset, after a coarse measurement or after a
drift report without ``locked`` is made at full gain (``ds = 0``) when
``|phi| < 2^14``, and it sets the settled count back to 0, so the
``narrow_after`` updates at ``dpll_shift`` follow it before the loop
narrows. The peak pairs before it carry the Rayleigh phase of one path, and
in a 100 Hz fading run they leave the word 40 to 120 Hz off at lock, which a
narrowed loop would keep for many frames.

While ``drift_enable`` is set and the previous drift report has ``locked``
set and lies less than 8,192
symbols before a peak report's ``pos`` (signed difference), that peak report
leaves the carrier loop alone, and its timing part and its kept values work
as usual. The peak pairs therefore carry the loop until the first locked
drift report, and again as soon as the drift reports stop, for example after
a loss of lock. A drift update applies at ``last_idx + apply_offset``, where ``last_idx``
lies 1,024 symbols past the end of the CIR window, because the estimate of
a head is ready only after the tracking pass, the CIR passes and possibly a
long-echo scan chunk (about 700 symbols at FH945). The update therefore
lands inside the body. In lock it is a few tenths of a hertz, which bends
the phase across the body by far less than the estimate resolves.

Frame-rate alias. Alias reports (``alias_pair`` set) do not touch the fine
loop or the kept peak. Each adds ``sum_a conj(value_next_a) value_a``,
formed as the fine product above, to the alias sum ``X`` (38 bits per
component), its ``head_len`` to the span sum ``S`` and 1 to the count ``M``
(4 bits, enough for a run of 15 heads at ``alias_exit = 15``). The report
with ``pair`` set starts all three from 0. The report with ``alias_last`` set
then gives

::

  theta = angle(Xr, Xi)
  k     = (div(2 |theta| F M, S) + 2^15) >> 16        (5 bits)
  Q     = div(2^31, F)
  dW    = k * Q, negated when theta < 0

with ``F = frame_len`` from the report. With rotating heads the span of the
repeated part differs from head to head, and the phase of the sum belongs to
about the mean span ``S / M``, so the sum is scaled by that. With equal spans
``k`` is the same as with the span of one report. The report clears all
three sums, and they also stay at 0 while ``nco_hold`` is set. The hold
matters because a report ignored under it may be the one with ``pair`` set,
and the next reports would then add to whatever an earlier check left. For
example, if ``S`` kept the spans of earlier checks while ``M`` started
again, ``S / M`` would be several head lengths and ``k`` would round to 0.

The update is issued only when ``k`` is not 0. It applies at
``last_idx + apply_offset`` when that index passes the deadline test of
Update timing, and otherwise at ``n + 1 + UPD_LEAD_SYMS``, the soonest index
the test allows, with ``n`` the latest symbol index when the engine finishes.
A late move pulses neither ``deadline_miss`` nor ``deadline_error``, because
it is never skipped. We need this because the report that closes a run of the
exit rule waits in ``hfs_acq`` for the head's own alias reading (see False
lock in the acquisition section), which can come well after ``last_idx``.
With the move skipped, the word would stay a frame rate off and code search
would relock on the same alias.

The carrier NCO holds one pending update, so the move must not reach it
while the previous carrier update still waits there (see the update rules of
the resampler). In lock this happens when the drift update of a head has
gone out before the head's closing alias report arrives, because a drift
update applies more than 1,000 symbols after its CIR window. A move that
finds the latest carrier update still waiting (``A_c - n > 0``, signed) is
therefore kept back in ``hfs_trk`` until symbol ``A_c`` has left the unit,
and it then goes out for the later of ``a`` and ``A_c + 1 + UPD_LEAD_SYMS``,
with ``a`` the index above. ``W``, and with it ``status.cfo``, takes the
move when it is decided. The word that goes out contains the waiting update,
which therefore applies at its own index, and the fine offset counts the
word it set as ``W_b``. In ``make test-top_alias_drift``, for example, the
drift update of the exit head waits for symbol 36066 when the move for
symbol 35252 is decided at symbol 35222, so the move goes out for symbol
36071. A coarse correction or the hold value issued while a move is kept
back replaces it, because its word already contains the move.

The reverse order needs no rule of its own. A drift or peak report that
arrives while a move waits, kept back or in the NCO, always fails the
freshness test below, because its ``pos`` lies before ``n`` and the move
applies after ``n``. It yields no carrier update, and it becomes the
previous report as usual. Both orders are checked in simulation, where an
alias move or an update of a fine or drift measurement that leaves the unit
before the symbol ``apply_at`` of the previous carrier update has left is an
error.

Timing error. The error comes from the complex values at the reference lag
and half a symbol either side of it (``value``, ``value_early`` and
``value_late`` of the report, the last two being the correlator's
half-symbol values ``H(r)`` and ``H(r + 1)``). With ``r = value >>> 8``,
``e = value_early >>> 8`` and ``l = value_late >>> 8`` per antenna and
component (16 bits each):

::

  num   = sum_a (r_re (l_re - e_re) + r_im (l_im - e_im))     (36-bit signed)
  sh    = max(0, bitlength(on_time) - 16)
  numq  = num >>> sh,   den = on_time >> sh                   (den below 2^16)
  delta = clip(div(|numq| * 25721, den), 0, 32767), negated when numq < 0

and ``delta = 0`` when ``den = 0``. For a path whose peak lies ``tau``
symbols after the reference lag, the late value exceeds the early one by
about ``2 |p'(1/2)| tau`` times the peak value, so ``num`` is about
``2 |p'(1/2)| tau |R|^2``. The gain ``25721 / 2^15`` is ``1 / |p'(1/2)|``
(see the detector response below), so ``delta`` is ``tau`` in units of
2^-16 symbol. The ``early`` and ``late`` powers of the report stay those of
the on-time neighbours at ``r - 1`` and ``r + 1``. Note that the powers
cannot serve as the error, because both grow as ``tau^2`` and the sign is
lost. A confirmation report carries the values around the strongest lag of
its window, so it is measured like a locked head.

The loop, when ``timing_enable`` is set, is

::

  I    = I + ((delta * 2^14) >>> ki)
  R    = tnco_nominal + I
  step = clip((delta * 2^15) >>> kp, -2^30, 2^30 - 1)

with ``kp = kp_shift`` and ``ki = ki_shift`` once the loop has settled.
Before that the loop runs at full gain, with ``kp = 0`` and ``I`` set from
the drift between two measured peaks instead (see Full-gain timing below).
A delta of one symbol is two 2-sps samples, so ``kp = 0`` removes the whole
measured offset in one step, and the clip keeps a step within half a symbol.
With the timing loop off, a sample-clock error is followed by the boundary
moves alone, and at large offsets the lock can be lost.

Fresh measurements
~~~~~~~~~~~~~~~~~~

A loop uses a peak only when its own previous update had reached the symbols
the peak was measured on. Otherwise the same error would be corrected twice,
which with full gain makes the loop ring. This matters in code search, where
a window reports its peak only when the window closes, so the next peak may
lie before the update of the previous one. With ``A_c`` and ``A_t`` the
``apply_at`` of the latest carrier and timing update issued (any kind,
including the hold value):

- the fine measurement is made only if ``pos - A_c >= 64``;
- the timing measurement is made only if ``pos - A_t >= 64``.

The 64 symbols are the span of the matched filter. The carrier test needs no
more than that, because the fine offset puts back the share of the word
before ``A_c`` wherever in the pair it applied. At FH945 the first paired
search peak is often measured late in its window, so its update lands in
the second half of the distance to the confirmation head, and that pair
would otherwise go unmeasured.

Differences are signed 32-bit, and a loop without an update since reset
takes every peak. A report that fails a test leaves that loop untouched, and
its ``value_next`` and ``pos_next`` are kept as for any report. In lock the
next head comes a frame after the update, so both tests always pass.

Settling
~~~~~~~~

The loops start on the first code-search peaks and must have settled by the
time the confirmation ends, because the MER and carrier-offset figures count
from the first locked frame. We therefore run both at full gain for the first
few measurements and switch to the configured gains after that:

================ ============================== ==============================
loop             full-gain measurements         gain during them
================ ============================== ==============================
carrier (DPLL)   first 2 with ``|phi| < 2^14``  ``ds = 0``
timing (PI)      first 3 timing updates         ``kp = 0``, ``I`` from drift
================ ============================== ==============================

The carrier loop narrows once it has settled. In a fading channel the phase
between two heads on one path carries that path's Doppler, which at 100 Hz
moves the pair phase by about 70 Hz rms from frame to frame, with large
steps near a fade. At ``dpll_shift = 1`` the word follows half of every
reading, so it swings by a few hundred hertz with no offset at all. With
``narrow_shift = 5`` and ``narrow_after = 4`` the gain drops from 1/2 to 1/64
after four settled updates, and the word then averages the Doppler of about
60 heads. The register defaults leave the narrowing and the drift reports
off (``narrow_shift = 0``, ``drift_enable = 0``). With the narrowing alone
the word keeps the 40 to 120 Hz that the peak pairs leave at lock. At the
defaults ``make test-top_fading`` loses these figures against the double
model:

====================== ============ ==========
``top_fading`` seed    Doppler      loss
====================== ============ ==========
221                    100 Hz       0.898 dB
222                    100 Hz       1.444 dB
223                    100 Hz       0.861 dB
224                    10 Hz        0.061 dB
225                    50 Hz        0.808 dB
====================== ============ ==========

No make target turns the narrowing and the drift reports on at the top level.
They were tried with both on (``narrow_shift = 5``, ``narrow_after = 4``) on
earlier RTL and a testbench setting that was not kept, and the 100 Hz seeds
came out better but still above the 0.25 dB limit, so the defaults stay off.

In seed 222 the word stays near 60 Hz for most of the run. Summing ``z``
over the retained taps only, instead of every lag, made no difference in an
A/B run with both on, so the noise-only lags are not what holds the word
off. The word
is already tens of hertz off when the loop narrows, because four drift
updates at a gain of 1/2 leave about half of the 50 to 70 Hz rms that one
reading carries at 100 Hz, and a fixed gain of 1/64 then needs about 64
frames per e-fold. A gain that steps down gradually would average the wide
readings instead of keeping the last one.

Both counts restart on reset and on every coarse measurement (also a wrap
step) taken while ``nco_hold`` is clear. The timing count also restarts on
every peak report without ``pair``, and that report is then measured as the
aligning one. Such a report opens a new search, for example after a
head-mode commit or a loss of lock, and no coarse measurement comes with it.
It aligns the phase again and leaves ``I`` alone, because the sampling clock
has not changed. With the settled gains instead, a phase jump at the relock
went partly into the integral and the loop swung for about six frames. In
``make test-top_mode_change`` the nine frames after the third commit lost
0.967 dB against the double model that way, and 0.113 dB with the restart. A
locked head that follows a missed one is unpaired as well, so the loop
aligns again on its reading and runs the two readings after it at full gain,
which costs little at the noise of one head. A report without a timing
reading (``early``, ``on_time`` and ``late`` all 0, as after a switch of the
reference path, see Locked in the acquisition section) steps nothing and
leaves ``I`` alone, so the alignment falls on the next report, which measures
the path that the loop follows. A timing update counts only when its report
carries neighbour powers (``early`` or ``late`` not 0), so a report whose
error is forced to 0 does not use one up. An update that is skipped for its
deadline does not count either.

The first timing measurement only aligns the phase. It removes the measured
offset, and when the peak lies between two samples the clipped error is half
a symbol, so this step is the one-time half-symbol step of the architecture.
It leaves ``I`` alone, because an initial offset is not a drift. The next
two set ``I`` from the drift they measure against an earlier report (below)
and step by their error plus the drift until the update applies. The error
of one head at 20 dB is about 0.003 symbol rms, so full gain costs little
noise. The carrier loop at ``ds = 0`` removes the whole measured offset,
about 100 Hz after the D = 50 stage, and leaves the measurement noise of
about 2 Hz rms at 20 dB, which ``dpll_shift`` then averages down.

A phase step moves the sampling instants, and the signal would turn by the
removed frequency times the step (0.07 rad for half a symbol at 200 kHz),
which the next fine measurement would read as about 20 Hz. ``hfs_rsmp``
turns the carrier NCO phase by the same amount at the half sample where the
step applies (see the carrier NCO of the resampler), so the carrier loop
never sees it.

Full-gain timing
~~~~~~~~~~~~~~~~

Before the loop settles, the update of a search peak applies about a frame
after its measurement, because the window reports only when it closes. At
100 ppm the peak moves by 0.42 symbol per frame at FH420, so the error that
the next report reads can pass half a symbol and come out clipped and with
the wrong sign. The detector alone cannot tell 0.6 symbol from -0.4, but the
peak position can, so we take the drift from two measured peaks, whole
symbols included, and set ``I`` from it at once.

Every peak report carries ``distance``, its nominal distance in symbols from
the previous peak report, which the acquisition section gives: the frame
length between tracked heads and between paired search peaks, and for the
first tracked head after code search the distance from the search peak to
the head's own ``pos`` origin (``t + pre_len``). With rotating heads a search
peak carries the frame length plus the slip of its lookup when the lookup
hits. It is 0 where no distance is known, as for a search peak of rotating
heads without a hit. Alias reports carry none and never touch the timing
loop.

The loop keeps a reference report with these fields, all 0 after reset:

============ ========== ===================================================
field        width      content
============ ========== ===================================================
``ref_ok``   1          the reference can close a pair
``P_r``      32         ``pos`` of the reference
``d_r``      18, signed ``u`` of the reference (below)
``D_r``      32         sum of ``distance`` of the peak reports after it
``s_t``      16, signed ``step >>> 15`` of the latest timing update issued
``l_t``      21, signed ``lead`` of the latest timing update issued
============ ========== ===================================================

Every peak report that the engine takes first adds its ``distance`` to
``D_r`` (modulo 2^32) and clears ``ref_ok`` when ``pair`` or ``distance`` is
0. A coarse measurement or wrap step taken while ``nco_hold`` is clear
clears ``ref_ok`` as well. A report that is then measured (``timing_enable``
set and fresh) closes a drift pair when all of these hold:

- one or two full-gain updates are left, so the report is neither the
  aligning one nor a settled one,
- ``ref_ok`` and ``pair`` are set,
- ``early`` or ``late`` is not 0, and ``on_time`` is not 0,
- ``N = pos - P_r`` (32-bit difference) lies in 1 .. 65,535,
- ``o = N - D_r`` (signed 32-bit) lies in -3 .. 3.

Near the ends of its range the detector reads more than the offset (see
Detector response): 0.021 symbol more at 0.3 symbol, 0.054 at 0.4, and the
clip takes over from 0.43 on. Before lock the readings are often that large,
and 0.05 symbol over one frame is 12 ppm, so a pair reads the offset back
through the inverse of the curve. With ``q0`` the signed quotient that
``delta`` is clipped from (0 when ``den = 0``), every measured report forms

::

  w  = clip(q0, -40960, 40960)
  w2 = (w * w) >> 16
  w3 = (w2 * w) >>> 16
  w5 = (w2 * w3) >>> 16
  u  = w - ((11 * w3) >>> 4) + (w5 >>> 1)

which lies within 0.0013 symbol of ``tau`` for one path over the whole range
(``S(0.5)`` = 0.617 symbol, below the clip of ``w`` at 0.625). A pair is
then measured as

::

  c    = s_t - l_t - d_r   when a timing update has been issued since reset
                           and A_t - P_r > 0 (signed), else -d_r
  m    = o * 2^16 + c + u
  q    = div(min(|m|, 2^18 - 1) * 2^16, N), negated when m < 0
  q    = clip(q, -(2^23 - 1), 2^23 - 1)
  a    = clip(apply_at - pos, 0, 8191)                   (signed difference)
  lead = (q * a) >>> 16
  I    = I + ((q * (tnco_nominal >> 16)) >>> 16)
  step = clip((u + lead) * 2^15, -2^30, 2^30 - 1)

with ``A_t`` the ``apply_at`` of the latest timing update issued and
``apply_at`` that of this report. Here ``m`` is how far the path moved
between the two reports in 2^-16 symbol, and ``q`` is the rate in 2^-32
symbol per symbol that ``I`` still leaves. A positive rate means the peak
drifts later, so ``R`` grows by ``q / 2^32`` of the nominal rate. The step
applied since the reference moved the peak back by ``s_t``, which ``c`` adds
again. That step also held the lead ``l_t``, which stood for drift at a
rate that the new ``I`` has removed since, so ``c`` takes the lead out. The
step of the pair then removes ``u`` together with the drift at rate ``q``
over the ``a`` symbols until the update applies.

A measured full-gain report that closes no pair steps by
``clip(delta * 2^15, -2^30, 2^30 - 1)`` and leaves ``I`` alone, and its lead
is 0, as is that of a settled update. Every measured report, at full gain or
settled, then becomes the reference, whether its update goes out or is skipped:
``ref_ok`` is set when ``pos_next = pos``, ``early`` or ``late`` is not 0 and
``on_time`` is not 0, and ``P_r = pos``, ``d_r = u`` and ``D_r = 0``. An
update that goes out sets ``I``, ``A_t``, ``s_t`` and ``l_t``. A report that
is not measured adds its distance and is otherwise passed over, so the next
pair spans both frames.

For example, in the ``fh420_66ppm`` case of ``make test-trk_settle``
(Test vectors) the first search peak lies 0.536 symbol late. It is reported
at the next lag, 0.464 symbol early, where the detector reads -0.553 and
``delta`` is clipped to -0.5, while ``u`` = -0.463. The aligning step of
-0.5 applies after the second search peak, which is therefore not fresh and
not measured. The confirmation lies two frames and ``pre_len`` later
(``D_r`` = 8,482), one lag further on, where the detector reads -0.468 for
an offset of -0.410 and ``u`` = -0.409, so ``o = 1``. With
``c`` = -0.5 + 0.463 = -0.037, ``m`` = 1 - 0.037 - 0.409 = 0.554 symbol,
which over ``N`` = 8,483 symbols is 65.3 ppm against the 66 ppm of the
case. Without the inverse curve the same pair would read 1 - 0.5 + 0.5 -
0.468 = 0.532 symbol, or 62.7 ppm. The error of one head is about 0.003
symbol rms at 20 dB, and ``m`` holds two of them, so a pair one frame long
reads the rate to about 1 ppm.

With echoes a search peak reads less well than a tracked head. With constant
heads its window begins at the head start, so an echo of ``d`` symbols brings
``d`` samples of the previous body into its values and half values, while a
tracking window begins at ``t0 + pre_len`` and sees head chips for every echo
up to ``pre_len``. The error depends on the data and differs from head to
head. In ``make test-top_multipath_large`` (paths at 0, 7.3 and 23.6 symbols)
the aligning search peak reads 0.0066 symbol low even at 60 dB, so the pair of
the two search peaks sets ``I`` 1.5 ppm off with no clock error, and the
confirmation pair and the first locked head bring it back within 0.5 ppm.

Note that a reading belongs to the middle of its sequence, about ``L / 2``
symbols after ``pos``, so the lead of a pair counts ``L / 2`` symbols too
many, and the next pair reads the rate short by ``L / (2 N)`` of the rate
that went into ``I`` (3 % at FH420, 5 % at FH945). At top level ``I`` lies
up to 6.5 % short of the clock error at the first locked head at 50 and
100 ppm, and 10 % at FH945 and 14 ppm, and the settled gains remove the rest
over the first locked frames. The largest shortfalls come at FH945 when the
confirmation pair puts the whole rate into ``I``, because the first locked
head then reads 5 % of it back. In seed 227 of ``make test-top_rotating`` the
confirmation sets ``I`` to 99.7 % of the clock error and the first locked
head takes it to 95.0 %.

Detector response
~~~~~~~~~~~~~~~~~

The early and late values are taken half a symbol either side of the
reference lag, from the off-time phase of the 2-sps stream (the half-symbol
values ``H`` of the correlator, see the correlator section). For a
raised-cosine pulse ``p`` (roll-off 0.05) and paths with gains ``g_q`` at
delays ``d_q``, with the reference lag ``tau`` symbols before the first path,
the three values are ``R(x) = sum_q g_q p(x - tau - d_q)`` at
``x = -1/2, 0, +1/2``, and the detector reads

::

  S(tau) = clip(K Re(conj(R(0)) (R(1/2) - R(-1/2))) / (2 |R(0)|^2), -0.5, 0.5)

with ``K = 25721 / 2^15 = 0.78494``, the inverse of the pulse slope
``|p'(1/2)| = 1.27398``, so that ``S`` has slope 1 at zero. For one path
``S`` rises monotonically from -0.5 to +0.5 over ``tau = -0.5 .. +0.5``
(``S(0.2) = 0.206``, ``S(0.4) = 0.454``, and the clip is reached near 0.43).

Noise adds ``K / (2 sqrt(L SNR))`` symbol rms per head, for example 0.00246
at 20 dB and 0.00777 at 10 dB with ``L = 255``. The off-time samples are a
whole symbol apart, so their noise is white after the matched filter, and
the weights ``c(j) - c(j + 1)`` of the early-late difference have about
``2L`` as their sum of squares, the same as for symbol-spaced neighbours.

A path at ``d`` symbols from the reference path adds ``p(d - 1/2)`` and
``p(d + 1/2)`` to the late and early values. For ``d = 1.5`` both lie on
zeros of the pulse, so the echo no longer biases the detector, while with
neighbours one symbol apart its skirt moved the zero by 0.14 symbol. The
residual bias of a path at other delays is small because the pulse tail
falls as ``1 / d^2``.

``make test-trk_ted`` (testbench ``dv/sync/tb_ted.sv``) feeds ``hfs_trk``
with the correlations of generated symbol-rate heads and of the off-time
samples that the generator writes beside them, computed by
``hfs_check ted_vectors``. It compares the detector output with ``S``:

======================================== ======================== ==============
case                                     limit                    measured
======================================== ======================== ==============
S-curve, 13 offsets, 40 dB               ``0.01 + 3 %`` of ``S``  within 0.0025
slope at zero                            1 +/- 0.05               1.004
one path, 64QAM body, 40 dB              0.005 symbol             0.00006
second path at 1.5 symbols, -6 dB        0.02 symbol              0.00003
noise at 20 dB                           formula +/- 30 %         0.00243
noise at 10 dB                           formula +/- 30 %         0.00767
======================================== ======================== ==============

Update timing
-------------

Every update of a measurement applies at
``apply_at = last_idx + apply_offset``, where ``last_idx`` is the last symbol
index the measurement used. The engine finishes the measurement and then checks the deadline against the latest
symbol index ``n``: the update is issued when
``apply_at - n - 1 >= UPD_LEAD_SYMS`` (signed 32-bit difference) and skipped
otherwise, in which case ``deadline_miss`` pulses, ``deadline_error`` is set,
and the word (``W``, or ``I`` and the step) keeps its old value. With
``apply_offset`` 0 every update is skipped except, at times, that of the first
confirmation after code search, whose ``last_idx`` can lie ahead of its data
(see Confirm in the acquisition section). A coarse result reports the skip to
``hfs_acq``. A frame-rate alias move is never
skipped and applies at ``n + 1 + UPD_LEAD_SYMS`` instead, or later when it
is kept back behind a waiting update (Frame-rate alias).
A report yields the carrier update first and then the timing update, each
checked on its own. Because both
loops change only the frequency word, the rate and small phase steps, the
NCO phases are never reloaded and the loops are phase-continuous.

Both loops start with the first paired code-search peaks, so they have
converged by the time the confirmation ends. The boundary never moves
because of SCO while the timing loop tracks, because the loop keeps the
peak on the on-time sample.

Reset
-----

Reset clears ``W``, ``I``, the kept peak and the deadline error and stops
the engine. No update is issued until the first measurement after reset, or
the hold value when ``nco_hold`` is set. The NCOs in ``hfs_rsmp`` share the
core reset, so both sides start from a zero word and the nominal rate.

Test vectors
------------

``tb_trk`` and ``tb_sync`` check every update against the bit-true model over
DPI while they run. Each measurement that reaches the unit goes to the model
as a ``trk_in.txt`` record (below), in the order the engine takes them. The
model reads a record only when it needs the next update, so a report that
``report_lost`` then drops is taken back unread. Every carrier and timing
update must be the model's next one, with the same kind, index, word and
step. An alias move instead takes the index that the Frame-rate alias
subsection gives for the symbol index at which the unit decided it. The
testbench knows that index only as the latest symbol index ``n`` it has sent,
which can run up to two symbols ahead, so any index of a move decided at
``n - 2`` to ``n`` is taken.
A ``deadline_miss`` pulse takes the model's next update, which must not be an
alias move and must fail the deadline test at that ``n``. The first
wrong update stops the run, and at the end every update that the model
expects must have come out. A core reset starts the model again, and while
``nco_hold`` is set it expects the hold value alone.

The top-level testbench with ``+probe`` writes, in ``trk/`` of its run
directory, ``trk_cfg.txt`` with one record of the loop
configuration: ``fine_enable timing_enable dpll_shift kp_shift ki_shift
nco_hold nco_hold_freq apply_offset tnco_nominal narrow_shift narrow_after
``drift_enable`` (the hold frequency signed, the nominal rate unsigned). A
record without the last three fields stands for a run with
``narrow_shift = 0`` and ``drift_enable = 0``. The
configuration does not change during a run. ``trk_in.txt`` holds one record per measurement taken:
``seq kind last_idx pair pos pos_next early on_time late delay down re0 im0
re1 im1 nre0 nim0 nre1 nim1 ere0 eim0 ere1 eim1 lre0 lim0 lre1 lim1``, where ``seq`` counts measurements from 0,
``kind`` is 0 for a coarse measurement (``re0 im0`` holding ``C``), 1 for a
wrap step, 2 for a peak report and 3 for an alias report (``nre`` and
``nim`` holding ``value_next``, ``ere``, ``eim``, ``lre`` and ``lim`` holding
``value_early`` and ``value_late``), and unused fields are 0. A peak report
carries its ``distance`` in ``delay``. An alias report
carries ``alias_last`` in ``down``, and ``frame_len`` and ``head_len`` in
``early`` and ``late``. Kind 4 is a drift report, taken at ``drift_valid``
and ``drift_ready``, with ``locked`` in ``pair`` and ``re`` and ``im`` in
``re0 im0``. A drift report taken in the same cycle as the arrival of a peak
or coarse measurement is recorded first, because the engine takes it first.
``cnco.txt`` holds
``apply_at freq`` per carrier update (``freq`` signed), where a late alias
move carries ``n + 1 + UPD_LEAD_SYMS`` and has no skip record, and a move
that was kept back carries the index it went out for. ``tnco.txt``
holds ``apply_at rate phase_step`` per timing update, and ``trk_miss.txt`` holds
``seq kind n`` per skipped update, ``kind`` being 0 for a carrier update and
1 for a timing update and ``n`` the latest symbol index when it was skipped.
``sym.txt`` gives the symbol indices seen. ``hfs_check trk <dir>`` replays the
measurements and compares every update and skip. The files do not say when
the engine finished, so the checker takes any index for an alias move from
``last_idx + apply_offset`` on, but never one before
``A_c + 1 + UPD_LEAD_SYMS`` of the carrier update ahead of it. ``tb_sync`` writes
``trk_cfg.txt`` and ``trk_in.txt`` as well, which the acquisition checker
reads.

``make test-trk_hold`` (testbench ``dv/sync/tb_trk.sv``) drives ``hfs_trk``
alone with ten heads, one per frame. Around them it sends a peak report
while a coarse measurement is in the engine, a tracking report and an alias
report in consecutive cycles (spans 300 and 340 in one check), a peak
report and a wrap step in the same cycle, and three peak reports in
consecutive cycles, of which the third must be lost. That loss leaves an
alias check open, and a later head adds a run of nine alias reports without
``pair`` to it, so ``M`` reaches 10. The head after that sends a closing
alias report whose apply index has already passed, and the testbench checks
that its move is made later than that index. The testbench checks every
update over DPI as above and fails unless exactly one ``report_lost`` pulse
and two coarse answers were seen. The last four heads are followed by drift
reports, which take the carrier loop over from the peak pairs until it
narrows, and the last head reads zero on-time power, so its timing error is
forced to 0.

``make test-trk_settle`` (testbench ``dv/sync/tb_trk_settle.sv``) closes the
timing loop around ``hfs_trk`` alone. The testbench keeps the head offset
against the sampling grid, moves it by the clock error every symbol and by
every timing update at its ``apply_at``, and reports one head per frame with
early and late values on the pulse slope, so the detector reads the offset
from the nearest lag (the lag of the confirmation once locked). A search
peak carries the head start and the frame length as its ``distance``. The
confirmation and the locked heads carry the sequence start, 82 symbols
later, and the confirmation has the frame length plus 82 as its distance. It
runs nine acquisitions from reset, each with the head offset in symbols
given at symbol 0. The heads run as in the last column: ``s`` and ``S`` are
an unpaired and a paired search peak, ``C`` is the confirmation, ``L`` and
``l`` are a paired and an unpaired locked head, and ``-`` is a head without
a report.

====================== ===== ======== ====== ========= ==================
case                   frame clock    start  search    heads
                             error    offset peak at
====================== ===== ======== ====== ========= ==================
``fh420_66ppm``        4,200 +66 ppm  +0.47  100       ``sSC`` + 8 ``L``
``fh420_m66ppm``       4,200 -66 ppm  -0.47  100       ``sSC`` + 8 ``L``
``fh595_95ppm``        4,375 +95 ppm  +0.3   60        ``sSC`` + 8 ``L``
``fh945_m100ppm``      4,725 -100 ppm -0.2   120       ``sSC`` + 8 ``L``
``fh945_14ppm``        4,725 +14 ppm  +0.35  100       ``sSC`` + 8 ``L``
``fh420_100ppm_late``  4,200 +100 ppm +0.1   3,000     ``sSC`` + 8 ``L``
``fh945_m100ppm_late`` 4,725 -100 ppm +0.45  3,500     ``sSC`` + 8 ``L``
``fh420_m95ppm_retry`` 4,200 -95 ppm  +0.4   100       ``sS-sSC`` + 8 ``L``
``fh945_100ppm_miss``  4,725 +100 ppm -0.3   100       ``sSCLL-l`` + 6 ``L``
====================== ===== ======== ====== ========= ==================

The search peak lies the given number of symbols into its window, which
reports when it closes a frame later, so with a peak early in the window the
aligning update lands after the next search peak. The ``retry`` case starts
with a coarse measurement of no offset, and its first confirmation is
missed, so code search starts again with the loop already stepped. In the
``miss`` case a locked head is missed and the next one aligns again. Each
case must give ``I`` at lock (after the last confirmation update) between
half and one and a half times the clock error times ``tnco_nominal``, no
locked head more than 0.25 symbol off its lag, and ``I`` within 10 % of that
value after the last head. Every update is checked against the model over
DPI as above.

``make test-trk_alias_wait`` (testbench ``dv/sync/tb_trk_wait.sv``) drives
``hfs_trk`` alone with eight locked heads and their drift reports, and meets
both orders. In one head the drift update is out and waiting when a closing
alias report arrives whose own index has passed, so the move must go out
for ``A_c + 1 + UPD_LEAD_SYMS`` once the drift update has applied. In the
next head the move goes out first, for an index 800 symbols past the head,
and the drift report that follows must yield no carrier update. In a third
head the move asks for an index after the waiting drift update, so it keeps
its own index, and a second drift report comes while it is kept back. The
testbench checks every update over DPI, the expected index of each move, and
that no carrier update leaves the unit while the one ahead of it waits.
