Reference model and stimulus generator
======================================

The reference model in ``dv/model`` is plain C11 with libm only. It is built
into four programs by ``dv/model/unit.mk``: ``hfs_check`` recomputes the
outputs of a unit from the inputs its testbench recorded and compares them,
``hfs_gen`` makes DTMB stimulus, ``hfs_ref`` runs the receiver chain in double
precision, and ``hfs_selftest`` checks the model itself. The model is
written from the unit sections of this specification alone, so a
disagreement between the model and the RTL is settled by the specification
text.

Structure
---------

The code is split by what it models, not by program:

================== =============================================================
file               content
================== =============================================================
``hfs_pn.c``       the ``hfs_lfsr`` step, m-sequence, phase table and head chips
``hfs_fft.c``      mixed-radix transform and direct DFT in double precision
``hfs_util.c``     random numbers, 64QAM, SRRC and raised-cosine pulses, the pulse
                   table of the far slots, double MMSE equalizer, MER, and the
                   reader of test-vector files
``hfs_bittrue.c``  bit-true CORDIC, FFT, reciprocal, equalizer, CSI and MER
                   estimate with their self-tests, and the front end, resampler
                   and tracking loops as step models
``check_*.c``      one checker per unit, each reading that unit's vector files
``hfs_dpi_*.c``    DPI calls of the unit testbenches on the bit-true functions
``hfs_ref.c``      the double-precision chain from samples to equalized carriers
``hfs_model.h``    shared types and constants, and the ranked partner list of the
                   long-echo scan that the acquisition checker and ``hfs_ref.c``
                   both use, on integer and on double powers
================== =============================================================

The bit-true functions follow the arithmetic of the unit sections step by
step, with every rounding and saturation at the place the section gives it.
The double-precision functions compute the same quantities without rounding
and set the accuracy targets. For the FFT and the equalizer both modes exist,
and the self-test measures the bit-true one against the double one.

Checkers
--------

``hfs_check UNIT DIR`` reads the files listed in the unit's "Test vectors"
subsection from ``DIR``, prints the first ten mismatches with their record
index, expected and seen value, and ends with ``RESULT: PASS`` or
``RESULT: FAIL``. It exits non-zero on any mismatch, on a missing or
unparsable file, on a missing field, on a record count other than the inputs
imply and when nothing was compared. Fields are found by their names in the
``#`` line, so their order in a file does not matter.

=========== ======================================================= ===================
unit        files read                                              what is compared
=========== ======================================================= ===================
``lfsr``    ``lfsr_vectors.txt``, ``chipgen_vectors.txt``           every state, chip
                                                                    and ``last``
``cordic``  ``cordic_vectors.txt``                                  every output
``rsmp``    ``rsmp_cfg``, ``rsmp_coef``, ``rsmp_in``, ``rsmp_upd``, every half and
            ``rsmp_half``, ``rsmp_sym``                             symbol record
``fft``     ``fft_vectors.txt``, ``fft_jobs.txt``                   every word and
                                                                    exponent
``corr``    ``cfg``, ``sym``, ``corr_req``, ``corr_rsp``            every beat
``chest``   ``chest_pass``, ``chest_beats``, ``chest_far``,         every output record
            ``chest_chips``, ``chest_out``
``drift``   the files of ``chest`` and ``chest_drift``              every drift report
``pnr``     ``pnr_job``, ``pnr_taps``, ``pnr_store_in``,            every row
            ``pnr_store_out``
``eq``      ``eq_job``, ``eq_in``, ``eq_out``, ``eq_rsp``           every word, CSI
                                                                    and MER
``trk``     ``trk_cfg``, ``trk_in``, ``cnco``, ``tnco``,            every update and
            ``trk_miss``, ``sym``                                   skip
``fe``      ``fe_vectors.txt``                                      gain and FIFO word
                                                                    every cycle
``sched``   ``sched_events``, ``sched_taps``, ``sched_cir``,        every channel-buffer
            ``sched_chan``                                          row
``regs``    ``commits``, ``entries``, ``slip``                      verdicts, shifts,
                                                                    slip map
``acq``     ``cfg``, ``acq_cfg``, ``corr_req``, ``corr_rsp``,       measurements, peak
            ``frame``, ``trk_in``                                   reports, moves and
                                                                    delivery
``top_fe``  ``fe_adc``, ``fe_pop`` (joined into ``fe_vectors``)     as ``fe``
``stream``  ``sched/sched_axis``, ``eq/eq_job``, ``eq/eq_out``,     every stream beat
            ``eq/eq_rsp``
``links``   ``links/*``, ``fe0/fe_pop``, ``rsmp/rsmp_in``,          both ends of every
            ``fft/fft_jobs``                                        connection
=========== ======================================================= ===================

The last three read the files of ``top_bittrue`` and are described with it in
the top-level verification section.

The FFT checker also prints the SQNR of every recorded transform against the
double transform, and the equalizer checker the MER that the unit reported.
The acquisition checker takes the recorded correlator beats as its input (the
correlator checker verifies them on their own). Before lock it groups the
COARSE and SEARCH requests into windows of F lags, takes each window's
strongest beat, sums the coarse values over ``coarse_avg`` windows, applies
the search candidate test with its running peak average, pairs the search
peaks, and compares every coarse measurement and search peak report in
``trk_in.txt``. With rotating heads it replays the slip lookup of every pair
as the acquisition specification gives it (Head-phase identification), with
the drift, the second lookup at zero drift and the refusal of a reading
halfway between two slips. The hit sets ``pair`` of the search report and
its distance to ``F`` plus the slip, and a unique hit predicts the start and
the phase-table state of the confirmation request that follows. The report of
the last confirmation is found by its ``last_idx``, which for the first
confirmation after code search counts from the close of the search window
when that comes later. From lock on it replays the significance test, the
earliest path, the reference switch, the anchor and the boundary moves head by
head, and compares the move and spacing of every frame event and every field
of the locked peak reports. The path level at lock starts from the strongest
beat of the last confirmation window. The reference lag at lock depends on the
search peak level of the confirmation, so it is read from the first locked
peak report, and ``pair`` of that report is not compared. The state sequence
itself (timeouts, wrap steps, confirmations, losses) is not replayed.

The acquisition checker also decides which events of the first lock are
delivered. An event carries ``locked`` only once the frame-rate alias check
has ended on a sure set of heads (or 15 of them) and the long-echo scan has
settled. The exit run of the alias rule ends the same way. For the scan it
follows every locked head: the ranks of the head's chunk after its CIR
request, their lag ranges, and one 13-lag request around each delay published
when the head was accepted, in slot order. It forms the published delays
from the recorded rank beats with the rules of the long-echo scan and the
path level ``Pm`` as it stands after the head's tracking window. Delivery
starts on the event after the first complete scan when that scan published
no delay, and otherwise on the event after the head that asked for the last
published delay. At FH420 with a -6 dB echo at 300 the first two locked events
are held and the third is delivered (``make test-top_bittrue_echo``).

The drift checker (``hfs_check drift``) replays the channel estimate like the
``chest`` checker and compares the drift reports instead of the output
records. Every pass that keeps its average must send exactly one report, with
``re`` and ``im`` the sums over the antennas of the phase-alignment
correlation z and ``last_idx - pos = L - 1 + 1024``, and a pass that restarts
must send none. Where the record carries the ``t0`` of the pass's frame event,
``pos`` must be ``t0 + pre_len + post_len - m``. ``locked`` is not compared,
because the channel-estimate files hold no frame event.

A few readings were chosen where a section left room, and each was sent to
the unit's designer:

* ``rsmp``: a timing or carrier update is taken as replaced by a later one of
  its kind only when the later one applies no later than it does. Input
  samples must be 12-bit and coefficients 16-bit, otherwise the check stops.
* ``trk``: an update may be missing only where ``trk_miss.txt`` records a
  skip of that measurement with a symbol index that proves it late. Alias
  reports change neither the fine loop nor the timing loop, and the alias
  correction does not depend on ``fine_enable``. An alias move is never
  skipped, and one that misses its deadline applies at an index that depends
  on when the engine finished, which no file records. The checker therefore
  takes any ``apply_at`` from ``last_idx + apply_offset`` on, and the later
  carrier updates count from the index recorded.
* ``fe``: the FIFO word is compared from cycle 4 on, and ``written`` must be 0
  before that. ``written`` is not predicted later, because it depends on the
  FIFO state.
* ``corr``: a request with ``flushed`` set owns the beats that still carry its
  ``seq``, any prefix of its lags. The last two requests may also end early,
  because one runs and one waits when the simulation stops.
* ``acq``: a miss neither moves the boundary nor continues a run of early or
  late heads, and the reference switch counts hits only. A record of
  ``acq_cfg.txt`` without ``scan_enable`` is taken to have the scan on when a
  head of the first lock asks for lags at its own ``t0 + pre_len`` after its
  CIR request, and off otherwise. A locked head without rank requests counts
  as a head the scan skipped. With the alias exit rule on, a head past the
  alias check reports only when it reads an alias. Such a report has ``pair``
  set when it is the first report past the check since the last head that
  read no alias, and ``alias_last`` on the head that completes the run.
* ``chest``: the vector files do not mark a reset, so the noise variance held
  for late echoes is cleared only at the start of the files and on every head
  that is not aligned. A run that resets the unit while a late echo is
  published and then meets the same mode without a ``lock`` pass would need a
  marker. A ``chest_pass.txt`` without the ``lock`` field is read as a run in
  which ``lock_gained`` never pulsed. The files do not record when a pulse fit
  ends, so every fit is taken to have written its slot before the next CIR
  pass, as it does in operation.

Stimulus generator
------------------

``hfs_gen`` builds a stream of DTMB multi-carrier frames and passes it through
the channel and the receiver front of the testbench. Every frame is a BPSK
head of ``pre + L + post`` chips (chip i of head k is ``m((i + s_k) mod L)``,
bit 0 sent as +1) followed by 3,780 body symbols. The body is the inverse DFT
of 3,780 Gray-coded 64QAM carriers scaled to unit power, so carrier k of the
receiver's FFT is carrier k of ``carriers.txt``. The stream is shaped by an
SRRC pulse, sent through static paths with optional Rayleigh fading, rotated
by the carrier offset and sampled by a clock with the given offset. AWGN is
added before the samples are rounded and clipped to the word width.

Each fading path is multiplied by its own sum of 16 unit phasors with
uniform random phases, at the frequencies ``fd cos(a)`` for uniform random
arrival angles ``a``, scaled to unit mean power. This gives the classic
(Jakes) Doppler spectrum and a Rayleigh envelope, and every path of every
antenna draws its own phasors, so the fades are independent. A schedule adds
a gain in dB to one path or to all of them, interpolated linearly between
points given in frames (frame 0 starts at the first head and a frame is
``G + 3780`` symbols), and held before the first point and after the last.
Directed cases use it for fades of known depth and length, for example
``--schedule 0=8:0/8.5:-40/22:-40/22.5:0`` takes path 0 down by 40 dB from
frame 8.5 to frame 22, with half-frame ramps.

The SNR is Es/N0 of the body, which is the SNR of a body symbol after an
ideal matched filter. At the ADC rate the noise per sample is therefore
``30.4 / 7.56`` times larger than at the symbol rate. Path gains are
normalized to unit total power unless ``--no-normalize`` is given. The
default polynomials are ``0x63`` (degree 8) and ``0x59`` (degree 9) in the
``taps`` format of the LFSR, and the default base state is 1. A rotating table
gets random shifts whose successive differences, including the wrap from the
last entry to the first, are all distinct.

================================= =========================================================
option                            meaning (default)
================================= =========================================================
``--out DIR``                     output directory (required)
``--seed N``                      seed of the table, data, channel and noise (1)
``--frames N``                    whole frames generated (4)
``--head 420|945``                amble lengths 82/83 at degree 8 or 217/217 at degree 9
``--degree``, ``--pre``,          generator degree and amble lengths, overriding ``--head``
``--post``
``--taps N``, ``--base N``        feedback taps and base state (see above)
``--phases const|rotate``         one-entry or rotating table (const)
``--phase-count N``               entries of a rotating table (16)
``--phase-first N``               table index of the first head (0)
``--shift N``                     shift of the one constant entry (0)
``--phase-file FILE``             table of shifts, one per line in table order,
                                  replacing ``--phases`` and ``--phase-count``
``--rate adc|sym``                30.4 MS/s ADC samples or 7.56 MS/s symbols (adc)
``--antennas 1|2``                antennas, each with its own noise and path phases (1)
``--bits N``, ``--rms LSB``       word width (12, or 16 for sym) and RMS of the noiseless
                                  signal in LSB (a quarter of full scale)
``--snr DB``                      Es/N0 of the body, ``inf`` for none (inf)
``--snr1 DB``                     Es/N0 at the second antenna (as ``--snr``)
``--cfo HZ``, ``--sco PPM``       carrier offset, and ADC clock error (positive is fast)
``--timing SYMBOLS``              time of the first sample (0)
``--lead SYMBOLS``                random 64QAM symbols before the first head (0)
``--paths D:G:P[:F],...``         delay in symbols, gain in dB, phase in degrees, and a
                                  Doppler of this path alone in Hz (0:0:0)
``--paths1 D:G:P[:F],...``        the second antenna's own paths, with the given phases
``--doppler HZ``                  maximum Doppler of Rayleigh fading on every path (0)
``--doppler0 HZ``,                the same for one antenna, overriding ``--doppler``
``--doppler1 HZ``
``--schedule P|all=F:DB/F:DB...`` gain schedule of path P (counted from 0) or of all
                                  paths, in frames and dB (repeatable)
``--head-gain DB``                head amplitude against the body RMS (0)
``--rolloff R``, ``--span N``     SRRC roll-off (0.05) and half length in symbols (64)
================================= =========================================================

In the symbol-rate mode the samples are those of the raised-cosine pulse, the
SRRC after its own matched filter, taken at the symbol instants. Without
``--paths1`` a second antenna uses the delays and gains of the first with its
own random phases. With it, each antenna's paths are normalized on their own.

The generator writes these files, all in the vector format above except
``params.txt``:

================= ====================================================================
file              records
================= ====================================================================
``adc.txt``       per sample ``re0 im0`` (and ``re1 im1``), or ``sym.txt`` at 1 sps
``carriers.txt``  per frame and carrier ``frame carrier i q``, levels -7 to 7
                  (divide by sqrt(42) for unit power)
``frames.txt``    per frame ``frame phase shift t0``, t0 the transmitted index of
                  the first head chip
``config.txt``    ``degree taps base pre_len post_len phase_count phase_first``
``phases.txt``    per table entry ``index state shift``
``fir.txt``       ``d coef``, the 129-tap matched filter at 2 sps in Q1.15, by the
                  ``RSMP_FIR_COEF`` recipe of the top-level verification section
                  (Configuration)
``params.txt``    every setting as ``key value`` text, the carrier phase drawn and the
                  complex path gains (``path antenna index delay re im``)
``channel.txt``   per frame, antenna and path ``frame antenna path head_re head_im
                  body_re body_im``, the complex gain with fading and schedule at the
                  centre of the head and of the body, in units of 1e-9
================= ====================================================================

For example, 8 frames of FH420 at 25 dB SNR over a static three-path channel
with a 200 kHz offset and 50 ppm SCO are made by

::

  build/model/hfs_gen --out build/case --frames 8 --snr 25 --cfo 200000 \
    --sco 50 --paths 0:0:0,7:-6:120,23:-12:-60

Double-precision chain
----------------------

``hfs_ref DIR`` demodulates a generator run in double precision and prints
the MER of every frame against ``carriers.txt`` and the MER over all of them.
Frame timing, carrier offset and sampling clock are taken from the generator's
settings, so the chain starts where the tracking loops would have converged.
From there it follows the data path of the specification: matched filter at
the symbol instants, circular-correlation CIR with recursive averaging, noise
floor from the off-window lags, threshold and strongest-tap selection, bias
from the retained taps, PN removal with the fold at both ends, the two
transforms, and the MMSE combiner of the equalizer section. This is the
reference of the MER target, and its options (``--margin``, ``--taps``,
``--threshold`` in units of the averaged noise floor, ``--avg-shift``) must
match the configuration of the RTL run it is compared with. The matched filter
spans the generator's pulse (64 symbols each side) unless ``--mf-span 32``
gives it the length of the 129-tap filter of the resampler. That truncation
limits a clean three-path channel to 50.9 dB and costs 0.01 dB at 25 dB SNR.

A path past the clean estimation span (``G - L - margin``) leaves no window of
L lags in which every path sees its own cyclic head, so the estimated chain
breaks down there. With
``--channel true`` the chain uses the true channel of the run instead, from
``channel.txt`` and the path delays of ``params.txt``. Each head gets the taps
``sum_p g_p rc(l - d_p)`` at every lag l within 48 symbols of a path and not
before ``-margin``, with the gains at the head centre, and the equalizer gets
the same taps with the gains at the body centre. The noise variance is
``10^(-SNR/10)``. PN removal folds the body tail back over as many rows as the
latest tap needs, up to G. Inside the clean span and on paths at whole-symbol
delays both modes agree within 0.3 dB, which ``make test-model_fading``
checks. At fractional delays the estimated chain loses more, because the
spread taps of a path fall partly under the threshold.

``--rtl FILE`` reads an output stream in the format of the scheduler's
``sched_axis.txt`` (fields ``frame exponent q i`` are used), scales each
carrier as ``(I + jQ) 2^exponent / sqrt(3780)``, matches every whole output
frame to the transmitted frame it is closest to, and prints the MER of the
stream and of the double chain over the same frames. With ``--loss-max``
(0.25 for the requirement) and ``--frames-min`` (8) it is the MER target
test. ``--sample-offset X`` moves every symbol instant by X symbols, to compare
with an RTL run whose on-time sample is off the peak. ``--antenna A`` uses
one antenna of a two-antenna run. ``--mer-min``,
``--mer-max`` and ``--mer-min-file`` (a bound written by an earlier run with
``--mer-out``, lowered by ``--mer-slack``) turn it into a test that prints
``RESULT``.

====================================================== ==========
case (FH420, 25 dB SNR, 8 frames, margin 20, 64 taps)  MER
====================================================== ==========
AWGN, no averaging                                     24.75 dB
AWGN, ``avg_shift`` 2                                  24.75 dB
three paths (0, 7 and 23 symbols; 0, -6 and -12 dB)    21.65 dB
three paths, no noise, 200 kHz and 50 ppm offsets      60.61 dB
====================================================== ==========

The chain is sensitive to the sampling phase, because a path between two
symbol instants spreads over many CIR lags. In the AWGN case with the 129-tap
filter and 32 taps the MER is 24.74 dB on the peak and 24.20, 23.82 and 20.89
dB with the instants 0.05, 0.1 and 0.5 symbol late.

The noiseless case is limited by the 12-bit ADC words of the generator. The
candidate test of the channel estimate takes the off-window mean off before
it compares the tap power with the floor. Without that step (``--debias 0``)
noise taps that add to the m-sequence bias pass once averaging has pulled the
floor below the bias power, and the AWGN case with ``avg_shift`` 2 drops to
24.39 dB.

Long echoes
~~~~~~~~~~~

A path past the clean span needs the long-echo path of the receiver, and
``--scan 1`` gives it to the estimated chain in double precision. From the
head given by ``--lock-frame`` (or the first number of ``--lock-file``) on,
every head takes the next chunk of the scan: the near, far and, at L = 255,
third ranks of linear correlations of the head's PN section, the path test
of every lag pair against the strongest lag within the margin around the main
path (ratio ``--path-thr``, in units of 1/256, 32 as in the top-level runs),
the partners L apart, the kept published delays and the publication of up to
four late paths after the last chunk. Each published delay is measured on every head with a 13-lag block of
linear correlations in the units of a circular tap and averaged into its far slot with
the weight ``2^-max(s, min(4, bitlen(c)))``. The block is then fitted with one
raised-cosine pulse at the best of 64 fractions, over all antennas at once, with
the pulse at unit energy and not rounded. When the fit holds, the slot sends the
fitted pulse on every lag of it inside the far range and keeps its averages as
measured, so every block is fitted afresh. A lag where the
rounded table of the channel-estimate section is 0 is not sent, so an echo kept
at the centre fraction sends its centre lag alone. When the fit does not hold,
the slot sends its centre lag with the neighbours that stand out of the block's
outer lags. The far taps go out on the next head in place of their circular
images, and an image keeps its pair only when it passes its own threshold and is
at least as strong as the far lag. Before the bias step, every retained circular
lag loses the share of the far taps that its antenna sends, which is the partial
correlation of their head chips at the end of the CIR window with the lag's
chips, weighted by the sent values. A lag past the clean span is a candidate only above
four times the threshold, a retained circular lag there gets the gain
``L / max(G - i, (L + 1) / 2)``, and when a far tap is sent or the scan
has found a path past the span, the noise variance is the mean power of the
last 16 window samples less the estimate rebuilt from the head's chips. A head
with a published delay past ``G - m - 16`` takes the variance of the last such
head that was not late. The rules are those of the channel-estimate and
long-echo scan sections, with their arithmetic in double.

The model follows the receiver's timing where it matters for the averages.
The scan starts on the generated frame of the run's first locked head, which
restarts the average and keeps no far slot, because a lock has begun. The
heads whose frame events carried ``discard`` (listed after it in the lock
file) restart the average too, but keep their far slots, as in the
channel-estimate section. The model follows one lock, so a run that loses
and regains its lock has no double-precision reference past the loss. ``top_eval lockframe RUN FILE`` writes that file
from ``top_events.txt`` and the delivered frames. Every value is still
computed from the samples, so a late or early delivery of the RTL does not
move the model. Every head after the first turns the previous average and its
kept far slots by the phase of its correlation with that average, as the
channel-estimate section does. The model removes the carrier exactly, so the
turn holds only the noise of that phase. That noise matters, because a far
slot averaged over 16 heads collects a few degrees of it, so the model must
turn its slots as the receiver does. The level of the path test is the
strongest lag near the main path of the same head rather than the running
average of the acquisition unit. A -6 dB echo passes the ratio of 1/8 by 3 dB
with either level.

The echo tests of the top level (``top_echo_guard``, ``top_echo_guard_long``
and the sweep ``top_echo_fh420_D``, ``top_echo_fh945_D``) hold every delivered
frame to 0.25 dB against this model. They also print the loss against the
true channel, which is the loss of the estimator itself, and the noise
variance the equalizer took for every delivered frame against the true one,
and fail when it is more than twice the true one. The true-channel loss is
printed only, with a note above 1 dB. The true variance comes from the body
transform of the equalizer job: with ``Y`` in sample units
``mean |Y|^2 = 3780 P (1 + 10^(-SNR/10))`` for a body power P per sample, and
``noise_var`` is a sixteenth of ``P 10^(-SNR/10)``. Every other MER target of
the top level uses the estimated chain without the long-echo path.
``--noise true`` keeps the estimated taps but gives the equalizer the noise
variance of the stimulus, which tells a loss of the taps from a loss of the
variance.

Self-test
---------

``make test-model_selftest`` checks the model against closed forms and checks
the generator by round trips. The closed forms are the m-sequence balance and
two-level autocorrelation, the shift-and-add property at D = 10 and 50, the
head layout, the LFSR example of the leaves section, the transform against a
direct DFT at six sizes, the CORDIC bounds of the leaves section over 20,000
random inputs, the reciprocal bound over every input, the MMSE formula, the
pulse table of the far slots (a unit impulse at the centre fraction, unit
energy within the rounding on every fraction, and fractions ``32 + d`` and
``32 - d`` mirrored), and the power and autocorrelation of the fading process (J0 at 1 ms and at its
first zero for 100 Hz). A symbol-rate run at a 10 kHz offset must lose
``sin(pi f T L) / (L sin(pi f T))`` in head correlation within 0.1 dB, which
is 1.69 dB at L = 255. The bit-true FFT must reach 62 dB SQNR on full-scale
12-bit noise, and the bit-true equalizer must stay 45 dB below the double one,
its budget shares.

The round trips demodulate the generator's output with a receiver that knows
the offsets and must find the transmitted carriers (at least 50 dB MER at the
symbol rate and 45 dB through 12 bits, 24.6 to 25.4 dB at 25 dB SNR on each of
two antennas). The correlator, channel-estimate and PN-removal checkers are
run on vectors built from closed forms (a clean head gives ``L A`` at its peak
and ``-A`` elsewhere, a path of amplitude A gives the tap 4A, a far block that
holds the table pulse of one fraction comes back as that pulse, a head
convolved with one tap cancels exactly) and must fail on the same vectors with
one value off by one LSB. A second far block of the pulse fixture leaves too
much of itself outside the pulse and must go out as its averages, which a fit
written into the averages would have changed.

``make test-model_fading`` measures the fading process over 2,000
realisations at each of 10, 50 and 100 Hz, 20 instants each, with a second
antenna drawn beside the first. The limits are:

============================================ ==========================
statistic                                    limit
============================================ ==========================
mean power                                   1 within 0.03
autocorrelation at ``2 pi fd tau`` = 0 to 8  ``J0(2 pi fd tau)`` within
in steps of 0.5                              0.03
power against ``1 - exp(-x)``, x = 0.05 to   Kolmogorov-Smirnov
3.2 in steps of 0.05                         distance at most 0.02
power below 0.1                              0.0952 within 0.01
correlation of the two antennas              at most 0.03
============================================ ==========================

The same statistics of phasors spread flat from ``-fd`` to ``fd`` must fail
the J0 limit, so the test tells the spectra apart. The target then runs the
six-path profiles of ``dv/tests/cases/channel`` through the double chain with
the true channel (at least 45 dB without noise, which checks ``channel.txt``
against the samples), and three whole-symbol paths fading at 100 Hz at 25 dB,
where the estimated and the true chain must agree within 0.3 dB either way.

``make test-model_fft_numpy`` compares both transforms of the model with
``numpy.fft`` on random 12-bit input, and ``make test-model_chain`` runs the
double-precision chain on a clean three-path case and a clean case with a
pre-echo at -15 symbols (each at least 55 dB), on AWGN at 25 dB SNR (24.0 to
25.2 dB), the output-stream comparison on a stream 15 dB better (must pass)
and one 0.8 dB worse than the double chain (must fail), and on two antennas at
25 and 15 dB over three paths, whose combination must reach at least the MER
of the better antenna alone. It also runs clean -6 dB echoes at 300 (FH420)
and 800 (FH945) symbols over frames 20 to 28, which must reach 25 dB with the
long-echo path and stay below 10 dB without it. A third echo at 300.2 (FH420)
must reach 22 dB with the long-echo path, which it does only with the pulse
fit, because the centre lag and its two neighbours leave 4% of the echo's
power out and read 17.6 dB there.

Measured results
----------------

==================================================== ===================== ==========
figure                                               make target           result
==================================================== ===================== ==========
fading, worst J0 error at 10, 50 and 100 Hz          model_fading          0.0098,
                                                                           0.0040,
                                                                           0.0027
fading power, worst KS distance from exponential     model_fading          0.0105
true channel, six paths FH420 and FH945, no noise    model_fading          50.46 and
                                                                           52.43 dB
three paths at 100 Hz, 25 dB, estimated and true     model_fading          16.28 and
                                                                           16.32 dB
bit-true FFT SQNR, full-scale 12-bit noise (4 seeds) model_selftest        67.1 to
                                                                           69.5 dB
bit-true FFT SQNR against numpy.fft (3 seeds)        model_fft_numpy       67.9 to
                                                                           69.6 dB
double FFT error against numpy.fft                   model_fft_numpy       1.2e-15
bit-true equalizer noise below the double output     model_selftest        84.5 dB
generator MER at 25 dB SNR, genie receiver           model_selftest        24.9 to
                                                                           25.2 dB
double chain, clean three-path case                  model_chain           60.61 dB
double chain, clean pre-echo case                    model_chain           58.84 dB
double chain, AWGN at 25 dB SNR                      model_chain           24.75 dB
double chain, three paths, antenna 0 alone (25 dB)   model_chain           21.68 dB
double chain, same run, both antennas (25, 15 dB)    model_chain           22.79 dB
clean echo at 300 (FH420), with and without the      model_chain           28.53 and
long-echo path                                                             6.27 dB
clean echo at 800 (FH945), with and without the      model_chain           30.01 and
long-echo path                                                             6.49 dB
clean echo at 300.2 (FH420), with and without the    model_chain           24.56 and
long-echo path                                                             6.29 dB
head correlation loss at 10 kHz (formula 1.691 dB)   model_selftest        1.691 dB
==================================================== ===================== ==========
