Acquisition (hfs_acq)
=====================

``hfs_acq`` finds the frame heads in the symbol stream and keeps hold of them.
It drives every correlator request, decides on the responses, owns the frame
timer and issues the frame events. Frequency and timing measurements go to
``hfs_trk``, which alone writes the NCOs. The state machine runs from AGC
settle through the two coarse stages, code search and, for rotating heads,
head-phase identification to confirmation and lock, and back to code search
or the coarse stages when the heads are lost or the lock turns out false.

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
``tbl_rsp``                        in  its answer, ``READ_LATENCY`` cycles later
``slip_rd``                        out slip-map read port of ``hfs_regs`` (``SLIP_RD_T``)
``slip_rsp``                       in  its answer (``SLIP_RSP_T``), ``READ_LATENCY``
                                       cycles later
``mode_commit``                    in  one-cycle pulse of a head-mode commit
``mer_valid``, ``mer_frame``,      in  MER estimate of an equalized frame and its
``mer``                                frame index (from ``hfs_eq``)
``coarse_valid``, ``coarse``       out coarse measurement (``hfs_coarse_meas_t``)
``coarse_done``, ``coarse_result`` in  answer of ``hfs_trk`` (``hfs_coarse_result_t``)
``peak_valid``, ``peak``           out per-frame peak report (``hfs_peak_t``)
``frame_valid``, ``frame_event``   out frame events (``hfs_frame_event_t``)
``status``                         out ``hfs_acq_status_t``
``lock_gained``, ``lock_lost``     out one-cycle pulses
``boundary_move``                  out one-cycle pulse on every boundary move
``false_lock``                     out one-cycle pulse when a false-lock rule drops the lock
``ident_retry``, ``ident_fail``    out one-cycle pulses of a retried and of an abandoned
                                       identification
``long_echo``, ``span_echo``,      out results of the long-echo scan (``hfs_acq_echo``)
``echo_far``
================================== === ===============================================

``READ_LATENCY`` (default ``TBL_RD_LAT``, 1) is the read latency of both table
ports. The unit holds an address until its answer is in: a request that
carries a phase-table state waits until the table address has been steady for
``READ_LATENCY`` cycles, and a slip lookup waits as long.

The unit registers everything it takes from ``cfg`` (the geometry ``L``,
``G`` and ``F``, the limits, the ratios, ``coarse_bypass``, and the request
fields derived from the coarse delays, ``bsw``, ``fsw`` and ``margin``), the
``mode_commit`` and MER inputs, the answer of ``hfs_trk`` and the settle
exit. The only paths from an input port to ``corr_flush`` start at the stream
break (``sym_valid`` with ``brk`` set), which also reaches
``corr_req_valid``. The phase-table answer reaches ``corr_req.state``
directly, because a request carries the state that the table returns for
its address. A new configuration therefore takes effect one cycle after
``cfg`` changes. The correlator beats
are registered too, ahead of the metric, so a beat reaches the window logic
five cycles after the correlator presents it. A beat still in those stages at
a state change is dropped.

Structure
---------

``hfs_acq`` itself holds the configuration registers, the geometry, the state
machine and the window start. The rest is split into submodules, each placed
once inside it:

====================== ==========================================================
module                 content
====================== ==========================================================
``hfs_acq_search``     sums of the coarse stages and the coarse measurement, the
                       pending wrap step, the pairing of search windows, the
                       search timeout and the identification retries
``hfs_acq_issue``      phase-table reads, alias window offsets, and the
                       correlator requests with their hold until taken
``hfs_acq_lock``       confirmation and locked head tracking, the MER false-lock
                       count, the frame timer and frame events, the peak reports
                       and ``status``
``hfs_acq_metric``     beat power and threshold tests, four register stages deep
``hfs_acq_alias``      alias reading of every locked head and the run of heads that
                       read an alias
``hfs_acq_peak``       window and tracking-window peaks and the window close
``hfs_acq_ident``      head-phase identification for rotating heads
``hfs_acq_echo``       long-echo scan of the locked state
====================== ==========================================================

The first three take the state, its next value and the state-change pulse, and
update their registers in the same cycle as the state register. The other five
are cleared by the state-change pulse, which is also the correlator flush.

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
correction applies, or at ``n + 1`` when the stage is restarted. The settle
exit is taken one cycle after the beat of the symbol that completes the
count, and the first window starts at that symbol. If ``hfs_trk`` reports the correction as skipped the stage runs
again from ``n + 1``.

A window whose peak does not stand out of the noise is not used. With ``S``
the sum of ``P`` over every beat of the window, the window is quiet when

::

  P0 * 256 < S

where ``P0`` is the power of its strongest beat. That is about 16 times the
mean beat at FH420 (18 at FH945). Noise alone passes about once in 3,000
windows, while a true D-product peak stands near ``L / 4`` times the mean at 0
dB SNR. A quiet window restarts the stage from ``n + 1`` with ``C`` cleared and
nothing sent to ``hfs_trk``. We need this when the coarse stages run without
a signal, for example after repeated losses of lock in a long fade, because a
correction measured on noise would move the carrier NCO anywhere within the
D=10 range, pass after pass (``make test-top_fade_all`` walked it to -755 kHz
this way). With the rule only a measurement on a real head can move the
carrier word that the loops held.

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
neighbour lies outside the window), its values, the half-symbol values
``H(l)`` and ``H(l + 1)`` either side of its lag ``l`` (``value_early`` and
``value_late`` of the report, see the correlator section) and its lag are
kept, and at the window close ``status.peak_r2 = P0`` and
``status.window_energy = E`` (both also follow the strongest lag of every
confirmed or hit head).
The average follows every accepted peak:
``Pavg = Pavg + ((P0 - Pavg) >>> search_adapt_shift)`` (40-bit signed
arithmetic), starting from ``P0`` at the first one.

A window with a peak at position ``u`` (the symbol index ``first + lag`` of
its beat) is paired with the previous window when that one also had a peak
at ``u'`` and ``|u - u' - F| <= 2``. Every window with a peak sends a peak
report to ``hfs_trk`` (``pair`` set when paired, ``last_idx`` the last sample of
the window), so both loops run from the first pair of peaks. Its ``distance``,
the nominal distance in symbols from the previous report, is ``F`` whether
the peak is paired or not. A peak on the last beat of its window has no late
half value, so its report carries 0 in the timing fields (``early``,
``on_time``, ``late``, ``value_early`` and ``value_late``, see Locked). A
paired peak predicts the next head at ``t = u - o_0 + F``, where ``o_0`` is
the peak offset of phase-table entry 0 (Head-phase identification gives the
rule), and moves to confirm.

``search_timeout`` windows (0 counts as 1) without moving to confirm are a
timeout. On a timeout with a second wrap candidate pending, that candidate is
sent to ``hfs_trk`` as a wrap step, the search restarts at the index where it
applies, and the candidate is cleared. Otherwise the acquisition returns to
coarse stage 1, or restarts the search when ``coarse_bypass`` is set. The
timeout count is cleared on entering code search from any state but
confirm and on a wrap step, so repeated false pairs cannot hold the search
forever. A search that follows a loss of lock has one more case of its own
(Locked).

Head-phase identification
-------------------------

With rotating heads (``phase_count`` above 1) the search peak of head k lands
at ``t0_k + o_k``, where ``b_k = (L - s_k) mod L`` and ``o_k = b_k`` when
``2 b_k <= G``, or ``o_k = b_k - L`` otherwise. The second case is the window
that starts before the head, which overlaps more head chips than the one
``b_k`` after its start. For example, at FH420 with ``s_k = 36`` the base
window at ``t0 - 36`` holds 219 head chips and the one at ``t0 + 219`` only
201, so the peak is at ``t0 - 36``. Successive peaks therefore slip by
``-(s_(k+1) - s_k) mod L`` after the frame length is removed, and the slip map
of ``hfs_regs`` turns that difference into the index of the later head.

The pair is formed from two windows in a row that both have a peak. Each
peak gets a fractional position ``q`` in quarter symbols from the powers
``Pe``, ``P0`` and ``Pl`` at the lags before, at and after it (0 outside the
window):

::

  n = Pl - Pe,  c = 2 P0 - Pe - Pl,  a = 4 |n|
  q = sign(n) * ((a >= c) + (a >= 3 c))          (0 when n = 0)

For the pair at positions ``u'`` and ``u`` with ``r = u - u' - F``, nothing is
looked up when ``|r| > L``. Otherwise, with the drift ``d`` in quarter
symbols,

::

  x = 4 r + q - q'
  slip = floor((x - d + 2) / 4)
  diff = -slip            when slip <= 0
         L - slip         otherwise

and slip-map entry ``diff`` is read when ``|slip| < L``. A reading with
``x - d + 2`` a multiple of 4 lies exactly halfway between two slips and
is refused: it is a failed lookup, whatever the map holds, and ``d`` keeps
its value. The slips on either side fit such a reading equally well, and in
a table whose differences step by one from entry to entry both name valid
entries. A head identified one entry off then passes confirmation, because
the own-phase window of the wrong entry overlaps the true head one lag
away, and the lock walks by one lag per head. For example, at FH945 with
50 ppm a first pair read ``x = 4 * 387 + 2`` with ``d = 0`` and rounded to
388, which named the entry before the true one. Otherwise a hit makes the
pair plausible and sets ``d = clamp(x - 4 slip, -8, 7)``, so the timing
drift seen on one pair (about one quarter symbol per frame at 50 ppm) is
removed from the next. A miss (a reading out of range or an empty map
entry, not a refused one) with ``d`` other than 0 is looked up once more
with ``d = 0``, and ``d`` stays 0, because the timing step before lock can
leave a ``d`` of half a symbol that would spoil every later pair. ``d``
starts at 0 and is cleared with every state change that flushes the
correlator. A hit that is not ambiguous identifies the later head as index
``k`` (the entry's ``index``). Its shift is read from the phase table, the
head started at ``t0_k = u - o_k``, and the unit moves to confirm with head
``k + 1`` (mod ``phase_count``) at ``t0_k + F``.

A lookup that misses, an ambiguous entry or a pair out of range is a failed
lookup. The first failed lookup in code search moves the unit to IDENT,
which runs the same sliding windows without a flush, so the next window
pairs with the last one. Every failed lookup in IDENT counts, and after
``max(ident_retries, 1)`` of them the unit returns to code search (flushed,
``ident_fail``). The first failed lookup in code search, and every failed
lookup in IDENT but the one that ends it, pulse ``ident_retry``. The search
timeout keeps counting windows through IDENT, and a window whose lookup
starts never times out. A table whose longest ambiguous run
(``TABLE_STATUS.AMB_RUN``) is A needs ``ident_retries`` of at least A to
identify from any starting head. Refused readings and windows without a pair
count as failed lookups too, so A retries identify only when none of those
occur.

The peak report of a window whose lookup starts waits for the lookup, and its
``pair`` bit is set when the lookup hits (unique or ambiguous), so ``hfs_trk``
runs both loops on plausible pairs only. It measures with the true distance
``u - u'``, which holds the slip. A report whose lookup hits also carries
``distance = F + slip``, with ``slip`` the rounded value whose map entry was
read, because the heads of the two peaks start one frame apart and their
peaks lie ``o_k - o_(k-1) = slip`` apart within the heads. Every other search
and IDENT report of rotating heads carries ``distance = 0``. The timing loop
needs the distance of the second peak even when it does not measure that peak,
because the drift pair of the confirmation then spans both frames. For
example, in seed 227 of ``make test-top_rotating`` (FH945, ``F = 4725``) the
peaks at 12768 and 17458 give ``slip = -35``, so the second report carries
``distance = 4690``. For a one-entry table none of this runs and the pairing
rule of code search applies.

Confirm
-------

The predicted head at ``t`` is checked with a TRACK request
(``first = t + pre_len``, ``lag_first = -bsw``, ``lags = bsw + fsw + 1``,
``state`` from the phase-table entry of the predicted head, entry 0 for a
one-entry table and ``k + 1`` after an identification). On entry the path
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

Every confirmed head sends a peak report like a locked head, measured at the
strongest lag: ``pos = t + pre_len + ls``, ``on_time = P(ls)``, ``early`` and
``late`` the powers at ``ls - 1`` and ``ls + 1`` (0 for a neighbour outside
the window), ``value`` the values at ``ls``, and ``value_early`` and
``value_late`` the half-symbol values ``H(ls)`` and ``H(ls + 1)``.
``hfs_trk`` therefore corrects the timing drift of the confirmation frame
before the first locked frame. When ``ls`` is the last lag of the window the
timing fields are 0, because ``H(ls + 1)`` lies outside it. The first
confirmation report after code search carries ``distance = t + pre_len - u``,
where ``u`` is the position of the last search report, and every later one
carries ``F``.

The first confirmation after code search can find its data already in the
sample ring. Its request goes out only when the search window closes, at the
last search report's ``last_idx = S``, and with rotating heads the predicted
head can lie so close behind the search peak that the TRACK window began
before ``S``. The correlator then reads its blocks back to back, about 47
symbols for 81 lags at FH945, so the window closes well after its own last
symbol and its update would miss the deadline. That report therefore carries

::

  last_idx = max(t + pre_len + fsw + L - 1, S + bsw + fsw + L - 1)

as if its window had begun at ``S`` (unsigned 32-bit indices, compared as the
signed difference of the two). Every later confirmation and every locked head
is requested a frame ahead of its data and keeps ``t0 + pre_len + fsw + L - 1``.
In ``make test-top_rotating`` at FH945, seed 227, the search window closes at
``S = 22552`` and the TRACK window spans 21987 to 22577, so the confirmation
carries ``last_idx = 23142``. With 22577 the engine would finish its timing
update at symbol 22612, past the deadline, and the lock would start with
``I = 0``.

Locked
------

For each head ``k`` at ``t0`` the frame event is raised one cycle after the
beat of symbol ``t0 - 1``, which is well before the beat of ``t0``. Then these
requests go out, in this order:

* TRACK at ``first = t0 + pre_len``, ``lag_first = -bsw``,
  ``lags = bsw + fsw + 1``, with the head's state,
* the two alias windows while the frame-rate alias check measures
  (Frame-rate alias),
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
path ``le`` and, at the reference lag ``lr``, the values, the half-symbol
values ``H(lr)`` and ``H(lr + 1)`` and the powers at ``lr - 1``, ``lr``,
``lr + 1`` (0 for a lag outside the window).
The head is a hit when ``ls`` is significant. After the window
``Pm = Pm + ((P(ls) - Pm) >>> thr_avg_shift)``, on hits and misses alike, so
the level follows a common fade.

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
heads in a row. The report of the switching head still carries ``pos`` and
``value`` of the old reference, and its ``value_next`` carries the values at
the new one, so that ``hfs_trk`` measures the carrier on one physical path in
both heads.

The next head starts at ``t0 + F + d``, ``d`` being the move. A move shifts
the reference lag by ``-d`` and raises ``boundary_move``, and the event of the
next head reports it. Each hit sends a peak report (``pair`` set when the
previous head was also a hit, ``distance = F`` even after missed heads,
``pos = t0 + pre_len + lr``, ``pos_next`` the same for the reference after a
switch, ``early``, ``on_time`` and ``late`` the powers at ``lr - 1``, ``lr``
and ``lr + 1``, ``value`` the values at ``lr``, ``value_early`` and
``value_late`` the half-symbol values ``H(lr)`` and ``H(lr + 1)``, and
``last_idx = t0 + pre_len + fsw + L - 1``).

The timing loop follows the reference path, so the timing fields of a report
(``early``, ``on_time``, ``late``, ``value_early`` and ``value_late``) carry
the reading at ``lr`` only when the loop follows that path from then on and
the reading measures it, which is when all of these hold:

* the head does not switch the reference,
* ``lr`` is significant by the test above, with the head's ``Pm`` before its
  update,
* ``lr + 1`` lies in the window, so that ``H(lr + 1)`` is there.

Otherwise the five fields are 0, which ``hfs_trk`` reads as no error: it does
not step the sampling, leaves ``I`` alone and counts no settling step (see the
tracking section). The next hit measures the reference again, which after a
switch is the new one. We need this when the reference fades. For example,
once the first of two paths at 0 and +100 has dropped by 30 dB, the old
reference holds it 20 dB under the new one, and the early-late reading there
is mostly noise and the body data that the later path carries into that lag.
A switching head that follows a miss is unpaired as well, so the loop aligns
again on the first reading of the new path. In ``make test-acq_switch_offset``
the later path lies a quarter symbol off the sampling of the first, and the
head after the switch steps the sampling by 0.233 symbol, after which no
step reaches 0.01 symbol and ``I`` stays within 1.5 ppm of its value before
the fade.

Note that a reference on the last lag of the window never gets a timing
reading, so the sampling then runs on the integral alone. ``fsw`` should
therefore reach at least one lag past the latest path that can become the
reference.

A miss counts toward ``loss_count`` (0 counts as 1). When that many heads in a
row are missed the lock is lost: ``lock_lost`` pulses, the loops hold, and the
unit returns to code search. The losses since the last coarse stage are
counted, together with the alias exits (False lock), and at ``reacq_limit``
(0 counts as 1) the unit returns to coarse stage 1 instead (or code search
when ``coarse_bypass`` is set). Every change from LOCKED to SEARCH counts
except the one of a mode commit, and entering coarse stage 1 clears the
count. A lock that
is lost in a deep fade is usually right about its carrier, and code search
with the held carrier word relocks fastest once the heads return, so that
search does not give up on quiet windows. Until it leaves code search (to
confirm or to the coarse stages) a timeout restarts it with the count cleared
whenever no window before the closing one held a candidate. The closing window
is left out because its peak may be the first head back, which the next window
pairs. Only a timeout after heads were heard goes to coarse stage 1. Without
this rule the timeout of ``top_fade_all`` fell just before the signal came
back, and the coarse window that straddled the return measured corrections of
-145 and +366 kHz, so neither seed relocked within 12 frames. With it both
seeds relock at frame 30.36, 2.8 frames after the signal returns. A pending wrap
candidate is dropped on lock for the same reason, since a wrap step would move
the held word by 756 kHz.

The phase index of the locked heads starts at the confirmed head's index and
advances by one per frame event, wrapping to 0 after entry
``phase_count - 1``. Every frame event, every TRACK and CIR request and so
every CIR, PN-removal job and output frame carries it. A head whose own-phase
peak is missing is a miss like any other.

False lock
----------

A lock that is off by a multiple of the frame rate (1,800 Hz at FH420)
tracks the heads perfectly well, but the body carriers are ruined. Two rules
catch it, and either one drops the lock with a pulse on ``false_lock`` and
``lock_lost``. After the MER rule the loops hold and the unit returns to
coarse stage 1 (code search with ``coarse_bypass``). The alias rule has read
the offset, so it corrects the carrier word first and returns to code search.

The alias rule runs while ``alias_exit`` is not 0, whatever ``alias_heads``
holds. Every locked head, the confirmed one included, then gets the two alias
windows of Frame-rate alias, and ``hfs_acq_alias`` reads their beats
``v1`` (the earlier window) and ``v2``. With ``s(v) = v >>> 8`` per component,

::

  xr = sum_a (s(v1.re) s(v2.re) + s(v1.im) s(v2.im))      (34-bit signed)
  xi = sum_a (s(v1.re) s(v2.im) - s(v1.im) s(v2.re))

The head reads an alias when ``xr <= 0``, or else when

::

  512 (|xi| >> n) F > 804 (xr >> n) S

where ``S`` is the span of the side used and ``n`` is the smallest shift that
leaves both ``|xi| >> n`` and ``xr >> n`` below 2^16. The phase of
``x = xr + j xi`` is ``pi f T S`` for a residual ``f``, and 804/256 stands for pi, so the test
compares the tangent of that phase with the phase of half a frame rate,
``pi S / (2 F)``. The tangent puts the threshold slightly below half the frame
rate, by 3% at the longest span of FH945.

Heads that read an alias in a row form a run. The lock is dropped at the head
that gives the run at least ``alias_exit`` heads which are sure by the rule
of Frame-rate alias, or 15 heads. A head without usable windows leaves the
run as it is, a head that reads no alias empties it, and every state change
clears it. At 20 dB a head with ``b = 0`` reads about 270 Hz RMS against the
880 Hz threshold, so a right lock reads an alias on about one head in a
thousand and four in a row practically never. A head that repeats 83 chips
reads an alias on a right lock about once in three, which is why the run must
be sure as well as long. Such heads need 12 in a row. A lock one frame rate
off reads an alias on nearly every head, so with heads of ``b = 0`` it is left
``alias_exit`` heads after it was gained.

While the rule is on, a head past the alias check that reads an alias sends
its alias report to ``hfs_trk`` as well, with the fields of Frame-rate alias.
The reports of one run form a check of their own: ``pair`` is set on the
first one sent in the run, and the head that completes the run sets
``alias_last``. When that head belongs to the alias check, its report closes
the check instead, so the check heads of the run are summed too. ``hfs_trk``
then moves the carrier word by the multiple of the frame rate that the run
read, and the lock ends in the cycle that report leaves. The unit goes
straight to code search on the corrected word, as after a loss of lock
(Locked). We skip the coarse stages because they measure the carrier
afresh, and on a channel that pulls the D=50 estimate past half a frame
rate they land on the same alias again. A relock that is still off is left
by the same rule, which watches every lock. The exit counts toward
``reacq_limit`` like a loss, so a channel that biases the alias reading
itself cannot cycle between lock, exit and relock for ever. The exit that
reaches the limit still sends its report, so the word is moved, and then
goes to coarse stage 1 (code search with ``coarse_bypass``). For example, ``make test-acq_alias_exit`` locks 3,577 Hz off at
0 dB, the run of four heads moves the word to -23 Hz, and code search relocks
without a coarse stage.

Every alias report waits until the head's reading is complete and symbol
``p + b + 2L - 1`` has been received. For an early pair that is up to ``L``
symbols after the reading, and an exit waits with its report.

The MER rule uses the MER of the equalized frames. While locked, each MER
report whose frame index is at or after the first frame of the present lock is
compared with ``mer_floor``. When ``mer_frames`` reports in a row are below it
(0 turns the rule off), the lock is dropped. The count restarts on every lock
and on every report at or above the floor. Reports arrive about 1.6 frames
after their head, so a false lock is left about ``mer_frames + 2`` frames
after it was gained.

The rule sees only what the MER estimate of ``hfs_eq`` shows. That estimate
is decision-directed, so even a frame of wrong decisions reads a finite MER,
and at FH420 an offset of 1,800 Hz is 0.9 carrier spacings, which leaves each
carrier holding mostly its neighbour's symbol. ``mer_floor`` must lie below
the MER of normal operation and above what such a lock reads, and a lock
exactly one frame rate off can read above it (16.8 dB at 20 dB SNR in
``make test-top_false_lock``, because every carrier holds its neighbour's
symbol with clean decisions). The alias rule has no such gap.

The frame-rate alias check below prevents most of these locks at the source.
The two rules are the net under it, and the MER rule also catches a lock that
is off for any other reason. Note that the relock after an MER drop rests on
a fresh coarse estimate, which at 0 dB can land on an alias again, and the
alias rule then drops that lock as well.

Mode commit
-----------

A commit that changes the head mode (``mode_commit``) restarts the
acquisition one cycle after the pulse, once the geometry (``L``, ``G`` and
``F``, which the unit registers from ``cfg``) has followed the new mode. Code
search restarts from the next symbol with the loops holding their words, or
the running coarse stage restarts, and a locked unit drops its lock
(``lock_lost`` pulses, which counts as a loss but not toward
``reacq_limit``). In SETTLE the unit only waits two cycles longer.

When a locked frame event was sent since the last discard, the unit also
sends one event with ``discard`` set and ``locked`` clear two cycles after the
pulse (``t0`` the next symbol, ``frame`` the index the next locked event will
carry, ``mode`` the new mode). ``hfs_sched`` drops every frame in flight on it
without output and counts each one (``MODE_DISCARD_COUNT``). The event takes
no frame index, so the frame indices on the output skip exactly the
discarded frames. A commit of other fields does not reach the unit.

Long-echo scan requests
-----------------------

``hfs_acq_echo`` scans for echoes beyond the tracking window while locked.
Its requests are TRACK passes at ``first = t0 + pre_len`` with its own lag
range, served after the head's TRACK, CIR and alias requests, one at a time.
Their beats go to the scan only and never reach the peak logic of the unit.

State machine
-------------

=========== ============================================== ===========
state       leaves when                                    to
=========== ============================================== ===========
SETTLE      ``settle_syms`` symbols received               COARSE1, or
                                                           SEARCH with
                                                           bypass
COARSE1     correction applied                             COARSE2
COARSE1     correction skipped, or quiet window            COARSE1
COARSE2     correction applied                             SEARCH
COARSE2     correction skipped, or quiet window            COARSE2
SEARCH      paired peak (one-entry table)                  CONFIRM
SEARCH      unique slip (rotating heads)                   CONFIRM
SEARCH      failed lookup (rotating heads)                 IDENT
SEARCH,     timeout, wrap candidate pending                SEARCH
IDENT
SEARCH,     timeout after a loss, nothing heard before     SEARCH
IDENT       the closing window
SEARCH,     timeout, no candidate                          COARSE1, or
IDENT                                                      SEARCH with
                                                           bypass
IDENT       unique slip                                    CONFIRM
IDENT       ``max(ident_retries, 1)`` failed lookups       SEARCH
CONFIRM     confirmations complete                         LOCKED
CONFIRM     miss                                           SEARCH
LOCKED      ``loss_count`` misses, below ``reacq_limit``   SEARCH
LOCKED      ``loss_count`` misses, at ``reacq_limit``      COARSE1
LOCKED      ``mer_frames`` low MER reports                 COARSE1, or
                                                           SEARCH with
                                                           bypass
LOCKED      ``alias_exit`` alias readings in a row,        SEARCH
            below ``reacq_limit``
LOCKED      ``alias_exit`` alias readings in a row, at     COARSE1, or
            ``reacq_limit``                                SEARCH with
                                                           bypass
COARSE1,    mode commit                                    the same
COARSE2                                                    state
SEARCH to   mode commit                                    SEARCH
LOCKED
any         stream break (``brk``)                         SETTLE
=========== ============================================== ===========

SETTLE also holds while the configuration cannot run: ``pn_base`` or
``phase_count`` is 0, or a coarse delay is 0 without ``coarse_bypass``. The
register reset values are such a configuration, so after a core reset the
unit waits for software to commit a usable set.

Every transition raises ``corr_flush`` for one cycle, so no request of the
old state is served afterwards. A request that waits for the correlator is
held as it was first offered until it is taken or flushed, even when a commit
changes the configuration or the table answer underneath it. The one exception is SEARCH to IDENT, which
keeps the running windows. The stream break also marks the first frame event
after the next lock with ``discard``.

Frame-rate alias
----------------

The fine loop measures between heads ``F`` symbols apart, so it cannot tell
a residual of ``f`` from ``f +/- 1800 Hz`` at FH420. A D=50 estimate with
part of its products taken from body data can leave a residual beyond 900 Hz
(about 770 Hz RMS at low SNR), and the loop then locks 1,800 Hz off. The
cure is a phase measured inside one head, where chips ``i`` and ``i + L`` are
equal for ``0 <= i < G - L``.

No extra correlator mode is needed for it. We measure on the reference path,
as the fine loop does, at ``p = t0 + lr``. With ``b = (L - s) mod L`` for the
head's shift ``s``, the base-sequence window at ``p + b`` lies wholly in the
head as that path carries it. The window ``L`` earlier repeats its first ``b``
chips, and the window ``L`` later repeats its last ``r = min(G - L - b, L)``
chips (0 when ``b >= G - L``), the rest of each being body data. Windows
placed at the boundary instead would measure the earliest path, which with a
strong pre-echo is the weaker one. We use the side with the
longer repeat, the late one on a tie, when that repeat is at least 32 chips.
The check measures at least ``alias_heads`` heads (0 turns it off), starting
with the head whose confirmation completed the lock and going on with the
locked heads until they are sure (below). A head whose longer side is too
short is skipped without counting.
For each measured head the unit issues two SEARCH requests of one lag each:

============ ===================== ===================== ===========
side         first window          second window         span ``S``
============ ===================== ===================== ===========
early        ``p + b - L``         ``p + b``             ``L + b``
late         ``p + b``             ``p + b + L``         ``L + r``
============ ===================== ===================== ===========

For a locked head ``lr`` is the reference lag at its frame event, so a switch
decided on the head's own tracking window moves the windows of the next head
only. The confirmed head has ``p = t + ls``, its strongest lag.

A locked head issues them between its TRACK and CIR requests, once the
shift of its entry has been read. They go ahead of the CIR request because
its last block waits for samples well past the end of an early-side pair,
and behind it the report came too late for its own update (``make
test-acq_rotate`` lost its correction to the deadline this way). The
confirmed head issues them as soon as the lock is entered, with the table
answer read during confirmation, because the flush
of that transition would drop requests queued behind the confirmation window.
The two beats go to ``hfs_trk`` as one alias report (``alias_pair`` set,
``value`` the second beat, ``value_next`` the first, ``head_len = S``,
``frame_len = F``, ``pos = pos_next = p``, ``last_idx = p + b + 2L - 1``
on either side, ``pair`` set on the first report of the check and
``alias_last`` on the last). Heads measured for the alias rule alone report
only while they read an alias (False lock). Every report is sent only once
symbol ``p + b + 2L - 1`` has been received, even for an early pair whose
beats are
ready sooner. Sent at once, its update could be presented while the tracking
update of the same head still waits in the carrier NCO, which holds one
update, and with the end of its own window as ``last_idx`` it missed its
deadline at ``apply_offset = 32`` (``make test-top_rotating``, seed 201). The phase of ``sum_a conj(value_next_a)
value_a`` is ``2 pi f T S / 2``, because the repeated parts of the two
windows are centred ``S / 2`` symbols apart (210 at FH420 for ``b = 0``),
which is unambiguous up to 18 kHz. ``hfs_trk`` sums the reports and corrects
only the whole multiples of the frame rate, which the fine loop cannot see
(see the tracking section).

The error of one report falls with its repeat roughly as
``sqrt(L - r) / (r (L + r))``, because the body chips of the partial window
act as noise of full power. A head with ``b = 0`` reads about 270 Hz RMS at
20 dB, and by that rule a late side of 40 chips reads near 2 kHz. With the
late side alone, a table whose heads mostly have ``b`` above 100
(``make test-top_table_ambiguous``) moved a right lock 1,800 Hz off after
four heads. With the longer side every head at FH420 repeats at least 83
chips (217 at FH945). Using both sides of a head would add little and does
harm, because ``hfs_trk`` turns the summed phase into a multiple of the frame
rate with the span of the last report alone. Spans then differ by up to a
factor of 1.5, and a 1,755 Hz alias was read as two frame rates in
``make test-acq_rotate``. With one side the spans of a check lie within 25%
of each other at FH420 (30% at FH945), which still rounds a single frame
rate correctly.

A short repeat reads too coarsely to be used alone. A head that repeats 83
chips reads about 920 Hz RMS at 20 dB by the rule above, so the sum of two
such heads crosses half the frame rate on a right lock about once in six
checks, and ``hfs_trk`` then moves the word a frame rate off. We therefore
judge a set of heads by the error of their sum as ``hfs_trk`` forms it, in
which each report weighs by its repeat and the phase is scaled by the mean
span. The set is sure when that error, taken against the frame rate, is at
most that of one head with ``b = 0`` at FH420:

::

  3 F^2 A M^2 <= B^2 T^2

Here ``M`` is the number of heads in the set, and ``A``, ``B`` and ``T`` are
the sums of ``2L - S``, ``S - L`` and ``S`` over them, with ``S`` the span of
each head's reading (so ``S - L`` is its repeat). Both sides are exact
unsigned integers of at most 54 bits. A head with ``b = 0`` at FH420 is sure
on its own (4.76e9 against 4.80e9), as is every head at FH945, whereas heads
of 83 chips at FH420 need 12 of them.

The check ends with the first measured head at which it holds at least
``alias_heads`` heads and these are sure, or at which it holds 15 heads, and
that head's report carries ``alias_last``. The limit of 15 keeps the report
count of ``hfs_trk`` (4 bits) from wrapping. It is never reached at FH420 or
FH945, where 12 heads are always sure. For example, with ``alias_heads = 2``
a check of two heads with ``b = 0`` ends after two heads, while with a
one-entry table of ``b = 82`` (a late repeat of 83 chips) it takes 12 heads
and holds 11 frame events of every lock.

With rotating heads the coarse stages need this measurement more than with a
one-entry table of shift 0. When the base window of a coarse stage reaches
past the head into the body (``b`` above ``G - L - D``), the body products
can move the D=50 estimate by more than 900 Hz even at 20 dB (1,439 Hz in
``make test-acq_rotate``). A lock that the measurement misses is left by the
MER rule (False lock).

Frames wait for the check. While ``alias_heads`` is not 0, the frame events
of a lock carry ``locked`` and ``discard`` clear until the report with
``alias_last`` has been sent, so ``hfs_sched`` starts no frame from them and
nothing is delivered. They still take frame indices, and their heads are
tracked, reported and sent to ``hfs_chest`` as usual. The first delivered
event is that of the head after the last measured one, which starts well after
the correction applies (``p + b + 2L - 1 + apply_offset`` is far below
``t0 + F``). A stream break that is still to be reported waits for the first
delivered event. Because the confirmed head counts, ``alias_heads = 1``
holds nothing back when the confirmed head is sure on its own, and
``alias_heads = 2`` holds at least the first locked event of every lock.

Frames also wait for the long-echo scan while ``scan_enable`` is set. Its
``settled`` output stays low from every state change until a complete scan has
published its far paths and each of them has been measured on a later head, so
the channel estimate of every delivered frame carries a long echo at its true
delay and never its circular image. Events of a lock carry ``locked`` and
``discard`` clear until both the alias check and the scan allow delivery. The relock after a loss is checked again, because a relock from
the coarse stages can land on an alias as easily as the first lock.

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
stream, so both loops are closed. Every test also compares each update of
``hfs_trk`` with the bit-true model over DPI (see the tracking section), and
the correlator and acquisition checkers read the recorded vectors after the
run.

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
trk_deadline       ``apply_offset = 0``               every update skipped but at times
                                                      the first confirmation's, sticky
                                                      error
trk_dpll           150 Hz, coarse bypassed            at most 3 Hz RMS over 16 locked
                                                      frames
================== ================================== =======================================

A first path that fades for 40 frames and returns while a later path at +100
holds (the anchor rule above) runs at the top level in ``top_prepath_fade``,
whose generator schedule fades each path on its own. In ``acq_alias_0db`` the
D=50 stage leaves -951 Hz, the fine loop runs to -1,811 Hz, and the alias
correction after four locked heads brings it to -11 Hz.

The testbench in ``dv/acq`` closes the same loops around ``hfs_corr``,
``hfs_acq`` and ``hfs_trk`` (FH420, ``pn_taps = 0x1D``, 20 dB, 50 ppm unless
noted) and adds what the unit needs from ``hfs_regs`` and ``hfs_eq``: the
phase table and its slip map, both answering one cycle after the address,
and an MER report for each locked frame two frame events later, which is good
while the carrier residual is inside the fine range and bad otherwise. The
tests with rotating heads run with ``alias_heads = 2``. Every test also
checks that each locked frame event lies within one symbol of a true head and
carries that head's phase index, that the carrier residual at the last frame
event is inside the fine range, and runs the correlator and acquisition
checkers, which follow the identification bit-true.

================== ================================== =======================================
test               stimulus                           checks
================== ================================== =======================================
acq_rotate         200 kHz, eight-entry table with    first locked head by 10.4 frames, the
                   distinct differences,              index wraps to 0, lock held
                   ``alias_exit = 4``
acq_rotate_late    FH945, 200 kHz, the 200-entry      ``I`` at the first frame event between
                   table of ``top_rotating``,         half and one and a half times the clock
                   ``apply_offset = 32``, the search  error, no update skipped before lock,
                   window of the identified head      lock held
                   closes 565 symbols after the
                   predicted TRACK window begins
acq_ambiguous      100 kHz, table 0, 10, 20, 30       ambiguous lookups retried in IDENT and
                   (three differences of 10),         counted, lock on the right phases
                   ``ident_retries = 4``
acq_ident_fail     100 kHz, table 0, 10, ..., 70      identification abandoned and counted,
                   (seven differences of 10),         code search restarted, lock
                   ``ident_retries = 1``
acq_false_lock     200 kHz, 0 dB, ``alias_heads =     first lock a multiple of 1,800 Hz off,
                   0``, ``mer_frames = 3``            dropped by the MER rule, coarse stages
                                                      rerun, no frame event after the relock
                                                      off by the alias
acq_alias_exit     as ``acq_false_lock`` with         the same, the lock dropped by the alias
                   ``mer_frames = 0`` and             rule, and the relock reached from code
                   ``alias_exit = 4``                 search without a coarse stage
acq_alias_twice    20 kHz, coarse stages bypassed,    two locks a frame rate off, each left
                   carrier held one frame rate off    after ``alias_exit`` heads with a report
                   until each of two locks,           that moves the word into the fine range,
                   ``alias_heads = 0``,               relock from code search every time, the
                   ``alias_exit = 4``,                third lock held inside the fine range
                   ``reacq_limit = 3``
acq_alias_limit    as ``acq_alias_twice`` with        both locks left, the second exit sends
                   ``reacq_limit = 2``                the unit to coarse stage 1, the third
                                                      lock holds eight events inside the fine
                                                      range
acq_mode_commit    50 kHz, eight-entry table, mode    one unlocked discard event, one loss,
                   commit after lock                  relock without the coarse stages, no
                                                      frame index taken by the discard
acq_alias_sides    200 kHz, the 16-entry table of     lock held, alias windows on the
                   ``top_table_ambiguous``,           longer side of every head
                   ``alias_heads = 4``,
                   ``alias_exit = 4``
acq_alias_repeat   200 kHz, 22 dB, four entries whose lock held, no frame delivered with a
                   longer sides repeat 83 to 85       frame-rate alias, the check holds the
                   chips, ``alias_heads = 2``,        frames until its heads are sure
                   ``alias_exit = 4``
acq_deep_fade      200 kHz, one entry, 16 heads at    lock lost, code search holds the
                   -60 dB after lock                  carrier word through the fade, relock
                                                      within 12 frames of the fade end,
                                                      carrier NCO inside 250 kHz throughout
acq_fade_eight     as ``acq_deep_fade`` with eight    the same
                   heads and ``loss_count = 4``
================== ================================== =======================================

With ``alias_heads`` above 0 every test also checks that no delivered frame
event carries a residual beyond the fine range and that each lock holds
its first events back, and the checker follows the alias requests and
reports and the ``locked`` bit of every event of the first lock bit-true.
With ``alias_exit`` above 0 the checker also forms the alias reading of every
head of the first lock from its window beats, and checks that the lock ends
exactly at the head that completes the run.

Test vectors
------------

Besides the correlator files the testbench writes ``acq_cfg.txt`` with one
record of the acquisition configuration: ``settle_syms coarse_bypass
coarse_d1 coarse_d2 coarse_avg wrap_dist search_eta search_adapt_shift
search_timeout confirm_count bsw fsw switch_margin switch_frames path_thr
thr_floor thr_avg_shift loss_count reacq_limit phase_count alias_heads
alias_exit`` (all unsigned, ``alias_exit`` read as 0 where a record lacks it),
constant during a run. ``frame.txt`` holds one record per frame event: ``t0 frame phase locked move discard``, where
``move`` is -1, 0 or 1. An event of a lock that waits for the alias check has
``locked`` and ``discard`` both 0. ``acq_trace.txt`` holds one record per state change:
``idx state``, where ``idx`` is the latest symbol index and ``state`` the
``hfs_acq_state_e`` value entered.

With rotating heads the checker also reads ``phases.txt`` (``index state
shift``, one record per table entry), from which it builds the slip map as
``hfs_regs`` does.
