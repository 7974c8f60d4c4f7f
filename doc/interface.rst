=========================
hornfels-demod interface
=========================

hornfels-demod takes 12-bit I and Q samples from one or two antennas at
30.4 MS/s and delivers the equalized carriers of every locked DTMB
multi-carrier frame body on an AXI4-Stream master, one carrier per beat. It
drives one AGC gain word per antenna back to the tuner, and software controls
it through an APB4 slave with one interrupt. This page describes everything
seen at the ports of ``hfs_top``. The small build has one antenna and the
large build two (``CFG.antennas``, written A below).

Ports
=====

Every port is sampled or driven on the rising edge of its clock. Inputs must
meet setup and hold to that edge, and outputs change only after it.

================== ===== ========== ========== ===================================================
port               dir   width      clock      meaning
================== ===== ========== ========== ===================================================
``clk_core``       in    1          \-         core clock, 384 MHz
``rst_core_n``     in    1          async      core reset, active low
``clk_adc``        in    1          \-         ADC clock, 30.4 MHz
``rst_adc_n``      in    1          async      ADC-domain reset, active low
``adc_i``          in    A x 12     clk_adc    in-phase sample per antenna, two's complement
``adc_q``          in    A x 12     clk_adc    quadrature sample per antenna, two's complement
``agc_gain``       out   A x 12     clk_adc    gain word per antenna (AGC gain word below)
``paddr``          in    16         clk_core   APB4 byte address
``psel``           in    1          clk_core   APB4 select
``penable``        in    1          clk_core   APB4 access phase
``pwrite``         in    1          clk_core   APB4 write
``pwdata``         in    32         clk_core   APB4 write data
``pstrb``          in    4          clk_core   APB4 byte strobes
``pprot``          in    3          clk_core   APB4 protection type
``prdata``         out   32         clk_core   APB4 read data
``pready``         out   1          clk_core   APB4 ready
``pslverr``        out   1          clk_core   APB4 error response
``irq``            out   1          clk_core   interrupt, level, active high
``m_axis_tvalid``  out   1          clk_core   stream beat valid
``m_axis_tready``  in    1          clk_core   sink ready
``m_axis_tdata``   out   48         clk_core   carrier (layout below)
``m_axis_tuser``   out   25         clk_core   frame information (layout below)
``m_axis_tlast``   out   1          clk_core   last carrier of a frame
================== ===== ========== ========== ===================================================

Antenna a uses bits ``[12 a + 11 : 12 a]`` of ``adc_i``, ``adc_q`` and
``agc_gain``. The ADC inputs take one sample on every ``clk_adc`` edge, and
there is no valid signal. The build is chosen by the file list: ``hfs_small.f``
or ``hfs_large.f``, which defines ``HFS_BUILD_LARGE``.

Clocks and resets
=================

The ADC domain holds the front end of every antenna and the write side of its
FIFO. Everything else runs on ``clk_core``, so the APB4 slave, the interrupt
and the output stream have no clock crossing. The two clocks are
asynchronous to each other. Each reset is asserted asynchronously and released
through a two-stage synchronizer in its own domain, so the logic leaves reset
on the second rising edge of its clock after the reset input rises.

Either reset may be applied alone, in any traffic. The table gives what each
port does. No port accepts a transfer while the logic behind it is in reset.

================= ============================================ ============================================
port              ADC-domain reset alone                       core reset alone
================= ============================================ ============================================
``adc_i/q``       ignored while in reset                       ignored until the FIFO flush handshake
                                                               completes after the core leaves reset
``agc_gain``      2048 at once, then the loop restarts from    follows the configuration, which returns to
                  the configuration in force                   its reset values (AGC loop off,
                                                               ``agc_init`` 2048) within at most 13 ADC cycles
APB4              unaffected                                   ``pready`` low, no transfer completes,
                                                               registers return to their reset values
``irq``           the FIFO flush and the loss of lock are      low, status cleared, then the flush that
                  reported as events                           completes after the reset is reported as an
                                                               event
stream            frames in flight are discarded, lock is      ``m_axis_tvalid`` low at once, a frame
                  dropped and acquisition restarts             being sent is cut without ``TLAST``, all
                                                               frames in flight are lost
================= ============================================ ============================================

An ADC-domain reset flushes both sides of every FIFO. The first sample that
reaches the core afterwards carries a stream-break mark, and the core then
drops lock, discards every frame that has not reached the equalizer and
acquires again. A frame already in output is still sent whole, because all of
its samples arrived before the break. The frames lost to the break never
appear, and the delivered frame indices skip them.

A core reset cuts a frame that is being sent. The sink must drop a frame that
has no ``TLAST`` when ``m_axis_tvalid`` stays low because of a core reset.
The frame index restarts after a core reset. Every register then reads its
reset value from the register map. In particular the resampler runs at the
nominal rate, because ``RSMP_TNCO`` resets to 30.4/15.12 in the timing NCO's
format (0x80AD602B), and ``MER`` reads 0 until the first frame after the reset
has been equalized.

Both resets together, or one asserted while the other is still held, reset
the whole block. The two flushes join into one, which completes only after
both resets have ended, and the first sample after it carries a single break
mark. The core, which has just left reset itself, acquires from the start and
the frame index restarts as after a core reset.

A sample that arrives at a full FIFO is dropped and flagged in
``IRQ_STATUS.FIFO_OVERFLOW``. Each front end sends one overflow pulse per
dropped sample into the core domain, and ``OVERFLOW_COUNT`` counts the core
cycles in which a pulse of any antenna arrives. At the stated
clocks this cannot happen, because the core takes a sample every 12.63 cycles
on average and its matched filter has a margin of 1.6%. It needs an ADC clock
faster than specified. No stream break is marked, so the core sees a sample
stream that is one ADC sample short, and the frame that holds the gap is
processed and delivered like any other. Both antennas share ``clk_adc`` and
the core pops their FIFOs together, so their fill levels are equal and they
drop the same samples. Their two pulses for one sample normally arrive in the
same core cycle and count once, but each crosses through its own
synchronizer, so they can land a cycle apart and count twice. In the large
build the count therefore lies between the number of dropped samples and
twice that number. Whether the timing loop holds lock through the gaps
depends on how many are lost. ``top_registers`` runs the ADC clock four times
too fast for a while and checks the count.

In the first cycle after either reset ends, an APB access and a stream beat
behave as in any other cycle: the APB slave answers from the reset values, and
``m_axis_tvalid`` stays low until a frame has been processed.

AGC gain word
=============

.. include:: interface/agc.rst

APB4 slave and interrupt
========================

The slave follows APB4 with 32-bit data on a 16-bit byte address. A transfer
completes in the access phase in which ``pready`` is high, and ``prdata`` and
``pslverr`` are valid in that cycle only. ``pprot`` is accepted and ignored.
The number of wait states, the ``pstrb`` rule, the cases that answer
``pslverr`` and the commit of a configuration at a frame boundary are given
with the register map below.

``irq`` is the OR of the enabled sticky status flags and stays high until
software clears them.

Output stream
=============

The output stream carries one frame body at a time, 3,780 beats in natural
carrier order. Every beat holds one equalized carrier.

``m_axis_tdata`` (``hfs_axis_data_t``):

====== ============ ===========================================================
bits   field        meaning
====== ============ ===========================================================
15:0   ``i``        in-phase part, two's complement
31:16  ``q``        quadrature part, two's complement
39:32  ``csi``      channel state information, unsigned
47:40  ``exponent`` block exponent of the frame, two's complement, the same on
                    every beat of a frame
====== ============ ===========================================================

``m_axis_tuser`` (``hfs_axis_user_t``):

====== ============ ===========================================================
bits   field        meaning
====== ============ ===========================================================
0      ``start``    set on carrier 0 of a frame, clear on the others
16:1   ``frame``    frame index, the same on every beat of a frame
24:17  ``phase``    head phase index of the frame's own head
====== ============ ===========================================================

``m_axis_tlast`` is set on carrier 3,779 and on no other beat. While
``m_axis_tvalid`` is low, ``m_axis_tdata``, ``m_axis_tuser`` and
``m_axis_tlast`` read 0, also during a core reset. The carrier
value is ``(i + j q) 2^exponent`` in the units that the equalizer section of
the specification defines, and CSI is its quantized post-equalization SNR.

Frames
------

Frame k is the body that follows head k. It is delivered only when head k
starts while the receiver is locked and the output is enabled (``OUT_CTRL``),
after the frame-rate alias check of the present lock has ended, which takes
at least ``ACQ_ALIAS.HEADS`` heads and more when they repeat few chips (head k
is then the next head or a later one) and,
with ``ACQ_LOSS.SCAN_ENABLE`` set, after the long-echo scan has placed the far
paths it found, and only after head k+1 has been received, because PN removal and the channel
estimate need both heads. Its first beat appears about 0.7 frame after the
end of its body in the large build. Frames are delivered whole, in increasing
frame-index order, and never interleave: after ``start`` the next 3,779 beats
belong to the same frame, and the next ``start`` comes only after ``TLAST``.

The frame index is the acquisition's count of frame events, modulo 2^16, and
every locked head has an event. A head that is missed while the lock holds
(fewer than ``ACQ_LOSS.COUNT`` in a row) still takes its event, so its frame
and the frame before it are delivered with whatever the channel carried. Two frames delivered one after the
other therefore differ in index by one plus the number of frames between them
that were dropped (counted in ``DROP_COUNT`` and ``IRQ_STATUS.FRAME_DROP``) or
discarded by a stream break, a head-mode change or a loss of lock. With no
drop and no discard the indices are consecutive. For example, frames 40, 41
and 44 delivered in a row mean that frames 42 and 43 were dropped or
discarded, and ``DROP_COUNT`` tells which of the two.

Backpressure and drops
----------------------

``m_axis_tvalid`` and the beat stay stable until the sink takes the beat with
``m_axis_tready``. The sink may lower ``m_axis_tready`` at any cycle and for
any time. Nothing is lost within a frame, because a frame that has started is
always completed.

A stalled sink holds its frame in the one-frame output buffer, the next frame
waits with its frame stores, and when a head arrives whose frame store is still
held, that frame is dropped whole and counted. The longest stall that never
drops a frame, counted in ``clk_core`` cycles from the first cycle of a
frame's first ``m_axis_tvalid``, with ``m_axis_tready`` low throughout, is

``D = 2 F - Q - 2 E - 3783``

for a stall on frame k. Here 2F is the time from the first stored symbol of
frame k+1 (the beat of symbol ``t0 + G - m`` of head k+1) to that of frame k+3,
on average 2 x 213,333 cycles at FH420 and 2 x 240,000 at FH945, and every
boundary move in between changes it by one symbol (about 51 cycles). Q is the
time from the first stored symbol of frame k+1 to the first cycle of frame k's
equalizer ``req_valid``, and E is the time from the first cycle of an
equalizer ``req_valid`` to its ``rsp_valid``. A stall of D cycles loses nothing, and a stall of D + 1 cycles drops
exactly one frame, the third after the stalled one. A stall that starts inside
a frame, after the sink took every beat so far without a gap, has the same
limit counted from that frame's first ``m_axis_tvalid``. A stall that starts
between frames has a longer limit, so D is a lower bound for it.

With the cycle counts that the unit sections of the specification give
(64-tap PN removal, 22,818 cycles per FFT, 3,825 cycles per equalizer job, the
CIR of head k+1 ready about 5,000 cycles after its window at FH420), D comes
to about:

======== ======== ================ =========================
build    mode     D (core cycles)  D (frames)
======== ======== ================ =========================
large    FH420    288,000          1.35
large    FH945    310,000          1.29
small    FH420    354,000          1.66
======== ======== ================ =========================

The scheduler testbench checks the rule to the cycle with behavioural job units
of fixed equalizer length: a stall of exactly D cycles loses nothing and a stall
of D + 1 cycles drops the third frame after the stalled one.

Where requests meet
-------------------

* A sink that resumes just as a frame store is needed. The drop of frame k is
  decided at the symbol beat of its first stored row. The store is free for
  that beat only if the equalizer job of the frame that held it finished at
  least one cycle before it. Otherwise frame k is dropped, even when the sink
  has resumed and the equalizer job ends a cycle later.
* A discard and a frame in output. A frame is in output from the first cycle
  of its equalizer request and is then always delivered whole. A stream break
  or head-mode change discards every older frame that has not reached that
  point, including a frame whose equalizer is waiting for the output buffer.
* A configuration commit and a frame in processing. Each frame uses the
  configuration copy taken with its head event. A commit that lands in the
  same cycle as a head event is first used by the next head.
* A loss of lock and a frame waiting for its next head. The acquisition sends
  no frame events while it is out of lock, so the frame whose next head never
  came is dropped silently, and so is a frame whose next event, after a
  relock, is not one frame length (plus or minus one symbol) after it. Such
  frames are not counted in ``DROP_COUNT``.
* Two drops in one cycle are counted twice, one pulse per cycle into the drop
  counter.
* A false lock and the frames of that lock. The alias rule reads every locked
  head, so a lock that is off by a multiple of the frame rate ends once at
  least ``ACQ_ALIAS_EXIT.HEADS`` heads in a row have read an alias and are
  sure (Acquisition, False lock). The MER of a
  frame is known only after its equalization, so under the MER rule the frames
  of such a lock are delivered until the ``ACQ_MER.FRAMES``-th low report in a
  row ends the lock. With ``ACQ_ALIAS.HEADS`` at 0 the frames before either
  rule ends the lock are delivered. Frames that have reached the equalizer by
  then are still delivered, and ``FALSE_LOCK_COUNT`` and
  ``IRQ_STATUS.FALSE_LOCK`` mark the drop.
* A head-mode commit while locked. The lock ends at once and every frame that
  has not reached the equalizer is discarded. Acquisition restarts with code
  search, so the next locked head comes about three frames after the commit
  (3.4 frames in ``make test-acq_mode_commit``), and its frame follows the
  usual processing time.

.. include:: interface/registers.rst
