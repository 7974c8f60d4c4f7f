FFT (hfs_fft)
=============

``hfs_fft`` computes the forward 3,780-point DFT of a buffer in place, one
point per cycle. We split N = 3780 into six radix passes (4, 3, 3, 3, 5, 7)
and run them as a self-sorting (Stockham) decimation in time. Every pass reads
all N words of one buffer and writes all N words of the other, so two
single-port macros see exactly one access each per cycle. Passes 1, 3 and 5
read the operand buffer and write the scratch buffer, passes 2, 4 and 6 go
the other way, and the last pass leaves the transform in the operand buffer
in natural order.

Data are 16-bit block floating point with one exponent per transform. Before
each pass we know how much headroom the previous pass left, so we choose the
pass's output shift such that it can never overflow. The shifts add up to the
exponent returned in the response. The same core serves the frame body and
the channel response, and the arithmetic does not depend on ``kind``.

Interface
---------

===================== ====== ================= ===================================================
port                  dir    type              meaning
===================== ====== ================= ===================================================
``clk``, ``rst_n``    in     logic             core clock, asynchronous active-low reset
``req_valid``         in     logic             job request
``req_ready``         out    logic             high while idle
``req``               in     ``REQ_T``         ``hfs_fft_req_t`` by default
``rsp_valid``         out    logic             one-cycle completion pulse
``rsp``               out    ``RSP_T``         ``hfs_fft_rsp_t`` by default
``operand_req``       out    ``hfs_mem_req_t`` operand buffer port
``operand_rdata``     in     ``[31:0]``        operand read data, ``JOB_RD_LAT`` cycles after
``scratch_req``       out    ``hfs_mem_req_t`` scratch buffer port
``scratch_rdata``     in     ``[31:0]``        scratch read data, ``JOB_RD_LAT`` cycles after
===================== ====== ================= ===================================================

A buffer word holds one complex value as ``{im[31:16], re[15:0]}``, both
parts two's complement. Only addresses 0 to 3,779 are used. The input lies
in natural order in the operand buffer when the request is accepted, and the
operand buffer holds the transform in natural order when ``rsp_valid`` is
asserted. The scratch buffer holds no state between jobs.

=============== ======================================================================
request field   meaning
=============== ======================================================================
``kind``        body or channel transform, carried for the scheduler only
``frame``       frame index, returned in the response
``antenna``     antenna, returned in the response
``headroom``    H (0 to 15), which states that every input part lies in [-2^(15-H), 2^(15-H)), or 0 when unknown
=============== ======================================================================

The response returns ``frame`` and ``antenna`` of the request and the block
exponent E (8 bits, signed). A request that breaks its ``headroom`` claim
gives undefined output.

``req_ready`` is high only in the idle state, so a request presented during a
transform waits, and it must stay stable while it waits. ``rsp_valid`` is
asserted in the cycle after the last write request of pass 6, so the operand
buffer may be read in that cycle. The unit is already idle in that cycle, and
a request presented then is accepted at once, which gives back-to-back
transforms. Between jobs both buffer ports are quiet (``en`` low). The
headroom measurement of the previous job is still in flight when such a
request is accepted, and it is discarded, so a job's result never depends on
the job before it.

Reset
-----

``rst_n`` clears all control state at once. A transform in progress is
abandoned without a response, and both buffer ports, ``req_ready`` and
``rsp_valid`` are low from the first cycle of reset. ``req_ready`` stays low
in the first cycle after ``rst_n`` is released and rises at the clock edge
that ends it, so a request presented in that first cycle is accepted one
cycle later. The buffer contents are then undefined, and the scheduler must
reload the operand before the next request.

Arithmetic
----------

Notation
~~~~~~~~

All values are integers. ``R(v, n)`` is rounding half up by n bits,
``floor((v + 2^(n-1)) / 2^n)`` for n >= 1 (an arithmetic shift), and
``v * 2^(-n)`` for n <= 0. Complex values are rounded part by part. Every
sum and product is exact, and the only rounding points are those written as
``R``. No intermediate value overflows the widths in the RTL, and no value
is ever saturated (the scaling rule below guarantees this).

Passes and index mapping
~~~~~~~~~~~~~~~~~~~~~~~~

Pass t has radix p, stride s and growth allowance g as follows.

====== ====== ====== ======= ============================
pass   p      s      N/p     g (smallest with p < 2^g)
====== ====== ====== ======= ============================
1      4      945    945     3
2      3      315    1,260   2
3      3      105    1,260   2
4      3      35     1,260   2
5      5      7      756     3
6      7      1      540     3
====== ====== ====== ======= ============================

The stride is the product of the radices of the later passes. Pass t runs
N/p butterflies, b = 0 to N/p - 1. With ``j = b mod s`` and
``q = floor(b / s)``, butterfly b reads and writes:

* input l (l = 0 to p - 1): word ``j + s*(p*q + l)`` of the source buffer,
  multiplied by the twiddle of exponent ``e = l*q*s`` (always below N);
* output k (k = 0 to p - 1): word ``b + k*N/p`` of the destination buffer.

In pass 1 q is always 0, so every twiddle is 1. The RTL counts b and l (or k)
with mixed-radix counters in the order given here, b outermost and one
address per cycle, but the result does not depend on the order.

Twiddles
~~~~~~~~

The table holds T_c[i] = nearest integer to 65536 cos(2 pi i / 3780) and
T_s[i] = nearest integer to 65536 sin(2 pi i / 3780), for i = 0 to 944, each
18 bits signed (16 fraction bits, so T_c[0] = 65536). No entry is within
10^-4 of a rounding tie. For an exponent e, the quadrant is
``d = floor(e / 945)`` and ``r = e - 945*d``, and the twiddle
W = w_r + j w_i, which approximates 65536 exp(-2 pi j e / 3780), is

===== ========== ==========
d     w_r        w_i
===== ========== ==========
0     T_c[r]     -T_s[r]
1     -T_s[r]    -T_c[r]
2     -T_c[r]    T_s[r]
3     T_s[r]     T_c[r]
===== ========== ==========

Input a word with parts (a_r, a_i) becomes the kernel input u with two
fraction bits:

* ``u_r = R(a_r*w_r - a_i*w_i, 14)``
* ``u_i = R(a_r*w_i + a_i*w_r, 14)``

For e = 0 this is exactly 4a.

Kernels
~~~~~~~

Each kernel maps u_0 to u_(p-1) (two fraction bits) to Y_0 to Y_(p-1) with
four fraction bits. Two kinds of constant product are used, each rounded by
14 bits from the product of a two-fraction-bit value and an 18-bit constant
c with 16 fraction bits:

* ``M(c, v)``, the real product: parts ``R(c*v_r, 14)`` and ``R(c*v_i, 14)``;
* ``J(c, v)``, which stands for -j c v: real part ``R(c*v_i, 14)`` and
  imaginary part ``R(-c*v_r, 14)``.

``4v`` marks a value moved to four fraction bits without rounding, and
``j v`` is ``(-v_i, v_r)``. The constants are exact integers:

========= =========== =========================================
constant  value       definition (u = 2 pi / p)
========= =========== =========================================
C3_1      -32768      -1/2
C3_2      56756       sin(2 pi / 3)
C5_1      -16384      -1/4
C5_2      36636       (cos u - cos 2u) / 2
C5_3      38521       sin 2u
C5_4      -100850     -(sin u + sin 2u)
C5_5      23807       sin u - sin 2u
C7_1      -10923      (cos u + cos 2u + cos 3u) / 3
C7_2      51784       (2 cos u - cos 2u - cos 3u) / 3
C7_3      3660        (cos u - 2 cos 2u + cos 3u) / 3
C7_4      48123       (cos u + cos 2u - 2 cos 3u) / 3
C7_5      28899       (sin u + sin 2u - sin 3u) / 3
C7_6      22339       (2 sin u - sin 2u + sin 3u) / 3
C7_7      -34994      (sin u - 2 sin 2u - sin 3u) / 3
C7_8      57334       (sin u + sin 2u + 2 sin 3u) / 3
========= =========== =========================================

Each constant is the nearest integer to 65536 times its definition.

Radix 4 (no products):

* t0 = u0 + u2, t1 = u0 - u2, t2 = u1 + u3, t3 = u1 - u3
* Y0 = 4(t0 + t2), Y1 = 4(t1 - j t3), Y2 = 4(t0 - t2), Y3 = 4(t1 + j t3)

Radix 3:

* t1 = u1 + u2, t2 = u1 - u2
* Y0 = 4(u0 + t1)
* s1 = 4u0 + M(C3_1, t1), m2 = J(C3_2, t2)
* Y1 = s1 + m2, Y2 = s1 - m2

Radix 5:

* s1 = u1 + u4, s2 = u1 - u4, s3 = u2 + u3, s4 = u2 - u3
* s5 = s1 + s3, s6 = s1 - s3, s7 = s2 + s4
* Y0 = 4(u0 + s5)
* m1 = M(C5_1, s5), m2 = M(C5_2, s6), m3 = J(C5_3, s7), m4 = J(C5_4, s4),
  m5 = J(C5_5, s2)
* s8 = 4u0 + m1, s9 = s8 + m2, s10 = s8 - m2, s11 = m3 + m4, s12 = m3 + m5
* Y1 = s9 + s12, Y2 = s10 + s11, Y3 = s10 - s11, Y4 = s9 - s12

Radix 7:

* s1 = u1 + u6, s2 = u1 - u6, s3 = u4 + u3, s4 = u4 - u3, s5 = u2 + u5,
  s6 = u2 - u5
* s7 = s1 + s3, s8 = s7 + s5, s10 = s1 - s3, s11 = s3 - s5, s12 = s5 - s1
* s13 = s2 + s4, s14 = s13 + s6, s15 = s2 - s4, s16 = s4 - s6, s17 = s6 - s2
* Y0 = 4(u0 + s8)
* m1 = M(C7_1, s8), m2 = M(C7_2, s10), m3 = M(C7_3, s11), m4 = M(C7_4, s12)
* m5 = J(C7_5, s14), m6 = J(C7_6, s15), m7 = J(C7_7, s16), m8 = J(C7_8, s17)
* s18 = 4u0 + m1
* s19 = s18 + m2 + m3, s20 = s18 - m2 - m4, s21 = s18 - m3 + m4
* s22 = m5 + m6 + m7, s23 = m5 - m6 - m8, s24 = m5 - m7 + m8
* Y1 = s19 + s22, Y6 = s19 - s22, Y2 = s20 + s23, Y5 = s20 - s23,
  Y3 = s21 - s24, Y4 = s21 + s24

Scaling and exponent
~~~~~~~~~~~~~~~~~~~~

Pass t writes ``z_k = R(Y_k, g + 4 - h)`` as its output word, where g is the
pass's growth allowance and h the headroom left by the previous pass. The
shift runs from -9 (a left shift) to 8.

The headroom of a pass is measured on the N words that it writes. For each
word with parts (z_r, z_i) let ``v = max(|z_r|, |z_i|) + floor(min(|z_r|,
|z_i|) / 2)``, an upper bound of the magnitude. With ``o`` the bitwise OR of
all N values v, the headroom is ``h = 15 - bitlength(o)``, where bitlength
is the position of the highest set bit plus one (and 0 for o = 0). It lies
between -1 and 15. Before pass 1 the headroom is ``h = H - 1``, H being the
request's ``headroom`` field.

The exponent is the sum over the six passes of ``g - h``, h being the
headroom used by that pass. The result words Z[k] of the operand buffer then
satisfy X[k] = 2^E Z[k] up to the rounding error, where X[k] is the sum over
n of x[n] exp(-2 pi j k n / 3780) and x[n] are the input words as integers.
E lies between -74 and 21.

The rule cannot overflow. A word whose bound v is below 2^(15-h) has a
magnitude below 2^(15-h), the twiddle keeps the magnitude, a butterfly's
output is at most p times its largest input, and ``p / 2^g`` is at most 7/8, which leaves room for the
rounding errors. The RTL asserts that every z fits 16 bits.

Input scaling for a 12-bit source
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A 12-bit value is placed sign-extended and shifted left by 4 (value times 16)
with ``headroom`` 0. Placing it shifted by 3 with ``headroom`` 1 gives the
same output words and an exponent smaller by one.

The first pass cannot see the input, so it trusts ``headroom``. Every bit of
input range that stays unused and undeclared costs about 6 dB of SQNR. A
channel buffer whose parts all lie within -8,192 to 8,191, for example,
should be requested with ``headroom`` 2.

Timing
------

Each pass issues one read per cycle for N cycles. Its writes follow, one per
cycle, after the pipeline latency of the pass, and the next pass starts when
the last write and the headroom measurement of the current pass are done. A
transform takes 22,818 cycles from the accepting cycle to ``rsp_valid``,
which is 3,780 per pass and 138 for the pipeline fill and the pass changes.
The count does not depend on the data.

Test vectors
------------

The testbench writes two text files in its run directory. Every record is one
line of whitespace-separated decimal integers, and the first line starts
with ``#`` and names the fields.

``fft_vectors.txt`` holds one record per point of every completed job:

=========== =========================================================
field       meaning
=========== =========================================================
job         job number, from 0 in order of completion
kind        0 body, 1 channel
headroom    the request's H
point       n for the input and k for the output, 0 to 3,779
in_re       real part of input word n
in_im       imaginary part of input word n
out_re      real part of result word k = point
out_im      imaginary part of result word k = point
exponent    the response's E
=========== =========================================================

``fft_jobs.txt`` holds one record per completed job with the fields
``job kind headroom exponent cycles stimulus param``. Here cycles counts from
the accepting cycle to ``rsp_valid``, and stimulus and param name the input
pattern for the NumPy check (for example 2 and 1234 for an impulse at point
1,234). A job abandoned by reset appears in neither file.

With ``+bittrue`` the testbench also calls ``hfs_dpi_fft_job`` over DPI with
the operand buffer and the headroom when a job is accepted, and at the
response compares every point and the exponent with the model's, stopping at
the first wrong point. The top-level FFT probe writes the same two files, and
``hfs_check fft`` recomputes ``out_re``, ``out_im`` and ``exponent`` from them
after the run.

Verification
------------

The unit has a testbench of its own (``tb_hfs_fft``) with behavioural buffers
that answer reads after two cycles and return noise when no read was
issued. Expected values come from numpy.fft, from closed forms and from the
reference model's bit-true transform, called over DPI, never from the design.

=================== ===================================================================
test                what it shows
=================== ===================================================================
``fft_sqnr``        27 transforms (17 full-scale random 12-bit, impulses, tones, small,
                    sparse, corner and alternating inputs) against numpy.fft, each at
                    62 dB or better, and the cycle count
``fft_bittrue``     the same transforms, every point and exponent compared with the
                    reference model in the run (``+bittrue``)
``fft_job``         back-to-back requests (among them a quiet input accepted right after
                    a full-scale tone), requests held while busy, nine resets in
                    mid-transform, every completed job bit-exact against the model in
                    the run and checked by NumPy after it
``fft_model_numpy`` the reference model's bit-true transform against numpy.fft
=================== ===================================================================

The lowest SQNR of a full-scale random 12-bit transform in ``fft_sqnr`` is
66.4 dB against the 62 dB target, and a transform takes 22,818 cycles. The
testbench takes its stimulus seed from ``+seed``, and a sweep of seeds 1 to
30 run by hand (510 random transforms) gave 65.5 dB at the lowest.
