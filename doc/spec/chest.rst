Channel estimation (hfs_chest)
==============================

``hfs_chest`` turns the circular correlation of every head into a sparse
channel estimate per antenna. It takes the CIR beats of ``hfs_corr``, scales
them to tap units, rotates and re-indexes the running average of the previous
heads onto the new head, averages, measures the noise floor on lags where no
path can be, and keeps the strongest taps above a threshold with their
positions. The taps leave as a burst of tap beats followed by one
``cir_done`` beat per antenna, as set out in the conventions section.

Every antenna has its own lane with its own CIR average RAM. The lanes run
in parallel on the same beats and hand their results to the output in
antenna order.

Ports
-----

===================== ===== =========================================================
port                  dir   meaning
===================== ===== =========================================================
``clk``, ``rst_n``    in    core clock, asynchronous active-low reset
``cfg``               in    ``hfs_chest_cfg_t``: ``avg_shift``, ``thr_factor``, ``taps``
``margin``            in    ``acq.margin`` of the active configuration
``pn_taps``           in    ``acq.pn_taps`` of the active configuration
``cir_req_valid``     in    a CIR request was taken by the correlator
``cir_req_state``     in    chip state of that request (head chip 0)
``frame_valid``       in    frame event pulse from ``hfs_acq``
``frame_event``       in    ``hfs_frame_event_t``
``lock_gained``       in    pulse from ``hfs_acq`` on entry to the locked state
``long_echo``         in    long-echo flag of the scan in ``hfs_acq`` (level)
``span_echo``         in    span flag of the scan in ``hfs_acq`` (level)
``far_paths``         in    ``hfs_echo_far_t``: true delays published by the scan
``corr_rsp_valid``    in    correlator beat
``corr_rsp``          in    ``RSP_T`` (``hfs_corr_rsp_t``)
``corr_value``        in    ``hfs_acc_t [CFG.antennas-1:0]``
``tap_valid``         out   one beat per retained tap
``tap``               out   ``hfs_tap_beat_t``
``cir_done_valid``    out   one beat per head and antenna, after its taps
``cir_done``          out   ``hfs_cir_done_t``
``drift_valid``       out   a drift report waits for ``hfs_trk``
``drift_ready``       in    ``hfs_trk`` takes the report in this cycle
``drift``             out   ``hfs_drift_t``: ``locked``, ``pos``, ``last_idx``, ``re``, ``im``
``drift_lost``        out   one-cycle pulse when a waiting report is replaced
``busy``              out   a head is being processed
``overrun``           out   sticky: a CIR beat arrived while the unit was busy
===================== ===== =========================================================

Beats with ``pass`` equal to ``HFS_PASS_CIR`` make the CIR passes. Of the
other beats only the measurement blocks of the far slots are taken (see
Echoes beyond ``L - m``), and the rest are ignored.

Notation
--------

``L = 2^d - 1`` with d the degree, ``G = pre_len + L + post_len`` and
``m = margin``. The lag index of a beat is ``i = lag + m``, from 0 to
``L - 1``. A path of delay p shows at lag p for ``-m <= p <= G - L - m``.
This range is the clean estimation span. At FH420 it runs from -m to
``165 - m``, and at FH945 from -m to ``434 - m``. With m = 20 at FH420 the
span runs from -20 to 145 symbols, and at FH945 from -20 to 414.

``>>>`` is an arithmetic right shift (floor). ``rnd(v, s)`` is
``(v + 2^(s-1)) >>> s`` for s > 0 and v for s = 0, which rounds half up.
``satN(v)`` clips v to the N-bit signed range. Complex operations work on
``re`` and ``im`` separately unless a formula says otherwise.

Per-head operation
------------------

Configuration
~~~~~~~~~~~~~

The unit keeps the mode (degree, pre_len, post_len) of the last frame event
and adds up the ``move`` fields of every event since the previous completed
CIR pass (``HFS_MOVE_EARLY`` counts -1, ``HFS_MOVE_LATE`` +1) into the
re-index distance D, clipped to -4 to +4 after every event. On the first beat
of a CIR pass it takes the mode, ``margin``, ``cfg`` and D for the whole
head. An event in the same cycle as that beat counts for the next pass.
The unit also keeps ``cir_req_state`` of the last CIR request taken
(``cir_req_valid``). The requests of two heads lie a frame apart, so that
state belongs to the next CIR pass. The
average is *restarted* on this head when any of these holds:

* it is the first head after reset,
* an event with ``discard`` set arrived since the previous completed pass,
* a lock began since the previous completed pass,
* degree, pre_len, post_len or margin differ from the previous completed pass.

``hfs_acq`` pulses ``lock_gained`` when it enters the locked state, which it
does once for every lock, whether it follows a loss, an alias exit, a mode
commit or a stream break. Every CIR pass of the new lock comes after the
pulse. A pulse in the same cycle as the first beat of a pass, or later during
that pass, counts for the next pass, as an event does. A pass completes with
its ``last`` beat, and only then are its moves, its discard and its lock start
used up.

The retained tap count limit is ``n_max = taps`` when ``1 <= taps <=
CFG.cir_taps``, and ``CFG.cir_taps`` otherwise.

Input scaling
~~~~~~~~~~~~~

Each beat value ``c`` (24-bit, per antenna and part) becomes a tap-unit value

::

  x(i) = sat18(rnd(c, d - 2))

so that ``x`` is the sample-unit tap with two fractional bits, minus the
m-sequence bias. A single path of chip amplitude A, whose beat reads ``L A``,
gives ``x`` near ``4 A``. We call ``x16(i) = x(i) >>> 2`` and
``a16 = a >>> 2`` the 16-bit tops used for every power.

Phase alignment
~~~~~~~~~~~~~~~

Let ``a_old(i)`` be the stored average of the previous head and
``i' = (i + D) mod L``, the same physical delay against the new boundary.
A head is *aligned* when it is not the first head after reset, no lock began
since the previous completed pass, and degree, pre_len, post_len and margin
equal those of the previous completed pass. Every aligned head forms

::

  pr(i) = x16r(i) a16r_old(i') + x16i(i) a16i_old(i')      (33-bit)
  pi(i) = x16i(i) a16r_old(i') - x16r(i) a16i_old(i')
  zr = sum_i rnd(pr(i), 10),  zi = sum_i rnd(pi(i), 10)     (33-bit, i = 0 .. L-1)

and normalizes z to a unit phasor ``w`` in Q2.14:

1. ``b = max(bitlen(zr), bitlen(zi))``, where ``bitlen(v)`` is the number of
   bits of v without its sign (``bitlen(v) = bitlen(-1 - v)`` for negative
   v, and 0 for 0 and -1). If b is 0, ``w = (16384, 0)`` and steps 2 and 3
   are skipped.
2. ``zs = z >>> (b - 15)`` when b > 15, else ``zs = z << (15 - b)``. Then
   ``w = zs >>> 1``.
3. Six iterations of

   ::

     q  = (wr^2 + wi^2) >>> 14
     f  = (49152 - q) >>> 1
     wr = (wr f) >>> 14,  wi = (wi f) >>> 14

   which pull ``|w|`` to 1 from anywhere between 0.5 and 1.42.

An aligned head restarts its average only for a discard, and then it needs w
for its far slots alone. Unless the average restarts, the previous average is
then rotated by w:

::

  ar_rot(i) = sat18(rnd(ar_old(i') wr - ai_old(i') wi, 14))
  ai_rot(i) = sat18(rnd(ar_old(i') wi + ai_old(i') wr, 14))

Averaging
~~~~~~~~~

With ``s = avg_shift``, the new average is

::

  a(i) = sat18(a_rot(i) + rnd(x(i) - a_rot(i), s))

and ``a(i) = x(i)`` when the average restarts. The unit keeps ``a`` for the
next head.

Noise floor
~~~~~~~~~~~

The off-window lags are ``G - L - m + 1`` to ``L - m - 1``, which no path
inside the span reaches. There are ``2L - G - 1`` of them (89 at FH420 and
76 at FH945). The noise floor uses the first K of them, from index
``i0 = G - L + 1`` upward, where K is the largest of 64, 32, 16 and 8 that
is not above ``2L - G - 1`` and k = log2 K. With fewer than 8 off-window
lags, K is 0 and both floors below are 0.

For a value v over those K lags (``v = x16`` for the raw floor and
``v = a16`` for the averaged one):

::

  Sp = sum (vr^2 + vi^2)                  (38-bit, unsigned)
  S  = sum v                              (per part, 22-bit)
  D  = (Sp << k) - (Sr^2 + Si^2)          (44-bit)
  F  = (max(0, D) + 2^(2k-1)) >> 2k       (32-bit, unsigned)
  mu = rnd(S, k)                          (per part, 16-bit)

so F is the mean power less the power of the mean, rounded half up.
Subtracting the mean removes the m-sequence bias, which at 25 dB SNR is
stronger than the noise on an averaged tap. D is exact and never negative, and
F stays below ``2^31 + 1``. F is formed from the sums, because with averaging
the bias on a16 is about 17 LSB against a noise power of about 32 LSB^2, and
squaring a mean rounded to an integer would move the power of the mean by as
much as the noise. The mean mu enters only the selection below. It is rounded
rather than floored, because a floored mean lies up to 1 LSB off, which on an
averaged noise power of a few LSB^2 lets noise lags pass the threshold.

The noise variance reported for the equalizer is the per-sample noise power
in sample units squared, divided by 16:

::

  noise_var = min(2^24 - 1, max(1, F_raw << (d - 4)))

because a raw tap carries ``L / (L + 1)^2`` of the sample noise power.

Window residual
~~~~~~~~~~~~~~~

The off-window lags hold only noise while every path stays inside the clean
span. An echo past the span brings part of the previous body into the CIR
window, and that data spreads over every lag, so the raw floor takes it for
noise. At FH420 a -6 dB echo at 300 symbols lifts the floor about 70 times
above the noise at 25 dB SNR, and the MMSE weights then shrink every carrier.
No lag escapes it, but the last window samples do: a path of delay p fills
window sample n with its own head chips once ``n >= p - (G - L - m)``.

When the head sends a far slot or ``span_echo`` is high on its first beat, and
``pre_len + post_len >= 16``, ``noise_var`` comes from the last 16 window
samples instead. We rebuild them from this head's raw lags less the estimate.
With the estimate

::

  y(i) = h'(i)  retained lag, the output value with bias and gain
  y(i) = v'(k') image lag of a far tap sent by this antenna, its rotated sent value
  y(i) = 0      every other lag

and ``c(k)`` the LFSR output bit of head chip k (bit 0 of the state, starting
from ``cir_req_state`` and stepped k times with ``pn_taps``), the unit forms
for q = 0 to 15

::

  s(q) = sum over i with c(G - 1 - q - i) = 1 of (x(i) - y(i))
  Y    = sum over i of y(i)
  u(q) = sat18(2 s(q) + Y)
  noise_var = min(2^24 - 1, max(1, (sum_q ur(q)^2 + ui(q)^2) >> 12))

``u(q)`` is window sample ``L - 1 - q`` less the estimate, in tap units, up
to its sign. The retained values ``h'(i)`` are formed from the corrected
averages ``a'(i)``, so the share of a far tap enters the estimate only once,
through its image lag. This works because the circular correlation with an m-sequence
inverts by summing the lags whose chip takes the value that occurs once more
than the other, and the chip polarity only flips the sign. ``Y`` puts back the
m-sequence bias that this sum of the estimate leaves out. A retained lag past
the clean span enters with its gain, because the last window samples hold the
whole path.

Sixteen complex samples give the variance within about 25% RMS. That is
plenty, because for a -6 dB echo at 25 dB SNR the MMSE weights lose less than
0.03 dB anywhere between half and twice the true variance. The samples stay
clean for paths up to ``G - m - 16`` (384 symbols at FH420 and 909 at FH945
with m = 20). A later path brings its previous body into them too, and no
estimate can take that out. Such a head holds the variance instead (see Late
echoes below). Note that the residual also holds whatever the estimate
misses. On the head before a published delay is first sent, its circular tap
is retained with only part of the echo, so that head reads high.

Late echoes
~~~~~~~~~~~

A head is *late* when, on its first beat, some ``far_paths.valid[j]`` is set
with ``far_paths.delay[j] > G - m - 16``. On a late head that uses the window
residual, the lane sends the ``noise_var`` of its last head that used the
window residual and was not late. When the lane has had no such head since
reset or since its last head that was not aligned, it sends the value computed
from its own residual. A head that is not aligned forgets the held value before
it chooses its own, so a new lock never uses the variance of the previous one.
A discard on an aligned head keeps the held value, and every head that uses
the window residual and is not late replaces it. The residual pass runs on late
heads as well, so the timing does not change.

An echo that is already late on the first locked head (410 at FH420 with
m = 20) leaves nothing to hold, so its variance still reads 60 to 150 times the
noise. The off-window floor of earlier heads is no substitute, because an
unpublished long echo lifts it just as much.

Threshold and selection
~~~~~~~~~~~~~~~~~~~~~~~

With ``mu_avg`` the mean of the averaged floor, ``e(i) = sat16(a16(i) -
mu_avg)`` per part, ``P(i) = er(i)^2 + ei(i)^2`` (32-bit) and

::

  T = min(2^32 - 1, (F_avg thr_factor) >> 4)

(``thr_factor`` is unsigned with four fractional bits), lag i is a candidate
when ``P(i) > T``, unless it is the image of a far lag that wins against it
(see Echoes beyond ``L - m``). Taking the off-window mean off first matters because,
after a few heads of averaging, the floor falls below the power of the
m-sequence bias, and every lag whose noise adds to the bias would pass.

A lag past the clean span (``i > G - L``) must instead exceed the span level
``T4 = min(2^32 - 1, 4 T)``. When a long echo brings its previous body into the
window, the floor is that body rather than noise, and a lag of the body past
the span can pass T. Such a tap would then take a gain of up to 1.5, and the
window residual rebuilt with it would read several times the noise. A real
path past the span clears T4 easily, because the span warning already needs
it.

The candidates are offered in ascending i to an insertion register of
``n_max`` entries, kept in descending P. A candidate goes in
behind every entry whose P is greater than or equal to its own, so on equal
power the lower lag ranks first, and whatever falls past entry ``n_max - 1``
is lost. The result is the ``n <= n_max`` strongest candidates, in that
order.

Bias removal
~~~~~~~~~~~~

The m-sequence bias is estimated from the retained taps alone, because
``c = (L + 1) h - H`` with ``H`` the sum of all paths, so the retained taps
satisfy ``b = S / (L + 1 - n)`` with ``S`` their sum. The unit solves this by
four fixed-point iterations, per part:

::

  S  = sum over retained i of a'(i)      (24-bit)
  b0 = 0
  b(j+1) = (S + n b(j) + 2^(d-1)) >>> d,   j = 0 .. 3

and forms every retained tap as ``h(i) = sat18(a'(i) + b4)``. ``a'(i)`` is the
average less the share of the far taps that the lane sends on this head (see
Far taps in the CIR window), and ``a'(i) = a(i)`` when the lane sends none.

Circular taps past the clean span
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A path of delay p between the clean span and ``L - m`` puts its head chips
into only the last ``G - m - p`` window samples, and the rest of the window
holds its previous body. Its circular tap therefore carries ``(G - m - p) / L``
of the path (0.90 for an echo at 170 at FH420 and 0.93 for one at 450 at
FH945, both with m = 20). We scale it back up on the way out. For a retained
lag past the clean span (``i > G - L``) the unit takes ``k = max(G - i, (L + 1)
/ 2)`` and the gain

::

  r(k)  = (2^15 L + k) div (2 k)              (Q2.14, unsigned 16-bit)
  h'(i) = sat18(rnd(h(i) r(k), 14))

and every other retained lag keeps ``h'(i) = h(i)``. ``div`` is the integer
quotient, so ``r(k)`` is ``2^14 L / k`` rounded half up. The gains come from
a constant table indexed by k, which runs from 128 to 254 at L = 255 and from
256 to 510 at L = 511. The lower bound on k limits the gain to two. It never
applies at FH420 and FH945, where k is at least 166 and 435, and FH595 has no
lag past the clean span.

The gain applies to every retained lag past the span, whether or not
``span_echo`` or a published delay points at it. A noise lag that passes the
threshold there is scaled as well, which costs nothing measurable because
its tap is small.

Output
------

For antenna 0 and then for antenna 1, the unit sends the n retained taps in
insertion-register order, as ``hfs_tap_beat_t`` beats on consecutive cycles:
``frame`` of the CIR beats, ``antenna``, ``index`` 0 to n - 1, ``pos = i - m``,
``value = h'(i)`` and ``last`` on index n - 1. The ``cir_done`` beat follows in
the next cycle with ``noise_var``, ``taps = n``, ``span_warn`` and
``long_echo``. When n is 0, only the ``cir_done`` beat is sent. Far taps of
echoes past ``L - m`` come after the n taps and before the ``cir_done``
beat (see Echoes beyond ``L - m``).

``span_warn`` is set when a lag past the clean span (``i > G - L``, so
``pos > G - L - m``) has ``P(i) > T4`` on this head's average,
when the ``span_echo`` input is high, or when a far slot is sent. The factor
of four keeps noise lags that only just pass T from raising the warning on a
clean channel. A path past the span at least 6 dB above T is therefore flagged
on the first head whose average holds it, which for a -6 dB echo at 25 dB SNR
is the first CIR pass after lock. ``long_echo`` is the ``long_echo`` input.
Both inputs are sampled with the ``cir_done`` beat. A
path beyond G aliases in the circular correlation and cannot be told apart
from a path inside the lag range, and a path near G may not reach the CIR
window at all, so these two flags come from the linear long-echo scan (see
the correlator section). With the scan off, a path between the clean span and
G is estimated at its circular image and its frames are not usable. Only
``SPAN_WARN`` flags it.

Drift report
------------

Every head whose average does not restart yields the correlation z of the
phase alignment in each lane. Summed over the antennas it is the
frame-to-frame carrier phase over every path, each weighted by its power,
and ``hfs_trk`` uses it in lock in place of the phase of the reference path
alone. The unit sends one drift report per such head:

::

  re = sum_a zr_a,   im = sum_a zi_a            (34-bit signed)

``locked`` is the ``locked`` field of the latest frame event, ``pos`` the
first symbol of that head's CIR window, ``t0 + pre_len + post_len - m``, and
``last_idx = pos + L - 1 + 1024``. The report is sent once z is complete in
every lane, which is after the rotation step, and it waits until
``drift_ready``. A new report that finds the previous one still waiting
replaces it and pulses ``drift_lost``. The 1,024 symbols put the update of
``hfs_trk`` far enough past the window for the tracking pass, the CIR passes
and a long-echo chunk to finish first. A head whose average restarts sends
no report, and no report is sent before the first frame event after reset.

Timing
------

A head takes the L beats of the CIR pass, then ``6 L + 2 n + 64`` cycles
before its first output, with n the retained taps (about 3,200 cycles at
FH945 with 64 taps), and ``n + 4`` cycles of output per antenna. A head that
uses the window residual takes ``2 L + 27`` cycles more. A head on which a lane
sends far taps corrects its retained lags between the selection and the bias
step. That step takes ``n max(k, 3) + 4 s + 18`` cycles in a lane with k far
taps of its own and n retained lags, where s is the number of lags of a
slot's sent value (23). A lane without far taps or without retained lags, or a
head whose ``pn_taps`` give no m-sequence, adds nothing. At FH945 with 12 far
taps and 3 retained lags that is 146 cycles, and the largest case in operation,
32 retained lags and 32 far taps, takes 1,134 cycles. The tables of the partial
correlations are built while the head is written and averaged, so they cost no
time. The far slots of a head are rotated one sent lag per cycle (92 cycles for
four slots) while the lanes average, so they cost no time there, and each far
tap adds one cycle of output. The lanes of both
antennas work at the same time. A measurement beat that arrives while a head
is being processed drops its block.
This does not happen with the request order of ``hfs_acq``, because the
beat needs samples far past the CIR window. A CIR pass that starts while the
previous head is still being processed is dropped whole, sets the sticky
``overrun`` output and leaves the average as it was.

The pulse fits run one slot at a time, in slot order, and a fit takes about
880 cycles (one measured lag and fraction per cycle, then one sent lag per
cycle), so four slots are fitted about 3,500 cycles after their last block. A
CIR pass that starts before a fit has begun to write its lags leaves that slot
as its block made it, unfitted and with the lags used as when the fit does not
hold, and a fit that is writing finishes within 26 cycles. The blocks arrive near the end of the head's scan
requests and the next CIR pass a frame later, so neither happens in
operation.

A pass whose beats stop before ``last`` (a flush of the correlator) is
abandoned when a beat of another frame arrives, and that beat starts a new
pass. An abandoned pass leaves the average, the moves and the discard as
they were.

Reset
-----

A reset drops the head in processing without output, clears ``overrun`` and
forgets the average, the far slots, the chip state and the held noise
variance, so the next head restarts them. The core reset also resets the correlator, so no pass continues across it.

Memories
--------

Each lane has one ``hfs_ram_sp`` of 2,048 rows of 36 bits in banks of 512
rows, each row holding ``{im[17:0], re[17:0]}``. The raw scaled values of a
head go into bank 2, which keeps them for the window residual. The averages
alternate between banks 0 and 1: the new average is written into the bank
that does not hold the old one, after which the two swap. This keeps the rows
under the 39-bit macro width (the RAM maps onto one 2,048 x 39 macro) and
avoids any read-after-write hazard when the re-index distance wraps. A head
that corrects its retained lags (see Far taps in the CIR window) writes the
corrected values ``a'(i)`` into bank 3 at row i, and its bias, output and
residual passes take the retained lags from there. The RAM contents are not
reset. Banks 0 to 2 are never read before this head or the previous one has
written them. The residual pass reads every row of bank 3 but uses only the
rows of this head's retained lags, so a row that was never written is read
without effect.

Echoes beyond ``L - m``
-----------------------

An echo inside the guard but beyond ``L - m`` (FH420, m = 20, main path at
0 and a -6 dB echo at 300) shows at lag ``300 - 255 = 45`` in the circular
correlation with ``(G - m - 300) / L`` of its amplitude, so its circular tap
carries the wrong delay and the wrong gain. An echo at 400 puts none of its
chips into the CIR window and does not show at all. The long-echo scan in
``hfs_acq`` finds both at their true delays and publishes up to four of them
(``far_paths``). On every scanned head the unit measures a block of
``FAR_LAGS = 13`` lags around each published delay with linear correlations,
averages every lag in a far slot of its own, fits one pulse to the block and
sends the fitted pulse over ``FAR_SENT = 23`` lags in place of their circular
images.

A block is needed because a path rarely lies on a whole symbol. The pulse of
the matched-filter chain is a raised cosine of roll-off 0.05, so an echo at
300.2 puts about 0.94, 0.23 and -0.16 of its amplitude on lags 300, 301 and
299, and its tails fall off only as ``1 / t`` out to about ten symbols. Sent
at lag 300 alone it leaves 12% of its power out of the estimate, and with its
two neighbours still 4%, about 20 dB below the main path at -6 dB. The block
reaches ``FAR_HALF = 6`` lags either side, which a single correlator block of
24 lags serves in the time of one lag.

The lags cannot simply be sent as measured. Every measured lag also carries
the body data of the earlier paths (see Far slots), about 24 dB below the main
path on one measurement, and thirteen such lags add up to more than the tails
they would recover. We therefore fit the block with a raised-cosine pulse at one of 64
fractions of a symbol. The fit spreads the error over the two parts of one
amplitude instead of thirteen lags, and the pulse supplies the tails, also
beyond the block. Thirteen lags of a pulse at 300.5 still leave 2 to 3% of its
power out, about 21 dB below the main path at -6 dB, so a fitted slot sends
``FAR_SENT_HALF = 11`` lags either side of its delay. More lags gain little,
and 23 leave room for the circular taps of a 32-tap build. Such a build then
has no room for a second fitted fractional slot, which keeps its circular
image (see Per head). A fit
that explains too little of the block (two paths in one block, or the
post-amble of a near path) falls back to the centre lag and its neighbours
that stand out of the block.

Far slots
~~~~~~~~~

Each antenna has four far slots, one per entry of ``hfs_echo_far_t``. A slot
holds a delay p, a valid bit, a measured bit, a count c of its measurements
(saturating at 15), for each of its 13 measured lags ``l(k) = p - 6 + k``
(k = 0 to 12) an average ``f(k)``, and for each of its 23 sent lags
``l'(k') = p - 11 + k'`` (k' = 0 to 22) a sent value ``v(k')`` and a used bit,
together with the number ``t`` of its used lags and a fitted bit. ``f`` and
``v`` have 18-bit parts, and all but ``f`` and ``v`` are shared by the
antennas. Sent lag ``k' = k + 5`` is measured lag k. The sent value is what
the estimate uses of the slot, and the unit keeps all 23 of them in registers.
It is the fitted pulse after a fit that holds (see Pulse fit). Otherwise it is
the average, ``v(k + 5) = f(k)``, and 0 on the ten outer sent lags, which are
then never used.

A measurement block is a run of 13 consecutive correlator beats with
``pass`` equal to ``HFS_PASS_TRACK``, all taken while the unit is idle, whose
first beat follows a beat (of any pass) with ``last`` set, whose lags run
from ``p - 6`` up in steps of one for a valid slot of delay p (the lowest
such slot), and of which only the 13th has ``last`` set. Anything else drops
the beats gathered so far, and nothing of them is used. Each beat is scaled
like a CIR beat, ``x(k) = sat18(rnd(c, d - 2))`` with d the degree of the
last completed pass, and once the block is complete the slot takes all 13
lags at once. With n the count before the block (0 when the slot is not
measured) and

::

  depth = 4 for n >= 8,  3 for n >= 4,  2 for n >= 2,  1 otherwise
  s'    = max(s, depth)

with s the ``avg_shift`` of the last completed pass, every lag becomes

::

  f(k) = x(k)                                   when the slot is not measured
  f(k) = sat18(f(k) + rnd(x(k) - f(k), s'))     otherwise

and c becomes 1 when the slot was not measured and ``min(15, n + 1)``
otherwise. The slot is then measured and not fitted. The linear correlation carries no
m-sequence bias, so nothing is added to ``f`` later. It does carry the data
of the earlier paths, which at FH420 with an echo at 300 fill 217 of the 255
samples, so one measurement of a -6 dB echo is only about 19 dB clean. The
slot therefore takes close to the mean of its first measurements and then
averages over at least 16 heads, whatever ``avg_shift`` is.

With the new averages, antenna a compares every lag with the two outermost
lags at each end of the block, which hold little of the path and so show how
far the average still lies off:

::

  P_a(k)    = (fr(k) >>> 2)^2 + (fi(k) >>> 2)^2       (33-bit)
  R_a       = P_a(0) + P_a(1) + P_a(11) + P_a(12)     (35-bit)
  pass_a(k) = P_a(k) > R_a

The sum and the compare are exact. A lag passes at four times the mean power
of the outer lags, so in one antenna a lag of noise alone passes about once
in sixteen blocks, whatever the depth of the average and whatever the
circular floor is. Sent lag k' lies *inside* when ``G - L - m < l'(k') <= G``,
with L, G and m of the last completed pass. The lower bound is the end of the
clean span, so a pulse that reaches below ``L - m`` (an echo at 234.5 at
FH420 with m = 20) keeps its lower lags, and the upper one keeps the reach of
PN removal within G (see Budgets).

Pulse fit
~~~~~~~~~

After every block the slot fits a pulse to the new averages of all antennas
at once. The pulse table holds, for 64 fractions ``tau(j) = (j - 32) / 64``
(j = 0 to 63) and the 23 sent lags, the raised cosine of roll-off 0.05 scaled
to unit energy over the 13 lags of the block:

::

  rc(t)   = 1                                              for t = 0
  rc(t)   = 0                                              for |t| = 10
  rc(t)   = sin(pi t) / (pi t) * cos(0.05 pi t) / (1 - (0.1 t)^2)   otherwise
  e(j)    = sqrt(sum over k = 0 .. 12 of rc(k - 6 - tau(j))^2)
  h(j,k') = floor(16384 rc(k' - 11 - tau(j)) / e(j) + 0.5)   (16-bit signed)
  g(j,k)  = h(j, k + 5)

evaluated in IEEE double precision. At ``|t| = 10`` the last factor has no
value, and 0 is its limit. The table is a constant of the design (generated by
``scripts/gen_chest_pulse.py``), and ``h(32, k')`` is 16384 at k' = 11 and 0
elsewhere. For every j, each antenna a forms per part

::

  A_a(j)  = sum over k of g(j,k) f(k)                    (36-bit, exact)
  c_a(j)  = sat18(rnd(A_a(j), 14))
  S(j)    = sum over a of cr_a(j)^2 + ci_a(j)^2          (37-bit)

and with ``R = sum over a of R_a`` and ``E = sum over a, k of P_a(k)``, the
slot picks its fraction in two steps:

1. j* is the lowest j with the greatest S(j).
2. If ``S(j*) <= S(32) + 16 R``, j* becomes 32.

The fit *holds* when ``4 S(j*) > 48 E``. Then the slot becomes fitted, every
sent lag of every antenna takes the sent value

::

  v(k') = sat18(rnd(c_a(j*) h(j*,k'), 14))                per part

and sent lag k' is used when it is inside and ``h(j*, k')`` is not 0, so an
echo on a whole symbol still sends its centre lag alone. The averages stay as
measured, and the next block is fitted afresh. When the fit does not hold,
the slot stays unfitted (``v(k + 5) = f(k)``), and sent lag k' is used when it
is inside and either k' is 11, or k' is 10 or 12 and ``pass_a(k' - 5)`` holds
in some antenna. A slot always has at least one used lag, because the centre
lag is the published delay, which the scan has already tested.

The pulse is kept beside the averages rather than written into them. With an
average step of 2^-4, a block moves a written-back pulse by too little to
shift its fraction, so a slot would keep the fraction of its first, young fit
(for example 0.14 instead of 0.2), and an echo whose first fit held the
centre fraction would lose its neighbours.

The score uses the whole 18-bit amplitude. Near its peak S(j) changes by
only about 0.1% from one fraction to the next, and with the amplitude cut to
its top 16 bits several fractions would tie and the lowest of them would win,
which puts the fraction low. ``R`` and ``E`` are in the units of ``P_a``,
hence the factor 16 on both.

The second step keeps a path that lies on a whole symbol at its centre lag.
On the first heads the averages are young, and noise alone moves the best
fraction by a few hundredths of a symbol, which would put false tails of up
to 25 dB below the main path on every lag. A real fraction gains far more
than the outer lags hold. The fit must hold three quarters of the block's
power. A single path leaves only the noise of the block outside the pulse,
while two comparable paths in one block, or a far lag that holds the
post-amble of a path inside the lag range, leave much more.

For example, at FH420 with m = 20 and a -6 dB echo at 300.2 at 25 dB SNR,
the block covers 294 to 306 and the fit holds from the first block, at a
fraction near 0.17 to 0.2, so all 23 lags from 289 to 311 are sent. An echo
at 300.0 keeps j* = 32, and only lag 300 is sent. Without a fit the same
block sends 299 to 301 at most.

Per head
~~~~~~~~

On the first beat of a CIR pass, slot j is *kept* when all of these hold:

* the head is aligned and D is 0,
* ``far_paths.valid[j]`` is set, the slot is valid and measured,
* ``far_paths.delay[j]`` equals the delay of the slot,
* no entry below j of ``far_paths`` is valid with a delay within 12 of
  ``far_paths.delay[j]``.

The last rule leaves a pulse that the scan published at two neighbouring
lags to the lower slot's block. The first head of a lock is not aligned, so
it keeps no slot and the slots measure afresh from the next head. A discard
does not drop a kept slot. The first delivered event of a lock carries the
discard of the stream break at reset, and dropping the slots there would
leave the first delivered frame with the partial circular image.

The slot then takes ``far_paths.valid[j]`` and ``far_paths.delay[j]``, and a
slot that is not kept is no longer measured. Once the phasor w of the head
is known, the average and the sent value of every lag of every kept slot
are rotated like the average of the lanes, for example

::

  fr'(k) = sat18(rnd(fr(k) wr - fi(k) wi, 14))
  fi'(k) = sat18(rnd(fr(k) wi + fi(k) wr, 14))

and the same for the 23 values ``v``, so a fitted slot is rotated as a whole
and an unfitted one keeps ``v'(k + 5) = f'(k)``.

Slot j is *sent* when it is kept and its t used lags fit with those of the
sent slots below it, so that their sum stays below ``n_max``. With ``k_far``
the sum of t over the sent slots, the insertion register keeps at most
``n_max - k_far`` entries, which always leaves room for one circular tap. A
published delay is therefore sent from the second scanned head on, and its
circular image stays in use until then. Note that the taps of a slot are one
head old when they are sent, because the measurement of a head needs samples
up to ``t0 + pre_len + p + 6 + L - 1``, long after the head's own taps have
left.

Two published delays more than 12 apart are both kept, but their sent lags
can overlap. A used lag of a sent slot is *owned* by it unless it lies within
``FAR_SENT_HALF`` of the delay of a lower sent slot, ``|l'(k') - p_i| <= 11``
for some sent slot i below it. Only owned lags are sent, have an image and
count in ``cir_done.taps``. The centre lag and its two neighbours are always
owned, because the delays lie more than 12 apart. ``k_far`` still counts every
used lag, so the insertion register may keep fewer entries than the output
could carry.

Far lags and their images
~~~~~~~~~~~~~~~~~~~~~~~~~

Every owned far lag k' of a sent slot has the circular image

::

  i = (l'(k') + m) mod L

which is ``l'(k') - L + m`` from ``L - m`` up and the lag's own index
``l'(k') + m`` below it. Owned lags of one slot lie within 23 of each other,
so they never share an image. Two slots could only share one for lags
``L`` apart, and then the higher slot takes the image. A far path shows in
full at its far lag and in part at
its image, while a path inside the lag range shows in full at i and in part
at the far lag, through the repeat of its post-amble. The lane therefore
decides each pair in its selection pass, as the scan does. With the rotated
sent value of its antenna,

::

  Pf(k) = (vr'(k) >>> 2)^2 + (vi'(k) >>> 2)^2     (33-bit)

and ``P(i)`` the selection power of lag i, lag i *holds the pair* when it
passes its own threshold (T, or T4 past the clean span, as in Threshold and
selection) and ``P(i) >= Pf(k)``. Lag i is then selected like any other lag,
and far lag k is *lost* in this lane for this head. Otherwise the far lag
wins and lag i is no candidate. An image that does not pass its threshold
would not be retained anyway, so it never takes a far lag away. This matters
for the small tails of a fitted pulse, whose images hold about as much noise
as pulse. For example, at FH420 with m = 20 and an echo at 250, far lag 255
holds 83/255 of the main path and its image is lag 0 itself, so the main path
holds the pair and lag 255 is not sent. Below ``L - m`` the image is the far
lag's own circular position. For an echo at 234.5 the circular lag 234 holds
only ``(G - m - 234) / L`` of the path before its gain, so the far slot
carries lags 224 to 234 as well. A far lag that is not owned is not
estimated, so it leaves its image to the selection as if the slot were not
there.

Far taps in the CIR window
~~~~~~~~~~~~~~~~~~~~~~~~~~

A far path of delay P puts its first ``N = G - m - P`` head chips into the
last N samples of the CIR window, and the circular correlation sums every
lag over the whole window. Those N chips therefore leave a partial
correlation on every lag, not only on the image. With a constant phase table
every head carries the same chips, so the partial correlation is the same on
every head and the average keeps all of it. At FH420 with m = 20, a -6 dB
echo at 300 puts 100 chips into the window, and their partial correlation
with the main path's lag reaches 16 chips, about 3% of the main path. It
moves the retained main tap by 1 to 2% and shows up elsewhere as false taps
with the echo's phase (at FH945 an echo at 800 leaves taps of 0.03 at lags
114, 172 and 300, for example). The lane knows the far taps it sends, so we
take their share out of every retained lag before the bias step.

The far taps of a lane on a head are the taps it sends after its circular
ones (see Output order), the used lags of the sent slots that are not lost in
that lane, each with its position ``P = l(k)`` and its rotated sent value
``v'(k)``. With ``chip(k) = 1 - 2 c(k)``, where ``c(k)`` is the head chip bit
of the window residual, and chip indices taken modulo L because the head
repeats the m-sequence, the partial correlation of a far tap at P with lag i
is

::

  C(i, P)  = sum over t = 0 .. G - m - P - 1 of chip(t) chip(t + P - i + m)

and every retained lag i becomes, per part,

::

  Delta(i) = rnd(sum over far taps of v'(k) C(i, l(k)), d)    (33-bit sum, exact)
  a'(i)    = sat18(a(i) - Delta(i))

Here t counts the far path's own head chips. Chip t lies in window sample
``u = t + P - (G - L - m)``, and the beat of lag ``i - m`` multiplies window
sample u by head chip ``G - L - m + ((u - i + m) mod L)``, which is chip
``t + P - i + m`` modulo L (see the CIR pass in the correlator section). The
chip polarity cancels in the product, so C does not depend on which bit is
sent as +1. A far tap of chip amplitude A carries ``v' = 4 A`` and adds
``A C(i, P)`` to the beat, which the input scaling turns into ``v' C / 2^d``
in tap units, hence the shift by d. The sum is formed exactly and rounded
once.

Every far tap lies past the clean span, so ``P > G - L - m`` and the sum
has at most ``L - 1`` terms. A far tap at ``P >= G - m`` puts no chip into
the window and its C is 0. Since ``|C(i, P)| <= L - 1``, a product takes at
most 27 bits with its sign, and the sum of up to 63 far taps fits 33 bits.

For example, at FH420 with m = 20, the far tap at 300 of an echo there has
N = 100, and at the main path's lag (i = 20) its partial correlation is the
sum of ``chip(t) chip(t + 300)`` over t = 0 to 99, which is ``chip(t)
chip(t + 45)`` because L is 255. A far tap at 400 or later adds nothing.

Only the retained lags are corrected, which costs one C per retained lag
and far tap. The selection, ``span_warn``, the drift report and the stored
average all use ``a(i)``, and the unit keeps ``a(i)`` for the next head,
because that head takes out its own far taps again. The bias sum, the
retained taps, the gain past the clean span and the window residual use
``a'(i)``. A lane that sends no far tap on a head leaves ``a'(i) = a(i)``.

The correction applies only when ``pn_taps`` give an m-sequence of period L,
that is when state 1, stepped with ``pn_taps``, comes back to state 1 for the
first time after exactly L steps. Otherwise ``a'(i) = a(i)`` on every head.
The DTMB generators always pass, and the rule keeps the unit defined when
software writes other taps.

``C(i, P)`` is an integer, and any exact method may compute it. The
m-sequence has the shift-and-add property ``chip(t) chip(t + e) = chip(t +
z(e))`` for e not a multiple of L, with z the Zech logarithm of the sequence.
C is then a difference of two prefix sums of chip over one period, taken at
``z(P - i + m)`` and ``z(P - i + m) + N``, and it is N when ``P - i + m`` is a
multiple of L. Both tables can be built from the chip sequence whenever the
mode or the chip state changes.

Note that the correction assumes that the heads repeat. With a rotating
phase table every head has other chips, so the average holds a blend of the
partial correlations of the earlier heads, while the correction takes out
this head's alone, in full. The correction is then no longer exact, but the
blend is weak. In the double model at FH420 (echoes at 300.2 and 300.5) and
FH945 (800), the worst frame of wrong decisions moves by less than 5% either
way with a rotating table.

Output order
~~~~~~~~~~~~

After its n circular taps, an antenna sends the owned lags of its sent slots
that are not lost in its lane, in slot order and within a slot in ascending
k', with ``index`` from n up, ``pos = l'(k')`` and ``value = v'(k')`` of that
antenna. ``last`` is set on the final tap of the burst and ``cir_done.taps``
counts the circular and far taps of the antenna. Every far tap lies past the
clean span, so a head that sends a slot sets ``span_warn``, even if all its
lags are lost.

In the window residual, the estimate at the image lag of every far tap that
is sent is its rotated sent value ``v'(k')``, and every other lag follows the
rule of that section.

Test vectors
------------

The ``chest_*`` testbenches write three files in their run directory, each
with one record per line of whitespace-separated decimal integers after a
first line starting with ``#`` that names the fields.

``chest_pass.txt`` has one record per CIR pass offered to the unit:

=============== ==============================================================
field           meaning
=============== ==============================================================
``seq``         pass number from 0
``frame``       ``frame`` of the CIR beats
``degree``      mode of the last frame event
``pre``         ``pre_len``
``post``        ``post_len``
``margin``      ``margin`` input
``avg_shift``   ``cfg.avg_shift``
``thr_factor``  ``cfg.thr_factor``
``taps``        ``cfg.taps``
``move``        re-index distance D after clipping (-4 to 4)
``discard``     1 when an event with ``discard`` set arrived since the
                previous completed pass
``long_echo``   ``long_echo`` input
``antennas``    ``CFG.antennas``
``cir_taps``    ``CFG.cir_taps``
``span_echo``   ``span_echo`` input
``valid0``      ``far_paths.valid[0]``, then ``delay0`` and the same pair for
                slots 1 to 3
``lock``        1 when a ``lock_gained`` pulse arrived since the previous
                completed pass
=============== ==============================================================

``chest_beats.txt`` has one record per CIR beat: ``seq lag re0 im0`` and,
with two antennas, ``re1 im1`` (signed 24-bit values).

``chest_far.txt`` has one record per TRACK beat offered while the unit is
idle: ``seq lag first last re0 im0`` and, with two antennas, ``re1 im1``,
where ``seq`` is the number of the last recorded pass, ``first`` is 1 when
the beat before it had ``last`` set and ``last`` is the beat's own. The
correlator answers in request order, so the beats of a block are
consecutive, and a block cut short shows as a gap in the lags or a missing
``last``. Records that form no block change nothing.

``chest_out.txt`` has one record per output beat: ``seq kind antenna index
pos re im noise_var taps span_warn long_echo``. ``kind`` is 0 for a tap beat
(``noise_var`` to ``long_echo`` are 0) and 1 for a ``cir_done`` beat (``index``
to ``im`` are 0).

``chest_chips.txt`` has one record per recorded pass, ``seq taps state``, with
``pn_taps`` and the chip state the unit took for the pass. The checker needs
it only for heads that use the window residual, and fails such a head when
the file or its record is missing.

Passes dropped for overrun, passes cut short by a flush and passes cut by a
reset are not recorded. The
testbench sends an event with ``discard`` after every reset, so the first
pass recorded after it restarts the average, as the reset does.

The checker replays the passes and the measurement beats in order, keeping
the averages and the far slots between them, and compares every output
record. It is run as ``hfs_check chest <dir>``.
