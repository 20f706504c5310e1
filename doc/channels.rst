..
   =============================================================================
   channels.rst : channel profiles and TI-ADC model
   =============================================================================

Channel Profiles and ADC Model
==============================

1. Signal Chain
---------------

The testbench drives the lane from a C model of the transmitter, the optical
channel, the phase interpolator and the 32-slice time-interleaved ADC
(``dv/model/dm_chan.c``). The channel is evaluated in continuous time, so the
ADC model can return a sample at any phase the lane commands. Each sample is
the sum of the transmitted levels weighted by the pulse response at the
sampling instant, plus white Gaussian noise, followed by the slice gain and
offset and an 8-bit quantizer.

The pulse response is a one-UI NRZ pulse through a Gaussian low-pass filter
and one real pole. Its peak is placed at ``t = 0``, so pi code 0 with no
offset samples every symbol at the peak of its own pulse. The levels are
AC-coupled (their mean is removed), and level compression and asymmetry
appear as unequal level spacing.

2. Transmitter
--------------

Data comes from a PRBS31 generator (x^31 + x^28 + 1, not inverted) or from a
seeded random source. Symbol ``n`` takes stream bits ``2n`` and ``2n+1``, and
the first stream bit is the first bit the PRBS31 checker sees (``tdata`` bit
0). The PRBS31 state is seeded from the channel seed and is never zero.

The mapping from the two data bits to the level index is given below.

========  ========  ===========  =====
MSB       LSB       Level index  Level
========  ========  ===========  =====
0         0         0            -3
0         1         1            -1
1         1         2            +1
1         0         3            +3
========  ========  ===========  =====

When the precoder is on, the level index ``g[n]`` is replaced by
``p[n] = (g[n] - p[n-1]) mod 4`` with ``p[-1] = 0``. The receiver undoes it
with ``g[n] = (p[n] + p[n-1]) mod 4``.

3. Profiles
-----------

Three profiles are used for verification, and a fourth (``ideal``) has no
ISI, compression, noise or jitter, so every sample is exactly
``32 x {-3, -1, +1, +3}``. The parameters of the verification profiles are
listed below. Levels are shown as sent, after AC coupling, in level units.

===========================  ============  ============  ============
Parameter                    short (0)     long (1)      jittery (2)
===========================  ============  ============  ============
Default seed                 0x5a17c0de    0x10e6c4a1    0x717e7e11
Gaussian -3 dB bandwidth     0.45 baud     0.27 baud     0.38 baud
Pole time constant           0.10 UI       0.50 UI       0.20 UI
Level -3                     -2.970        -2.940        -2.980
Level -1                     -0.930        -0.870        -0.880
Level +1                     +0.990        +0.990        +1.020
Level +3                     +2.910        +2.820        +2.840
Sampled pulse h(-1)          0.052         0.170         0.092
Sampled pulse h(0)           0.893         0.566         0.794
Sampled pulse h(+1)          0.056         0.223         0.113
Sampled pulse h(+2)          0.000         0.033         0.001
Random jitter                0.010 UI rms  0.010 UI rms  0.025 UI rms
Sinusoidal jitter amplitude  0.020 UI      0.020 UI      0.060 UI
Sinusoidal jitter frequency  1e-5 baud     1e-5 baud     2e-5 baud
Default SNR                  26.0 dB       33.0 dB       28.0 dB
SNR for BER 1e-4             19.4 dB       27.2 dB       21.7 dB
ADC gain                     36 LSB/level  38 LSB/level  36 LSB/level
===========================  ============  ============  ============

SNR is the mean square of the transmitted levels over the noise variance, both
taken at the ADC input in level units. The noise is added after the channel,
so the FFE enhances it. The SNR for BER 1e-4 is the point where the
double-precision model (designed FFE at cursor 8, slicer, precoder off, pi
code 0) gives a bit error ratio of 1e-4. The precoder roughly doubles that
ratio. The sinusoidal jitter phase is drawn from the seed.

4. Sampling Instant
-------------------

Sample ``n`` (vector ``v``, position ``p``, ``n = v x LANE_WIDTH + p``) is
taken from slice ``s = p mod 32`` at the time below, in UI.

.. code-block:: text

   t[n] = n + n x ppm x 1e-6 + phase / 128 + offset
            + skew[s] + trim[s] / 1024 + sj x sin(2 pi f_sj n + phi) + rj x N(0,1)

The terms are defined in the following table.

===============  ==========================================================
Term             Meaning
===============  ==========================================================
``phase``        Unwrapped phase in codes. The first step loads the pi code.
                 Every later step adds ``(code - previous) mod 128`` read as
                 a signed step in -64..63, so a wrap across 127/0 is an
                 ordinary step. A larger code samples later.
``ppm``          Frequency offset. The sampling period is
                 ``(1 + ppm x 1e-6)`` symbol periods.
``offset``       Static channel delay, set by the testbench (for example a
                 random start phase for acquisition).
``skew[s]``      Intrinsic slice timing skew in UI. Positive samples later.
``trim[s]``      Skew trim code from the lane, signed, 1/1024 UI per LSB.
                 Positive samples later.
``sj``, ``rj``   Sinusoidal and random jitter of the profile.
===============  ==========================================================

With a phase that follows the frequency offset, the lane keeps sampling the
same symbols. ``dm_chan_symbol_offset`` gives the transmitted symbol nearest
to sample ``n`` minus ``n``, so a test can align decoded data with
``dm_chan_tx_bits`` after the phase has moved by whole UIs.

5. TI-ADC
---------

Every slice applies its own gain and offset to the received signal in LSB
units and then quantizes it. The per-slice controls are listed below. All of
them default to an ideal slice.

=====================  =======  ============================================
Control                Default  Effect
=====================  =======  ============================================
Gain                   1.0      Multiplies the signal before the offset.
Offset                 0 LSB    Added before rounding.
Skew                   0 UI     Adds to the sampling instant.
Retiming latency       0        With 1, the sample of vector ``v`` appears
                                at its position in vector ``v - 1``. It is
                                taken with the pi code of that earlier step.
Saturation             off      High forces 127, low forces -128, clip
                                multiplies the input by 8 before the
                                quantizer.
=====================  =======  ============================================

The quantizer rounds to nearest (half up) and saturates to -128..127. The
ADC input before rounding is available per position for the
double-precision model (``dm_chan_last_analog``), at the same positions as
the samples.

6. FFE Design
-------------

``dm_chan_design_ffe`` computes a 32-tap MMSE equalizer for a 1+0D target
from the sampled pulse at pi code 0 with no frequency or static offset. The
tap convention is ``y[n] = sum c[k] x[n + C - k]`` with ``C`` the cursor. The
design accounts for the noise of the current SNR setting, the quantizer and
the level nonlinearity. Coefficients are 10-bit signed with 1.0 = 256, and
the main tap is 256 unless another tap would exceed 500. The returned level
scale ``L`` holds for ``y = round(sum c x / 64)``, so the PAM4 levels at the
FFE output are ``L x {-3, -1, +1, +3}`` and the slicer thresholds are 0 and
``+/-2L``. ``dm_chan_design_ffe_scaled`` scales the same taps to a
requested ``L``.

The designed taps at cursor 8 and the default SNR are shown below. Taps 0
to 2 and 13 to 31 are zero for every profile.

=======  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====
Profile  L     c3    c4    c5    c6    c7    c8    c9    c10   c11   c12
=======  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====
short    125   0     0     0     1     -15   256   -16   1     0     0
long     62    -1    3     -8    27    -85   256   -103  28    -7    2
jittery  107   0     0     0     3     -30   256   -37   5     -1    0
=======  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====

7. Double-Precision Receiver
----------------------------

``dv/model/dm_float.c`` runs the designed FFE with real coefficients on the
unquantized ADC input, a three-threshold slicer at 0 and ``+/-2L``, the
precoding inverse and the Gray decode. Its outputs for a vector are
available one step later, because the taps before the cursor read the next
vector. ``dm_float_ber`` and ``dm_float_find_snr`` run a profile at pi code 0
and return the bit error ratio or the SNR for a target ratio.

The same model also runs a four-state MLSE on the FFE output. Its level
table is the mean FFE output for each (current, previous) symbol pair over a
training segment of transmitted symbols, and a Viterbi with squared
Euclidean branch metrics and a traceback of at least 256 symbols decides on
it. ``dv/model/gen_snr_points.c`` (``make snr-points``) finds for each
profile the SNR where this receiver gives a bit error ratio of 1e-4 and
writes ``dv/tests/cases/snr_points.txt``, which the BER tests of the lane
read. The points are 19.33 dB (short), 26.98 dB (long) and 21.54 dB
(jittery).

8. Measured Results
-------------------

The bit error ratios below are printed by the model self-test
``model/chan`` (``make test``), at pi code 0 with the designed FFE at cursor
8 and the slicer. The integer path uses the 8-bit samples, the 10-bit taps
and ``y = round(sum c x / 64)``, and runs 224,000 symbols with the precoder
off and on. The double-precision path runs 1,000,000 symbols.

===========  =============  ==========================  ======================
Profile      SNR            Integer path                Double precision
===========  =============  ==========================  ======================
short        26.0 dB        0 in 448,000 bits, both     not run
long         33.0 dB        0 in 448,000 bits, both     not run
jittery      28.0 dB        0 in 448,000 bits, both     not run
short        19.4 dB        not run                     9.2e-5
long         27.2 dB        not run                     1.01e-4
jittery      21.7 dB        not run                     9.7e-5
===========  =============  ==========================  ======================

9. Special Cases
----------------

Loss of signal scales the received signal by 0.01 and keeps the noise, so
the samples carry noise only (about 4 LSB rms on the short profile).

A burst sends symbols ``start`` to ``start + length - 1`` at level index
``(p + shift) mod 4``, with a shift of 2 unless set otherwise. The precoder
state and the data bits are not changed. With the precoder on and a shift of
2, only the first burst symbol and the symbol after the burst decode wrongly.
A shift of 1 or 3 corrupts every decoded symbol from the first burst symbol
to the symbol after the burst.

The transmitted symbols are kept in a ring of 2^18 symbols (1,170 vectors of
224), which covers the lane latency and several hundred UI of phase
movement.
