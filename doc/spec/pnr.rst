PN removal (hfs_pnr)
====================

``hfs_pnr`` makes the stored body of a frame cyclic, so that one 3,780-point
FFT sees the channel as a product. It runs on one antenna's frame store per
job. At the body end it regenerates the chips of head k+1, convolves them with
head k+1's sparse CIR and subtracts the result. At the body start it does the
same with head k's chips and CIR, and in the same pass adds what the channel
spilled past the body end onto the body start and what it spilled before the
body start onto the body end. Four lanes work on four consecutive rows at a
time.

Ports
-----

===================== ===== =========================================================
port                  dir   meaning
===================== ===== =========================================================
``clk``, ``rst_n``    in    core clock, asynchronous active-low reset
``cfg``               in    ``hfs_acq_cfg_t`` of the frame snapshot (``pn_taps``)
``req_valid``         in    job request
``req_ready``         out   request accepted when both are high
``req``               in    ``REQ_T`` (``hfs_pnr_req_t``)
``rsp_valid``         out   one-cycle completion pulse
``rsp``               out   ``RSP_T`` (``hfs_pnr_rsp_t``): frame and antenna of the job
``mem``               out   ``hfs_mem_req_t``, the frame store port
``mem_rdata``         in    read data, ``JOB_RD_LAT`` = 2 cycles after the request
``tap_rd_valid``      out   tap read request
``tap_rd``            out   ``hfs_tap_rd_t``: head (``next``), antenna, index
``tap_rd_data``       in    ``hfs_tap_t``, ``TAP_RD_LAT`` = 2 cycles after the request
``tbl_rd``            out   ``hfs_tbl_rd_t``, phase-table index
``tbl_rsp``           in    ``hfs_tbl_rsp_t``, ``TBL_RD_LAT`` = 1 cycle after the index
``busy``              out   a job is running
===================== ===== =========================================================

The request is taken when ``req_valid`` and ``req_ready`` are both high and
``req_ready`` is high only while the unit is idle. The job reads and writes
its store from the cycle after acceptance up to the cycle before
``rsp_valid``. The fields of ``rsp`` change only in the cycle
of ``rsp_valid`` and hold until the next response, so a consumer may sample
them late.

Store layout and notation
-------------------------

Store row r holds the symbol ``t0_k + G - m + r``, where
``G = pre_len + L + post_len``, ``L = 2^degree - 1`` (255 for degree 8 and
511 for any other value, as in the generator) and ``m = margin`` of the
request. The body is rows m to m + 3,779, and head k+1 starts at row
``E = 3780 + m``. The tap port returns head k's taps against ``t0_k`` and head
k+1's taps already re-indexed to head k's boundary, so E holds whatever
boundary move the next head made. A word is ``{im[31:16], re[15:0]}``.

For head h (k or k+1) with phase-table state ``sigma_h``, the chip of index j
(0 to G - 1) is ``s_h(j) = 1 - 2 b_h(j)``, where ``b_h(j)`` is bit j of the
head-chip generator ``hfs_chipgen`` started with ``init_state = sigma_h``,
``pn_taps`` and the degree, as in the leaves section. Bit 0 is sent as +1,
as in the correlator.

``rnd(v, 2) = (v + 2) >>> 2`` rounds half up and ``sat16`` clips to
-32,768 and 32,767, per part.

Operation
---------

A job runs these steps in order:

1. It reads the states of ``phase_next`` and then ``phase_this`` from the
   phase-table port. Each index is held for ``TBL_RD_LAT + 1`` cycles and
   the state is taken in the last of them.
2. It reads the taps of head k+1 and then of head k (indices 0 to
   ``CFG.cir_taps - 1``) and sets the reach

   ::

     P = max over both heads of p_t
     R = min(max(L, m + P), STORE_ROWS - 3780)

   where ``STORE_ROWS - 3780 = 1379``. It also notes, per head, the last index
   whose tap has a nonzero position or value.
3. It generates head k+1's G chips into its chip buffer, alongside step 2,
   and head k's into a second buffer while the end pass runs.
4. End pass, rows ``r = 3779`` to ``3780 + R - 1`` (R + 1 rows): with every
   tap t of head k+1 (index 0 to ``CFG.cir_taps - 1``, position ``p_t``,
   value ``v_t``),

   ::

     acc(r) = sum over t with 0 <= r - E - p_t < G of s_(k+1)(r - E - p_t) v_t
     y(r)  <- sat16(y(r) - rnd(acc(r), 2))

5. Start pass, rows ``r = 0`` to ``R - 1``: with head k's taps and the
   partner row ``p = r + 3780`` as the end pass left it,

   ::

     acc(r) = sum over t with 0 <= r + G - m - p_t < G of s_k(r + G - m - p_t) v_t
     u      = sat16(y(r) + y(p) - rnd(acc(r), 2))

   u is written to row r when ``r >= m`` and to row p when ``r < m``.

``acc`` is exact in 24 bits. Tap indices at or past the head's tap count read
as position 0 and value 0 and add nothing, and so does every tap past the
last nonzero one, which the passes skip. Rows 0 to m - 1 and rows from
``3780 + m`` up are left holding intermediate values, and rows from
``3780 + R`` up are not touched.

With every tap inside the lag range, P is at most ``L - m`` and R is L. A
tap past ``L - m`` comes from the far slots of the channel estimate (an echo
inside the guard, see the channel estimation section) and lengthens both
passes to cover it. For example, at FH420 with m = 20 and an echo at 300.2,
whose fitted pulse reaches lag 306, R is 326. The store holds every row that an echo at G can reach with any
margin up to ``pre_len + post_len`` (434 at FH945), so the clip to
``STORE_ROWS - 3780`` only matters for a tap past G. The register block
accepts margins up to 54, so at FH945 with m = 54 and an echo at 945, R is
999 and the passes reach row 4,778.

Why this is the cyclic body
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A tap of head k at position p puts chip j of head k into row ``j + p - G +
m``, which lies below ``m + P <= R``, so the start pass clears head k from
every row it reaches. Head k+1's taps reach from row ``E - m - 1 = 3779`` (a
pre-echo at -m after a move of -1) upward, and the end pass clears head k+1
from there to the last row the body's spill reaches, ``3780 + m + P - 1``.
What is left outside the body is the spill of the body itself: before the body start (rows 0 to m - 1, pre-echoes) and after the
body end (rows ``3780 + m`` up, post-echoes). Adding each spill row to the
row 3,780 away folds the linear convolution into the cyclic one. For
example, at FH420 with m = 20, a -6 dB pre-echo at -20 puts the first body
symbol into row 0, and row 0 is added onto row 3,780, the last body row but
19, where the cyclic convolution wants it.

Throughput
----------

The passes work on blocks of four consecutive rows, one lane per row, and the
last block of a pass has fewer active lanes. The head's taps up to its last
nonzero one (n of them, at most ``N = CFG.cir_taps``) are streamed through
all four lanes, one tap per cycle, and the blocks follow each other without a
gap. While block b takes its taps, the store port reads block b's rows (and
in the start pass its partner rows) and writes the results of block b-1,
which was rounded and finished at the start of the period. A block period is
therefore n cycles, but never less than the port needs, which is 8 cycles in
the end pass and 12 in the start pass. A pass of B blocks takes
``B max(n, 8)`` or ``B max(n, 12)`` cycles plus 11 or 15 cycles for its last
block. The table reads, the ``2 N + 3`` tap reads for the reach and head
k+1's chips (G cycles) run side by side before the end pass, and head k's
chips are generated during the end pass.

================================================ ======== ========== ================
case (``make`` target)                           mode     cycles     budget
================================================ ======== ========== ================
3 taps (``test-pnr_fh420``)                      FH420    1,733      16,000
3 taps, echo at 300                              FH420    2,061      16,000
64 taps (``test-pnr_fh420_full``)                FH420    8,645      16,000
64 taps, echo at 300                             FH420    10,757     16,000
3 taps (``test-pnr_fh945``)                      FH945    3,538      33,000
3 taps, echo at 800                              FH945    5,086      33,000
64 taps (``test-pnr_fh945_full``)                FH945    17,362     33,000
64 taps, echo at 800                             FH945    27,282     33,000
3 taps, echo at 945, m = 40                      FH945    5,918      33,000
(``test-pnr_fh945_guard``)
64 taps, echo at 945, m = 40                     FH945    32,594     33,000
(``test-pnr_fh945_guard_full``)
64 taps, echo at 420, m = 63                     FH420    15,941     16,000
(``test-pnr_fh420_margin63``)
64 taps, echo at 945, m = 54                     FH945    32,978     33,000
(``test-pnr_fh945_margin54``)
64 taps, echo at 420, m = 165                    FH420    19,269     16,000
(``test-pnr_fh420_worst``)
64 taps, echo at 945, m = 76                     FH945    33,746     33,000
(``test-pnr_fh945_worst``)
================================================ ======== ========== ================

With a full tap list and an echo at G, each pass covers ``G + m`` rows (one
more in the end pass) in blocks of 64 cycles, so every four symbols of margin
add one block to each pass. The largest margins whose job fits the budget are
63 at FH420 and 54 at FH945, and one more symbol adds a block and crosses it
(16,005 and 33,042 cycles by the block count), so the register block
accepts margins up to 54 (see the margin bound in the register block
specification). The last two cases keep the settings that were accepted
before that bound, 165 at FH420 and 76 at FH945 (the largest margin at which
the long-echo scan still publishes an echo at G). Both exceed the budget, and
they stay in the tests to show it.

Reset
-----

A reset ends the job at once: no response follows, the store is left partly
processed, and the unit takes a request in the first cycle after the reset.

Test vectors
------------

The ``pnr_*`` testbenches write four files in their run directory, each with
one record per line of whitespace-separated decimal integers after a first
line starting with ``#`` that names the fields.

``pnr_job.txt``, one record per job: ``seq frame antenna degree pre post
margin pn_taps state_this state_next cir_taps``. The states are those the
phase-table port returned.

``pnr_taps.txt``, one record per tap the port returned, for indices 0 to
``cir_taps - 1`` of both heads: ``seq next index pos re im``.

``pnr_store_in.txt`` and ``pnr_store_out.txt``, one record per row before and
after the job, from row 0 up to at least row ``3780 + R - 1`` (the unit
testbenches record every row of the store): ``seq row re im``.

The checker recomputes the store after every job and compares every row. It
is run as ``hfs_check pnr <dir>``.
