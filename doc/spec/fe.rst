Front end
=========

``hfs_fe`` sits in the ADC clock domain, one instance per antenna. It takes
one 12-bit complex sample per ``clk_adc`` cycle, removes the DC offset,
measures the power for the AGC loop that drives the tuner's gain word,
corrects IQ gain and phase imbalance with a blind LMS loop, and writes the
result into an asynchronous FIFO that the core reads. The configuration
comes from the core through a handshake synchronizer inside the unit, and
the status goes back the same way. The IQ loop is held while a frame head
passes, by a level that ``hfs_fe_hold`` builds in the core domain from the
frame timing.

Ports
-----

============= ===== ====== ================================================
port          dir   domain meaning
============= ===== ====== ================================================
clk, rst_n    in    adc    ADC clock and its synchronized reset
adc           in    adc    ``hfs_adc_t``, one sample every cycle
agc_gain      out   adc    ``AGC_W`` bits, gain word to the tuner
core_clk      in    core   core clock
core_rst_n    in    core   core reset, synchronized
cfg           in    core   ``hfs_fe_cfg_t``, the active configuration
iq_hold       in    core   hold of the IQ weight update, from ``hfs_fe_hold``
status        out   core   ``hfs_fe_status_t``, refreshed every few cycles
fifo_rvalid   out   core   a FIFO word is available
fifo_rready   in    core   pop the word
fifo_rdata    out   core   ``hfs_fifo_word_t``, sample and break mark
fifo_overflow out   core   one pulse per sample dropped at a full FIFO
fifo_flush    out   core   one pulse per FIFO flush
============= ===== ====== ================================================

Configuration and status
------------------------

The configuration crosses into the ADC domain continuously, so the word in
force there follows ``cfg`` within at most 13 ADC cycles of a change, or of the
core leaving reset. A change can wait for the transfer in flight and travel in
the next, and each of the three handshake crossings into the ADC domain can
take one cycle more than its two synchronizer stages. After an ADC reset
the word in force is all zero except ``agc_init = AGC_RESET_CODE`` (2048)
until the first word arrives. The testbench reads the word in force from
``cfg_adc`` inside the unit, which is updated at the end of the ADC cycle in
which the synchronizer delivers a word, because that cycle cannot be seen at
the ports. The fields are:

================= ===== ====================================================
field             bits  meaning
================= ===== ====================================================
dc_shift          4     DC loop shift ``k``, 0 turns DC removal off
agc_enable        1     AGC loop runs, otherwise the gain word is agc_init
agc_target        16    target block power in units of 128 LSB^2
agc_attack_shift  4     loop shift while the loop acquires
agc_settle_shift  4     loop shift while the loop settles and tracks
agc_init          12    gain word while the loop is off
iq_enable         1     IQ correction and its adaptation run
iq_step_shift     4     LMS step shift
================= ===== ====================================================

The status word is sent back continuously and is refreshed in the core
domain about every eight ADC cycles.

============ ===== ========================================================
field        bits  meaning
============ ===== ========================================================
agc_gain     12    gain word in force
sat_count    16    samples with a clipped component since reset, wrapping
power        16    last block power in units of 128 LSB^2, saturated
============ ===== ========================================================

Arithmetic
----------

Sample ``x(n)`` is the ``adc`` word taken at the n-th rising edge of ``clk``
counted from the unit's first edge out of reset (n = 0, 1, ...). So ``x(0)``
is the word of the first rising edge after the unit has left reset, the third
rising edge of ``clk_adc`` after ``rst_adc_n`` rises. "Cycle c" is the clock
period that starts with edge c. Every register named below is 0 after reset
unless a reset value is given. A register update at the end of cycle c uses
the configuration in force during cycle c. ``>>`` is an arithmetic shift
(floor) and ``sat12`` clips to -2048..2047.

Saturation count
~~~~~~~~~~~~~~~~

A sample is clipped when either component equals -2048 or 2047.
``sat_count`` counts clipped samples modulo 2^16.

DC removal
~~~~~~~~~~

The DC loop is a leaky integrator per component. With ``k = dc_shift``, an
accumulator ``acc`` of 29 bits and the unclipped difference ``e`` of 15 bits,

- ``e(n) = x(n) - (acc(n) >> k)`` if ``k > 0``, and ``e(n) = x(n)`` if ``k = 0``,
- ``y(n) = sat12(e(n))``,
- ``acc(n+1) = acc(n) + e(n-1)`` if ``k > 0``, and ``acc(n+1) = 0`` if ``k = 0``,

with ``acc(0) = 0`` and ``e(-1) = 0``. The register update behind
``acc(n+1)`` uses the ``k`` in force in cycle n. The one-sample delay in the
loop keeps each stage to one add. The loop is stable for every ``k`` from 1
to 15, and its time constant is about ``2^k`` samples. For example, with
``k = 10`` a DC step of 200 LSB falls below 0.5 LSB within 10,000 samples.

AGC loop
~~~~~~~~

The power of sample n is ``p(n) = yr(n)^2 + yi(n)^2`` (at most 2^23). Block
b holds samples ``256 b`` to ``256 b + 255`` and its mean is

``P(b) = (sum of p(n) over the block) >> 8``

The reported power is ``min(65535, P(b) >> 7)``. The log function on a
24-bit value ``v`` is ``lg(0) = 0`` and otherwise ``lg(v) = 256 q + f +
c(f >> 2)``, where ``q`` is the position of the leading one, ``f`` the 8
bits below it (``f = (v * 2^(23-q) >> 15) mod 256``) and ``c`` a 64-entry
correction table,

``c(i) = floor(256 log2(1 + m / 256) - m + 1/2)`` with ``m = 4 i + 1.5``

so that ``lg(v)`` stays within 2.4 of ``256 log2(v)``. For example
``lg(524288) = 4865`` and ``lg(786432) = 5014``. Without the table the
straight line between octaves reads up to 0.26 dB low in mid-octave, and a
loop on a noise-like signal, whose block powers spread around the target,
settles high by most of the spread. The error of block b is

``err(b) = lg(P(b)) - lg(128 * agc_target)``

``err`` has 14 bits and cannot wrap. The loop is in one of three modes:
acquiring, settling or tracking. It acquires after reset and after every
cycle with ``agc_enable`` low. For block b the loop acquires if it was
acquiring or if ``|err(b)| >= 256`` (3 dB), and the step is then

``step(b) = (192 * err(b)) >> agc_attack_shift``

after which the loop settles if ``|err(b)| < 64`` (0.75 dB) and acquires
otherwise. When the loop does not acquire, a settling loop takes
``step(b) = (192 * err(b)) >> agc_settle_shift`` and moves on to tracking
after its 16th settling block. A tracking loop sums ``err`` over periods of
16 blocks, counted from its first tracking block, and takes

``step(b) = (192 * S) >> (agc_settle_shift + 4)``

in the last block of a period, S being the sum over the period's 16 blocks
including b, and ``step(b) = 0`` in the other 15. A step is a gain change of
``0.75 err / 2^shift`` codes. The factor 192 / 256 = 0.75 codes per ``lg``
unit is a simple constant close to the exact ``3.0103 * 64 / 256 =
0.7526``.

We want the fast acquisition to end once the error is small, the noise of a
single block (a few tenths of a dB on a DTMB signal) never to restart
it, and the gain word to stay steady within a frame. A per-block step with
the settle shift lets the word wander by several codes inside every frame,
which the equalizer sees as an amplitude ripple about 40 dB below the
carriers. The settling blocks keep the pull-in time of the per-block loop,
and tracking then moves the word at most once per 16 blocks, by a code or
two.

The gain accumulator ``G`` has 20 bits (12 integer, 8 fraction) and resets
to ``2048 * 256``. If ``agc_enable`` is low in cycle c, then ``G(c+1) =
agc_init * 256``. Otherwise, at the end of cycle
``256 b + 262`` for each block b,

``G = min(2^20 - 1, max(0, G - step(b)))``

and ``G`` holds in every other cycle. ``agc_gain`` in cycle c is
``G(c) >> 8``, so block b's result first appears in cycle ``256 b + 263``.
The pipeline holds ``P(b)`` in cycle ``256 b + 259``, ``lg(P(b))`` in cycle
``256 b + 260``, ``err(b)`` in cycle ``256 b + 261`` and ``step(b)`` in cycle
``256 b + 262``. ``lg(128 * agc_target)`` is registered every cycle, so
``err(b)`` uses the target in force in cycle ``256 b + 259``. The shift
fields are taken from cycle ``256 b + 261``, and the mode, the period count
and the sum change at the end of that cycle. ``agc_enable`` and ``agc_init``
are taken from the cycle before each update of ``G``, and a cycle with
``agc_enable`` low sets the mode to acquiring and clears the period count
and the sum at its end. The reported power changes in cycle ``256 b +
260``.

IQ correction
~~~~~~~~~~~~~

The correction is ``z = y + w conj(y)`` with the complex weight ``w`` taken
from two 32-bit accumulators ``Wr`` and ``Wi`` (Q0.31), ``wr = Wr >> 16``
and ``wi = Wi >> 16`` (Q0.15). For sample n, with ``wr`` and ``wi`` the
values in cycle n+1:

- ``cr = wr yr + wi yi + 2^14`` and ``ci = wi yr - wr yi + 2^14``,
- ``zr = sat12(yr + (cr >> 15))`` and ``zi = sat12(yi + (ci >> 15))``,

when ``iq_enable`` is high in cycle n+3, and ``z(n) = y(n)`` otherwise.
The blind LMS update drives ``E[z^2]`` to zero, which holds for a proper
signal without imbalance. With ``gr = zr^2 - zi^2`` and ``gi = 2 zr zi`` of
sample n, at the end of cycle n+6

``Wr = clamp32(Wr - ((8 gr) >> s))`` and likewise ``Wi`` with ``gi``

where ``clamp32`` clips to the signed 32-bit range and ``s`` is the step
shift of that cycle (below). The update from sample n therefore first
affects sample n+6. If ``iq_enable`` is low in cycle n+6, ``Wr`` and ``Wi``
are set to 0 instead (in every cycle with ``iq_enable`` low). If the hold
``h`` is high in cycle n+6 and ``iq_enable`` is high, ``Wr`` and ``Wi`` keep
their values. ``h`` is ``iq_hold`` after a two-flop synchronizer
(``hfs_sync``, output ``iq_hold_adc``) in the ADC domain, which resets to 1.

The loop counts its updates, that is the cycles with ``iq_enable`` high and
``h`` low, in a counter ``U`` that is cleared in every cycle with
``iq_enable`` low and stops at 16,384. The step shift is ``s = iq_step_shift``
while ``U < 16,384`` and ``s = min(iq_step_shift + 2, 15)`` from then on, with
``U`` taken before the count of the same cycle. With the signal on a target of
4096 the normalized step is about ``2^-(8 + s)``. For example
``iq_step_shift = 6`` pulls most of a 3% and 3 degree imbalance in over its
first 16,384 updates (about one DTMB frame), and the loop then goes on at
shift 8. We slow the loop down because on a DTMB body the weight follows each
frame's own data. The 3,780 carriers of one body have a sample second moment
about 36 dB below their power, so at shift 6 the weight wanders by about
0.01 and costs about 0.2 dB of MER at 25 dB SNR, while at shift 8 it averages
over about four frames.

FIFO
~~~~

``z(n)`` is offered to the FIFO in cycle n+4 and written at the end of that
cycle unless the FIFO is full or in a flush. The FIFO is ``hfs_async_fifo``
with 16 entries, ``data_t = hfs_adc_t`` and its break mark as
``fifo_rdata.brk``. At the nominal clocks the core pops a word within a few
core cycles, so the FIFO fills only when the core stops reading.

Hold over the frame heads
-------------------------

The LMS loop assumes a proper signal, for which ``E[z^2]`` is zero once the
image is gone. The DTMB body is proper, but the frame head is a real BPSK
sequence, so its own ``E[z^2]`` is the head power turned by twice the
carrier phase. Without a carrier offset that term stands still, pulls the
weight away from the imbalance and writes an image of the signal into every
body sample. On a clean FH420 signal at 25 dB this costs 5.4 dB of MER. With
a carrier offset the term turns and averages out. We therefore hold the
weight update while a head, with a margin, passes the IQ stage. The loop
stays blind, since it still needs no training signal.

``hfs_fe_hold`` builds the hold level ``iq_hold`` in the core domain, one
instance for all antennas, from the frame events of ``hfs_acq`` and the
symbol stream.

============= ===== ===================================================
port          dir   meaning
============= ===== ===================================================
clk, rst_n    in    core clock and reset
sym_valid     in    symbol beat
sym_meta      in    ``hfs_sym_meta_t``, index and break mark of the beat
frame_valid   in    frame event
frame_event   in    ``hfs_frame_event_t``, only ``t0`` and ``mode`` are used
lock_gained   in    pulse, ``hfs_acq`` entered the locked state
lock_lost     in    pulse, ``hfs_acq`` left it
iq_hold       out   hold level to every ``hfs_fe``, 1 after reset
============= ===== ===================================================

The IQ stage works ahead of the symbol counter. When symbol ``s`` leaves
``hfs_rsmp``, the sample that the IQ loop updates on belongs to symbol
``s + D``, and ``D`` is about 36: 32 symbols of matched-filter delay, the
anti-alias filter, the interpolator window and the pipelines on both sides
of the FIFO. Every word waiting in the FIFO or the resampler's ring adds a
quarter of a symbol, so ``D`` can grow by up to 8 symbols while both are
full. The window is therefore placed that far ahead of the head.

The rule is written in symbol indices. The unit keeps ``t0`` and
``G = pre_len + L + post_len`` of the latest frame event, and with
``F = G + 3780`` and the beat of symbol ``s`` it forms

``p = (s - t0 + 52) mod 2^32``

and holds for that beat if ``p < G + 24`` or ``F <= p < F + G + 24``.
The first range covers the head that the event announced, and the second
covers the next head, which must be held before its own event arrives one
symbol ahead of it. ``iq_hold`` changes in the second cycle after the beat.
For example, with an event at ``t0 = 26211`` at FH420, ``iq_hold`` is high
after the beats of symbols 26159 to 26602 and 30359 to 30802. With the FIFO
nearly empty, as in normal operation, the IQ stage then holds from 16.8
symbols before the first symbol of each head to 7.8 symbols after its last
(measured in ``top_mer_iq``), and every symbol of extra fill moves both edges
one symbol later. The margin is therefore at least 7 symbols on both sides
for up to 8 symbols of fill, and ``top_eval iqhold`` checks these 7 symbols
against the generated heads. The window is 24 symbols longer than the head,
so the loop is held for 10.6% of the samples at FH420 and 20.5% at FH945.

``iq_hold`` is also high from reset until ``lock_gained``, because before the
lock we cannot tell a head from a body. The first frame event after a lock
comes about one frame after ``lock_gained``, and we do not want to lose that
frame. The hold is therefore low for the first 3,000 symbol beats after
``lock_gained`` and high again from then until the first frame event. The lock
is declared within the confirmed head or shortly after it, and the next head
reaches the IQ stage about 3,750 symbols later at either head length (in
``top_mer_iq`` the gap is 3,757 symbols), so the run ends well before it.
``lock_lost``, or a beat with ``brk`` set, sets the hold again until the next
lock. A frame event that arrives between two beats is used from the next
beat on.

We hold the loop before the lock because that gives the better first locked
frames. With the update running before the lock, as it did before the hold
existed, a clean signal without carrier offset reaches the lock with the
head's bias in the weight and takes several frames to lose it. The table
gives the MER loss against the double model over the first 8 delivered
frames of the ``top_mer_iq`` stimulus, with and without the imbalance of
``top_mer_iq_imbalance``, for the steps of the design:

================================================== ============ =============
variant                                            no imbalance 3%, 3 degrees
================================================== ============ =============
running before the lock, shift 6 throughout        0.711 dB     0.697 dB
held until the first frame event, shift 6          0.255 dB     0.281 dB
held until the first frame event, settled step     0.180 dB     0.162 dB
free from the lock to the first event, settled     0.305 dB     0.124 dB
free for 3,000 symbols after the lock (the design) 0.102 dB     0.112 dB
================================================== ============ =============

The settled step is shift 8 after 16,384 updates, and the last two rows hold
the loop until the lock. The fourth row shows why the run after the lock must end before the next
head: the unheld start of the first announced head kicks the weight by
about 0.01 at shift 6, and the slow step takes several frames to remove it.
Without the IQ correction the same stimulus loses 0.050 dB. The first two
rows were measured with the window 4 symbols earlier at both ends.

The pull-in after the lock is the weak part, because the loop starts from
no weight one frame before the first delivered frame. On the stimulus of
seed 29 the design loses 0.146 dB without the imbalance and 0.354 dB with it
(``top_mer_iq_imbalance_s29``), where the first three delivered frames still
carry part of the image. A pull-in of 32,768 updates gives 0.257 dB there,
but 0.216 dB on ``top_mer_iq``.

Resets
------

An ADC reset alone clears the whole ADC side: the DC, AGC and IQ loops, the
saturation count and the block counter, and the gain word returns to 2048.
The synchronized hold ``h`` is 1 until the synchronizer passes the core's
``iq_hold`` again, two ADC cycles after the reset.
The FIFO flushes, ``fifo_flush`` pulses once in the core domain when the
read side runs again, and the first sample written afterwards carries the
break mark. Status from before the reset stays in the core domain until the
first new status word arrives.

A core reset alone clears the status register and the core-side pulses and
flushes the FIFO. ``hfs_fe_hold`` returns to its reset state, so the IQ loop
is held until the next lock. The ADC side keeps running its loops, discards its samples
until the flush handshake completes after the core leaves reset, and then
writes the next sample with the break mark.

``fifo_overflow`` carries a toggle per dropped sample through a synchronizer,
so every drop is counted as long as the core clock is more than twice the
ADC clock, as it is at 384 and 30.4 MHz.

Performance
-----------

The front end must meet these figures, which the ``fe_`` tests and the
top-level tests named in the table measure.

============================== ==============================================
case                           requirement
============================== ==============================================
DC step of 200 LSB, ``k = 8``  mean output below 0.5 LSB within 4,096 samples
AGC, level step of +-20 dB     gain within 32 codes of the ideal in 16 blocks
                               (attack 1, settle 3) or 8 blocks (attack 0,
                               settle 3), and within them from then on
AGC, tracking                  at most 2 changes of the gain word over 32
                               blocks of a steady level
IQ imbalance 3 %, 3 degrees    image rejection at least 45 dB after 400,000
                               samples with ``iq_step_shift = 6``
IQ imbalance and real heads    3 % and 3 degrees with real BPSK heads in 10 %
                               of the samples: image rejection at least 45 dB
                               after 400,000 samples with the heads held, and
                               below 35 dB without the hold (``fe_iq_hold``)
IQ hold at the top level       every head held from at least 7 symbols before
                               its first symbol to 7 after its last
                               (``top_mer_iq``)
IQ correction, no offset       MER at most 0.25 dB below the double model of
                               the clean stimulus over 8 frames, with no
                               carrier offset and with no imbalance
                               (``top_mer_iq``) or 3 % and 3 degrees
                               (``top_mer_iq_imbalance``, and
                               ``top_mer_iq_imbalance_s29`` on seed 29)
============================== ==============================================

In ``fe_agc`` the gain word stays within 10 codes of the ideal over the 64
blocks that follow the settling time of every step, and the output power is
within 0.17 dB of the target. Through the whole receiver the gain word stays
within 10.7 codes of the ideal for 64 blocks after a 20 dB step
(``top_frontend``) and within 12.0 codes with two antennas
(``top_frontend_large``).

Test vectors
------------

Every ``fe_`` test compares each ADC cycle with the bit-true model while it
runs (``+bittrue``). The testbench passes the fields below, from the release
of ``rst_n``, to ``hfs_dpi_fe_cycle``, which returns the expected gain word
and FIFO word of the cycle, and the first difference stops the run with its
cycle number. After an ADC reset in the middle of a test, ``n`` restarts at 0
and the model restarts from the reset state. With ``+dump`` the testbench
also writes the same records to ``fe_vectors.txt`` in its run directory,
whitespace-separated decimal integers after a first line starting with ``#``
that names the fields, and ``hfs_check fe`` checks such a file after a run,
as it checks the one the top-level probe writes. The hold is read inside the
unit (``iq_hold_adc``) like the configuration, because its edge in the ADC
domain depends on the synchronizer. Everything else the model computes
itself.

=============== ===========================================================
field           meaning
=============== ===========================================================
n               cycle number since the ADC reset was released
adc_re, adc_im  ``x(n)``, the sample taken at edge n
dc_shift        configuration in force in cycle n, one field each
agc_enable
agc_target
agc_attack
agc_settle
agc_init
iq_enable
iq_step
iq_hold         ``h``, the synchronized hold in force in cycle n
gain            ``agc_gain`` in cycle n
out_re, out_im  FIFO write word in cycle n, which is ``z(n-4)``
written         1 if that word was written into the FIFO
=============== ===========================================================
