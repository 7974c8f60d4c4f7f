AGC gain word
-------------

Each antenna has its own 12-bit gain word ``agc_gain``, driven from a flop
in the ADC clock domain and held for at least one block of 256 samples
between changes. The tuner must apply it as a voltage gain that is linear in
dB:

``gain_dB = (agc_gain - 2048) / 64``

so one step is 1/64 dB (0.015625 dB), code 2048 is the tuner's nominal gain
(0 dB), and the range runs from -32 dB (code 0) to +31.984 dB (code 4095).
For example, code 768 asks for 20 dB less than nominal and code 3328 for 20
dB more.

=============== ======= =========================================================
case            code    note
=============== ======= =========================================================
ADC reset       2048    held until the first configuration word arrives
AGC disabled    INIT    ``agc_init`` from the configuration, every cycle
AGC enabled     loop    starts from the word in force when the loop is enabled
=============== ======= =========================================================

The loop measures the mean of ``I^2 + Q^2`` after DC removal over each block
of 256 samples and compares it with the target in the log domain. The target
``agc_target`` is given in units of 128 LSB^2, so the mean power on target is
``128 * agc_target``. For example, ``agc_target = 4096`` puts the RMS of each
component at 512 LSB, 12 dB below the ADC full scale of 2048. The measured
power, in the same units and saturated at 65,535, is reported in the
front-end status.

The loop acquires with steps of ``1 / 2^agc_attack_shift`` of the measured
error until the error is below 0.75 dB, settles for 16 blocks with steps of
``1 / 2^agc_settle_shift``, and then tracks with one such step per 16 blocks
taken from their mean error. It acquires again only after an error of 3 dB
or more, so the gain word stays steady within a frame. With attack 1 and settle
3, a level step of 20 dB in either direction brings the gain word within 32
codes (0.5 dB) of the code that puts the mean power on target within 16
blocks (4,096 samples, 135 us at 30.4 MS/s), ADC clipping included. With
attack 0 it takes 8 blocks (67 us). While tracking, the gain word changes at
most once per 16 blocks (4,096 samples), so the tuner sees a few changes per
frame. A level change smaller than 3 dB is then followed with a time
constant of about 128 blocks (1.1 ms) with settle 3, and twice that with
settle 4, so a flat fade faster than that is left to the equalizer. The loop assumes that the tuner applies a new gain word within one
block.
