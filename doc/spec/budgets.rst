Budgets
=======

Numerical loss
--------------

The requirements allow the equalized carriers to lose at most 0.25 dB of MER
against the double-precision model at 25 dB SNR. A loss of 0.25 dB at 25 dB
means the fixed-point noise of the whole chain must stay about 37 dB below the
signal (10 log10(10^(25/10) / (10^(0.025) - 1)) is about 37.3 dB). We split
that noise power among the units as below. Shares add as powers, and the
shares in the table sum to about 38.6 dB below the signal, which leaves about
1.3 dB of margin on the 37.3 dB allowance.

============================ ================ ======================================
unit                         noise below sig  main contributors
============================ ================ ======================================
front end (DC, AGC, IQ)      at least 50 dB   12-bit ADC word, DC and IQ rounding
resampler and matched filter at least 45 dB   folded noise, Farrow, filter rounding
channel estimate (CIR)       at least 42 dB   correlation noise, tap quantization
FFT (two transforms)         at least 62 dB   block floating point, 18-bit twiddles
equalizer                    at least 45 dB   reciprocal, exponent alignment
============================ ================ ======================================

Noise that reaches the ADC white over its whole band must not fold into the
signal band when the resampler goes down to 15.12 MS/s. The cubic Farrow on
its own would fold it in 1.65 dB stronger than the in-band noise, a loss that
the double-precision model does not have, so the resampler filters it out
first (see its anti-alias filter), and the fold is then under 0.01 dB.

The channel estimate share is dominated by the estimation noise that the
double-precision model also has. The fixed-point part of it (rounding of the
taps and of the averaging) is what the share bounds. Each unit section states
how its share is reached, and the unit tests measure it where a test exists.

Acquisition time
----------------

The requirements ask for the first valid frame within 12 frames of reset. The
stages take, with one averaging frame per coarse stage and one confirmation:

======================================= ==========
stage                                   frames
======================================= ==========
AGC settle                              0.2
coarse stage, D = 10                    2
coarse stage, D = 50                    2
code search                             1
head-phase identification (rotating)    1
confirm                                 1
head k+1 and frame processing           1.6
total                                   8.8
======================================= ==========

A coarse stage needs two frames because its peak is known only when its
frame-length window closes, and the correction applies a fixed offset after
that. A failed phase identification costs two to three frames more, which
still fits the 12-frame limit.

Correlator occupancy
--------------------

During acquisition the sliding search takes one full correlation per symbol,
about 12 cycles at L = 255 and 22 cycles at L = 511 of the 50.79 cycles per
symbol, which is 23% and 44% of the correlator. Locked, the correlator serves
the tracking window (about 1,700 cycles at FH420 and 3,200 at FH945) and the
circular CIR (2,800 and 11,200) per frame and antenna.

Frame processing
----------------

Per frame in the large build at FH420 (FH945 in parentheses), in core cycles:
PN removal about 16,000 (33,000) per antenna job, channel loads 8,000, four FFTs 90,800 and
the equalizer 3,800. Frame processing therefore takes about 56% of the
213,333-cycle frame. PN removal with every tap slot in use takes 10,757
(27,282) cycles per antenna with an echo at 300 (800), as listed in the PN
removal section.

On the running chain we count, for every shared resource, the cycles it is
busy between one locked head and the next: the correlator, the FFT, the job
units and the port of every RAM. ``make test-top_occupancy_fh945`` does this
on the large build at FH945 (frames of 240,000 cycles) with a -6 dB echo at
800, both antennas, 64 retained taps and the long-echo scan on, over 8 frame
windows (seed 262). Every resource must stay within 213,333 cycles per frame.

================================== ================ ==============
resource                           busiest window   mean
================================== ================ ==============
FFT                                91,268           79,859
FFT scratch port                   90,720           79,380
frame store port (each)            31,508           13,521 to 17,460
correlator sample ring port (each) 30,836           30,691
channel buffer port (each)         30,254           26,469
correlator                         28,011           27,808
PN removal                         10,170           8,124
output buffer port                 7,560            6,615
equalizer                          3,824            3,346
CIR average port (each)            3,585            3,453
tap store read port                2,736            1,859
================================== ================ ==============

The FFT is the busiest shared resource at 43% of the budget. PN removal is
short here because the channel estimate keeps few nonzero taps on this
channel, so its blocks run at the port's pace. The three reader tables of the
register block (phase states for acquisition and for PN removal, and the slip
index) are read only when their index changes or after a rebuild, so their
reads are counted in the verdict like any other shared resource.
