Conventions between units
=========================

Every unit of hornfels-demod talks to its neighbours through the types in
``hfs_pkg``. This section fixes the timing and meaning of those interfaces, so
that each unit can be built and checked alone. The unit sections give the
arithmetic behind them.

Clocks and resets
-----------------

The block has two clock domains. ``clk_adc`` (30.4 MHz) holds the front ends
and the write side of their FIFOs. ``clk_core`` (384 MHz) holds everything
else, including the APB4 slave and the output stream. Each reset is active low,
asserted asynchronously and released synchronously by ``hfs_rst_sync`` in its
own domain. Inside a unit the ports are named ``clk`` and ``rst_n``. Control
state is reset, and nothing relies on an initial value. Datapath registers
that are always written before they are read may go without reset.

Symbol index
------------

``hfs_rsmp`` stamps every on-time symbol (7.56 MS/s) with a free-running 32-bit
symbol index. It starts at 0 when the core leaves reset, increments by exactly
one per symbol and wraps modulo 2^32. Indices are compared modulo 2^32 (the
difference is read as a signed 32-bit value). Every decision and loop update is
tied to a symbol index, never to a clock cycle. Where the frame-boundary
invariant speaks of one sample, it means one step of this index.

Symbol stream
-------------

A symbol beat is a one-cycle pulse of ``sym_valid`` with ``sym_meta``
(``hfs_sym_meta_t``: index and stream-break mark) and one ``hfs_cplx_t`` per
antenna. Beats arrive at most once every 25 core cycles and on average once
every 50.79, and consumers accept every beat (there is no backpressure). The
``brk`` mark is set on the first symbol after a FIFO flush. The two-sample-per
-symbol stream has the same form (``half_valid``), with ``half_on_time`` set on
the sample that also forms the 1-sps symbol.

Frame events
------------

``hfs_acq`` issues a frame event (``frame_valid`` pulse with
``hfs_frame_event_t``) for head k no later than the cycle in which the symbol
with index ``t0`` is delivered. Head k occupies symbols ``t0`` to
``t0 + G - 1`` and its body the following 3,780 symbols, where
``G = pre_len + L + post_len`` and ``L = 2^degree - 1``. Events carry:

========== ===================================================================
field      meaning
========== ===================================================================
t0         symbol index of the first chip of head k
frame      frame index, incremented by one on every event and wrapping at 2^16
phase      head phase index, k modulo the phase-table length
mode       degree and amble lengths in force for this head
locked     the frame that this head starts will be processed and delivered
move       boundary move applied to this head against the previous prediction
discard    frames in flight are discarded (stream break or head-mode change)
========== ===================================================================

While locked, consecutive events satisfy
``t0(k+1) = t0(k) + G + 3780 + d`` with ``d`` in {-1, 0, +1}, and ``move``
reports ``d``. Because every event increments the frame index, each gap in the
delivered frame indices equals a counted drop or a discarded frame.

Updates at a symbol index
-------------------------

A carrier-NCO update (``hfs_cnco_upd_t``) or timing-NCO update
(``hfs_tnco_upd_t``) takes effect at the symbol whose index equals
``apply_at``: that symbol is the first one produced with the new value. The
producer must present the update at least ``UPD_LEAD_SYMS`` symbols before
``apply_at``. A producer that cannot meet this skips the update for that
frame and raises the sticky deadline error, so the result never depends on
cycle timing.

Job interfaces
--------------

A job unit (correlator pass, PN removal, FFT, equalizer) takes a request
through ``req_valid``, ``req_ready`` and ``req`` (a type parameter, defaulting
to the package type) and reports completion by a one-cycle ``rsp_valid`` with
``rsp``. Requests are accepted when both valid and ready are high, and a
request stays stable while it waits. Frame jobs reach their buffers through
``hfs_mem_req_t`` ports. ``hfs_sched`` grants one job exclusive ownership of
each buffer for the job's duration, so a job port never stalls, and the read
data for a request appears exactly ``JOB_RD_LAT`` cycles after it.

Channel taps
------------

For every head and antenna ``hfs_chest`` sends its retained taps as a burst of
``tap_valid`` beats (``hfs_tap_beat_t``, ``last`` on the final one), followed
by one ``cir_done_valid`` beat (``hfs_cir_done_t``). A tap position is the
delay in symbols against the head's own boundary ``t0``, so a tap at position
p stands for a path arriving p symbols after ``t0``.

Configuration
-------------

``hfs_regs`` drives the active configuration ``hfs_regset_t`` to every unit.
It changes only at a commit, which takes effect at a frame boundary while
locked or at once otherwise. ``hfs_sched`` takes a copy for each frame when
the frame's head event arrives, and every frame job of that frame uses the
copy.
