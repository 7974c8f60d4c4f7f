Scheduler and output stage (hfs_sched)
======================================

``hfs_sched`` holds the frame buffers of the block and runs the frame jobs on
them. It writes every locked frame from the symbol stream into a frame store,
keeps the sparse CIRs of the recent heads, and once head k+1's CIRs exist it
runs PN removal, the channel load and both FFTs, and the equalizer for frame k.
The equalizer writes a one-frame output buffer, which the AXI4-Stream stage
drains under ``TREADY``. When the sink stalls for too long, whole frames are
dropped at the frame store and counted.

Ports
-----

========================================== ===== ==================================================
port                                       dir   meaning
========================================== ===== ==================================================
``clk``, ``rst_n``                         in    core clock, asynchronous active-low reset
``cfg``                                    in    live ``hfs_regset_t``
``frame_cfg``                              out   ``hfs_frame_cfg_t`` snapshot of the frame in jobs
``sym_valid``, ``sym_meta``, ``sym_iq``    in    symbol stream, ``hfs_cplx_t [A-1:0]``
``frame_valid``, ``frame``                 in    frame event (``hfs_frame_event_t``)
``tap_valid``, ``tap``                     in    tap beats of ``hfs_chest``
``cir_done_valid``, ``cir_done``           in    end of a head's taps, per antenna
``pnr_req_*``, ``pnr_rsp_*``               both  PN removal job (``PNR_REQ_T``, ``PNR_RSP_T``)
``pnr_mem``, ``pnr_rdata``                 both  frame store port of PN removal
``tap_rd_valid``, ``tap_rd``               in    tap read of PN removal (``hfs_tap_rd_t``)
``tap_rd_data``                            out   ``hfs_tap_t``, ``TAP_RD_LAT`` = 2 cycles later
``fft_req_*``, ``fft_rsp_*``               both  FFT job (``FFT_REQ_T``, ``FFT_RSP_T``)
``fft_op_mem``, ``fft_op_rdata``           both  FFT operand port (store or channel buffer)
``fft_scr_mem``, ``fft_scr_rdata``         both  FFT scratch port
``eq_req_*``, ``eq_rsp_*``                 both  equalizer job (``EQ_REQ_T``, ``EQ_RSP_T``)
``eq_ant``                                 out   ``hfs_eq_ant_t [A-1:0]`` with the request
``eq_y_mem``, ``eq_y_rdata``               both  frame store port per antenna
``eq_h_mem``, ``eq_h_rdata``               both  channel buffer port per antenna
``eq_out_valid``, ``eq_out_addr``,         in    output buffer write, one carrier
``eq_out_word``
``m_axis_*``                               out   AXI4-Stream master (``m_axis_tready`` in)
``evt``                                    out   ``hfs_event_t``: ``frame_done``, ``frame_drop``,
                                                 ``deadline_miss``, ``mode_discard``,
                                                 registered one cycle after their cause
========================================== ===== ==================================================

Buffers
-------

All buffers are single-port RAMs behind ``hfs_ram_sp``. Words of the stores,
channel buffers and scratch are ``{im[31:16], re[15:0]}``.

=============== ====================== ============ =================================
buffer          count                  rows x bits  owners, in the order of use
=============== ====================== ============ =================================
frame store     2 per antenna          5,159 x 32   writer, PN removal, body FFT, eq
channel buffer  1 per antenna          3,780 x 32   channel load, channel FFT, eq
FFT scratch     1                      3,780 x 32   FFT (every transform)
output buffer   1                      3,780 x 40   eq, output stage
tap store       1                      4 x A x N    tap capture (write), tap reads
=============== ====================== ============ =================================

A is ``CFG.antennas`` and N is ``CFG.cir_taps``. The tap store is a
``hfs_ram_1r1w`` of 47-bit rows (``hfs_tap_t``) and is written and read at the
same time, so it has no owner.

Every buffer except the tap store has exactly one owner at a time, decoded
from the sequencer state. The owner is set in the first cycle of the job's
``req_valid`` and released in the cycle after its ``rsp_valid``. A job may
access its buffers from the cycle its request is accepted up to and including
the cycle of its ``rsp_valid``. Accesses from anything that does not own the
buffer are ignored, and a concurrent assertion fails on them. Read data goes
back to the source that issued the read, so a read issued in the
``rsp_valid`` cycle still reaches its job.

Job buffer ports
----------------

Each job port (``hfs_mem_req_t``) is registered in the scheduler before it
reaches the RAM, so read data appears exactly ``JOB_RD_LAT`` = 2 cycles after
the request, on the job's own ``rdata`` port. A write in cycle t is in the RAM
for a read requested in cycle t+1. A read and a write to one buffer in the same
cycle are impossible because the port carries one request.

The scratch port passes the RAM word to ``fft_scr_rdata`` only in the cycle
that answers a read, and reads 0 in every other cycle. The scratch macro's
output is unknown until its first read, and a write cycle puts the old word of
the written row on it, while the FFT samples the port in every cycle. The
other job ports return whatever their buffer last put out, selected by the
owner that issued the access two cycles earlier.

Addresses seen by the jobs map to RAM rows as follows (m is the frame's
pre-echo margin, ``acq.margin`` of the snapshot):

=================== ================== ==========================
job port            buffer             row for address a
=================== ================== ==========================
PN removal          frame store        a (0 to STORE_ROWS - 1)
FFT operand, body   frame store        a + m (a = 0 to 3,779)
FFT operand, chan   channel buffer     a
FFT scratch         FFT scratch        a
eq Y, antenna j     frame store of j   a + m
eq H, antenna j     channel buffer j   a
eq output           output buffer      a (carrier index)
=================== ================== ==========================

So the body FFT and the equalizer see the cyclic body as addresses 0 to 3,779,
and PN removal sees the whole store.

Frame store writing
-------------------

A frame event for head k (``frame_valid``) starts a frame when ``locked`` is
set and the live configuration has ``out.enable`` set. The event's mode gives
``G = pre_len + (2^degree - 1) + post_len``. Store row r of frame k holds the
symbol with index ``t0_k + G - m + r`` (modulo 2^32), for r from 0 to
``R_k - 1`` where ``R_k = min(3780 + G + m, STORE_ROWS)``. Rows 0 to m - 1
hold the pre-echo margin, rows m to m + 3,779 the body, and the rest the spill
of delays up to G into head k+1, which PN removal folds back as far as the
taps of the frame reach. For FH420 with m = 20 this is 4,220 rows, and
for FH945 with m = 20 it is 4,745. ``STORE_ROWS`` is 5,159, the body plus the
longest head (945) and that head's pre_len + post_len (434), which the margin
rule of a commit allows. The register block bounds the margin at 54, so the
clip never takes a row of a legal frame. The margin must be less than G, so that
the first row comes after the event. Frame k is written into store ``k mod 2``
of every antenna, where k is the event's ``frame`` field. The last rows of
frame k and the first rows of frame k+1 come from the same symbols, which are
then written into both stores.

The configuration snapshot (``hfs_frame_cfg_t``: ``acq``, ``eq`` and ``out``
of the live ``hfs_regset_t``) is taken in the cycle of the frame event. Every
job of the frame uses it, and ``frame_cfg`` carries the snapshot of the frame
whose jobs run, so a commit never splits a frame.

Tap store
---------

Tap beats and ``cir_done`` beats are captured for every head, at tap-store
slot ``frame mod 4``. A ``cir_done`` beat records the head's frame index, its
tap count n (``taps``) and ``noise_var`` for its antenna. Rows at or past n
read as zero.

The tap read port of PN removal answers for the frame whose jobs run (head k
when ``next`` is 0, head k+1 when it is 1). A request in cycle t
(``tap_rd_valid`` with ``tap_rd``) is answered by ``tap_rd_data``
(``hfs_tap_t``) in cycle t+2 (``TAP_RD_LAT``). An index at or past n gives
position 0 and value 0. The taps of head k+1 are re-indexed to head k's
boundary: the position returned is ``p + d``, with
``d = t0_(k+1) - t0_k - G_k - 3780`` read as a signed 32-bit difference and
the sum wrapped to 11 bits. While locked, d is the ``move`` of head k+1
(-1, 0 or +1), and chest positions lie inside -1,023 to 1,022.

Job order
---------

Frame k is ready when all ``R_k`` rows are written, head k+1's event has
arrived without ``discard``, and ``cir_done`` beats of heads k and k+1 have
arrived for every antenna. The event with frame index k+1 is taken as head
k+1 only when its d (below) is -1, 0 or +1. An event with that index at any
other distance comes after a loss of lock, and frame k is then abandoned
without a pulse. One frame is processed at a time, in this order,
antenna 0 first in each step:

1. PN removal per antenna (``hfs_pnr_req_t``: frame k, the antenna, head k's
   mode, ``phase_this`` = phase of head k, ``phase_next`` = phase of head
   k+1, ``margin`` = m).
2. Per antenna, the channel load, then the channel FFT (``hfs_fft_req_t``,
   kind ``HFS_FFT_CHANNEL``) with the channel buffer as operand.
3. Body FFT per antenna (kind ``HFS_FFT_BODY``) with the frame store as
   operand.
4. The equalizer (``hfs_eq_req_t``: frame k, phase of head k), started only
   when the output buffer is free. Per antenna j, ``eq_ant[j]`` holds the
   body FFT exponent (``exponent_y``), the channel FFT exponent
   (``exponent_h``) and head k+1's ``noise_var``. The equalizer writes
   carrier c through ``eq_out_valid``, ``eq_out_addr`` = c and
   ``eq_out_word`` (``hfs_out_word_t``: CSI, Q, I), in any order.

The equalizer's response releases both stores of slot ``k mod 2`` and the
channel buffers, and hands the output buffer and the frame's exponent
(``eq_rsp.exponent``) to the output stage in the next cycle.

Channel load
------------

For antenna j the load first writes 0 into rows 0 to 3,779 of the channel
buffer. It then adds the taps of head k (indices 0 to n_k - 1) and then the
re-indexed taps of head k+1 (indices 0 to n_(k+1) - 1), one tap at a time, by
read, add and write. For a tap at position p with value v (18-bit parts),

* the row is p when p >= 0, and p + 3780 when p < 0;
* the increment per part is ``c = (v + 4) >>> 3`` (arithmetic shift, so
  rounding is half up), which is half the tap scaled from 18 to 16 bits
  (``CHAN_LOAD_SHIFT`` = 3);
* the row becomes ``sat16(row + c)`` per part, saturating to -32,768 and
  32,767.

The result is the mean of the two CIRs in the 16-bit channel format, placed at
the delay of each path against the body start. The taps that the channel
estimate sends at the true delay of an echo inside the guard (up to G, 945
at FH945) are ordinary taps here, loaded at row p. Because each tap is rounded
alone and the adds saturate, the order above is part of the definition. A load
takes 3,784 cycles plus 5 cycles per retained tap.

The load also gives the channel FFT its ``headroom``. Every part written by an
add step is folded into a 15-bit mask ``S |= part[14:0] ^ part[15:1]`` (S
starts at 0 with the load). The headroom is the number of zeros above the
highest set bit of S, counted from bit 14, and 15 when S is 0. For example, a
load whose parts all lie within -8,192 to 8,191 has S below 2^13 and gets
headroom 2 or more. Parts later changed by another add still count, so the
bound is safe. Body FFT requests carry headroom 0.

Drops and discards
------------------

Frame k is dropped when the symbol beat of its first row arrives and store
``k mod 2`` is still held by an earlier frame. Nothing of frame k is stored,
``evt.frame_drop`` pulses once, and frame k is never delivered. An equalizer
response in cycle r frees the store for a first-row beat (``sym_valid``) in
cycle r + 1 or later, and a beat in cycle r or earlier finds it held.

A frame that is written and ready but has not started processing when the
event of head k+3 arrives is dropped and counted the same way, because head
k+4 will reuse its tap-store slot. A frame that is still not ready when the
event of head k+2 (or any later index) arrives is abandoned. ``evt.deadline_miss``
pulses when head k+1's event had arrived, because a CIR was then missing, and
nothing pulses when it had not, because the acquisition lost lock.

A frame event with ``discard`` set, or a symbol beat with ``brk`` set,
discards every frame in flight that has not reached the equalizer: frames
waiting for their first row, being written, waiting to be processed, or in
processing. A job that is running completes and releases its buffers, and no
further job of a discarded frame starts. A frame is in output from the first
cycle of its equalizer ``req_valid``, and a frame in output is delivered
whole. A discard that arrives while the equalizer waits for the output buffer
removes the frame. Discards produce no ``frame_drop`` pulse. The event that carries ``discard`` is then handled as a
normal event, so its own frame is written when ``locked`` is set.

An event with ``discard`` set and ``locked`` clear is the discard of a
head-mode commit. It also pulses ``evt.mode_discard`` once for every frame it
removes (the pending frame, frames being written or waiting, and a frame in
processing that has not reached the equalizer), one pulse per cycle, so
``MODE_DISCARD_COUNT`` counts frames. The ``sched_mode_discard`` test checks
that the pulses equal the frames that were never delivered.

Output stage
------------

The output stage reads the output buffer from carrier 0 to 3,779 through a
four-beat skid buffer and sends one carrier per beat. TDATA is
``hfs_axis_data_t``: the frame's exponent and the stored CSI, Q and I. TUSER
is ``hfs_axis_user_t``: head k's phase index, frame index k, and ``start`` on
carrier 0. TLAST is set on carrier 3,779. ``TVALID`` of the first beat rises 4
cycles after the equalizer response. The output buffer is free again once the
read of carrier 3,779 has been issued, and the next equalizer ``req_valid``
rises 2 cycles after that read at the earliest. A skid buffer entry is only
fetched when there is room for it, so ``TREADY`` may fall at any beat. The
longest sink stall without a drop follows from these rules, and the interface
description gives it (Output stream, Backpressure and drops).

The skid buffer entries have no reset. TDATA, TUSER and TLAST are therefore
gated by TVALID and read 0 while it is low, after reset as well as between
frames. The unit tests check both idle rules in every cycle: a beat without
TVALID must be 0, and a nonzero scratch word must answer a scratch read issued
two cycles earlier. With both rules every output of the netlist is known and
equal to the RTL over the 9,995 checked cycles of ``make gate-sched``.

The frame index in TUSER is the event's ``frame`` field, so consecutive
delivered frames differ by one plus the number of frames dropped or discarded
between them.

Test vectors
------------

The unit testbench (``dv/sched``) writes these files into its run directory.
Each has one record per line, whitespace-separated decimal integers, and a
first line starting with ``#`` that names the fields.

``sched_events.txt``, one line per frame event applied:

========== ===========================================================
field      meaning
========== ===========================================================
frame      event ``frame``
t0         event ``t0``
phase      event ``phase``
degree     ``mode.degree``
pre        ``mode.pre_len``
post       ``mode.post_len``
locked     event ``locked``
discard    event ``discard``
margin     ``acq.margin`` of the live configuration
========== ===========================================================

``sched_taps.txt``, one line per tap beat applied: ``frame antenna index pos
re im``. ``sched_cir.txt``, one line per ``cir_done`` beat: ``frame antenna
taps noise_var``.

``sched_chan.txt``, the loaded channel buffer as the channel FFT job of the
testbench reads it, one line per row: ``frame antenna row re im``. The checker
recomputes every row from the events and taps by the channel load rule above.

``sched_axis.txt``, one line per accepted output beat: ``cycle frame phase
start last exponent csi q i``. ``sched_drops.txt``, one line per
``frame_drop`` pulse: ``cycle``.

On the running chain (``top_bittrue`` and its variants) a probe in
``hfs_sched`` writes ``sched/store_rows.txt``, one line per row the writer
puts into a frame store: ``frame antenna row re im``. The connection checker
compares every row that PN removal reads with it, and every point of the body
FFT's input with the store after PN removal, which is the row PN removal
wrote or, for the body rows it never touches (rows R to 3,778 at most), the
writer's row. A frame index that is written again starts a new copy, and a
job is compared with the latest copy of its frame.
