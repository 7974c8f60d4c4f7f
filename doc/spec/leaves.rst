Shared leaves
=============

The shared leaves are small modules that every unit instantiates: the RAM
wrappers, the synchronizers and the clock gate, the handshake synchronizer,
the asynchronous FIFO, the PN generator with its head-chip generator, and the
CORDIC. Each one is described here to the level a unit designer or a verifier
needs, and the LFSR and the CORDIC are given to the bit.

RAM wrappers
------------

``hfs_ram_sp`` is a single-port RAM and ``hfs_ram_1r1w`` a RAM with one read
and one write port on one clock. Both have one cycle of read latency. The read
data changes only after a read (``en`` or ``ren`` high) and otherwise holds
its value. A read of the address written in the same cycle returns the old
word. Contents are not reset and are undefined until written.

======== ====== ============================= ===================================
module   port   width                         meaning
======== ====== ============================= ===================================
sp       clk    1                             clock
sp       en     1                             access enable
sp       we     1                             write (with ``en``)
sp       addr   ``$clog2(DEPTH)``             address, below ``DEPTH``
sp       wdata  ``WIDTH``                     write word
sp       rdata  ``WIDTH``                     read word, one cycle after ``en``
1r1w     wen    1                             write enable
1r1w     waddr  ``$clog2(DEPTH)``             write address
1r1w     wdata  ``WIDTH``                     write word
1r1w     ren    1                             read enable
1r1w     raddr  ``$clog2(DEPTH)``             read address
1r1w     rdata  ``WIDTH``                     read word, one cycle after ``ren``
======== ====== ============================= ===================================

In simulation and elaboration the wrappers hold a plain array. When the
synthesis build defines ``HFS_ASAP7_MACROS``, an array of more than 4,096 bits
is built from ASAP7 macros instead: ``fakeram7`` macros for ``hfs_ram_sp`` and
``fakeregfile`` macros (write mask tied high) for ``hfs_ram_1r1w``. The
wrapper tiles the array by depth and width from the one macro type that gives
the least total area, counting each macro with its 2 um placement halo. It
selects the row of tiles by the upper address bits and multiplexes the read
data by the row of the last read. For example a 4,352 x 32 frame store
becomes 17 rows of ``fakeram7_256x32``, a 3,780 x 32 buffer two
``fakeram7_2048x39`` and a 512 x 39 CIR average four ``fakeram7_128x64``.

A macro reads before it writes, but its read data is only valid in the cycle
after a read and is unknown after every clock edge without one. The wrapper
therefore registers the read enable, passes the tiles' word through in the
cycle that answers a read, and copies that word into a register of its own,
which drives ``rdata`` until the next read. The latency stays one cycle, and
the read data path gains one 2:1 multiplexer.

Our simulation models of the macros are in ``syn/asap7_fakeram_models.sv``.
They follow the platform's own models on every rule that gives an unknown:

* the read data is unknown after every edge without a read (``ce_in`` or
  ``ren_in`` low),
* an unknown ``we_in`` or ``addr_in`` of a ``fakeram7`` at an edge with
  ``ce_in`` high makes the whole array unknown,
* an unknown ``wen_in`` or ``waddr_in`` of a ``fakeregfile`` at any write
  clock edge makes the whole array unknown, even with the write disabled.

Note that the last rule means the write address of a ``hfs_ram_1r1w`` must be
known at every edge once its user is out of reset, or a gate-level run loses
the contents. The platform's models OR a written word into the old one, which
ours do not, because a word written into an array that starts unknown would
stay unknown there.

Synchronizers and clock gate
----------------------------

``hfs_sync`` passes ``WIDTH`` bits through ``STAGES`` flops (at least two) in
the destination clock, reset to ``RESET_VALUE``. It is meant for levels and
for gray-coded words that change by one bit at a time. Simulation builds that
define ``HFS_SYNC_JITTER`` let each bit of the latest input change resolve a
cycle late at random, as after metastability, so that tests see the bits of a
multi-bit jump arrive in different cycles.
``hfs_rst_sync`` asserts its ``rst_n`` output at once when ``rst_n_in`` falls
and releases it ``STAGES`` rising edges of ``clk`` after ``rst_n_in`` rises.
The output is the AND of ``rst_n_in`` and the last flop, so it is also low
for a reset held from time 0 in simulation, before any flop has seen an edge.
``hfs_clkgate`` gates ``clk`` with a latch that is transparent while ``clk``
is low and passes ``enable`` or ``test_enable``. That latch is the only one
the elaboration check accepts in the design.

Handshake synchronizer
----------------------

``hfs_hs_sync`` moves a word of type ``data_t`` from a source clock to a
destination clock with a four-phase handshake. It carries configuration into
the ADC domain and status back, where a transfer every few cycles of the
slower clock is plenty.

========== ===== ====== ======================================================
port       dir   clock  meaning
========== ===== ====== ======================================================
src_valid  in    src    a word is offered
src_ready  out   src    the word is accepted when ``src_valid`` and ``src_ready``
src_data   in    src    the word
dst_valid  out   dst    one-cycle pulse, a word has arrived
dst_data   out   dst    the last word that arrived, held between pulses
========== ===== ====== ======================================================

An accepted word is placed in a holding register and ``req`` rises. The
destination sees ``req`` through ``hfs_sync``, copies the holding register
into ``dst_data``, pulses ``dst_valid`` and raises ``ack``. The source drops
``req`` when it sees ``ack``, and the destination drops ``ack`` when it sees
``req`` low. ``src_ready`` is high only when ``req`` and the synchronized
``ack`` are both low, the destination is out of reset and the source left
reset at least ``STAGES + 1`` cycles ago. One transfer takes about
``2 * STAGES + 2`` cycles of each clock.

A reset of one side alone is safe. While the source is in reset
``src_ready`` is low. The holding register is not reset, so a word that the
destination has already started to fetch is delivered exactly as accepted. A
word accepted just before a source reset is either delivered whole or lost.
While the destination is in reset ``dst_valid`` is low, ``dst_data`` is 0
and the source stops accepting. A word in flight during a destination reset
is delivered once or twice after it, never torn. Configuration and status
words are idempotent, so a repeat does no harm, and ``hfs_fe`` resends its
words continuously so that a lost word is replaced.

Asynchronous FIFO
-----------------

``hfs_async_fifo`` carries words of type ``data_t`` from a write clock to a
read clock through ``DEPTH`` flop entries (a power of two, at least 4). The
pointers are ``$clog2(DEPTH) + 1`` bits wide and cross in gray code.

======== ===== ===== ========================================================
port     dir   clock meaning
======== ===== ===== ========================================================
wvalid   in    w     a word is offered, every cycle it is high
wdata    in    w     the word
wfull    out   w     the FIFO is full
wflush   out   w     the write side is in a flush and discards ``wvalid``
overflow out   w     one-cycle pulse, one cycle after a word was dropped
rvalid   out   r     a word is available at ``rdata``
rready   in    r     pop the word at ``rdata`` (ignored while ``rvalid`` is low)
rdata    out   r     oldest word
rbrk     out   r     the word at ``rdata`` is the first one after a flush
rflush   out   r     one-cycle pulse when the read side leaves a flush
======== ===== ===== ========================================================

Normal operation
~~~~~~~~~~~~~~~~

The write side never stalls. A word offered while the FIFO is not full and
not in a flush is written. A word offered while the FIFO is full is dropped,
and ``overflow`` pulses once for every dropped word, in the following cycle.
The read side is first-word-fall-through: ``rdata`` and ``rbrk`` are valid
whenever ``rvalid`` is high, and a cycle with ``rvalid`` and ``rready`` both
high pops the word. Below full, nothing is lost or duplicated and words leave
in the order they came.

Flush
~~~~~

A reset of either side flushes the FIFO. The write side holds a flush
request ``freq`` (set by its reset) and the read side holds a flush demand
``rreq`` (set by its reset) and a flush acknowledge ``rack``. The steps are:

1. The write side enters the flush, from its own reset or when it sees
   ``rreq`` high. It clears its pointers, sets ``freq`` and arms the break
   mark. It discards every offered word from now until step 4.
2. The read side, seeing ``freq`` high, clears its pointers, clears
   ``rreq`` and sets ``rack``. ``rvalid`` is low from the first cycle the read
   side sees ``freq`` high until step 4.
3. The write side, seeing ``rack`` high, clears ``freq``.
4. The read side, seeing ``freq`` low, clears ``rack``. After a further
   ``STAGES + 3`` cycles it is running again and pulses ``rflush``. The write
   side, seeing ``rack`` low, waits ``STAGES + 3`` cycles and runs.

A reset of either side while a flush is still in progress joins that flush.
For example, when the write side is reset while the read side still holds
``rack`` high for the flush in progress, the write side sees ``rack`` at once
and clears ``freq``. Both sides have cleared pointers at that point and the
write side has written nothing since the flush began, so no word is lost or
repeated. The merged flushes give one break mark and one ``rflush`` pulse.

The first word written after step 4 carries the break mark, and ``rbrk`` is
high while it is at ``rdata``. No word from before the flush is ever read
after it. The control levels cross through ``STAGES`` flops and the pointers
through ``STAGES + 2``, so a side always sees the other side's flush demand
at least one cycle before it could see that side's pointers jump, and each
side stops using the other side's pointer before it changes. While the write
side is in reset, or the read side has asked for a flush, no word is
written. While the read side is in reset or in a flush, ``rvalid`` is low and
no word is popped.

Assertions in the FIFO check that the write pointer never runs more than
``DEPTH`` ahead of the synchronized read pointer, that the read pointer never
passes the synchronized write pointer, that each gray pointer changes by at
most one bit per cycle while its side runs, that ``overflow`` follows only a
word offered while full, and that nothing is written or popped during a
flush.

Clock-domain crossings
~~~~~~~~~~~~~~~~~~~~~~

Every signal between the two clocks of ``hfs_hs_sync`` and ``hfs_async_fifo``
enters the other domain through ``hfs_sync``, except two data paths: the
holding register of ``hfs_hs_sync`` into ``dst_data``, and the FIFO entries
into ``rdata`` and ``rbrk``. Both are stable for at least two destination
cycles before the destination uses them, so static timing must treat them
as multicycle data paths. The constraints should limit their delay to one
destination clock period (``set_max_delay -datapath_only``) and treat every
other path between the clocks as asynchronous.

PN generator
------------

``hfs_lfsr`` is a Fibonacci LFSR. With ``n`` the degree (``n = 8`` when
``degree`` is 8, and ``n = 9`` for every other value), the state ``s`` holds
bits ``s[0]`` to ``s[n-1]``, and bits at ``n`` and above are always 0.
``taps`` gives the feedback polynomial without its ``x^n`` term:

``p(x) = x^n + sum over j = 0..n-1 of taps[j] x^j``

so ``taps[j]`` is the coefficient of ``x^j`` and ``taps[0]`` the constant
term. Tap bits at ``n`` and above are ignored. A step computes

``f = XOR over j = 0..n-1 of (taps[j] AND s[j])``

and then ``s[j] <- s[j+1]`` for ``j = 0..n-2`` and ``s[n-1] <- f``. The
output sequence ``a(t) = s[0]`` after ``t`` steps obeys
``a(t+n) = sum over j of taps[j] a(t+j)`` modulo 2. The output ``chip`` is
``s[0]`` of the current state, with 0 meaning +1 and 1 meaning -1, and
``state`` is the current ``s``.

``load`` copies ``load_state`` (masked to ``n`` bits) into the state. When
``load`` and ``step`` are both high, ``load`` wins. Any state is allowed,
including 0, which stays 0. For example, with ``n = 8``, ``taps = 0x1D``
(``p(x) = x^8 + x^4 + x^3 + x^2 + 1``) and state 0x01, ``chip`` is 1 and the
next state is 0x80 (f = 1 from ``s[0]``). After another step it is 0x40.

The m-sequence of a head mode is ``m(t)``, the ``chip`` value after ``t``
steps from the base state ``pn_base``. A phase-table entry holds the state
reached after ``s_k`` steps, so its own chips are ``m(t + s_k)``.

Head-chip generator
-------------------

``hfs_chipgen`` produces the ``G`` chips of one head, chip ``i`` being
``m((i + s_k) mod L)``. A ``start`` pulse loads ``init_state`` (the phase-table
entry of the head) into its LFSR and arms index 0. From the next cycle
``valid`` is high, ``chip`` is chip ``index``, and each cycle with ``valid``
and ``ready`` high moves to the next chip. ``last`` marks chip
``head_len - 1``, and after it is taken ``valid`` falls until the next
``start``. A ``start`` while a head is running restarts it. ``degree``, ``taps`` and
``head_len`` must stay stable while a head runs. Chip ``i`` is the LFSR output
after ``i`` steps from the entry's state. For a primitive polynomial the
period is ``L``, so this equals ``m((i + s_k) mod L)`` for every ``i``, including
the post-amble chips beyond ``L``.

CORDIC
------

``hfs_cordic`` rotates a vector by an angle, or turns a vector into its
magnitude and angle, one input per cycle. Angles are two's complement with
one turn equal to ``2^ANGLE_W`` (for 16 bits, 0x4000 is +90 degrees and
0x8000 is -180 degrees).

============ ===== ============== =================================================
port         dir   width          meaning
============ ===== ============== =================================================
in_valid     in    1              an input is taken every cycle it is high
in_vector    in    1              0 rotate by ``in_angle``, 1 vector
in_x, in_y   in    ``WIDTH``      signed input vector
in_angle     in    ``ANGLE_W``    rotation angle (ignored when vectoring)
in_tag       in    ``tag_t``      carried alongside
out_valid    out   1              ``LATENCY = WIDTH + 3`` cycles after ``in_valid``
out_x        out   ``WIDTH``      rotated x, or the magnitude
out_y        out   ``WIDTH``      rotated y, or the residual y (near 0)
out_angle    out   ``ANGLE_W``    residual angle (near 0), or the vector angle
out_tag      out   ``tag_t``      the input's tag
============ ===== ============== =================================================

Arithmetic
~~~~~~~~~~

With ``W = WIDTH``, ``A = ANGLE_W``, guard bits ``GX = 4`` and ``GZ = 4``
and ``N = W`` iterations, the datapath holds ``x`` and ``y`` in
``W + 2 + GX`` bits (two integer guard bits for the CORDIC gain and the
diagonal) and ``z`` in ``A + GZ`` bits, wrapping modulo ``2^(A+GZ)``. ``>>``
is an arithmetic shift (floor).

Pre-rotation. ``x = in_x * 2^GX`` and ``y = in_y * 2^GX``.

- Rotation: ``z = in_angle * 2^GZ``. If the two top bits of ``in_angle`` are
  01 or 10 (the angle is at least a quarter turn away from 0), then
  ``x = -x``, ``y = -y`` and ``z = z + 2^(A+GZ-1)`` modulo the width.
- Vectoring: if ``in_x < 0`` then ``x = -x``, ``y = -y`` and
  ``z = -2^(A+GZ-1)`` (half a turn), otherwise ``z = 0``.

Iterations ``i = 0..N-1``. The direction is ``d = +1`` if ``z >= 0``
(rotation) or if ``y < 0`` (vectoring), and ``d = -1`` otherwise. Then, all
from the old values,

``x' = x - d (y >> i)``, ``y' = y + d (x >> i)``, ``z' = z - d T(i)``

The angle table comes from 32-bit values
``T32(i) = round(atan(2^-i) * 2^32 / (2 pi))`` and is
``T(i) = (T32(i) + 2^(31-A-GZ)) >> (32-A-GZ)``. The first 24 values of
``T32`` are 536870912, 316933406, 167458907, 85004756, 42667331, 21354465,
10679838, 5340245, 2670163, 1335087, 667544, 333772, 166886, 83443, 41722,
20861, 10430, 5215, 2608, 1304, 652, 326, 163 and 81.

Gain and output. The gain ``K = prod over i of sqrt(1 + 2^(-2i))`` is
compensated, so the outputs have unit gain. ``KINV = round(2^16 / K)``,
which is 39797 for every ``N`` from 8 to 24, and

``out_x = sat_W((x * KINV + 2^(15+GX)) >> (16+GX))``, likewise ``out_y``

``out_angle = ((z + 2^(GZ-1)) >> GZ) mod 2^A``

where ``sat_W`` clips to the signed ``W``-bit range. The final rounding adds
one half and floors, so ties round up.

Accuracy. With ``W = A = 16``, for results inside the signed range, each
rotated component and the magnitude are within 3 LSB of the exact value, and
the residual ``out_y`` of a vectoring is within 3 LSB of 0. The
vector angle is within ``1.5 + 6400 / m`` angle LSB of ``atan2(in_y, in_x)``,
where ``m`` is the input magnitude in LSB, for example 2.1 LSB at full scale
and 8 LSB at a magnitude of 1,000. The second term comes from the rounding of
``y`` in the iterations, which weighs more as the vector shrinks. Outputs
outside the signed range are clipped (a rotation of (32767, 32767) by 45
degrees, for example).

Timing. The pre-rotation, each iteration, the gain multiply and the rounding
each take one register stage, for ``LATENCY = N + 3``. An iteration stage
holds one add of ``W + 6`` bits per coordinate and its direction mux.

Test vectors
------------

The leaf tests write these files in their build directory. Every file has
one record per line of whitespace-separated decimal integers and a first
line starting with ``#`` that names the fields.

``lfsr_vectors.txt`` (test ``leaves_lfsr``) holds one record per LFSR state
that the testbench observed. Each case loads ``init`` and then steps
``2L + 3`` times with ``step`` held high, so the vectors cover the period and
the wrap.

========= ==============================================================
field     meaning
========= ==============================================================
case      case number
degree    ``degree`` input (8 or 9)
taps      ``taps`` input
init      ``load_state`` of the case
t         steps taken since the load (0 for the loaded state)
chip      ``chip`` output
state     ``state`` output
========= ==============================================================

``chipgen_vectors.txt`` (test ``leaves_lfsr``) holds one record per chip
taken from ``hfs_chipgen``. Chips are taken with a random ``ready``, which
does not change the values.

========= ==============================================================
field     meaning
========= ==============================================================
case      case number
degree    ``degree`` input
taps      ``taps`` input
init      ``init_state`` at ``start``
head_len  ``head_len``
i         chip index
chip      chip value (0 for +1, 1 for -1)
last      ``last`` output
========= ==============================================================

``cordic_vectors.txt`` (test ``leaves_cordic``) holds one record per result.

========= ==============================================================
field     meaning
========= ==============================================================
vector    ``in_vector``
x, y      ``in_x``, ``in_y``
angle     ``in_angle`` as a signed value
out_x     ``out_x``
out_y     ``out_y``
out_angle ``out_angle`` as a signed value
========= ==============================================================
