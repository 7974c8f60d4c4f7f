Resampler (hfs_rsmp)
====================

``hfs_rsmp`` turns the 30.4 MS/s samples of every antenna into the
15.12 MS/s stream (two samples per symbol) and the 7.56 MS/s symbol stream
that the rest of the core works on. It pops all antenna FIFOs in lockstep,
passes every antenna through a half-band anti-alias filter at the input rate,
interpolates with a cubic Farrow filter under one shared timing NCO, derotates
each antenna with the shared CORDIC under one shared carrier NCO, and runs a
symmetric SRRC matched filter of up to 129 taps. Both NCOs belong to
``hfs_trk``, which changes them only through updates tied to a symbol index,
so every output value follows from the input samples, the configuration and
the update list alone.

We count the 2-sps samples with a half-sample index ``h`` that starts at 0
when the core leaves reset. Even ``h`` is the on-time phase, and the on-time
sample ``h = 2s`` forms symbol ``s``. All arithmetic below is per antenna and
per component (re, im) unless it says otherwise.

Ports
-----

Widths ``A = CFG.antennas``.

========================= ===== =====================================================
port                      dir   meaning
========================= ===== =====================================================
``clk``, ``rst_n``        in    core clock, asynchronous active-low reset
``cfg``                   in    ``hfs_rsmp_cfg_t``
``fifo_rvalid``           in    ``[A-1:0]``, FIFO word available, per antenna
``fifo_rready``           out   ``[A-1:0]``, pop, the same value on every antenna
``fifo_rdata``            in    ``FIFO_WORD_T [A-1:0]`` (``hfs_fifo_word_t``)
``tnco_upd_valid``        in    timing update strobe, one cycle
``tnco_upd``              in    ``TNCO_UPD_T`` (``hfs_tnco_upd_t``)
``cnco_upd_valid``        in    carrier update strobe, one cycle
``cnco_upd``              in    ``CNCO_UPD_T`` (``hfs_cnco_upd_t``)
``half_valid``            out   one-cycle beat per 2-sps sample
``half_on_time``          out   the beat is the on-time sample of a symbol
``half_iq``               out   ``hfs_cplx_t [A-1:0]``
``sym_valid``             out   one-cycle beat per symbol, with the on-time half beat
``sym_meta``              out   ``SYM_META_T`` (``hfs_sym_meta_t``): index and break mark
``sym_iq``                out   ``hfs_cplx_t [A-1:0]``, equal to ``half_iq`` of that beat
``tnco_rate``             out   timing rate word in force
``cnco_freq``             out   carrier frequency word in force
``upd_late``              out   sticky, an update arrived after its ``apply_at``
``upd_late_clear``        in    clears ``upd_late``
========================= ===== =====================================================

The FIFO words are popped only when every antenna has one, and
``fifo_rready`` is low while the unit is in reset. Half beats are at least 25
cycles apart, so symbol beats are at least 50 apart. There is no backpressure
on the outputs.

The symbol stream feeds every unit of the core. The off-time half beats
(``half_valid`` with ``half_on_time`` low) go to the correlator as well,
which keeps each of them with the symbol that follows it, so that the timing
detector can take its early and late values half a symbol either side of a
lag.

Configuration
-------------

================= ======================================================================
field             meaning
================= ======================================================================
``tnco_nominal``  timing rate in force until the first timing update applies
``fir_taps``      filter length, used as ``min(fir_taps >> 1, 64)`` taps each side
``fir_coef[d]``   signed Q1.15 coefficient at distance ``d`` from the centre (0 = centre)
================= ======================================================================

``tnco_nominal`` must be held while no timing update has been applied. For
30.4 MS/s in and 15.12 MS/s out it is 2,158,845,995 (30.4/15.12 in the format
below). An even ``fir_taps`` acts as the next lower odd count.

Input samples
-------------

Input samples are numbered ``i = 0, 1, 2, ...`` in pop order from reset. One
pop takes one word from every antenna. Sample ``i`` is a break sample if the
``brk`` bit of any antenna's word is set. The 12-bit ``re`` and ``im`` are
used as signed integers ``x[i]``.

Anti-alias filter
-----------------

The cubic Farrow alone folds everything between 11.15 and 15.2 MHz onto the
signal band when it goes down to 15.12 MS/s. Noise that is white over the ADC
band then reaches the symbols 1.65 dB stronger than it is in band, which cost
about 1.5 dB of MER at 25 dB SNR. We therefore filter each antenna and
component with an 11-tap half-band filter before the interpolator. Its pass
band (to 3.97 MHz, 0.131 of the input rate) and stop band (from 11.15 MHz,
0.367) are symmetric about a quarter of the input rate, so every second
coefficient is 0.

The coefficients ``h(k)`` in units of ``2^-12`` are

=========================== ==========================
``k``                       ``h(k)``
=========================== ==========================
0, 10                       53
2, 8                        -262
4, 6                        1236
5                           2048
1, 3, 7, 9                  0
=========================== ==========================

which gives 0.05 dB of pass-band ripple and at least 45 dB of stop-band
attenuation. With ``x[i]`` the popped samples, every later step uses

``y[i] = sat12((sum over k = 0..10 of h(k) x[i-k] + 2^11) >> 12)``

where ``sat12`` clips to [-2048, 2047] and ``x[i-k]`` is read as 0 when a
break sample lies after it and at or before ``i``. The filter delays the
signal by 5 input samples, which the timing loop absorbs like any other
delay. The hardware takes one word per cycle per antenna through five
pipeline stages, and the ring counts the words in the filter as taken.

Timing NCO
----------

The rate word ``R`` is unsigned with 2 integer and 30 fractional bits and
gives input samples per 2-sps sample, so ``2^30`` is one input sample. The
position of half sample ``h`` is ``p_h``, an integer in units of ``2^-30``
input samples:

- ``p_0 = 2^30``, so half sample 0 is the input sample 1 with ``mu = 0``;
- ``p_h = p_(h-1) + inc_h`` for ``h >= 1``;
- ``n_h = p_h >> 30`` (the base sample) and ``mu_h = p_h mod 2^30``;
- ``m_h = mu_h >> 14`` (16 bits) is what the interpolator uses.

``inc_h`` is ``R`` in force, except at the one half sample where a timing
update with a phase step is applied (below). The position is never reloaded,
so the timing NCO is phase-continuous across every update. ``R`` must lie in
[1.5, 2.5), which covers the nominal rate and more than +/-100 ppm.

Timing update
~~~~~~~~~~~~~

An update ``u`` carries ``rate``, ``phase_step`` and ``apply_at``. The phase
step is signed with 30 fractional bits in units of 2-sps samples, so it
spans [-1, +1) half samples. A half-symbol step is ``-2^30`` (one half sample
earlier, which puts the other phase on time). The step is converted once to
input samples with the rate it arrives with:

``S = 2 * sx(phase_step[30:15]) * rate[31:16]``

where ``sx`` reads the 16 bits as signed and ``rate[31:16]`` as unsigned, so
``S`` is signed in units of ``2^-30`` input samples. The update is applied at
half sample ``h = 2 * apply_at``:

- ``inc_(2 apply_at) = rate + S``;
- ``inc_h = rate`` for every later ``h`` until the next timing update applies.

Symbol ``apply_at`` is the first whose on-time sample uses the new rate and
step, as the symbol-index convention asks. A step of zero changes only the
rate. ``rate + S`` is never negative, so the base sample never moves back,
and it moves at most 5 input samples in one step.

Carrier NCO
-----------

The frequency word ``F`` is a two's complement phase increment per 2-sps
sample, with one turn equal to ``2^32``. A carrier offset of ``f`` Hz is
removed with ``F = round(f * 2^32 / 15.12e6)``, for example 56,811,737 for
200 kHz. ``F`` is 0 after reset. The derotation phase is

- ``psi_0 = 0``;
- ``psi_h = (psi_(h-1) - F_h - T_h) mod 2^32`` for ``h >= 1``;

where ``F_h`` is the frequency of the latest carrier update with
``2 * apply_at <= h``, or 0 if there is none. The CORDIC angle of half sample
``h`` is ``psi_h[31:16]`` (truncated, 16 bits, one turn = ``2^16``), so a
carrier update applies from half sample ``2 * apply_at`` on, and the phase
carries on from its old value.

``T_h`` is the carrier turn of a timing step. It is 0 except at the half
sample ``h = 2 * apply_at`` of a timing update, where

``T_h = 2 * sx(F_h[31:16]) * sx(phase_step[30:15])``

with both fields read as signed 16-bit numbers and the product taken modulo
``2^32``. A step of ``d`` half samples moves every later sampling instant by
``d`` sample periods, and a signal at the carrier offset that ``F_h`` removes
turns by ``F_h * d`` over that time. The turn removes exactly this, so the
phase between two heads on either side of a step carries no trace of it.
Without it a half-symbol step at 200 kHz turns the carrier by 0.07 rad, which
the fine loop reads as a frequency error of about 20 Hz. The truncation of
both factors leaves at most ``2^-15`` of a turn.

Update rules
~~~~~~~~~~~~

Each NCO holds one pending update, so a producer must send the next update
of a kind only after the previous one has applied, which is the case once
symbol ``apply_at`` of the previous one has left the unit. A new update that
arrives earlier replaces the pending one, and an assertion flags it in
simulation. The NCO places half samples a little
ahead of the output: when symbol ``s`` leaves the unit, at most half sample
``2s + 4`` has been placed. An update for ``apply_at >= s + 3`` that arrives
in the cycle after the beat of symbol ``s`` is therefore on time, and the
``UPD_LEAD_SYMS`` rule of the conventions leaves one symbol of margin.

An update that arrives after half sample ``2 * apply_at`` has been placed is
late. It is dropped, and ``upd_late`` is set until ``upd_late_clear``.
Indices are compared modulo ``2^32`` as the conventions state. The status
words ``tnco_rate`` and ``cnco_freq`` show the words used for the latest
placed half sample, so they change a few symbols before the symbol
``apply_at`` reaches the output.

Farrow interpolator
-------------------

We use the cubic Lagrange interpolator on the four samples around the base,
evaluated by Horner's rule with all coefficients scaled by 6 so that they are
exact integers. For half sample ``h`` take ``n = n_h`` and ``m = m_h`` and the
taps of the filtered samples

``a = y[n-1]``, ``b = y[n]``, ``c = y[n+1]``, ``d = y[n+2]``.

A tap is read as 0 when a break sample lies after it and at or before
``n + 2`` (for example, if ``y[n+1]`` is a break sample then ``a`` and ``b``
are 0). Then, with ``>>`` an arithmetic shift (floor):

================================= ===================================
step                              value
================================= ===================================
``d3``                            ``(d - a) + 3 (b - c)``
``d2``                            ``3 (a + c - 2 b)``
``d1``                            ``3 (2 c - b) - (2 a + d)``
``v2``                            ``4 d2 + ((m * d3) >> 14)``
``v1``                            ``4 d1 + ((m * v2) >> 16)``
``v0``                            ``(m * v1) >> 16``
``t``                             ``b * 2^18 + v0 * 10923``
``y``                             ``(t + 2^14) >> 15``
================================= ===================================

``y`` is the interpolated value times 8 (3 fractional bits above the ADC
LSB). 10923 is ``round(2^16 / 6)``. The Lagrange weights sum in magnitude to
at most 1.25, so ``|y|`` stays below 20,500 and no saturation is needed. All
values fit in 20 bits (``v1``), and the products in 36 bits.

Derotation
----------

``re`` and ``im`` of ``y`` go to ``hfs_cordic`` as ``in_x`` and ``in_y`` in
rotation mode with ``in_angle = psi_h[31:16]``, ``WIDTH = 16`` and
``ANGLE_W = 16``. Its output ``u_h = (out_x, out_y)`` is the 16-bit filter
input. The rotation, its gain and its rounding are those of the CORDIC
section of the shared leaves specification.

Matched filter
--------------

The filter always has 129 positions with its centre 64 half samples back,
and shorter filters are placed at the centre with zero coefficients outside
them. The filter delay is therefore 64 half samples (32 symbols) for every
``fir_taps``. With ``K = min(fir_taps >> 1, 64)`` and ``c(d) = fir_coef[d]``
for ``d <= K`` and 0 otherwise:

``acc_h = c(0) w(64) + sum over k = 0..63 of c(64 - k) (w(k) + w(128 - k))``

``z_h = sat16((acc_h + 2^14) >> 15)``

where ``w(k) = u_(h-k)``, and ``w(k) = 0`` if ``h - k < 0`` or if a marked
half sample (see breaks) lies after ``h - k`` and at or before ``h``.
``sat16`` clips to [-32768, 32767]. The sum is exact (40 bits), so its order
does not matter. The hardware pre-adds each symmetric pair and folds the 65
products over 22 cycles in three multiplier lanes per component. Lane ``j``
takes ``k = 22 j + c`` in cycle ``c``, and the centre is the last product of
lane 2.

Outputs
-------

Half beat ``h`` carries ``z_h`` of every antenna, with ``half_on_time`` set for
even ``h``. For ``h = 2s`` the symbol beat carries ``z_h``, ``sym_meta.idx =
s mod 2^32`` and ``sym_meta.brk`` set if half sample ``2s - 1`` or ``2s`` is
marked. Symbol ``s`` thus takes its newest filter input from half sample
``2s``, and its filter centre lies at half sample ``2s - 64``. An NCO update
therefore reaches the symbol stream gradually: symbol ``apply_at`` is the first
that sees it, the filter centre sees it from symbol ``apply_at + 32`` on, and
every tap from symbol ``apply_at + 64`` on.

Flow and latency
----------------

Samples are popped into a 16-entry ring per antenna whenever every FIFO has
one and the ring has room. The ring keeps the oldest tap of the sample being
placed, so it holds at most 15 samples ahead of the last issued base. A placed
half sample is issued to the interpolator once its newest tap ``y[n+2]`` is in
the ring and one of two slots is free. A slot is held from the issue until
the filter starts the sample, so at most one sample is in flight through the
interpolator and the CORDIC and one waits at the filter input. With a latency
of about 30 cycles from issue to the filter this is enough for folds every 25
cycles.

The filter is the bottleneck at one sample per 25 cycles against one per
25.40 on average, a margin of 1.6%. When the FIFOs deliver samples in bursts
or after a pause, the backlog waits as raw samples in the FIFOs and the ring,
and the filter works it off at its full rate, so no sample is lost as long as
the FIFOs do not overflow.

=========================== =================================================
stage                       cycles
=========================== =================================================
pop to ring (filter)        6
placement after an issue    2
tap read and Farrow         10
CORDIC                      ``WIDTH + 3`` (19)
filter input to half beat   about 31 (fold of 22 cycles and its pipeline)
=========================== =================================================

Stream breaks and reset
-----------------------

A break does not touch either NCO. Half sample ``h`` is marked if a break
sample ``b`` satisfies ``n_(h-1) + 2 < b <= n_h + 2`` (with ``n_(-1) + 2 =
-1``), which is the first half sample whose interpolator window reaches the
break. Samples before the break are read as 0 by the interpolator, and the
filter history before a marked half sample is flushed (read as 0), so nothing
from before a break reaches an output after it. The mark goes to the first
symbol at or after the marked half sample.

A core reset returns everything to its state after reset: ``h``, the symbol
index, both NCOs, the rate (back to ``tnco_nominal``), the pending updates,
the sample ring and the filter history. Samples that were in flight are lost
and the input numbering restarts at 0 with the next pop.

Numerical budget
----------------

The resampler and matched filter share of the chain is at least 45 dB below
the signal. The cubic Lagrange interpolator itself, in double precision, is
about 52 dB below the signal for a signal that fills the 3.97 MHz band
evenly at 30.4 MS/s. Its error grows with frequency, from 94 dB for a tone at
0.9 MHz and 66 dB at 2 MHz to 45 dB at 3.7 MHz, averaged over ``mu``. The
fixed-point Farrow (16-bit ``m``, two guard bits in ``v2`` and ``v1``, output
rounding) adds noise about 76 dB below a signal at -12 dBFS. The 16-bit
angle and the CORDIC add their own error (see the CORDIC section), and the
filter rounding to 16 bits is about 80 dB below such a signal. The unit test
measures the whole chain on a tone at 0.03 of the input rate and requires
the share, at least 45 dB.

Test vectors
------------

The unit testbench checks the unit against the bit-true model over DPI while
it runs. It gives the model the configuration at every core reset, every pop
as it is taken (the words of all antennas and the break bit) and every update
that the unit must take, and asks it for each half sample as its beat leaves
the unit. The values of every antenna and, on an on-time beat, the break mark
of the symbol must be equal. The first difference stops the run with the
half-sample index, the value seen and the model's value. An update that the
testbench sends after its ``apply_at`` is not given to the model, because the
unit must drop it. The model refuses an update that would replace a pending
one or that arrives after it has computed the half sample the update applies
to.

The top-level testbench with ``+probe`` records the traffic of the unit in
``rsmp/`` of its run directory, and ``hfs_check rsmp`` runs the same model on
it after the run. Each file starts with a line beginning with ``#`` that names
the fields, and then holds one record per line of whitespace-separated decimal
integers.

``rsmp_cfg.txt`` holds one record: ``antennas tnco_nominal fir_taps``.

``rsmp_coef.txt`` holds 65 records ``d coef``, with ``coef`` the signed value
of ``fir_coef[d]``.

``rsmp_in.txt`` holds one record per popped sample and antenna, in pop order:
``i antenna re im brk``.

``rsmp_upd.txt`` holds one record per update as the unit received it:
``kind apply_at value step late``. ``kind`` is 0 for a timing update (value is
the rate, step the signed phase step) and 1 for a carrier update (value is
the frequency as a signed number, step is 0). ``late`` is 1 for an update
whose symbol had already left the unit when it arrived, which the design must
drop. Records are in the order of arrival.

``rsmp_half.txt`` holds one record per half beat and antenna:
``h antenna re im on_time``.

``rsmp_sym.txt`` holds one record per symbol beat and antenna:
``s antenna re im brk``.

A run stops with samples in flight, so the model produces more output than
the files hold. The checker compares every record present and requires the
half-sample and symbol records to be an unbroken prefix of the model output.
