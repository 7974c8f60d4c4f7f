Correlator (hfs_corr)
=====================

``hfs_corr`` is the one correlator bank of the block. It keeps the latest
symbols of every antenna in a sample ring and correlates them against a
reference chip sequence in blocks of 24 lags, one ring read per cycle, each
sample added with the sign of its chip into 24 complex accumulators per
antenna. Every ring entry also holds the off-time sample of the 2-sps stream
that lies half a symbol before its symbol, and a second set of 24
accumulators sums those with the same chips. This gives the correlation half
a symbol before every lag at no extra cycle, which the timing detector uses. Four kinds of pass share the bank: the coarse pass on the delayed
product, the sliding code search, the tracking window and the circular CIR.
``hfs_acq`` issues every request. The responses go to ``hfs_acq``, and the
CIR responses also go to ``hfs_chest``.

Ports
-----

========================= ===== ===================================================
port                      dir   meaning
========================= ===== ===================================================
``clk``, ``rst_n``        in    core clock, asynchronous active-low reset
``cfg``                   in    ``hfs_acq_cfg_t``: ``mode``, ``pn_taps``, ``pn_base``
``sym_valid``             in    symbol beat, as in the symbol stream convention
``sym_meta``              in    ``hfs_sym_meta_t`` of the beat
``sym``                   in    ``hfs_cplx_t [CFG.antennas-1:0]``
``off_valid``             in    off-time beat of the 2-sps stream
``off``                   in    ``hfs_cplx_t [CFG.antennas-1:0]``, off-time sample
``flush``                 in    drop the pass in progress and the queued request
``req_valid``             in    request valid
``req_ready``             out   request accepted when both are high
``req``                   in    ``REQ_T`` (``hfs_corr_req_t``)
``rsp_valid``             out   one beat per lag
``rsp``                   out   ``RSP_T`` (``hfs_corr_rsp_t``), with ``H`` per antenna
                                in ``half``
``rsp_value``             out   ``hfs_acc_t [CFG.antennas-1:0]``, value per antenna
``busy``                  out   the sequencer works on a request (occupancy)
``overrun``               out   sticky: a block started on overwritten samples
========================= ===== ===================================================

Notation
--------

``L = 2^degree - 1`` is the sequence length and ``G = pre_len + L +
post_len`` the head length. ``x_a(n)`` is the symbol with index ``n`` of
antenna ``a``, as 16-bit signed ``re`` and ``im``. ``x_a(n - 1/2)`` is the
last ``off`` sample that arrived before symbol ``n`` was written, or 0 if none
has arrived since reset. In ``hfs_top`` the off-time beats are the odd
samples of the resampler's 2-sps stream, so ``x_a(n - 1/2)`` is half sample
``h = 2n - 1``. An off-time beat in the same cycle as a symbol belongs to the
next symbol. ``m(i)`` is the chip bit
sequence that the head-chip generator produces from ``pn_base`` with
``pn_taps`` (see the leaves section), taken modulo ``L``, so that head chip i
of a head whose phase-table state has shift ``s`` is ``m(i + s)``. The chip
value is ``c(i) = 1 - 2 m(i)``, so bit 0 is sent as +1. For a phase state
``sigma`` with shift ``s``, ``c_sigma(i) = c(i + s)``.

Passes
------

A request asks for ``lags`` consecutive lags starting at the signed lag
``lag_first``. For every lag ``l`` the correlator returns, per antenna, the
exact integer sum below and, for the code search and the tracking window, the
window energy ``E(l)``. All index arithmetic on symbols is modulo 2^32, and
``j`` runs from 0 to ``L - 1``.

========== ===================================================================
pass       value for lag ``l``
========== ===================================================================
COARSE     ``S_a(l) = sum_j p(j) zq_a(first + l + j)``, with
           ``p(j) = c(j) c(j + delay)`` on the base sequence
SEARCH     ``S_a(l) = sum_j c(j) x_a(first + l + j)``
TRACK      ``S_a(l) = sum_j c_sigma(pre_len + j) x_a(first + l + j)``
CIR        ``S_a(l) = sum_j c_sigma(q + j) x_a(first + ((j + l) mod L))``,
           with ``q = pre_len + post_len - margin`` and ``(j + l) mod L``
           taken in 0 to ``L - 1``
========== ===================================================================

``sigma`` is ``req.state``, the phase-table state of the head. COARSE and
SEARCH always use the base sequence and ignore ``req.state``.

SEARCH and TRACK beats also carry the half-symbol value ``H_a(l)``, the same
sum with every symbol replaced by the off-time sample before it:

::

  SEARCH   H_a(l) = sum_j c(j) x_a(first + l + j - 1/2)
  TRACK    H_a(l) = sum_j c_sigma(pre_len + j) x_a(first + l + j - 1/2)

``H_a(l)`` is the correlation at lag ``l - 1/2``, so ``H_a(l)`` and
``H_a(l + 1)`` are the values half a symbol before and after lag ``l``. It is
0 for COARSE and CIR beats.

The coarse pass correlates the delayed product, formed per antenna and symbol
as

::

  zr = xr(n) xr(n+D) + xi(n) xi(n+D)        (33-bit signed, exact)
  zi = xr(n) xi(n+D) - xi(n) xr(n+D)
  zq = sat16((z + 2^13) >> 14)              (per component)

where ``D`` is ``req.delay`` (1 to 63), ``>>`` is an arithmetic shift and
``sat16`` clips to -32768 and 32767. With the input near 4,096 rms the
product keeps about ten bits, which is plenty for a phase.

Every response value, ``H`` included, is the sum saturated to 24 bits:
``re = min(max(sum_re, -2^23), 2^23 - 1)``, likewise ``im``. The sum itself is
formed exactly in 26 bits, so saturation is the only loss.

The window energy, for SEARCH and TRACK, is

::

  E(l) = min(2^40 - 1, sum_a sum_j (xr_a(k)^2 + xi_a(k)^2)),  k = first + l + j

and 0 for COARSE and CIR.

Reference chips
---------------

The chips are read in order, one per sample read, so the correlator needs no
chip buffer: it keeps the generator state at the start of the reference and
runs two ``hfs_lfsr`` instances from it for every block. Before a request
starts, one generator is stepped from ``req.state`` (or ``pn_base``) over
the offset of the pass, which gives the start state of the reference. The
coarse pass runs both generators, the second one ``D`` chips ahead, and
multiplies their chips. This costs at most ``pre_len + post_len`` cycles once
per request, far less than a block.

How the passes are used
-----------------------

For code search ``first`` is the start of a 24-symbol block and the peak
appears at ``first + l = t0 - s`` modulo ``L``. For the tracking window
``first = t0 + pre_len`` and a path of delay ``p`` peaks at ``l = p``. For
the CIR ``first = t0 + q``, the window holds the ``L`` samples that end
``margin`` symbols before the body, and a path of delay ``p`` shows at lag
``p`` for ``-margin <= p <= G - L - margin`` (the clean estimation span,
``165 - margin`` at FH420). Because the value is ``h (L + 1) - H`` for a path
of gain ``h`` with ``H`` the sum of all paths, ``hfs_chest`` removes the
m-sequence bias itself.

CIR responses for ``hfs_chest``
-------------------------------

``hfs_acq`` requests the CIR of head ``k`` with ``lag_first = -margin``,
``lags = L``, ``first = t0 + q`` and the head's phase state, once per head
after that head's tracking window. The response is ``L`` beats in ascending
lag from ``-margin`` to ``L - margin - 1``, each carrying ``pass = CIR``, the
lag, ``energy = 0``, the request's ``frame`` and one 24-bit complex value per
antenna, with ``last`` on the final beat. The values are unscaled sums, so a
single path of chip amplitude ``A`` (per component) reads ``L A`` at its lag.

Long-echo scan (hfs_acq_echo)
-----------------------------

The circular CIR only sees paths from ``-m`` to ``G - L - m`` cleanly
(``m = margin``). A path further out shows at its delay minus L, with part of
its amplitude, or not at all (at FH420 with m = 20 an echo at 400 symbols
puts none of its chips into the CIR window). ``hfs_acq_echo`` finds such
paths with linear correlations and is placed inside ``hfs_acq``, which
forwards its requests and its beats.

The scan uses TRACK requests, ``first = t0 + pre_len``, so a path of delay p
peaks at lag p with its whole PN section. Lags L apart pair up: a path at p
reads in full at lag p and only with ``pre_len / L`` or ``post_len / L`` of
its amplitude at ``p - L`` or ``p + L``, where the window runs into the
previous body or past the head. Of two lags L apart, the stronger one holds
the path.

Ports
~~~~~

========================= ===== ===================================================
port                      dir   meaning
========================= ===== ===================================================
``clk``, ``rst_n``        in    core clock, asynchronous active-low reset
``cfg``                   in    ``hfs_acq_cfg_t``: ``mode``, ``margin``,
                                ``path_thr``, ``scan_enable``
``clear``                 in    state change of ``hfs_acq``: drop the scan and
                                the results
``head_valid``            in    one pulse per locked head, with the head's
                                tracking and CIR requests
``path_level``            in    main-path power of ``hfs_acq``
``scan_valid``            out   a scan request is wanted
``scan_ready``            in    the request was issued to the correlator
``scan_lag_first``        out   signed first lag of the request
``scan_lags``             out   lags of the request
``rsp_valid``             in    every correlator beat
``rsp``, ``rsp_value``    in    ``RSP_T`` and ``hfs_acc_t [CFG.antennas-1:0]``
``rsp_taken``             out   the beat belongs to the scan (combinational)
``long_echo``             out   level: the last complete scan found paths
                                more than G apart
``span_echo``             out   level: the last complete scan found a path
                                beyond the clean span, inside G
``far_paths``             out   ``hfs_echo_far_t``: true delays of up to four
                                paths past ``L - m``, inside G
``settled``               out   level: the channel estimate has the published
                                delays in hand (see Frame delivery)
========================= ===== ===================================================

``hfs_acq`` issues the scan requests after the head's tracking, CIR and alias
requests, as TRACK passes with ``first = t0 + pre_len``, ``lag_first =
scan_lag_first``, ``lags = scan_lags`` and the head's phase state. Since the
correlator answers in request order, a TRACK beat that follows the head's
CIR ``last`` beat while a scan request is open belongs to the scan.
``hfs_acq`` keeps these beats out of its own path tests.

Operation
~~~~~~~~~

The circular lag range ``-m`` to ``L - m - 1`` is cut into chunks of 264
lags (11 blocks of 24), one chunk at L = 255 and two at L = 511. With
``scan_enable`` set, every locked head takes the next chunk: lags ``p0`` to
``p0 + n - 1`` (the near rank) and then ``p0 + L`` to ``p0 + L + n - 1`` (the
far rank), with ``p0 = -m + 264 c`` and ``n = min(264, L - 264 c)`` for
chunk c. At L = 255 a third rank follows, lags ``p0 + 2L`` to ``p0 + 2L + n -
1``, so that the scan reaches past G there too. At L = 511 every rank request
except the near rank of chunk 0 starts one lag early and asks ``n + 1`` lags.
Its first beat, the lead lag, is used only as the lower lag of the rank's
first pair (see below). The requests of FH945 are therefore:

======= ============================ ============================
chunk   near rank                    far rank
======= ============================ ============================
0       ``-m``, 264 lags             ``L - m - 1``, 265 lags
1       ``-m + 263``, 248 lags       ``L - m + 263``, 248 lags
======= ============================ ============================

A head that arrives while the previous chunk is still open is not
scanned. The first chunk takes the mode and margin for the whole scan, and a
head with another mode or margin restarts at chunk 0.

Every beat gets the power of ``hfs_acq_metric``: ``P`` is the sum over
antennas of ``(re >>> 8)^2 + (im >>> 8)^2``. The scan decides on lag pairs
rather than on single lags, because a path between two lags splits its power
over both. A -6 dB echo halfway between two lags reads about -9.9 dB on each
of them, under the path threshold of 32 (-9.03 dB), but -6.9 dB on the pair.
The pair at lag u is the lags ``u - 1`` and u, with the power
``Q(u) = P(u - 1) + P(u)``. Every scanned lag pairs with the lag below it,
also where the two lie in different ranks or chunks, and only lag ``-m`` pairs
with nothing (``Q(-m) = P(-m)``). At L = 255 the lower lag of a rank's first
pair is the last lag of the rank before it, measured on the same head. At
L = 511 it is the rank's lead lag. A pair passes when ``256 Q >= path_thr *
level``, with ``level`` the ``path_level`` input sampled on the head's CIR
``last`` beat. The delay of a pair is the stronger of its two lags, u when
``P(u) >= P(u - 1)``. A path on a lag passes the two pairs on either side of
it, and both name that lag. A pair across the border of two ranks (``L - m``,
and ``2L - m`` at L = 255) always takes its upper lag as its delay, so a path
between ``L - m - 1`` and ``L - m``, or on ``L - m - 1`` itself, is
published at ``L - m`` and no published delay lies below ``L - m``. The measurement block of that delay
starts at ``L - m - 6``, so the far slot of the channel estimate also gets
the part of the pulse below ``L - m``.

Near pairs that pass go into an insertion register of eight entries in
descending Q, each kept with its partner ``u + L``. A pair goes in behind
every entry of equal or greater Q, and what falls past the eighth entry is
lost. Each far pair at u is then compared with the entry whose partner is u:

* the near path wins when that entry exists and its Q is at least the far
  pair's Q,
* the far path wins when the far pair passes and the near path does not win.

A path's delay is the far pair's delay less L when the near path wins, and
the far pair's delay when the far path wins. A far path with a delay of at
most G is a late path. Late pairs in a row belong to one pulse, which takes
one entry of the true-delay list (up to four, in the order found). The entry
holds the delay of the strongest pair of the run, the first one on equal Q.
At L = 511 a run that reaches the last far lag of chunk 0 goes on into chunk
1, so a pulse across the chunk border at ``L - m + 263.5`` takes one entry.

A published delay is kept while its echo lasts. A far pair that holds a
delay of ``far_paths`` among its two lags takes that delay as its own and
passes already when ``512 Q >= path_thr * level``, half the path level. In
its run it wins over every pair that holds no published delay, whatever
their Q, so the pulse keeps the delay it was published at. When both lags of
a pair are published, the upper one is taken. Without this, a -6 dB echo
halfway between two lags would be published at 300 on one scan and at 301 on
the next, or miss a scan on noise, and every such change drops the far slot
of the channel estimate.

With a third rank, every passing far pair also goes into a second insertion
register of eight entries, kept with its partner ``u + L`` by the same rule,
and each third-rank pair at u is compared with the entry whose partner is u.
The third path wins when its pair passes the path level and no such entry
has a Q at least as large. Its delay is that of its pair. A late path already
listed at ``u - L`` or ``u - 1 - L`` is then taken off the true-delay list
again, because it was the third path's pre-amble, and its span finding goes
with it. A late path with a delay past ``G - L - m``, or a near path whose
delay exceeds ``G - L - m``, is beyond the clean span. The scan keeps the
first and the last delay of all paths (third paths included), and a long
echo is found when the last lies more than G after the first. A third path
lies past G, so it counts only there.

In the cycle after the last pair of the last rank of the last chunk the unit publishes
``long_echo``, ``span_echo`` and ``far_paths``, which then hold until the
next complete scan, and starts again at chunk 0. ``clear``, and a head with
``scan_enable`` clear, reset the published results to 0.

For example, at FH420 with m = 20, a main path at 0 and a -6 dB echo at 500
reads in full only at lag 500 of the third rank, while its far partner at 245
holds just its 82 pre-amble chips. It is found at 500, which is more than G
after the main path, so ``long_echo`` is set.

At FH420 with m = 20, a main path at 0 and a -6 dB echo at 250,
the far pairs at 250 and 251 carry the whole echo while the near pairs at -5
and -4 see only 82 of its chips, so the echo is published as a late path at
250 and ``span_echo`` is set. The main path's own partial image in the pairs
at 255 and 256 loses against the near pairs at 0 and 1.

With the echo at 300.5 instead, only the far pair at 301 passes, and the
echo is published at 300 or 301, whichever lag reads stronger on the first
complete scan. Later scans keep that delay, and the pulse fit of the far slot
places the echo at the fraction +0.48 or -0.5 of it.

With the echo at 234.5, halfway between the last near lag and the first far
lag, the pair at 235 takes lag 234 of the near rank and lag 235 of the far
rank. It reads about -6.9 dB and passes, its near partner at -20 sees only
82 of the echo's chips, and the echo is published at 235 on every complete
scan. At FH945 the same happens at 491 with the lead lag 490 of
the far rank.

True-delay measurements
~~~~~~~~~~~~~~~~~~~~~~~

The published delays are measured on every scanned head for the channel
estimate. After the last rank of the chunk the unit asks one more TRACK
request per valid entry of ``far_paths``, in slot order, with ``lag_first``
the delay less ``FAR_HALF`` (6) and ``lags = FAR_LAGS`` (13), one block of
the correlator. The entries are taken as the head is accepted, so a
publication during the head's requests changes nothing. Their beats are
taken (``rsp_taken``) but do not enter the power test or the ranks.
``hfs_chest`` recognizes each request as a measurement block and averages
its lags into the far slot of that delay.

Frame delivery
~~~~~~~~~~~~~~

The scan runs on locked heads only, so the first heads of a lock are
estimated before anything is published, and an echo past ``L - m`` is then
carried by its circular image. ``hfs_acq`` therefore holds frame delivery
while ``settled`` is low, in the same way as for the frame-rate alias check.

``settled`` is high while ``scan_enable`` is clear. Otherwise ``clear``, a
head with ``scan_enable`` clear and a head with another mode or margin take it
low. It rises at once when the first complete scan after that publishes no
delay. When that scan publishes delays, it rises only once ``FAR_SETTLE`` (4)
later heads have been scanned. Such a head counts when it issues the
measurement request of its last published delay, or as it is accepted when
the list it finds is empty, so a later scan that publishes no delay does not
raise ``settled`` at once. A change of the list does not start the count
again. The next CIR pass then
finds every slot measured on four heads and sends the far taps, and so does
every head after it. One measurement of a -6 dB echo at 300 is only about
19 dB clean (see the channel estimation section), and a frame delivered on a
slot of one or two measurements carries that error in its channel estimate,
its PN removal and its noise variance, which costs it 3 to 4 dB of MER. At
FH420 with one echo past ``L - m``, the first locked head completes the scan,
the next four measure the delay and the sixth is the first delivered frame
(the seventh at FH945, where the scan takes two heads).

Cost and limits
~~~~~~~~~~~~~~~

A chunk costs two requests of 11 blocks (three at L = 255) and one block
per published delay. At FH945 the lead lag makes the far request of chunk 0
one block longer. The testbench counts the correlator's busy
cycles while a scan request is the oldest open one and measures at most
9,968 cycles per head at FH420 (``make test-echo_fh420_250``) and 13,725
at FH945 (``make test-echo_fh945_800``), against the 21,400 cycles that the
correlator budget gives the scan. The far rank reads samples up to ``t0 +
pre_len + 3L - m - 2``, about 1,730 symbols after the head at FH945, and the
third rank up to ``t0 + pre_len + 4L - m - 2``, about 1,080 at FH420, both
well inside the sample ring.

The scan sees paths from ``-m`` up to ``3L - m - 1`` at FH420 (744 symbols
with m = 20) and ``2L - m - 1`` at FH945 (1,001). A pre-echo earlier than
``-m`` is not
scanned, so it does not count for the long echo. It wraps to ``p + L`` in the
circular CIR, past the clean span, and ``hfs_chest`` warns about it there.
Two paths exactly L apart fall on one pair of partners and only the
stronger one is found. Two late paths closer than two lags form one run and
are published once. A path on a lag takes two near entries, so with more than
eight passing near pairs in a chunk the weakest are dropped, and an image of
a dropped path can be taken for a far path.

Test vectors
~~~~~~~~~~~~

The ``echo_*`` tests drive ``hfs_corr`` and ``hfs_acq_echo`` with generated
frames and a stand-in for ``hfs_acq`` that issues the tracking window, the
CIR and the scan of every head in the order above. Besides ``cfg.txt``,
``sym.txt``, ``corr_req.txt`` and ``corr_rsp.txt`` (checked by ``hfs_check
corr``), the run directory holds:

================= ==============================================================
file              record
================= ==============================================================
``echo_cfg.txt``  ``path_thr scan_enable``
``echo_head.txt`` ``head t0 level enable``, one per head, with the level the
                  scan uses and ``scan_enable``
``echo_out.txt``  ``head long_echo span_echo valid0 delay0 .. valid3 delay3``,
                  the published results as head ``head`` is announced, and once
                  more at the end of the run
================= ==============================================================

``hfs_check echo <dir>`` recomputes the scan requests and their beats from
the symbols and replays the rules above. The same beats also drive
``hfs_chest`` with the published delays, and its vectors (see the channel
estimation section) are checked by ``hfs_check chest``. The testbench itself
checks the result against the generator's channel. Where a late path is
published, the last head's taps must hold it at its true delay and none at
its image, with a gain against the main path tap within 15 dB of the
channel's ratio. For an echo between two lags (``+far_true``), every
result after the first complete scan must hold a far path within one lag of
the true delay, always at the same lag. Every case runs at 25 dB SNR with m =
20 and ``path_thr`` = 32:

===================== ======== ============================== ==========================
test                  mode     paths (delay:dB)               published
===================== ======== ============================== ==========================
``echo_fh420_250``    FH420    0:0, 250:-6                    late path 250, span
``echo_fh420_400``    FH420    0:0, 400:-6                    late path 400, span
``echo_fh945_800``    FH945    0:0, 800:-6, two antennas      late path 800, span
``echo_fh420_beyond`` FH420    0:0, 450:-6                    long echo
``echo_fh420_500``    FH420    0:0, 500:-6                    long echo (third rank)
``echo_fh420_strong`` FH420    0:0, 500:+3                    long echo only
``echo_fh420_spread`` FH420    -15:-3, 0:0, 410:-6            late path 410, span, long
``echo_fh420_span``   FH420    0:0, 170:-6                    span
``echo_fh420_clean``  FH420    0:0, 100:-6                    nothing
``echo_fh945_off``    FH945    0:0, 700:-6, scan off from     nothing at the end
                               head 5
``echo_fh420_half``   FH420    0:0, 300.5:-6                  late path 300 or 301 on
                                                              every complete scan, span
``echo_fh420_border`` FH420    0:0, 234.5:-6                  late path 235 on every
                                                              complete scan, span
``echo_fh945_border`` FH945    0:0, 490.5:-6, two antennas    late path 491 on every
                                                              complete scan, span
``echo_fh945_chunk``  FH945    0:0, 754.5:-6, two antennas    late path 754 or 755 on
                                                              every complete scan, span
===================== ======== ============================== ==========================

Ordering, timing and throughput
-------------------------------

One request is queued while another runs. Responses leave in request order
and, within a request, in ascending lag. A request is split into blocks of
24 lags (the last one may be shorter). A block starts when its newest sample
has been written into the ring, reads its samples in index order (one per
cycle, the writer taking one cycle per symbol) and then emits its beats on
consecutive cycles while the next block runs. A SEARCH, TRACK or CIR block
takes ``L + count - 1`` read cycles, a COARSE block ``D`` more, and every
block adds five cycles to set up and test its newest sample. Before the first
block of a TRACK, CIR or COARSE request the reference generator is advanced
by ``pre_len``, ``q`` or ``D`` chips, one chip per cycle.

A ring entry is written once per symbol and holds the symbol with the
off-time sample before it (64 bits per antenna). The half-symbol values
therefore cost no read or write cycle and never wait for a sample.

There is no backpressure on responses. The requester keeps its requests
ahead of the ring, which holds ``RING_DEPTH = 2048`` symbols per antenna: when
a block starts, its oldest sample must be no more than 2,016 symbols older
than the newest one written, otherwise ``overrun`` is set and the block runs
on whatever the ring holds.

At L = 511 the sliding search needs 539 cycles per 24 outputs, about 22.5
cycles per symbol or 44% of the 50.79 cycles a symbol lasts (23% at L = 255).
``busy`` is high while the sequencer works on a request, except while a block
waits for its newest sample, and the testbench measures the occupancy from
it.

``flush`` (a stream break or a restart in ``hfs_acq``) drops the queued
request and the block in progress. No beat of a dropped request leaves after
the cycle in which ``flush`` is high. The ring keeps being written.

Reset
-----

Reset empties the request queue and stops every block. The ring content is
not reset and is never used before it has been written, because a block waits
for its newest sample and the requester starts from symbols seen after reset.

Test vectors
------------

The testbench in ``dv/sync`` writes these files into its run directory. Every
file has one record per line of whitespace-separated decimal integers, after
a first line starting with ``#`` that names the fields.

``cfg.txt`` holds one record with the configuration in force:
``degree pre_len post_len pn_taps pn_base margin antennas``.

``sym.txt`` holds one record per symbol delivered to the unit:
``idx brk re0 im0`` and, with two antennas, ``re1 im1``, followed by the
off-time sample ``x(idx - 1/2)`` as ``hre0 him0`` and, with two antennas,
``hre1 him1``. ``idx`` is the unsigned 32-bit symbol index.

``corr_req.txt`` holds one record per accepted request:
``seq pass first lag_first lags delay state frame flushed``, where ``seq``
counts requests from 0, ``pass`` is 0 (COARSE), 1 (SEARCH), 2 (TRACK) or 3
(CIR), ``first`` is unsigned, ``lag_first`` signed and ``state`` the 9-bit
LFSR state the request carried (``req.state``, which ``hfs_acq`` reads from
the phase table). ``flushed`` is 1 when a flush dropped the request before
its last beat, and such a request has only a prefix of its beats in
``corr_rsp.txt``, possibly ending inside a block.

``corr_rsp.txt`` holds one record per response beat:
``seq pass lag frame last energy re0 im0`` and, with two antennas,
``re1 im1``, followed by ``half`` as ``hre0 him0`` and, with two antennas,
``hre1 him1``. ``seq`` is the number of the request the beat belongs to, and
the values are the signed 24-bit components.

A checker recomputes every beat from ``cfg.txt``, ``sym.txt`` and
``corr_req.txt`` and compares it with ``corr_rsp.txt``. It is run as
``hfs_check corr <dir>``. The half-symbol columns are compared wherever both
files carry them. A run that records them in one file only fails, and a run
that records them in neither says so in its log.
