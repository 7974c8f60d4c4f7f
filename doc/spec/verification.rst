Top-level verification
======================

The top-level testbench ``tb_top`` (``dv/top``) drives ``hfs_top`` of the small
build through its ports only: a tuner and ADC model per antenna, an APB4
master, and an AXI4-Stream sink with random backpressure. One Verilator model
of it serves every top-level test, and a plusarg (``+test=NAME``) selects the
test, so the model is built once per change of the RTL. The stimulus comes
from the model's generator ``hfs_gen``, and the figures are computed after
the run by ``top_eval`` (``dv/top/top_eval.c``) from the files the testbench
writes, against the generator's own carriers and the double-precision chain
``hfs_ref``.

Testbench
---------

Clocks
~~~~~~

``clk_core`` and ``clk_adc`` are generated from one time base in which 240
core periods are exactly 19 ADC periods (384 MHz against 30.4 MHz). The ADC
clock starts at a phase drawn from the seed, so the two domains have no fixed
edge relation. Both resets fall one tick after time 0, before any clock
edge, so every asynchronous reset sees a falling edge. The core leaves reset
first, the block is programmed and committed, and only then is the ADC reset
released, so the resampler sees its final configuration from its first input
sample.

Tuner and ADC
~~~~~~~~~~~~~

``hfs_gen`` is run with ``--bits 24 --rms 1048576``, which is the usual
12-bit stimulus scaled by 2^11, so the tuner model sees the signal before
quantization. Per antenna and sample the model

1. scales the sample by 2^-11 and by the input level (``+level_db``, -6 dB
   by default, so the AGC has to act),
2. applies the AGC gain word of that ADC cycle with the law of the interface
   document, ``gain_dB = (agc_gain - 2048) / 64``,
3. adds a DC offset (``+dc``, 12 LSB on I and -6 LSB on Q by default) and an
   IQ gain and phase imbalance (``+iq_gain_db``, ``+iq_phase_deg``, none by
   default),
4. rounds to the nearest integer and clips to -2048..2047, counting clipped
   components.

The sample is driven on the falling edge of ``clk_adc``.

Configuration
~~~~~~~~~~~~~

Every test programs the same set through APB, commits it, waits for ``BUSY``
to clear and checks that the commit was accepted with valid tables. Every
configuration register and the staging entry then read back what was
written. The head mode, generator taps, base state and phase table are those
of the generator run (``config.txt`` and ``phases.txt``).

==================== ==============================================================
register             value
==================== ==============================================================
``FE_CTRL``          DC shift 15, AGC on, attack shift 1, settle shift 4, IQ step
                     shift 6, IQ correction off (``+iq_enable``)
``FE_AGC``           target 4096, initial word 2048
``RSMP_TNCO``        2,158,845,995 (30.4 / 15.12)
``RSMP_FIR``         129 taps
``RSMP_FIR_COEF``    SRRC, roll-off 0.05, two samples per symbol, coefficient d at
                     ``t = d / 2`` symbols, scaled to unit DC gain and rounded to
                     Q1.15 (centre 16,601)
``ACQ_MODE``         degree 8, pre-amble 82, post-amble 83 (FH420)
``ACQ_PN``           taps 0x63, base state 1
``ACQ_PHASE``        one entry, margin 20
``ACQ_SETTLE``       2,000 symbols
``ACQ_COARSE``       D1 = 10, D2 = 50, one window each
``ACQ_WRAP_DIST``    2,048
``ACQ_SEARCH``       eta 64 (a quarter of the ideal peak), adapt shift 3, timeout 4,
                     one confirmation
``ACQ_WINDOW``       BSW 20, FSW 60
``ACQ_SWITCH``       margin 64, 3 frames
``ACQ_THRESHOLD``    path 32, floor 16, averaging shift 2
``ACQ_LOSS``         4 missed heads, re-acquisition limit 2, long-echo scan off
``TRK_CTRL``         fine and timing loops on, DPLL shift 1, KP shift 1, KI shift 12
``TRK_APPLY``        32 symbols
``CHEST_CTRL``       no averaging, threshold factor 8 (128), all taps of the build
``EQ_CTRL``          64QAM, CSI scale 32
``EQ_GRID``          1,214 (``sqrt(3780 / 42) * 2^7``)
``OUT_CTRL``         output on
``IRQ_ENABLE``       every flag
==================== ==============================================================

The loop gains were chosen on the ``top_cfo`` stimulus, run from zero initial
state. A DPLL shift of 0 left 5.7 Hz RMS and a shift of 1 left 3.3 Hz, because the measurement noise
of one frame passes whole into the word at shift 0. KI shifts of 11 and 10
made the SCO estimate swing by more than 100 ppm, so 12 stays. The DC shift
of 15 puts the corner of the DC loop near 150 Hz, far below the carrier
spacing of 2 kHz. With a shift of 10 the corner is at 4.7 kHz, and the
carriers within about ten of DC lost most of their MER.

Stream sink and monitors
~~~~~~~~~~~~~~~~~~~~~~~~

The sink takes beats with a random ``m_axis_tready`` (70% by default) and
checks every beat against the interface document:

* a beat that is offered and not taken stays unchanged until it is taken,
* a frame starts with ``start``, holds one frame index, phase and exponent,
  and has exactly 3,780 beats with ``TLAST`` on the last one only,
* the gaps in the frame index of consecutive delivered frames add up to the
  final ``DROP_COUNT`` (tests without a stream break or lock loss),
* ``m_axis_tvalid`` is low whenever the core is in reset, and a frame cut by
  a core reset is dropped by the sink and reported.

Every 4,096 core cycles the testbench reads ``ACQ_STATE``, ``TRK_CFO``,
``DROP_COUNT`` and ``MOVE_LEVEL``, and drains the boundary-move log with
``MOVE_LOG``. Each log entry must be valid and name a direction of early or
late, and ``IRQ_STATUS.MOVE_LOST`` must stay clear. At the end of a run
``irq`` must equal the OR of the ``IRQ_STATUS`` flags, because every flag is
enabled.

Four probes are bound into the design by module name, with the unit ports
that the specification lists, so the testbench needs no instance names:

============= ============== ==============================================================
probe         bound into     records
============= ============== ==============================================================
acquisition   ``hfs_acq``    every frame event; for two locked heads in a row the spacing
                             ``t0(k+1) - t0(k) - F`` must equal the reported move (-1, 0
                             or +1), and the count of moved events must equal the count
                             of log entries read over APB
equalizer     ``hfs_eq``     job, inputs, output words and response in the files of the
                             equalizer section (with ``+probe``)
resampler     ``hfs_rsmp``   popped samples, NCO updates, half and symbol beats in the
                             files of the resampler section (with ``+probe``)
FFT           ``hfs_fft``    per job the first read of every operand word and the last
                             write of every point, in the files of the FFT section (with
                             ``+probe``)
============= ============== ==============================================================

Every check is counted. A run prints ``RESULT: PASS`` only when all checks
passed, and ``RESULT: FAIL`` with the count otherwise. A watchdog in core
cycles ends a run that overstays its frame budget with ``RESULT: FAIL``.

Tests
-----

Every test runs on FH420 with a constant head phase and one path, at the
small build, from random initial state with assertions on. A frame is
213,333 core cycles, and "frames" in a figure are counted from the release of
the core reset. Every test also runs the monitors above.

=================== ============================================ ============================
target              stimulus                                     pass figure
=================== ============================================ ============================
``top_smoke``       seed 21, 25 dB, no offsets                   lock, 3 whole frames
``top_bittrue``     seed 22, 25 dB, no offsets, probes on        0 mismatches
``top_mer``         seed 23, 25 dB, 64QAM, AWGN                  loss at most 0.25 dB over
                                                                 8 locked frames
``top_acq``         seeds 101 to 120, 20 dB, 200 kHz, 50 ppm     first valid frame within 12
                                                                 frames in 19 of 20 seeds
``top_cfo``         seed 24, 20 dB, 200 kHz, 50 ppm              at most 3 Hz RMS over the
                                                                 first 16 locked frames
``top_stall``       seed 25, 25 dB, equalizer probe on           0.9 frame: no drop, 2.2
                                                                 frames: drops, all gaps
                                                                 counted
``top_reset_adc``   seed 26, 25 dB                               every check listed below
``top_reset_core``  seed 27, 25 dB                               every check listed below
=================== ============================================ ============================

``top_smoke`` programs and commits the block, reads the configuration back,
and waits for lock and three whole frames.

``top_bittrue`` runs like the smoke test with the resampler, FFT and equalizer
probes on, and then runs the unit checkers on their files (see below).

``top_mer`` takes the first 8 delivered frames, which are all locked frames,
and compares their MER against ``hfs_ref`` on the same generated frames, run
with the same margin (20), tap count (32), threshold (8) and no averaging.

``top_acq`` runs the 20 seeds as separate simulations, as many at a time as
``nproc`` gives, and measures the time from the core reset to the first beat
of the first delivered frame. Seed n also places the first head at
``1000 + (397 n mod 4200)`` symbols and starts the sampling at ``(n mod 10) /
10`` symbol, so the seeds differ in head position and sampling phase as well
as in noise and data. A seed counts only if its run passed its own checks. A
run without a frame ends at its 14-frame limit.

``top_cfo`` reads ``TRK_CFO`` and ``TRK_SCO`` at each of the first 16 locked
frame events (the acquisition probe flags them) and forms the RMS of the
residual offset.

``top_stall`` stalls the sink three times, each from the first
``m_axis_tvalid`` of a frame with ``m_axis_tready`` low throughout: 0.9, 1.6
and 2.2 frames, with two or three frames of normal traffic between them.
Frames must stay whole, the index gaps must equal the counted drops, and
every delivered carrier must equal the equalizer's word for it.

``top_reset_adc`` holds the ADC reset for 63 ADC cycles during a frame's
output. It checks that the AGC word is 2048 in reset, that an APB read in the
first core cycle after the release returns ``ID`` without error, that
exactly one flush is counted, that lock is gone a quarter frame later, that
at most the frame already in output is delivered after the break, and that
whole frames come again.

``top_reset_core`` asserts the core reset during a frame's output with an APB
transfer open. ``PREADY`` and ``m_axis_tvalid`` must stay low through 30
cycles of reset, the first read after the release must return ``ID``, and
``COMMIT_STATUS`` and ``FRAME_COUNT`` must read their reset values. The sink
reports the cut frame and drops it. The block is then reprogrammed and must
deliver whole frames again.

The residual carrier offset is the generator's offset minus the offset that
the carrier NCO actually removes. The NCO word ``W`` (``TRK_CFO``) counts per
2-sps sample of the receiver, whose rate follows the timing NCO, so

::

  R        = 2158845995 + TRK_SCO                      (modulo 2^32)
  f_half   = 30.4e6 (1 + sco_ppm 1e-6) 2^30 / R          (Hz)
  residual = cfo - W f_half / 2^32                      (Hz)

Both registers are read at each locked frame event. While the timing loop
still converges, ``f_half`` is off by up to the 50 ppm of the test, which is
10 Hz at 200 kHz, so reading ``W`` against the nominal 15.12 MHz would
misstate the residual.

The MER of the RTL is computed against the transmitted carriers at the
equalizer's output scale. The equalizer section gives the carriers as the
unit-power 64QAM points times ``sqrt(3780)``, so the reference for carrier k
is ``c_k sqrt(3780) 2^-e`` in output LSB, with e the frame's exponent. No
gain or phase is fitted. The first delivered frame is matched to the
generated frame that gives it the highest MER, and the next delivered frames
follow it by their frame-index differences. The double model's MER over the
same generated frames is combined from its per-frame figures by averaging
the error powers.

The interface document gives the small build a stall limit of about 1.66
frames, so the 1.6-frame stall is not expected to drop a frame there, and the
test prints how many it dropped. The 2.2-frame stall is there so that the
small build drops and counts frames at all.

What ``top_bittrue`` compares
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

There is no per-frame chain model yet, so the test compares the parts of the
running chain that the unit checkers cover, on the traffic of a locked
receiver:

* ``hfs_check rsmp``: every half and symbol sample of the resampler, from the
  ADC samples it popped and the NCO updates it received;
* ``hfs_check fft``: every output word and the exponent of every body and
  channel transform, from the operand words that the first pass read;
* ``hfs_check eq``: every output word, CSI and the MER response of every
  equalizer job, from the body and channel transforms it read;
* ``top_eval stream``: every carrier, CSI and exponent on the stream equals the
  equalizer's word for that frame and carrier.

Correlation, channel estimation, PN removal and the loops are not compared
bit by bit at the top level.

Measured results
----------------

These are the results of the targets above, each run alone. The model runs
about 80,000 core cycles a second on a loaded machine, about 2.7 s per frame.
``top_acq`` was run with ``NPROC=2``, which changes only how many seeds run
at a time.

=================== ============================================ ==========
target              measured                                     verdict
=================== ============================================ ==========
``top_smoke``       lock at frame 5.4, 3 whole frames by 9.7     pass
``top_bittrue``     resampler 609,540, FFT 68,046 and equalizer  pass
                    34,032 values, 11,340 streamed carriers, no
                    mismatch
``top_mer``         22.32 dB against 24.69 dB, loss 2.37 dB      fail
``top_acq``         20 of 20 seeds, from 7.05 to 7.99 frames     pass
``top_cfo``         5.64 Hz RMS, worst 19.0 Hz (first locked     fail
                    frame)
``top_stall``       0.9 and 1.6 frames: no drop, 2.2 frames: one pass
                    drop and one index gap, 64,260 streamed
                    carriers equal to the equalizer's words
``top_reset_adc``   lock again 5.7 frames after the reset, two   pass
                    more whole frames 9.0 frames after it
``top_reset_core``  lock again 5.7 frames after the reset, two   pass
                    more whole frames 9.0 frames after it
=================== ============================================ ==========

The MER and CFO misses share one cause as far as we can see from the ports.
The timing error is formed from the correlation powers one symbol either
side of the peak, and for a Nyquist pulse both of those are the square of
the same small value, so the error has no first-order gain. With no clock
offset in the stimulus the sampling phase still walks by about 0.06 symbol
per frame, and the SCO estimate swings slowly around its target.

Files
-----

Each run writes its files into ``build/<target>``. The generator's files are
in ``gen/``. Every file has a first line starting with ``#`` that names the
fields, then one record per line of whitespace-separated decimal integers.

============================== =========================================================
file                           records
============================== =========================================================
``top_carriers.txt``           ``frame k i q csi exponent`` per delivered beat
``top_frames.txt``             ``frame phase exponent first_cycle last_cycle gap`` per
                               delivered frame, gap being the frames missing before it
``top_polls.txt``              ``cycle state cfo drops move_level`` per status poll
``top_moves.txt``              ``cycle frame direction`` per boundary-move log entry
``top_cfo.txt``                ``locked cycle cfo sco`` per locked frame event, both
                               signed
``top_events.txt``             ``cycle t0 frame phase locked move discard spacing`` per
                               frame event
``eq/``, ``rsmp/``, ``fft/``   the unit files of the equalizer, resampler and FFT
                               sections
============================== =========================================================

Planned cases
-------------

These cases are planned and not yet run:

1. The boundary follows a later, stronger path only until the first path
   leaves the estimation window: FH420, margin 40, paths at 0 and +100, the
   first fading. The boundary must slew at most 20 symbols toward the second
   path and stop, every move logged, and return when the first path comes
   back.
2. The carrier loop locking 1,800 Hz off: a D = 50 residual beyond the
   +/-900 Hz fine range. With ``ACQ_ALIAS`` at 4 the alias check must remove
   the whole 1,800 Hz step within the first four locked heads, and no frame
   may be delivered with the error. The tests above leave ``ACQ_ALIAS`` at 0.
3. An echo inside the guard but beyond ``L - m``: margin 20 and a -6 dB echo
   at 300 symbols. The span warning and its interrupt must be raised.
4. A configuration staged while a commit is pending: writes to frozen
   registers answer ``PSLVERR`` and the pending commit takes effect whole at
   the next boundary.
