Front end
=========

``hfs_fe`` sits in the ADC clock domain, one instance per antenna. It takes
one 12-bit complex sample per ``clk_adc`` cycle, removes the DC offset,
measures the power for the AGC loop that drives the tuner's gain word,
corrects IQ gain and phase imbalance with a blind LMS loop, and writes the
result into an asynchronous FIFO that the core reads. The configuration
comes from the core through a handshake synchronizer inside the unit, and
the status goes back the same way.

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
force there follows ``cfg`` within about 12 ADC cycles. After an ADC reset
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
after ``rst_n`` is released (n = 0, 1, ...), and "cycle c" is the clock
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

``Wr = clamp32(Wr - ((8 gr) >> iq_step_shift))`` and likewise ``Wi`` with
``gi``

where ``clamp32`` clips to the signed 32-bit range. If ``iq_enable`` is low
in cycle n+6, ``Wr`` and ``Wi`` are set to 0 instead (in every cycle with
``iq_enable`` low). The update from sample n therefore first affects sample
n+6. With the signal on a target of 4096
the normalized step is about ``2^-(8 + iq_step_shift)``. For example
``iq_step_shift = 6`` converges in about 100,000 samples (3.3 ms), and a
larger shift trades speed for a smaller residual.

FIFO
~~~~

``z(n)`` is offered to the FIFO in cycle n+4 and written at the end of that
cycle unless the FIFO is full or in a flush. The FIFO is ``hfs_async_fifo``
with 16 entries, ``data_t = hfs_adc_t`` and its break mark as
``fifo_rdata.brk``. At the nominal clocks the core pops a word within a few
core cycles, so the FIFO fills only when the core stops reading.

Resets
------

An ADC reset alone clears the whole ADC side: the DC, AGC and IQ loops, the
saturation count and the block counter, and the gain word returns to 2048.
The FIFO flushes, ``fifo_flush`` pulses once in the core domain when the
read side runs again, and the first sample written afterwards carries the
break mark. Status from before the reset stays in the core domain until the
first new status word arrives.

A core reset alone clears the status register and the core-side pulses and
flushes the FIFO. The ADC side keeps running its loops, discards its samples
until the flush handshake completes after the core leaves reset, and then
writes the next sample with the break mark.

``fifo_overflow`` carries a toggle per dropped sample through a synchronizer,
so every drop is counted as long as the core clock is more than twice the
ADC clock, as it is at 384 and 30.4 MHz.

Performance
-----------

The front end must meet these figures, which the ``fe_`` tests measure.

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
as it checks the one the top-level probe writes.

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
gain            ``agc_gain`` in cycle n
out_re, out_im  FIFO write word in cycle n, which is ``z(n-4)``
written         1 if that word was written into the FIFO
=============== ===========================================================
