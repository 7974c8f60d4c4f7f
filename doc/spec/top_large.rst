Top-level tests of both builds, the front end and the registers
===============================================================

The top-level testbench ``tb_top`` is compiled once per build from the same
sources. ``rtl/hfs_small.f`` gives the one-antenna model in
``build/top_model`` and ``rtl/hfs_large.f`` the two-antenna model in
``build/top_model_large``. Each model is built under its own lock, so tests of
both builds can run side by side. The testbench takes the antenna count from
the build's configuration, and the stimulus runner passes ``--antennas 1`` or
``--antennas 2`` to ``hfs_gen`` to match. Every antenna has its own tuner and
ADC model with its own AGC word, and reads its own column pair of
``adc.txt``.

Every top-level test that applies to both builds has a twin with the suffix
``_large`` (``top_smoke_large``, ``top_mer_large``, ``top_acq_large`` and so
on), with the stimulus, seeds and limits of the small test. The large twin of
``top_mer`` runs ``hfs_ref`` with 64 taps. The twins are defined in
``dv/top/large.mk``, and ``make test`` runs them in parallel with the rest,
so no test loses frames or seeds to save time.

Make variables
--------------

A new top-level test picks its build with these variables from
``dv/top/unit.mk``.

======================== ==========================================================
variable                 meaning
======================== ==========================================================
``TOP_BUILD``            build step of the small model (locked)
``TOP_BUILD_LARGE``      build step of the large model (locked)
``top_run``              run one seed on the small model: name, run directory,
                         generator flags, plusargs
``top_run_large``        the same on the large model
``top_run_on``           the same with the build (``small`` or ``large``) first
``TOP_SIM_small``,       the two simulators
``TOP_SIM_large``
``TOP_TAPS_small``,      retained taps of each build (32 and 64), for ``hfs_ref``
``TOP_TAPS_large``
======================== ==========================================================

Tuner and ADC additions
-----------------------

The tuner model of each antenna takes an extra level ``antenna_db[a]``
(plusarg ``+antenna0_db``, ``+antenna1_db``), which the front-end test steps
mid-stream. The model also accumulates the power of the analog signal at the
nominal gain word, after the IQ imbalance and without the DC offset, which is
what the AGC loop sees after DC removal. From it the testbench computes the
ideal gain word, the code that puts the mean power on the AGC target of
4,096:

``ideal = 2048 + 640 log10(128 x 4096 / P)``

where ``P`` is the mean of ``I^2 + Q^2`` at code 2048 in LSB^2. The
testbench counts every sample that the front end takes with a component on a
rail (-2048 or 2047), per antenna since the ADC reset, which is the rule of
``sat_count`` in the front-end section. A monitor checks in every test that
each AGC word holds for at least 256 ADC cycles between changes of the loop.
A core reset turns the loop off, and the word then goes to its initial code
at once, so the monitor starts again with the first change after the next
commit.

Two probes of their own are bound by module name. ``top_commit_probe`` in
``hfs_regs`` records each ``cfg_commit`` with the state of the cycle before
it (a ``frame_valid``, the lock, the frame index of the last boundary) and
keeps the tap beats of every head by frame and antenna. ``top_update_probe``
in ``hfs_trk`` counts the updates owed by the measurements taken (one per
enabled loop and taken peak report) and the carrier and timing updates
issued, plus the coarse results that were skipped.

Registers under traffic
-----------------------

``top_registers`` (both builds, seed 32, 25 dB) runs these steps in one
stream after lock:

1. The flags raised during the bring-up (``LOCK_GAINED``, ``COMMIT_DONE``,
   ``FRAME_DONE``) are read and cleared.
2. ``EQ_CTRL`` goes from CSI scale 32 to 64 and is committed while locked.
   Writes to ``EQ_CTRL``, a staging entry and ``COMMIT`` are issued at once
   and must answer PSLVERR, and ``COMMIT_STATUS`` must show ``BUSY`` and
   ``PENDING``. The commit must land in the cycle after a ``frame_valid``,
   with the receiver locked. With F the frame index of that boundary, the
   mean CSI of delivered frame F must be within 20% of frame F - 1 and that
   of frame F + 1 at least 1.6 times that of frame F.
3. Over one locked frame the updates owed must equal the updates issued.
   ``TRK_APPLY`` is then committed to 0 for 1.5 frames and back to 32, and
   ``DEADLINE_COUNT`` must rise by exactly the updates owed and not issued.
4. The CIR snapshot of each antenna must hold the tap beats that
   ``hfs_chest`` sent for that frame and antenna, with every entry at or
   above ``COUNT`` reading 0.
5. A sink stall of 2.2 frames must drop frames, and ``DROP_COUNT`` must
   equal the gaps in the delivered frame index once four more frames are
   delivered (the dropped frame is the third after the stalled one).
6. The ADC input is silenced until lock is lost. ``LOSS_COUNT`` must rise by
   one. A commit while unlocked must land within 24 cycles of the request
   and with no boundary. A commit of degree 5 must be rejected with
   ``ERR_LENGTH``, and the restored mode accepted. The signal then returns
   and the receiver must lock again.
7. With the input silenced again, ``SAT_COUNT`` of each antenna must equal
   the testbench's railed samples modulo 2^16.
8. An ADC reset must count one flush. The ADC clock then runs four times too
   fast for 2,000 cycles and at its own rate for 6,000 more, while the
   testbench logs every sample that the front end takes. ``top_eval
   overflow`` finds the first and the last logged sample among the words that
   the resampler popped, so the samples dropped by an antenna are those
   offered in between less the words popped in between. Both antennas must
   drop the same number N, and ``OVERFLOW_COUNT`` must have risen by exactly
   N in the small build and by N to 2N in the large one, as the interface
   document gives it.

``FRAME_COUNT`` is compared with the delivered frames 20 cycles after a last
beat, four times along the way. Every flag is checked set after its cause
and then cleared by writing 1, and those whose cause does not recur at once
must read 0 after the clear.

Three more tests raise the flags whose cause is the channel.
``top_irq_moves`` runs with a 150 ppm clock offset and the timing loop off,
so the boundary moves about every second frame. The testbench stops reading
the move log until ten moves have arrived, then ``MOVE_LEVEL`` must be 8,
``BOUNDARY_MOVE`` and ``MOVE_LOST`` set, and the moves read plus those lost
must equal the moved frame events. ``top_irq_span`` (an echo at 300 symbols,
-6 dB) must raise ``SPAN_WARN``, and ``top_irq_long_echo`` (an echo at 500
symbols) must raise ``LONG_ECHO``. Both run with the long-echo scan on
(``ACQ_LOSS.SCAN_ENABLE``), because the circular image of the echo at 300 lies
at lag 45, inside the clean span, and only the scan sees either echo at its
true delay. The echo at 500 lies past the far rank of the scan (which ends at
lag 489 at FH420), so it is found by the third rank.

``top_snapshot`` and ``top_snapshot_large`` run with the chain probes
(``+chain``), take one snapshot per antenna, run ``hfs_check chest`` on the
channel-estimate traffic and then ``top_eval snapshot``, which compares each
snapshot with the output beats of the pass of the same frame and antenna.
The snapshot therefore equals the model's estimate of that head.

Reset values
------------

``top_reset_values`` and its large twin read every register word of
``sw/regmap.yaml`` (arrays expanded, 791 words) and compare it with the reset
value that ``dv/top/reset_values.py`` computes from the description. The map
is read three times:

* after the power-on reset, with the ADC side still in reset, where every
  word must read its reset value,
* after a core reset alone in mid-stream, where every word must read its
  reset value except those of the ADC side. ``FE_GAIN`` must equal the
  tuner's AGC word, because the ADC side kept running. The core reset
  flushes the FIFO, and that flush is counted once the ADC side answers, so
  ``FLUSH_COUNT`` must read 1 and ``IRQ_STATUS`` only ``FIFO_FLUSH``,
* after an ADC reset alone, where the configuration must read back what was
  written, ``FLUSH_COUNT`` must rise by one, the AGC word must be 2048 during
  the reset and ``SAT_COUNT`` must not exceed the railed samples since the
  release.

Front end
---------

``top_frontend`` runs one stimulus twice side by side with IQ correction on
and an AGC settle shift of 3. The impaired run adds a DC offset of 40 LSB on I
and -20 LSB on Q, an IQ imbalance of 3% (0.257 dB) and 3 degrees, and tuner
level steps of +20 dB at frame 9 and -20 dB at frame 11 on every antenna. The
clean run has none of them. ``top_eval frontend`` takes the frames of the
impaired run that start on the stream more than three frames after the last
step and compares their MER with that of the same generated frames in the
clean run. The loss must be at most 0.25 dB over at least 8 frames. The
impaired run also checks that 16 blocks after each step every AGC word is
within 32 codes of the ideal word and stays there for the next 64 blocks, and
that ``SAT_COUNT`` equals the railed samples at the end.

Two antennas
------------

``top_large_mrc`` gives each antenna its own channel (antenna 0: paths at 0
and 5 symbols, the second at -8 dB; antenna 1: paths at 0 and 17 symbols,
the second at -6 dB) at 25 and 15 dB. Over the first 8 delivered frames the
combined MER must be at most 0.25 dB below ``hfs_ref`` on both antennas and at
least the MER of ``hfs_ref`` on antenna 0 alone. ``top_large_fade`` puts
antenna 1 in a 100 Hz Rayleigh fade and leaves antenna 0 static, both at 25
dB. Over 12 delivered frames the receiver must keep its lock and its frames,
and the MER must be at most 0.5 dB below ``hfs_ref`` on antenna 0 alone.

The first valid frame and the stall limit of the large build are measured by
``top_acq_large`` and ``top_stall_large`` with the limits of their small twins
(12 frames in 19 of 20 seeds, and no drop for a stall of 0.9 frame).

Measured results
----------------

The results below come from the clean-clone ``.ci/run`` of 532456b, whose RTL
is that of this release (``make test-<target>``).

========================= ========================================================== =======
target                    measured                                                   verdict
========================= ========================================================== =======
``top_smoke_large``       3 whole frames of 3,780 carriers after lock                pass
``top_bittrue_large``     every unit and connection of both antennas on 7 delivered  pass
                          frames, no mismatch (5,369,973 connection and buffer
                          values, 185,220 stream values)
``top_stall_large``       0.9 frame: no drop, 1.6 frames: one drop (the large build  pass
                          holds about 1.35 frames), 2.2 frames: two drops; 3 index
                          gaps and 3 counted drops, 64,260 carriers of 17 frames
                          equal to the equalizer's words
``top_large_mrc``         23.824 dB against 24.018 dB combined and 23.350 dB for     pass
                          the better antenna alone in the double model (loss
                          0.194 dB)
``top_registers``         1,469 samples dropped at a fourfold ADC clock (8,083       pass
                          offered, 6,614 popped) and 1,469 counted, ``SAT_COUNT``
                          671 against 671 railed samples, 3 index gaps, relock
                          after the loss at frame 33.72
``top_registers_large``   1,469 samples dropped by each antenna and 1,469 counted    pass
                          (allowed 1,469 to 2,938), the other checks on both
                          antennas (677 and 676 railed samples), 4 index gaps,
                          relock after frame 35.96
``top_reset_values``      every word equal to its reset value after power-on, the    pass
                          core reset and the ADC reset
``top_irq_span``          ``SPAN_WARN`` raised within 3 locked frames and cleared    pass
``top_irq_long_echo``     ``LONG_ECHO`` raised within 3 locked frames and cleared    pass
``top_frontend``          gain word within 10.4 and 10.7 codes of the ideal over     pass
                          the 64 blocks after each 20 dB step; MER 24.517 dB with
                          the impairments against 24.523 dB without over the same
                          8 frames
``top_frontend_large``    MER 27.290 dB with the impairments against 27.298 dB       pass
                          without over the same 8 frames
========================= ========================================================== =======

Both ``top_frontend`` runs have the IQ correction on and an AGC settle shift
of 3, which ``top_mer`` does not, and their MER is close to that of
``top_mer`` at the same 25 dB SNR (24.52 against 24.64 dB). Before the IQ
loop was held over the frame heads, both runs lost about 5.4 dB to the real
BPSK head, which pulls the weight off when there is no carrier offset, and
the comparison of two runs with the correction on could not show it.
``top_mer_iq`` and ``top_mer_iq_imbalance`` measure the correction alone
against the double model, as the front-end section describes.

Two checks of ``top_registers`` used to fail in the testbench.
``DROP_COUNT`` was compared two frames after the stall, before the gap of the
dropped frame showed in the index, and the acquisition probe compared the
spacing of the last locked head before the loss of lock with the first one
after the relock. The frame index counts frame events, and none is sent while
the unit searches, so the first head after a relock carries the next index at
any distance. The probe now starts a new row of locked heads on
``lock_lost``.
