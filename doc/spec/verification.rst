Top-level verification
======================

The top-level testbench ``tb_top`` (``dv/top``) drives ``hfs_top`` through its
ports only: a tuner and ADC model per antenna, an APB4 master, and an
AXI4-Stream sink with random backpressure. One Verilator model per build
serves every top-level test of that build, and a plusarg (``+test=NAME``)
selects the test, so each model is built once per change of the RTL. This
section describes the small build. The large build and its tests are
described in the next section. The stimulus comes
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
carriers within about ten of DC lost most of their MER. These figures were
measured before both loops started at full gain, and the shifts now apply only
once the loops have settled.

Stream sink and monitors
~~~~~~~~~~~~~~~~~~~~~~~~

The sink takes beats with a random ``m_axis_tready`` (70% by default) and
checks every beat against the interface document:

* a beat that is offered and not taken stays unchanged until it is taken,
* a frame starts with ``start``, holds one frame index, phase and exponent,
  and has exactly 3,780 beats with ``TLAST`` on the last one only,
* each delivered frame has a higher index than the one before it (modulo
  2^16, a step of less than 2^15), so no frame comes twice or out of order,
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

Every run ends with a ``TOP: ... boundary`` line that gives the pairs of
locked heads compared by the acquisition probe below, the largest boundary
step between them in symbols against the limit of one, the steps unlike their
reported move, and the moves logged against those seen.

Four probes are bound into the design by module name, with the unit ports
that the specification lists, so the testbench needs no instance names. The
bind statements are kept in ``dv/top/top_binds.sv``, together with those of
the chain probes of ``top_bittrue`` (see below):

============= ============== ==============================================================
probe         bound into     records
============= ============== ==============================================================
acquisition   ``hfs_acq``    every frame event; for two locked heads in a row (frame
                             indices k and k + 1) the spacing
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

The tests in this table run on FH420 with a constant head phase and one path, at the
small build, from random initial state with assertions on. A frame is
213,333 core cycles, and "frames" in a figure are counted from the release of
the core reset. Every test also runs the monitors above.

==================== ============================================ ============================
target               stimulus                                     pass figure
==================== ============================================ ============================
``top_smoke``        seed 21, 25 dB, no offsets                   lock, 3 whole frames
``top_bittrue``      seed 22, 25 dB, 100 kHz, 50 ppm, probes on   0 mismatches in every unit
                                                                  and connection
``top_bittrue_echo`` seed 261, 25 dB, echo at 300 symbols,        0 mismatches in every unit
                     -6 dB, long-echo scan on, probes on          and connection
``top_mer``          seed 23, 25 dB, 64QAM, AWGN                  loss at most 0.25 dB over
                                                                  8 locked frames
``top_acq``          seeds 101 to 120, 20 dB, 200 kHz, 50 ppm     first valid frame within 12
                                                                  frames in 19 of 20 seeds
``top_cfo``          seed 24, 20 dB, 200 kHz, 50 ppm              at most 3 Hz RMS over the
                                                                  first 16 locked frames
``top_mer_scoS_tT``  seeds 41 to 50, 25 dB, SCO S of 0, 50 and    loss at most 0.25 dB over
                     100 ppm, sampling offset T of 0, 0.25 and    8 locked frames, each case
                     0.5 symbol (nine targets), and -100 ppm
                     at 0.5 symbol (``top_mer_scom100_t50``)
``top_stall``        seed 25, 25 dB, equalizer probe on           0.9 frame: no drop, 2.2
                                                                  frames: drops, all gaps
                                                                  counted
``top_reset_adc``    seed 26, 25 dB                               every check listed below
``top_reset_core``   seed 27, 25 dB                               every check listed below
==================== ============================================ ============================

``top_smoke`` programs and commits the block, reads the configuration back,
and waits for lock and three whole frames.

``top_bittrue`` runs like the smoke test, with every probe on, until seven
frames are delivered, and then runs the unit checkers on the recorded files
(see below). ``top_bittrue_skips`` runs the same checkers with every tracking
update skipped: ``TRK_APPLY`` is 0 from the first commit, the stimulus has no
offsets, the coarse stages are bypassed (their corrections would be skipped
as well) and ``ACQ_ALIAS`` is 2, so every locked head's tracking report skips
both updates while its alias report waits behind it in the tracking unit. The
NCO and coarse connections then carry nothing, which ``hfs_check links`` takes
for a missing probe, so that one checker is left out of this run. ``top_bittrue_echo`` runs the same checkers on the FH420 channel
of ``top_echo_guard`` (a -6 dB echo at 300 symbols, past the clean span) with
the long-echo scan on, until eight frames are delivered. There the true delays
published by the scan reach the channel estimate and the PN removal, so the
far slots are compared bit for bit on the running chain.
``top_bittrue_rotating`` runs them on FH945 seed 240 of ``top_rotating`` (the
200-entry table from index 120, 20 dB, 200 kHz, 50 ppm, placed as that seed
is), until its stimulus ends, so the head-phase identification of rotating
heads is compared on the running chain as well. The acquisition checker reads
the phase table from its own folder, so the test copies ``gen/phases.txt``
into ``acq/`` before the checkers run. Every unit and connection must show 0
mismatches, and in the clean-clone run of 2c66ec1 every one did (346 values
of acquisition among them).

``top_mer`` takes the first 8 delivered frames, which are all locked frames,
and compares their MER against ``hfs_ref`` on the same generated frames, run
with the same margin (20), tap count (32), threshold (8) and no averaging.

``top_acq`` runs the 20 seeds as separate simulations, as many at a time as
``nproc`` gives, and measures the time from the core reset to the first beat
of the first delivered frame. Seed n also places the first head at
``1000 + (397 n mod 4200)`` symbols and starts the sampling at ``(n mod 10) /
10`` symbol, so the seeds differ in head position and sampling phase as well
as in noise and data. A run ends one frame after its first delivered frame,
or at its 14-frame limit if no frame comes.

The block marks every frame it delivers as valid, so the first delivered
frame counts as the first valid frame only if it and every frame after it are
right. A seed therefore counts only if its run passed its own checks and every
delivered frame meets the frame limits below. A seed whose first frame misses
them fails even if a right frame follows within 12 frames. After its
simulation each seed runs ``hfs_ref`` on its own stimulus (margin 20, 32 taps
on the small build and 64 on the large one, threshold 8, no averaging), and
``top_eval`` compares every delivered frame with its generated frame and with
that double model:

- the frame carries the generated frame's phase and follows the frames before
  it in stimulus order, by the 3 dB match of the rotating tests below, which
  only places the frame,
- its MER lies at most 0.5 dB below the double model's MER for the same
  generated frame,
- its wrong 64QAM decisions number at most E + 6 sqrt(E) + 6, where E is the
  count that the double model's MER predicts for Gaussian noise. A carrier
  counts once when its I or Q decision differs from the sent symbol.

At 20 dB the double model gives 19.55 to 19.91 dB on the small build, which
puts the decision limit between 290 and 350 of the 3,780 carriers. A frame at
5 dB MER carries more than 3,000 wrong decisions, so it fails both limits
although it passes the 3 dB match. ``top_eval acq`` prints for every seed the
first frame's MER and wrong decisions against its limit, the frame with the
least decision margin and the largest MER loss.

The ten ``top_mer_scoS_tT`` targets (``dv/top/timing.mk``) run the
``top_mer`` measurement with a sample-clock error and an initial sampling
offset, for example ``top_mer_sco100_t50`` at 100 ppm and half a symbol. A
negative error is written with an ``m``, so ``top_mer_scom100_t50`` runs at
-100 ppm and half a symbol. The
sync probe (``dv/top/top_sync_probe.svh``, bound into ``hfs_rsmp``) prints a
``SYNC:`` line and writes a record of ``sync.txt`` for every locked frame: the
fractional timing error of the strongest path at the on-time sample (from the
generator's delay and the timing NCO's position), the residual carrier
offset, and the share of the CIR energy outside the retained and the 16
strongest taps for that error. It finds the input sample numbering by
correlating the popped samples with the stimulus file. When the stimulus is
several generator runs sent back to back (``gen/seams.txt``), each run starts
its transmitter time again at its own first sample, so the probe times every
sample from the run it came from. With ``+timing_bound=B`` every locked frame
must read a timing error within B symbols. ``top_mode_change`` uses 0.1
symbol, the bound that the synchronization testbench holds for locked heads.

``top_cfo`` reads ``TRK_CFO`` and ``TRK_SCO`` at each of the first 16 locked
frame events (the acquisition probe flags them) and forms the RMS of the
residual offset.

``top_stall`` stalls the sink three times, each from the first
``m_axis_tvalid`` of a frame with ``m_axis_tready`` low throughout: 0.9, 1.6
and 2.2 frames, with two or three frames of normal traffic between them.
Frames must stay whole, the index gaps must equal the counted drops, and
every delivered carrier must equal the equalizer's word for it.

``top_reset_adc`` holds the ADC reset for 63 ADC cycles during a frame's
output. It checks that the AGC word is 2048 in reset and on the first 250 ADC
edges after the release, because the loop measures a whole block of 256
samples before its first step. An APB read in the first core cycle after the
release must return ``ID`` without error, exactly one flush must be counted,
lock must be gone a quarter frame later, and at most the frame already in
output may be delivered after the break. Four whole frames must then come
again. The test runs with the resampler probe, so that ``top_eval reset`` can
also check the first word that reaches the core after the break (see below).

``top_reset_core`` asserts the core reset during a frame's output with an APB
transfer open. ``PREADY`` and ``m_axis_tvalid`` must stay low through 30
cycles of reset. The core leaves reset on the second rising edge after
``rst_core_n`` rises, and a read of ``FRAME_COUNT`` whose setup phase is the
cycle after that edge must have ``PREADY`` low in its first access cycle and
high in the second, return 0 without PSLVERR, and leave ``m_axis_tvalid`` low
throughout. ``ID`` and ``COMMIT_STATUS`` must then read their reset values.
The sink reports the cut frame and drops it. The block is then reprogrammed
and must deliver four whole frames again.

After either run ``top_eval reset`` takes every whole frame that the sink
received, finds the generated frame that it fits best and checks these rules:

* every frame fits its generated frame by at least 3 dB, and within one lock
  the frame index and the generated frame step together,
* a frame sent before the reset ends, with its next head and a slack of 64
  symbols, before the first sample lost to the reset, and a frame after the
  reset starts at least 64 symbols after the release,
* after an ADC reset the index step across the break is at least one more
  than the number of heads received whole before the break, and less than the
  step of the generated frames, because the heads of the reacquisition have
  no frame events; after a core reset the first index of the new lock equals
  the first index after power-on,
* the summed MER of the four or more frames after the reset is at most 0.25
  dB below ``hfs_ref`` on the same generated frames, run with the margin, tap
  count and threshold of ``top_mer``. The two or three frames before the
  reset give a figure only, because the target is set over 8 locked frames,
  which ``top_mer`` measures in the same setting,
* after an ADC reset exactly two popped words carry the break mark (power-on
  and the reset), and the second is the sample of an ADC edge from the third
  to the twentieth after the release, followed by the next 15 samples without
  a gap. A sample of the first two edges, taken while the front end is still
  in reset, must never reach the core, and the flush steps of the FIFO
  section with ``STAGES`` = 2 end well before the twentieth edge. The first
  word may lie up to 2 LSB off its sample, because the DC loop starts again
  from 0 but runs as soon as the configuration word arrives, which can be
  before the flush ends.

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

We have no bit-true model of the whole chain, so ``top_bittrue`` checks every
unit of the running receiver on its own traffic instead. A probe bound into
each unit records the unit's inputs and outputs at its ports, and the unit's
checker recomputes the outputs from the recorded inputs. A second set of
probes records both ends of every connection in ``hfs_top``, so a wiring slip
fails even where each unit is right on what it was given. The stimulus has a
carrier offset and a clock offset, so the loops, the NCO updates and the
boundary all move while we record.

The chain probes write only with ``+chain``. They need the folders ``links``,
``corr``, ``acq``, ``trk``, ``chest``, ``pnr``, ``sched`` and ``fe0`` in the run
directory, which ``dv/top/chain.mk`` creates.

=============== ===================== ==========================================================
checker         files                 compared
=============== ===================== ==========================================================
``top_fe``      ``fe0/``              the gain word and the FIFO word of every ADC cycle
``rsmp``        ``rsmp/``             every half and symbol sample
``corr``        ``corr/``             every correlator beat, with its half-symbol value
``acq``         ``acq/``              coarse measurements, peak reports, moves and frame events
``trk``         ``trk/``              every carrier and timing update and every skip
``chest``       ``chest/``            every tap and ``cir_done`` beat, with the far-slot
                                      measurement beats in ``chest_far.txt``
``pnr``         ``pnr/``              every store row of every job
``fft``         ``fft/``              every word and exponent of body and channel transforms
``eq``          ``eq/``               every output word, CSI and MER response
``drift``       ``chest/``            every drift report of the channel estimate: ``re`` and
                                      ``im`` against z of the phase alignment summed over the
                                      antennas, ``last_idx``, ``pos`` from the frame's ``t0``,
                                      and exactly one report per aligned pass
``stream``      ``sched/``, ``eq/``   every accepted beat: i, q, CSI and exponent, TUSER phase
                                      and start, and TLAST, against the equalizer job of the
                                      frame that TUSER names
``links``       ``links/``            every record at both ends of every connection, and the
                                      buffers between units (see below)
=============== ===================== ==========================================================

Each checker prints the number of values it compared. An empty or missing
file, a file it cannot parse and a checker that exits without a verdict all
fail the test, and every checker runs even when an earlier one failed.
``top_eval stream`` also runs, as before.

The front end is the only unit whose checker file cannot be written at its
ports alone. Its probe records ``fe0/fe_adc.txt``, one record per ADC edge
from the release of ``rst_n`` with the ADC port, ``agc_gain`` and the
configuration in force (the ``cfg_adc`` probe point of the front-end
section) with the synchronized IQ hold (``iq_hold_before``), and ``fe0/fe_pop.txt`` (``p re im brk``, one record per word the
core popped). ``hfs_check top_fe`` joins them into ``fe_vectors.txt``. The
gain and the configuration of cycle n are the values seen on edge n + 1, and
the FIFO words are the words popped, in order. The flush after the ADC reset
may keep the first few words out of the FIFO, so the join looks for the
first popped word over the first 200 words with the DC loop of the
front-end section, and it fails when the words fit only a start of x other
than the first edge. The words that never reached the port are filled in
from that prefix, which adds at most 30 values to the count that are not a
result.

A few other records are inferred at the ports:

* ``trk``: ``deadline_miss`` does not say which update was skipped. The probe
  keeps the measurements taken and not yet finished in arrival order (drift,
  peak, coarse within one cycle), drops the newest on ``report_lost``, and
  empties the list once ``busy`` has been low for three cycles. An issued
  update belongs to the oldest listed measurement with its ``apply_at``, and
  every older one has then finished without an update. A skip belongs to the
  oldest listed measurement whose update would miss at the present symbol, so
  a report that waited behind another one is logged with its own sequence
  number. A tracking report skips its carrier update first and then its
  timing update, and every other kind has only a carrier update. A tracking
  report has no carrier update when ``fine_enable`` is clear, when ``pair``
  is clear, when the drift reports carry the loop, or when its ``pos`` lies
  less than 64 symbols past the latest carrier update issued, as the tracking
  section sets out, and then its one skip is the timing update. A skip with
  no measurement listed fails the run.
* ``chest``: the move distance and the discard flag of a pass are kept as the
  channel-estimation section describes, from the frame events and the first
  and last beats. A pass whose first beat arrives while ``busy`` is high is
  an overrun and is not recorded. ``chest_drift.txt`` holds one record per
  drift report, ``seq locked pos last_idx re im taken t0``, where ``seq`` is
  the latest pass recorded when the report appears, ``taken`` is 0 for a
  report that a newer one replaced while it waited, and ``t0`` is that of the
  latest frame event of the pass's frame. A report is replaced when
  ``drift_valid`` stays high and ``pos`` changes, and every run must count as
  many replacements as ``drift_lost`` pulses.
* ``pnr``: the store before a job is the first read of each row and the store
  after it the last write. Rows the job neither reads nor writes are not
  visible at the port and are written as 0 in both files.

The connection probes write one file per end, ``links/<connection>.<unit>.txt``,
with the simulation time and the value in hexadecimal. Transfers are recorded
when they are accepted, read data ``JOB_RD_LAT`` or ``TAP_RD_LAT`` cycles after
the read, and configuration, status, table ports and handshake levels when
they change. The checker names the producer and the consumers of every
connection, so a missing probe fails as well. In ``dv/top/top_binds.sv`` each end
is one line, for example ``HFS_LINK(sched, fft_req, fft_req_valid && fft_req_ready,
fft_req)`` names the unit, the connection, the strobe and the value. The macros
``HFS_LINK_READ`` (read data after a latency), ``HFS_LINK_LEVEL`` (recorded on
change) and ``HFS_LINK_CORE`` (the ``hfs_top`` end on the core clock) cover the
other kinds. The FIFO words are compared
between ``fe0/fe_pop.txt`` and ``rsmp/rsmp_in.txt``, and the run must contain
both kinds of transform.

The frame store and the channel buffer sit between units, so no connection
probe sees what one unit leaves there for the next. ``hfs_check links``
therefore also follows the data through them. Every store row that a PN-removal
job wrote or read must equal the input word of the body transform of that
frame and antenna (row ``a + m`` is input word a), and the equalizer must read
the output words and exponents of the body and channel transforms of its frame
and every antenna. The FFT probe names the frame and antenna of each job in
``fft/fft_frames.txt`` for this. A probe in the scheduler records every row
the frame-store writer puts down. Each row that PN removal reads must equal
the writer's row, and every input point of the body transform must equal the
store after PN removal, taken from the writer's row where PN removal never
touched it (most of the body).

Two more runs use the large chain model (``make test-top_bittrue_echo_large``
and ``make test-top_occupancy_fh945``):

============================ ============================================ ==============================
target                       stimulus                                     pass figure
============================ ============================================ ==============================
``top_bittrue_echo_large``   the stimulus of ``top_bittrue_echo`` on the  0 mismatches in every unit and
                             large build, both antennas                   connection
``top_occupancy_fh945``      seed 262, FH945, 25 dB, -6 dB echo at 800,   every shared resource busy at
                             both antennas, 64 taps, long-echo scan on,   most 213,333 cycles in each
                             busy probes on (``+occupancy``)              of 8 locked frame windows
``top_occupancy_worst``      seed 263, FH945, 25 dB, -6 dB echo at 945    as above, every frame finds
                             (G), the largest margin the registers        its store free, every PN
                             take, threshold factor 0, so every head      removal job within 33,000
                             keeps 64 taps, both antennas, long-echo      cycles, every channel
                             scan on                                      estimate with 64 taps
``top_occupancy_worst_scan`` as ``top_occupancy_worst`` with margin 76    as ``top_occupancy_worst``
                             or the bound where it is lower
============================ ============================================ ==============================

The occupancy probes count the busy cycles of the correlator, the FFT, the
job units and every RAM port from one locked head to the next, the reader
tables of the register block included. A run in which the correlator, FFT or
frame-store probes measured nothing fails. The measured windows are given in the budgets
section.

The two worst-case runs take the heaviest setting the registers accept at
FH945. ``ACQ_PHASE.MARGIN`` is bounded at 54 (a larger value answers PSLVERR),
which is the largest margin at which PN removal with a full tap list and an
echo at G keeps its 33,000-cycle share. ``top_occupancy_worst`` asks for 255
and ``top_occupancy_worst_scan`` for 76, and both take the smaller of that
and the bound (``+margin_largest``), so with the bound at 54 both run at 54.
Without a bound the first runs at the 8-bit field's largest value, where the
long-echo scan (it reaches ``2L - m - 1``) cannot publish an echo at 945, and
the second at 76, the largest margin at which it can. With the threshold
factor at 0 every lag is a candidate, so both heads of every frame keep all
64 taps. These runs add three measurements to the occupancy report:

* store reuse: frame k is written into store ``k mod 2`` from its first row,
  symbol ``t0 + G - m``, and frees it with its equalizer response. The slack
  of a frame is the time from the release by the frame before it in that
  store to its own first row, and a frame whose first row finds the store
  still held (``top_store_reuse_probe`` in ``hfs_sched``) fails the run,
* job length: the cycles from the acceptance of each PN-removal job to its
  response (``top_job_probe``), held to the 33,000-cycle share of the
  budgets section with ``+pnr_share``,
* tap lists: every ``cir_done`` beat after the first lock must carry 64 taps
  (``+full_taps``).

The MER of these runs is not measured, because the noise taps that fill the
lists cost several dB by design.

=================================== ============================================ ==========
target                              measured                                     verdict
=================================== ============================================ ==========
``top_occupancy_worst_scan`` (54)   FFT 91,268 busy cycles per frame window      pass
                                    (the busiest), PN removal 65,954, longest
                                    PN-removal job 32,978 cycles over 16 jobs,
                                    18 of 18 estimates with 64 taps, least
                                    store-reuse slack 46,110 cycles over 6
                                    frames, none late
``top_occupancy_worst`` (54)        the same figures, as the same setting        pass
=================================== ============================================ ==========

Before the bound, at margin 76, the longest job took 33,746 cycles (746 over
the share), and at margin 255 no far tap reached PN removal, whose longest job
then took 17,362 cycles. The frame fitted in every run, with the FFT at 43% of
the budget and at least 43,485 cycles between the release of a store and its
next first row.

Rotating heads and head-mode commits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests live in ``dv/top/heads.mk`` and ``dv/top/tb_top_heads.svh``. They
use phase tables of our own from ``dv/tests/cases``, one shift per line, which
``hfs_gen`` reads with ``--phase-file``. The testbench programs the states that
the generator writes in ``phases.txt``.

============================== ===== ======= ============================== ===================
file                           mode  entries shift of entry k               differences
============================== ===== ======= ============================== ===================
``phases_fh420_225.txt``       FH420 225     (k (k + 1) / 2 + 6 k) mod 255  7 to 230, wrap 231
``phases_fh945_200.txt``       FH945 200     (k (k + 1) / 2 + k) mod 511    2 to 200, wrap 341
``phases_fh945_256.txt``       FH945 256     (k (k + 1) / 2 + 3 k) mod 511  4 to 258, wrap 321
``phases_fh420_16.txt``        FH420 16      (k (k + 1) / 2 + 20 k) mod 255 21 to 35, wrap 90
``phases_fh420_ambiguous.txt`` FH420 16      listed in the file             10 (twelve times),
                                                                            23, 27, 31, wrap 54
``phases_fh420_one.txt``       FH420 1       137                            0
============================== ===== ======= ============================== ===================

In the quadratic tables every difference, the wrap included, occurs once, and
the differences are consecutive integers. A slip read one symbol off therefore
lands on a valid neighbouring entry, which is the hard case for head
identification. The ambiguous table has a longest ambiguous run of 5.

======================= =========================================== =============================
target                  stimulus                                    pass figure
======================= =========================================== =============================
``top_rotating``        FH420 with 225 entries (seeds 201 to 220)   first valid frame within 12
                        and FH945 with 200 entries (seeds 221 to    frames in 19 of 20 seeds of
                        240), 20 dB, 200 kHz, 50 ppm                each mode, every delivered
                                                                    frame with its own phase and
                                                                    within its decision limit,
                                                                    ``TRK_SCO`` within 15% of the
                                                                    clock error at the first
                                                                    locked head of every seed
                                                                    that delivers
``top_rotating_long``   as ``top_rotating`` with seeds 401 to 440   first valid frame within 12
                        (FH420) and 441 to 480 (FH945), run on      frames in 38 of 40 seeds of
                        request only                                each mode, the per-frame and
                                                                    per-seed checks of
                                                                    ``top_rotating``
``top_fh945``           FH945, one entry: seed 31 at 25 dB without  MER loss at most 0.25 dB over
                        offsets, seed 32 at 20 dB, 200 kHz, 50 ppm  8 locked frames, at most 3 Hz
                                                                    RMS over 16 locked frames
``top_table_one``       FH420, one entry, seed 41                   3 frames with their phase
``top_table_wrap``      FH945, 256 entries from index 244, seed 42  3 frames with their phase,
                                                                    the wrap from 255 to 0 seen
``top_table_ambiguous`` FH420, ambiguous table, seed 43             2 frames, none with a wrong
                                                                    phase or index
``top_mode_change``     four generator runs back to back, 25 dB,    every check listed below
                        10 kHz, 20 ppm
``top_false_lock``      FH420, seed 51, 20 dB, 20 kHz               every check listed below
``top_alias_twice``     FH420, seed 52, 20 dB, 20 kHz,              both alias locks left, final
                        re-acquisition limit 3                      lock within 3 Hz RMS
``top_alias_limit``     FH420, seed 53, 20 dB, 20 kHz,              three alias locks left, the
                        re-acquisition limit 3                      third exit to coarse stage 1,
                                                                    final lock within 3 Hz RMS
``top_alias_drift``     FH420, one entry of shift 155, seed 54,     a closing alias report meets
                        20 dB, 20 kHz, drift reports on, alias      a waiting drift update, no
                        exit after 6                                carrier update reaches the
                                                                    NCO before the one ahead of
                                                                    it applied, relock within
                                                                    3 Hz RMS over 16 locked
                                                                    heads, every frame after the
                                                                    relock matched
======================= =========================================== =============================

After the first commit the rotating, table and mode-change tests set
``ACQ_ALIAS.HEADS`` to 2 (``+alias_heads``) and ``ACQ_IDENT.RETRIES`` to one
more than ``TABLE_STATUS.AMB_RUN``, at least 4, as software would. With a
rotating table the alias check measures only heads whose window lies inside
the head, so four of them can take seven frames. The three table tests run at
20 dB, 200 kHz and 50 ppm. In ``make test`` every seed of ``top_rotating`` is
a job of its own. The seeds of ``top_rotating_long`` share one pool of
``HEADS_JOBS`` jobs (``NPROC`` unless given). A seed takes about 80 processor
seconds, so ``top_rotating_long`` is not part of ``make test``. Its 80 seeds
take about 110 processor minutes. Its run step may take three hours
(``HEADS_LONG_TIMEOUT``, in seconds) instead of the hour that every other test
step gets, because a step that times out evaluates no seed at all. On a
shared machine whose kernel shares the processor by session (scheduler
autogroups), a pool started from one shell gets one share however many jobs
it runs, so we start it with ``HEADS_LAUNCH="setsid -w"``, which gives every
seed a session of its own. ``HEADS_RESUME=1`` takes up a cut run: a seed
whose log holds its ``RESULT`` line and is newer than the model is not run
again, and all 80 seeds are still evaluated. The rotating seeds are placed
like those of
``top_acq``, and seed n starts its table at index 53 n modulo the table
length, so some seeds cross the wrap. A run goes on until its stimulus ends,
and every frame it delivers is checked. After the run ``top_eval`` matches
each delivered frame against every generated frame of the run by MER, without
any fit, and takes the best one. It requires at least 3 dB for that match,
because a frame of other data gives about -3 dB and the first locked frames of
a good lock give 8 dB and more. It also requires the generated frame's phase
in ``TUSER``, frames in stimulus order, and a step of one generated frame
wherever the frame index steps by one. A frame with a wrong phase index or a
wrong boundary therefore fails the test.

``top_alias_rotating_large`` runs 14 seeds on the large build at 22 dB and 151
Hz, and draws a table per seed with ``hfs_gen --phases rotate --phase-count
256``. Its first 255 entries step by every difference from 1 to 254 in random
order, and the last one by a random 1 to 254, so the longer repeat of a head
can be as short as 83 chips and the alias readings are noisy. Seeds 311 to 316
start the table at entry 53 n modulo 256 as the rotating tests do. Seeds 331
to 338 start it where entries two to four past the start, the heads that the
lock and its check fall on, have the shortest longer repeat
(``dv/top/alias_start.py``), because a right lock is moved only when the check
sums such heads. The coarse stages are bypassed at 151 Hz, so every lock is a
right lock. ``ACQ_ALIAS`` is 2, ``ACQ_ALIAS_EXIT`` 4 and ``ACQ_IDENT`` 4, and
the AGC is off. ``top_eval alias`` checks the delivered frames as
``top_rotating`` does and reads the carrier word from every status poll. No
lock may be left, and the word of every poll in ``LOCKED`` must lie within 10
Hz of the generated offset, where a move by one frame rate lands 1,800 Hz
away.

``top_fh945`` runs its two seeds side by side and evaluates them as
``top_mer`` and ``top_cfo`` do.

The tests of ``dv/top/lock.mk`` program the tuner gain fixed (AGC off at word
2048), the coarse stages bypassed and the channel average on (shift 2,
threshold factor 128), with code search, window, switch, loss and loop
settings given there as testbench arguments. ``top_eval channel`` holds
every delivered frame to the MER and decision limits of ``top_acq``, against
``hfs_ref`` without averaging. The first 8 frames of a lock must also meet the
0.25 dB limit of the requirements.

=========================== ===================================================================
test                        stimulus and added checks
=========================== ===================================================================
``top_relock_scale``        seed 331: the signal is off for frames 10.02 to 15 and code search
                            relocks on the held word; seed 332: the path at 0 fades for good
                            and the lock comes back on the path 100 symbols later. The frame
                            checks apply to the frames of the new lock, at least 6 of them.
``top_floor_clean``         one path at 196 degrees, 25 dB, long-echo scan off. ``IRQ_STATUS``
                            is read and cleared after every locked head, and no head may
                            raise ``SPAN_WARN`` (at least 16 heads). A CIR snapshot is taken
                            about every other head, at least 8 in all, and the taps away from
                            the path may number at most E + 3 sqrt(E) + 1, where E is the count
                            of noise lags above T = 8 F that the threshold admits (about 0.085
                            per head, so 4 for 9 snapshots).
``top_floor_clean_scan``    the same with the long-echo scan on
``top_prelock_sco44``       FH420, -263 Hz, 66.372 ppm (the 30.40068 MHz ADC clock against a
                            transmitter 44 ppm slow), sampling phase 0.27 symbol. ``TRK_SCO``
                            at the first locked head must lie within 15 % of the clock error
                            times the nominal rate word, after the settling rule of the
                            tracking section, and the lock must be held.
``top_prelock_fh945_sco14`` FH945, -14 ppm, sampling phase 0.5 symbol, with the same checks
``top_prelock_sco44_t00``   the clock error and offset of ``top_prelock_sco44`` at sampling
                            phase 0, seed 323, with the same checks
=========================== ===================================================================

The tests of ``dv/top/long_echo.mk`` and ``dv/top/realign.mk`` use the same
setting and check every delivered frame by its wrong decisions alone
(``top_eval channel DIR decisions LIMIT SEED``). A carrier counts once when
its I or Q decision differs from the transmitted symbol, and each test fixes
the count that a frame may carry. The limit is at least twice the most that
the double model with the true channel (``hfs_ref --channel true``) makes on
any frame of the same stimulus, and the check fails a frame on which that
model does not meet the limit with this margin. ``hfs_ref`` prints its own
count per frame in the ``wrong`` column. A frame whose channel changes
between its head and the next head is not counted, because the body's
channel is taken from those two heads, and the estimating double model makes
thousands of wrong decisions on it as well. The MER of the frame and of both
double models is printed beside the count, and so is the frame's MER against
the sent symbols after one least-squares complex gain, as a figure. In the echo tests the estimating
model runs its long-echo path from the run's first locked head, as in the
channel tests below. Its far slots follow the rule of the design, so it is
printed for comparison and is not a bound.

================================== ======================================================= =====
test                               stimulus                                                limit
================================== ======================================================= =====
``top_long_echo_frac``             FH420, paths at 0 and 300.2 symbols (-6 dB, 0.7 rad),   250
                                   long-echo scan on, seed 401 (true channel at most 123)
``top_long_echo_frac_seeds``       the same on seeds 412 to 415 (at most 108, 118, 126     250
                                   and 118)
``top_long_echo_half``             the same with the echo at 300.5, seed 405 (at most      250
                                   111), published at one of 300 and 301
``top_long_echo_300``              the same with the echo at 300, seed 402 (at most 120)   250
``top_long_echo_945``              FH945, a -6 dB echo at 800 symbols, long-echo scan on,  300
                                   seed 403 (at most 146)
``top_long_echo_two_large``        large build, FH420, -6 dB echoes at 250 and 350         25
                                   symbols, long-echo scan on, seed 404 (at most 11)
``top_long_echo_half_large``       large build, FH420, a -6 dB echo at 300.5 symbols       25
                                   (0.7 rad), seed 406 (none)
``top_long_echo_frac_sweep``       FH420, the same echo at 300.25, 300.75, 240.5 and       250
                                   380.5 on seeds 421, 426, 423 and 424 (at most 116,
                                   119, 112 and 123)
``top_long_echo_945_seeds``        FH945, a -6 dB echo at 800.5 symbols on seed 434 and    300
                                   at 800 on seeds 432 and 433 (at most 149, 146 and 149)
``top_long_echo_border``           FH420, a -6 dB echo at 234.5 symbols (0.7 rad), between 250
                                   the last near lag and the first far lag, seeds 451 to
                                   453 (at most 108, 104 and 125)
``top_long_echo_border_large``     the same on the large build, seeds 454 to 456 (at most  25
                                   0, 4 and 0)
``top_long_echo_945_first``        FH945, a -6 dB echo on the lag at 800 symbols (0.9      300
                                   rad), seeds 457 and 458 (at most 147 and 146)
``top_long_echo_945_first_large``  the same on the large build, seed 459 (at most 2)       25
``top_long_echo_two_phase``        FH420, -6 dB echoes at 250 (0.4 rad) and 350 (-1.3      574
                                   rad), seed 460 (at most 287)
``top_realign_fade``               FH420, 35 dB, paths at 0 and +100 (-10 dB, 1.1 rad),    17
                                   ``ACQ_WINDOW`` FSW 120, ``ACQ_SWITCH`` frames 1, CIR
                                   averaging off, seed 411. The path at 0 steps to -15 dB
                                   in the first 80 symbols of head 7 and to -30 dB in
                                   those of head 8, so the path at +100 becomes the
                                   reference at an effective 25 dB (at most 5)
================================== ======================================================= =====

The echo tests run the ``echo_sweep`` scenario of the channel tests, which
also requires one lock held, the span warning and each echo's delay published
by the scan within one symbol. ``top_realign_fade`` runs the ``switch``
scenario to frame 20 with the lock held throughout. Its limit is E + 6 sqrt(E)
+ 6 of the frame check above at the 24.3 dB that both double models give
after the fade (E = 2.27).

``top_long_echo_half_large``, ``top_long_echo_frac_sweep``,
``top_long_echo_945_seeds`` and the five tests below them in the table also
check that the far paths are placed before delivery (``top_eval channel DIR
placed LIMIT SEED``). The testbench records every change of ``far_paths`` at
``hfs_chest`` in ``top_far.txt``, on the cycle count of the frame events. Every path of the stimulus past ``L - m`` must be
published within one symbol, and no other delay may be published, at the head
of every delivered frame and at the head after it. The first delivered frame
must also come at least ``FAR_SETTLE`` (4) heads after the publication it
relies on, because those heads measure the far slots. A frame delivered with
the circular image in its estimate therefore fails, and so does a run that
delivers nothing. These tests leave the published lag of an echo between
two lags to this check, which takes either lag. An echo between the last near
lag and the first far lag (234.5 at FH420 with m = 20) counts as past
``L - m`` here, because half of its pulse falls on the far lag and wraps in
the circular CIR, and it is placed when 234 or 235 is published and measured
on ``FAR_SETTLE`` heads before the first delivered frame. The correlator
section does not yet say which of the two the scan must publish.

``top_mode_change`` sends four generator runs of 16 frames back to back:
FH420 with one entry (seed 61), FH945 with 200 entries from index 190
(seed 62), FH420 with one entry (seed 63) and FH420 with 16 entries
(seed 64). ``dv/bin/join_stimulus`` joins their samples and writes
``gen/seams.txt`` with the sample count at the end of each run. The test does
the following:

1. After lock and two frames it commits a new CSI scale and loss count while
   locked. Lock must hold at every poll, and ``LOSS_COUNT``, ``DROP_COUNT``
   and the frame-index gaps must not change over the next three frames.
2. Half a frame before each later run reaches the ADC, it writes that run's
   mode and table and commits while locked. The commit must be accepted and
   followed by a lock and three more frames.
3. ``MODE_DISCARD_COUNT`` must grow by at least one, and by exactly the
   frame-index gap across the commit minus the growth of ``DROP_COUNT`` and
   minus the events that every new lock holds back for the frame-rate alias
   check (``ACQ_ALIAS.HEADS - 1`` of them, one with the test's two heads).
4. ``top_eval`` requires the first frame of each new run within 12 of its
   frames after the commit, and the phase check above on every frame, so the
   new table must be in use from the first frame after the commit.
5. Every locked frame, before and after each commit, must read a timing
   error within 0.1 symbol at the sync probe, and each run after a commit
   must have at least three of them.
6. The frames delivered from the relock after a commit up to the next commit
   (for the last run, up to the end of its stimulus) are written to
   ``top_carriers_seg<n>.txt``. For each of the three runs ``top_eval mer``
   compares their MER with ``hfs_ref`` on that run's own generated frames,
   with the configuration of ``top_mer``, and the loss must be at most
   0.25 dB over at least three frames.

The sink checks that no partial frame appears on the stream.

``top_false_lock`` holds the carrier NCO one frame rate (1,800 Hz) above the
offset of the stimulus (``TRK_CTRL.NCO_HOLD``, ``TRK_HOLD_FREQ``), bypasses
the coarse stages, turns the alias check of acquisition off
(``ACQ_ALIAS.HEADS`` = 0) and programs ``ACQ_MER`` with 12 dB (1,021) and
three frames. ``ACQ_ALIAS_EXIT`` keeps its reset value of four heads. The
testbench checks that the block locks with a residual of -1,800 Hz within
200 Hz. It then releases the hold and the bypass with a commit while locked.
The alias exit rule must drop the lock, because the alias windows of four
locked heads in a row see the frame-rate offset. The MER rule cannot, since a
lock one frame rate off reads above its threshold (see the results below).
After the drop ``FALSE_LOCK_COUNT`` must grow by one,
``IRQ_STATUS.FALSE_LOCK`` and ``irq`` must be set, and every locked estimate
after the next lock must be within 450 Hz of the offset. ``top_eval`` then
requires every frame delivered after the relock to match its generated frame.

The way back to lock depends on the rule that dropped it and on the
re-acquisition limit (``ACQ_LOSS.REACQ_LIMIT``, 2 in these tests unless noted).
The alias rule moves the held carrier word by the frame-rate multiple that it
read, and the MER rule leaves the word. Every exit from lock except a mode
commit counts toward the limit, and entering coarse stage 1 clears the count.
An alias exit below the limit searches the code again at once, while the MER
rule and any exit that reaches the limit start over from coarse stage 1. The
testbench therefore reads ``TRK_CFO`` right after the drop. When the residual
is within a quarter of the frame rate and the limit is not reached, no coarse
stage may come before the relock, and otherwise one must.

``top_alias_twice`` (FH420, seed 52, 20 dB, 20 kHz, 44 frames) lands on the
alias twice in a row. As in ``top_false_lock`` it holds the NCO one frame rate
above the offset with the coarse stages bypassed and the alias check off,
waits for the lock and releases the hold while locked, so that the alias rule
must drop it. Right after that drop, while unlocked, it sets the hold at the
alias again, which applies at once, so the code search locks on the alias a
second time, and the release and drop are repeated. The re-acquisition limit
is 3, so both exits relock by code search. Both held locks must read
-1,800 Hz within 200 Hz, and each drop must leave lock once, raise
``FALSE_LOCK_COUNT`` and ``LOSS_COUNT`` by one, set ``IRQ_STATUS.FALSE_LOCK``,
leave ``ACQ_STATE`` in SEARCH at the first poll and the carrier word within a
quarter of the frame rate. The final lock must hold for its first eight locked
heads with a residual of at most 3 Hz RMS over them, and ``top_eval relock``
requires every frame delivered after it to match its generated frame.

``top_alias_limit`` (FH420, seed 53, 20 dB, 20 kHz, 56 frames) runs the same
rounds three times with a re-acquisition limit of 3. The first two exits must
read SEARCH at the first poll after them, and the third must read COARSE1,
with the word moved by the frame rate all the same. The relock after the third
exit must pass through a coarse stage, and the final lock is held to the
checks of ``top_alias_twice``. With the exits left out of the count, the third
exit would go to code search and the test would fail.

The testbench writes ``top_marks.txt`` (``kind cycle``) for ``top_eval``:
kind 1 when a mode commit has finished, 2 for the commit of other fields, 3
when the false lock is seen dropped and 4 at the next lock (in
``top_alias_twice`` and ``top_alias_limit`` at the lock after the last drop).

Multipath, fading and echoes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests live in ``dv/top/channel.mk`` and ``dv/top/tb_top_channel.svh``.
Their channels are generator options kept in ``dv/tests/cases/channel``, one
profile a file, and every seed of a test runs as its own simulation, ``NPROC``
at a time. ``top_eval channel`` first requires each seed's own ``RESULT: PASS``
and every locked carrier estimate (``top_cfo.txt``) within 450 Hz of the
stimulus, so that a lock one frame rate (1,800 Hz) off fails. It then
measures the figures of the test on that seed. All runs are FH420
with one head phase at 25 dB unless noted.

======================= ==================================================
profile                 paths (delay in symbols, gain in dB) and schedule
======================= ==================================================
``three_path``          0, 0; 7.3, -6; 23.6, -12
``prepath_fade``        A at 0, -3 and B at 100, 0. A drops by 40 dB from
                        frame 8.5 to 22
``switch``              A at 0, 0 and a pre-echo P at -8, 0. P starts 30 dB
                        down, rises to -4 dB by frame 14 and from frame 22
                        climbs 0.8 dB a frame to +4 dB at frame 32
``fade_all``            ``three_path``, all paths 15 dB down over frames 9
                        to 11 (ramps of two frames), then -60 dB over the
                        heads of frames 15 to 17 and of frames 20 to 27
``echo_guard_420``      0, 0; 300, -6
``echo_guard_945``      FH945, 0, 0; 800, -6
``echo_frac_420``       0, 0; 300.2, -6 (0.7 rad)
``echo_int_420``        0, 0; 300, -6 (0.7 rad)
``realign_fade``        A at 0, 0 and B at 100, -10 (1.1 rad). A steps to
                        -15 dB in the first 80 symbols of head 7 and to -30
                        dB in those of head 8
``echo_beyond``         0, 0; 450, -6
``prepath_strong``      0, 0; -12, +6 (a static pre-echo above the main
                        path)
``span_beyond``         ``three_path`` and 200, -6
``six_path_420``,       six paths with a pre-echo, a 0 dB echo and echoes at
``six_path_945``        250 and 400 (FH420) or 800 symbols (FH945), for the
                        model only
======================= ==================================================

The testbench reads ``ACQ_STATE``, ``LOSS_COUNT`` and ``IRQ_STATUS`` after
every locked frame event and writes them to ``top_channel.txt``. Unless a test
says otherwise it requires one lock with no exit from it to the end,
``LOSS_COUNT`` and ``FALSE_LOCK_COUNT`` at 0, no drop or frame-index gap and
the long-echo flag clear. Any exit from lock fails the test, even one that is
taken again at once. A lag past the clean span raises the span warning only
above four times the tap threshold, so a retained noise tap no longer raises
it. ``top_span_clean`` requires it to stay clear, and the other tests inside
the span do not check it. ``top_span_clean`` starts from 200 kHz with the
frame-rate alias check off, so its first lock may land one frame rate off,
which the alias exit rule is there to leave. It therefore allows at most two
locks, with the one exit between them counted by ``FALSE_LOCK_COUNT`` and
``LOSS_COUNT`` at most one, and requires the last lock to hold to the end
with its first 16 locked heads within 3 Hz RMS of the offset (read from
``TRK_CFO`` and ``TRK_SCO`` as ``top_cfo`` does). No drop is allowed. The general checks of every
run also apply, among them that locked heads are spaced by exactly their move
and that the move log read over APB holds every move. ``top_multipath``,
the echo and span tests and ``top_prepath_strong`` turn the long-echo scan on
(``ACQ_LOSS.SCAN_ENABLE``) with a second commit before lock.
``top_fade_all``, ``top_echo_beyond`` and ``top_prepath_strong`` also turn the
frame-rate alias check on (``ACQ_ALIAS`` 2 heads) in that commit, since their
coarse estimates can land one frame rate off.

======================= ====================================== =================================
target                  stimulus                               pass figure
======================= ====================================== =================================
``top_multipath``       ``three_path``, seeds 211 to 213       MER loss at most 0.25 dB over 8
                                                               locked frames
``top_fading``          ``three_path`` at 100 Hz Doppler       lock held, no frame lost, MER
                        (seeds 221 to 223), 10 Hz (seed 224)   loss at most 0.25 dB over 50
                        and 50 Hz (seed 225)                   frames, each seed
``top_prepath_fade``    ``prepath_fade``, windows of 120       the boundary slews exactly
                        symbols, seeds 231 and 232             ``margin / 2`` = 10 symbols late
                                                               and returns within one, MER loss
                                                               at most 0.25 dB over 30 frames
``top_switch``          ``switch``, seeds 241 and 242          8 early moves and no late one,
                                                               each in the log in order, one
                                                               switch of the main path
                                                               to P within two heads of the
                                                               third head in a row past the
                                                               switch margin
``top_fade_all``        ``fade_all``, seeds 251 and 252        lock held at frame 19, then lost
                                                               and taken again, first valid
                                                               frame within 12 frames of the
                                                               signal's return, 2 frames after
                                                               the new lock
``top_echo_guard``      ``echo_guard_420`` (seed 261) and      span warning raised, long-echo
                        ``echo_guard_945`` (seed 262)          flag clear, MER loss at most
                                                               0.25 dB over every one of 8
                                                               delivered frames, noise variance
                                                               at most twice the true one
``top_echo_guard_long`` ``echo_guard_420``, seed 261, 24       as ``top_echo_guard``, with the
                        delivered frames                       true-channel loss of frames 1 to
                                                               8 and 17 to 24 printed
``top_echo_beyond``     ``echo_beyond``, seed 271              long-echo flag and ``irq``
                                                               raised, lock held, 6 frames
                                                               delivered
``top_mer_long``        AWGN, seed 28, 50 frames               MER loss at most 0.25 dB over
                                                               every delivered frame
``top_prepath_strong``  ``prepath_strong``, seed 291,          MER loss at most 0.25 dB over
                        200 kHz                                every one of 8 delivered frames
``top_echo_fh420_D``    one -6 dB echo at D = 170, 250, 350    as ``top_echo_guard``
                        and 410 (seeds 281 to 284)
``top_echo_fh945_D``    FH945, one -6 dB echo at D = 450, 600  as ``top_echo_fh420_D``
                        and 900 (seeds 285 to 287)
``top_echo_two_far``    two echoes past L - m, -6 dB and -9    as ``top_echo_guard``, both
                        dB, at 250 and 350 (FH420, seed 288)   delays published by the scan
                        and 600 and 850 (FH945, seed 289);     within one symbol
                        ``top_echo_two_far_strong`` has both
                        at -6 dB (seeds 290 and 291)
``top_bittrue_two_far`` the FH945 stimulus of                  0 mismatches in every unit
                        ``top_echo_two_far`` (seed 289),       and connection
                        probes on
``top_span_clean``      ``three_path``, seed 301, 50 frames,   span warning never raised, at
                        alias check off                        most one exit from lock, by the
                                                               false-lock rule, and the last
                                                               lock within 3 Hz RMS
``top_span_beyond``     ``span_beyond``, seed 302              span warning raised by the
                                                               second locked head, 8 frames
                                                               delivered
``model_fading``        the fading statistics and true-channel see the model section
                        checks of the model
======================= ====================================== =================================

The MER loss is taken as in ``top_mer``, against ``hfs_ref`` with the
testbench's configuration (margin 20, 32 taps, threshold 8, no averaging).
For the echoes the double model runs its long-echo path (``--scan 1``), with
its scan started on the generated frame of the run's first locked head and
the discards taken from the run's events, so both chains average their far
slots over the same heads. Every delivered frame counts and must sit at its
index, and the noise variance of each frame's equalizer job must be at most
twice the true one (from the job's body transform and the stimulus SNR).
``top_eval`` also prints the loss against the true channel, which is not held
to a limit.

Where a pass figure says every delivered frame, ``top_eval`` takes every frame
of the run, requires it to match the generated frame that its index points
to, and compares the MER over all of them with the double model on the same
frames. With the long-echo scan on, frame delivery is held until the scan has
published its delays and the far taps are in use, so no delivered frame is
built on the circular image of an echo and the first frames count as well.
The seven echo-sweep targets (``top_echo_fh420_170`` to
``top_echo_fh945_900``) share one testbench scenario and differ only in head
mode, delay and seed.

``top_prepath_fade`` widens both search windows to 120 symbols with a commit
before lock, so that path B stays inside the tracking window. While A is
gone the boundary follows B one symbol a head until the anchor rule stops it
10 symbols late, and when A returns at lag -10 it slews back. ``top_eval``
sums the moves of the locked frame events.

``top_switch`` classifies every ``MAIN_PATH`` reading as path A (at minus the
boundary's displacement) or P (8 symbols earlier), within one symbol, and
requires A up to one switch and P after it. The switch is placed at the
frame event before the reading and mapped to its generated head by the frame
matching of ``top_mer``. ``channel.txt`` gives the power ratio of P and A at
every head, and the switch must come at or up to two heads after the third
head in a row above ``10 log10(320 / 256)`` = 0.97 dB (``ACQ_SWITCH`` margin
64 and 3 frames). Without the hysteresis it would come three heads
earlier.

``top_fade_all`` checks the hold at frame 19, after the common fade and the
three-head fade (``ACQ_LOSS`` count 4), then waits for the second lock. The
signal returns at frame 27.52 of the schedule, and the first valid frame must
follow within 12 frames of that, as after a reset. The run goes on to frame
44, so a late relock still shows its figure. The frame times of the testbench
count from the core reset and run about a quarter frame behind the
generator's, which start at the first head.

Results of the channel tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each row names the seeds it covers. ``model_fading`` was not run again with
the rest. The echo rows come from a later tree, with the long-echo double
chain and the alias exit that relocks by code search, and ``top_span_clean``
from the tree in which alias exits count toward the re-acquisition limit.

======================= ================================================ ==========
target                  measured                                         verdict
======================= ================================================ ==========
``model_fading``        worst J0 error 0.0098, 0.0040 and 0.0027 at 10,  pass
                        50 and 100 Hz, KS distance at most 0.0105, six
                        paths 50.46 and 52.43 dB, three paths at 100 Hz
                        16.28 dB estimated against 16.32 dB true
``top_multipath``       seeds 211 to 213: 21.069, 20.904 and 20.967 dB   pass
                        against 21.126, 21.028 and 21.167 dB, loss
                        0.057, 0.124 and 0.199 dB, lock held
``top_fading``          seeds 221 to 223: lock held, no frame lost,      fail
                        loss 0.898, 1.444 and 0.861 dB. Seed 224
                        (10 Hz): loss 0.061 dB. Seed 225 (50 Hz):
                        loss 0.808 dB. Both held lock with no exit
``top_prepath_fade``    seeds 231 and 232: the boundary slews exactly    pass
                        10 symbols late and returns to 0, lock held,
                        loss 0.086 and 0.056 dB
``top_switch``          seeds 241 and 242: 8 early moves, all 8 in the   pass
                        log in order, switch at head 32 against 31
                        expected (the pre-echo passes the main path at
                        head 27), lock held, carrier within 7 Hz
``top_fade_all``        seeds 251 and 252: lock held through the common  pass
                        and three-head fades (worst locked residual
                        55.5 and 3.9 Hz against the 450 Hz limit),
                        lock again at frame 30.37, first valid frame
                        5.90 frames after the signal's return
``top_echo_guard``      seeds 261 (FH420) and 262 (FH945): loss 0.152    fail
                        and 0.505 dB against the long-echo double
                        chain, noise variance up to 4.42 and 2.69
                        times the true one
``top_echo_guard_long`` seed 261: loss 0.117 dB over 24 frames, true-    fail
                        channel loss 1.822 dB (frames 1 to 8) and
                        0.988 dB (frames 17 to 24), noise variance
                        above twice the true one
``top_echo_beyond``     seed 271 with the alias check: long-echo flag    pass
                        and ``irq`` raised, 6 frames, lock held, carrier
                        within 22 Hz
``top_mer_long``        seed 28: loss 0.118 dB over all 50 frames, one   pass
                        lock, no exit
``top_prepath_strong``  seed 291: loss 0.144 dB, no frame at a wrong     pass
                        index
``top_echo_fh420_D``    D = 170, 250, 350 and 410: loss 0.140, 0.229,    fail
                        0.231 and -0.057 dB, noise variance above
                        twice the true one for 250, 350 and 410 (170
                        passes)
``top_echo_fh945_D``    D = 450, 600 and 900: loss 0.122, 0.188 and      fail
                        0.339 dB, noise variance above twice the true
                        one for 600 and 900, and the loss at 900 above
                        0.25 dB (450 passes)
``top_multipath_large`` seed 215: loss 0.254 dB, worst frame 0.458 dB    fail
``top_multipath_guard`` seed 216: 0.007 dB below the double model with   fail
                        the long-echo path, noise variance 14.66 to
                        42.20 times the true one, true-channel loss
                        14.387 dB
``top_span_clean``      seed 301: no span warning over 50 frames, lock   pass
                        1,794 Hz off at frame 5.36 left by the alias
                        rule at 8.37, relock by code search at 11.35,
                        last lock 0.511 Hz RMS over its first 16 heads,
                        worst 1.1 Hz over its 51 heads
``top_span_beyond``     seed 302: span warning at locked head 2          pass
======================= ================================================ ==========

The fading loss comes from the fine carrier loop. It measures the phase
change of the reference path from head to head, so in a Rayleigh fade it
follows that path's own phase, and its word swings by a few hundred hertz
(up to 386 Hz in these runs) while the stimulus has no offset at all. The
double model keeps the generator's carrier, as its section says. We checked
this by feeding the carrier updates and the AGC words that one run of seed
221 recorded (``+probe +chain``) into the double model, which then gave the
RTL's MER frame by frame, within 0.02 dB over the 50 frames. On the same
run the per-block AGC of that time gained 0.3 dB, because it followed the
fade's amplitude within the frame. The steadier AGC that fixed the static
cases no longer does, which is why the figures above are worse than that
run's 0.55, 1.02 and 0.71 dB.

With an echo past ``L - m`` the off-window lags hold the echo's previous body
and its partial head, so the floor there is not noise. The channel estimate
therefore takes its noise from the residual of the rebuilt window samples on
such heads. In the echo sweep runs above, the first one to three frames of a
lock were still built on the circular image of the echo, and settled frames
stayed 0.6 to 3 dB low. Frame delivery now waits for the scan, as described
above.

The lock of ``top_span_clean`` one frame rate off is the case that the alias
exit rule drops (see ``top_false_lock``). The carrier excursions of
``top_fade_all`` of up to 676 Hz in earlier runs came from the drift reports
of the channel estimate, which are now off at reset.

Measured results
----------------

These are the results of the targets above, each run alone. The model runs
about 40,000 core cycles per processor second, about 5 s per frame.
``top_acq`` was run with ``NPROC=3``, which changes only how many seeds run
at a time. The ``top_mer`` and ``top_cfo`` rows, and ``top_multipath`` among
the channel results, come from the tree in which alias exits count toward the
re-acquisition limit.

======================== ============================================ ==========
target                   measured                                     verdict
======================== ============================================ ==========
``top_smoke``            lock at frame 5.4, 3 whole frames by 9.7     pass
``top_bittrue``          every unit and connection on 7 delivered     pass
                         frames, no mismatch (counts below)
``top_bittrue_skips``    every unit checker on 5 delivered frames,    pass
                         19 skips of 17 measurements compared with
                         their own reports (the first search peak
                         skips its timing update only), 5 drift
                         reports of 7 passes, no mismatch
``top_bittrue_echo``     every unit and connection on 8 delivered     pass
                         frames with the echo at 300 symbols, no
                         mismatch. The scan published delay 300, the
                         far slot took 8 measurements and 7 heads
                         sent the echo as a tap at 300.
``top_mer``              24.636 dB against 24.686 dB, loss 0.050 dB   pass
``top_mer_scom100_t50``  24.111 dB against 24.645 dB, loss 0.534 dB   fail
``top_acq``              20 of 20 seeds, from 7.05 to 7.99 frames.    pass
                         First frames 19.31 to 19.87 dB with 195 to
                         285 wrong decisions. Every frame lies at
                         least 64 decisions inside its limit (seed
                         102 with 285 against 349) and at most
                         0.248 dB below the double model.
``top_cfo``              2.051 Hz RMS, worst 5.766 Hz                 pass
``top_stall``            0.9 and 1.6 frames: no drop, 2.2 frames: one pass
                         drop and one index gap, 64,260 streamed
                         carriers equal to the equalizer's words
``top_reset_adc``        7 whole frames (generated frames 6 to 8 and  pass
                         16 to 19), index step 2 over one head
                         received before the break, loss 0.177 dB
                         before and 0.095 dB after, first word after
                         the break from ADC edge 9, four frames again
                         11.0 frames after the reset
``top_reset_core``       first read after one wait state, index 0     pass
                         again after the reset, loss 0.037 dB over 2
                         frames before and 0.089 dB over 4 after,
                         four frames again 11.0 frames after it
======================== ============================================ ==========

The values that ``top_bittrue`` compared, per checker, were these:

=============== ========== ==========================================================
checker         values     of
=============== ========== ==========================================================
``top_fe``      692,429    230,811 ADC cycles (x(0) on the first edge, first popped
                           word z(6))
``rsmp``        860,890    half and symbol samples
``corr``        156,552    correlator beats
``acq``         281        coarse measurements, peak reports and frame events
``trk``         23         carrier and timing updates of 13 measurements
``drift``       36         7 drift reports of 8 passes (a later run)
``chest``       270        tap and ``cir_done`` beats of the CIR passes
``pnr``         66,304     store rows of 7 jobs
``fft``         158,774    words and exponents of 7 body and 7 channel transforms
``eq``          79,408     words, CSI and MER of 7 jobs
``stream``      185,220    26,460 beats of 7 frames
``links``       3,428,694  records at both ends of 57 connections, 230,801 FIFO
                           words, 1,792 store rows and 26,460 equalizer inputs
=============== ========== ==========================================================

``top_rotating``, ``top_false_lock``, ``top_alias_twice``,
``top_alias_limit``, ``top_span_clean`` and ``top_rotating_long`` were last
run on the tree in which alias exits count toward the re-acquisition limit.
The other head tests were run three at a time on a machine shared with other
runs, at about 10,000 core cycles per CPU second. The row of
``top_mode_change`` comes from a later tree, with the alias exit that relocks
by code search and the timing loop that restarts its settling on an unpaired
peak report, run alone. Before that rule the third commit lost 0.967 dB,
because the timing error swung between -0.05 and +0.08 symbol for six frames
after the relock.

======================= ============================================ ==========
target                  measured                                     verdict
======================= ============================================ ==========
``top_rotating``        all 40 seeds, evaluated together. FH420:     pass
                        first valid frame within 12 frames in 19 of
                        20 (8.04 to 11.74 frames), seed 205 locks
                        only at 12.73 and delivers nothing, none of
                        111 frames wrong. FH945: 20 of 20 (8.13 to
                        9.33 frames), none of 120 frames wrong,
                        seed 240 at 9.33 frames with 5 right frames
``top_fh945``           MER loss 0.073 dB (limit 0.25), residual     pass
                        carrier 2.314 Hz RMS, worst 7.812 Hz, over
                        16 locked frames
``top_table_one``       first frame at 7.65 frames, 7 frames with    pass
                        phase 0 at 11.7 to 19.7 dB
``top_table_wrap``      first frame at 7.76 frames, 9 frames with    pass
                        phases 250 to 2 through the wrap, 11.9 to
                        19.4 dB
``top_mode_change``     non-mode commit with lock held and no gap;   pass
                        three mode commits, each 3 frames missing,
                        2 counted discards and 1 held by the alias
                        check, first frame of the new run 5.54, 5.40
                        and 7.38 frames after the commit, every
                        frame with its phase. Timing error of all 46
                        locked frames from -0.027 to +0.011 symbol.
                        MER loss after the relock 0.099, 0.102 and
                        0.113 dB
``top_table_ambiguous`` first valid frame at 10.63 frames, 8 frames  pass
                        delivered and checked, none with a wrong
                        phase, none unmatched, out of order or late
``top_false_lock``      the lock 1,800 Hz off dropped by the alias   pass
                        exit rule at frame 6.39, carrier word 0.0 Hz
                        off right after the drop, relock by code
                        search at frame 9.35, worst residual 0.9 Hz
                        after it
``top_alias_twice``     both alias locks (-1,800.0 Hz) left by the   pass
                        alias rule at frames 6.39 and 12.39, SEARCH
                        after each, word -0.7 and -0.6 Hz off after
                        the drops, final lock at 15.36 by code
                        search, 0.422 Hz RMS over its first 8 locked
                        heads, the 6 frames after it all matched
``top_alias_limit``     SEARCH, SEARCH and COARSE1 after the exits   pass
                        at frames 6.39, 12.39 and 18.39,
                        ``LOSS_COUNT`` and ``FALSE_LOCK_COUNT`` up
                        by one at each, word 2.1, -1.6 and -1.1 Hz
                        off after the exits, final lock 0.947 Hz RMS
                        over its first 8 locked heads. Frames 0, 3
                        and 6, delivered before the check window,
                        are of the lock one frame rate off
``top_rotating_long``   all 80 seeds on the tree with the slip       pass
                        readings on the rounding edge refused and
                        the alias exits counted, evaluated together
                        by ``top_eval rotating``. FH420: first valid
                        frame within 12 frames in 39 of 40 (8.03 to
                        11.08 frames, seed 427 at 12.003), none of
                        231 delivered frames wrong. FH945: 40 of 40
                        (8.23 to 11.25 frames), none of 237 frames
                        wrong. Five seeds at a time, each in its own
                        session, took 39 minutes of wall time on a
                        machine at a load of about 30
======================= ============================================ ==========

The false lock is invisible to the MER estimate. At FH420 the frame rate of
1,800 Hz is 0.9 of the 2 kHz carrier spacing, so the body comes out shifted
by one carrier with little interference. A NumPy check of two delivered
frames against the sent carriers gives 12.5 dB with a shift of one carrier
and -3 dB without, and the 64QAM decisions stay clean, so the decision MER
reads 16.8 dB at 20 dB SNR against about 19 dB for a right lock. No threshold
below the operating MER catches it, which is why the alias exit rule, and not
the MER rule, drops such a lock. Before that rule, ``top_false_lock`` held the
lock for 26 frames with an MER estimate of 16.6 to 16.9 dB against the 12 dB
threshold. In ``top_rotating`` the first frame after
lock is delivered before the alias check has measured its two heads, because
a rotating table only allows the check on heads whose window lies inside the
head.

The timing detector takes its early and late values from the correlator's
half-symbol outputs, half a symbol either side of the lag, and scales the
error by 25721 / 2^15 to keep the S-curve slope at 1 (``trk_ted`` checks it
against the generator's off-time samples). The first detector used the
correlation powers one symbol either side of the peak. For a Nyquist pulse
both of those are the square of the same small value, so its error had no
first-order gain and the sampling phase walked by about 0.06 symbol per
frame. An earlier ``top_cfo`` figure of 5.64 Hz RMS was measured with that
detector.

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
``top_channel.txt``            ``cycle heads state main_path losses flags irq`` after
                               every locked frame event of a channel test, ``flags``
                               being ``IRQ_STATUS`` bits 13 to 0
``top_marks.txt``              ``kind cycle`` per commit or lock change that ``top_eval``
                               needs (head tests only)
``gen/seams.txt``              per generator run sent, its folder and the samples sent up
                               to its end (``top_mode_change`` only, not a vector file)
``eq/``, ``rsmp/``, ``fft/``   the unit files of the equalizer, resampler and FFT
                               sections
``corr/`` to ``links/``        the chain files of ``top_bittrue`` in ``corr/``, ``acq/``,
                               ``trk/``, ``chest/``, ``pnr/``, ``sched/``, ``fe0/`` and
                               ``links/`` (see above)
============================== =========================================================

Unit tests, proofs, coverage and gate level
-------------------------------------------

The unit pages describe their own testbenches. The unit tests below cover
behaviour that the top-level runs above depend on.

Six unit testbenches call the bit-true model over DPI while they run. ``tb_eq``
passes each job to ``hfs_dpi_eq_job`` when it issues it, with the values on the
unit's ports, and compares the word and CSI of every carrier as it leaves the
unit and the MER of the response. ``tb_hfs_fft`` with ``+bittrue`` (``fft_job``
and ``fft_bittrue``) passes the operand buffer to ``hfs_dpi_fft_job`` when a
transform is accepted, and compares every point and the block exponent at the
response. Every test of ``tb_hfs_fe`` runs with ``+bittrue`` and passes each
ADC cycle (sample, configuration in force, IQ hold and cycle number) to
``hfs_dpi_fe_cycle``, which gives the expected gain word and FIFO word of that
cycle. ``hfs_rsmp_tb`` passes every pop and every update that the unit must
take to the resampler model as the unit takes them, and compares every half
sample and symbol break mark as it leaves the unit. ``tb_trk`` and ``tb_sync``
pass every measurement to the tracking model as the unit takes it, and compare
every carrier and timing update and every deadline skip as it leaves the unit.
The first wrong value stops the run with its index, the value seen and the
model's value. Because the model is C99 with complex types, it is compiled
with the model compiler into an archive that the Verilator model links.

Every other testbench records its traffic in files, and the model's programs
compare them after the run. ``hfs_check`` reads the files of the leaf,
correlator, acquisition, echo, channel-estimation, PN-removal, scheduler and
register tests, and the correlator and acquisition files of the
synchronization tests. ``top_eval`` and ``hfs_ref`` read those of the
top-level tests, and ``top_bittrue`` also runs ``hfs_check`` on the traffic of
every unit in the chain, the resampler and the tracking loops included. The
NumPy checks of ``fft_sqnr`` and ``fft_job`` read the recorded transforms after
the run too, because NumPy is the independent implementation.

======================== ============================================= ================================
target                   stimulus                                      pass figure
======================== ============================================= ================================
``trk_hold``             ``hfs_trk`` alone, nine heads, measurements   every update equal to the
                         back to back, behind a coarse measurement     bit-true model over DPI,
                         and in the same cycle, the last three heads   exactly one ``report_lost``
                         with drift reports                            pulse
``trk_alias_wait``       ``hfs_trk`` alone, eight locked heads, an     every update equal to the
                         alias move meeting a waiting drift update     bit-true model over DPI, the
                         and a drift report meeting a waiting move     move held until the waiting
                                                                       update has applied
``acq_alias_exit``       seed 44, 200 kHz, lock one frame rate off,    the lock dropped by the alias
                         MER rule off, ``alias_exit`` = 4              exit rule where the acq checker
                                                                       places it
``acq_fade_eight``       seed 56, 200 kHz, eight heads at -60 dB       lock lost in the fade and taken
                         after lock, loss count 4                      again within 12 frames of its
                                                                       end
``echo_fh420_strong``    echo at 500 symbols, +3 dB, 29 taps           only the long echo published,
                                                                       not its pre-amble image
``pnr_fh945_guard``      3 taps, FH945, echo at 945, margin 40         every store row equal to the
                                                                       pnr checker, job within
                                                                       33,000 cycles
``pnr_fh945_guard_full`` as ``pnr_fh945_guard`` with 64 taps           as ``pnr_fh945_guard``
``eq_scale``             small channel words under large received      every word, CSI and MER equal
                         words, output shifts of 16 and more, one      to the bit-true model
                         antenna, one job with the denominator
                         exponent at 0
``eq_scale_large``       as ``eq_scale`` with two antennas             as ``eq_scale``
======================== ============================================= ================================

``trk_ted`` checks the half-symbol timing detector, which is described after
the results of the head tests.

``make test`` runs every proof of the formal proofs page except the break
mark of the FIFO (``fifo_mark``), which only ``make formal`` runs because PDR
takes about ten minutes to close it. Every FIFO and scheduler proof is
unbounded. The formal proofs page gives the harnesses and run times, and
these targets cover the flush and the table commits:

======================= ===================================================================
target                  proves
======================= ===================================================================
``formal_fifo_flush``   no word written before a clear of the asynchronous FIFO is read
                        after the read side has seen the flush (PDR, unbounded)
``formal_regs_entry``   a phase-table commit reports an entry error exactly when the base
                        state or an entry below the count is zero or too wide for the
                        degree, from any state of ``hfs_regs_commit`` (k-induction)
``formal_sva_regs``     the same rule as a concurrent assertion bound into
                        ``hfs_regs_commit``, in simulation on the register testbench's
                        table scenario (44 commits, one with 257 entries)
======================= ===================================================================

``make coverage`` builds every model with line, branch and covergroup points
(testbench files excluded), runs ``make test`` on them in its own build
folder and tabulates the merged database per unit. Coverage files of earlier
runs are removed first. A unit passes at 90% of its blocks and of its
branches. Points that no test can reach are listed in
``dv/coverage/uncovered.txt``, each with the design fact behind it, and leave
the count. An unreached point without a reason fails the table, and so do a
listed line whose points are all reached, a listed place that holds no point
at all (its file has changed under the reason) and a unit without any points.

The top-level runs take about twice as long on coverage models, so they can
also be measured a few at a time. ``make coverage-run COVER_TESTS="top_mer
top_cfo"`` runs the named tests (``%`` patterns are allowed) into the same
folder and keeps the runs of every other test, and ``make coverage-report``
merges what is there. Each run is stamped with a checksum of the RTL, the
coverage configuration and the two covergroup files. A run whose stamp
differs from the present sources is left out of the merge, and the report
fails while any test has no run on the present sources, so a partial table
never passes. The top-level testbench adds these covergroups:

============================= ==============================================================
covergroup                    bins
============================= ==============================================================
acquisition state             the seven states of ``hfs_acq`` (``dv/top/top_cover.sv``)
state change                  the 20 transitions between them that the design can take
relock path                   the cause of each exit from lock: missed heads, the
                              re-acquisition limit, a false lock, a stream break, a mode
                              commit, other
head mode                     FH420 and FH945 by one, 2 to 16, 17 to 255 and 256 entries
                              by build, at every lock (``dv/top/tb_top_cover.svh``)
interrupt cause               the 16 ``IRQ_STATUS`` flags
bus error                     ``PSLVERR`` on an unmapped read or write, a write to a
                              read-only or frozen word, a commit while one is busy
commit                        the acquisition state in which each commit request is taken
============================= ==============================================================

A refused transfer is classed by the rules of the interface document, with
the access of every word taken from ``sw/regmap.yaml``. Every top-level run
writes ``reset_values.txt`` with ``dv/top/reset_values.py`` (offset, reset
value, whether the word has a writable field, whether it is frozen, name) and
``field_limits.txt`` with every field that has an upper bound (offset, mask,
lowest bit, bound, name). A read is refused only off the map, and a write off
the map, to a word without a writable field, with a field past its bound, or
to a frozen word (``COMMIT`` counts as a commit while busy). A write into a
hole between registers therefore counts as unmapped. A write that sets a
field past its bound and is taken fails the run. A
refused transfer that none of these rules allows fails the run, and so does a
refusal when the map could not be read. ``top_registers`` writes into the
first hole of the configuration range, reads it, writes and reads the
unaligned address two bytes into ``EQ_CTRL``, and writes ``ID`` and the first
other word without a writable field. Each must answer PSLVERR, the reads must
return zero, and ``ID`` and ``EQ_CTRL`` must read as before. It also writes
every bounded field one past its bound, the other fields as they read, which
must answer PSLVERR and leave the register as it was. The worst-case
occupancy runs take their margin as the smaller of the one asked for and the
bound of ``ACQ_PHASE.MARGIN`` (``+margin_largest``).

``make gate-<unit>`` replays the start of a unit test on the unit's netlist
from ``make synth-<unit>`` in Icarus. The netlist starts from power-on with
every flop unknown and is driven with the inputs traced in the RTL run, and
every output must equal the RTL's before each rising clock edge once the
resets are released. ``make gate`` runs all six (``gate-fe``, ``gate-trk``,
``gate-eq``, ``gate-sched``, ``gate-pnr`` and ``gate-regs``). The stretch each
one replays and its result are given in Synthesis, timing and layout, under
Gate-level reset check.

Coverage results
----------------

Every one of the 231 tests was run on coverage models of the RTL of this
release (``make coverage-run``, then ``make coverage-report``). The runs used
the testbenches of 6a95aa8, and the tests added later were run from the tree
that added them. Later testbench commits that only refactor or add checks
were not measured again. Blocks are line-coverage blocks, in which every arm
of an ``if`` or ``case`` counts.

======== ================== ================== ========== ========
unit     blocks             branches           no reason  excluded
======== ================== ================== ========== ========
fe       41 of 42 (97.6%)   71 of 72 (98.6%)   2          0
rsmp     93 of 93 (100%)    128 of 128 (100%)  0          1
corr     79 of 79 (100%)    99 of 100 (99.0%)  1          2
acq      243 of 245 (99.2%) 449 of 458 (98.0%) 11         2
trk      95 of 97 (97.9%)   136 of 136 (100%)  2          3
chest    570 of 572 (99.7%) 270 of 271 (99.6%) 3          5
pnr      41 of 42 (97.6%)   104 of 105 (99.0%) 2          3
fft      1053 of 1053       72 of 72 (100%)    0          31
         (100%)
eq       164 of 165 (99.4%) 88 of 88 (100%)    1          3
sched    121 of 121 (100%)  183 of 184 (99.5%) 1          4
regs     172 of 172 (100%)  183 of 184 (99.5%) 1          2
leaves   48 of 48 (100%)    88 of 88 (100%)    0          11
======== ================== ================== ========== ========

The table fails on the 24 points that have neither a test nor a reason. Each
of them can be reached as far as we know, so none has a reason. 89 of the 93
covergroup bins are hit, and ``dv/coverage/missed_bins.txt`` gives the
reason for each of the other four (the lost tracking report in the error and
interrupt groups, an identification timeout with the coarse stages on, and
an exit from lock outside the state table).

Planted faults
--------------

The table ``dv/mutants/mutants.tsv`` holds 42 deliberate test bugs, one line
each, drawn by ``scripts/mutants.py draw`` with ``shuf`` across the units,
half in control logic. Each row gives the file, the old and new text and the
test that must catch it. ``make mutants`` applies every row to its own copy of
the tree, runs that test, and sorts the outcome:

- killed: the test fails, which includes its cycle watchdog;
- left out of the count: the copy does not build, or the old text no longer
  matches exactly one line (a row then stays in the table, marked by the run);
- survived: the test passes.

A survivor must be listed. Those in ``dv/mutants/equivalent.txt`` are proved
equivalent in the same run with Yosys's equivalence commands on the flattened
unit, original against mutated copy (``equiv_make``, ``equiv_struct``,
``equiv_simple``, ``equiv_induct``), and an unfinished or failed proof fails
the run. At most two rows may be waived in ``dv/mutants/waived.txt``, each
with its reason. A survivor that is neither proved nor waived fails the run
unless ``dv/mutants/surviving.txt`` lists it with its reason, as a known
weakness of the tests that still needs one, and a wall-clock time-out counts
as a survivor. The runner writes the verdict
of every row to ``mutants/results.tsv`` in the build folder.

We tried eqy first. Its partition of the channel-estimate phasor holds the
33-bit multiply on both sides and did not finish in ten minutes, while the
flop-matched Yosys flow merges the identical multipliers structurally and
proves the phasor row in about 30 seconds. A deliberately killable variant of
the same row (a shift of 2 instead of 1) is reported unproven by that flow.

The last run of ``make mutants`` (the clean-clone ``.ci/run`` of ebca6d0)
gave:

========== =============================================================
outcome    rows
========== =============================================================
killed     34 of the 39 counted rows
proved     M17 (phasor shift) and M21 (equalizer operand width)
waived     M20 (matched-filter half span: equal arms at equality, the proof
           on the 129-tap history did not finish in 20 minutes) and M28 (FFT
           read flag's reset value, overwritten at every pass start)
listed     M42 (the lane loop one lane past ``LANES``)
left out   M05 and M08 (their lines were rewritten), M19 (does not build)
========== =============================================================

Rows M31 to M34 come from a later draw, after M05 and M08 had left the count,
and M35 to M38 from a third draw, committed before their first run. M39 to
M42 come from a fourth draw with its pool limited to ``hfs_trk`` and then
``hfs_corr``, because the earlier draws had put no row there. M39 is killed
by ``trk_dpll`` and M40 by ``acq_alias_0db``, since ``trk_dpll`` sends no
alias report. M41 (the end of a correlation input inverted) survives the
correlator and acquisition unit tests and is killed by ``top_bittrue``, whose
correlator checker finds 90 wrong beats. M42 (the lane loop one lane past
``LANES``) is listed as surviving: the extra lane indexes past every lane
array, so ``make lint`` and slang reject the mutated tree, while the test
build drops its writes and no simulation can see it. M31 (the
entry-rule loop one pass too long) is killed by ``formal_regs_entry``.
Verilator masks the index to 8 bits, so the read of entry 256 returns entry 0
and no simulation shows the fault. M33 and M38 are killed by ``eq_scale``,
whose jobs reach output shifts of 16 and more.
M32 (the PN-removal response taken on every cycle but the last) survived
``pnr_fh420`` until its testbench checked that the response holds between
completion pulses, as the PN-removal specification states.

M15 (the frame event's update taken on every cycle without a state change)
survived its first test, ``acq_cfo0``, because the frame index of the events was
not checked. The acquisition testbench now checks that every locked event
carries the next index, and the row runs against ``acq_rotate``, which kills it.
